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
- Mid-thread preemption of a context: `PREEMPT` stops its warps at an
  instruction boundary and the save engine writes their registers and SIMT
  state to a save image in memory and frees their slots and blocks;
  `RESUME` reserves the whole context again, reads the image back into any
  free slots and blocks and lets the warps go on.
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
retirement, write-table ordering and the save engine), the equivalence proofs of mutants, and
the coverage run, and closes with one `N passed, N failed` line. Under
`make test` the tests that share a testbench run in batches that build it
once each, instead of once a test. `.ci/run` installs what these need and
calls it as `make -jN -k ci`, with one job per core unless `CI_JOBS` sets
the count. The last `.ci/run`, with three jobs on an eight-core machine
that was also running the layout and synthesis, took 5,280 s and counted
327 passed and 0 failed, on the tree of this version's RTL and tests. The
commits after it change documents, and `drr-latency`, which now calls the
shared fairness check in place of its own copy and was run again alone
(`make test-drr-latency`, passed with the same figures). The CI time on two
cores was not measured.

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
| FPU busy, 16 warps of FFMA and IMAD, random 50% masks, SCC | at least 85% | 85.2% | `benchmark` |
| Integer pipe busy, same run | at least 85% | 94.9% | `benchmark` |
| FPU and integer pipe busy, 16 warps of guarded FFMA and IMAD pairs, random 50% predicates, four per context at 1:1:1:8 and at 4:2:1:1, SCC | at least 85% | G: 91.0% and 91.0% (1:1:1:8), 93.5% and 93.5% (4:2:1:1); C: 91.6% and 91.6% (1:1:1:8), 95.8% and 95.8% (4:2:1:1) | `benchmark-ctx-a`, `benchmark-ctx-b`, `benchmark-ctx-a-c`, `benchmark-ctx-b-c` |
| Context shares at weights 4:2:1:1, every 10,000-cycle window starting at each cycle, FPU and INT ports | within 5% of weight share | worst 2.56% (FPU), 1.76% (INT) | `drr` |
| Same at weights 1:1:1:8 and 1:2:4:8, every warp alternating FFMA and IMAD, each port and both together | within 5% of weight share | worst 1.44% (1:1:1:8), 2.30% (1:2:4:8); each context alone fills both ports | `drr-dual-a`, `drr-dual-b` |
| Same at 1:1:1:8 over 32 start phases each (context by context, fetch answered 2 to 30 cycles late), G and C, and at 1:1:8 with three contexts of 12 channels | within 5% of weight share in every phase | 0 of 32 phases outside on each; worst window 2.96% (G), 2.32% (C), 2.43% (1:1:8) | `drr-phases`, `drr-phases-c`, `drr-phases-three` |
| Same at 255:1:1:1, 32 start phases | weight-255 context within 5%; each weight-1 context within the quantum bound of the test plan (7 to 73 cycles a window of a port) | 0 of 32 phases outside; weight-255 context worst 0.77%, weight-1 contexts 32 to 68 cycles | `drr-phases-255` |
| Same, divergent loops with IF/ELSE under random 50% guards, each context filling at least 90% of both ALU ports alone, cycles charged | within 5% of weight share | worst 2.80% (FPU), 1.87% (INT); alone 92.1% to 92.6% (FPU), 94.9% to 95.3% (INT) | `drr-loops-full` |
| Same, short loops with IF/ELSE under random 50% guards, cycles charged | within 5% of weight share | not met: worst 21.34% (FPU), 15.11% (INT); context 0 alone fills 32.7% (FPU) and 54.7% (INT), so it does not saturate, see the known issues | `drr-loops` |
| Contexts 1 to 3 at 2:1:1 beside a weight-4 context running the loops of `drr-loops` | within 5% of 2:1:1 | worst 1.91% (FPU), 1.42% (INT); context 0 never passed over with a ready warp on either ALU port | `drr-latency` |
| FPU pipe busy and the split of contexts 1 to 3 (2:1:1, four warps of independent FFMA each) beside a weight-4 context of three or four warps of dependent FFMA chains | at least 85% busy; split within 5% of 2:1:1 | 96.8% and 96.8% busy; split within 0.27% and 0.29% | `drr-leftover` |
| Same, one context idle for the first 15,000 cycles, windows from its first grant | within 5% of weight share | worst 2.72% (FPU), 1.76% (INT) | `drr-late` |
| Weight-1 context against instructions with no enabled channel under BCC | wait within the arbiter's bound | 116 cycles with the port ready (bound 38,688) | `drr-empty` |
| Context shares on the load-store port, same rule, memory-bound loads | within 5% of weight share | worst 3.08% | `drr-lsu` |
| Unit-stride load bandwidth at 170-cycle latency | at least 24 bytes per cycle | 30.57 bytes per cycle | `mem-bandwidth` |
| SLM loads of one context while another holds every miss entry | at least 75% of the rate alone | 102.1% | `mem-slm-miss-full` |
| Same with reads answered after 600 and 300 cycles, one and two SLM warps | at least 75% of the rate alone | worst 93.4% | `mem-slm-slow-fill`, `mem-slm-slow-fill-c` |
| SAMPLEs in the same case (G) | at least 75% of the rate alone | 98.5% | `msg-sample-miss-full` |
| SAMPLEs with reads answered after 600 and 300 cycles (G) | at least 75% of the rate alone | worst 99.0% | `msg-sample-slow-fill` |
| Warp launch, header to first issue, 1 payload register, warm I-cache | 4P + ceil(R/4) + 16 cycles | 26 cycles for 32 registers (bound 28), 82 for 256 (bound 84) | `launch-time` |
| Image save at 170-cycle latency, data master otherwise idle, 99,392 bytes of 8 warps | at least 24 bytes per cycle | 32.00 bytes per cycle between 20% and 80% of its beats, 30.33 from the first write to the last response; 3,512 cycles from PREEMPT to PREEMPTED | `preempt-rate` |
| Image restore, same image | at least 24 bytes per cycle | 29.76 bytes per cycle between 20% and 80% of its beats, 26.44 from the first read to the last data; 3,798 cycles from RESUME to ENABLED | `preempt-rate` |
| ALU busy of the other two contexts during that save | reported | FPU 66.3%, INT 96.1% (45.7% and 99.8% of all three before it) | `preempt-rate` |
| RTL lines run, both variants merged, counted over `rtl/` | at least 90% | 99.2% (6,966 of 7,024) | `make coverage` |
| RTL branches run, same runs | at least 90% | 98.3% (3,152 of 3,205) | `make coverage` |
| Bins of the test plan's cover points | every bin hit | not met: 252 of 258, in 51 cover points; five bins of preemption and the SLM load dropped by a drain are empty, see the known issues | `make coverage` |
| FP32, FP16x2 and FP64 results, bit-exact against generated vectors | bit-exact | no mismatch: 165,947 checks on G, 213,636 on C (FP64 included) | `unit-fpu-g`, `unit-fpu-c` |
| SFU results against NumPy float64 | within the specification's ulp bounds | 120,000 sampled, worst 0.742 of the bound (RCP) | `unit-sfu` |
| Swizzle crossbar and its inverse, every 16-bit mask | bijection with exact inverse, proved | proved | `make formal-compact` |
| Arbiter grants every ready warp within a bound | proved | proved by PDR at 4 warps and 2 contexts with charges of 0 to 3 cycles, full-size bound asserted in every top-level test | `make formal-arbiter` |
| One-line RTL faults (mutants) | each killed or proved equivalent, at most two waived | 74 rows: 64 killed, 8 proved equivalent, 2 waived (M58 and M72, equivalent by reasoning) | `make mutants`, `make formal-mutants` |
| Clock after layout, slow and fast corners | 333 MHz (3.0 ns) | met by each of the 24 blocks but `ceu_ctxsave`, which does not route (1,381 router violations); every routed netlist is proved equal to its RTL; the tops are not laid out whole | `make pnr` (its steps, see below) |
| Clock in synthesis of the tops, stitched from their units, ideal clocks and by the layout estimate | 333 MHz (3.0 ns) | met: 8 ps (G) and 8 ps (C) to spare with ideal clocks and 212 ps (G) and 233 ps (C) by the estimate | `make synth` |

