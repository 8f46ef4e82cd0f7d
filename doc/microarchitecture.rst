Microarchitecture
=================

This document gives the interfaces between the units of ``ceu_core``. The
widths, fields and codes named here are the macros of ``ceu_defs.vh``. Every
interface is synchronous to ``clk``. A valid/ready pair transfers when both
are high at a rising edge. Pulses are one cycle wide.

Reset
-----

Every unit registers the block's ``rst_n`` itself, and its logic takes its
reset from that register (``rst_n_reg``). The levels that assemble units
(``ceu_core``, ``ceu_lsu`` and the tops) only pass ``rst_n`` on, so no reset
register drives more than one unit, and the reset net of each unit is buffered
inside that unit's own layout. Every unit's register is loaded from the same
input at the same edge, so all units enter reset one edge after ``rst_n``
falls and leave it one edge after ``rst_n`` rises, in the same cycle. The
parts of a unit (the L1's tables, the collector units, the SFU inside the
integer pipe) take the unit's register. A unit that owns one of the block's
own ports (the control block, dispatch, instruction fetch, the load-store
unit's AXI master and the message unit) also gates every valid and response
output of the block with its register, so that no transfer leaves the block
while its logic is in reset, and its ready outputs come from a register.
Interfaces between units are not gated by reset, because both ends of each
are reset at the same edge, and a transfer that completes at that edge is lost
on both sides.

Pipe feed and result
--------------------

The operand collector of each ALU port feeds its pipe one compressed cycle at
a time. Lane ``l`` of a 128-bit bus is bits ``32*l+31:32*l``. The collector has
already applied the immediate and the compaction crossbar. Source modifiers
(``abs``, ``neg``) are applied inside the pipe.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Signal
     - Width
     - Meaning
   * - ``in_valid``
     - 1
     - A compressed cycle is presented.
   * - ``in_ready``
     - 1
     - The pipe accepts the presented operation now. It comes from a
       register and is low only while the pipe's input register holds an
       operation that waits for its writeback slot (see below).
   * - ``in_op``
     - ``CEU_POP_W``
     - Opcode, ``func``, ``neg``, ``abs`` and ``imm_en`` (fields ``CEU_POP_*``).
       With ``imm_en`` the immediate is already in ``in_b``.
   * - ``in_lane_en``
     - 4
     - Lanes that carry an enabled channel. A disabled lane produces no
       result and its operands are don't-care.
   * - ``in_a``, ``in_b``, ``in_c``
     - 128
     - Sources 0, 1 and 2 per lane.
   * - ``in_pred``
     - 4
     - Per-lane predicate operand of SEL (integer pipe only), already
       negated by ``pneg``.
   * - ``in_tag``
     - ``CEU_PTAG_W``
     - Returned unchanged with the result.
   * - ``out_valid``
     - 1
     - A result is presented. There is no back-pressure.
   * - ``out_lane_en``
     - 4
     - ``in_lane_en`` of the operation.
   * - ``out_data``
     - 128
     - Result per lane. A compare returns its condition in bit 0 of the lane
       and zero elsewhere.
   * - ``out_tag``
     - ``CEU_PTAG_W``
     - ``in_tag`` of the operation.

Every operation accepted is taken into the pipe's input register and leaves
it in the next cycle, unless it must wait. FP32, FP16x2 and conversion
operations take ``CEU_FPU_LAT`` cycles from acceptance to ``out_valid``, and
FP64 operations ``CEU_FP64_LAT``. Integer operations take ``CEU_INT_LAT``
cycles and SFU operations ``CEU_SFU_LAT``. Results of different latencies
never meet at the writeback slot. An FP32 or integer operation whose result
would land in the same cycle as that of an FP64 or SFU operation that left
the input register earlier stays in the input register, one cycle for each
such result, and its latency grows by the cycles it waited. ``in_ready`` is
low in exactly those cycles, so no other operation is accepted while one
waits. FP64 and SFU operations never wait, so a stream of them runs at one
operation per cycle.

The ``abs`` and ``neg`` modifiers act on sources read as floating point:
both halves for H2F and the FP16x2 operations, bit 31 for F2D, and bit 63
for FP64 sources. I2F and U2F ignore them. FP64 results leave bits 127:64 of
``out_data`` zero, and D2F leaves bits 127:32 zero.

One-lane operations (SFU, and FP64 on the C variant) use lane 0 only.
An FP64 operand of a channel is ``{hi, lo}`` in bits 63:0 of ``in_a``,
``in_b`` or ``in_c`` (lanes 0 and 1), and the FP64 result is bits 63:0 of
``out_data``. F2D takes FP32 in lane 0 and returns FP64; D2F takes FP64 and
returns FP32 in lane 0.

Each pipe registers ``rst_n`` itself, so its logic is in reset from the
second edge with ``rst_n`` low up to and including the first edge after
``rst_n`` rises. The pipe drops the results in flight at the first edge of
its own reset, after which ``out_valid`` is low and ``in_ready`` high. An
operation offered at an edge in the pipe's own reset is lost, so the first
operation may be offered in the cycle after that edge. SFU operations take
no source modifiers.

S2R reaches the integer pipe with its value already in ``in_a`` (the collector
fills the source latch with the channel numbers, the slot or the context), and
the pipe returns ``in_a``. MOV returns ``in_b`` when ``imm_en`` is set and
``in_a`` otherwise.

Compaction
----------

``ceu_compact_sched`` is combinational. From the execution mask and the mode
it gives, for up to four compressed cycles ``k`` and lanes ``l``, the channel
taken and the lane enable. It also gives the per-quad swizzle (a source
position and an enable for each quad and lane) and the per-cycle lane quad
select, which is how the datapath applies the schedule: the operand latch is
swizzled once per quad when it is loaded, and each compressed cycle then
selects one quad per lane.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Signal
     - Width
     - Meaning
   * - ``exec_mask``
     - 16
     - Execution mask.
   * - ``mode``
     - 2
     - ``CEU_MODE_OFF``, ``CEU_MODE_BCC`` or ``CEU_MODE_SCC``.
   * - ``one_lane``
     - 1
     - SFU operation.
   * - ``quarter``
     - 1
     - FP64 operation.
   * - ``cycles``
     - 3
     - Compressed cycles of the four-lane schedule, 0 for an empty mask.
   * - ``feed_cycles``
     - 5
     - Cycles presented to the pipe: ``cycles``, or for one-lane and quarter
       operations the sub-cycles, where feed cycle ``j`` is lane ``j % 4`` of
       compressed cycle ``j / 4`` on lane 0 of the pipe.
   * - ``charge``
     - 5
     - Pipe cycles charged to the context's deficit: ``feed_cycles``, or 1
       for an empty mask under ``CEU_MODE_SCC`` and ``CEU_MODE_OFF`` and 0
       under ``CEU_MODE_BCC``.
   * - ``swz_sel``
     - 32
     - Source position within quad ``q`` for lane ``l``, bits
       ``8*q+2*l+1:8*q+2*l``.
   * - ``swz_en``
     - 16
     - Lane ``l`` of quad ``q`` holds an enabled channel, bit ``4*q+l``.
   * - ``quad_sel``
     - 32
     - Quad taken by lane ``l`` in cycle ``k``, bits ``8*k+2*l+1:8*k+2*l``.
   * - ``lane_en``
     - 16
     - Lane ``l`` is enabled in cycle ``k``, bit ``4*k+l``.
   * - ``chan``
     - 64
     - Channel taken by lane ``l`` in cycle ``k``, bits ``16*k+4*l+3:16*k+4*l``.

A disabled entry selects ``swz_sel = l`` and ``quad_sel = k``, so ``chan`` is
always ``{quad_sel, swz_sel[quad_sel]}``. Mode 3 schedules as OFF.

``ceu_compact_swz`` applies the per-quad swizzle to a 512-bit vector (or to a
1024-bit pair, instantiated twice). ``ceu_compact_sel`` picks the four lanes
of one compressed cycle from a swizzled vector. ``ceu_compact_inv`` places the
four result lanes of cycle ``k`` back into their channels of a 512-bit result
buffer and gives the per-channel write enables.

Warp table and launch
---------------------

``ceu_dispatch`` owns the warp table. It publishes, for every slot, whether
it holds a live warp (``warp_valid``), its context (``warp_ctx``), its
register size in blocks (``warp_blocks``) and its block map (``warp_map``,
entry ``e`` of slot ``s`` at bits ``8*(32*s+e)+7:8*(32*s+e)``). Register ``r``
of slot ``s`` is at bank ``(r[1:0] + s[1:0]) % 4``, row
``{map[s][r[7:3]], r[2]}``. The save engine also reads the warp's dispatch
tag (``warp_tag``, bits ``16*s+15:16*s``) and the barrier slot of its
workgroup (``warp_wg``, bits ``4*s+3:4*s``).

A warp is launched with one ``launch_valid`` pulse carrying its slot, context,
kernel PC and channel mask, after its payload and zero fill are written. Every
unit with per-warp state initialises it for that slot on this pulse. A warp
leaves with one ``free_valid`` pulse, after which the slot may be launched
again at the earliest in the following cycle.

A slot is taken when a warp is placed, which for a warp from the stream is
its header decision and for a restored warp its placement from a
reservation. ``warp_valid`` rises only with the launch, so fetch, the
scoreboard and the arbiters never see a warp whose registers are still being
written. A restored warp is launched with ``launch_restore`` high, its resume
PC on ``launch_pc`` and its saved active mask on ``launch_mask``. The stream
and the restore never launch in the same cycle. The launch event on
``CEU_RET_DISPATCH`` carries the warp's dispatch tag in ``CEU_RET_TAG`` for
every launch, and ``CEU_RET_RESTORE`` for a restored one.

Dispatch writes payload and zero fill through four register-file writers,
``CEU_RFW_DISPATCH + b`` on bank ``b``, one 512-bit row per accepted write
with every channel enabled. They have the lowest priority of all writers.
Restored registers use the same writers. A restored write that waits for
its bank takes the writer ahead of the payload and zero fill of a warp from
the stream.

The row and data of a dispatch writer, the completion beat and the quota
fault report are defined only while their valid is high. Dispatch loads
them ahead of its late decisions, so they can change while the valid is low.

Dispatch frees one warp at a time, the lowest slot first among those that
are ready, and returns its blocks one per cycle before the ``free_valid``
pulse. A warp is ready to be freed in these cases:

.. list-table:: Freeing a warp
   :header-rows: 1
   :widths: 40 30 30

   * - Case
     - Waits for ``sb_idle``
     - Completion beat
   * - The warp has ended (``exit_valid``).
     - yes
     - OK
   * - Its context is draining.
     - yes
     - FAULTED or KILLED
   * - Its context is PREEMPTING and ``cs_save_done`` marked it.
     - no
     - OK with ``CEU_DONE_PREEMPTED``
   * - It was placed from a reservation and not launched, and its context
       left RESUMING.
     - no
     - none

The beat is loaded into the output register before the blocks are
returned. ``retire_pulse`` (``C_RETIRED``) counts only the first case.
The free reads registered copies of the context states, so it acts on a
drain or a preemption one cycle after ``ctx_state`` or ``ctx_pstate`` shows
it. The barriers see a drain in its own cycle.

``ctx_live`` of a context is high while the context holds a slot, from the
cycle after a header of it fits, and also while the output register holds
a beat of one of its warps (any status but DROPPED). It is formed from
registers alone and falls in the later of the cycle of the last
``free_valid`` pulse and the cycle after the last beat is taken. Because a
beat cannot be withdrawn once valid, ``ceu_ctrl`` ends a drain or a save
only while ``ctx_live`` is low, so no beat of a context's warp is presented
after its kill-done or once it reads PREEMPTED. The header placement reads
the held slots alone, so a waiting beat does not delay it.

Barriers
--------

``ceu_simt`` pulses ``bar_arrive_valid`` with the slot when a warp executes
BAR, and waits. ``ceu_dispatch`` counts the arrivals of each workgroup's
barrier, counting ended warps as arrived, and pulses ``bar_release`` with one
bit per slot to release every waiting warp of the workgroup together. When a
context drains, every barrier of that context is released.

Each workgroup takes one of 16 barrier slots with its first warp and keeps
it while any of its warps holds a slot or is still to be placed. A barrier
stays closed while warps of its workgroup are still to be placed, and a
placed warp that has not been launched counts as a member that has not
arrived. A restored workgroup takes a barrier slot of its own with its first
warp, with no arrival recorded.

A ``bar_withdraw`` pulse for a context clears the recorded arrival of every
warp of that context. Such a warp still waits in SIMT control, so dispatch
marks it withdrawn. A withdrawn warp takes no part in a barrier and is
released only by a drain of its context, with one ``bar_release`` pulse in
the cycle after dispatch sees the drain. Its mark is cleared by that pulse
or by its free. An arrival in the same cycle as the withdrawal is recorded.

Fetch and decode
----------------

``ceu_ifetch`` fetches for a live warp of an enabled context whose buffer is
empty (``ibuf_count`` is 0) and which has no fetch in flight. A fetch returns
the instruction at ``fetch_pc`` and, with ``fetch_second``, the one at
``fetch_pc + 16`` when it lies in the same 32-byte half line. After it returns
a pair containing a control-class instruction (opcode class 3, or any
instruction that decode will route to the control port), ifetch fetches
nothing more for that warp until ``redirect_valid`` gives its next PC.
``fetch_error`` marks a fetch whose AXI read returned an error. Decode turns
it into an instruction that faults (``CEU_INFO_FETCH_ERR``) when it reaches
the head, so the fault is precise.

A fetch passes four stages. The pick chooses one warp per cycle, round robin,
from registered copies of ``warp_valid``, the context state and
``ibuf_count``, so a warp whose buffer empties is picked two cycles later at
the earliest. Each way of the data RAM takes its address, enable and write
enables from registers of its own, and the pick loads them for the RAM read
in the next cycle. The tags, valid bits and contexts of the line and of the
next line are read from flops in the same cycle as the RAM and registered,
with the invalidation of that cycle applied, together with the next line and
the next PC. No beat is written in that cycle, because the pick waited for
the beat register to be empty. The tags are compared in the cycle after the read,
and the pair leaves from the output register in the cycle after that. A read
beat is registered, and a cycle later it is written to the RAM through the
same registers, so a pick waits while a beat is registered. A launch, redirect or
free of the warp while its fetch is in flight cancels the fetch.

``ceu_decode`` writes a fetched pair into the warp's two-entry buffer and drops
whatever follows a control instruction in the pair. Each buffered instruction
carries its PC, its decoded summary (``CEU_INFO_*``) and a per-warp sequence
number that starts at 0 at launch and counts every buffered instruction.
Illegal instructions and fetch errors are routed to the control port.
A grant on any port (``grant_valid``, ``grant_slot``) removes the head of its
warp.
The head is presented from a register, so ``head_*`` are stable while
``head_valid`` is high. An illegal or fetch-error instruction carries only the
control port and its fault bit in ``CEU_INFO_*``, and reads and writes no
register. PC bits 3:0 are ignored.

An invalidation clears every valid line of the context in one cycle, so
``inval_busy`` is high for one cycle. Fills of the context that are
outstanding at the request are not installed, and the warps waiting on them
fetch again.

A warp of a context whose ``ctx_stop`` is high is not picked. The pick reads
the stop through the same register as the context state, so a pick can
still happen in the first cycle of the stop and none after it. A fetch
already picked completes and writes its pair into the buffer.

``fetch_busy`` of a context reports that one of its warps can be picked,
that a fetch of one of its warps is in the RAM access or lookup stage or
waits for a fill, or that a pair has been delivered and the buffer count of
the warp is not yet seen non-zero and fetch has not stopped behind a control
instruction. The report is registered because ``warp_ctx`` is an input, so
``fetch_busy`` shows each of these states one cycle late. In a stopped
context no warp can be picked from the second cycle of the stop on, so once
``fetch_busy`` is low in a cycle after the first cycle of the stop, it stays
low while the stop lasts and no fetch of the context writes a buffer again.

``warp_pc`` gives, for each warp, the address of its next fetch. A launch
(with or without ``launch_restore``) sets it to ``launch_pc`` and a redirect
to ``redirect_pc``. The lookup that delivers a pair moves it past the pair,
one or two instructions. A fetch error leaves it at the failing address.

Resume PC
~~~~~~~~~

The save engine takes the resume PC of a quiescent warp from three
sources, in this order. Each gives the warp's next unissued instruction.

.. list-table::
   :header-rows: 1
   :widths: 28 22 50

   * - Warp
     - Resume PC
     - Reason
   * - Waiting at a barrier (``st_bar``)
     - ``st_bar_pc``
     - The BAR was issued, but its arrival is withdrawn, so it must run
       again.
   * - Buffer head valid
     - ``head_pc``
     - The head is the oldest instruction not yet granted. This covers a
       control instruction at the head, whose fetched successor was dropped
       and already counted in ``warp_pc``, and a fetch-error instruction,
       whose ``head_pc`` is the failing address.
   * - Buffer empty
     - ``warp_pc``
     - Every buffered instruction has issued. A control instruction that
       was granted has completed, because its ``ctrl_done`` is part of
       quiescence, and its redirect has set ``warp_pc``. Otherwise
       ``warp_pc`` lies just past the last pair written, or at the address
       of a fill that returned an error and has not been fetched again.

A warp whose control instruction ends it or faults is never saved, because
it is freed or its context drains.

Scoreboard
----------

``ceu_scoreboard`` keeps eight pending-write entries per warp. An entry holds a
destination register (one register, or a pair) or a predicate register.
``ready`` (presented per port as ``req``) and ``idle`` come from registers.
At each edge the scoreboard
applies the cycle's grants, releases, ``src_done``, ``ctrl_done`` and memory
counts to its entries and waits, and sets ``ready`` for the next cycle when
all of these hold:

* the head of this cycle is valid, the warp is live, its context is
  enabled in this cycle and reports no fault in it, and the warp is not
  launched in this cycle;
* no source register, destination register or predicate that the head reads
  or writes matches an entry that is still pending after the edge;
* the head writes nothing, or an entry is free after the edge;
* the warp's previous instruction has reported ``src_done``, which an ALU
  instruction does once the register file has promised every read of its
  sources, so no later write can reach those rows first, and a memory
  instruction once its address check has passed;
* no control instruction of the warp is outstanding (``ctrl_done``);
* for FENCE, the warp's memory counters are zero after the edge.

A grant allocates the entry ``free_id[slot]`` for the head's destination and
marks the warp as collecting and, for the control port, as waiting for
``ctrl_done``, so ``ready`` is low from the cycle after a grant until the
next head can be judged. ``rel_valid`` with a slot and an entry ID frees the
entry, and a dependent is requested from the cycle after its release.
``ready`` is still high in the grant cycle itself. The arbiter that granted
a warp ignores its request in that cycle (see below), and the share rule
ignores the request of the warp that its port grants. The scoreboard judges
the context of a warp in the cycle before the request, from ``ctx_state``
and from ``fault_valid``. A faulting instruction releases its entry in the
cycle in which its fault is reported, one cycle before its context leaves
ENABLED, so a fault report of a context keeps ``ready`` of all its warps low
from the next cycle. A ``KILL`` command is not seen until the state changes,
so a warp of a killed context can still be requested in the first cycle in
which the state reads DRAINING. A head that arrives in an empty instruction
buffer is requested from the cycle after it arrives.

``ctx_stop`` of a context holds ``ready`` of its warps low as any state
other than ENABLED does, judged in the cycle before the request. A port
can therefore still grant one instruction of the context in the second
cycle of the stop and none later. Nothing is discarded. ``ctrl_hold`` of a
warp, driven by SIMT control, holds ``ready`` low from the next cycle when
the head is for the control port, so no control instruction of the warp is
granted from the second cycle of the hold on.

The scoreboard presents ``ready`` already split by port (``req``, one
vector of ``CEU_WARPS`` bits per port) and registers, with it, the
destination kind of the head (``head_kind``: global, SLM, sampler or render
target), which the load-store arbiter reads. A ready warp keeps its head
until it is granted, so both describe the head of the cycle of the request.

``idle`` is high for a slot with no pending entry, no collecting instruction,
no outstanding control instruction and no memory operation, and with
``ready`` low in this cycle and in the cycle before. A grant answers the
request of the cycle before, so it can arrive just after the warp's context
began to drain, and the warp must not be freed under it.

``quiet`` is formed as ``idle`` without the outstanding control
instruction. A warp waiting at a barrier has its BAR outstanding, so its
``idle`` is low while its ``quiet`` can be high.

Arbiter
-------

One ``ceu_arbiter`` serves each port. ``req`` holds the warps whose head is
ready for that port, and ``hold`` the warps that the share rule holds on the
load-store port. When ``port_ready`` is high it grants at most one warp per
cycle with a one-cycle ``grant_valid`` pulse, with the slot and the context
of the warp (``grant_slot``, ``grant_ctx``). The issue stage reports the
pipe cycles of every granted instruction one cycle after the grant
(``charge_valid``, ``charge_cycles``), and the arbiter charges them to the
context of the granted warp. On the ALU ports the arbiter also sees the
handshake at which the pipe takes each cycle of work from the operand
collectors (``feed_valid``, ``feed_ready``), and the retire event of an
instruction that leaves the issue stage without reaching the pipe.

Contexts are served by deficit round robin. Each context has a deficit and a
quantum of ``16 * weight`` cycles (a weight of 0 is taken as 1). One context
holds the turn. In every cycle with ``port_ready`` high the port takes the
contexts in round-robin order starting from the holder, and grants the first
ready context that has deficit left. The holder is therefore granted in
every such cycle in which it has a ready warp and deficit left. When no
ready context has deficit left, and no context with work for the port
still has some (see below), every context adds its quantum in that cycle,
up to two quanta, and a ready context that the quantum makes positive
can take the grant, the holder first. The turn passes to the context that a
decision grants only when the holder has no deficit left after that
decision, so a gap in the holder's readiness (a branch, a refetch, a warp
waiting for its operands) is filled by the other contexts without ending its
turn, and the holder keeps its share. A context with no live warp has no
deficit left.

