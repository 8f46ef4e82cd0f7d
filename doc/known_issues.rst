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
       Every 10,000-cycle window of both ALU ports is outside 5% (worst
       21.34% off on the FPU port and 15.11% on the integer port,
       ``make test-drr-loops``). The arbiter keeps the quanta back for a
       context with deficit left whose warps are briefly not ready, but it
       waits for that context only while its pipe has at least 8 cycles of
       work queued, and otherwise lends the cycle to a ready context. The
       earlier arbiter waited also with the pipe running dry, and measured
       8.88% and 2.09% here, at the cost of about 15 points of pipe busy in
       ``benchmark-ctx-a``. The arbiter checker asserts that the holder of
       the turn is granted whenever it has a ready warp and deficit left.
       ``drr-loops-full`` runs the same shape with contexts that saturate
       both ports and passes, and ``drr-latency`` shows that the other
       contexts split what context 0 leaves by their weights.

   * - ``preempt-reset-save``, ``preempt-reset-restore``
     - A reset is given in the middle of a save (image writes answered
       after 600 cycles) or of a restore (records read at 600 cycles).
       Context 0 is then enabled again, two new warps are launched and
       preempted, and the context reads PREEMPTING for 200,000 cycles. A
       probe of ``preempt-reset-save`` showed the save engine of the new
       save with three image writes taken by the data master and a fourth
       waiting, and ``m_axi_mem_awready`` and ``m_axi_mem_wready`` low in
       every cycle after the reset, so the memory model of the testbench
       takes no write after a reset with writes outstanding. The model's
       reset is the likely cause, and the design is not yet cleared.

   * - ``preempt-p3-stream``
     - Context 1's unit-stride loads fell to 0.75 of their rate while
       context 0 was restored (2.73 bytes per cycle before, 2.05 during a
       restore of 998 cycles), below the test's margin of 0.85. Read data
       was never held off, and the restore moved 18.37 bytes per cycle. The
       window spans only about six load round trips, so the figure is
       coarse, and the margin is the test's own, not one of the
       specification.

   * - ``unit-arbiter-weights-b``
     - The arbiter's testbench models two pipes, each behind a queue of two
       instructions, and a warp that is ready again two cycles after its
       instruction starts in the pipe, and it runs the arbiter with
       ``QUEUE_CYCLES`` 0. At weights 255:1:1:1 (``pipes_255111``, shares
       over the whole run) the weight-255 context takes 0.988 of each port
       on the seed of ``unit-arbiter-weights-a``, but on this test's seed
       it settles at 0.766, with the pipes busy in 94.5% of the cycles. The
       pipes of the model run dry now and then, and the port then lends the
       cycle, and adds the quanta once no ready context can borrow, while
       that context still has deficit left. Under this model the lent
       instructions queue ahead of the context's own and hold back its
       warps, so it stays less ready. A probe that held the quanta back
       also with the pipe dry gave 0.988 here, but kept ``benchmark-ctx-a``
       only 81.2% busy (84.4% on the C top), below the 85% target, so it
       was not kept. In the core a warp is ready again once its sources are
       latched, and the ``drr-phases`` tests and the collector model of the
       same testbench (``unit-arbiter-phases-255``, also at fixed latencies
       of 5 and 6 cycles) hold the shares at 255:1:1:1.

   * - ``unit-arbiter-phases-b``
     - The arbiter's testbench runs 200 start phases of four saturating
       contexts at weights 1:2:4:8 in its collector model, each warp with
       its own latency of 2 to 6 cycles. In phase 133, 40 of the 1,501
       windows of the integer port and 24 of both ports together are
       outside 5%, with the weight-2 context at 0.1408 of the integer port
       (5.60% off 0.1333, ``make test-unit-arbiter-phases-b``). Its share
       over the whole span of that phase is 0.1336, and every other phase
       stays within 4.00%. With the same
       latency for every warp (2, 3, 4, 5 or 6 cycles) all 200 phases pass.
       The cause was not traced.

   * - ``coverage-bins``
     - Cover points whose bins no test of the coverage run reaches. Of
       preemption: a reset in the middle of a save and of a restore (the two
       tests above fail and are left out of the run), a ``KILL`` after the
       first launch of a restore, an INVAL in RESUMING and a shader access
       to a save area (no test exists). ``preempt-random-a`` is left out of
       the run because it fails in the coverage build only, on the dispatch
       checker's ``a_withdraw_clears`` (a withdrawal leaves no recorded
       arrival of its context), while it passes in the simulator of ``make
       test``. The cause was not found. ``preempt-p2`` is left out because it
       runs past the coverage build's limit of 900 seconds a test. An SLM
       load dropped by a drain before its first access
       (``drain_slm_load_dropped``) is reached by no test of the run either:
       ``cov-kill-slm`` reached the old drop with its SLM atomics, which a
       drain now carries out, and ``unit-lsu-drain-slm`` drops such loads in
       the load-store unit's own testbench, which the run leaves out. The
       cover points of the old drop were replaced by those of the drain's
       new outcomes, and no other bin was removed. The last coverage run
       (``make coverage``) hit 252 of 258 bins, in 51 cover points, and
       left exactly the six bins named here empty.

