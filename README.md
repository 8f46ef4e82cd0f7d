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
        operand collectors (4 per ALU port, 3 for LSU) <--> register file (4 banks x 512 x 512 bit)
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
directed tests in the simulator), every mutant of `dv/mutants/` against its
catching test, the formal proofs of `doc/formal.rst` (swizzle bijection,
arbiter wait bound, load-store share rule, miss-table ownership, return-unit
retirement and write-table ordering), the equivalence proofs of mutants, and
the coverage run, and closes with one `N passed, N failed` line. `.ci/run`
installs what these need and calls it as `make -jN -k ci`, with one job per
core unless `CI_JOBS` sets the count. With `CI_JOBS=2` on two cores of an
eight-core machine, `.ci/run` took 2,533 s (42 minutes) in an earlier
version, against an aim of half an hour. The last full run, with seven
jobs on the eight-core machine, passed 201 checks and failed none in
1,246 s. Its longest steps were `occupancy` (742 s), the coverage runs
(675 s) and the share proof (587 s).

`make coverage` builds both variants in an open-source simulator with line,
branch and covergroup coverage, runs the tests that `doc/test_plan.rst`
lists, and checks the coverage figures below and every bin of that plan's
cover points.

Outside CI, `make formal-faults` checks that each proof fails on its planted
fault, `make model` runs the load-store protocol models, `make test-macros`
reruns the top-level tests on the simulation models of the RAM macros, `make
synth` synthesizes every unit and both tops, and `make pnr` runs the
unit-by-unit layout, the equivalence of each routed netlist and the
gate-level tests. The commands of the simulator, synthesis, the router and
the equivalence checker are in `tools/`, whose README says which tool runs
each step.

## Measured results

Each figure names the `make test` test, or the make target, that measures
it. The requirements' targets are in the second column.

| Figure | Target | Measured | Test |
| --- | --- | --- | --- |
| Pipe occupancy under SCC, every one of 65,536 masks | max(1, ceil(n/4)) cycles | exact for every FPU and integer instruction | `occupancy` |
| Pipe occupancy under BCC, every mask | one cycle per non-empty quad | exact | `occupancy` |
| FPU busy, 16 warps of FFMA and IMAD, random 50% masks, SCC | at least 85% | 87.0% | `benchmark` |
| Integer pipe busy, same run | at least 85% | 96.9% | `benchmark` |
| Context shares at weights 4:2:1:1, every 10,000-cycle window starting at each cycle, FPU and INT ports | within 5% of weight share | worst 4.63% (FPU), 4.00% (INT) | `drr` |
| Context shares on the load-store port, same rule, memory-bound loads | within 5% of weight share | worst 2.80% | `drr-lsu` |
| Unit-stride load bandwidth at 170-cycle latency | at least 24 bytes per cycle | 30.30 bytes per cycle | `mem-bandwidth` |
| Warp launch, header to first issue, 1 payload register, warm I-cache | 4P + ceil(R/4) + 16 cycles | 24 cycles for 32 registers, 80 for 256 | `launch-time` |
| RTL lines run, both variants merged, counted over `rtl/` | at least 90% | 98.9% (5,398 of 5,459) | `make coverage` |
| RTL branches run, same runs | at least 90% | 98.7% (2,564 of 2,597) | `make coverage` |
| Bins of the test plan's cover points | every bin hit | 196 of 196, in 42 cover points | `make coverage` |
| FP32, FP16x2 and FP64 results, bit-exact against generated vectors | bit-exact | no mismatch: 163,935 checks on G, 207,304 on C (FP64 included) | `unit-fpu-g`, `unit-fpu-c` |
| SFU results against NumPy float64 | within the specification's ulp bounds | 120,000 sampled, worst 0.742 of the bound (RCP) | `unit-sfu` |
| Swizzle crossbar and its inverse, every 16-bit mask | bijection with exact inverse, proved | proved | `make formal-compact` |
| Arbiter grants every ready warp within a bound | proved | proved by PDR at 4 warps and 2 contexts, full-size bound asserted in every top-level test | `make formal-arbiter` |
| One-line RTL faults (mutants) | each killed or proved equivalent, at most two waived | 53 rows: 47 killed, 6 proved equivalent, none waived | `make mutants`, `make formal-mutants` |
| Clock after layout, slow and fast corners | 333 MHz (3.0 ns) | not met: 24 of the 31 laid-out blocks pass (see below) | `make pnr` |

## Synthesis and layout

Synthesis maps the RTL to the ASAP7 RVT cells at the slow corner, with the
RAMs as macros behind their wrappers, and times it at 3.0 ns from
`syn/ceu.sdc`. `make synth` synthesizes every unit, the parts of the
load-store unit and the L1, and both tops at full
size, and prints for each the synthesis tool's estimate of the layout and
the worst slack with ideal clocks and unbuffered nets. `make synth` fails,
because several parts of the L1 miss the estimate on paths between parts. Both tops meet the estimate and miss the
clock with ideal clocks.

