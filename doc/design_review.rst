Design review
=============

The architecture plan was reviewed before design work by reviewers who had
only the requirements and the plan, and a second set of cases was found later
by reading the plan. A code review of the load-store and message units, with
the synthesis of the L1 and the G top, found the cases of the third table,
the review of the registered reset those of the fourth, and the review of
the closure changes those of the last.
Each row gives the failing case, its severity, the fix now in the design or
the reason for none, and the test or run that covers it. Tests are named as
``make test`` runs them.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 5 33 12 28 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - ``FFMA r1 = r0 * r4 + r8`` with every source in one bank is held off
       the bank by writes, and the next instruction of the warp writes
       ``r8`` first, so the FFMA reads the new value.
     - data corruption
     - A warp issues its next instruction only after the previous one has
       latched all its sources.
     - ``corner`` (single-bank FFMA under SCC, then a write to a source, under write traffic from other warps), ``case-store_data_hazard`` (a store whose address and data share a bank, then a write of its data register)
   * - R2
     - Contiguous register allocation fragments the pool, a workgroup is
       half placed, and its warps wait at a barrier for a warp that can never
       be placed while it holds the dispatch stream.
     - deadlock
     - Per-warp block map, so the free count alone decides. A workgroup is
       reserved all or nothing at its first header, and one over its
       context's quota is dropped with a dispatch fault.
     - ``r2-fragment``
   * - R3
     - A reused context ID hits the previous process's L1 lines, I-cache
       lines and SLM data.
     - isolation break
     - Enabling a context invalidates its L1 and I-cache lines and zeroes
       its SLM window. An APB command invalidates on demand, and kill-done
       waits for outstanding fills.
     - ``r3-reenable`` (I-cache), ``mem-r3`` (L1 lines and a moved SLM window after a halt and re-enable over changed memory), ``unit-lsu-case_c_invalidate_during_fill``, ``mem-kill-half`` (kill-done waits for the unrequested half of a region read)
   * - R4
     - An exclusive atomic retries forever on a slave without an exclusive
       monitor, or on an error response.
     - corruption, livelock
     - OKAY to the exclusive read abandons the atomic with a fault and no
       write, an error is a data fault, only OKAY to the write after an
       EXOKAY read is retried, up to a limit set by software.
     - ``mem-r4`` (no exclusive support, an error in each phase, a monitor
       that fails up to and past the retry limit), ``unit-lsu-r4_*``, and the
       protocol models (``make model``)
   * - R5
     - A region fill overtakes a store to one of its lines and installs the
       line without the store's data.
     - data corruption
     - A region burst never reads a line with an unacknowledged write, and a
       fill installs a line only if no write to it was outstanding during
       its read.
     - ``mem-r5``, ``unit-lsu-r5_region_burst``,
       ``unit-lsu-r5_atomic_marks_fill``, and the protocol models
   * - R6
     - The instruction fetched behind an IF issues under the old mask before
       SIMT control writes the new one.
     - data corruption
     - After a control instruction is granted the warp issues nothing until
       the new mask and PC are written, and decode drops what was fetched
       behind a control instruction.
     - ``r6-ctrl-first``
   * - R7
     - Every warp maps a register to the same bank, so 16 warps running the
       same code collide on one bank.
     - target miss
     - Bank is ``(r + slot) mod 4``.
     - ``benchmark``
   * - R8
     - Write-queue slots reserved at issue cap loads in flight and ALU
       throughput.
     - target miss
     - ALU pipes reserve a result buffer when an instruction starts in the
       pipe and have four. Loads claim a write when their data is ready.
     - ``benchmark`` for the ALU pipes, ``mem-bandwidth`` for loads
   * - R9
     - The 85% benchmark had no three-source integer operation, and "busy"
       was undefined.
     - target miss
     - IMAD on the integer pipe, and busy is defined in the specification.
     - ``benchmark``
   * - R10
     - An SLM address fault is found after a younger store of the same warp
       has reached memory.
     - minor
     - A warp issues nothing after a memory instruction until its address
       check has passed.
     - ``mem-r10`` (a faulting SLM access followed by a global store that must not reach memory)
   * - R11
     - The occupancy target did not say what an all-disabled instruction,
       FP64 or the SFU take.
     - minor
     - Specified in the Compaction document, section Occupancy.
     - ``occupancy`` (every mask under SCC and BCC), ``unit-compact`` (one-lane and FP64 feed cycles of every mask), ``corner``
   * - R12
     - Two collector units per port cap the pipes at about 69% busy.
     - target miss
     - Four collector units per ALU port and two for the load-store port.
     - ``benchmark``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 33 12 28 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A load misses, a younger store to the same address is sent while the
       fill is outstanding, memory performs the write first, and the older
       load returns the younger value.
     - data corruption
     - A write does not start while a fill of its line has waiting loads
       (rule 6 of the Load-store ordering document).
     - ``mem-review-1``, ``unit-lsu-case_a_load_before_store``, and the
       protocol models
   * - S2
     - A store overtakes an older atomic to the same word, the atomic's
       exclusive write fails, and the retry adds to the stored value.
     - data corruption
     - One outstanding write per line, started in order (rule 5), and an
       atomic is an open write from acceptance (rule 7).
     - ``mem-review-2``, ``unit-lsu-case_b_*``, ``unit-lsu-case_d_load_after_atomic``,
       and the protocol models
   * - S3
     - A context with no live warps extends its SLM window over another
       context's old data and reads it.
     - isolation break
     - An SLM window can be changed only while the context is disabled or
       halted, so the next enable zeroes the new window.
     - ``slm-window`` (the control block refuses the change), ``mem-r3`` and ``mem-isolation`` (windows side by side and at their edges)
   * - S4
     - A fill in flight during an invalidation installs stale data after it.
     - isolation break
     - Invalidation marks the context's outstanding fills so that they are
       not installed.
     - ``r3-reenable`` for the I-cache (lines in flight at the invalidation are fetched again), ``mem-review-4``, ``unit-lsu-case_c_invalidate_during_fill`` and ``unit-lsu-case_c_region_half`` for the L1
   * - S5
     - Contexts alternating between the FPU and integer ports lose their
       deficit whenever they have no ready warp, and 4:2:1:1 weights give
       equal shares.
     - target miss
     - A context with live warps keeps its unused deficit, capped at one
       quantum.
     - ``drr-alternate`` and ``unit-arbiter-weights-a`` (two ports, alternating FFMA and IADD)