A context still has work for the port for ``BACKLOG_CYCLES`` (16) cycles
after it last had a ready warp. When no ready context has deficit left but
such a context has, the quanta are not added. Otherwise a context whose
warps are briefly all at the other ALU port (or waiting for their next
head) would lose its share to the contexts that fill the gap, because the
quanta would be added while it still had deficit. In such a cycle the port
either waits for that context or lends the cycle to another one.

The port waits, granting nothing, only while its pipe has work queued. The
arbiter counts the pipe cycles charged to its grants and not yet taken by
the pipe (``feed_valid`` and ``feed_ready`` both high). An ALU instruction
that retires at issue (no enabled channel, or a bounds fault) never reaches
the pipe, and the issue stage's retire event gives its charge back
(``skip_valid``, ``skip_cycles``). A bounds fault gives back no cycles, so a
retire that gives back none arms a clear of the count, which then happens
after 15 cycles in which the pipe took nothing, unless the count reaches
zero first. Without such a retire the count is never cleared, because the
collectors can wait longer than that for their operands with work queued
(while the register file takes the writes of a dispatch), and a count
cleared then would stay short for as long as the pipe stays busy.
The port waits when the pipe took a cycle of work in the cycle before and at
least ``QUEUE_CYCLES`` (8) cycles are still queued, so the pipe goes on
running from the operand collectors while the backlogged context's warps
come back. The port also waits at most ``T / 2`` cycles (rounded down)
between two additions of the quanta, where ``T`` is the sum of the quanta.
The load-store and control ports have no pipe feed of their own
(``feed_valid`` tied low), so they never wait, and global loads that wait on
memory never hold up an SLM or message head there.

When the port does not wait, a ready context that is less than its quantum
in debt borrows the cycle. It is granted in round-robin order from the
holder, its deficit goes below zero by the cycles charged, and it repays
them out of its next quantum. A context whose debt reaches its quantum
borrows no more. When no ready context can borrow, the port holds the
quanta back and waits while its pipe took a cycle of work in the cycle
before and still has any charged cycle queued, because adding the quanta
then would drop the deficit that the lending left unspent. Once the pipe
has nothing queued, or the wait budget is spent, the quanta are added.
Waits and holds draw on the same budget. The pipe is therefore left idle
for a backlogged context only while it still has queued work, and a
context's debt never exceeds its quantum and the charges still on their
way.

A context has deficit left when its deficit is positive after the charges
that land in the decision cycle (see the table below) and, in a cycle that
adds the quanta, after its quantum. Charges still on their way are not
counted, so a deficit can fall below zero by the bound given below. A ready
warp is one in ``req`` that is not in ``hold`` and that the arbiter does not
ignore in that cycle, which it does for the warp granted by the previous
decision and for a warp marked in ``serial`` after a grant of the same
destination. While ``port_ready`` is low no decision is made and the turn
stays, but the deficits still take the charges that land. A positive
deficit of a context is cleared in the cycle after ``ctx_live`` falls, and a
debt is kept, so a context whose warps come and go still repays what it
borrowed. A holder whose last warp has retired therefore loses the turn at
the next decision that does not add the quanta. A decision that adds them
keeps the turn with such a holder if its quantum makes it positive, because
the quantum is counted before the deficit is cleared, but it grants the
first ready context after the holder all the same.

A context that cannot fill its weight share of a port (a few warps of short
divergent loops, for example) is granted less than its quantum between two
additions of the quanta, so its deficit climbs to two quanta. Once it holds
the turn it keeps it, and it is granted in every cycle in which it has a
ready warp and ``port_ready`` is high. The other contexts share the cycles
that it leaves in proportion to their weights, because each of them that
stays ready spends one quantum between two additions, and repays from the
next what it borrows beyond it. Such a context loses
the turn only if a burst of its own grants uses up its deficit before the
next addition, and until the turn first reaches it, it is served in
round-robin order like the others. The weight-share target therefore
applies to saturating contexts, whose warps, run alone, keep the port busy.
The figure by which a fairness test shows that its contexts saturate is
given in the Test Plan, section Arbitration fairness.

.. list-table:: Deficit rules
   :header-rows: 1
   :widths: 28 72

   * - Event
     - Effect on the deficit
   * - Grant
     - 1 cycle, in the cycle after the decision
   * - Charge
     - ``charge_cycles - 1`` more, in the cycle after ``charge_valid``, so
       every grant costs ``max(1, charge_cycles)``. An instruction with no
       enabled channel and a control instruction cost one cycle.
   * - Grant of a ready context that is not positive (a borrowed cycle)
     - 1 cycle and the charge as above. Allowed only while the deficit is
       above minus one quantum.
   * - No ready context positive, no wait, and either no context with work
       for the port positive or no ready context above minus one quantum
     - ``+16 * weight`` for every context, capped at ``32 * weight``
   * - Context without live warps
     - set to 0 if positive. A debt is kept and repaid by the next quanta.

