Known issues
============

This list holds every feature not yet built, every target not yet met or
measured, every check not yet run, and every weakness found by a probe or by
reasoning, each with its reason. A test that fails is run by ``make test`` and
reported as an expected failure when it is named in
``dv/known_failures.txt``, and is then listed under "Checks that fail" below.

Checks that fail
----------------

No check fails at present, and ``dv/known_failures.txt`` is empty.

Targets not yet met or measured
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Target
     - State
   * - 333 MHz after place and route
     - ``make pnr`` does not pass. It lays out 31 blocks, and the figures of
       each are in the README (``make pnr-BLOCK``, ``make equiv-BLOCK``).
       Twenty-four of them route with no violation, meet setup and hold at
       both corners and are proved equal to their RTL. The register file
       misses hold (see its row), five parts of the L1 miss setup on paths
       between parts, and the L1's write table does not close routing (see
       "L1 laid out part by part").
   * - Paths from input to output ports
     - The port budgets of ``syn/ceu.sdc`` give the sender and the receiver
       of a connection one period between them, so a path through a block
       from an input port to an output port has no time left and must be
       registered in the RTL. No unit that is laid out whole has such a
       path left by its synthesis estimate (``make synth-BLOCK``). The
       readies, retire reports and hand-offs that had one now come from
       registers, the units that own a port of the block register the
       block's reset themselves, and the interfaces between units are no
       longer gated by reset. The paths that remain are those between the
       parts of the L1 (see "Paths between the L1's parts") and between the
       parts of the operand collector, whose part-by-part layout
       (``make pnr-ceu_opcoll_feed`` and the other part targets, outside
       ``make pnr``) missed setup
       in four of its five parts: ``ceu_opcoll_bank_sched`` by 445 ps,
       ``ceu_opcoll_feed`` by 1,449 ps, ``ceu_compact_sched`` by 845 ps and
       ``ceu_compact_swz`` by 391 ps at the slow corner, because the
       compaction schedule and swizzle hold no register at all. The
       collector is therefore laid out whole. Laid out whole, it first
       missed setup by 5 ps at the slow corner, on a path from the issue bus
       through the compaction schedule whose hold buffers took the margin,
       and it passes with setup repair aiming 50 ps past zero
       (``syn/pnr/config.mk``).
   * - Paths over the period in the synthesis of the tops
     - ``make synth`` misses the clock at both tops with ideal clocks and
       unbuffered nets. In the last run of ``make synth-ceu_g_top`` (906,699 cells) the layout
       estimate meets 3.0 ns with 17 ps to spare, and the worst slack with
       ideal clocks is -348 ps, with 1,266 endpoints over the period. They
       fall in these groups, worst first: the context state registers of
       the control block through the context mask of ``ceu_core`` to the
       deficit registers of the CTRL and INT arbiters (-348 and -301 ps),
       SIMT control's ``ex_slot_reg`` to its redirect (-317 ps), dispatch's
       ``slot_ctx_reg`` to the deficit registers of the FPU arbiter
       (-274 ps), the SLM's arrival registers to its slot chain registers
       (-271 ps, 622 endpoints), dispatch's ``launch_slot_reg`` to the
       I-cache data RAM address (-260 ps), the integer pipe's input register
       to its multiplier (-212 ps), the LSU arbiter's grant to its deficit
       registers (-199 ps), the share unit's weights to its part registers
       (-134 ps), ``s_apb_paddr`` to the control block's fault address
       (-117 ps) and the FP32 addend alignment (-111 ps). In the last run of
       ``make synth-ceu_c_top`` (879,698 cells) the estimate meets with
       153 ps to spare, and the worst slack with ideal clocks is -123 ps,
       with 282 endpoints over the period: dispatch's ``launch_slot_reg`` to
       the I-cache data RAM address (-123 ps), the share unit (-113 ps), the
       deficit registers of the INT arbiter (-61 ps), ``s_apb_paddr`` to the
       control block (-40 ps) and the FP64 FMA (-31 ps). Runs of units that
       did not change moved by up to about 370 ps between runs of the tops,
       so one run says little about a single path. Before this round of
       changes the tops missed by -499 ps (G) and -667 ps (C) with ideal
       clocks, and their estimates by 159 and 147 ps, on paths from
       ``rst_n`` that the registered reset removed, from the operand
       collector into the pipes, which the pipes' input registers removed,
       and inside the FPU, where the products are now summed in carry-save
       form with prefix adders. The I-cache address path ends in a net that
       carries one address bit to 32 macros and that this timing leaves
       unbuffered, which alone takes about 1.1 ns. A register of that
       address per group of macros, loaded from the fetch's next-state
       logic, would need the fetch pick a cycle ahead and is not done.
   * - Register file hold at its input ports
     - ``ceu_regfile`` misses hold. Each macro's enable and read row come
       from the ``rd_req`` and ``rd_row`` ports through one multiplexer
       (about 1,150 macro pins), and the clock tree to the 128 macros is
       400 to 800 ps deep, while a port may change 50 ps after the edge.
       Writes are now staged, so the write data, enables and rows of the
       macros come from the unit's own registers. Three layouts were made
       (``make pnr-ceu_regfile``). With a 2 um macro halo, hold repair after
       the clock tree stopped at -502 ps, and with an 8 um halo at -480 ps
       after the clock tree and -514 ps after global routing, both on the
       earlier RTL and stopped before detailed routing. The layout of the
       staged register file routes with no violation and meets setup at
       both corners (102 ps at WC, 758 ps at BC), but misses hold by 391 ps
       at WC and 218 ps at BC. Registering the read as well would add a
       cycle to every operand read. A fix needs the register file and the
       operand collector laid out as one unit, so that the macro inputs
       come from registers on the same clock tree, or port budgets that
       follow the clock tree of a balanced top level, which is a change of
       the budgets and is not made here.
   * - L1 laid out part by part
     - ``ceu_lsu_l1`` (172,636 cells after synthesis, 53 macros) is past
       40,000 cells, so ``make pnr`` lays out its nine parts one by one
       (``L1_PARTS`` in the Makefile). ``ceu_lsu_l1_array`` (57,190 cells,
       32 macros), ``ceu_lsu_l1_input`` and ``ceu_lsu_l1_cmd`` pass.
       ``ceu_lsu_fill``, ``ceu_lsu_l1_piece``, ``ceu_lsu_l1_replay``,
       ``ceu_lsu_gatom`` and ``ceu_lsu_miss`` route with no violation and
       meet hold, but miss setup at both corners on a path from an input to
       an output port (see the next row). At the slow corner these are
       ``serve_allow`` to ``serve_read_valid`` (182 ps short), ``look_drop``
       to ``done_take`` (206 ps), ``start_valid`` to ``take_start``
       (337 ps), ``write_seq`` to ``write_data`` (413 ps) and
       ``lead_entry`` to ``lead_out`` (561 ps). ``ceu_lsu_wtab`` (25,632
       cells, 19 macros of its payload RAM) does not close in detailed
       routing: 1,836 violations were left with a 40 % core and 2,095 with
       a 25 % core, nearly all on M4 near the macro pins, so extraction
       refuses both layouts, the part is not timed and its equivalence was
       not run. The routed netlist of every other part is proved equal to
       its RTL. The stage registers and lookup decisions of ``ceu_lsu_l1``
       itself, which join the parts, are not laid out alone. A layout of
       the whole L1 of the current RTL, made once for comparison, ended
       detailed routing with 2,634 violations and unrouted nets, and the
       whole-block layouts of the earlier L1 left 2,194 and 1,970.
   * - Paths between the L1's parts
     - Laid out alone, each part takes the port budgets of ``syn/ceu.sdc``,
       so a path through a part from an input to an output port has no time
       left, although inside ``ceu_lsu_l1`` both of its ends are registers
       of other parts. By the synthesis estimate (``make synth-BLOCK``),
       ``ceu_lsu_l1_cmd`` (5,661 cells) and ``ceu_lsu_l1_input`` (7,716)
       meet 3.0 ns with 365 ps and 651 ps to spare, and ``ceu_lsu_l1_array``
       with 1 ps, on its lookup data output. The other parts have such
       paths: ``ceu_lsu_wtab`` (25,632 cells, 19 macros) ``look_line`` to
       ``open_this`` and ``open_other`` (377 ps short) and ``wr_space`` to
       ``start_mask`` (285 ps), ``ceu_lsu_miss`` (28,144 cells, 2 macros)
       ``fill_entry`` to ``fill_head`` (358 ps), ``serve_read_slot`` to
       ``serve_next`` (356 ps) and ``lead_entry`` to ``lead_out`` (356 ps),
       ``ceu_lsu_gatom`` (24,840 cells) ``update_seq``, ``piece_seq`` and
       ``write_seq`` to the line data that each selects (238 ps),
       ``ceu_lsu_l1_replay`` (4,388 cells) ``req_slot`` to ``take_new``,
       ``tag_slot`` to ``tag_squash`` and ``look_request`` to ``take_pop``
       (180 ps), ``ceu_lsu_l1_piece`` (10,945 cells) ``done_valid`` to
       ``done_take`` (52 ps) and ``ceu_lsu_fill`` (7,983 cells)
       ``serve_allow`` to ``serve_read_valid`` (28 ps). The array and the
       miss table now register the tag stage's key themselves, which
       removed their worst such paths (``look_line`` to ``look_data``,
       695 ps short, and ``look_region`` to ``look_wait``, 457 ps). The
       others need a register moved across a part boundary in the same way,
       or the parts joined into one block, which has not been done. With
       ideal clocks the write table also misses by 698 ps inside, from its
       state registers through the free-entry pick to ``free_index`` and the
       fields of the free entry, on nets of fanout 23 to 62 that synthesis
       leaves unbuffered, and the array misses by 33 ps from ``update_set``
       to its ``data_ok_reg``.
   * - ``ceu_lsu_l1`` margin with ideal clocks
     - ``make synth-ceu_lsu_l1`` meets 3.0 ns with 109 ps to spare with
       ideal clocks (46 ps by the layout estimate). Each write table entry
       now keeps its drain state in a register of its own, loaded from the
       context states a cycle ahead, and write responses are registered with
       their entry before they are applied, so neither reaches an entry's
       state register through the wide net of fanout 41 that had put the
       drain path between 251 ps short and 194 ps to spare in earlier runs.
       The 20 worst endpoints with ideal clocks are the write table's
       ordering registers (``after_reg``), from the lookup stage's line.
       This margin was measured in one run.
   * - ``ceu_lsu`` at 3.0 ns with ideal clocks
     - ``make synth-ceu_lsu`` was last run before the registered reset was
       merged, when it missed 3.0 ns by 146 ps by the estimate and by
       439 ps with ideal clocks, on ``rst_n`` to ``in_ready``. That path is
       gone, because the unit's ready is no longer gated by reset, but the
       unit has not been synthesized again since, so its figure is not
       known. None of the 86 endpoints that missed then was in the L1.

