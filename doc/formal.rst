Formal Proofs
=============

Eight properties that simulation reaches only by luck are proved with
SymbiYosys. Each proof runs on one module, at the size given below, against
a harness in ``formal/`` that drives the module's inputs freely except for
the stated assumptions about its neighbours. A proof passes only when the
engine reports a complete proof. A counterexample, an induction that does
not close, an error or a time-out fails it.

Each property is also a concurrent assertion in the module's bound checker
in ``dv/chk/``, at full size, so it is checked in every top-level test and in
the load-store unit testbench. The checkers also assert the harness
assumptions, so a neighbour that breaks one is caught in simulation.

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 22 20 18 20 20

   * - Property
     - Module and size
     - Method and depth
     - Planted fault seen to fail
     - Checker assertion
   * - The swizzle is a bijection, the schedule meets each mode's rule, and
       the inverse swizzle puts every enabled channel back in its lane, for
       every 16-bit mask.
     - ``ceu_compact_sched``, ``_swz``, ``_sel`` and ``_inv``, full size
     - SMT, combinational, complete
     - not run
     - ``ceu_compact_chk``, ``ceu_compact_inv_chk``
   * - A warp that requests, and is not held, while the port is ready is
       granted within the wait bound of its context. With it, each deficit
       stays between ``-(Q + 3(K-1))`` and ``2Q`` for its quantum ``Q``,
       where ``K`` is the largest charge.
     - ``ceu_arbiter`` at 4 warps in 2 contexts of 2 warps, weights 2:1,
       ``QUANTUM_UNIT`` 1, charges 0 to 3, a backlog of 3 cycles, free pipe
       feed and retire-at-issue inputs
     - PDR, unbounded
     - The granted warp is never aged, so its context picks the same warp
       forever. PDR finds the other warp over its wait bound at step 392.
     - ``a_wait_bound``, ``a_deficit_range``
   * - A context that the share rule holds on the load-store port is held
       for at most 20 consecutive cycles.
     - ``ceu_arbiter_share`` at 2 warps in 2 contexts, weights 2:1, a pool
       of 4, counts of 3 bits and served counts of 5 bits
     - BMC to depth 50, then PDR, unbounded
     - A served count below its round wraps instead of stopping at 0. BMC
       finds a hold over the bound at step 37.
     - ``a_hold_bound``
   * - At most one miss entry in use holds each context and 128-byte region.
     - ``ceu_lsu_miss``, full size (64 entries, 4 contexts) over 4 regions,
       one pair of entries compared
     - k-induction, depth 1
     - A line is added to the lowest free entry instead of the matching
       one. The recorded-owner invariant fails at step 3.
     - ``a_one_entry_per_region``
   * - Every instruction-table entry retires once per allocation, only
       after the piece that covers its last channel, and within six cycles
       with the register file ready after that piece was taken. No channel
       is written twice to either register of a pair, and an entry that
       retires without a fault has written every channel of its execution
       mask.
     - ``ceu_lsu_ret``, full size (128 entries), one entry followed
     - k-induction, depth 3
     - Every piece that is reported frees its entry, not only the last.
       The entry retires early at step 6.
     - ``a_retire_one``, ``a_retire_complete``, ``a_retire_bound``,
       ``a_write_once``, ``a_retire_written``
   * - At most one write runs per context and line, and a write runs only
       when every write that became open on its line before it has closed
       (rule 5 of the load-store protocol). A write runs from its start
       (``S_START`` or the exclusive read) to its final response.
     - ``ceu_lsu_wtab``, full size (32 entries, 4 sequences), one pair of
       entries compared
     - k-induction, depth 2
     - A held store starts without waiting for the older writes of its
       line. Two stores of one line run at once at step 5.
     - ``a_oldest_write_runs``
   * - A save writes each line of its image exactly once and no line
       outside it. A save that ends without a stop or a write error has
       written every line and reports the image size. A running save has a
       line taken by the data master, or ends, within 14 cycles of its
       start and of each line taken. Once it is told to stop (its context
       is killed) or gets a write error, it ends within 11 cycles with every
       request answered.
     - ``ceu_ctxsave_save`` at 2 warps sharing 2 register blocks, 4 write
       tags, one line followed
     - k-induction, depth 3
     - A halted save issues again once the stop falls. The stop bound's
       invariant for a waiting write command fails at step 8.
     - ``a_line_once``, ``a_line_offset``, ``a_ok_complete``,
       ``a_ok_all_lines``, ``a_end_answered``, ``a_end_ok``, ``a_tag_free``,
       ``a_line_gap``, ``a_job_bound``, ``a_halt_end``, ``a_halt_bound``,
       and in ``ceu_ctxsave_chk`` ``a_abort_bound`` and ``a_abort_idle``
   * - A context that leaves PREEMPTING (killed or faulted) has no job
       queued or active in the engine, and ``cs_ctx_busy`` low, within 13
       cycles, whatever phase its save was in.
     - ``ceu_ctxsave``, full size (16 warps, 4 contexts), with both streams
       replaced by free outputs and saves only
     - PDR, unbounded
     - not run in ``make formal-faults``. By hand, a queued job of a killed
       context that is never dropped keeps it busy past the bound at step
       17.
     - ``a_abort_idle``, ``a_abort_bound``