| Top | Cells | Registers | RAM macros | Layout estimate | Worst slack, ideal clocks | Measured by |
| --- | --- | --- | --- | --- | --- | --- |
| `ceu_g_top` | 906,699 | 180,404 | 281 | 17 ps to spare | -348 ps | `make synth-ceu_g_top` |
| `ceu_c_top` | 879,698 | 170,535 | 281 | 153 ps to spare | -123 ps | `make synth-ceu_c_top` |

With ideal clocks the worst paths of `ceu_g_top` run from the control
block's context state through the context mask of `ceu_core` into the
deficit registers of the arbiters, and those of `ceu_c_top` from dispatch
to the I-cache data RAM address. `doc/known_issues.rst` lists them.

The whole design is far past 40,000 cells, so `make pnr` lays it out unit by
unit from one configuration (`syn/pnr/config.mk`) and one set of constraints
(`syn/ceu.sdc`) on the stock OpenROAD flow. The load-store unit runs as its
parts (address generation, coalescer, AXI master, SLM and return unit), and
the L1 as its nine parts (`L1_PARTS` in the Makefile). The C variant's FPU
runs as its FP32 lane and its FP64 datapath. Every other unit runs whole,
at full size. Six blocks are still past 40,000 cells after synthesis and
run whole because they route and meet timing that way: the operand
collector (141,717 cells), the SLM part (99,205), the L1's array (57,190),
the G variant's FPU (52,427), the message unit (45,113) and the
writeback of each port (40,941). The operand collector was also laid out as
its parts, which miss on paths that the cut creates (see
`doc/known_issues.rst`). No block runs at a reduced size.

Every input and output port has a minimum and a maximum delay. A sender's
maximum output delay and the receiver's maximum input delay add up to one
period, so a path between two units is timed by these budgets alone, and a
path from an input port to an output port of one unit has no time left.

A block passes when every net is routed, the router leaves no violation,
setup and hold are met at the slow (WC) and fast (BC) corners on extracted
parasitics, and its routed netlist is proved equal to its RTL with the RAM
macros as black boxes. `make pnr` lays out every block, proves each routed
netlist, and runs the gate-level test of each synthesized top (`make
gate-sim`), which starts from unknown state and fails on an unknown control
output after reset. It passes only if every block and both tops pass. You can
run one step alone with `make pnr-BLOCK`, `make equiv-BLOCK` or `make
gate-sim`.

