Known issues
============

This list holds every feature not yet built, every target not yet met or
measured, every check not yet run, and every weakness found by a probe or by
reasoning, each with its reason. A test that fails is run by ``make test`` and
reported as an expected failure when it is named in
``dv/known_failures.txt``, and is then listed under "Checks that fail" below.

Checks that fail
----------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Check
     - Reason

   * - ``drr-loops``
     - Four contexts at weights 4:2:1:1, four warps each, run short loops of
       FFMA and IMAD under random 50% guards with an IF/ELSE in each
       iteration, so every warp waits for a redirect several times an
       iteration. Context 0 (weight 4) run alone fills only 32.7% of the FPU
       port and 54.7% of the integer port (``dv/tests/run.sh drr-loops +SOLO``), so
       no arbiter can give it half of the FPU port. The 4:2:1:1 target is
       stated for saturating contexts, and this test is not such a case.
       Every 10,000-cycle window is outside 5% (worst 32.82% off on the FPU
       port and 26.85% on the integer port, ``make test-drr-loops``).
       Context 0 has a ready warp with the port ready in 11.3% (FPU) and
       15.0% (INT) of the cycles and is never passed over for another
       context then. The arbiter checker asserts that the holder of the turn
       is granted whenever it has a ready warp and deficit left.
       ``drr-loops-full`` runs the same shape with contexts that saturate
       both ports and passes, and ``drr-latency`` shows that the other
       contexts split what context 0 leaves by their weights.

Targets not yet met or measured
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Target
     - State

   * - 333 MHz after place and route
     - ``make pnr`` passes on this version: each of its 24 blocks routes with
       no violation, meets setup and hold at both corners and is proved
       equal to its RTL, and the gate-level test passes on the synthesized
       netlist of each top. The figures are in the README. The tops are not
       laid out as a whole, so a path between two units is timed only by the
       port budgets of ``syn/ceu.sdc``, and the synthesis of the tops still
       misses the clock with ideal clocks (see the next row). The C variant's
       FPU is laid out as its FP32 lane and its FP64 datapath, and its
       registers outside these parts are neither laid out nor proved after
       layout.

   * - Paths from input to output ports
     - The port budgets of ``syn/ceu.sdc`` give the sender and the receiver
       of a connection one period between them, so a path through a block
       from an input port to an output port has no time left and must be
       registered in the RTL. The load-store issue stage forms the load-store
       port's ``port_ready`` from the collector's ``iss_ready`` and the
       grant, which is such a path inside ``ceu_issue``. ``make
       synth-ceu_issue`` builds the FPU's issue stage. ``make synth`` also
       synthesizes the load-store issue stage on its own, as a unit of the
       stitched tops, and that run misses its own layout estimate by 72 ps on
       this path. Its summary line is printed as ``INFO``, because the path
       is timed from register to register in the stitched tops, where it
       meets. The operand collector, cut into its parts, has
       such paths between them (``make pnr-ceu_opcoll_feed`` and the other
       part targets, outside ``make pnr``), so it is laid out whole.

   * - Paths over the period in the synthesis of the tops
     - ``make synth`` misses the clock at both tops with ideal clocks and
       unbuffered nets, while the layout estimate meets it, so it does not
       pass. In the last run of ``make synth-ceu_g_top`` (971,344 cells) the
       estimate has 11 ps to spare and the worst slack with ideal clocks is
       -83 ps, on 10 endpoints: the SFU's second multiply, the L1 write
       table's free pick, the load-store share unit and the atomic units of
       the L1 and the SLM. In the last run of ``make synth-ceu_c_top``
       (944,665 cells) the estimate has 7 ps to spare and the worst slack is
       -138 ps, on 478 endpoints: the L1's global atomic unit from its ALU
       into its line register (331, worst -122 ps), the I-cache fill
       registers from the fetch's PC (129, worst -138 ps), the write table's
       state (17) and the FP64 FMA (1). Every group that the previous version
       listed (the write table's entry-to-entry state, SIMT control from
       ``ex_slot_reg``, dispatch's live-warp counts and the SLM's atomic
       unit) is gone from both tops, and each unit on the list now has
       margin in its own synthesis with ideal clocks: ``ceu_lsu_l1`` 101 ps,
       ``ceu_ipu`` 171 ps, ``ceu_simt`` 191 ps, ``ceu_dispatch`` 195 ps,
       ``ceu_ifetch`` 209 ps and ``ceu_lsu_slm`` 228 ps (``make
       synth-BLOCK``). The flat synthesis of a top still loses 200 to 350 ps
       on paths that lie inside one unit, and other paths fail in each run.
       The best figures seen, on branches of this version's RTL before they
       were merged, were -30 ps (G) and -83 ps (C). A trial in which
       synthesis aimed at 93% of the period met the estimate with 223 ps (G)
       and 232 ps (C) to spare and still missed with ideal clocks, by 130 ps
       on the write table's free pick (G) and 38 ps on the global atomic
       unit's line register (C). The line register missed in three of these
       four runs and the free pick in both runs of ``ceu_g_top``, so they are
       the next paths to restructure. This is recorded as a miss after more
       than two attempts. Building the tops from the units' own netlists,
       which the port budgets time as they are, was not tried.

   * - Paths between the L1's parts
     - The L1 is laid out whole. Its parts other than the arrays are not laid
       out alone, because each keeps paths from an input to an output port
       that the port budgets leave no time for, while inside ``ceu_lsu_l1``
       both ends of such a path are registers of other parts. For example,
       ``make synth-ceu_lsu_miss`` misses the layout estimate by 358 ps
       (-547 ps with ideal clocks), and every one of its 51 failing endpoints
       is an output fed from an input. The arrays alone at full size
       (``ceu_lsu_l1_array``, 57,190 cells, 32 macros) route with no
       violation, meet setup and hold at both corners (WC 73 ps and 67 ps,
       BC 716 ps and 19 ps) and are proved equal to their RTL
       (``make pnr-ceu_lsu_l1_array``, ``make equiv-ceu_lsu_l1_array``).

   * - ``ceu_lsu_l1`` margin with ideal clocks
     - ``make synth-ceu_lsu_l1`` meets 3.0 ns with 101 ps to spare with ideal
       clocks and 75 ps by the layout estimate, against 100 ps aimed at for
       both. The write table's reservation and free pick are registered, and
       its payload's write enable has a register of its own. Runs of nearly
       the same logic gave between 56 ps and 120 ps with ideal clocks. The
       late paths that remain are the global atomic unit's line write and
       the L1's context-busy outputs.

   * - ``ceu_lsu`` at 3.0 ns with ideal clocks
     - ``ceu_lsu`` now holds instances and wires only. ``make synth-ceu_lsu``
       was not run in this version, so the timing of the paths between its
       parts is known only from the tops.