A proof that follows one entry or one pair picks it freely at the start and
keeps it, so the proof holds for every entry or pair. Where a proof names a
depth, the induction closed at that depth from any state that meets the
stated invariants, and the same depth was checked from reset.

Sizes and reductions
--------------------

The arbiter takes its sizes from parameters. Its proof runs at 4 warps and
2 contexts, where PDR converges. The concurrent assertion keeps the bound
derived for full size, which Microarchitecture, section Arbiter, states.
The requests, the holds and the head kinds of the load-store port are free
inputs, and a warp counts as waiting only while it requests and is not
held, so the bound covers only the wait at the arbiter, the wait for a
backlogged context and the cycles lent to other contexts included. The
pipe feed and the retire-at-issue event are free inputs, and the harness
sets ``QUEUE_CYCLES`` to 0, so the pipe counts as fed whenever the feed
input was high in the cycle before. The arbiter waits, or holds the quanta
back, only in such cycles, and the count of queued cycles only picks which
of them, so every sequence of decisions under any setting and any count is
one the proof covers, and the wait is limited by its budget alone. The backlog is cut from 16 cycles to 3, and the wait budget of a
round is ``floor(T / 2)`` as at full size, here 1 cycle. A charge of 0 stands for an instruction with no enabled channel and
for a control instruction, which cost one cycle. The bound at the proved
size is 112 cycles for a context of weight 2 and 268 for one of weight 1.

The share unit takes its sizes from parameters, and its proof runs at the
smallest size at which the contexts still compete for the pool. Every head
of the harness is global, so the proof says nothing about SLM and message
heads, which the share rule never holds. The share checker asserts in
simulation that an SLM head is held only while every SLM credit is in use
(``a_slm_hold_reason``). Each of the
two contexts can have three instructions in flight, so together they fill
the pool of 4 and start contention. While both are active, the context of
weight 2 takes part from two instructions in flight and the one of weight 1
from one. The round that comes off the served counts is two grants per
unit of weight. Under the assumptions below, no context is held for more
than 20 consecutive cycles, and a BMC run with the limit set to 18 finds a
hold of 19 cycles, so the bound is nearly tight. The unit keeps each
weighed count as a product that follows its count by additions, and the
harness proves three lemmas with the bound: every product equals its count
times its weight, the round's product equals the round times the weight,
and each weighed register holds the previous count times the weight, all
once the unit's copy of the weights has settled after reset. Without them
PDR ran past eight minutes. The planted-fault run leaves the lemmas out, so
that the bound itself catches the fault. The bound at full size
depends on the memory latency, so the checker's ``a_hold_bound`` allows
1,048,576 cycles and catches only a hold that never ends.