| Block | Cells after synthesis | Unrouted nets | Router violations | WC setup | WC hold | BC setup | BC hold | Equivalence | Measured by |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `ceu_dispatch` | 34,605 | 0 | 0 | 353 ps | 65 ps | 916 ps | 20 ps | proved | `make pnr-ceu_dispatch`, `make equiv-ceu_dispatch` |
| `ceu_ifetch` | 33,245 | 0 | 0 | 88 ps | 61 ps | 773 ps | 3 ps | proved | `make pnr-ceu_ifetch`, `make equiv-ceu_ifetch` |
| `ceu_decode` | 19,378 | 0 | 0 | 287 ps | 62 ps | 867 ps | 19 ps | proved | `make pnr-ceu_decode`, `make equiv-ceu_decode` |
| `ceu_scoreboard` | 21,263 | 0 | 0 | 454 ps | 60 ps | 953 ps | 24 ps | proved | `make pnr-ceu_scoreboard`, `make equiv-ceu_scoreboard` |
| `ceu_arbiter` | 2,926 | 0 | 0 | 126 ps | 37 ps | 785 ps | 21 ps | proved | `make pnr-ceu_arbiter`, `make equiv-ceu_arbiter` |
| `ceu_simt` | 25,454 | 0 | 0 | 116 ps | 67 ps | 795 ps | 19 ps | proved | `make pnr-ceu_simt`, `make equiv-ceu_simt` |
| `ceu_issue` | 10,227 | 0 | 0 | 260 ps | 54 ps | 855 ps | 19 ps | proved | `make pnr-ceu_issue`, `make equiv-ceu_issue` |
| `ceu_opcoll` | 141,717 | 0 | 0 | 92 ps | 69 ps | 697 ps | 21 ps | proved | `make pnr-ceu_opcoll`, `make equiv-ceu_opcoll` |
| `ceu_regfile` | 29,446 | 0 | 0 | 102 ps | -391 ps | 758 ps | -218 ps | not run | `make pnr-ceu_regfile` |
| `ceu_wb` | 40,941 | 0 | 0 | 311 ps | 69 ps | 838 ps | 22 ps | proved | `make pnr-ceu_wb`, `make equiv-ceu_wb` |
| `ceu_ipu` | 25,304 | 0 | 0 | 598 ps | 59 ps | 1,060 ps | 18 ps | proved | `make pnr-ceu_ipu`, `make equiv-ceu_ipu` |
| `ceu_sfu` | 10,438 | 0 | 0 | 81 ps | 65 ps | 767 ps | 18 ps | proved | `make pnr-ceu_sfu`, `make equiv-ceu_sfu` |
| `ceu_ctrl` | 8,027 | 0 | 0 | 322 ps | 69 ps | 897 ps | 28 ps | proved | `make pnr-ceu_ctrl`, `make equiv-ceu_ctrl` |
| `ceu_msg` | 45,113 | 0 | 0 | 548 ps | 63 ps | 990 ps | 20 ps | proved | `make pnr-ceu_msg`, `make equiv-ceu_msg` |
| `ceu_lsu_agu` | 16,735 | 0 | 0 | 102 ps | 67 ps | 785 ps | 19 ps | proved | `make pnr-ceu_lsu_agu`, `make equiv-ceu_lsu_agu` |
| `ceu_lsu_coal` | 27,742 | 0 | 0 | 681 ps | 65 ps | 1,074 ps | 19 ps | proved | `make pnr-ceu_lsu_coal`, `make equiv-ceu_lsu_coal` |
| `ceu_lsu_axi` | 39,783 | 0 | 0 | 534 ps | 66 ps | 990 ps | 20 ps | proved | `make pnr-ceu_lsu_axi`, `make equiv-ceu_lsu_axi` |
| `ceu_lsu_slm` | 99,205 | 0 | 0 | 202 ps | 66 ps | 835 ps | 18 ps | proved | `make pnr-ceu_lsu_slm`, `make equiv-ceu_lsu_slm` |
| `ceu_lsu_ret` | 38,162 | 0 | 0 | 304 ps | 34 ps | 869 ps | 19 ps | proved | `make pnr-ceu_lsu_ret`, `make equiv-ceu_lsu_ret` |
| `ceu_lsu_l1_array` | 57,190 | 0 | 0 | 73 ps | 67 ps | 716 ps | 19 ps | proved | `make pnr-ceu_lsu_l1_array`, `make equiv-ceu_lsu_l1_array` |
| `ceu_lsu_wtab` | 25,632 | not counted | 1,836, detailed routing not closed | not timed | not timed | not timed | not timed | not run | `make pnr-ceu_lsu_wtab` |
| `ceu_lsu_miss` | 28,144 | 0 | 0 | -561 ps | 82 ps | -336 ps | 27 ps | proved | `make pnr-ceu_lsu_miss`, `make equiv-ceu_lsu_miss` |
| `ceu_lsu_gatom` | 24,840 | 0 | 0 | -413 ps | 48 ps | -269 ps | 13 ps | proved | `make pnr-ceu_lsu_gatom`, `make equiv-ceu_lsu_gatom` |
| `ceu_lsu_fill` | 7,983 | 0 | 0 | -182 ps | 52 ps | -139 ps | 17 ps | proved | `make pnr-ceu_lsu_fill`, `make equiv-ceu_lsu_fill` |
| `ceu_lsu_l1_cmd` | 5,661 | 0 | 0 | 837 ps | 44 ps | 1,113 ps | 21 ps | proved | `make pnr-ceu_lsu_l1_cmd`, `make equiv-ceu_lsu_l1_cmd` |
| `ceu_lsu_l1_piece` | 10,945 | 0 | 0 | -206 ps | 42 ps | -154 ps | 17 ps | proved | `make pnr-ceu_lsu_l1_piece`, `make equiv-ceu_lsu_l1_piece` |
| `ceu_lsu_l1_replay` | 4,388 | 0 | 0 | -337 ps | 38 ps | -213 ps | 9 ps | proved | `make pnr-ceu_lsu_l1_replay`, `make equiv-ceu_lsu_l1_replay` |
| `ceu_lsu_l1_input` | 7,716 | 0 | 0 | 1,023 ps | 63 ps | 1,202 ps | 19 ps | proved | `make pnr-ceu_lsu_l1_input`, `make equiv-ceu_lsu_l1_input` |
| `ceu_fpu_g` | 52,427 | 0 | 0 | 535 ps | 60 ps | 1,009 ps | 17 ps | proved | `make pnr-ceu_fpu_g`, `make equiv-ceu_fpu_g` |
| `ceu_fpu_lane` | 13,571 | 0 | 0 | 753 ps | 66 ps | 1,107 ps | 18 ps | proved | `make pnr-ceu_fpu_lane`, `make equiv-ceu_fpu_lane` |
| `ceu_fpu_dp` | 21,800 | 0 | 0 | 249 ps | 60 ps | 1,110 ps | 17 ps | proved | `make pnr-ceu_fpu_dp`, `make equiv-ceu_fpu_dp` |

| Top | Gate-level test | Measured by |
| --- | --- | --- |
| `ceu_g_top` | passes: 149 checks, no unknown control output after reset | `make gate-sim-g` |
| `ceu_c_top` | passes: 149 checks, no unknown control output after reset | `make gate-sim-c` |

`ceu_decode`, `ceu_simt` and `ceu_sfu` have not changed since they were laid
out, and `ceu_decode` and `ceu_simt` were laid out before the second hold
repair after the clock tree (`syn/pnr/post_cts.tcl`) was added. The misses
and their causes are in `doc/known_issues.rst`.

Because `make pnr` does not pass, this version is not a release. The
register file's hold, the paths between the L1's parts, the write table's
routing and the paths over the period in the synthesis of the tops are
recorded in `doc/known_issues.rst` with their best figures.
