# Canterbury-EU

Canterbury-EU is a SIMD16 shader execution unit. It holds 16 warps of 16
channels, issues their instructions to two 4-lane ALU pipes and a load-store
unit, and compresses each divergent instruction into the fewest pipe cycles
its channel mask allows, by basic cycle compression (BCC) or swizzled cycle
compression (SCC).
Up to four contexts share it under hardware isolation. The RTL is
Verilog-2005, and the checkers and testbench are SystemVerilog.

```
 s_dispatch --> dispatch / warp table --> ifetch + I$ --> decode, ibuf (2/warp)
                    |                       |  m_axi_ifetch
                    v                       v
                scoreboard ------------> arbiters (FPU, INT, LSU, CTRL ports)
                                            |                       |
                      issue: exec mask, bounds check,           SIMT control
                      bank and row, compaction schedule         (masks, stack, predicates)
                                            |
        operand collectors (4 per ALU port, 2 for LSU) <--> register file (4 banks x 512 x 512 bit)
               |                  |                  |
        swizzle, quad select      |          address check --> coalescer --> L1 (32 KiB, 64 miss
               |                  |               |                         entries, write table,
           FPU pipe        INT pipe + SFU         +--> SLM (64 KiB, 32 banks)  atomics) --> m_axi_mem
               |                  |               |               |              |
        inverse swizzle into result buffers       +-- return unit: masked register writes
                                            |                                        (G) message unit
                          scoreboard release, retire                         m_sampler_req, s_sampler_rsp, m_rt
 s_apb --> control block (quotas, weights, SLM windows, faults, kill, counters, irq)
```
## Features

- 16 warp slots, 16 channels each, four contexts with per-context warp and
  register quotas, all-or-nothing workgroup placement and barriers.
- 128 KiB register file in four single-ported banks with a per-warp block map
  and a per-slot bank skew.
- Two 4-lane pipes: FP32 FMA, packed FP16x2 and conversions (FP64 FMA at
  quarter rate on the C variant), and integer with a one-lane SFU.
- Compaction modes OFF, BCC and SCC, selectable at run time.
- A load-store unit with a coalescer, a 32 KiB 4-way L1 (write-through, 64
  miss entries over 128-byte regions), a 256-bit AXI4 data master with 16
  IDs, 64 KiB of SLM in 32 banks, and integer and FP32 atomics (global ones
  as exclusive read and write pairs), under the ordering rules of
  `doc/lsu_protocol.rst`.
- Sampler and render-target message ports on the G variant.
- Context-weighted deficit round-robin issue and a 16-deep mask stack per warp
  for structured control flow.
- Two variants: `ceu_g_top` (graphics, with the message ports) and
  `ceu_c_top` (compute, with FP64).

The specification is in `doc/`: the instruction set (`doc/isa.rst`), the
interface and registers (`doc/interface.rst`), compaction (`doc/compaction.rst`),
the unit interfaces (`doc/microarchitecture.rst`), the load-store protocol
(`doc/lsu_protocol.rst`), the formal proofs (`doc/formal.rst`), the review
table (`doc/design_review.rst`) and the known issues
(`doc/known_issues.rst`). Software sees the block through `sw/ceu_regs.h`.

## Using it

The test command is

```
make ci
```

It runs `make lint` (Verilator and slang on both builds), `make elab` (the
synthesis front end on both builds), `make test` (unit, top-level and
directed tests in the simulator), the mutants of `dv/mutants/`, the
compaction proof and the equivalence proofs of mutants, and closes with one
`N passed, N failed` line. `.ci/run` installs what these need and calls it.

Outside CI, `make formal` also runs the arbiter, load-store and share proofs of
`doc/formal.rst` (and `make formal-faults` their planted faults), `make
model` the load-store protocol models, `make synth` synthesis of every unit
and both tops, and `make pnr` the unit-by-unit layout. The commands of the
simulator, synthesis, the router and the equivalence checker are in
`tools/`, whose README says which tool runs each step.

`make coverage` builds both variants in an open-source simulator with line,
branch and covergroup coverage, runs the tests that `doc/test_plan.rst`
lists, and checks the coverage figures below and every bin of that plan's
cover points.

## Measured results

Each figure names the `make test` test, or the make target, that measures
it. The requirements' targets are in the second column.

| Figure | Target | Measured | Test |
| --- | --- | --- | --- |
| Pipe occupancy under SCC, every one of 65,536 masks | max(1, ceil(n/4)) cycles | exact for every FPU and integer instruction | `occupancy` |
| Pipe occupancy under BCC, every mask | one cycle per non-empty quad | exact | `occupancy` |
| FPU busy, 16 warps of FFMA and IMAD, random 50% masks, SCC | at least 85% | 87.5% | `benchmark` |
| Integer pipe busy, same run | at least 85% | 97.4% | `benchmark` |
| Context shares at weights 4:2:1:1, every 10,000-cycle window starting at each cycle, FPU and INT ports | within 5% of weight share | worst 2.00% (FPU), 1.12% (INT) | `drr` |
| Context shares on the load-store port, same rule, memory-bound loads | within 5% of weight share | worst 3.70% | `drr-lsu` |
| Unit-stride load bandwidth at 170-cycle latency | at least 24 bytes per cycle | 30.20 bytes per cycle | `mem-bandwidth` |
| Warp launch, header to first issue, 1 payload register, warm I-cache | 4P + ceil(R/4) + 16 cycles | 23 cycles for 32 registers, 79 for 256 | `launch-time` |
| RTL lines run, both variants merged, counted over `rtl/` | at least 90% | 99.3% (4,940 of 4,976) | `make coverage` |
| RTL branches run, same runs | at least 90% | 98.9% (2,406 of 2,433) | `make coverage` |
| Bins of the test plan's cover points | every bin hit | 196 of 196, in 42 cover points | `make coverage` |

Synthesis (`make synth-BLOCK`; ASAP7 slow corner, RVT, 3.0 ns) meets the
clock by the synthesis tool's layout estimate for every unit and both tops.

| Block | Cells | Registers | RAM macros | Slack |
| --- | --- | --- | --- | --- |
| `ceu_g_top` | 813,794 | 148,799 | 281 | 40 ps |
| `ceu_c_top` | 800,060 | 141,349 | 281 | 50 ps |
| `ceu_lsu` | 376,618 | 72,801 | 119 | 22 ps (-376 ps with ideal clocks, `make synth-ceu_lsu`) |
| `ceu_msg` | 34,713 | 8,996 | 0 | 17 ps |

The design has not been placed and routed as a whole; see
`doc/known_issues.rst`.