PDR runs with the down step of its generalization and with
counterexamples to generalization (``abc pdr -n -c``), which cut its
process time from 331 s to 41 s under the same machine load (33 s in the
results below). BMC to depth 50 checks the same
assertion from reset, which the unbounded proof already covers, and it
stays because it takes about ten seconds.

The return unit, the miss table and the write table have no size
parameters and are proved at full size. The payloads of the miss table and
the write table are cut to one bit through their ``PAY_W`` parameters,
which the properties do not read.

The miss table is proved at full size over four regions. It compares
regions only for equality and slices none of their bits, so any two entries
that could share a region can be shown sharing one of four. The harness
records the entry that each context and region was last allocated to, and
asserts that every entry in use is its key's recorded entry, which closes
the induction at depth 1.

The return-unit and write-table proofs follow one entry or one pair and keep
the harness's record of it (channels sent and written, order of opening,
transactions outstanding) next to the module's own state. Invariants that
tie the two together are asserted with the property, so the induction
starts only from states that agree with the record. The retirement bound
is closed the same way: the cycles counted plus the work left in the unit
ahead of the entry's last piece never exceed eight, and every cycle with
the register file ready takes at least one step of that work.

The save stream takes its warp count and its number of write tags from
parameters (``WARPS`` and ``TAGS``), and its proof runs at 2 warps and 4
tags. The register blocks are not a parameter. The harness assumes instead
that the saved warps hold at most 2 blocks between them, so an image has at
most 21 lines and every tag is used up to six times in one save, which
covers the wait for a tag's response that a full turn of the tags brings.
The engine instantiates the stream with 128 tags, so at full size no tag
is reused within a save of this size. Two warps are always walked in slot
order, whatever their workgroups, and the harness places each record by
that order. The data of the image (state fields and register rows) is tied
to zero and not followed, because the properties are about lines only.

The harness follows one line of the image, chosen freely and then fixed,
and states where it is: still ahead of the walk, in a record queue, in the
state reader, among the register reads in flight, in the write command
register, or written. Exactly one of these holds for a line of the image
and none holds for any other line. With invariants on the walk, the two
record queues and the order of the register reads in flight, this closes
the induction at depth 3. The gap bound is closed by the cycles left until
the next line can be taken, which the harness works out from the same
places and the neighbour bounds, and the stop bound by the cycles left
until each request in flight is answered.

A save takes at most 21 lines, so the gap bound limits a save that is not
stopped to 22 x 14 = 308 cycles from its start, and a stopped one ends 11
cycles after the stop at most. A direct bound on the length of a save was
tried first and did not decide. PDR did not converge in five minutes, and
BMC found a save of 62 cycles but had not decided a bound of 70 after ten
minutes. The figures of 14 and 11 cycles are bounds at which the induction
closes. It does not close at 10 for either, so they are not shown to be
tight.

The harness also covers a whole save of two warps and one block (13 lines)
and a save that is stopped. A run in cover mode to depth 45, made by hand
and not part of ``make formal``, reached the whole save at step 22 and the
stopped one at step 3, so the assumptions leave such saves possible.

The engine's top (``ceu_ctxsave``) has no size parameters. It takes its
warp and context counts from ``ceu_defs.vh``, and it instantiates the save
stream with 128 tags and the restore stream with a ring of 128 lines of 512
bits, so the two streams cannot be shrunk inside it. Its proof runs at full
size with both streams replaced by modules of the same ports whose outputs
are free (``ceu_ctxsave_save_stub.sv`` and ``ceu_ctxsave_restore_stub.sv``).
The save stream's outputs are constrained only by what its own proof
shows: a job ends only while one runs, a good end is an end, and a stopped
job ends within 11 cycles of its stop. That bound was proved at the reduced
size, so the engine proof holds for a save stream that meets it. No RESUME
is sent and the restore stream stays idle, because the restore stream's
properties are not proved. The queue, the quiescence registers and the
stop register are the engine's own RTL.

The stop is registered from ``ctx_pstate`` one cycle after the context
leaves PREEMPTING, and the job leaves ``pending_reg`` and ``cs_ctx_busy``
one cycle after the stream's ``job_end``, so a save killed in the cycle of
its start keeps the context busy for 13 cycles. PDR finds that case with a
bound of 12, so 13 is tight. A queued save whose context leaves PREEMPTING
before it starts is dropped in the next cycle.