Within the context the ready warp that was granted least recently on this
port wins. The grant pulses in the cycle after the decision on ``req`` and
``port_ready``, and in that cycle the arbiter ignores the request of the
warp it grants, from a register loaded with the one-hot pick of the
decision. The age order of that warp is updated in the same cycle, one
cycle after the decision, which leaves the order among the other warps as
it was. Weight writes reach the arbiters one cycle after the write.

The port idles with a ready warp only in a cycle that waits for a context
with work for the port, as above, or in a cycle that adds the quanta and in
which every ready context is still at least its quantum in debt after them.
A cycle that adds the quanta grants a ready context that the quantum makes
positive, the holder first, or else one that it leaves less than its quantum
in debt. A deficit stays between ``-(Q + 3 * (K - 1))`` and ``2 * Q`` for
the context's quantum ``Q``, where ``K`` is the largest charge, because a
context is granted only while it is less than its quantum in debt and at
most three of its charges can still be on their way. A ready warp of
context ``c`` is granted within

``WARPS * (3 + (R(c) + 1) * (3 * (T - Q(c)) + 1 + floor(T / 2)))``

cycles with ``port_ready`` high, where ``Q(c)`` is its quantum, ``T`` the sum
of the quanta and ``R(c) = 1 + floor(3 * (K - 1) / Q(c))`` the number of
quanta that it may need to be less than its quantum in debt again. The other
contexts take at most ``3 * (T - Q(c))`` grants before each quantum is added
and before ``c`` is granted once it can be, because no deficit exceeds two
quanta, a context borrows at most one quantum, and every grant costs at
least one cycle. The port waits at most ``floor(T / 2)`` cycles between two
additions. With ``K = 31`` and the weights 4:2:1:1 this is 44,960 cycles for
a context of weight 1 and 12,384 for the context of weight 4. The proof and
the checker use this bound (see Formal Proofs).

On the LSU port ``ceu_arbiter_share`` removes a warp from ``req`` only by
one of the holds below. Every other ready warp is granted as on the ALU
ports.

On the LSU port the deficits alone cannot hold the weights when the memory
path is the bottleneck. A load holds its warp's scoreboard entry until its
data returns, so a context then issues only as fast as its own loads
complete, and every context can have a ready warp in the same proportion.
The share rule therefore limits the global instructions of the contexts
that are ahead of a busy context which lags, and it applies only while the
load-store unit is full. It never holds an SLM or message instruction,
because those do not use the miss entries, and a context held by the rule
keeps issuing them.

.. list-table:: Share rule terms
   :header-rows: 1
   :widths: 22 78

   * - Term
     - Meaning
   * - In flight
     - A context's LSU instructions between grant and retirement. An
       instruction retires on ``CEU_RET_LSU_ISS``, ``CEU_RET_LSU_AGU``,
       ``CEU_RET_MSG`` without ``CEU_RET_PART``, or ``CEU_RET_LSU_WB``
       without ``CEU_RET_PART``. A retirement is counted one cycle late.
   * - Pool
     - 64 instructions, one per miss entry.
   * - Contention
     - Starts in the cycle after the instructions in flight of all contexts
       reach the pool, and ends in the cycle after they fall below a quarter
       of it (16).
   * - Active
     - A context with a ready warp on the port or an instruction in flight.
   * - Quota
     - The pool times the context's weight over the sum of the weights of
       the active contexts (a weight of 0 is taken as 1).
   * - Taking part
     - A context starts taking part when its instructions in flight reach
       half its quota, and stops when they fall below a quarter of it or it
       is no longer active.
   * - Served
     - The context's grants counted during contention, leaving out an SLM
       or message grant decided while the rule held the context. When every
       context taking part has been served 16 per unit of weight, that many
       are taken off every count, and a count stops at 0. Every count is cleared
       while there is no contention or no context takes part, and in the
       cycle in which the unit's registered copy of a weight changes, one
       cycle after the weight reaches ``cfg_weight``. A count wraps at its
       14 bits.

The global heads of a context ``c`` are held while there is contention
and some other context ``d`` that takes part has
``served[c] * weight[d] >= (served[d] + weight[d]) * weight[c]``, that is, while ``c`` leads ``d`` by one grant per unit of
weight. The hold is registered and follows a grant from the third cycle after
its ``grant_valid`` pulse. A context that is the only one taking part is
never held, and a context below a quarter of its quota never holds another,
so a light context with a few loads in flight never caps a busy one. Outside
contention no context is held by the share rule.

Destination holds keep a memory or message instruction at issue while its
destination could not take it, so that it never waits in a collector or the
address unit, where it would block every other instruction. The head's
destination is decoded from its opcode and ``space`` bit.

.. list-table:: Destination holds
   :header-rows: 1
   :widths: 20 80

   * - Destination
     - A warp whose head goes there is held while
   * - Coalescer (global LD, ST, ATOM)
     - eight global instructions are between grant and the cycle after they
       leave the global queue of ``ceu_lsu_agu`` for the coalescer, which
       is the depth of that queue. An instruction that retires at issue or
       faults in the address unit gives its credit back. The L1's miss
       entries and the instruction table are shared by the share rule.
   * - SLM (LD, ST, ATOM with ``space`` 1)
     - three SLM instructions are between grant and the cycle after they
       leave the SLM's input: the two entries of the SLM queue in
       ``ceu_lsu_agu`` and the SLM's input. An instruction that retires at
       issue or faults in the address unit gives its credit back.
   * - Sampler (SAMPLE)
     - a SAMPLE is between grant and the message unit, or the unit's SAMPLE
       packet buffer is not empty (``sample_room`` low), or both sampler
       tags of the warp's slot are in use.
   * - Render target (RTWRITE)
     - an RTWRITE is between grant and the message unit, or the unit's
       render-target packet buffer is not empty (``rt_room`` low).

The destination holds are registered. The unit computes them in the cycle
before they apply, from the credits and flags after that cycle's grant, but
the grant of the next cycle is not known yet. For that grant the unit
marks, in ``serial``, the warps whose destination a second instruction could
not enter (the SLM with one credit left, the sampler and the render target),
and the arbiter ignores such a warp in the cycle after it granted one of the
same destination. Two back-to-back decisions therefore
never share one credit. ``sample_room``, ``rt_room`` and the sampler tags of
each slot are taken one cycle late. Each of them falls only when the message
unit takes a message, which the busy flag of its destination covers until
the take is seen.

A warp held by the share rule waits for one of three events: contention
ends, every context that its context leads stops taking part, or those
contexts are granted enough to catch up. A context that takes part has
instructions in flight, so it either retires them and stops taking part, or
is granted and catches up, and the held context gets no counted grant
meanwhile, so its lead cannot grow by more than the grants decided before
the hold took effect. The hold therefore ends within a bound set by the retirement time of
the other contexts' instructions.

The share proof (``make formal-share``) checks this bound at reduced size:
two contexts of one warp each, weights 2:1, a pool of 4, counters of 3 bits,
weights of 2 bits and served counts of 5 bits, at most three instructions of
a context in flight, one retirement per cycle, each context retiring one of
its instructions at least every second cycle while it has any, and an
arbiter that grants whenever a warp that is not held requests. Under these conditions no context is held
for more than 20 consecutive cycles. PDR proves this completely, and BMC to
depth 50 passes as well. With the limit set to 18, BMC finds a hold of 19
cycles, so the bound is nearly tight. The share checker asserts the same
property in every top-level test with a limit of 1,048,576 cycles, which
catches only a hold that never ends, because the bound at full size depends
on the memory latency.

A warp held for its destination waits until that destination frees room:
the coalescer takes a global instruction, the SLM finishes an instruction, or
the message unit sends its packet, which the sampler or render target must
accept.

The eight global credits cover the round trip from a grant through a
collector unit to the coalescer at the rate of the address unit, so they do
not limit a context whose global instructions the L1 takes. With them
``make test-mem-bandwidth`` measured 30.57 bytes per cycle and ``make
test-drr-lsu`` 3.36% off the weight share. With six, the same tests gave
8.05% off, outside the 5% limit, because the collector units' two-cycle
register reads hold more of the credits before the queue, and with four
5.45% and 24.80 bytes per cycle. Ten credits gave the same figures as
eight.

Issue
-----

``ceu_issue`` serves the FPU and integer ports. On a grant it takes the head of
the granted warp and forms the execution mask from the active mask and the
guard. It checks every register the instruction reads or writes against
``8 * warp_blocks``, translates each register into its bank and row, and
computes the compaction schedule (``ceu_compact_sched``) for the charge. An
instruction that fails the bounds check raises a precise register-bounds
fault, retires with ``CEU_RET_FAULT`` set and releases its scoreboard entry.
An instruction with an empty execution mask retires at issue and releases its
entry. Either of these also pulses ``src_done``. Any other instruction is
passed to the operand collector on ``iss_valid``/``iss_ready`` as a
``CEU_ISS_*`` word. A register-bounds fault reports the first failing
register number in ``ADDR``.

The issue stage translates the registers of a grant into banks and rows in
the grant cycle, from the warp's map, and holds up to three granted
instructions in order. The map of a warp is written before it is launched
and does not change while it is live. The arbiter registers its grant, so
``port_ready`` high in a cycle promises that the issue stage can take a
grant in the next cycle. On the FPU and integer ports ``port_ready`` comes
from a register and is high while at most one instruction is held, so a
collector that takes one instruction per cycle lets the port grant in every
cycle. The load-store port's ``port_ready`` is formed in the same cycle from
the held entries, the instruction leaving the stage (taken by the collector
or retired at issue) and the grant of this cycle, and is high while at most
one instruction would stay held. The load-store collectors take about one
instruction every second cycle, so the port's grants follow each take, and
a promise one cycle late moved the context shares of ``drr-lsu`` past the
5% limit.

SIMT control
------------

``ceu_simt`` holds each warp's active mask, its four predicate registers and
its mask stack. It executes the control instructions granted on the control
port, illegal instructions and fetch errors included, one per cycle. For each
it pulses ``ctrl_done`` and, unless the warp ends, faults or waits at a
barrier, ``redirect`` with the next PC. A warp that executes BAR pulses
``bar_arrive`` and completes when ``bar_release`` has its bit. A warp whose
last channel exits pulses ``exit_valid``. The predicate write ports
(``pw_*``) write compare results for the channels of ``pw_mask``.

Completions leave one per cycle in round-robin order of the slot, so
``ctrl_done`` can follow its grant by up to 18 cycles. A faulting instruction
retires with ``NEXT_PC`` equal to its own PC, and an EXIT that ends the warp
with PC + 16, neither with a redirect. ``bar_release`` is taken only while the
slot waits at BAR, including the cycle in which the BAR executes. A BAR
released in that cycle completes through the round-robin queue, like one
released later, so the release does not reach the pick of the cycle. The
executing warp's masks, stack depths and predicates are read in the grant
cycle, with the predicate writes of that cycle merged in, and its top frame
is read from the stack RAM in the same cycle.
This relies on a warp having at most one control instruction in flight,
which fetch ensures by stopping after it. Dispatch
pulses it only for slots whose arrival it has recorded, also when it releases
the warps of a draining context. Frames are
kept in a RAM and are never rewritten by BREAK, CONTINUE or EXIT: per-warp
masks of removed channels are applied when a frame is read back. Each frame
holds its kind (IF or LOOP) and an else flag beside its three masks, and ELSE
writes its frame back with the flag set. The completion pick reads only
registers, so a completion that leaves in its execute cycle is also written
to its warp's holding registers. Active masks
and predicates are read by the issue stages as flat buses (slot ``s``
at bits ``16*s+15:16*s``, predicate ``p`` of slot ``s`` at
``16*(4*s+p)+15:16*(4*s+p)``).

``bar_wait`` is the wait register of each warp. It is set in the cycle
after a BAR executes without its release and cleared in the cycle after
the release is taken, so it is still high in the cycle in which
``bar_release`` is taken. The output is not formed from ``bar_release``
because a path from that input to the save engine would have no time left.
A warp freed while it waits (after a save) keeps the register set until
its slot is launched again, and dispatch sends it no release.

State read and load ports
~~~~~~~~~~~~~~~~~~~~~~~~~

The save engine reads a warp's state through the read port and writes it
back, into another slot, through the load port. Both ports take one
access at a time, and ready is low while one is under way or the unit is
in reset.

A read that is taken copies the warp's active mask, predicates, depth,
barrier wait and BAR PC at once, clears the frame fields and then reads
the frames from the stack RAM, from the top down. A control grant always
has the RAM read port, so the frames are read in cycles without a grant.
``st_rd_done`` pulses in the cycle after the last frame arrives, and the
fields then hold until the next read is taken.

The RAM keeps frames in execution form, and the read port converts them
into the image form as follows.

.. list-table::
   :header-rows: 1
   :widths: 18 41 41

   * - Frame
     - ``st_entry``
     - ``st_other``
   * - IF
     - Entry mask, less exited channels and the channels that BREAK or
       CONTINUE removed in the loop around it
     - Else mask, cleared the same way
   * - LOOP
     - Entry mask, less exited channels
     - Continue mask: the warp's own for the innermost loop, else the one
       kept in the next LOOP frame above, less exited channels