Targets not yet met or measured
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Target
     - State

   * - Layout of ``ceu_ctxsave``
     - ``make pnr-ceu_ctxsave`` leaves router violations at the pin edges of
       the landing buffer's eight ``fakeregfile_128x64`` macros: 1,381 with
       the flow's own macro placement, the best of two attempts. The second
       attempt placed the macros in back-to-back pairs with a channel at
       every pin edge, as the L1 does, and left 2,636, so it was not kept.
       Extraction then stops the flow. The routed netlist of the first
       attempt is proved equal to the RTL (``make equiv-ceu_ctxsave``), and
       the unit meets 3.0 ns in synthesis with 141 ps to spare by the layout
       estimate (``make synth-ceu_ctxsave``). A landing buffer on the
       shallow ``fakeregfile_32x46`` shape, which cured the same fault in
       the L1's miss payload, was not tried.

   * - Mutants of preemption
     - Of the 20 rows drawn on the new and changed lines (M56 to M75), 17
       are killed and M71 is proved equivalent. M58 and M72 are waived as
       equivalent by reasoning, with the reasons in
       ``dv/mutants/waived.txt``, so the two waivers that the table allows
       are both used. M72's miter passed 39 frames of PDR without deciding
       in about 50 minutes and is not in the table of proofs.

   * - Proofs of the save engine
     - ``make formal-ctxsave`` proves the save stream at two warps, two
       blocks and four write tags (each image line written once, none
       outside the image, every line written before a successful end, and
       an end within a bound of a stop), and that a context leaving
       PREEMPTING empties the engine within 13 cycles, for saves only. The
       restore stream is not proved, and the engine's top has no size
       parameters, so the whole engine is not proved at a reduced size.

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

   * - ``ceu_lsu_l1`` margin by the layout estimate
     - ``make synth-ceu_lsu_l1`` meets 3.0 ns with 254 ps to spare with ideal
       clocks and 88 ps by the layout estimate, against 100 ps aimed at for
       both. Runs of nearly the same logic have given between 2 ps and
       88 ps by the estimate. The worst paths by the estimate end at output
       ports (``ctx_busy`` from the lookup stage's token, ``piece_valid``
       from the piece queue), whose budget leaves half the period.

   * - ``ceu_lsu`` in one run
     - ``make synth-ceu_lsu`` synthesizes the whole load-store unit in one
       run (442,401 cells). It meets the layout estimate with 63 ps to spare
       and misses by 97 ps with ideal clocks, inside the L1, from the lookup
       stage's token register into the replay queue. The stitched tops take
       the L1 from its own run, where that path meets.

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