Code review
-----------

.. list-table::
   :header-rows: 1
   :widths: 5 33 12 28 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - With ideal clocks, the path from the L1's response register through
       the miss table (the entry's address, out and mark bits) to the
       victim pick and the data RAM address was 905 ps over the 3.0 ns
       period, and a request from the coalescer reached the write table
       and stage registers in the cycle it was sampled.
     - target miss
     - A fill stage a cycle after the response register, which reads the
       miss entry in the earlier cycle and adds a mark made there, a
       two-request input buffer before the tag stage, an atomic ALU whose
       FP32 add takes three stages, and a data RAM that the L1 arrays write
       a cycle after the request. The ordering document
       says where the stage is and what keeps the rules. The miss table's
       match, free-entry pick and link stay in the lookup cycle, because no
       failing path runs through them after these changes.
     - ``make synth-ceu_lsu_l1`` (worst slack with ideal clocks 111 ps, with
       an unstable margin listed in the known issues), ``make -C model
       pipe`` and ``pipe_fill_stage_mark``,
       ``unit-lsu-pipe_fill_stage_mark``, and the load-store tests
   * - T2
     - Weights 1:1. Context 0 streams independent unit-stride loads, and
       context 1 runs one warp that issues eight loads, waits for them and
       repeats, so it keeps eight loads in flight but issues about eight per
       170 cycles. The share hold counted context 1 as active and held
       context 0 near its rate while the port and the load-store unit's
       tables were idle.
     - target miss
     - The share rule applies only while the instructions in flight fill
       the pool, and a context holds others only while it has at least half
       its quota of the pool in flight (Microarchitecture, Arbiter).
     - ``mem-share-light``, ``drr-lsu``, and the port assertion of the share
       checker in every top-level test
   * - T3
     - Context 0 runs 16-channel SLM atomics on one word, one channel a
       cycle. The SLM takes one instruction at a time, the address unit
       waits with the next SLM instruction, and context 1's global loads
       wait behind it.
     - starvation
     - An SLM instruction waits at issue unless the SLM queue or the SLM's
       instruction stage has room for it, so the address unit never waits
       for the SLM.
     - ``mem-slm-block``
   * - T4
     - The sampler holds ``tready`` low, two SAMPLEs occupy both load-store
       collectors waiting for the packet buffer, and every context's loads
       and stores stop until the sampler moves.
     - starvation
     - A SAMPLE or RTWRITE waits at issue while its stream's packet buffer
       is not empty or another message of the stream is on its way to the
       message unit.
     - ``msg-sampler-block``
   * - T5
     - A SAMPLE response is written to a register. In ``ceu_g_top`` the path
       from the message unit's tag lookup through the register file's write
       arbitration to the bank was 811 ps over the 3.0 ns period with ideal
       clocks.
     - target miss
     - The message writer's bank, row, data, mask and valid come from
       registers ahead of the write arbitration, loaded with the component
       that is offered next, and the valid follows frees of the slot, so the
       writes keep their cycles. Each single-port macro takes its own slice's
       write enable, so that no write net loads all 32 macros of a bank.
       The path now meets the period with 421 ps to spare, timed as the
       known issues describe under "Paths between units with ideal clocks",
       which also lists the paths between units still over it.
     - ``make synth-ceu_g_top``, ``msg-sample``, ``msg-kill``,
       ``unit-msg-random-a`` (a write abandoned by a slot free),
       ``unit-msg-random-b``, ``unit-ram-macros``
   * - T6
     - The PDK's RAM macros drive read data only in the cycle after a read,
       but the flop body of the RAM wrappers held it until the next read, so
       every RTL test ran a behavior that the netlist does not have. A
       reader that takes the data a cycle late would pass every test.
     - data corruption
     - The flop body gives X outside the cycle after a read in simulation,
       and the macros have simulation models of their own. Every reader was
       run that way, and none relied on held data.
     - ``unit-ram`` and ``unit-ram-macros`` (both bodies against a reference
       model), ``make test`` on the flop body, and ``make test-macros`` (the
       top-level tests on the macro models)
   * - T7
     - Mutant M44 (the reset value of ``has_seq_reg`` in the write table set
       to ones) survived every test, and the eqy proof at the L1 left
       partitions undecided, because it cut the write table's command inputs
       free.
     - test gap
     - A SymbiYosys miter of ``ceu_lsu_wtab`` and its mutant, which assumes
       the data master's rule that a response names only a write or
       exclusive sequence it has outstanding. The assumptions are listed in
       the known issues.
     - ``make formal-mutants`` (``m44_lsu``)
   * - T8
     - A load that mixes the bytes of two other warps' writes to one word
       was accepted by the testbench's memory check, which checked each
       byte on its own.
     - test gap
     - The reference checks each aligned word pair as a whole against the
       states that its warp can see, under the single-copy rule of the
       interface document.
     - ``mem-ref-selftest`` (torn word and torn 64-bit cases), every memory
       test
   * - T9
     - The word of an atomic that is dropped without returning its old
       value was left unchecked.
     - test gap
     - Each word of a dropped atomic must hold the old value or the value
       after the whole atomic.
     - ``mem-kill-atomic``, ``mem-ref-selftest``
   * - T10
     - A fault that drops the load-store unit's busy term from kill-done
       survived ``mem-kill-slm``, because live warps hide it except while
       the unrequested half of a region read is still arriving.
     - test gap
     - A test that kills a context whose only load-store work is that half.
     - ``mem-kill-half``, and chosen mutant M54, which plants the fault

Reset review
------------

The registered reset, which takes every port of the block off ``rst_n``
through logic, was reviewed while its RTL was being written, by a reviewer
who had only the requirements and the changed sections of the interface and
microarchitecture documents. The faults below were fixed in those documents
and in the RTL before it was merged.

.. list-table::
   :header-rows: 1
   :widths: 5 33 12 28 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - U1
     - A one-cycle ``rst_n`` pulse with the fabric reset on ``rst_n``. The
       L1 raises a two-beat write at the end of cycle 0, and its ``awvalid``
       and first ``wvalid`` are still high in cycle 1, when the logic is in
       reset and the fabric already runs. The fabric takes the address and
       one beat, and the next write after reset becomes the second beat of
       that burst, in another context's line. A stale read address, sampler
       header or completion beat is taken the same way.
     - data corruption, isolation break
     - Every valid output of the block, ``irq``, the headroom outputs and the
       APB response are gated by the unit's registered reset, so they are
       low in every cycle in which the logic is in reset, also from an
       unknown state at power-up.
     - The port reset checker, bound in every top-level and gate-level
       test, and ``reset-mid``, ``reset-mid-c``, ``mem-reset``,
       ``mem-reset-c``, ``msg-reset`` and ``reset``
   * - U2
     - An APB transfer whose setup phase falls in the last cycle of reset.
       Its response register is reset at the edge that ends that cycle, so
       the access phase would end with ``PSLVERR`` low, and the outcome of a
       transfer that waits through reset was not stated.
     - minor
     - Every transfer whose setup or access phase meets reset waits until
       the logic has left reset and is then refused with ``PSLVERR`` high,
       ``PRDATA`` zero and no effect.
     - ``reset-mid``, ``mem-reset``, ``msg-reset`` (an APB write set up in
       reset and one offered in the first cycle with ``rst_n`` high)
   * - U3
     - The reset table gave ``PSLVERR`` and ``PRDATA`` as low and zero in
       reset, while the text let them keep the last response in cycle 1.
     - minor
     - Fixed with U1: the response is gated as well.
     - The port reset checker
   * - U4
     - A sentence promised that ``s_sampler_rsp_tready`` never holds off a
       response beat, which the message unit's register writes contradict.
     - minor
     - The sentence was removed.
     - ``msg-reset``, ``msg-backpressure``
   * - U5
     - A leftover line said the integer pipe holds ``out_valid`` low during
       reset, a reset gate between units that the new rule removes.
     - minor
     - The pipe feed section says that a reset drops every result in
       flight in both pipes.
     - ``reset-mid``, ``reset-mid-c``

Review of the closure changes
-----------------------------

The amended plan (register-file reads from registers, DRR turns that survive
readiness gaps, SLM and message instructions never behind a stalled global
one, assembling levels without logic, and a reset register in every unit) was
reviewed by a reviewer who had only the requirements and the plan (rows R13 to
R15). The register-file timing was then worked through by a second reviewer
who had only the specification (rows RF1 to RF3), before its RTL was written.
A code review of the last landing found rows V1 and V2. Rows R16 and R17
follow R13, after ``drr-loops`` was run with its weight-4 context alone.

.. list-table::
   :header-rows: 1
   :widths: 5 33 12 28 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R13
     - Weights 4:2:1:1, four warps per context in short loops under random
       50% masks. The weight-4 context's warps reach ENDLOOP together and all
       wait for the redirect and refetch, which ended its turn, so it kept
       about 37% of the port instead of 50%.
     - target miss
     - A gap in a context's readiness does not end its turn. Each cycle a port
       grants, in round-robin order from the context that holds the turn, a
       ready context with deficit left, and only when no ready context has
       any left does every context with live warps add its quantum, capped at
       two quanta. A context with no live warps has none.
     - ``drr``, ``drr-late``, ``drr-alternate``, and ``drr-loops``, which
       still fails (see the known issues)
   * - R14
     - Under BCC a long run of instructions with no enabled channel, or any
       run of control instructions, costs no pipe cycle, so the granted
       context never runs out of deficit and a weight-1 context waits without
       bound.
     - hang
     - Every grant is charged at least one cycle.
     - ``make formal-arbiter`` (charges 0 to 3 allowed), ``drr-empty``, and
       the wait-bound assertion of the arbiter checker in every top-level
       test
   * - R15
     - With two registers in a unit's reset chain and a one-cycle ``rst_n``
       pulse, the fabric leaves reset while the load-store unit is not yet
       in it, accepts a read that the unit then forgets, and the read's data
       later lands on a new miss that reuses its ID.
     - data corruption
     - The chain is one register deep, and it is held by every unit itself
       and loaded from ``rst_n``, so the block enters reset one edge after
       ``rst_n`` falls and every unit leaves it in the same cycle.
     - ``reset-pulse``, ``reset-pulse-c`` (one cycle low in mid-traffic on
       every port, two rounds each), with the port reset checker
   * - R16
     - Four contexts at 4:2:1:1, where context 0 runs short divergent loops
       (``drr-loops``). The arbiter rule did not say that the holder of the
       turn is granted before the others, so an arbiter that started its
       round-robin order after the holder would have met the plan and still
       passed the holder over whenever another context was ready.
     - target miss
     - The holder is granted whenever it has a ready warp and deficit left
       and the port is ready. A context that cannot fill its share keeps the
       turn and is granted in every cycle in which it is ready, and the
       others share what it leaves by their weights (Microarchitecture,
       Arbiter).
     - ``a_holder_granted`` of the arbiter checker in every top-level test
       and the arbiter's unit tests, ``make arb-fault`` (the order started
       one context after the holder, on a copy of the RTL), ``drr-latency``
   * - R17
     - Context 0 of ``drr-loops`` run alone fills 32.7% of the FPU port and
       54.7% of the integer port, so no arbiter can give it its 50% weight
       share, and the test cannot tell a fair arbiter from an unfair one.
     - test gap
     - The weight-share target applies to saturating contexts, whose warps
       run alone keep the port busy. A fairness test shows that its
       contexts saturate by running each alone first (at least 90% of both
       ALU ports, Test Plan, Arbitration fairness).
     - ``drr-loops-full`` (the same loop shape with contexts that saturate),
       ``drr-latency`` (contexts 1 to 3 split what a non-saturating context 0
       leaves at 2:1:1), and ``drr-loops``, still failing and listed in the
       known issues
   * - V1
     - Context 0 streams global loads until every miss entry is in use.
       Context 1's SLM loads, and on G its SAMPLEs, then wait in the address
       unit and the collectors behind context 0's global instruction that
       the L1 cannot take.
     - starvation
     - A global instruction waits at issue on credits for a global queue
       after the address check, so SLM and message instructions of every
       context pass it there. The interface document states the order that
       remains between one warp's SLM, global and message accesses.
     - ``mem-slm-miss-full``, ``mem-slm-miss-full-c``,
       ``msg-sample-miss-full``
   * - V2
     - A header of context 2 is accepted in the setup cycle of a legal
       ``DISABLE`` of context 2. The write ends with OKAY and the context
       stays ENABLED, so software believes it disabled a context that keeps
       running.
     - isolation break
     - A ``DISABLE`` is refused with ``PSLVERR`` when, in its setup cycle,
       dispatch is deciding on a header of the context or a unit reports a
       fault of it. A ``KILL`` is never refused for a fault.
     - ``apb-disable-header``, ``apb-disable-fault``, ``apb-kill-fault``,
       and ``a_disable_unclaimed`` of the control block's checker
   * - RF1
     - A write is accepted for a bank in the cycle a read of that bank is
       promised. If the write took the bank's registers, the collector would
       latch the output of a write cycle. If it waited, the rule "writes win"
       and the register file's timing table would both be wrong.
     - data corruption
     - The rule is stated and holds: a read promised in cycle c is made in
       c+1 and sees every write accepted before c and none accepted from c
       on, and its data reach the collector in c+2. ``rd_gnt`` is high only
       while no staged write waits for the bank.
     - ``unit-regfile`` (a write on every bank and writer in the promise
       cycle, against its own model of the bank contents), and the register
       file checker in every top-level test
   * - RF2
     - With reads promised a cycle ahead, a writer alone on a bank against
       steady reads gets one write every second or third cycle, which breaks
       the launch-time bound and cuts the rate of the ALU writers.
     - target miss
     - Every accepted write waits at least one cycle in its writer's stage
       register, which serves as its intent a cycle ahead, so the bank picks
       the oldest staged write before it promises a read and writes still
       win. A writer alone makes one write per cycle against steady reads.
     - ``unit-regfile`` (64 writes in 64 cycles against a read every cycle,
       on every bank), ``launch-time``, ``benchmark``
   * - RF3
     - The two load-store collector units, each held one cycle longer, leave
       unit-stride loads at about 24 bytes per cycle, the specification's
       limit, and cap the load-store port below the weight shares.
     - target miss
     - The load-store port has three collector units, one more than the
       plan gives. With two, ``drr-lsu`` measured 29.46% off the weight
       share and ``mem-bandwidth`` 24.40 bytes per cycle.
     - ``mem-bandwidth``, ``drr-lsu``