Checks not yet run
------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Check
     - Reason
   * - Routed-netlist equivalence and the gate-level test of ``make pnr``
     - Each routed netlist is proved equal to its RTL with the macros as
       black boxes (``make equiv-BLOCK``), for the units that were routed:
       see the README. The FPU of the C variant is proved part by part, as
       it is laid out: its FP32 lane and its FP64 datapath. Its registers
       outside these parts (the input register's state, the wait rule, the
       tags and the result select) are neither laid out nor proved after
       layout. The G variant's FPU, which is laid out and proved whole,
       holds the same registers except those for FP64. An undecided proof
       fails ``make pnr``. A planted gate change in the routed netlist of
       ``ceu_arbiter`` was found not equivalent. The gate-level test
       (``make gate-sim``) runs the synthesized netlist of each top, not the
       routed one, because the tops are not laid out as a whole. It checks
       the completion beats and the stored results of four warps, and that
       every control output is known after reset, but not every retired
       instruction, because the testbench's retire monitors bind to modules
       that the flat netlist no longer has.
   * - Top-level tests on the macro models in CI
     - ``make test-macros`` reruns the top-level tests on the simulation
       models of the RAM macros outside CI, because it takes about as long as
       ``make test`` again. CI runs the wrapper test on both bodies
       (``unit-ram``, ``unit-ram-macros``).

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Item
     - Description
   * - Load-store throughput
     - The two load-store collector units hold each instruction for about
       4.3 cycles, which caps the load-store port at about 0.47 instructions
       per cycle, for L1 hits as for misses. Unit-stride loads reach 30.1
       bytes per cycle (``mem-bandwidth``), above the 24-byte target. A trial
       with four collector units gave 0.82 per cycle for L1 hits, but the
       architecture provides two.
   * - Share rule and slow memory
     - The share rule applies whenever 64 load-store instructions are in
       flight, and it cannot tell a memory path that queues from one that is
       only slow. With a long latency and no queueing, a context that takes
       part but lags in grants because its own warps wait on their loads
       still holds the contexts ahead of it to its rate, and the port can
       then idle while they have ready warps. ``drr-lsu`` relies on this
       behaviour, and ``mem-share-light`` is not affected because its light
       context never reaches half its quota and so never takes part.
   * - Fairness margins
     - ``drr`` passes with its worst 10,000-cycle window 4.63% off the
       weight share on the FPU port and 4.00% on the integer port, close to
       the 5% limit. They were 3.27% and 2.40% before this round's changes
       to the scheduling units, the pipes and the writeback, and the cause
       of the change was not traced. ``drr-lsu`` passes at
       2.80%, after 4.19% and 4.33% in earlier versions. A further change of
       the issue timing can push either test over the limit.
   * - Global instructions behind a busy L1
     - A global instruction that the L1 cannot take (all miss entries in
       use, or the replay queue full) waits in the address unit, and SLM and
       message instructions of every context wait behind it in the
       collectors. This is the memory path's own limit, which the share rule
       divides by weight, but it is not a destination hold.
   * - RTWRITE and sampler responses
     - An RTWRITE can wait in the message unit's input stage, and so hold
       the next message at the load-store collector output, while a sampler
       response is writing its registers, because both retire on one port.
       The wait lasts as long as those writes wait for a register bank.
   * - SLM credits
     - Issue counts an SLM credit back when an instruction leaves the SLM's
       input, which ``ceu_lsu`` tracks from the SLM's handshake. This relies
       on the SLM keeping ``in_ready`` high, once raised, until it takes an
       instruction, which the SLM checker's ``a_ready_kept`` asserts. The
       port checker's ``a_slm_never_waits`` fails if the address unit ever
       waits for the SLM queue.
   * - Address unit and return unit rates
     - The address unit allocates the table entry that was offered in the
       cycle before, so it passes at most one instruction every second
       cycle, and ``unit-lsu-front`` measures 0.499 unit-stride loads per
       cycle. The return unit takes a piece only while one of its two stages
       is empty, so by reasoning it takes at most two pieces of one write in
       three cycles. For instructions of one piece both rates are above the
       load-store port's limit of about 0.47 instructions per cycle (see
       "Load-store throughput"), and ``mem-bandwidth`` measures 30.07 bytes
       per cycle, where it measured 30.17 before the two units took their
       outputs from registers.
   * - SLM zeroing holds every context
     - While an ENABLE zeroes a context's window, SLM instructions of every
       context wait, not only those of the context being enabled.
   * - Partial SLM stores
     - A store that writes part of a 4-byte bank word reads, merges and
       rewrites the word, so it takes an extra bank cycle, because the RAM
       macros have no byte mask.
   * - Message unit throughput
     - The message unit takes at most one sampler response every 14 cycles
       and holds one packet per stream. Its input stage takes at most one
       instruction every second cycle. Issue grants a message only into an
       empty packet buffer with no other message of its stream on the way,
       so by reasoning each stream takes at most one message per packet time
       plus the eight or so cycles from grant to the unit. This was not
       measured. No top-level test runs more than two SAMPLEs of one warp
       in flight.
   * - APB commands judged in the setup phase
     - The control block decides a write's legality in the APB setup phase.
       A header accepted for a context in the setup cycle of a legal
       ``DISABLE`` lets the write end without ``PSLVERR`` while the context
       stays ENABLED, so software must read ``CTX_STATE`` to see whether the
       command took effect. No test covers that cycle, nor a fault in the
       setup cycle of a legal ``KILL`` or ``DISABLE``. The assertion
       ``a_disable_empty`` of the control block's checker guards the first.
   * - Sampler that never answers
     - A SAMPLE whose response never comes holds its warp, and a drain of its
       context waits for it without limit. The specification makes an answer
       the sampler's duty, and there is no time-out.
   * - L1 replays
     - A load that waits for an open write or a miss entry is replayed
       through the tag stage until it can proceed, which takes pipeline
       slots from other requests.
   * - L1 fill stage mark on invalidation
     - The fill stage adds two events of the response register cycle to the
       line's mark, a write sent to the line and an invalidation of the
       context. ``unit-lsu-pipe_fill_stage_inval`` moves a single-line
       fill's response over 16 cycles against an invalidation and passes.
       With the invalidation term alone removed from a copy of the RTL, it
       fails in one of its 16 runs (a later load hits the stale line), while
       ``mem-random-1``, ``mem-random-2``, ``mem-random-1-c`` and
       ``cov-inval-fill`` still pass. The unrequested line of a region
       burst is not timed against an invalidation.
   * - Arbiter wait bound
     - Proved by PDR only at reduced size (four warps, two contexts, weights
       2:1, charges 1 to 3). The bound derived for full size, which the
       concurrent assertion carries, is sound but loose (57,808 cycles for a
       weight-1 context).
   * - Assumptions of the load-store proofs
     - The miss-table, return-unit and write-table proofs assume the
       behaviour of the L1 lookup stage, the address unit and the memory
       side (``doc/formal.rst``). Those assumptions are checked only by
       concurrent assertions in simulation, not proved.
   * - Unit-test models of SIMT control and the arbiter
     - Written by the designer of the same RTL, so they are not independent.
       The top-level ISA model, which also checks every control instruction,
       was written from the specification by a verifier who did not read
       the RTL.
   * - Registered scoreboard ready
     - ``ready`` of the scoreboard is judged from the head of the cycle
       before, so an instruction that arrives in an empty instruction buffer
       is requested one cycle later than the same check made in its own
       cycle would allow. ``benchmark`` gives 87.0% FPU and 96.9% integer
       busy with it and the other registered outputs. A warp's registered ready is also high in its grant
       cycle and in the first cycle of a drain. Its arbiter drops it in the
       grant cycle by a register, and ``ceu_core`` masks it with the context
       state, which puts a lookup of the context state between the
       scoreboard and the arbiters.
   * - Load-store port promise formed in the core
     - The load-store issue stage's ``port_ready`` is formed in
       ``ceu_core`` from its held count, the collector's ``iss_ready`` and
       the grant, because a registered promise moved ``drr-lsu`` to 5.14%
       off the weight share (15 windows outside 5%). That makes a path
       between units, from the operand collector through ``ceu_core`` into
       the load-store arbiter, which only the timing of the tops covers.
   * - Dispatch places one warp at a time
     - Dispatch builds one warp at a time. Its zero fill now writes one
       register per bank and cycle, and a warp launches within the bound of
       the interface document (``launch-time``), but workgroups of many
       large warps still launch one warp after another.
   * - Thin timing margins
     - By the synthesis estimate, ``ceu_fpu_dp`` has 7 ps to spare,
       ``ceu_wb`` 12 ps, ``ceu_ipu`` 14 ps and ``ceu_g_top`` 17 ps
       (``make synth-BLOCK``). After layout ``ceu_ifetch`` meets hold at the
       fast corner with 3 ps to spare (``make pnr-ceu_ifetch``).
   * - Eight result buffers per ALU port
     - With the registered pipe inputs, the staged register writes and the
       collector's registered view of the free flags, a result buffer is
       held long enough that four per port held the FPU at 84.6% busy in
       ``benchmark``. Each port now has eight, which makes ``ceu_wb``
       40,941 cells and widens the pipe tag by one bit. The architecture
       asks for at least four.
   * - RAM macro models
     - The models in ``dv/macros/`` are written from the pin lists and
       timing arcs of the PDK's views, which say nothing of a read of the
       word that the same edge writes on ``fakeregfile_128x64``. The model
       returns the old data there, as the flop body does. A probe of eight
       top-level and unit tests (among them ``mem-random-1``,
       ``mem-random-2`` and ``unit-lsu-random-a``) found such reads only on
       the L1 tag arrays, which are small enough to stay in flops. Other
       tests were not probed.
   * - Unknown read data in two-state runs
     - The flop body of the RAM wrappers shows X outside the cycle after a
       read only in four-state simulation. The tests that start
       ``ceu_core`` from a random state run it in two states, and Verilator
       does too, so there a reader of held data can see a value instead.
   * - RCP accuracy margin
     - The worst RCP error sampled is 0.74 to 0.86 ulp against the 1 ulp
       bound. It was sampled, not checked over every input.
   * - Assumptions of the mutant proofs
     - The miter that proves M44 equivalent assumes the data master's rule
       that a write or exclusive read response names a transaction it has
       outstanding. It also assumes three rules of the L1 at the write
       table's inputs, which no proof covers: a command names an entry that
       the L1 reserved, the atomic unit answers only a sequence it was
       loaded for, and a completion piece is taken only when offered. The
       miter that proves M26 equivalent assumes that a warp is granted only
       after its slot was launched, which no proof covers either.
   * - Memory checks of the testbench
     - Each load is checked on its own against the states of its aligned
       8-byte pair that some interleaving of the epoch's writes passes
       through at the load's place in its warp's program order. Loads that
       no single interleaving explains together are accepted, for example
       two loads of one warp that see a word's newer value and then its
       older one. Pairs are searched one at a time, so the order of writes
       to different pairs is not checked.
   * - Cases run at the load-store unit's ports
     - The ``same-cycle tag`` and ``same-cycle lookup`` steps of the ordering
       cases cannot be placed from the ports, so each such case is run 16
       times with the read response moved over 16 consecutive cycles. A step
       waits up to 64 cycles for its transaction before it is deferred.
   * - CI time on two cores
     - ``.ci/run`` with ``CI_JOBS=2``, pinned to two cores of an eight-core
       machine, took 2,533 s in an earlier version, within the hour but over
       the half-hour aim. It has not been timed on two cores since. The last
       full run, with seven jobs on the eight-core machine, took 1,246 s,
       with ``occupancy`` (742 s), the coverage runs (675 s) and the share
       proof (587 s) the longest steps.
   * - Coverage run time
     - ``make coverage`` with ``COV_JOBS=3`` took 410 s on a machine shared
       with other jobs, of which the G build took 194 s and the C build
       139 s, against an aim of about 10 minutes on two cores. The builds
       are compiled at -O1 and -O0 to keep them that short, and the long
       tests of ``make test`` are left out of the coverage run (see the test
       plan).
   * - Load-store unit testbench under coverage
     - Not run under coverage, to save its build. The top-level tests hit
       every ordering bin of the test plan without it.
   * - Covergroup counts of the coverage tool
     - Covergroups in a module bound to each of several instances came out
       of the coverage tool with counts from uninitialized memory, which
       made empty bins look hit. Every cover module is therefore bound to a
       module with one instance, and ``coverage-bins`` fails on any count
       above 100,000,000. A corrupt count below that limit would not be
       caught.
   * - Cover points that approximate their scenario
     - ``nested_loops_at_limit`` counts loop frames on the stack, not
       whether those loops diverged. ``loads_while_other_slm_atomics_meet``
       takes another context's SLM atomics on one bank within the 64 cycles
       before the kill. ``r1_load_waits_write`` does not tell an open atomic
       from an open store, so rule 7 has no bin of its own. The kill bins
       sample the work outstanding when the APB kill is written.
   * - Lines of constant functions
     - The coverage tool counts the lines of the constant functions of
       ``ceu_fpu_mul`` (14 lines and 4 branches), which size its adder tree
       at elaboration, as never run. They are left in the totals, with no
       exclusion.
   * - Unit file lists
     - The file lists of single units (for example ``rtl/fpu/fpu.f``) are
       parts of ``rtl/common.f`` and do not build alone.
   * - AXI responses as reset ends
     - No test offers a beat on the fetch or data read channels or the write
       response channel in the first cycle with ``rst_n`` high. A fabric reset
       with the block cannot offer one there, and a response with nothing
       outstanding breaks the rule that the data master's unit checker
       (``a_r_open``, ``a_b_open``) holds the fabric to. The interface gives no
       outcome for such a beat on the fetch channel. The port reset checker
       still judges these channels in every cycle of every reset.
   * - Unit checkers and a one-cycle reset
     - A unit's own ``rst_n`` is the core's reset register, which is low for
       a single cycle when the block's ``rst_n`` is low for one cycle. An
       assertion with ``disable iff (!rst_n)`` sees that register after the
       edge, so an attempt that starts in that cycle is not disabled.
       ``reset-mid`` tripped the hold checks of issue and the collectors and
       the latency check of the FPU this way, and those now also take the
       sampled ``rst_n`` in their antecedent. The other checkers of
       ``dv/chk/`` (about 380 assertions under ``disable iff (!rst_n)``) were
       not reviewed for the same case.