Assumptions
-----------

Each harness assumes only what the neighbouring logic is meant to
guarantee. Except where the table says otherwise, the same facts are
concurrent assertions in the bound checker.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Proof
     - Assumption
     - Checker assertion
   * - arbiter
     - Each grant is charged one cycle after its ``grant_valid`` pulse with 0
       to ``K`` cycles, a warp that requests belongs to a live context, and
       the weights do not change.
     - ``a_live_requester``. The charges and the weights are not
       asserted.
   * - share unit
     - A warp is granted one cycle after the decision, and only while it
       requests and is not held. A decision is made whenever a warp that is
       not held requests. A context retires only instructions in flight, has
       at most three in flight, and retires one at least every second cycle
       while it has any. Every head is a global instruction, and each global
       credit comes back with its grant.
     - ``a_retire_granted``. The grant timing, the in-flight limit, the
       retirement time and the credits are not asserted, because at full
       size they depend on the memory path.
   * - miss table
     - A line is allocated only when no entry matches the lookup key, and
       a line is added only to the matching entry.
     - ``a_alloc_on_miss``, ``a_add_on_match``
   * - return unit
     - The address unit allocates only a free entry. Pieces of an
       entry come only while it is allocated, name only channels of its
       execution mask that no earlier piece named, and stop after the piece
       that completes it.
     - ``a_alloc_free``, ``a_alloc_offered``, ``a_piece_live``, ``a_piece_pending``,
       ``a_piece_after_last``
   * - write table
     - Only a free entry is reserved. The lookup stage decides only a
       request it holds, under the key it was accepted with. A first pass
       is sent only when no write is open on its line, a store is never
       sent as an exclusive write, and a completion is taken only when
       offered. Responses and operation results name a transaction that is
       outstanding.
     - ``a_accept_free``, ``a_cmd_in_pipe``, ``a_cmd_key``,
       ``a_cmd_kind``, ``a_first_send_closed``, ``a_done_take_valid``,
       ``a_excl_rsp_outstanding``,
       ``a_calc_done_outstanding``, ``a_wrsp_outstanding``

   * - save stream
     - A save starts only while the stream is idle, on a 64-byte aligned
       base, with the context's warps holding at most 2 blocks, and their
       blocks and workgroups stay as they were while it runs. SIMT control
       takes a state read within 2 cycles and answers it once, within 2
       cycles of taking it. The register read port grants within 2 cycles.
       The data master takes a write within 2 cycles and answers every
       write exactly once, within 4 cycles of taking it and in any order,
       with OKAY or an error. The stop is free in every cycle.
     - ``a_start_idle``, ``a_base_aligned``, ``a_table_stable``,
       ``a_st_done_taken``, ``a_wr_rsp_tag``, ``a_sv_wait_bound`` (at 32
       cycles). The read port's, the master's and the response times are not
       asserted, because at full size they depend on the memory path.

   * - engine
     - Commands follow the control block's rules: a PREEMPT only for a
       context in PREEMPTING with no job, and no RESUME. The save stream
       ends a job only while one runs, and within 11 cycles of its stop.
       The restore stream stays idle.
     - ``a_preempt_state``, ``a_queue_room``, and the save stream's own
       proof. The absence of RESUME is a reduction of the proof, not a
       rule.

What the proofs leave out:

- The restore stream: each image line read once, each warp launched once,
  and its end after a kill of a RESUMING context, and with it every
  restore job in the engine proof. The engine proof also leaves out the
  order of jobs and the quiescence rule, which it does not state.
- The save stream at full size. Its bounds are proved at 2 warps and 4
  tags with the neighbour bounds of the assumptions, and the engine proof
  assumes the stop bound at full size.
- The order of writes in the L1 as a whole. The write-table proof relies on
  the L1 lookup stage for the first-pass check, which the checker asserts in
  simulation and the protocol models check at the message level.