Preemption review
-----------------

The preemption section of the plan was reviewed by a reviewer who had the
requirements and the amended plan, and who worked cases across the units for
ordinary operation, limits, errors and mode changes, and the budgets.

.. list-table::
   :header-rows: 1
   :widths: 5 33 12 28 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - A workgroup of two warps. W0's BAR is granted and waits for W1, then
       ``PREEMPT`` stops W1 before its BAR. Quiescence that waits for the
       BAR never ends. Saving W0 as arrived with its resume PC after the BAR
       lets it run past a barrier that W1 has not reached, and saving the
       arrival with the BAR as resume PC counts it twice. A branch granted
       just before the stop can be saved before SIMT control has written
       its mask and PC.
     - deadlock, data corruption
     - Quiescence includes SIMT control, and a warp waiting at a barrier
       counts as quiescent. At the save every waiting arrival is withdrawn
       and the warp's resume PC is its BAR, so it executes the BAR again.
       The image has no arrival field.
     - ``preempt-barrier``, ``preempt-ctrl-stop``, ``preempt-stack16``,
       and the image check of every preemption test
   * - P2
     - 16 slots taken, 12 by context B and 4 by C, and context A PREEMPTED
       with a workgroup of 8 warps. ``RESUME`` of A holds the only save
       engine while it waits for 8 slots, so the ``PREEMPT`` of B that
       software writes to make room waits behind it. Without a claim, C's
       small workgroups take every slot that frees.
     - deadlock
     - ``RESUME`` reads the header and reserves the whole context's slots,
       blocks and barriers before any record is read. A waiting resume
       claims what frees, ahead of new workgroups, only the oldest waiting
       resume claims, claims count as used in the headroom, and waiting
       never holds the engine.
     - ``preempt-p2``, ``preempt-two-resumes``,
       ``preempt-resume-headroom``, ``preempt-kill-wait``
   * - P3
     - A resumes two workgroups of 4 warps with 4 slots free. The second
       workgroup's lines, already in flight, cannot be placed, fill the
       landing buffer and hold ``rready`` low for every ID, so another
       context's loads stop and no slot frees.
     - deadlock
     - By P2 the whole context is reserved before any record is read, so
       every line read has a reserved place to land.
     - ``preempt-p3-stream``, and the restore rate of ``preempt-rate``
   * - P4
     - Moving fields of the completion beat to widen its status breaks every
       consumer, and a front end that takes a PREEMPTED beat as final reuses
       the tag, so the resumed warp's final beat is credited to a new
       dispatch.
     - data corruption
     - A PREEMPTED flag in bit 24, reserved before, with no field moved.
       Such a beat is not final: the tag stays in use until the warp's final
       beat after the resume, and a kill of a PREEMPTED context ends its
       saved warps with no further beat.
     - The completion monitor in every top-level and directed test,
       ``done-mon-selftest``, ``preempt-kill-saved``, ``preempt-kill-wait``,
       ``preempt-kill-stream``
   * - P5
     - The plan sized the image for 16 warps of 32 blocks, twice the pool
       of 256 blocks. A save at 24 to 32 bytes per cycle takes 0.375 to 0.5
       bank reads per cycle, which with both pipes saturated brings the
       banks to 3.75 to 3.87 accesses per cycle of 4.
     - target miss
     - An image takes ``64 + 128 * W + 512 * B`` bytes, at most 133,184.
       The budget table has the save's bank share, and the 85% target is a
       steady state without preemption.
     - ``C_SAVE_SIZE`` checked against the formula in every preemption
       test, and ``preempt-rate`` for the other contexts' busy figures
       during a save