The removed channels that apply to an IF frame are the warp's own for
frames above the innermost loop, and the ones kept in the next LOOP frame
above for the others. ``st_else`` is set only for IF frames.

A load that is taken registers its fields. In the next cycle the slot's
predicates, depth and loop count are written, together with the warp
registers that the image leaves out: the removed channels are cleared, the
continue mask is the ``other`` mask of the innermost LOOP frame, and the
alive channels are the union of every frame's two masks. These are found
from the registered fields, because the frame fields arrive too late in the
take cycle to be scanned. The frames are written from the bottom up in
cycles in which no control instruction executes, with each LOOP frame
keeping the ``other`` mask of the LOOP frame below it. A launch with
``launch_restore`` keeps all of this, sets the active mask to
``launch_mask`` and adds it to the alive channels. It can come in the cycle
after the take, in which the alive channels are taken from the load being
written. Every other launch clears the slot's state.

SIMT control holds the control port through ``ctrl_hold`` (see
Scoreboard). The slot being loaded is held from the cycle after the load
is taken until its last frame is written, so its first control
instruction cannot read a frame before it is written, even when the
restore launch follows the load at once. Every slot is held while an
access has waited eight cycles without finishing, so the RAM becomes free
within three cycles. A read is therefore done, and a load written, at most
30 cycles after it is taken, and the checker asserts a bound of 32 cycles.
A read is not taken in the cycle after a load is taken, nor while a load
is still writing frames, because a restored context can be stopped again
before its last load is written.

Operand collector
-----------------

``ceu_opcoll`` holds four collector units for each ALU port. An issued
instruction takes a free unit (``iss_ready`` is high while one is free). A
unit requests the bank of each source it still needs, and the bank scheduler
grants each bank to one unit per cycle, the oldest request first, while the
register file's ``rd_gnt`` is high for that bank. The grant is the register
file's promise, and the data return two cycles later, when the unit latches
them. Once every read of a unit is promised, the unit pulses ``src_done`` for
its warp. This is safe before the data return, because the register file
makes a promised read before any write accepted from the promise on. When
several units of one port are ready to report together, the pulses go out one
per cycle, the oldest instruction first. A unit whose sources are latched
starts feeding its pipe when the pipe is free and the writeback has a free
result buffer. It allocates that buffer with ``alloc_valid`` in the first
cycle in which it offers its first compressed cycle, passing its
``CEU_ISS_*`` word, and the allocation stands whether or not the pipe takes
that cycle then. It then presents one compressed cycle per cycle. The
collector takes the free buffers from ``buf_free`` of the previous cycle,
less the buffer it allocated in that cycle, so a buffer is allocated at the
earliest in the second cycle in which ``buf_free`` shows it free. No output
of the collector depends on ``buf_free``, ``feed_ready`` or ``rd_gnt`` in the
same cycle. In a cycle in which the save engine asks for a bank
(``sv_rd_req`` and ``sv_rd_bank``), the scheduler grants that bank to no
unit, because the register file serves the save read first. The unit is
free when its last compressed cycle has entered the pipe, so the next
instruction can start in the following cycle. The tag of
each compressed cycle gives the result buffer, the feed cycle number and the
first and last flags.

The issue bus arrives half a period into the cycle, which leaves too little
time for the compaction schedule. Each ALU port therefore registers the
execution mask, compaction mode and width flags of its bus, computes the
schedule in the next cycle and loads it into the unit that took the
instruction. The unit builds an S2R channel vector in that cycle too. Nothing
reads a unit's schedule earlier, so this costs no cycle. A unit with no reads
can be picked by the feed in the cycle its schedule is loaded, and the feed
then takes its first quad selects from the schedule itself. The feed holds
the quad selects of the current compressed cycle, the operation width and a
one-hot copy of the current unit in registers of its own, so that the
operand multiplexers to the pipe start at registers.

Register file
-------------

``ceu_regfile`` holds four banks of 512 rows by 512 bits, each a single-port
RAM with a write enable per channel, built as four arrays of four channels.
Every cycle each bank performs one write or one read. Every pin of every
array (enable, row, write enables and data) is driven from a register of
``ceu_regfile`` that is placed with the array's macros, so no macro pin is
reached from a port through logic. These registers are loaded at the end of
cycle ``c`` with the access that the array makes in cycle ``c + 1``.

Each writer has one stage register. A write offered while ``wr_ready`` is
high is accepted into it, and every accepted write spends at least one cycle
there. In each cycle every bank picks the oldest staged write for it (writes
accepted in one cycle by writer number) and loads it into the bank's
registers, so the write is made in the next cycle. ``wr_ready`` is high while
the writer's stage is empty or its write is picked in that cycle, unless a
save read holds writes off (below), so a writer alone on its bank makes one
write per cycle whatever the collectors' reads do. A bank
makes its writes in the order they were accepted, each within nine cycles of
its acceptance.

Writes win over reads. ``rd_gnt`` of a bank is high while no staged write
waits for it, and a read requested with ``rd_gnt`` high is promised: it is
loaded into the bank's registers at the end of that cycle and made in the
next. A read promised in cycle ``c`` therefore returns the row with every
write accepted before ``c`` and none accepted from ``c`` on, which is the
collision rule of the interface document. ``wr_ready`` and ``rd_gnt`` come
straight from registers, because the pick of the next cycle is made with the
stage contents of the next cycle.

The save engine has a read port of its own on the register file
(``sv_rd_req``, ``sv_rd_bank``, ``sv_rd_row``), driven from the engine's
registers. Its read is promised in a cycle in which ``rd_gnt`` of its bank
is high, exactly as a collector's read, and it then takes the bank ahead of
the collectors' ``rd_req``. The engine forms its grant itself from
``rd_gnt`` of its bank and its own request. A grant formed in
``ceu_opcoll`` or ``ceu_regfile`` would be a path from an input to an output
of a unit, which the port budgets leave no time for. The row is on
``rd_data`` of the bank two cycles after the promise, and no collector
latches it. The request must hold, with its bank and row, until it is
promised.

Because writes win, a save read waits while writes are staged for its bank.
Once a request has waited eight cycles, ``wr_ready`` of every writer is held
low until the read is promised. No new write is then taken, and the bank
makes the at most eight writes already staged for it, one a cycle, so a save
read waits at most 16 cycles. A writer whose ready is held low keeps its
write and offers it again, as it does when its bank is busy.

.. list-table:: Save read port
   :header-rows: 1
   :widths: 30 10 60

   * - Signal
     - Width
     - Meaning
   * - ``sv_rd_req``
     - 1
     - A read of one row, held until promised.
   * - ``sv_rd_bank``, ``sv_rd_row``
     - 2, 9
     - The bank and row of the read.
   * - ``rd_gnt`` of ``sv_rd_bank``
     - 1
     - The read is promised in a cycle in which this and ``sv_rd_req`` are
       high. At most 16 cycles of waiting pass before it.

.. list-table:: Register file timing
   :header-rows: 1
   :widths: 40 60

   * - Event in cycle ``t``
     - Result
   * - Write accepted (``wr_valid`` and ``wr_ready``)
     - Made in one of the cycles ``t + 2`` to ``t + 9``. ``rd_gnt`` of its
       bank is low from ``t + 1`` up to and including the cycle before it
       is made. If the write is not made in ``t + 2``, ``wr_ready`` of the
       writer is low from ``t + 1`` and high again in the cycle before the
       write is made.
   * - ``rd_req`` with ``rd_gnt`` high
     - The read is promised and made in ``t + 1``, and ``rd_data`` holds the
       row in cycle ``t + 2``, and only then.
   * - ``rd_req`` with ``rd_gnt`` low
     - Nothing. The request may be made again in a later cycle.
   * - ``sv_rd_req`` with ``rd_gnt`` of its bank high
     - As for ``rd_req``. The bank reads ``sv_rd_row`` whatever ``rd_req``
       of the bank asks.
   * - ``sv_rd_req`` unpromised for the eighth cycle
     - ``wr_ready`` is low from ``t + 1`` up to and including the cycle in
       which the read is promised.
   * - Reset
     - Staged writes and promised reads are dropped. No array is enabled
       from the second cycle of reset.

RAM wrappers
------------

Every RAM of the design is an instance of ``ceu_ram_sp`` (one port, a write
enable per slice) or ``ceu_ram_1r1w`` (one read and one write port). An array
of up to 4,096 bits is built from flops. A larger array is built from the
PDK's RAM macros when ``CEU_RAM_MACROS`` is defined, as synthesis does:
``fakeregfile_128x64`` for ``ceu_ram_1r1w``, and ``fakeram7_128x64`` or
``fakeram7_256x32`` for ``ceu_ram_sp``. An instance of ``ceu_ram_1r1w`` with
``SHALLOW`` set takes ``fakeregfile_32x46`` instead. The write table's payload
(32 entries of 1,188 bits) is built that way, as 26 macros with every row
used, where the default shape would take 19 macros of 128 rows with three
quarters of each empty.

Read data are valid only in the cycle after a read. In any other cycle, such
as the one after a write to ``ceu_ram_sp`` or after an idle cycle, the macros
drive unknown data, so a reader must take the data in that cycle or read
again. The flop body gives X in those cycles in simulation, so that a reader
that relies on held data fails its tests without the macros too. A read of
``ceu_ram_1r1w`` at the address that the same edge writes returns the old
data.

The simulation models of the four macros are in ``dv/macros/``. A build
with ``+define+CEU_RAM_MACROS`` and the file list ``dv/macros/macros.f``
simulates the macro bodies of the wrappers. ``make test-macros`` runs the
top-level tests that way, with their logs in ``build/logs-macros/``, and the
``unit-ram`` and ``unit-ram-macros`` tests of ``make test`` check both bodies
of the wrappers against a reference model.

Writeback
---------

``ceu_wb`` holds the eight result buffers of its port (``CEU_WQ_DEPTH``).
A buffer is held from the first compressed cycle of its instruction until
the cycle after its last register write. With the pipe latency, the staged
register write and the collector's registered view of the free flags, four
buffers held the FPU at 84.6% busy in ``benchmark``, under its target. Each
result lane is
placed into its channel by the inverse of the compaction schedule
(``ceu_compact_inv``). When the last compressed cycle of an instruction has
landed, its buffer writes the register (two writes for a pair) with the
execution mask as channel enable. In the cycle after its last write is
accepted, or after it reaches the head of the completion order if it writes
no register, the buffer pulses ``rel_valid``, writes a compare's predicate on
``pw_*`` and retires the instruction, and ``buf_free`` shows it free from
that cycle. These outputs come from registers and never depend on
``rf_wr_ready`` in the same cycle.

Retire events
-------------

Every instruction that is granted retires exactly once, on one of the
``CEU_RET_PORTS`` retire buses of ``ceu_core`` (``ret_valid``, ``ret_bus``),
which the testbench monitor observes. The fields are the ``CEU_RET_*``
macros. A warp launch is reported on ``CEU_RET_DISPATCH`` with opcode
``CEU_RET_OP_LAUNCH``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Meaning
   * - ``SLOT``, ``CTX``, ``SEQ``, ``PC``, ``OP``
     - The warp, its context, the instruction's sequence number, PC and
       opcode.
   * - ``EXEC``
     - Execution mask.
   * - ``DST``, ``DST_WR``, ``DST_PAIR``
     - Destination register, whether it was written, and whether it is a
       pair.
   * - ``WMASK``
     - Channels written, equal to ``EXEC`` for a register write.
   * - ``DATA``, ``DATA_HI``
     - The whole destination register after the write (and its pair), as
       written to the register file with the write mask applied over the old
       value for the retire of a writeback port; for the channels outside
       ``WMASK`` the bus carries don't-care values.
   * - ``PRED_WR``, ``PREG``, ``PMASK``
     - A predicate write, its register, and the predicate value after the
       write for the channels in ``EXEC``.
   * - ``ACTIVE``, ``NEXT_PC``, ``DEPTH``
     - For control instructions, the active mask, next PC and stack depth
       after the instruction.
   * - ``FAULT``, ``CODE``
     - The instruction faulted with this code and had no effect.

Faults and drain
----------------

Each fault source reports on ``fault_valid`` with a ``CEU_FREP_*`` word.
``ceu_ctrl`` records the first fault of each context and puts an ENABLED,
PREEMPTING or RESUMING context into the draining state. In that state no
warp of the context is ready, collected instructions complete, barriers are
released, and dispatch frees each slot when it is idle. The context reads
HALTED from the cycle after the first cycle in which ``ctx_live`` is low (no
live warp and no completion beat of its warps waiting), no
fill is outstanding (``ifetch_ctx_busy``, ``lsu_ctx_busy`` and
``msg_ctx_busy`` are low) and ``cs_ctx_busy`` is low. A fault of a context in
any other state is recorded if it is the first and sets the fault bit, but
leaves the state as it is. A DRAINING context is already draining, and a
DISABLED, HALTED or PREEMPTED context has no warp to drain.

After an ``inval_req`` or ``slm_zero_req`` pulse, the matching busy input must
be high from the following cycle until the work is done, and ``ceu_ctrl``
samples it from the cycle after the pulse. ``ENABLE``, ``INVAL`` and
``RESUME`` each pulse ``inval_req``, and only ``ENABLE`` pulses
``slm_zero_req``.