- The share unit's destination holds. Every head in the share harness is a
  global instruction whose credit comes back with its grant, so only the
  share rule holds a warp.

Running the proofs
------------------

From the repository root, run:

.. code-block:: sh

   make formal-run

It runs ``formal-compact``, ``formal-arbiter``, ``formal-share``,
``formal-lsu-miss``, ``formal-lsu-ret``, ``formal-lsu-wtab`` and
``formal-ctxsave``, and
appends one line for each to ``build/logs/results.txt``. Each one runs ``formal/NAME/run.sh``, whose work
folder is ``build/formal/NAME``. ``make formal`` runs the same proofs and the
equivalence proofs of mutants, and closes with a count.

``make formal-faults`` applies each proof's planted fault (``fault.sed`` in
its folder) to a copy of the module in ``build/formal/NAME-fault`` and
passes only when the proof fails on it. The load-store faults are searched
by bounded model checking (to depth 8 for the miss table and 12 for the
return unit and the write table), the share fault by BMC to depth 50, and
the arbiter fault by PDR. The save-stream fault is searched by BMC to
depth 20, and ``formal-fault-ctxsave`` runs only the save stream proof.

Results
-------

Every proof passed in ``make formal-run``, pinned to two cores of a shared
machine of eight cores under a load of about 6 to 12. The process time is
the CPU time that SymbiYosys reports for the proof, and the wall time is
the one ``make`` recorded. The whole target took 315 s. The share proof was
run again alone after its lemmas were added, on two cores of a machine
under a load of about 8 (``make formal-share``). The share proof was run
again alone (``make formal-share``) after the share rule's limit to global
instructions was added, and the arbiter proof (``make formal-arbiter``) on
this version's arbiter and harness, under a load of about 15, and the
figures of both rows come from those runs.

.. list-table::
   :header-rows: 1

   * - Target
     - Result
     - Process time
     - Wall time
   * - ``formal-compact``
     - complete proof
     - 31 s
     - 20 s
   * - ``formal-arbiter``
     - complete proof (PDR)
     - 685 s
     - 873 s
   * - ``formal-share``
     - BMC to depth 50 passed, complete proof (PDR)
     - 25 s and 83 s
     - 221 s
   * - ``formal-lsu-miss``
     - complete proof (induction, depth 1)
     - 131 s
     - 131 s
   * - ``formal-lsu-ret``
     - complete proof (induction, depth 3)
     - 6 s
     - 6 s
   * - ``formal-lsu-wtab``
     - complete proof (induction, depth 2)
     - 62 s
     - 60 s
   * - ``formal-ctxsave``
     - complete proofs (save stream by induction, depth 3, and engine by
       PDR)
     - 39 s and 2 s
     - 43 s

``formal-ctxsave`` (``formal/ctxsave/run.sh``) runs the save stream proof
and then the engine proof. It was run alone (``make formal-ctxsave``)
under a load of about 35 on the eight cores. An earlier run of the save
stream proof under a load of about 50 took 176 s of wall time and 51 s of
process time.

With the default PDR settings, ``formal-share`` took 506 s on the same two
cores under a load of about 25 to 30, of which PDR took 331 s of process
time.

``make formal-faults`` caught each planted fault at the step named in the
table of properties, in 88 s in all, before the arbiter's repair. The
arbiter's fault was run again on its own on this version (``make
formal-fault-arbiter``) and was caught at step 392 in 938 s. The save-stream
fault was run on its own (``make formal-fault-ctxsave``) and was caught at
step 8 in 5 to 27 s, depending on the load. Two more faults were run once by hand and are not
part of ``make formal-faults``. One gives the second state line the number
of the first, and BMC to depth 14 found the invariant that puts every line
in exactly one place failing at step 10. The other never drops a queued job
of a context that has left its state, and PDR found the engine's bound
broken at step 17. The miss-table and write-table faults
were also run in the load-store unit testbench (``unit-lsu-random-a`` with
the faulty module in place of the original), where
``a_one_entry_per_region`` and ``a_oldest_write_runs`` failed on them.