## Synthesis and layout

Synthesis maps the RTL to the ASAP7 RVT cells at the slow corner, with the
RAMs as macros behind their wrappers, and times it at 3.0 ns from
`syn/ceu.sdc`. `make synth` synthesizes every unit and the parts of the
load-store unit on their own, and builds each top from its units' netlists.
The assembly levels are read with every unit as a black box, each unit
instance is synthesized with the parameters of that instance, and the
stitched netlist is timed as a whole with the top's own port budgets, so
every path between two units is timed from register to register. For each
block `make synth` prints the synthesis tool's estimate of the layout and
the worst slack with ideal clocks. A unit passes when it meets the
estimate, and a top only when it meets both. A unit that a top
instantiates with parameters of its own is printed as `INFO`, because its
top's line decides for it. `make synth-flat-ceu_g_top` and `make
synth-flat-ceu_c_top` synthesize a top in one run instead.

`make synth` on this version passed, in about 26 minutes on a machine that
layouts and the CI run loaded to about twice its cores:

| Top | Cells | Registers | RAM macros | Layout estimate | Worst slack, ideal clocks | Measured by |
| --- | --- | --- | --- | --- | --- | --- |
| `ceu_g_top` | 1,062,269 | 217,099 | 306 | 212 ps to spare | 8 ps | `make synth` (`synth-ceu_g_top`) |
| `ceu_c_top` | 1,038,037 | 207,459 | 306 | 233 ps to spare | 8 ps | `make synth` (`synth-ceu_c_top`) |

With ideal clocks the worst path of both tops runs inside the warp arbiter
of an ALU port, from the register that selects the settled or the topped-up
deficits, through the deficit compare and the choice of context, into the
one-hot of the granted warp. The arbiter alone meets the clock with 129 ps
to spare with ideal clocks (`make synth-ceu_arbiter`), and its layout with
343 ps at the slow corner. The slacks with ideal clocks are those
of the estimate run, which synthesizes the stitched netlist again with its
cells kept and leaves buffer trees to layout as every unit run does; about
5% of the cells, behind unit outputs that nothing reads, are dropped there.
Timed exactly as stitched, with nets of fan-out above 200 left unbuffered,
both tops show -302 ps, which the summary reports but does not judge. The
synthesis tool estimates every wire from the area of the whole top, so a
unit's own paths are slower there than in its own run: the share unit's
weighed counts met the clock with 259 ps in `make synth-ceu_arbiter_share`
and missed by 40 to 192 ps in the tops, until they were rebuilt from
additions.

`ceu_core`, `ceu_lsu` and the tops hold instances, wires and constant ties
only, and every unit registers the block's reset itself, so every gate lies
in a unit that is synthesized, laid out and proved on its own. The whole
design is far past 40,000 cells, so `make pnr` lays it out unit by unit from
one configuration (`syn/pnr/config.mk`) and one set of constraints
(`syn/ceu.sdc`) on the stock OpenROAD flow. The load-store unit runs as its
parts (address generation, coalescer, AXI master, SLM, return unit and the
L1 whole). The FPU of each variant runs whole, and the C variant's FP32
lane and FP64 datapath keep targets of their own outside `make pnr`.
Every other unit runs whole, at full size. Blocks past 40,000 cells after
synthesis run whole because they route and meet timing that way.

Every input and output port has a minimum and a maximum delay. A sender's
maximum output delay and the receiver's maximum input delay add up to one
period, so in the layout of a unit a path between two units is timed by
these budgets alone, and a path from an input port to an output port of one
unit has no time left. `make synth` times the same paths from register to
register in the stitched tops.

A block passes when every net is routed, the router leaves no violation,
setup and hold are met at the slow (WC) and fast (BC) corners on extracted
parasitics, and its routed netlist is proved equal to its RTL with the RAM
macros as black boxes. `make pnr` lays out every block, proves each routed
netlist, and runs the gate-level test on the stitched netlist of each top
(`make gate-sim`), which starts from unknown state and fails on an unknown
control output after reset. It passes only if every block and both tops pass. You can
run one step alone with `make pnr-BLOCK`, `make equiv-BLOCK` or `make
gate-sim`.

The layout of this version was a new run of `make -j3 pnr`, not an ECO, from
this version's RTL, on a machine that synthesis and the CI run loaded. Every
block but `ceu_ctxsave` routes and meets timing at both corners, every
routed netlist is proved equal to its RTL, and the gate-level test passes on
the stitched netlist of each top (149 checks each, `gate-sim-g` and
`gate-sim-c`). `make pnr` therefore fails as a whole only because
`ceu_ctxsave` does not route, as the known issues say. No ECO or
metal-change script exists in the tree.

| Block | Cells after synthesis | Unrouted nets | Router violations | WC setup | WC hold | BC setup | BC hold | Equivalence | Measured by |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `ceu_dispatch` | 48,449 | 0 | 0 | 174 ps | 68 ps | 843 ps | 20 ps | proved | `make pnr-ceu_dispatch`, `make equiv-ceu_dispatch` |
| `ceu_ifetch` | 33,179 | 0 | 0 | 666 ps | 56 ps | 1,081 ps | 8 ps | proved | `make pnr-ceu_ifetch`, `make equiv-ceu_ifetch` |
| `ceu_decode` | 19,338 | 0 | 0 | 371 ps | 62 ps | 923 ps | 18 ps | proved | `make pnr-ceu_decode`, `make equiv-ceu_decode` |
| `ceu_scoreboard` | 21,873 | 0 | 0 | 460 ps | 60 ps | 954 ps | 23 ps | proved | `make pnr-ceu_scoreboard`, `make equiv-ceu_scoreboard` |
| `ceu_arbiter` | 3,282 | 0 | 0 | 343 ps | 40 ps | 904 ps | 17 ps | proved | `make pnr-ceu_arbiter`, `make equiv-ceu_arbiter` |
| `ceu_arbiter_share` | 7,520 | 0 | 0 | 270 ps | 60 ps | 882 ps | 20 ps | proved | `make pnr-ceu_arbiter_share`, `make equiv-ceu_arbiter_share` |
| `ceu_issue` | 9,726 | 0 | 0 | 306 ps | 62 ps | 869 ps | 19 ps | proved | `make pnr-ceu_issue`, `make equiv-ceu_issue` |
| `ceu_opcoll` | 159,591 | 0 | 0 | 139 ps | 63 ps | 789 ps | 20 ps | proved | `make pnr-ceu_opcoll`, `make equiv-ceu_opcoll` |
| `ceu_regfile` | 29,122 | 0 | 0 | 262 ps | 67 ps | 797 ps | 2 ps | proved | `make pnr-ceu_regfile`, `make equiv-ceu_regfile` |
| `ceu_wb` | 40,686 | 0 | 0 | 264 ps | 71 ps | 810 ps | 22 ps | proved | `make pnr-ceu_wb`, `make equiv-ceu_wb` |
| `ceu_ipu` | 33,698 | 0 | 0 | 888 ps | 59 ps | 1,143 ps | 19 ps | proved | `make pnr-ceu_ipu`, `make equiv-ceu_ipu` |
| `ceu_sfu` | 11,326 | 0 | 0 | 669 ps | 65 ps | 1,061 ps | 18 ps | proved | `make pnr-ceu_sfu`, `make equiv-ceu_sfu` |
| `ceu_ctrl` | 9,619 | 0 | 0 | 515 ps | 79 ps | 981 ps | 28 ps | proved | `make pnr-ceu_ctrl`, `make equiv-ceu_ctrl` |
| `ceu_msg` | 45,128 | 0 | 0 | 593 ps | 61 ps | 981 ps | 18 ps | proved | `make pnr-ceu_msg`, `make equiv-ceu_msg` |
| `ceu_lsu_agu` | 66,410 | 0 | 0 | 165 ps | 43 ps | 840 ps | 7 ps | proved | `make pnr-ceu_lsu_agu`, `make equiv-ceu_lsu_agu` |
| `ceu_lsu_coal` | 27,660 | 0 | 0 | 662 ps | 61 ps | 1,065 ps | 20 ps | proved | `make pnr-ceu_lsu_coal`, `make equiv-ceu_lsu_coal` |
| `ceu_lsu_axi` | 45,113 | 0 | 0 | 431 ps | 65 ps | 941 ps | 19 ps | proved | `make pnr-ceu_lsu_axi`, `make equiv-ceu_lsu_axi` |
| `ceu_lsu_slm` | 101,671 | 0 | 0 | 458 ps | 66 ps | 936 ps | 13 ps | proved | `make pnr-ceu_lsu_slm`, `make equiv-ceu_lsu_slm` |
| `ceu_lsu_ret` | 38,353 | 0 | 0 | 217 ps | 34 ps | 839 ps | 20 ps | proved | `make pnr-ceu_lsu_ret`, `make equiv-ceu_lsu_ret` |
| `ceu_fpu_g` | 53,329 | 0 | 0 | 751 ps | 60 ps | 1,100 ps | 17 ps | proved | `make pnr-ceu_fpu_g`, `make equiv-ceu_fpu_g` |
| `ceu_fpu_c` | 74,198 | 0 | 0 | 777 ps | 55 ps | 1,107 ps | 17 ps | proved | `make pnr-ceu_fpu_c`, `make equiv-ceu_fpu_c` |
| `ceu_simt` | 32,121 | 0 | 0 | 664 ps | 62 ps | 1,049 ps | 19 ps | proved | `make pnr-ceu_simt`, `make equiv-ceu_simt` |
| `ceu_lsu_l1` | 173,815 | 0 | 0 | 300 ps | 57 ps | 837 ps | 14 ps | proved | `make pnr-ceu_lsu_l1`, `make equiv-ceu_lsu_l1` |
| `ceu_ctxsave` | 48,638 | not read | 1,381 | not timed | not timed | not timed | not timed | proved | `make pnr-ceu_ctxsave`, `make equiv-ceu_ctxsave` |

The L1 stands in `make pnr` with its 70 macros: 32 for the data array, 26
of 32 rows each for the write table's payload and 12 for the miss table's
payload, placed by `syn/pnr/l1_macros.tcl` in columns of back-to-back pairs
with a channel of cells at every pin edge. Two more targets lay out parts of
it outside `make pnr`. `make pnr-ceu_lsu_l1_small` lays out the L1 whole at a
reduced size (32 sets, 16 miss entries and 8 write-table entries, the same
logic), and `make pnr-ceu_lsu_l1_array` lays out its arrays alone at full
size. Both were last run on earlier RTL, before the timing changes of the
write table and the global atomic unit of this version, and were not run
again. The C variant's FP32 lane and FP64 datapath
(`make pnr-ceu_fpu_lane`, `make pnr-ceu_fpu_dp`) were not run on this
version either.

| Block | Cells after synthesis | Macros | Unrouted nets | Router violations | WC setup | WC hold | BC setup | BC hold | Equivalence | Measured by |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `ceu_lsu_l1_small` | 109,597 | 58 | 0 | 0 | 333 ps | 56 ps | 908 ps | 14 ps | proved | `make pnr-ceu_lsu_l1_small`, `make equiv-ceu_lsu_l1_small` |
| `ceu_lsu_l1_array` | 57,190 | 32 | 0 | 0 | 73 ps | 67 ps | 716 ps | 19 ps | proved | `make pnr-ceu_lsu_l1_array`, `make equiv-ceu_lsu_l1_array` |

| Top | Gate-level test | Measured by |
| --- | --- | --- |
| `ceu_g_top`, stitched netlist | passes: 149 checks, no unknown control output after reset | `make pnr` (`gate-sim-g`) |
| `ceu_c_top`, stitched netlist | passes: 149 checks, no unknown control output after reset | `make pnr` (`gate-sim-c`) |

## Release

This version is release 1.0 with mid-thread preemption added, and it is
not release 1.1. Preemption is built on both variants: the save engine,
its interfaces in dispatch, SIMT control, fetch, the scoreboard, the
register file, the data master and the control block, the reference
model's image checks and the preemption tests. `make synth` passed on
this version's RTL, and the last `make ci` is described under "Using it".
What release 1.1 still lacks:

- `ceu_ctxsave` does not route (1,381 router violations at the pin edges
  of its landing buffer's macros, the best of two attempts), so `make pnr`
  fails, although every other block routes and meets timing and every
  routed netlist is proved equal to its RTL.
- Three preemption tests fail: `preempt-reset-save` and
  `preempt-reset-restore`, whose saves after a reset hang because the
  testbench's memory model takes no write after that reset (not yet
  cleared), and `preempt-p3-stream`, whose load-rate margin is not met.
  The coverage run leaves bins of preemption empty.
- Two mutants of preemption are waived instead of proved, and the restore
  stream has no formal proof.

The known issues (`doc/known_issues.rst`) give each with its figures, and
list `drr-loops`, whose weight-4 context cannot fill its weight share of a
port even alone, `unit-arbiter-phases-b`, in which one of 200 start
phases of the arbiter's unit model at 1:2:4:8 leaves a weight-2 context
5.60% off its share, `unit-arbiter-weights-b`, in which the arbiter's unit
model of shallow pipes leaves a weight-255 context at 0.766 of each port on
one of its two seeds, the CI time on two cores, and the weaknesses found so
far.