``ceu_dispatch`` raises ``ctx_header`` for the context of the header it is
deciding on, from registers alone, and ``ceu_ctrl`` refuses a ``DISABLE`` of
that context in the setup cycle, as it does for a fault report. Either could
otherwise make the context live or draining in the access cycle, after the
response is registered. A ``PREEMPT`` is refused for a fault report in its
setup cycle for the same reason, but not for a header, because a workgroup
placed up to the access cycle is completed before the context quiesces.
``ceu_ctrl`` also keeps the APB address of the setup phase in a register and
decodes its writes from it in the access phase.

Context save and restore
------------------------

``ceu_ctrl`` keeps the context state that software reads on ``ctx_pstate``
(``CEU_PST_*``, three bits per context). The execution units follow the
two-bit run state ``ctx_state``, in which PREEMPTING and RESUMING read
ENABLED and PREEMPTED reads HALTED, so that a preempted context's
instructions in flight complete as in any enabled context. ``ctx_stop`` is
high for a context in PREEMPTING or PREEMPTED. It is registered in
``ceu_ctrl`` and holds the context's warps in the scoreboard and in fetch
as ``DRAINING`` does, without discarding anything.

``ceu_ctxsave`` runs one save or restore stream at a time, taking jobs in
the order of their commands. Every interface below is valid/ready unless
it is named a pulse or a level. A request is held until it is taken, with
one exception: when a restore stops (its context leaves RESUMING, or a
restore fault), the restore stream withdraws the requests to dispatch and
SIMT control that were not taken, in the cycle after the stop, and its
context leaves RESUMING within four cycles of the withdrawal.

.. list-table:: Control block and save engine
   :header-rows: 1
   :widths: 30 10 60

   * - Signal
     - Width
     - Meaning
   * - ``cs_preempt_req``
     - 4
     - Pulse from ``ceu_ctrl`` in the cycle after a ``PREEMPT`` takes
       effect.
   * - ``cs_resume_req``
     - 4
     - Pulse from ``ceu_ctrl`` once a ``RESUME`` has taken effect and the
       context's invalidation is done.
   * - ``cfg_save_base``
     - 4 x 32
     - ``C_SAVE_BASE`` of each context, stable while the context is
       PREEMPTING or RESUMING.
   * - ``cs_save_done``
     - 4
     - Pulse from ``ceu_ctxsave``: every write of the image has been
       acknowledged. Dispatch then frees the context's warps with PREEMPTED
       beats, and ``ceu_ctrl`` makes the context PREEMPTED once
       ``ctx_live`` is low.
   * - ``cs_save_bytes``
     - 18
     - Image size, valid with ``cs_save_done``.
   * - ``cs_resume_done``
     - 4
     - Pulse: every saved warp has been launched. ``ceu_ctrl`` makes the
       context ENABLED.
   * - ``cs_ctx_busy``
     - 4
     - Level: the engine holds a job of the context or has a request of
       it in flight. A drain of the context does not end while it is high.
   * - ``fault_valid``, ``fault_report``
     - 1, 78
     - Source ``CEU_FSRC_CTXSAVE``, codes ``CEU_FAULT_SAVE`` and
       ``CEU_FAULT_RESTORE``, slot and PC 0, address of the failing line.

The engine ends a job of a context whose ``ctx_pstate`` leaves PREEMPTING or
RESUMING (kill or fault) once its requests in flight are answered, and
discards read data that arrive after that.

Quiescence
~~~~~~~~~~

A context in PREEMPTING is quiescent when, for two cycles in a row, every
live warp of it is quiet, ``lsu_ctx_busy``, ``msg_ctx_busy`` and
``fetch_busy`` of the context are low, and ``disp_quiet`` of the context is
high. A warp is quiet when the scoreboard's ``idle`` is high, or its
``quiet`` is high and SIMT control's ``bar_wait`` is high.

.. list-table:: Quiescence inputs
   :header-rows: 1
   :widths: 30 10 60

   * - Signal
     - Width
     - Meaning
   * - ``quiet`` (scoreboard)
     - 16
     - As ``idle``, except that a control instruction still outstanding
       does not count.
   * - ``bar_wait`` (SIMT control)
     - 16
     - The warp executed BAR and has not been released. Registered, so it
       is low from the cycle after a release is taken.
   * - ``fetch_busy`` (fetch)
     - 4
     - A fetch of a warp of the context is between the pick and the write
       into its instruction buffer, or waits for a fill. Registered, so it
       shows each fetch state one cycle late.
   * - ``disp_quiet`` (dispatch)
     - 4
     - The context has no open workgroup and no ended warp still to be
       freed.

Two of these inputs are registered in their units, and the two samples
make up for the cycle of delay. ``fetch_busy`` cannot rise again once it is
low after the first cycle of the stop (``A + 1``), and the first sample, in
``A + 2``, already shows cycle ``A + 1``. ``bar_wait`` is still high in the
cycle in which a release is taken, and a pair of samples that ends in that
cycle can be quiet only when the release follows a last arrival, because an
exit that opens a barrier holds ``disp_quiet`` low in the cycle before the
release. The save then starts after the release. SIMT control has cleared
the wait before the engine's first state read can be taken, and the BAR's
redirect sets ``warp_pc`` at least two cycles before ``st_rd_done``, so the
warp is saved past its barrier, which every warp of the workgroup has
reached.

At the start of the write step the engine pulses ``bar_withdraw`` for the
context. Dispatch then forgets every recorded arrival of the context's
barriers. A drain that follows still releases the withdrawn warps, which
still wait in SIMT control.

Save stream
~~~~~~~~~~~