Checks not yet run
------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Check
     - Reason

   * - Preemption in the coverage build of the C variant
     - The coverage run has preemption tests on the G variant only. The C
       variant's preemption tests (``preempt-random-c``,
       ``preempt-relocate-c``, ``preempt-image-edit-c``, ``preempt-rate-c``,
       ``preempt-fp64-c``) run under ``make test``.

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

   * - Read data beside a restore
     - The data master takes an image line in the cycle after its last
       beat, so the save engine never holds up the L1. An image line can
       still wait while the fabric has started an L1 line, the L1 holds two
       lines and the image line's beat comes after it, until the L1 takes a
       line. Avoiding that would need a landing place for every L1 line in
       flight, or an ``rready`` that depends on ``rid``, which the port
       budgets rule out.

   * - Saves of warps without registers
     - The save stream keeps one SIMT state read outstanding, so a run of
       warps with no register blocks is paced by the read's latency.

   * - Restored state at the launch
     - The reference model checks a restored warp's context, resume PC and
       tag at its launch. Its active mask, predicates, stack and registers
       are checked through the instructions it retires afterwards and the
       final fold of every register in each program, not at the launch.

   * - Barrier order after a resume in the random tests
     - The memory reference accepts any order that the rules allow for SLM
       and global loads, so a barrier released early after a resume would
       not always fail the random preemption tests. ``preempt-barrier``
       checks the SLM values written before a barrier after the resume.

   * - Kill-done in the completion monitor
     - The completion monitor learns that a killed context's saved tags are
       free from APB reads of ``IRQ_STATUS``, ``CTX_STATE`` or ``C_CTRL``,
       and takes a ``RESUME`` as the start of a new residence, because a
       restore launch is not seen at the ports.

   * - Fetch busy while a fill is outstanding
     - The term of ``fetch_busy`` for a warp that waits for a fill changes no
       saved state, so no test can tell whether it is there. It is kept, as
       the quiescence rule asks.

   * - Unchecked safeguard in dispatch
     - A planted fault that lets dispatch free a warp while it still takes
       its blocks was not caught. The free walks the blocks no faster than
       they are taken, so it is thought harmless, and the rule is kept.

   * - Abandoned saves and restores in the checkers
     - The engine's checkers bound an abandoned or halted job only in the
       cycles in which none of its requests waits for the memory, whose
       latency is not the engine's. A fabric that never answers therefore
       hangs a drain without a checker firing, and the test's cycle watchdog
       is what catches it.

   * - Layout of the tops
     - ``make pnr`` lays out and proves each unit, and the tops are not laid
       out as a whole, so after layout a path between two units is timed
       only by the port budgets of ``syn/ceu.sdc``. ``make synth`` times
       those paths from register to register in the stitched tops, with the
       synthesis tool's wire estimate rather than extracted wires.

   * - Margin of the stitched tops
     - Both stitched tops meet 3.0 ns with 8 ps to spare with ideal clocks
       (``make synth``), on the warp arbiter's path from the register that
       selects the settled or the topped-up deficits, through the deficit
       compare and the choice of context, into the one-hot of the granted
       warp. That slack is taken after the estimate run's buffering. The
       arbiter alone keeps 129 ps with ideal clocks (``make
       synth-ceu_arbiter``), because its wires are estimated from its own
       area there. Timed exactly as stitched, with nets of fan-out above 200
       unbuffered, both tops show -302 ps, on the share rule's weight
       products. The estimate run synthesizes the stitched netlist again
       with its cells kept, so the netlist it times drops about 5% of the
       written netlist's cells, those that no output reads. The flat
       synthesis of the tops (``make synth-flat-ceu_g_top``, ``make
       synth-flat-ceu_c_top``) was not run on this version.
   * - Units that miss on their own ports
     - In their own runs ``ceu_decode`` (-210 ps), ``ceu_wb`` (-259 ps) and
       ``ceu_issue`` (-62 ps) miss the clock with ideal clocks and meet the
       layout estimate (``make synth``). Each worst path starts at an input
       port, whose budget leaves half the period: ``fetch_instr`` through the
       pair decode into a buffer count, ``res_tag`` into a result buffer's
       data, and ``grant_slot`` into an issue entry. In the stitched tops
       these inputs come from other units' registers, and no such path
       misses there.

   * - New load-store checkers
     - ``ceu_lsu_gatom_chk`` (the global atomic result merged only in a read
       step, and the line complete when the sequence is done) and
       ``ceu_lsu_l1_fifo_chk`` (no push into a full queue) hold in every
       test that was run, but neither was shown to fire on a planted fault.

   * - One build per batch of tests
     - ``make test`` builds each testbench once per batch rather than once
       per run: the G top's testbench in eight batches, the C top's and the
       directed tests' in three each, so that the batches can run in
       parallel. ``make test-NAME``, the mutants and ``make test-macros``
       still build per test.

   * - Load-store throughput
     - The load-store port has three collector units, one more than the plan
       gives. Each unit is held for at least five cycles since the register
       file's read takes two cycles from its grant, and with two units
       ``drr-lsu`` measured 29.46% off the weight share and
       ``mem-bandwidth`` 24.40 bytes per cycle. With three, unit-stride loads
       reach 30.40 bytes per cycle (``mem-bandwidth``).

   * - Turn of a context below its share
     - Read from ``ceu_arbiter`` as it stands: a context that cannot fill
       its share keeps the turn only while its deficit stays positive, so a
       burst of its own grants that spends its two quanta before the next
       addition passes the turn on. A holder whose last warp has retired
       keeps the turn through a decision that adds the quanta if its quantum
       makes it positive, because the quantum is counted before a positive
       deficit is cleared. That holder is never granted, and the turn passes
       at the next decision that adds none. ``drr-latency`` saw no cycle in
       which context 0 was passed over with a ready warp on either ALU
       port.

   * - Saturation margin of ``drr-loops-full``
     - Each context of ``drr-loops-full`` fills 92.1% to 92.6% of the FPU
       port alone, against the 90% that the test requires, so a change that
       adds a cycle to a redirect or a loop can make the test fail its
       saturation check rather than its fairness check.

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
       give. With the quanta kept back for a backlogged context, and cycles
       lent instead of added quanta, ``drr`` passes at 2.51% (FPU) and 1.76%
       (integer), and ``drr-lsu`` at 3.08%. The load-store port never waits
       for a backlogged context, because it has no pipe feed, and only
       lends.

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
       2:1, charges 0 to 3, so zero-cycle instructions are allowed, and the
       pipe counted as fed by the free feed input alone;
       ``make formal-arbiter``). The bound derived for full size, which the
       arbiter checker asserts in every top-level test, is sound but loose:
       44,960 cycles for a weight-1 context at 4:2:1:1. ``drr-empty``
       measures 116 cycles against its bound of 38,688.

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
       fast corner with 3 ps to spare (``make pnr-ceu_regfile``),
       ``ceu_ifetch`` with 1 ps (``make pnr-ceu_ifetch``, 6 ps before its
       lookup was registered a cycle earlier) and ``ceu_lsu_agu`` with 7 ps.
       ``benchmark`` gives 85.2% FPU busy, close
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
       after its slot was launched, which no proof covers either. The
       miter that proves M71 covers the save stream only. That the
       engine's stop register differs from the original only in the first
       cycle after reset, while the stream is idle, is read from the engine
       and not proved.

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
       machine whose other cores ran layouts and synthesis, passed all 216
       checks in 2,022 s, against the half-hour aim, down from 4,399 s. An
       earlier run of the same version took 1,985 s and failed one mutant
       proof, which was then fixed. Its longest steps were the coverage run
       (881 s), the mutant proofs (668 s), the miss-table proof (199 s) and
       the share proof (133 s). The tests now build each testbench once per
       batch, ``occupancy`` sweeps 16 masks a pass, the share proof uses
       PDR's down step, and the coverage run builds both variants at once.
       Nothing was shortened to meet the aim. This is recorded as a miss
       after two attempts. That run was made on an earlier version with
       fewer checks, and the CI time on two cores was not measured on this
       one.

   * - Coverage run time
     - The coverage run of ``make ci`` took 881 s on two cores, against an
       aim of about 10 minutes. The builds are compiled at -O1 and -O0 to
       keep them that short, both variants are built at once, and the long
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

   * - Queued cycles that the arbiter waits on
     - A port waits for a backlogged context while its pipe took work in the
       cycle before and has at least ``QUEUE_CYCLES`` (8) charged cycles
       queued, and, once no ready context can borrow, while it has any. The
       value 8 was chosen from runs of ``drr-dual-a``, ``drr-dual-b`` and
       the ``benchmark-ctx`` tests at 4, 5, 6, 8, 12 and 16, with a count
       that a stall of the collectors could clear with work still queued,
       so those tests were tuned on, and the value was not chosen again for
       the count as it is now. After a retire that gives back no cycles (a
       bounds fault, or an instruction with no enabled channel under BCC,
       which is charged none) a stall of 15 cycles still clears the count.
       If work was queued then, the count stays short and the port waits
       less until the count next reaches zero. A bounds fault gives back
       none of its charged cycles, so until such a clear the count is high
       by them and the port can wait for work that is not there, within its
       wait budget. The waits cost pipe busy at 1:1:1:8: ``benchmark-ctx-a``
       keeps both pipes 91.0% busy (91.6% on the C top), and
       ``benchmark-ctx-b`` at 4:2:1:1 93.5% (95.8%), against the 85%
       target.
   * - Share rule proof and SLM heads
     - ``make formal-share`` proves the share rule for global heads only.
       That SLM and message heads are never held is checked in simulation
       (``a_slm_hold_reason`` and the slow-fill tests), and that a grant
       made while a context is held is never global was argued from the
       scoreboard's timing, not proved.

   * - Drain length with atomics
     - A drain now waits for every store and atomic of the context that
       reached the load-store unit. An atomic keeps its retries, so a drain
       can take up to the retry limit plus one exclusive round trips per
       atomic. It ends with ``CEU_FAULT_KILL`` whatever its outcome, while a
       store keeps its own outcome, so a write error during a drain still
       reports a data fault.

   * - Writes of other warps at a drain
     - The reference model requires the older stores, atomics and RTWRITEs
       of a warp that faults precisely, but accepts either outcome for the
       writes of the context's other warps and for writes in flight at a
       ``KILL``, so a lost write there would not fail a top-level test. The
       LSU cases ``kill_writes_taken`` and ``kill_between_phases`` and
       ``unit-lsu-drain-slm`` check that such writes are made. The SLM cases
       of ``fault-older-writes`` count SLM write cycles, not their data.

   * - Exclusive pairs at the data master
     - The data master sends an exclusive write with the address, size and
       length of its read because the L1 always sends an exclusive pair for
       one line. The master does not enforce this itself. The checker's
       ``a_excl_write_matches_read`` and the testbench memory's exclusive
       monitor check it in every test, and no proof covers it.

   * - RTWRITE after a stop
     - The message unit sends every RTWRITE it takes, because issue grants
       none after its context stops issuing, beyond the one grant that a
       ``KILL`` allows. The unit does not check this itself.

   * - Completion monitor and HALTED
     - The completion monitor takes a read of HALTED, as well as the
       kill-done bit, as the end of a drain. A design that read HALTED a
       cycle before setting kill-done would make it report a false breach.

   * - Idle miss entries at 300 cycles
     - In the slow-fill tests context 0's reads outstanding average 54.9 to
       55.4 of 64 at a read latency of 300 cycles, against 59.7 to 60.0 at
       600, though loads always wait. By reasoning a miss entry waits about
       40 cycles between its fill and the next miss. This was not traced.

   * - Layout summary and equivalence of unknowns
     - ``build/pnr/summary.txt`` only gains lines, so a ``make pnr-BLOCK``
       run beside ``make pnr`` adds a second line for its block, and the
       final check of ``make pnr`` accepts any passing line of a block. When
       a block's flow stops, as ``ceu_ctxsave``'s does, the summary holds
       neither its router count nor its unrouted nets, which must be read
       from its route log. The equivalence runs treat unknown values of the
       reference netlist as free, which the checker reported for the
       identifier queue heads of ``ceu_lsu_axi`` and for constant or index
       unknowns in ``ceu_msg``, ``ceu_ctxsave``, ``ceu_lsu_l1`` and
       ``ceu_lsu_slm``, so those proofs are weaker at those points.

   * - New checks not tried on a planted fault
     - The write table proof's new assertions (a store ends only after it is
       sent, an atomic only after its exclusive read) and the checkers'
       ``a_store_not_killed`` and ``a_slm_hold_reason`` hold in every run
       made, but were not shown to fire on a planted fault. Neither were the
       arbiter checker's ``a_refill_idle`` and ``a_borrow_reason``. Of its
       other new checks, ``a_wait_fed`` fired in ``benchmark-ctx-a`` on a
       copy of the RTL whose port counted as fed whatever its queue, and
       ``a_positive_first`` and ``a_grant_credit`` fired in ``drr`` on a
       copy that let every ready context compete while one was positive.