Checks not yet run
------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Check
     - Reason

   * - Routed-netlist equivalence and the gate-level test of ``make pnr``
     - Each routed netlist is proved equal to its RTL with the macros as
       black boxes (``make equiv-BLOCK``). The proofs of ``ceu_lsu_l1`` and
       ``ceu_lsu_l1_small`` take the stages of their synthesis as hints.
       Earlier proofs of the full-size L1 without them gave no answer in 30
       minutes, and whether the hints alone made the difference was not
       checked. The
       proof of ``ceu_opcoll`` had given no answer while its load-store offer
       could read past its last collector unit, which was fixed. The
       gate-level test (``make gate-sim``) runs the netlist of each top that
       ``make synth`` stitches from its units' netlists, not a routed one,
       because the tops are not laid out as a whole. It checks the
       completion beats and the stored results of four warps, and that every
       control output is known after reset, but not every retired
       instruction, because the testbench's retire monitors bind to modules
       that the netlist no longer has. Neither the stitched netlist of a top
       nor its unit netlists are proved equal to the RTL. ``make pnr``
       proves the routed netlists of its blocks, and a unit that a top
       instantiates with parameters of its own (``ceu_fpu`` with
       ``VARIANT=1'b0``, the load-store issue stage, the L1 with its sizes)
       is synthesized again for the top under its own box name.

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
     - The load-store port has three collector units, one more than the plan
       gives. Each unit is held for at least five cycles since the register
       file's read takes two cycles from its grant, and with two units
       ``drr-lsu`` measured 29.46% off the weight share and
       ``mem-bandwidth`` 24.40 bytes per cycle. With three, unit-stride loads
       reach 30.40 bytes per cycle (``mem-bandwidth``).

   * - Turn of a context below its share
     - Read from ``ceu_arbiter``, not measured by a test: a context that
       cannot fill its share keeps the turn only while its deficit stays
       positive, so a burst of its own grants that spends its two quanta
       before the next addition passes the turn on. A holder whose last warp
       has retired keeps the turn through a decision that adds the quanta,
       because the refilled deficit is counted before it is cleared. That
       holder is never granted, and the turn passes at the next decision
       that adds none. ``drr-latency`` saw no cycle in which context 0 was
       passed over with a ready warp on either ALU port.

   * - Saturation margin of ``drr-loops-full``
     - Each context of ``drr-loops-full`` fills 92.1% to 92.6% of the FPU
       port alone, against the 90% that the test requires, so a change that
       adds a cycle to a redirect or a loop can make the test fail its
       saturation check rather than its fairness check.

   * - Share rule and slow memory
     - The share rule applies whenever 64 load-store instructions are in
       flight, and it cannot tell a memory path that queues from one that is
       only slow. With a long latency and no queueing, a context that takes
       part but lags in grants because its own warps wait on their loads
       still holds the contexts ahead of it to its rate, and the port can
       then idle while they have ready warps. ``drr-lsu`` relies on this
       behaviour, and ``mem-share-light`` is not affected because its light
       context never reaches half its quota and so never takes part.

   * - Share rule and global credits
     - A global instruction waits at issue while the eight credits of the
       address unit's global queue are in use. A context that takes part in
       the share rule but is held by the credits still holds the contexts
       ahead of it to its weight. ``mem-slm-miss-full`` measures 96.9% of
       the SLM rate alone beside a context that holds every miss entry, but
       a second context that saturates the port by itself would not keep
       75% of its rate alone there. Six credits left ``drr-lsu`` at 8.05%
       and four at 5.45%.

   * - Fairness margins
     - The drift of ``drr`` from 3.27% to 4.63% came from quanta handed to
       the next context whenever the served context had no ready warp for a
       cycle, while it still had deficit left. The registered scoreboard
       ready made such gaps more frequent. Over 100,000 FPU cycles the
       weight-1 contexts received about 5% more quanta than their weights
       give. With the amended arbiters ``drr`` passes at 2.56% (FPU) and 1.76%
       (integer), and ``drr-lsu`` at 3.36%, where it was 2.80% before this
       version. The cause of the ``drr-lsu`` change was not traced.

   * - RTWRITE and sampler responses
     - An RTWRITE can wait in the message unit's input stage, and so hold
       the next message at the load-store collector output, while a sampler
       response is writing its registers, because both retire on one port.
       The wait lasts as long as those writes wait for a register bank.

   * - SLM credits
     - Issue counts an SLM credit back when an instruction leaves the SLM
       queue of the address unit, and a global credit when one leaves its
       global queue. The port checker's ``a_slm_never_waits`` and
       ``a_glb_never_waits`` fail if the address unit ever waits for either
       queue.

   * - Address unit and return unit rates
     - The address unit allocates the table entry that was offered in the
       cycle before, so it passes at most one instruction every second
       cycle, and ``unit-lsu-front`` measures 0.499 unit-stride loads per
       cycle. The return unit takes a piece only while one of its two stages
       is empty, so by reasoning it takes at most two pieces of one write in
       three cycles. ``mem-bandwidth`` measures 30.57 bytes per cycle with
       both. Whether ``unit-lsu-front``'s figure still holds with the global
       and SLM queues of the address unit was not measured again.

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
     - A ``DISABLE`` whose setup cycle sees a header of the context in
       dispatch, or a fault of it, is refused. A fault reported in the access
       cycle of a legal ``DISABLE`` still wins, so the write ends without
       ``PSLVERR`` while the context drains. No unit is known to raise one
       there, because a fault needs a live warp or a header, which the setup
       cycle excludes. This was reasoned, not tested. ``a_disable_empty`` and
       ``a_disable_unclaimed`` guard the rule, and ``apb-disable-header``,
       ``apb-disable-fault`` and ``apb-kill-fault`` cover the setup cycle.
       A quota fault in the access cycle of a legal ``DISABLE`` cannot be
       placed from the ports, because its header is decided on in the setup
       cycle, which refuses the write by itself. The interface does not say
       whether a fault of a context that already reads DISABLED is recorded
       and raises ``irq``. It is, and ``apb-disable-fault`` reports it
       without judging it.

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
       2:1, charges 0 to 3, so zero-cycle instructions are allowed;
       ``make formal-arbiter``). The bound derived for full size, which the
       arbiter checker asserts in every top-level test, is sound but loose:
       25,248 cycles for a weight-1 context at 4:2:1:1. ``drr-empty``
       measures 121 cycles.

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
     - The scoreboard forms each port's request from the head of the cycle
       before, masked by the context state, and registers it, so an
       instruction that arrives in an empty instruction buffer is requested
       one cycle later than a check in its own cycle would allow. After a
       ``KILL``, each port can still grant one instruction of the context in
       the first cycle in which ``CTX_STATE`` reads DRAINING. It runs to
       completion and the drain waits for it, as the interface document
       says. No test places a grant in that cycle on purpose.

   * - Load-store port promise
     - The load-store port's ``port_ready`` is formed combinationally in the
       load-store issue stage from its held count, the collector's
       ``iss_ready`` and the grant, because a registered promise moved
       ``drr-lsu`` past 5%. It is a path from an input to an output of
       ``ceu_issue``, which only the timing of the tops covers (see Paths
       from input to output ports). Registering it was not tried again in
       this version.

   * - Dispatch places one warp at a time
     - Dispatch builds one warp at a time. Its zero fill now writes one
       register per bank and cycle, and a warp launches within the bound of
       the interface document (``launch-time``), but workgroups of many
       large warps still launch one warp after another.

   * - Thin timing margins
     - By the synthesis estimate, ``ceu_opcoll`` has 4 ps to spare
       (``make synth-ceu_opcoll``, 233 ps with ideal clocks) on its outputs
       to the pipes (``int_feed_pred``, ``fpu_feed_a``,
       ``fpu_feed_lane_en``), whose select nets drive 77 to 229 loads that
       the estimate leaves to layout. Three attempts gave 35 ps, 0.5 ps and
       4 ps, against the 100 ps aimed at, and after layout these paths meet
       WC setup with 163 ps. After layout ``ceu_regfile`` meets hold at the
       fast corner with 3 ps to spare (``make pnr-ceu_regfile``) and
       ``ceu_ifetch`` with 6 ps. ``benchmark`` gives 85.2% FPU busy, close
       to the 85% target, because each operand read takes one cycle more
       since the register file's macro pins are driven from registers.

   * - Register write ready in reset
     - ``wr_ready`` of the register file is not gated by its reset register,
       so a writer can hand over a write in the first cycle of a reset,
       which is then dropped. This is an interface between units, both ends
       of which are reset at the same edge. Gating it made the writers' hold
       checkers fail on a one-cycle reset.

   * - Address unit size
     - ``ceu_lsu_agu`` holds eight queue words of about 1,600 bits for its
       global and SLM queues, which makes it 66,410 cells in synthesis, up
       from 16,735 before the queues. It routes and passes at both corners
       (``make pnr-ceu_lsu_agu``).

   * - Miss table of the reduced L1
     - ``unit-lsu-random-small`` runs the L1 at 32 sets, 16 miss entries and
       8 write-table entries, the sizes of ``make pnr-ceu_lsu_l1_small``. A
       probe that was not kept found that its miss table never fills there
       (at most 13 of 16 entries in a run of its other stream), while the
       write table is full for 32,240 cycles. The full-table path of the
       miss table is tested at full size only.

   * - SIMT control macro pin edges
     - ``make pnr-ceu_simt`` routes with no violation at 40% utilization, and
       trials at 35% and 45% did too. A trial at 30% left 397 violations at
       one pin edge of the stack RAM's ``fakeregfile_128x64`` macros, the
       same kind of fault that the full-size L1 had at the same macro, so
       the layout depends on where the placer puts those macros. No macro
       placement script gives their pin edges a channel, as
       ``syn/pnr/l1_macros.tcl`` does for the L1.

   * - FMA normalising shift
     - A planted +1 in the FMA's right-shift normalising amount (mutant M55)
       passes ``unit-fpu-g`` and ``unit-fpu-c``, also with the vectors whose
       exact product lies far below the smallest subnormal, which take that
       shift 414 times (FFMA) and 938 times (DFMA). Every result that takes
       the right shift rounds to a signed zero whatever the amount, so no
       vector can catch it, and ``make formal-mutants`` proves M55
       equivalent by k-induction at the FP16, FP32 and FP64 widths. Whether
       the right shifter can be removed was not checked.

   * - Eight result buffers per ALU port
     - With the registered pipe inputs, the staged register writes and the
       collector's registered view of the free flags, a result buffer is
       held long enough that four per port held the FPU at 84.6% busy in
       ``benchmark`` in an earlier version. Each port has eight, which makes
       ``ceu_wb`` about 41,000 cells and widens the pipe tag by one bit. The
       architecture asks for at least four.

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
       machine whose other cores ran layouts and synthesis, passed all 214
       checks in 4,399 s, against the half-hour aim. Its longest steps were
       the mutant proofs (984 s), the share proof (932 s), the coverage run
       (931 s), ``occupancy`` (578 s) and the miss-table proof (425 s).
       Nothing was shortened to meet the aim.

   * - Coverage run time
     - The coverage run of ``make ci`` took 1,229 s with six jobs on a
       machine shared with other jobs, against an aim of about 10 minutes
       on two cores. The builds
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
     - A unit's own ``rst_n`` is its reset register, which is low for a
       single cycle when the block's ``rst_n`` is low for one cycle, and the
       unit's state is cleared only at the edge that ends that cycle. Every
       assertion of ``dv/chk/`` is therefore disabled while the reset
       register is low and for one cycle after it rises (``in_reset``), so
       the first cycle after a reset is not checked by the unit checkers. The
       port reset checker still judges every port in that cycle.