Top-level probes
----------------

These cases were found by running legal programs at the top level of both
variants against the specification, after the preemption landing.

.. list-table::
   :header-rows: 1
   :widths: 5 33 12 28 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - ``ST`` (or ``ATOM.ADD``) and then ``ENDIF`` on an empty stack, or an
       illegal ``ICMP``, in one warp. The precise fault starts the drain,
       and the load-store unit drops the older store at the coalescer, the
       L1 lookup or between the atomic's phases, so an older instruction
       has no effect. RTWRITE is dropped the same way in the message unit.
     - data corruption
     - A drain drops only loads. Every store, atomic and RTWRITE that
       reached its unit before the drain takes effect, for a fault and a
       ``KILL`` alike, and the drain waits for it.
     - ``fault-older-writes``, ``fault-older-writes-c``,
       ``unit-lsu-kill_writes_taken``, ``unit-lsu-kill_between_phases``,
       ``unit-lsu-drain-slm``, ``unit-msg-rtwrite-drain``
   * - F2
     - ``ATOM.ADD`` under mask 0x00FF on one line. The exclusive read is a
       whole line (ARLEN 1), and the exclusive write takes the half-line
       form (AWLEN 0), which an AXI exclusive monitor fails, so the atomic
       retries until ``CEU_FAULT_RETRY``.
     - hang
     - An exclusive write always has its read's address, size and length,
       with strobes on the words it writes. The testbench's memory fails a
       mismatched pair, and the data master's checker asserts the match.
     - ``atom-half-line``, ``atom-half-line-c``,
       ``unit-lsu-axi-excl-pair``, ``a_excl_write_matches_read`` in every
       test
   * - F3
     - One warp of SLM loads beside eight warps of global loads that hold
       every miss entry, with reads answered after 600 cycles. The share
       rule holds the SLM warp to the lagging global context's rate, so it
       keeps 31% to 36% of its rate alone.
     - target miss
     - The share rule holds only global heads, so SLM and message
       instructions are never held behind global ones that wait on memory.
     - ``mem-slm-slow-fill``, ``mem-slm-slow-fill-c``,
       ``msg-sample-slow-fill``
   * - F4
     - Weights 1:1:1:8, every warp alternating ``FFMA`` and ``IMAD``. A
       context whose warps wait for the other port for a cycle loses its
       unspent deficit at the next addition of quanta, so the weight-8
       context gets 0.60 of each port against 0.727.
     - target miss
     - While a backlogged context has deficit left the arbiter does not
       add the quanta. It waits for that context while its pipe has work
       queued, or lends the cycle to a ready context (see F7).
     - ``drr-dual-a``, ``drr-dual-b``, ``make formal-arbiter``
   * - F5
     - ``PREEMPT`` and then ``KILL`` with ``m_done_tready`` low. The context
       reads PREEMPTED with a PREEMPTED beat waiting, and the ``KILL`` sets
       kill-done at once, so the beat leaves after kill-done and a front end
       that reuses the tag gets a stale beat.
     - data corruption
     - Dispatch keeps a context live while one of its warps' beats waits at
       the port, so kill-done, HALTED and PREEMPTED come only after every
       beat is taken.
     - ``kill-done-beats``, ``kill-done-beats-c``, the completion monitor
       in every test, ``unit-dispatch-preempt-a``
   * - F6
     - A load adds a line read to a miss entry whose region read still has
       its other line outstanding. The L1 checker counts reads per tag only
       and fails ``a_rd_tag_free`` on this legal sequence.
     - checker fault
     - The checker counts reads and marks per tag and line.
     - ``unit-lsu-region_line_read_again``
   * - F7
     - Four contexts at 1:1:1:8, four warps each of FFMA and IMAD pairs
       under random 50% guards. The wait of F4 comes in most rounds on both
       ALU ports while other contexts have ready warps, and both pipes are
       busy 80.6% of the cycles against 85%. Beside three saturating
       contexts, a context of weight 4 whose warps run dependent FFMA
       chains leaves the FPU pipe idle, at 88.4% busy.
     - target miss
     - The port waits only while its pipe took work in the cycle before
       and has at least 8 charged cycles queued. Otherwise a ready context
       less than its quantum in debt borrows the cycle and repays it from
       its next quantum. The load-store and control ports never wait.
     - ``benchmark-ctx-a``, ``benchmark-ctx-b``, ``benchmark-ctx-a-c``,
       ``benchmark-ctx-b-c``, ``drr-leftover``, ``drr-dual-a``,
       ``drr-dual-b``, ``make formal-arbiter``
   * - F8
     - The input of ``drr-dual-a`` sent context by context, with fetch
       answered 2 to 30 cycles after each address, over 32 start phases.
       While dispatch writes the warps' registers the FPU collectors wait
       more than 15 cycles for their operands with seven instructions
       queued, the count of queued cycles is cleared, and it then stays short
       while the pipe stays busy. The port never counts as fed, lends the
       cycle and adds the quanta while the weight-8 context has deficit
       left, and that context gets 0.636 of the instructions against 0.727
       in some phases.
     - target miss
     - The count is cleared after 15 cycles without a pipe take only after
       a retire that gave back no cycles. When no ready context can borrow,
       the port holds the quanta back and waits while its pipe still has
       any work queued.
     - ``drr-phases``, ``drr-phases-c``, ``drr-phases-three``,
       ``drr-phases-255``, ``unit-arbiter-phases-a``, ``-b``, ``-three``,
       ``-255``, ``unit-arbiter-busy-a``, ``-b``, ``make formal-arbiter``
