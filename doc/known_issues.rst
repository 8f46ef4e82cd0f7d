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
       iteration. The weight-4 context gets about 38% of the cycles charged
       on the FPU port and 40% on the integer port instead of 50%, and every
       10,000-cycle window is outside 5% (worst 32.8% off on the FPU port
       and 27.4% on the integer port in the last run). The arbiters follow
       the amended rule (a gap in readiness does not end a turn, quanta are
       added only when no ready context has deficit left, capped at two
       quanta), and ``drr``, ``drr-late`` and ``drr-alternate`` pass with it.
       The weight-4 context has a ready warp in about a quarter of the cycles
       only. Each time it waits for a redirect while the others have spent
       their deficit, the quanta are added and the surplus above two quanta
       is lost, and the other contexts' multi-cycle instructions on one pipe
       delay its warps' next instruction on the other. A fix needs a rule
       that keeps a turn for a context whose warps are only waiting for a
       redirect, which the plan does not give, and it was not made.

Targets not yet met or measured
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Target
     - State
   * - 333 MHz after place and route
     - ``make pnr`` does not pass. Of its 24 blocks, 23 were laid out on the
       RTL of this version (``make pnr-BLOCK``, ``make equiv-BLOCK``), and 21
       of those route with no violation, meet setup and hold at both
       corners and are proved equal to their RTL. ``ceu_simt`` and
       ``ceu_lsu_l1`` do not close routing (see their rows). ``ceu_opcoll``
       was laid out on an earlier version of this round's RTL and its
       equivalence gave no answer (see "Routed-netlist equivalence"). The
       figures are in the README.
   * - Paths from input to output ports
     - The port budgets of ``syn/ceu.sdc`` give the sender and the receiver
       of a connection one period between them, so a path through a block
       from an input port to an output port has no time left and must be
       registered in the RTL. The load-store issue stage forms the load-store
       port's ``port_ready`` from the collector's ``iss_ready`` and the
       grant, which is such a path inside ``ceu_issue``. ``make
       synth-ceu_issue`` builds the FPU's issue stage, so only the timing of
       the tops covers it. The operand collector, cut into its parts, has
       such paths between them (``make pnr-ceu_opcoll_feed`` and the other
       part targets, outside ``make pnr``), so it is laid out whole.
   * - Paths over the period in the synthesis of the tops
     - ``make synth`` misses the clock at both tops with ideal clocks and
       unbuffered nets, while the layout estimate meets it. In the last run
       of ``make synth-ceu_g_top`` (969,643 cells) the estimate has 10 ps to
       spare, and the worst slack with ideal clocks is -120 ps, on 43
       endpoints: the SLM's atomic unit (12, worst -120 ps) and the L1's
       write table (31, worst -3 ps). In the last run of ``make
       synth-ceu_c_top`` (946,525 cells) the estimate has 5 ps to spare, and
       the worst slack with ideal clocks is -503 ps, on 1,157 endpoints: the
       write table's state registers, from another entry's state (133, worst
       -503 ps), dispatch's live-warp counts (5, worst -163 ps) and SIMT
       control from ``ex_slot_reg`` (1,019, worst -133 ps). A run of both
       tops on the same RTL with six global credits instead of eight gave
       -163 ps (G, nearly all in the write table) and -144 ps (C: the L1's
       data array, the SFU and the write table). Each of these units meets
       3.0 ns in its own synthesis (``ceu_lsu_l1`` with 37 ps, ``ceu_lsu_slm``
       with 129 ps, ``ceu_simt`` with 87 ps, ``ceu_dispatch`` with 88 ps),
       and the paths move by a few hundred picoseconds between runs of the
       tops, so none of them is closed with margin. The write table's path
       from one entry's state to another's is the next one to register, and
       that was not done. The groups that the previous version listed
       (the context state into the arbiters' deficits, dispatch's slot
       context, the LSU grant and the share unit's weights, the SLM slot
       chain, the I-cache address, the integer multiplier, the FP32 addend
       alignment and ``s_apb_paddr``) no longer appear.
   * - L1 laid out whole
     - ``make pnr`` lays out ``ceu_lsu_l1`` whole (172,229 cells after
       synthesis, 60 macros), with the floorplan of
       ``syn/pnr/l1_macros.tcl``, which places the macros in columns of
       back-to-back pairs with a channel of cells at every pin edge. Two
       full-size layouts were made. Detailed routing ended with 361 and
       638 violations, every one of them on M4 and M5 at the pin edges of the
       two ``fakeregfile_128x64`` macros of the miss table's payload, so
       extraction refuses the layout and it is not timed. The write table's
       26 macros of 32 rows and the data array's 32 macros route with no
       violation. ``make equiv-ceu_lsu_l1`` gave no answer within its budget
       in two runs, which counts as a failure. The layout of the L1 at a
       reduced size, which the plan asks for after two full-size attempts,
       was not made, because the sizes of the L1's tables are fixed in about
       74 places of its files. Putting the miss payload on the shallow macro
       shape too would remove the only macros where violations remain.
   * - Paths between the L1's parts
     - The L1's parts are no longer laid out alone. Their targets
       (``make synth-ceu_lsu_wtab`` and the others) remain, and laid out
       alone a part keeps the paths from an input to an output port that the
       port budgets leave no time for, because inside ``ceu_lsu_l1`` both
       ends of such a path are registers of other parts.
   * - ``ceu_lsu_l1`` margin with ideal clocks
     - ``make synth-ceu_lsu_l1`` meets 3.0 ns with 37 ps to spare with ideal
       clocks and 30 ps by the layout estimate, in one run. The worst path
       runs from the replay queue's count to the write table's state
       registers, through a net of fanout 49 that synthesis leaves
       unbuffered.
   * - SIMT control layout
     - ``make pnr-ceu_simt`` passed on an earlier version of this round's
       SIMT RTL (653 ps and 67 ps at WC, 1,057 ps and 21 ps at BC, proved
       equal). The last change, which reads the executing warp's state in
       the grant cycle to take ``ex_slot_reg`` off the redirect path, leaves
       77 router violations at 40% utilization and 300 at 30%, and
       extraction refuses the layout. Its routed netlist is still proved
       equal to its RTL. The change is kept because the redirect path was
       317 ps over the period in the G top.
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
       black boxes (``make equiv-BLOCK``) for the blocks that were laid out
       (see the README). ``make equiv-ceu_lsu_l1`` gave no answer within its
       budget. ``ceu_opcoll`` was laid out in this round (no violation, WC
       setup 18 ps, hold 67 ps, BC setup 706 ps, hold 16 ps) before the
       load-store collectors' message port was added, and its equivalence
       was stopped after 25 minutes without an answer, so it counts as not
       proved, and it was not laid out again. The FPU of the C variant is
       proved part by part, as it is laid out: its FP32 lane and its FP64
       datapath. Its registers outside these parts are neither laid out nor
       proved after layout. The gate-level test (``make gate-sim``) runs the
       synthesized netlist of each top, not the routed one, because the tops
       are not laid out as a whole. It passed on the netlists of the last
       synthesis of both tops (149 checks each). It checks the completion
       beats and the stored results of four warps, and that every control
       output is known after reset, but not every retired instruction,
       because the testbench's retire monitors bind to modules that the flat
       netlist no longer has.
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
       ``ceu_issue``, which only the timing of the tops covers.
   * - Dispatch places one warp at a time
     - Dispatch builds one warp at a time. Its zero fill now writes one
       register per bank and cycle, and a warp launches within the bound of
       the interface document (``launch-time``), but workgroups of many
       large warps still launch one warp after another.
   * - Thin timing margins
     - By the synthesis estimate (``make synth-BLOCK``), ``ceu_opcoll`` has
       5 ps to spare and ``ceu_dispatch`` 11 ps, and with ideal clocks
       ``ceu_opcoll`` misses by 348 ps on the integer collector units'
       ``chan_reg``, a path from the issue bus. After layout ``ceu_regfile``
       meets hold at the fast corner with 3 ps to spare
       (``make pnr-ceu_regfile``) and ``ceu_ifetch`` with 6 ps.
       ``benchmark`` gives 85.2% FPU busy, close to the 85% target,
       because each operand read now takes one cycle more.
   * - Register write ready in reset
     - ``wr_ready`` of the register file is not gated by its reset register,
       so a writer can hand over a write in the first cycle of a reset,
       which is then dropped. This is an interface between units, both ends
       of which are reset at the same edge. Gating it made the writers' hold
       checkers fail on a one-cycle reset.
   * - Address unit size
     - ``ceu_lsu_agu`` holds eight queue words of about 1,600 bits for its
       global and SLM queues, which makes it 56,444 cells in synthesis, up
       from 16,735 at its last layout. It has not been laid out since.
   * - FMA normalising shift
     - A planted +1 in the FMA's right-shift normalising amount passed
       ``unit-fpu-g``, because the generated vectors hold no FMA result whose
       whole window falls below the smallest exponent. The amount was
       rewritten in this version as the same expression by construction,
       which was not proved.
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
       machine that was also running layouts and synthesis, had finished
       lint, elaboration, every test, every mutant and five of the seven
       proofs after 59 minutes, and was stopped there with the share proof,
       the mutant proofs and the coverage run still going, so its full time
       is not known. It is over the half-hour aim by more than a factor of
       two. In that run mutants M50 and M53 survived their catching tests,
       which were changed after it to tests that were seen to catch them
       (``unit-lsu-random-b`` and ``mem-random-1``). ``make ci`` with six jobs
       on the same machine took about 46 minutes, with ``occupancy``
       (1,697 s), the coverage runs (1,229 s) and the share proof (1,257 s)
       the longest steps.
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