The engine walks the context's live warps in image order from dispatch's
warp table: ``warp_valid``, ``warp_ctx``, ``warp_blocks``, ``warp_map``,
and the new flat buses ``warp_tag`` (16 bits per slot) and ``warp_wg``
(the workgroup's barrier slot, 4 bits per slot). For each warp it reads the
SIMT state through SIMT control's read port, forms the resume PC, writes
the two state lines and then reads every register through the save read
port of the operand collector.

The resume PC is ``bar_pc`` from the read port when the warp waits at a
barrier, else the head's ``head_pc`` when ``head_valid`` is high, else the
warp's entry of fetch's ``warp_pc`` bus (the address of its next fetch).

.. list-table:: SIMT control read and load ports
   :header-rows: 1
   :widths: 30 10 60

   * - Signal
     - Width
     - Meaning
   * - ``st_rd_valid``, ``st_rd_ready``, ``st_rd_slot``
     - 1, 1, 4
     - Read the state of a slot.
   * - ``st_rd_done``
     - 1
     - Pulse: the fields below hold the state of the slot last taken, and
       hold it until the next read is taken.
   * - ``st_active``, ``st_preds``
     - 16, 64
     - Active mask, and predicate ``p`` at bits ``16p+15:16p``.
   * - ``st_depth``, ``st_loop``, ``st_else``
     - 5, 16, 16
     - Stack depth and the frame flags, as in the image.
   * - ``st_entry``, ``st_other``
     - 256, 256
     - Frame masks as in the image, with removed channels cleared and zero
       at and above the depth.
   * - ``st_bar``, ``st_bar_pc``
     - 1, 32
     - The warp waits at a barrier, and the PC of its BAR.
   * - ``st_ld_valid``, ``st_ld_ready``, ``st_ld_slot``
     - 1, 1, 4
     - Load the state of a slot that is not live, from the fields below.
   * - ``st_ld_preds``, ``st_ld_depth``, ``st_ld_loop``, ``st_ld_else``,
       ``st_ld_entry``, ``st_ld_other``
     - as above
     - The state to load. The active mask comes with the launch.

A launch with ``launch_restore`` high keeps the predicates and stack that
the load port wrote for the slot and takes ``launch_mask`` as the active
mask. The load port writes the warp registers in the cycle after the load
is taken, so the launch must come no earlier than that cycle. Every other
launch clears them as before.

.. list-table:: Save read port of the register file
   :header-rows: 1
   :widths: 30 10 60

   * - Signal
     - Width
     - Meaning
   * - ``sv_rd_req``, ``sv_rd_bank``
     - 1, 2
     - A read of one register row, to the register file and to the bank
       scheduler of the operand collector, held until promised.
   * - ``sv_rd_row``
     - 9
     - The row, to the register file.
   * - ``rf_rd_gnt`` of ``sv_rd_bank``
     - 1
     - The engine forms the promise itself from its registered request and
       the register file's registered ``rd_gnt``. ``rf_rd_data`` of the bank
       holds the row two cycles after the promise. The save read takes its
       bank ahead of every collector, so it waits only for writes, and at
       most 16 cycles (see Register file).

Writes and reads of the image go through the load-store unit's AXI master,
on a port of their own (``cs_rd_*``, ``cs_wr_*``) that the master takes in
round-robin turn with the L1's commands. The port has the fields of the
L1's command port without ``excl``. Read responses (``cs_rd_rsp_*``) and
write responses (``cs_wr_rsp_*``) have no ready, because the engine
reserves a landing place for every read it issues.

Restore stream
~~~~~~~~~~~~~~

.. list-table:: Save engine and dispatch
   :header-rows: 1
   :widths: 30 10 60

   * - Signal
     - Width
     - Meaning
   * - ``rs_resv_valid``, ``rs_resv_ready``
     - 1, 1
     - Ask for the reservation of a whole context, with the three fields
       below. Taken at once. The request waits in dispatch.
   * - ``rs_resv_ctx``, ``rs_resv_warps``, ``rs_resv_blocks``
     - 2, 5, 9
     - The context and its counts from the header.
   * - ``rs_resv_whole``
     - 4
     - Level: the context's reservation is whole. Cleared when the context
       leaves RESUMING.
   * - ``rs_place_valid``, ``rs_place_ready``
     - 1, 1
     - Place one warp from the reservation, in image order, with the fields
       below.
   * - ``rs_place_ctx``, ``rs_place_blocks``, ``rs_place_first``,
       ``rs_place_wg_warps``
     - 2, 6, 1, 5
     - Its context and blocks, whether it opens a workgroup, and the
       workgroup's warp count.
   * - ``rs_slot_valid``, ``rs_slot``
     - 1, 4
     - Pulse: the slot of a placed warp, in the order of the requests.
   * - ``rs_reg_valid``, ``rs_reg_ready``
     - 1, 1
     - Write one restored register with the fields below.
   * - ``rs_reg_slot``, ``rs_reg_index``, ``rs_reg_data``
     - 4, 8, 512
     - The slot, the register and its line.
   * - ``rs_launch_valid``, ``rs_launch_ready``
     - 1, 1
     - Launch a placed warp once every register write of it has been
       taken, with the fields below.
   * - ``rs_launch_slot``, ``rs_launch_pc``, ``rs_launch_mask``,
       ``rs_launch_tag``
     - 4, 32, 16, 16
     - Slot, resume PC, active mask and dispatch tag.

Dispatch writes restored registers through its four writers, each on its
bank, and launches the warp with ``launch_restore`` high once every write
of it has been accepted by the register file. The launch event on
``CEU_RET_DISPATCH`` has ``CEU_RET_RESTORE`` set, and every launch event
carries the warp's tag in ``CEU_RET_TAG``.

Control block
~~~~~~~~~~~~~

Each context has its own state machine (``ceu_ctrl_ctx``), which holds the
state that software reads and registers the run state and ``ctx_stop`` from
the same next-state logic, so the three outputs change at the same edge. The
APB decode in ``ceu_ctrl`` judges every command in its setup cycle against
the state machine's outputs and passes it on as a one-cycle command in the
access cycle, which is called cycle ``A`` below.

.. list-table:: Outputs for each state
   :header-rows: 1
   :widths: 28 28 16 28

   * - ``ctx_pstate``
     - ``ctx_state``
     - ``ctx_stop``
     - ``C_CTRL`` busy
   * - DISABLED, ENABLED, DRAINING, HALTED
     - the same state
     - 0
     - ENABLE or INVAL in progress
   * - PREEMPTING
     - ENABLED
     - 1
     - INVAL in progress
   * - PREEMPTED
     - HALTED
     - 1
     - INVAL in progress
   * - RESUMING
     - ENABLED
     - 0
     - from the cycle after the ``RESUME`` to the cycle before
       ``cs_resume_req``, and while an INVAL is in progress

The transitions of the preemption states are given below. A fault report or
a ``KILL`` takes precedence over every other transition of PREEMPTING and
RESUMING.

.. list-table:: Preemption transitions
   :header-rows: 1
   :widths: 18 18 40 24

   * - From
     - To
     - Condition in cycle ``T``
     - Outputs
   * - ENABLED
     - PREEMPTING
     - ``PREEMPT`` in ``T = A`` and no fault report in ``A``
     - ``cs_preempt_req`` in ``A + 1``
   * - PREEMPTING
     - PREEMPTED
     - ``cs_save_done`` pulsed in an earlier cycle of PREEMPTING and
       ``ctx_live`` is low in ``T``
     - ``C_SAVE_SIZE`` and preempt-done from ``T + 1``
   * - PREEMPTING, RESUMING
     - DRAINING
     - fault report or ``KILL`` in ``T``
     - as for a drain from ENABLED
   * - PREEMPTED
     - RESUMING
     - ``RESUME`` in ``T = A``
     - ``inval_req`` in ``A + 1``
   * - PREEMPTED
     - HALTED
     - ``KILL`` in ``T = A``
     - kill-done from ``A + 1``
   * - RESUMING
     - ENABLED
     - ``cs_resume_done`` in ``T``
     - none

Each state becomes visible in the cycle after ``T``. The ``cs_save_done``
pulse is registered before it is used, so a context with no live warp
becomes PREEMPTED two cycles after the pulse, and ``cs_save_bytes`` is kept
from the pulse until then. A pulse of ``cs_save_done`` outside PREEMPTING,
or of ``cs_resume_done`` outside RESUMING, is ignored.

A ``RESUME`` waits for the invalidation that it starts. From cycle ``A + 2``
the state machine watches ``inval_req``, ``ifetch_inval_busy`` and
``lsu_inval_busy``, and in the cycle after the first cycle in which all three
are low it pulses ``cs_resume_req``. An ``INVAL`` accepted while the
``RESUME`` waits therefore delays the request until that invalidation is
done too. A fault or ``KILL`` before the request cancels it, so the engine
gets no request for a context that is already draining.

``C_SAVE_BASE`` keeps bits 31:6 only, because a write with any of bits 5:0
set is refused, and ``cfg_save_base`` reads with those bits zero. The
refusals while PREEMPTING and RESUMING keep it stable for the whole save or
restore. A ``KILL`` in PREEMPTED sets ``ctx_drain_kill`` as any ``KILL``
does, although no warp is left to end KILLED.
The restore stream is ``ceu_ctxsave_restore``. The engine's queue gives it
the two jobs of a resume, the header phase and the records phase, one at a
time, and only the reads of the running job are ever in flight. Its parts
are the header checks (``ceu_ctxsave_rs_hdr``), the landing buffer
(``ceu_ctxsave_rs_land``), the placement walker (``ceu_ctxsave_rs_place``)
and the record drain (``ceu_ctxsave_rs_drain``). The warp count
(``WARPS``) and the landing buffer depth (``RING_LINES``) are parameters,
so you can build the stream at a reduced size for a proof.

.. list-table:: Jobs of the restore stream
   :header-rows: 1
   :widths: 30 10 60

   * - Signal
     - Width
     - Meaning
   * - ``hdr_start``, ``hdr_ctx``, ``hdr_base``, ``hdr_quota_warps``,
       ``hdr_quota_blocks``
     - 1, 2, 32, 5, 9
     - Pulse: read the header line of the context's image at ``hdr_base``
       and check it against the quotas given with the pulse.
   * - ``hdr_done``
     - 1
     - Pulse: the header phase has ended, with the reservation requested,
       a restore fault reported or the job aborted.
   * - ``rec_start``, ``rec_ctx``
     - 1, 2
     - Pulse: the context's reservation is whole. Stream its records.
   * - ``rec_done``
     - 1
     - Pulse: every warp has launched, or the job has stopped and every
       read and every accepted placement has been answered.
   * - ``resume_done``
     - 4
     - Pulse: every saved warp of the context has launched.
   * - ``busy``
     - 4
     - Level: a job of the context is running.

Header phase
^^^^^^^^^^^^

The header line is read alone, with tag 0x80. It is registered where it
lands and checked in two register stages. The first stage checks every
field against its range, the quotas and the ``FIRST`` bits, and sums the
directory. The second compares the sum with ``BLOCKS`` and ``BYTES`` with
``64 + 128 * W + 512 * B``. A read error or any failed check gives one
restore fault with the address of the header line.

A header that passes is kept for its context: the warp count, the
directory, the ``FIRST`` bits, the record line count ``2 * W + 8 * B`` and
the address of the first record. Each context has its own copy, so all four
contexts can wait between their two phases at once. The stream then asks
dispatch for the reservation and ends the phase when ``rs_resv_ready`` takes
it. A header with ``W`` equal to 0 asks for no reservation. Its context has
no records, so ``resume_done`` pulses together with ``hdr_done`` and the
control block makes the context ENABLED.

Records phase
^^^^^^^^^^^^^

At ``rec_start`` the kept header of the context is copied into the job
registers, and the placement walker, the read issue and the drain start in
the next cycle. The walker sends one ``rs_place`` per cycle in image order.
Each carries the record's directory entry, its ``FIRST`` bit and the size of
its workgroup, which is the distance from the workgroup's first record to
the next ``FIRST`` bit or to ``W``. The slots that ``rs_slot`` returns are
stored in order.

The records follow each other from the line after the header, so the read
of record line ``n`` goes to ``base + 64 + 64 * n`` and the issue needs no
record state. The walker puts one command per cycle into a queue of two,
which offers them on ``cs_rd_cmd``, so its decisions do not wait for
``cs_rd_cmd_ready``. A line on a 128-byte boundary
with another line after it is read as a pair (``cs_rd_cmd_pair``), and any
other line alone. The tag is the landing entry of the first line, ``n`` mod
128, and the second line of a pair lands in the next entry. A command is
loaded only when the landing buffer has a free entry for each of its lines,
counted as lines issued minus lines taken out of the buffer, so every
response has its place when it arrives. Responses are registered and
written into the buffer in the next cycle. The stream takes a response in
every cycle and never holds the read data channel.

The drain takes lines out of the buffer in image order, at most one per
cycle. The head line leaves when it has landed, the slot of its warp has
returned, and its destination has room. It is read from the RAM and handled
in the next cycle, by its place in the record.

.. list-table:: Record lines in the drain
   :header-rows: 1
   :widths: 20 40 40

   * - Line
     - Check
     - Destination
   * - First state line
     - ``DEPTH`` at most 16, ``BLOCKS`` equal to the directory entry,
       ``WG_WARPS`` equal to the workgroup size
     - A launch entry (slot, resume PC, active mask, tag), and a hold
       register for the predicates, depth and frame flags.
   * - Second state line
     - None
     - The SIMT load register, with the held fields, offered on ``st_ld``.
   * - Register line ``j``
     - None
     - The register queue, offered on ``rs_reg`` with index ``j``.

A launch entry is complete when its SIMT load has been taken and its last
register line has been taken by ``rs_reg``, or at once for a warp with no
blocks. Complete entries leave through a launch register in image order.
Within a warp the SIMT load comes before the register writes, which follow
in register order, and every write of a warp is taken before any write of
the next warp. Bits 3:0 of ``rs_launch_pc`` are zero. When the last warp has
launched, ``resume_done`` and ``rec_done`` pulse.

Faults and abort
^^^^^^^^^^^^^^^^

An error response stops the walker in the cycle after it lands and marks
its entry, and the commands already queued are still sent. The fault is
reported when the drain reaches the first marked line, or a first state
line that fails its check, with the address of that line. Because reads and
the drain both follow image order, the reported line is the lowest failing
line of the image. After the fault the job stops. It
withdraws its requests to dispatch and SIMT control in the next cycle,
takes no more lines out of the buffer, discards every line that lands, and
pulses ``rec_done`` once every read has landed and every placement that
dispatch took has returned its slot. Warps already launched are left to
drain.

The job's context state is compared with RESUMING in a register. Once the
state has left RESUMING, a records phase stops in the same way two cycles
later, with no fault report and no ``resume_done``. An aborted header phase
waits for its header read to land and ends with no reservation, and a
reservation request still waiting is withdrawn one cycle after the state
change. A request that is offered before the stop, a reservation included,
can still be taken after the state has left RESUMING, so dispatch must
ignore it for a context that is no longer RESUMING.

Note that ``rs_place``, ``rs_reg``, ``st_ld`` and ``rs_launch`` can be
withdrawn without being taken when a job stops. Dispatch and SIMT control
must not wait for such a request, and dispatch must still pulse ``rs_slot``
for every placement that it took.

Rates and sizes
^^^^^^^^^^^^^^^

The data bus returns at most one line every two cycles, 32 bytes per cycle.
With the 170-cycle memory model and the registers of the AXI master, a line
is in flight for about 180 cycles, so about 68 lines must be in flight for
24 bytes per cycle and 90 to fill the bus. The 128-line landing buffer
covers 0.7 lines per cycle, and its spare entries absorb stalls of
``rs_reg``. The register queue offers two lines every three cycles, because
its credit counts the line being read out of the RAM, which is more than
the bus brings.

.. list-table:: Storage of the restore stream
   :header-rows: 1
   :widths: 40 30 30

   * - Storage
     - Size
     - Kind
   * - Command queue
     - 2 x 35 bits
     - Flops
   * - Landing buffer
     - 128 x 512 bits
     - ``ceu_ram_1r1w``
   * - Landed and error flags
     - 2 x 128 bits
     - Flops
   * - Register queue
     - 2 x 527 bits
     - Flops
   * - SIMT load and hold registers
     - 619 and 101 bits
     - Flops
   * - Launch entries and launch register
     - 4 x 71 and 68 bits
     - Flops
   * - Kept headers
     - 4 x 155 bits
     - Flops

The unit test ``unit-ctxsave-restore-rate`` restores an image of 16 warps
and 256 blocks from a memory that answers 174 cycles after each command
(170 cycles and the master's four registers), one line every two cycles,
with ``rs_reg_ready`` low three cycles in every sixteen.

.. list-table:: Restore rate
   :header-rows: 1
   :widths: 40 30 30

   * - Measurement
     - Result
     - Target
   * - Bytes per cycle from ``rec_start`` to ``rec_done``
     - 28.7
     - At least 24

Save engine
~~~~~~~~~~~

``ceu_ctxsave`` holds the job queue, the quiescence detector and the fault
merge, and instances the save stream (``ceu_ctxsave_save``) and the restore
stream (``ceu_ctxsave_restore``). Only one stream runs at a time, and the
top passes each stream's ports straight through. Every output of the top
and of the save stream comes from a register, except ``cs_ctx_busy``, which
is the OR of the queue's registers and the restore stream's busy level.

Job queue
^^^^^^^^^

A context has at most one job queued or active, so the queue has one entry
per context: a pending flag, the job kind (save, header or records) and one
age bit for each other context. A command pulse enters the entry of its
context at the end of its cycle. Entries that enter in the same cycle are
ordered by context number, lower first. The head is the pending entry with
no older pending entry, and it starts when the engine is idle. A records job
enters once the header job of its context has ended and ``rs_resv_whole`` of
the context is high. A queued job whose context has left the state it was
queued for (PREEMPTING for a save, RESUMING for the others) is dropped from
the queue before it starts.

You can rely on the following timing. ``cs_ctx_busy`` rises in the cycle
after ``cs_preempt_req`` or ``cs_resume_req``, which is before any ``KILL``
can take effect, because a register write takes two APB cycles.

.. list-table:: Save start after a PREEMPT that takes effect in cycle ``A``
   :header-rows: 1
   :widths: 20 80

   * - Cycle
     - Event
   * - ``A + 1``
     - ``cs_preempt_req`` pulses and the job enters the queue.
   * - ``A + 2``, ``A + 3``
     - The quiescence inputs of the context are sampled. Samples are taken
       only while a save of the context waits in the queue, so no sample
       from before the stop counts.
   * - ``A + 4``
     - Both samples were quiet, the save is the head and the engine is
       idle: the job starts.
   * - ``A + 5``
     - ``bar_withdraw`` pulses and the save stream starts its walk.

The first image write is offered about nine cycles after the stream starts
when the master is ready and the register grants and SIMT reads are answered
at once.

Save stream
^^^^^^^^^^^

The stream is a pipeline of four stages that run at the same time and meet
only through small queues, so the register reads of one warp overlap the
SIMT read of the next and the writes of both.

The walk takes the live warps of the context from a mask loaded at the
start. It spends one cycle picking the workgroup of the lowest remaining
slot, one cycle counting that workgroup's live warps, and then one cycle
per warp in slot order. Each warp becomes a record (slot, blocks, first
flag, workgroup size and the number of its first line), which is pushed into
two queues of two records, one for the state reader and one for the register
reader. The walk also builds the header fields, so the header line is
written only after the walk has counted every record.

The state reader sends one SIMT read at a time and waits for ``st_rd_done``.
It then forms both state lines from the read fields, the warp table and the
record, and holds them until the write stage has taken them. The next read
is sent once both lines are taken, which is well inside the eight or more
register reads of a warp. Only a run of warps without register blocks is
paced by the SIMT read latency. Note that the engine takes ``st_rd_done``
only from the cycle after ``st_rd_ready``, and reads the fields in the cycle
of the pulse.

The register reader requests one register per cycle in register order.
Before each request it reserves an entry of the data queue, so the row that
arrives two cycles after ``sv_rd_gnt`` always has a place. A request waits
for its grant with its bank and row held, and the reads that follow it
wait behind it.

The write stage picks, in this order, a state line, the oldest register
line and the header, loads the command register, and gives the command the
next of the stream's write tags. A tag whose response has not yet returned
holds the stage until it returns, because responses of different AXI IDs
return in any order. The lines of an image are written in no fixed order,
and the header can leave before the last register lines.

.. list-table:: Save stream buffers
   :header-rows: 1
   :widths: 30 25 45

   * - Buffer
     - Size
     - Use
   * - Record queues
     - 2 x 2 records of 28 bits
     - Walk to the state and register readers.
   * - State lines
     - 2 lines
     - One warp's state lines until they are written.
   * - Data queue
     - 8 lines of 512 bits, with their line numbers
     - Register rows from landing to the write command. It is kept in
       flops, because 4,096 bits do not pass the RAM wrapper's limit.
   * - Tag table
     - 128 line numbers of 12 bits (``ceu_ram_1r1w``)
     - The line of each write in flight, for the fault address.

A data queue entry is held only from its request to the cycle in which the
master takes the command, about five cycles, because the command carries the
whole line. The lines in flight to memory hold only a tag. At the data bus's
rate of half a line per cycle and a round trip of about 175 cycles, 88 tags
are in use, so 128 tags leave room for slower responses.

.. list-table:: Save stream parameters
   :header-rows: 1
   :widths: 25 15 60

   * - Parameter
     - Default
     - Meaning
   * - ``WARPS``
     - 16
     - Warp slots walked. The walk, table ports and records scale with it.
   * - ``TAGS``, ``TAG_INDEX_W``
     - 128, 7
     - Write tags and their width.
   * - ``DATA_DEPTH``, ``DATA_PTR_W``, ``DATA_COUNT_W``
     - 8, 3, 4
     - Data queue depth, pointer and count widths.
   * - ``LINE_W``
     - 12
     - Width of a line number, at least 9.

Rate and bounds
^^^^^^^^^^^^^^^

.. list-table:: Measured by the save stream's unit test
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Result
   * - Largest image (16 warps, 256 blocks, 2,081 lines), master taking one
       line every second cycle, 170-cycle write responses
     - 133,184 bytes in 4,333 cycles from the first write to the last
       response, 30.7 bytes per cycle

The bound checker asserts that a register read waits fewer than 32 cycles
for its grant. The bank schedule must serve the save port within that
bound. The checker also asserts that a halted job ends within 1,024 cycles,
which holds when every write is answered within the memory model's latency.

Errors, kills and reset
^^^^^^^^^^^^^^^^^^^^^^^

On the first write response with ``SLVERR`` or ``DECERR`` the stream stops
issuing in the cycle of the response and reads the failing line's number
from the tag table. Three cycles after the response the unit reports
``CEU_FAULT_SAVE`` with the address ``C_SAVE_BASE + 64 * line``. A command that is already offered is
still sent, because a valid command is held until it is taken. The job ends
in the cycle in which the last request is answered (every write response,
a SIMT read that was taken and every granted register row), and no
``cs_save_done`` is sent. A context that leaves PREEMPTING stops the stream
in the same way one cycle later, without a fault report.

``cs_save_done`` pulses in the cycle after the last acknowledgement when
the context was still PREEMPTING in the cycle of that acknowledgement. A
``KILL`` that takes effect in that cycle meets the pulse, so ``ceu_ctrl``
must ignore ``cs_save_done`` for a context that is not PREEMPTING.

The fault merge registers the report of either stream, the save stream's
first. Each stream reports only while its own job is active, so the two
never report in the same cycle, and the checker asserts it. Reset clears
the queue, both streams and the tag table's flags, and a command in the
first cycle after reset is taken.
Dispatch
~~~~~~~~

Dispatch takes part in a preemption at four points. It completes the open
workgroup when the context stops, withdraws barrier arrivals before the
image is written, frees the saved warps when the save is done, and
reserves, places, writes and launches the warps of a resume.

A first header is placed only while ``ctx_pstate`` of its context reads
ENABLED, so a header that dispatch decides on while the context is
PREEMPTING, PREEMPTED or RESUMING is dropped by rule 1 of the workgroup
rules. Later headers of an open workgroup follow ``ctx_state``, in which
PREEMPTING reads ENABLED, so a workgroup whose first header was placed up to
and including the access cycle of the ``PREEMPT`` is completed. A header
that fits in the access cycle for a context with no live warp is placed
only in the next cycle (see Workgroups in the interface specification), so
it is dropped. ``disp_quiet`` of a context is low while its workgroup is
open, while one of its warps from the stream is placed but not yet
launched, and while one of its warps has ended and is not yet freed. It is
formed from registers in the same cycle.

On ``cs_save_done`` of a context, every warp of the context that holds a
slot is marked saved, and the marked warps are freed as the table in Warp
table and launch gives. A warp that waits at a barrier still has its BAR
outstanding in the scoreboard, so its ``sb_idle`` is low, and saved warps
are freed without it. ``ctx_live`` falls in the cycle of the
``free_valid`` pulse of the last of them, or in the cycle after the last
PREEMPTED beat is taken if that is later. A saved warp that is not yet
freed when its context leaves PREEMPTING (after a ``KILL``) is freed by the
drain instead, with status KILLED and the flag clear.

Reservations
^^^^^^^^^^^^

``rs_resv_ready`` is high whenever dispatch is out of reset. A request is
taken for a context that is RESUMING and holds no request, and any other
request is ignored. A request for no warps and no blocks is whole at once.
Every other request waits, and the requests wait in the order in which they
were taken.

In every cycle the oldest waiting request claims slots and blocks up to
what it still needs, from what is free. The free counts exclude the slots
and blocks of every placed warp, those reserved for the open workgroup of
the stream, and every claim held. The header decision of the same cycle
sees what is left after the claim, so a freed slot goes to the oldest
resume and never to a new workgroup. On the headroom outputs, which show
the previous cycle, a claim counts as used by its context and as free for
no context. ``rs_resv_whole`` of a context rises in the cycle after its
claim is complete, and the next request starts to claim in that cycle.

Barrier slots are not counted. Every barrier slot in use belongs to a
workgroup with at least one slot taken or reserved, so a claim of ``W``
slots leaves a free barrier slot for each restored workgroup.

When the context leaves RESUMING, for ENABLED at the end of the resume or
for DRAINING after a ``KILL`` or a restore fault, dispatch clears its
request, its claim and ``rs_resv_whole`` at the next edge. Placed warps of
the context that are not launched are then freed with no beat, each once
its blocks are taken from the pool and its restored writes are accepted.

Placement, writes and launch
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Every ready output of these interfaces comes from a register, so it never
depends on the request. Because ``ctx_pstate`` arrives late, these requests
are judged against the state of the cycle before, and a launch also needs
RESUMING in its own cycle. A placed warp whose context has left RESUMING is
freed from the cycle after.

``rs_place_ready`` is high while no placement request is waiting and no
restored warp is taking blocks. A request is taken into a register and
decided on in the next cycle. It is placed when its context is RESUMING,
its claim holds a warp and at least ``rs_place_blocks`` blocks, and
``rs_place_blocks`` is at most 32. The warp takes the highest free slot,
and one block per cycle from the highest free block of the pool. The stream
takes the lowest slot and block, so both can place in the same cycle. A
warp with ``rs_place_first`` set, or one of another context than the open
restored workgroup or with none open, opens a workgroup of
``rs_place_wg_warps`` warps on the highest free barrier slot. The following
warps join it until that count is placed. ``rs_slot_valid`` pulses two
cycles after each placement request is taken, in request order.

``rs_reg_ready`` is high while a buffer of two restored registers has room.
The register at the head of the buffer is written when its slot holds a
placed warp that is not launched, the context is RESUMING, and ``r[7:3]``
is below the warp's block count. It waits until block ``r[7:3]`` of the
warp is mapped and the writer of its bank (``(r[1:0] + slot[1:0]) % 4``) is
free, and is then moved into that writer, with row ``{map[r[7:3]], r[2]}``
and every channel enabled. Registers sent in register order use the banks
in turn, so one is taken per cycle while the register file accepts them.

``rs_launch_ready`` is high while the launch register is empty. A launch of
a placed warp of a RESUMING context waits there until no restored write of
the slot is in the buffer or in a writer, its blocks are mapped, and the
stream does not launch in that cycle. ``launch_valid`` with
``launch_restore`` then pulses in the next cycle, and the tag of the request
is written to the warp table. A launch pulses at the earliest two cycles
after its request is taken.

Dispatch takes the requests below and ignores them, so that an engine that
ends a job never waits on dispatch.

.. list-table:: Requests that dispatch ignores
   :header-rows: 1
   :widths: 20 50 30

   * - Request
     - Condition
     - Result
   * - ``rs_resv``
     - The context is not RESUMING, or it holds a request.
     - Nothing is reserved.
   * - ``rs_place``
     - The context is not RESUMING, its claim has no warp or too few
       blocks, or ``rs_place_blocks`` is above 32.
     - ``rs_slot`` is 0, and nothing is placed.
   * - ``rs_reg``
     - The slot holds no placed warp of a RESUMING context, or the register
       is outside the warp's blocks.
     - Nothing is written.
   * - ``rs_launch``
     - The slot holds no placed warp of a RESUMING context, or the context
       leaves RESUMING while the launch waits.
     - Nothing is launched.

Load-store path
---------------

Memory and message instructions issue on the LSU port. ``ceu_issue``
serves this port as it serves the ALU ports, with a charge of one cycle per
instruction. For SAMPLE it places the physical addresses of ``dst+2`` and
``dst+3`` in ``CEU_ISS_SRC2_PA`` and ``CEU_ISS_SRC2_PB``, and for RTWRITE it
reads ``src0`` to ``src0+3`` as the pairs ``SRC0`` and ``SRC1`` (``SRC1`` is
``src0+2``). ``CEU_INFO_QUAD`` marks both, so the scoreboard and the bounds
check cover four registers.

``ceu_opcoll`` holds three collector units for the LSU port on the shared
bank scheduler. A unit is held for at least five cycles (take, request,
access, landing and offer). With two units the collectors, not the memory,
would limit the port, which leaves unit-stride loads at the specification's
limit and the contexts short of their weight shares. A unit gathers up to
six 512-bit latches (``CEU_LSRC_*``: the low and high registers of
``src0``, ``src1`` and ``src2``) and offers them with its ``CEU_ISS_*`` word,
the oldest unit first. It does not pulse ``src_done`` itself. A message
instruction (``CEU_INFO_MSG``, set on G only) is offered to ``ceu_msg`` on
``msg_coll_valid`` and ``msg_coll_ready``, and every other one to
``ceu_lsu_agu`` on ``lsu_coll_valid`` and ``lsu_coll_ready``. The choice is
made in the collector, where the word is formed, because a ready that depends
on the word would otherwise pass through the unit that makes the choice.

``ceu_lsu_agu`` forms each channel's address, ``src0 + imm``, checks
alignment and, for SLM, the context's window, and then either faults
precisely or accepts the instruction. In both cases it pulses ``src_done``
(``CEU_SD_LSU_COLL``). A fault retires the instruction on
``CEU_RET_LSU_AGU`` with ``CEU_RET_FAULT``, releases its scoreboard entry
(``CEU_REL_LSU_AGU``) and reports on ``CEU_FSRC_LSU_AGU``. An accepted
instruction takes an entry of the instruction table in ``ceu_lsu_ret``
(``itab_alloc_*``, the ``CEU_ISS_*`` word and the entry number), increments
the warp's memory counter (``mem_inc``), and is passed as a ``CEU_LI_*``
word into one of two queues: the eight-entry global queue, which passes a
word straight to the coalescer while it is empty, or the two-entry SLM queue
in front of ``ceu_lsu_slm``. The address unit registers the table's offer
(``itab_free``, ``itab_free_id``) and allocates the offered entry in the
next cycle, unless it allocated in the cycle of the offer, so it takes at
most one entry every second cycle. It takes a new instruction while either
of its two stages is empty and its reset register is high. For SLM,
``CEU_LI_ADDR`` holds each channel's SLM byte address, base plus offset.
The window spans (limit minus base) of the four contexts are registered
every cycle, which is safe because a window changes only while its context
has no live warp.
Because issue grants a global or SLM instruction only when its queue has
room for it, the address unit never waits for either destination. A global
instruction that the L1 cannot take waits in the global queue, and SLM and
message instructions of every context pass it. The unit pulses
``glb_leave`` in the cycle after a word leaves the global queue and
``slm_leave`` in the cycle after an instruction leaves the SLM's input, and
each pulse returns a credit to issue.

``ceu_lsu_coal`` turns a global instruction into line requests
(``CEU_LR_*``), one per cycle, in the order of the lowest channel of each
line. A request carries the channels on the line, the byte offset of each,
and for a store the line-aligned data and byte strobes. Where two channels
of one store write the same byte, the higher channel's byte is written. For
an atomic, ``DATA0`` and ``DATA1`` hold ``src1`` and ``src2`` per channel,
not line-aligned. ``FULL`` is set on a load that reads every byte of the
line, and ``LAST`` on the instruction's last line. ``STRB`` is used by
stores only. When the context starts draining while a load is being split,
the lines not yet sent are completed by one drop piece and no request of
that load carries ``LAST``. Stores and atomics of a draining context are
split as usual, because they must still reach memory.

In ``CEU_LI_DATA0`` and ``CEU_LI_DATA1`` each channel has its 32-bit word:
``DATA0`` holds ``src1`` (the store data, or its low word for b64, or the
atomic's first operand) and ``DATA1`` holds the high word of b64 store data
or the atomic's ``src2``.

``ceu_lsu_l1`` runs the tag and lookup stages, the L1 arrays, the miss
entries, the outstanding write table and the global atomic sequences under
the rules of the load-store ordering document. It sends reads and writes to
``ceu_lsu_axi`` as tagged commands, and takes their responses back by tag.

The sizes of the L1's tables are parameters of ``ceu_lsu_l1``, which passes
them to its parts, and ``ceu_lsu`` passes them on as ``L1_SETS``,
``L1_MISS_ENTRIES`` and ``L1_WRITE_ENTRIES``. The defaults are the sizes of
the design, and each must be a power of two. The reduced layout of the L1
(``make pnr-ceu_lsu_l1_small``) and ``unit-lsu-random-small`` use the
reduced sizes below. The tags keep their layout at any size, with the
unused upper bits of an entry index at zero.

.. list-table:: Sizes of ``ceu_lsu_l1``
   :header-rows: 1
   :widths: 24 14 12 50

   * - Parameter
     - Default
     - Reduced
     - Meaning
   * - ``SETS``
     - 128
     - 32
     - Sets of each of the four ways, and the set index width
   * - ``MISS_ENTRIES``
     - 64
     - 16
     - Miss entries, and the entry field of a read tag
   * - ``LOAD_SLOTS``
     - 128
     - 32
     - Slots of waiting loads, twice ``MISS_ENTRIES`` by default
   * - ``WRITE_ENTRIES``
     - 32
     - 8
     - Write table entries, and the entry field of a write tag

.. list-table:: Commands between ``ceu_lsu_l1`` and ``ceu_lsu_axi``
   :header-rows: 1
   :widths: 26 10 64

   * - Signal
     - Width
     - Meaning
   * - ``rd_cmd_valid``, ``rd_cmd_ready``
     - 1
     - A read is offered, and taken when both are high. The ready comes from
       a register. A read that cannot go to ``arvalid`` at once, for want of
       a free ID queue or because ``arready`` is low, is held in the master,
       and ready is low until it has gone.
   * - ``rd_cmd_tag``
     - ``CEU_AXI_TAG_W``
     - Returned with every line of the response. For an exclusive read, bits
       1:0 name the exclusive sequence.
   * - ``rd_cmd_addr``
     - 32
     - Line address, 64-byte aligned, or 128-byte aligned for a pair.
   * - ``rd_cmd_pair``
     - 1
     - Read the whole 128-byte region (four beats).
   * - ``rd_cmd_excl``, ``rd_cmd_ctx``
     - 1, 2
     - Exclusive read, and the context for ``aruser``.
   * - ``rd_rsp_valid``, ``rd_rsp_ready``
     - 1
     - One 64-byte line of a response. Low ready holds ``rready`` low once
       a second line is waiting behind it and another L1 line has had its
       first beat and not its second.
   * - ``rd_rsp_tag``, ``rd_rsp_half``
     - 8, 1
     - The command's tag, and which line of a pair (0 for the lower).
   * - ``rd_rsp_data``, ``rd_rsp_resp``
     - 512, 2
     - The line, and the worst response of its two beats (EXOKAY only when
       both beats are EXOKAY).
   * - ``wr_cmd_valid``, ``wr_cmd_ready``
     - 1
     - A write of one line is offered, and held in the master as a read is.
   * - ``wr_cmd_tag``, ``wr_cmd_addr``
     - 8, 32
     - Tag, and 64-byte aligned address.
   * - ``wr_cmd_data``, ``wr_cmd_strb``
     - 512, 64
     - Line-aligned data and byte strobes.
   * - ``wr_cmd_excl``, ``wr_cmd_ctx``
     - 1, 2
     - Exclusive write, and the context for ``awuser``.
   * - ``wr_rsp_valid``, ``wr_rsp_tag``, ``wr_rsp_resp``
     - 1, 8, 2
     - A write response, in the second cycle after its B transfer. The B
       channel is registered before its ID selects a tag queue.
       ``ceu_lsu_l1`` always takes it.
   * - ``ctx_busy``
     - 4
     - A context has a command of the L1 taken and not yet answered. The
       save engine's commands are not counted, because the engine reports
       its own on ``cs_ctx_busy``.

Exclusive commands use AXI IDs 12 to 15, one per sequence (``CEU_XSEQS``).
Other commands use IDs 0 to 11. The AXI master keeps the tags of each ID in
issue order, because AXI returns the responses of one ID in order.

A plain write whose strobes touch one 32-byte half of the line is sent as
that half alone, in one beat. An exclusive write is always sent as the whole
line in two beats, with the strobes of the command, because AXI fails an
exclusive write whose address, size or length differ from those of the
exclusive read of its ID. The master takes the form from ``wr_cmd_excl`` and
the strobes when the write is issued.

The save engine reaches the master through ``ceu_lsu``, on a port of its own
with the fields of the L1's ports. Its reads may be lines or pairs, and its
writes are whole lines, sent with every strobe set.

.. list-table:: Save engine port of ``ceu_lsu_axi``
   :header-rows: 1
   :widths: 30 14 56

   * - Signal
     - Width
     - Meaning
   * - ``cs_rd_cmd_valid``, ``cs_rd_cmd_ready``
     - 1
     - A read is offered, and held in the master as an L1 read is.
   * - ``cs_rd_cmd_tag``, ``cs_rd_cmd_addr``, ``cs_rd_cmd_pair``,
       ``cs_rd_cmd_ctx``
     - 8, 32, 1, 2
     - As for the L1's reads. There is no exclusive read.
   * - ``cs_rd_rsp_valid``
     - 1
     - One line, in the cycle after its last beat. There is no ready.
   * - ``cs_rd_rsp_tag``, ``cs_rd_rsp_half``, ``cs_rd_rsp_data``,
       ``cs_rd_rsp_resp``
     - 8, 1, 512, 2
     - As for the L1's lines.
   * - ``cs_wr_cmd_valid``, ``cs_wr_cmd_ready``
     - 1
     - A write of one whole line is offered, and held as an L1 write is.
   * - ``cs_wr_cmd_tag``, ``cs_wr_cmd_addr``, ``cs_wr_cmd_data``,
       ``cs_wr_cmd_ctx``
     - 8, 32, 512, 2
     - Tag, 64-byte aligned address, line and context.
   * - ``cs_wr_rsp_valid``, ``cs_wr_rsp_tag``, ``cs_wr_rsp_resp``
     - 1, 8, 2
     - A write response, in the second cycle after its B transfer, as for
       the L1. There is no ready.

Each source has its own held command, so that each ready comes from a
register. Where a command takes its ID and the address register, the two
sources take turns when both can go, separately for reads and writes. The
engine takes IDs 0 to 11 from the same round-robin pointer as the L1's plain
commands. Every tag in the ID queues carries a source bit, and a response
goes to the port of its source only. The L1's ports behave as before while
the engine is idle, apart from the ``rready`` rule below.

The first beat of every line waits in a holding register of its ID. A line
of the engine is passed on at its second beat and never waits. A line of the
L1 goes to the response register, or to a second place behind it while the
L1 holds the first. ``rready`` comes from registers, because the port budgets
leave no time for it to depend on ``rid``, so it must allow for whatever
beat the fabric offers next. The only beat that can find no place is the
second beat of an L1 line. ``rready`` is therefore low only while both L1
places are taken and some ID has had the first beat of an L1 line and not
its second (the ID's beat count is odd and its oldest tag is the L1's). An
engine line thus never blocks the L1. The L1 holds up an engine line only
when the fabric has already begun an L1 line that has no place to land, and
then only until the L1 takes a line. This cannot be avoided without a place
for every L1 line in flight, because AXI does not let the fabric withdraw a
beat it has offered.

The tracking needs no change for the engine. A line spends about 173 cycles
in its ID queue against a 170-cycle memory, so the engine needs about 65
writes and 65 reads in flight for 24 bytes a cycle. It can have 96 writes and
192 reads in flight on IDs 0 to 11, and the 256-bit data channels limit it to
32 bytes a cycle. ``unit-lsu-axi-engine-rate`` measures the rates below with
a 170-cycle memory, every ready high and the L1 idle, over 2,000 lines each.

.. list-table:: Save engine rates on the data master
   :header-rows: 1
   :widths: 50 25 25

   * - Traffic
     - Bytes a cycle
     - Target
   * - Line writes alone
     - 30.7
     - 24
   * - Line reads alone
     - 30.7
     - 24
   * - Pair reads alone
     - 30.7
     - 24
   * - Line reads and writes together
     - 30.7 each
     - 24

Every completion reaches ``ceu_lsu_ret`` as a piece (``CEU_LP_*``): the
instruction table entry, the channels completed, and either a 64-byte line
with each channel's byte offset (``RAW``, for loads served by the L1 or a
fill) or the final value of each channel in ``DATA_LO`` and ``DATA_HI``
(SLM loads and atomics, already extended). A store's piece carries no data.
``ERR`` completes the channels with no register write. With a ``CODE`` other
than ``CEU_FAULT_KILL`` it also faults the context with that code and
``ADDR`` (``CEU_FSRC_LSU``). Loads of a draining context that are dropped
before they reach memory are completed with ``ERR`` and ``CEU_FAULT_KILL``.
Every store and atomic of a draining context makes its accesses, and a
global atomic's piece then carries ``ERR`` and ``CEU_FAULT_KILL`` whatever
its outcome.
The return unit takes pieces from ``ceu_lsu_l1``, ``ceu_lsu_slm`` and
``ceu_lsu_coal`` on valid/ready pairs. Inside ``ceu_lsu_l1`` a fill's piece
is pushed first, then the lookup stage's, then a write completion, but a write
completion that waited in one cycle is pushed in the next cycle unless a fill
piece is pushed then or the piece queue is full.

``ceu_lsu_ret`` writes each piece of a load or atomic into the destination
through the LSU register-file writer (``CEU_RFW_LSU``), with the piece's
channels as write enable, two writes for a pair (the low register first).
It takes a piece while either of its two stages is empty. Each piece is
reported on ``CEU_RET_LSU_WB`` in the cycle after its writes are made, a
pair's two writes as one event with ``CEU_RET_DST_PAIR`` set and both words
in ``DATA`` and ``DATA_HI``. Every event but the last of an instruction has
``CEU_RET_PART`` set, and the last one is its retirement. A store retires when its
last piece arrives, with no write. Once a piece of a context has come back
with ``ERR``, or while the context is not ENABLED, later pieces of that
context write nothing, so a draining context's loads and atomics leave its
registers alone. A dropped instruction retires with
``CEU_RET_FAULT`` and code ``CEU_FAULT_KILL`` or its fault code, and makes
no further write. At retirement the unit releases the scoreboard entry
(``CEU_REL_LSU_WB``), decrements the warp's memory counter (``mem_dec``)
and frees the table entry.

``ceu_lsu_slm`` takes SLM instructions in order and serves every channel
that does not meet another channel on its bank at a different word in the
same cycle. Loads of one word merge, and atomics on one word are applied in
channel order by ``ceu_lsu_atom_alu``, which is also used by the global
atomic sequences. The ALU gives every result in the cycle of its operands
but the FP32 add's, which takes two more cycles, so an FP32 add takes three
cycles per channel. On ``slm_zero_req`` it writes zeros over the context's
window, every bank at once, and holds ``slm_zero_busy`` until done.

``ceu_lsu`` joins these units and holds no logic of its own. Its
``lsu_inval_busy`` and ``lsu_ctx_busy`` outputs go to ``ceu_ctrl``.
``ceu_lsu_ret`` forms ``lsu_ctx_busy`` from its own table and the busy flags
of the SLM, the L1 and the AXI master, which it registers, so they count one
cycle late and a drain can end a cycle later than without the register. The address unit tracks the SLM's
input from the SLM's handshake, because ``ceu_lsu_slm`` keeps ``in_ready``
high, once it has raised it, until it takes an instruction.
``ceu_lsu_slm`` holds an instruction it takes in an arrival register for at
least a cycle before its instruction stage, and takes one while the arrival
register or the stage is empty. Each channel's store bytes are placed on
their lanes as the instruction moves into the stage, so the bank merge starts
from registers.

Message path
------------

``ceu_msg`` takes collected SAMPLE and RTWRITE instructions from the LSU
collectors into an input stage of one instruction, so ``in_ready`` is high
while the stage is empty. From the stage an instruction moves on to its
stream as described below, and the unit pulses ``src_done`` (``CEU_SD_MSG``)
in the cycle after that move. Every report of the unit (``src_done``,
retirements, releases, faults and ``error_pulse``) is registered and follows
its event by one cycle. ``ctx_busy`` covers the staged instruction and a
registered retirement. The unit takes the block's ``rst_n`` and registers it
itself, so ``s_sampler_rsp_tready`` and the valids of the request and
render-target streams are low while that register is low.
SAMPLE writes its response through the message writer
(``CEU_RFW_MSG``) and reports each write on ``CEU_RET_MSG`` like the LSU,
releasing its scoreboard entry (``CEU_REL_MSG``) with the last write.
The whole write request comes from registers, because the tag lookup and
the register file's write steering do not fit in one cycle together. The
valid register follows frees of the warp's slot, so that a write is
withdrawn in the cycle after its slot is freed, as the tag table's orphan
flag would withdraw it.
RTWRITE retires on ``CEU_RET_MSG`` without a fault once its sources are
latched. Its packet is sent whatever the state of its context, because
every RTWRITE that reaches the unit was granted before its context stopped
issuing, and ``ctx_busy`` covers the packet until its last beat is taken.
Errors
report on ``CEU_FSRC_MSG`` with ``CEU_FAULT_MSG``. ``sample_room`` and
``rt_room`` are high while the SAMPLE and render-target packet buffers are
empty, and issue grants a message only into an empty buffer with no other
message of its stream in flight, so a stalled stream never holds a
load-store collector. An RTWRITE can still wait in the input stage while a
sampler response is writing its registers, because both retire on one port,
and the next message then waits at the collector.
