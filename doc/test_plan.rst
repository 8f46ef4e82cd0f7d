Test plan
=========

Every top-level test runs the block against the transaction-level reference
model, which checks each retired instruction's destination lanes, masks and
memory effects. Coverage tells you which parts of the RTL those tests ran and
which of the scenarios below they reached. ``make coverage`` measures both and
fails when either falls short.

Coverage run
------------

``make coverage`` builds each variant once with line, branch and covergroup
coverage and runs every test of the list below on that one binary, with a
plusarg choosing the test. It then merges the runs and makes three checks, each
reported as a line ``N passed, M failed`` in ``build/logs/results.txt``:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Check
     - Passes when
   * - ``coverage-tests``
     - Both builds succeed, every signal that a cover module is bound to
       exists in the design, and every listed test passes its own checks.
   * - ``coverage-code``
     - At least 90% of the RTL's lines and at least 90% of its branches
       were run, and the data and the exclusion list parse completely.
   * - ``coverage-bins``
     - Every bin of every cover point below was hit at least once, and the
       cover points in the data are exactly those of this plan.

Lines and branches are counted over ``rtl/`` only. The testbench, the
checkers and the cover points are left out. A line is a statement of a
procedural block, as the coverage tool counts it, so a continuous assignment
is counted only through the arms of its ``?:``. A branch is an ``if`` or
``else`` arm, an arm of ``?:``, or a ``case`` item, default arms included.
The generated SFU tables are counted like the rest of the RTL. An exclusion
names a file and line in ``dv/cov/exclusions.txt`` with its reason, and is
only made for code that cannot be reached. At present it holds the bodies of
the constant functions of ``ceu_fpu_csa`` and ``ceu_sfu`` that are called only
from localparams, because they run at elaboration and never in simulation.
The uncovered lines and branches of the last run are written to
``build/cov/missed.txt``.

The tests below run under coverage. The others of ``make test`` are left out
because they add no line, branch or bin to these (``kill``,
``mem-review-2``, ``mem-random-2`` and the directed ``r2-fragment``,
``barrier``, ``icache``, ``kill-drain`` and ``wg-cancel`` were measured to
add none), or because they run for minutes under coverage (``occupancy``,
``benchmark``, ``drr``, ``drr-lsu``, ``mem-bandwidth``, ``launch-time``,
``drr-loops``, ``drr-loops-full``, ``drr-latency``, ``drr-empty``,
``drr-late``, ``mem-slm-miss-full``, ``msg-sample-miss-full``). The directed ``apb-disable-header``,
``apb-kill-fault`` and ``apb-disable-fault`` and the top-level
``reset-pulse`` have not been run under coverage, and neither have
``drr-dual-a``, ``drr-dual-b``, ``mem-slm-slow-fill``,
``mem-slm-slow-fill-c``, ``msg-sample-slow-fill``, the ``benchmark-ctx``
tests, ``drr-leftover`` and the ``drr-phases`` tests.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Variant
     - Tests
   * - G
     - ``smoke``, ``rand-arith``, ``corner``, ``rand-ctrl``, ``faults``,
       ``dispatch``, ``apb``, ``reset-mid`` (run as ``reset``),
       ``mem-review-1``, ``mem-review-4``, ``mem-r3``, ``mem-r4``,
       ``mem-r5``, ``mem-r10``, ``mem-kill-slm``, ``mem-isolation``,
       ``mem-random-1``, ``mem-backpressure``, ``mem-reset``,
       ``mem-errors``, every ``msg-*`` test, every ``cov-*`` test, every
       ``case-*`` program, and the directed ``r6-ctrl-first``,
       ``r3-reenable``, ``apb-traffic``, ``stack-limit``, ``reset`` and
       ``slm-window``, and the directed ``preempt-empty``,
       ``preempt-refused``, ``preempt-open-wg``, ``preempt-fault-race``,
       ``preempt-barrier``, ``preempt-exited``, ``preempt-stack16``, every
       ``preempt-kill-*`` test, and the error tests
       ``preempt-save-error``, ``preempt-restore-error-header``,
       ``preempt-restore-error-record``, ``preempt-image-fields`` and
       ``preempt-quota-lowered``
   * - C
     - ``smoke``, ``corner``, ``faults``, and ``rand-arith`` with programs
       of 100 instructions

The load-store unit's own testbench is not run under coverage. The top-level
tests reach every ordering bin below without it.

The tests that fail, ``preempt-reset-save`` and ``preempt-reset-restore``,
are left out of the coverage run, and so are ``preempt-random-a``, which
fails in the coverage build alone (see the known issues), and
``preempt-p2``, which passes in the simulator of ``make test`` but runs past
the coverage build's limit of 900 seconds a test.

The save engine is shared by both variants, so its preemption tests run on G
alone. A preemption test takes several minutes under coverage, so the
top-level ``preempt-random-b``, ``preempt-relocate``, ``preempt-image-edit``
and ``preempt-rate``, the directed ``preempt-loads``, ``preempt-ctrl-stop``,
``preempt-two-resumes``, ``preempt-resume-headroom``, ``preempt-p3-stream``
and ``preempt-sampler``, and the C runs of the preemption tests have not been
run under coverage.

Reset checks
------------

The port reset checker (``dv/tb/ceu_reset_chk.sv``) is bound to both tops, so
it judges every reset of every top-level, directed and gate-level test. It
counts cycles as the interface document's "Clock and reset" does, and fails the
test when, in a cycle in which the logic is in reset, a transfer completes on
any channel in either direction, a ready or valid output, ``irq`` or the APB
response is not low, or a headroom output is not zero. An unknown value counts
as a failure. It also fails the test when ``s_apb_pready`` or
``m_axi_mem_bready`` is low in a cycle out of reset, or when the headroom
outputs do not show the reset quotas (16 warps and 256 blocks per context) in
the second cycle after the logic leaves reset. The agents that stand for the
fabric, the sampler, the render target and the receiver of completion beats
behave as if they were reset with the block: they drop what they hold at every
edge at which ``rst_n`` is low and are quiet in the cycle after it.

The tests below assert ``rst_n`` in mid-traffic and let cycle 0 run as usual.
In the first cycle with ``rst_n`` high they offer a header for a context that
reset has left DISABLED, an APB transfer and, on G, a sampler response beat
whose tag is not outstanding. The header and the sampler beat must not be
taken before the end of the next cycle. The header must then be dropped with
one DROPPED completion beat (checked by the scoreboard) and counted in
``C_DROPPED``, and the sampler beat must count one message error. The APB
transfer, set up in that cycle or set up in reset with its access phase
waiting, must end at the end of the next cycle with ``PSLVERR`` high,
``PRDATA`` zero and no effect. No context may hold a fault record. Traffic
then resumes and is checked by the reference model.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Reset asserted during
   * - ``reset-mid``, ``reset-mid-c``
     - Arithmetic warps of two contexts and APB reads, four rounds of 1 to 8
       cycles with ``rst_n`` low. The APB transfer is a write set up in the
       first cycle with ``rst_n`` high, a read set up there, or a write set
       up in the last cycle with ``rst_n`` low.
   * - ``mem-reset``, ``mem-reset-c``
     - Loads, stores and atomics with at least four data transactions
       outstanding, two rounds.
   * - ``msg-reset``
     - A sampler request, a sampler response and a render-target packet in
       mid-transfer, one round each.
   * - ``reset-pulse``, ``reset-pulse-c``
     - Exactly one cycle with ``rst_n`` low, in each of two rounds. Random
       load, store and atomic programs run on the memory contexts, dispatch
       waits for free slots, APB reads run beside them, and on G contexts 2
       and 3 run SAMPLE and RTWRITE programs. The pulse falls in a random
       one of the first 100 cycles in which every port (dispatch, the fetch
       and data masters, APB and on G the three message streams) has had a
       valid high within the last 64 cycles, with data transactions and on
       G sampler requests outstanding. The fabric models must hold no
       transaction after the pulse, and the APB transfer is a read or a
       write set up in the first cycle with ``rst_n`` high.
   * - ``reset``, ``reset-randinit`` (directed)
     - Fetch bursts open, a completion beat pending, and a payload beat and an
       APB access phase held into reset. Only a header and an APB read are
       offered in the first cycle with ``rst_n`` high.
   * - ``gate-sim``
     - Power-up from unknown state, on the synthesized netlists.

On the design before the reset register, which took ``rst_n`` into its
readies through logic, these checks failed as they should: every ready was
high in the first cycle with ``rst_n`` high, the header and the sampler beat
were taken at its end, and the APB transfers ended without ``PSLVERR``.

The unit checkers bound in the RTL are off while their unit's reset register
is low and also in the next cycle. After a one-cycle pulse the register is
low for one cycle, and the unit's state is cleared only at the edge that ends
it, so a property that started at that edge would see the state from before
the reset.

No test offers a beat on the AXI read or write response channels in the first
cycle with ``rst_n`` high. A fabric reset with the block cannot offer one in
that cycle, and a response with nothing outstanding breaks the protocol that
the data master's unit checker holds the fabric to. Those channels are judged
by the port checker alone.

Arbitration fairness
--------------------

Each fairness test keeps the retirements from the cycle in which the last
warp of its first set is launched until the first completion beat. A share
is then checked over every window of 10,000 cycles that starts at a cycle of
that span, one window per starting cycle, on the ALU ports that the test
fills. A context's share must lie within 5% of its weight share, relative to
that share (for weight 1 of 8, between 0.11875 and 0.13125).

``drr`` counts instructions, because every instruction of its program costs
the same pipe cycles. The other tests count the pipe cycles charged to each
instruction, because their masks differ from warp to warp and the weights
divide cycles, not instructions. The charge is computed by the testbench from
the execution mask that the reference model checks: ``max(1,
ceil(n/4))`` cycles under SCC, one per non-empty quad under BCC and four
under OFF, and at least one cycle for every grant.

.. list-table::
   :header-rows: 1
   :widths: 18 50 32

   * - Test
     - Traffic
     - Passes when
   * - ``drr``
     - Weights 4:2:1:1, four warps per context, a loop of 32 FFMA and 32 IMAD
       under full guards.
     - Every window of both ports holds every context's share of
       instructions within 5%.
   * - ``drr-loops``
     - Weights 4:2:1:1, four warps per context, a loop of four FFMA and four
       IMAD under random 50% guards, an IF/ELSE with one FFMA and one IMAD in
       each arm, and the loop count, so that every warp waits for a
       redirect five times an iteration. SCC.
     - Every window of both ports holds every context's share of cycles
       charged within 5%. The share of instructions is printed as well.
   * - ``drr-empty``
     - Weights 4 and 1 under BCC. Context 0 runs loops of 64 FFMA whose guard
       is empty on 12 warps, so each grant costs no pipe cycle. Context 1
       runs the loop of ``drr`` under full guards on four warps.
     - The longest wait of a ready warp of context 1, counted in cycles with
       the port ready, stays within the bound of the arbiter checker at
       these weights, and in every window of the FPU port context 1 is
       charged at least 95% of its weight share (one fifth) of the cycles
       charged to both contexts. The longest wait of every context at every
       arbiter is printed.
   * - ``drr-late``
     - Weights 4:2:1:1. Contexts 0, 2 and 3 run the loop of ``drr`` on four
       warps each, and context 1 sends its four warps 15,000 cycles later.
     - Every window that starts at or after the first retirement of
       context 1 on a port holds every share of cycles charged within 5%.
   * - ``drr-loops-full``
     - Weights 4:2:1:1, four warps per context, the loop of ``drr-loops``
       with 64 more FFMA and 64 more IMAD in each iteration, under no guard
       and independent of each other. SCC. Each context first runs its four
       warps alone for 12 iterations, then the four contexts run together
       for 28.
     - Each context alone is charged at least 90% of the cycles of both
       ALU ports, and every window of both ports holds every context's
       share of cycles charged within 5%. The share of instructions is
       printed as well.
   * - ``drr-latency``
     - Weights 4:2:1:1. Context 0 runs the loop of ``drr-loops`` on four
       warps, first alone and then beside contexts 1 to 3, which run the
       loop of ``drr`` under full guards on four warps each.
     - In every window of both ports, contexts 1, 2 and 3 split the cycles
       charged to the three of them within 5% of 2:1:1, each share taken
       relative to its own (for weight 2 of 4, between 0.475 and 0.525).
       Context 0's part of each port is printed beside its part alone.
   * - ``drr-leftover``
     - Weights 4:2:1:1, written before any warp is launched, under SCC.
       Contexts 1 to 3 run four warps each of a loop without exit of 64
       independent FFMA under full masks. Context 0 runs ``FFMA r16, r16,
       r1, r2`` 16 times in a loop without exit, each instruction waiting
       for the one before, on three warps and then on four, each warp with
       one channel enabled. Each run ends with a kill of the four contexts.
     - In the window of 10,000 cycles that starts 3,000 cycles after the
       last launch, ``FPU_BUSY`` over ``CYCLES`` is at least 0.85 and lies
       within 0.01 of the busy fraction that the testbench sees at the FPU
       pipe. Contexts 1, 2 and 3 split the FPU cycles charged to the three
       of them within 5% of 2:1:1, each share taken relative to its own.
       Every chain warp retires at least 100 instructions in the window,
       which is a progress check only. Context 0's FPU grants and its part
       of the port are printed.
   * - ``drr-dual-a``, ``drr-dual-b``
     - Weights 1:1:1:8 (``-a``) and 1:2:4:8 (``-b``), written before any
       warp is launched. Four warps per context, each in a loop without
       exit of 64 FFMA and 64 IMAD in turn, independent of each other,
       under full masks and SCC. The shared run goes first, then each
       context runs its four warps alone, and every run ends with a kill.
     - Each context alone is charged at least 90% of the cycles of both
       ALU ports. In the shared run, the span starts 1,500 cycles after
       the last launch and lasts 11,500 cycles. Every window of each ALU
       port, and of both ports counted together, holds every context's
       share of instructions within 5%. ``C_ISSUED`` of every context,
       read at both ends of the first and of the last window of the span,
       gives shares within 5% as well.
   * - ``drr-phases``, ``drr-phases-c``
     - Weights 1:1:1:8 and quotas of 16 warps and 256 blocks, written
       before any warp is launched. SCC. Four warps per context, one warp
       per workgroup, sent context by context with all 16 channels, 7
       register blocks and 7 payload registers of random values. Each warp
       runs a loop of 128 instructions closed by a ``JMP``, in which
       instruction ``k`` is ``IMAD r(32 + k mod 16), r4, r5, r6`` for odd
       ``k`` and ``FFMA r(16 + k mod 16), r1, r2, r3`` for even ``k``.
       Instruction fetch answers each address 2 to 30 cycles later at
       random, out of order between IDs. One simulation makes 32 shared
       runs, each on a fresh copy of the program (so the cache starts cold
       and the fetch latencies line the warps up anew) and each ended by a
       kill. Then each context runs its warps alone. ``-c`` runs on the C
       top with a seed of its own. The G run uses the seed
       ``drr-phases-g``, one of three named seeds tried, chosen because an
       arbiter that lost the weight-8 context's share failed 4 of its 32
       runs, where the seed of the test's own name passed all 32.
     - In every shared run, over the span that starts 1,500 cycles after
       the last launch and lasts 11,500 cycles, every window of each ALU
       port and of both ports together holds every context's share of
       instructions within 5%, and so do the ``C_ISSUED`` readings taken as
       in ``drr-dual-a``. Each context alone is charged at least 90% of the
       cycles of both ALU ports. One line per run gives its worst window.
   * - ``drr-phases-three``
     - As ``drr-phases``, with contexts 0, 1 and 2 only, weighted 1:1:8 and
       running 6, 5 and 5 warps, each with 12 channels enabled at random, so
       that every instruction takes three pipe cycles.
     - As ``drr-phases``, with the shares taken among the three contexts.
   * - ``drr-phases-255``
     - As ``drr-phases``, at weights 255:1:1:1.
     - Each context alone is charged at least 90% of the cycles of both
       ALU ports. In every window of each ALU port and of both together,
       context 0 holds its share of cycles charged within 5%, and each
       weight-1 context is held to the quantum bound given below. The
       5% figures of every context are printed but not checked.
   * - ``benchmark-ctx-a``, ``benchmark-ctx-b``, ``benchmark-ctx-a-c``,
       ``benchmark-ctx-b-c``
     - Weights 1:1:1:8 (``-a``) and 4:2:1:1 (``-b``) and quotas of 16 warps
       and 256 blocks, written before any warp is launched. SCC. Four warps
       per context, each with 8 register blocks and 13 payload registers,
       and r9 to r12 hold 0 or 1 in each channel at random, drawn on a
       seed of each test's own. Each warp sets p0 to p3 where r9 to r12
       are not zero, then runs a loop without exit of 48 pairs, in which
       pair ``k`` is an FFMA to ``r(16 + k mod 24)`` guarded by
       ``p(k mod 4)`` and an IMAD to ``r(40 + k mod 24)`` guarded by
       ``p((k + 1) mod 4)``. A kill ends the run.
     - ``FPU_BUSY`` and ``INT_BUSY``, read with ``CYCLES`` at both ends of
       a window of 10,000 cycles that starts 3,000 cycles after the last
       launch, are each at least 85% of the cycles. Each busy fraction
       agrees within 0.01 with the one that the testbench counts at the
       pipe feed. The ``C_ISSUED`` shares are printed but not checked.

At 255:1:1:1 a weight-1 context is owed 1/258 of a port, about 39 cycles of a
window of 10,000, while the arbiter hands it out in quanta of 16 cycles, one
per round of ``T`` = 4,128 cycles. A 5% band is therefore finer than the
arbiter rules can hold, and ``drr-phases-255`` checks a bound that follows
from them. A port that is charged ``S`` cycles in a window adds the quanta
``floor(S / T)`` or ``ceil(S / T)`` times there. The cap of two quanta lets a
context bring one more quantum into the window or leave one behind, and three
charges of ``K`` cycles can still be on their way. Each weight-1 context must
therefore be charged between ``(floor(S / T) - 1) * 16 - 3 * (K - 1)`` and
``(ceil(S / T) + 1) * 16 + 3 * (K - 1)`` cycles of each window of a port (7 to
73 for a port charged in every cycle, with ``K`` = 4), and the sum of the two
ports' bounds on both together. Context 0 takes what the others leave, so the
5% band of the requirement holds for it.

The wait bound of ``drr-empty`` is the one that the Microarchitecture
document gives for the arbiter and that ``ceu_arbiter_chk`` asserts in every
top-level test: ``W * (3 + (R + 1) * (3 * (T - Q) + 1 + floor(T / 2)))``
cycles with the port ready, for ``W`` warps, the waiting context's quantum
``Q`` of 16 times its weight, the sum ``T`` of all quanta, and
``R = 1 + floor(3 * 30 / Q)``. At weights 4:1:1:1 (the two idle contexts
keep the reset weight) it is 38,688 cycles for context 1. With a grant that charged nothing, context 0 would
never run out of deficit, and the test makes its empty instructions last
longer than that bound.

The weight-share target is stated for saturating contexts, whose warps
keep the port busy when they run alone. A context is taken as saturating when
its warps, run alone on the same payloads, are charged at least 90% of the
cycles of both the FPU and the integer port, counted from the cycle in which
the last of them is launched until the first completion beat.
``drr-loops-full`` measures this for each context before the shared run and
fails when one falls short. ``drr`` and ``drr-late`` do not measure it, and
the context 0 of ``drr-loops`` does not reach it (see ``+SOLO`` below). The
shares of ``drr-loops-full`` and ``drr-latency`` are taken over their shared
run, from the cycle in which its last warp is launched.

A context that cannot fill its weight share keeps the turn and is granted in
every cycle in which it is ready, and the other contexts share the cycles it
leaves by their weights, which is what ``drr-latency`` checks. That test also
prints, for each arbiter, the cycles in which context 0 had a ready warp with
the port ready while the grant of the next cycle went to another context. A
warp does not count as ready in the cycle of its own grant, because the
arbiter ignores its request in that cycle.

``drr-loops`` and ``drr-empty`` also print, for each arbiter, the share of
the cycles in which each context had a ready warp while the port was ready,
which tells you whether a context that falls short of its share was not
ready or was passed over. With ``+SOLO``, ``drr-loops`` runs context 0 alone
and prints the share of each port that its four warps fill, which tells you
whether the program lets a context use its weight share at all.

Arbiter unit testbench
~~~~~~~~~~~~~~~~~~~~~~

The arbiter's unit testbench (``dv/unit/arbiter``) runs two models of the ALU
ports. The pipe model of ``unit-arbiter-weights-a`` and ``-b`` holds two
granted instructions ahead of each pipe and makes a warp ready again two
cycles after its instruction starts in the pipe. Its arbiters wait whenever
their pipe ran in the cycle before (``QUEUE_CYCLES`` 0).

The collector model follows the core and drives a second pair of arbiters
with ``QUEUE_CYCLES`` at 8. Each ALU port has four collector units, and
``port_ready`` is high while one is free. A granted instruction holds its
collector unit until its last pipe cycle has been fed. Its sources are
latched a fixed number of cycles after the grant, its warp is ready again
for the other port in that cycle, and the pipe then takes the oldest
latched instruction one cycle a cycle on ``feed_valid`` with ``feed_ready``
high. Every warp alternates between the FPU and integer ports. The charge is
reported one cycle after the grant.

Each share test of the collector model runs 200 phases in one simulation,
and each busy test 100. A phase
stops every warp, lets the collectors drain, and then either resets the
arbiters or leaves them idle for 0 to 63 cycles, at random. Each warp then
draws its latency from 2 to 6 cycles, its first port, and a start 0 to 31
cycles later. Shares are taken over the cycles charged in an 11,500-cycle
span that starts 1,500 cycles after the phase starts, over every window of
10,000 cycles in it (1,501 windows), for each port and for both together.
Busy is the fraction of the cycles of the span in which the pipe took a
cycle of work. Before its phases, a share test runs each context alone and
fails when its warps are charged less than 90% of either port.

.. list-table::
   :header-rows: 1
   :widths: 22 46 32

   * - Test
     - Traffic
     - Passes when
   * - ``unit-arbiter-phases-a``, ``unit-arbiter-phases-b``
     - Weights 1:1:1:8 (``-a``) and 1:2:4:8 (``-b``), four warps per
       context, every instruction 4 cycles.
     - In every phase, every window of each port and of both holds every
       context's share within 5% of its weight share.
   * - ``unit-arbiter-phases-three``
     - Weights 1:1:8 on contexts 0 to 2 with 6, 5 and 5 warps, every
       instruction 3 cycles. Context 3 has no warp.
     - As above, with the shares taken over the three live contexts.
   * - ``unit-arbiter-phases-255``
     - Weights 255:1:1:1, four warps per context, every instruction 4
       cycles.
     - In every window the weight-255 context holds its share within 5%
       on each port and on both. Each weight-1 context is charged within
       41 cycles of its weight share of the window on each port (82 on
       both).
   * - ``unit-arbiter-busy-a``, ``unit-arbiter-busy-b``
     - Weights 1:1:1:8 (``-a``) and 4:2:1:1 (``-b``), four warps per
       context, each instruction ``max(1, ceil(n/4))`` cycles for the
       number ``n`` of set bits of a random 16-bit mask. 12 phases under a
       round-robin stand-in over the warps run first, then 100 under the
       arbiters. The span of a phase is 10,000 cycles.
     - Both pipes are busy in at least 85% of the span of every phase,
       under the stand-in and under the arbiters.

A weight-1 share of 255:1:1:1 is about 39 cycles of a window, fewer than
three quanta of 16, so 5% of it is below one instruction and no deficit
round robin with that quantum can meet it. The band of 41 cycles is made of
one quantum for the rounds that a window cuts at its two ends and the debt
that the deficit rules allow a context, one quantum and three charges of 4
cycles still on their way. The band does not bound a weight-1 context from
below, because it is larger than the share itself, so only the wait bound
checks that these contexts are served.

The stand-in shows that the collector model can reach the busy target at
all, and a busy test fails when the stand-in misses it. A phase that fails
is printed with the number of windows outside, the worst context and its
shares over the span. You can change the model with plusargs:
``+PHASES=N`` sets the number of phases, ``+READY_MIN=N`` and
``+READY_MAX=N`` the range of the latency (a fixed latency when they are
equal), and ``+STANDIN`` runs a share test under the stand-in, which
ignores the weights, so that you can see the share checks fail.

Commands that meet a header or a fault
--------------------------------------

These directed tests place a dispatch header or a fault at a given cycle of
a ``C_CTRL`` write. The cycle of each event cannot be chosen directly, so each
test sweeps the distance between the write and the event over several
trials, logs every header beat taken, every APB setup cycle and every rise of
``irq`` on the ports, and judges each trial by the distance that the log
shows. The fault's cycle is taken as the cycle before ``irq`` rises, with only
that context's fault bit enabled in ``IRQ_ENABLE``. Fetch latency and
dispatch gaps are fixed, so that a calibration run without the write gives
the fault's distance from its header. A test fails when no trial hit the
setup cycle, or the access cycle where the table asks for it.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Test
     - Trials
     - Outcome checked
   * - ``apb-disable-header``
     - A header of context 2, which has no live warp, taken from three
       cycles before the setup cycle of a ``DISABLE`` of context 2 to two
       cycles after it.
     - Taken before the setup cycle: refused with ``PSLVERR``, context 2
       ENABLED, the warp runs to an OK beat. Taken in the setup cycle or
       later: no ``PSLVERR``, context 2 DISABLED, the header dropped with a
       DROPPED beat and counted in ``C_DROPPED``. No trial may end without
       ``PSLVERR`` with the context ENABLED. Both the setup cycle and the
       cycle before it must be hit.
   * - ``apb-kill-fault``
     - A warp of context 1 whose thirteenth instruction reads a register
       outside its allocation, beside a second warp of context 1, and a
       ``KILL`` of context 1 set up from two cycles after the fault to three
       cycles before it.
     - Fault in the setup cycle: no ``PSLVERR``, register-bounds fault
       recorded with its PC, warps end FAULTED. Fault in the access cycle:
       no ``PSLVERR``, register-bounds fault recorded, warps end KILLED.
       Fault before the setup cycle: refused. No fault recorded: the
       ``KILL`` record. Every trial ends HALTED with kill-done set. Both
       cycles must be hit.
   * - ``apb-disable-fault``
     - A workgroup header of context 3 above its quota of two register
       blocks, so that dispatch drops it and reports a quota fault, and a
       ``DISABLE`` of context 3 set up from two cycles after the fault back
       to the cycle the header is taken.
     - Fault in the setup cycle: refused with ``PSLVERR``, quota fault
       recorded, context 3 HALTED. Header decided on in the setup cycle
       (the fault in the access cycle or later): refused. Setup cycle
       in the drain: refused, or from HALTED accepted with the context
       DISABLED. Header taken in the setup cycle or later: no ``PSLVERR``
       and context 3 DISABLED. No trial may end without ``PSLVERR`` unless
       the context is DISABLED. The setup cycle must be hit.

A register-bounds fault needs a live warp, and a ``DISABLE`` of a context
with a live warp is refused anyway, so only a quota fault can meet a legal
``DISABLE``. A quota fault in the access cycle of a legal ``DISABLE`` cannot
be placed either, because dispatch decides on its header in the setup
cycle, which refuses the write by itself. ``apb-disable-fault`` reports that
trial as refused for the header.

SLM and messages beside a full L1
---------------------------------

These tests measure how fast context 1 runs its SLM loads or SAMPLEs while
context 0 holds every miss entry of the L1. Memory returns the first beat of
every read 170 cycles after taking its address, with no stall. Context 1
first runs four warps alone, and its rate is the number of its SLM loads or
SAMPLEs retired in a window of 5,000 cycles that starts 1,500 cycles after
its last warp was launched. Context 0
then starts twelve warps whose every load reads one word from each of 16
regions, so that each load instruction needs 16 miss entries. Once 64 reads
of context 0 are outstanding at the data port, context 1 starts the same
four warps again and its rate is measured over a window of the same length.
No warp may end inside either window.

Each read of context 0 is the only one of its region, so the reads
outstanding at the port count the miss entries that wait for memory. The
count is sampled in every cycle of the shared window and may not exceed 64,
and its mean must be at least 90% of 64, because an entry is free for a few
cycles between its fill and the next miss. The test passes when the shared
rate is at least 75% of the rate alone.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Context 1 runs
   * - ``mem-slm-miss-full``, ``mem-slm-miss-full-c``
     - Eight SLM stores of its own area and a FENCE, then 120 passes of
       eight unit-stride SLM loads per warp.
   * - ``msg-sample-miss-full``
     - 64 passes of four SAMPLEs per warp, answered by the sampler after 40
       to 80 cycles.

The slow-fill tests hold the same rule at memory latencies of 600 and 300
cycles, with one and then two warps of context 1, too few to fill the
load-store port. Context 1 runs a loop without exit, and each of its runs
ends with a kill. Its rate is counted over 3,000 cycles that start 1,500
cycles after its last launch, first alone and then beside context 0.
Context 0 runs eight warps of unit-stride loads of 16 fresh lines a pass,
each line the only one read of its region, so that its warps ask for twice
as many regions as there are miss entries. Context 1 starts once 64 reads
of context 0 are outstanding. In the shared window the reads outstanding may
not exceed 64 and must reach it, and context 0 must retire loads. After each
case the model must have checked every word of every load written. Each of
the four cases passes when the shared rate is at least 75% of the rate
alone.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Context 1 runs
   * - ``mem-slm-slow-fill``, ``mem-slm-slow-fill-c``
     - Eight SLM stores of its own area and a FENCE, then passes of eight
       unit-stride SLM loads per warp.
   * - ``msg-sample-slow-fill``
     - Passes of four SAMPLEs per warp, answered by the sampler after 20
       cycles.

Preemption under random traffic
-------------------------------

In these tests the reference model follows each warp through its saves. When
a context reads PREEMPTED, the testbench reads the image from the memory
model and compares every line with the model's state of the warps that were
live: the header, both state lines of each record and every register line,
in image order, with unused bytes zero. It also checks that the line after
the image still holds the pattern written there before the ``PREEMPT``, that
``C_SAVE_SIZE`` is ``64 + 128 * W + 512 * B``, that exactly the saved warps
sent a beat with the PREEMPTED flag, and that the preempt-done bit is set. A
launch with ``CEU_RET_RESTORE`` is matched to its saved warp by
``CEU_RET_TAG``, and the warp's model goes on in the new slot, so every
instruction retired after the resume is checked as before. Each program ends
by folding every register into its last one, so that a register restored
wrongly shows in a checked result. Every wait has a cycle bound, and a bound
that runs out ends the test with a failure.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Test
     - Traffic
     - Passes when
   * - ``preempt-random-a``, ``preempt-random-b``, ``preempt-random-c``
       (C build)
     - Four contexts, each sending workgroups of one to four warps one after
       another, on random programs with divergent loops, IF/ELSE, BREAK,
       CONTINUE, EXIT, barriers, global and SLM loads, stores and atomics.
       Every 100 to 2,500 cycles one context, or two, is preempted and
       resumed 0 to 1,500 cycles later, the context with live warps and the
       fewest saves first. Two saves in five wait, up to 3,000 cycles, for a
       warp of the context whose next instruction is a BAR. One save in five
       moves its image through ``C_SAVE_BASE`` before the resume.
     - Every retirement, image and completion beat matches the model, every
       context was saved at least twice with live warps, ``C_RETIRED`` counts
       only the final OK beats, and the SLM of every context reads back as
       the model expects at the end. The test prints how many saved warps
       stopped at a barrier, inside a stack frame or diverged.
   * - ``preempt-relocate``, ``preempt-relocate-c``
     - Context 0 runs two workgroups and is preempted. Context 1 then takes
       all 16 slots and 256 blocks and writes every register, and when it
       has ended, it holds as many slots as were saved while context 0
       resumes.
     - As above, and at least one warp is placed in another slot and at
       least one block of a warp moves.
   * - ``preempt-image-edit``, ``preempt-image-edit-c``
     - One workgroup of four warps is saved three times. Each time four
       register channels of every saved warp are changed in the image, and
       the resume PC of a warp that waits at an ALU instruction is moved past
       it, or has bits 3:0 set, before the resume.
     - As above, with the model taking the edited values.
   * - ``preempt-rate``, ``preempt-rate-c``
     - Memory answers every read and write 170 cycles after its address, with
       no stall. Context 0 holds eight warps of 24 blocks, and contexts 1 and
       2 run FFMA and IMAD loops on four warps each. Context 0 is saved and
       later restored while the others run.
     - The save's write data and the restore's read data each move at least
       24 bytes per cycle, counted between 20% and 80% of their beats as
       ``mem-bandwidth`` counts. The test also prints the rate from the first
       image request to the last response, the cycles from ``PREEMPT`` to
       PREEMPTED and from ``RESUME`` to ENABLED, and the FPU and INT busy
       figures before and during the save.

Directed preemption tests
-------------------------

The completion monitor (``dv/tb/ceu_done_mon.sv``) is bound to both tops, so
it judges every completion beat of every top-level and directed test. It
follows each dispatch tag from the header that carries it, with the context
of the header's workgroup, and fails the test when:

* a header carries a tag that is still in use;
* a beat carries a tag that is not in use, a context other than the
  workgroup's, or a reserved bit set;
* a beat with the PREEMPTED flag has a status other than OK, comes with no
  accepted ``PREEMPT`` of its context since the warp's residence began, or
  is the second of one residence;
* a saved warp gets a final beat before an accepted ``RESUME`` of its
  context, or any beat after a ``KILL`` of its context in PREEMPTED;
* a tag of a saved warp whose context was killed is used again before
  kill-done has been read (the kill-done bit of ``IRQ_STATUS``, or HALTED in
  ``CTX_STATE`` or ``C_CTRL``);
* a beat other than DROPPED comes after the context's kill-done bit was
  read set, or after the context read HALTED, and before an accepted
  ``ENABLE`` of it.

A read returns the bit of its setup cycle, so a beat taken in that cycle is
already after kill-done. The kill-done bit stays set across an ``ENABLE``
until it is cleared, so a set bit counts only when the monitor has seen it
clear, or cleared it, since the context's last drain. While an ``ENABLE`` is
in progress the context still reads HALTED, so those reads do not count.

A residence starts at the warp's header or at the ``RESUME`` of its
context. Reset frees every tag. The monitor sees only the ports, so it
cannot tell a warp that was launched from one that will be dropped, and it
takes the ``RESUME`` itself as the start of a new residence, because a
restore launch is not visible there. ``done-mon-selftest`` drives legal and
breaking sequences straight into the monitor and checks that it reports
exactly the breaches.

The directed tests below run in the directed testbench. Each starts two or
more contexts with a save area of their own, preempts and resumes through
the preemption agent, so the reference model checks every image and every
instruction retired after a resume, and checks ``C_SAVE_SIZE`` once more
against ``64 + 128 * W + 512 * B`` from the warps and blocks it dispatched.
Every wait is bounded, and a step that the rest of a test depends on ends
the test with a failure when it does not happen. Where a test kills a
context or makes a save or restore fail, it also checks the completion
beats, kill-done, the headroom of the context and that the other context
ran to its OK beats.

.. list-table:: Commands, registers, kills and resets
   :header-rows: 1
   :widths: 24 46 30

   * - Test
     - Traffic
     - Passes when
   * - ``preempt-refused``
     - Context 0 is taken through PREEMPTING (held by a workgroup of two
       whose second packet is held back), PREEMPTED and RESUMING (held by
       context 1 on every slot). Each state gets ``ENABLE``, ``DISABLE``,
       writes of ``C_SLM_BASE``, ``C_SLM_LIMIT``, an aligned
       ``C_SAVE_BASE``, ``C_SAVE_SIZE``, a second ``PREEMPT`` and a
       ``RESUME``. Also a ``PREEMPT`` in DISABLED, in HALTED, just after a
       ``KILL``, in the cycle after an ``ENABLE`` of a 64 KiB window and in
       the cycle after an ``INVAL``, a ``RESUME`` in ENABLED and in the
       cycle after an ``INVAL`` in PREEMPTED, and unaligned save bases.
     - Every refused write ends with ``PSLVERR`` and leaves the register and
       ``CTX_STATE`` as they were. ``INVAL`` is accepted in PREEMPTING. The
       workgroup is completed and saved whole, an aligned ``C_SAVE_BASE``
       write in PREEMPTED moves the image (the restore reads only the new
       place), the waiting resume completes when context 1 ends, and
       ``C_RETIRED`` counts no PREEMPTED beat.
   * - ``preempt-kill-stop``, ``-quiesce``, ``-write``, ``-saved``,
       ``-wait``, ``-stream``
     - Three warps of context 0 and a KILL while the context stops with a
       workgroup held open, quiesces with loads of 4,000 cycles in flight,
       writes an image whose write responses take 3,000 cycles, is
       PREEMPTED, waits in RESUMING for room, or reads records at a read
       latency of 800 cycles.
     - No PREEMPTED beat after the ``KILL``. Stop: one KILLED beat and the
       held packets DROPPED. Quiesce and write: three KILLED beats.
       PREEMPTED: HALTED at the next read with kill-done and no beat.
       Waiting: no beat. Streaming: a KILLED beat only for warps already
       launched. Then the tags are used again, and ``C_FCAUSE`` holds the
       kill record.
   * - ``preempt-reset-save``, ``preempt-reset-restore``
     - Reset while image writes are answered after 600 cycles, and while
       records are read at a latency of 600 cycles, with the first-cycle
       transfers of the reset tests above.
     - The checks of the reset tests, ``C_SAVE_BASE`` and ``C_SAVE_SIZE``
       zero, no preempt-done bit, and a save and restore of new warps after
       the reset.
   * - ``preempt-fault-race``
     - The register-bounds fault of ``apb-kill-fault`` and a ``PREEMPT`` of
       its context set up from three cycles before the fault to three after
       it.
     - Fault before or in the setup cycle: refused. Later: no ``PSLVERR``,
       and the fault wins. A fault held off by the stop happens after the
       resume. Every trial ends HALTED with the fault recorded, its PC,
       kill-done and no preempt-done. The setup and access cycles must be
       hit.

.. list-table:: Save and restore errors
   :header-rows: 1
   :widths: 24 46 30

   * - Test
     - Traffic
     - Passes when
   * - ``preempt-save-error``
     - ``SLVERR`` on the write of one register line of the first record.
     - ``CEU_FAULT_SAVE`` with that line's address, the three held warps
       FAULTED, no PREEMPTED beat, ``C_SAVE_SIZE`` still zero.
   * - ``preempt-restore-error-header``, ``preempt-restore-error-record``
     - ``SLVERR`` on the read of the header line, and of the first state
       line of the second record.
     - ``CEU_FAULT_RESTORE`` with that line's address, or with the first
       line of the 128-byte burst that read it, because the memory model
       answers every beat of such a burst with the error. HALTED with
       kill-done, no beat after a header error, and no warp OK or KILLED.
   * - ``preempt-image-fields``
     - One fresh save per row, with one field set out of range in place:
       the format word, the context (7), the warp count (17), the block
       total (257), the total bytes, a directory entry (33), a directory
       entry beyond the warps, a first bit at the warp count, first bit 0
       clear, the workgroup count (17), a record's block count against its
       directory entry, a record's workgroup warp count, and a record's
       stack depth (17).
     - Every row ends in ``CEU_FAULT_RESTORE`` with the address of the line
       that holds the field, HALTED with kill-done, and no warp OK.
   * - ``preempt-quota-lowered``
     - An image of three warps and three blocks, resumed after the quota is
       lowered to two warps, then to two blocks, then set to three and
       three.
     - The first two resumes fault with ``CEU_FAULT_RESTORE`` at the header
       line. The third completes and its warps end OK.

.. list-table:: Preemption flows
   :header-rows: 1
   :widths: 24 46 30

   * - Test
     - Traffic
     - Passes when
   * - ``preempt-loads``
     - Four warps of four unit-stride loads per pass at a read latency of
       170 cycles, preempted with at least eight loads in flight.
     - Every data read of the context accepted before the first image
       write had its data back by then, and the image and results match
       the model.
   * - ``preempt-barrier``
     - A workgroup of four warps that store to SLM, meet at a BAR and load
       the next warp's value. Warps 0 and 1 wait at the BAR, and warps 2
       and 3 still spin when the context is preempted. Context 1 then takes
       the low slots, so the workgroup resumes in other slots.
     - The resume PC of a waiting warp is its BAR (the model's image check),
       every warp retires a BAR after the resume, every load retires after
       every store, and each load returns the next warp's stored value. At
       least one warp resumes in another slot.
   * - ``preempt-ctrl-stop``
     - Two warps in a loop of IF, ELSE, ENDIF, JMP, BREAK and ENDLOOP under
       divergent masks, preempted 36 times. Each ``PREEMPT`` is set up 0 to
       11 cycles after the control port retires an IF, an ELSE or an
       ENDLOOP of one warp.
     - Every image and result matches the model, and stops follow each of
       the three kinds. Grants are not visible at the ports, so the test
       steers by the retire events of the control port and sweeps the delay
       over the loop's period.
   * - ``preempt-stack16``
     - One warp in 15 nested loops, six of which leave a channel behind,
       with an IF inside, preempted in its IF part and in its ELSE part at
       depth 16.
     - Both images and the results match the model, with 16 frames.
   * - ``preempt-exited``
     - A workgroup of four, in which warp 0 exits, warps 1 and 2 exit half
       and a quarter of their channels inside a loop, and a BAR follows the
       loop.
     - Three PREEMPTED beats, an image of three records whose masks lack
       the exited channels, and four OK beats.
   * - ``preempt-empty``
     - A context that never had a warp, and one whose warps have all ended,
       beside a running context.
     - A header line alone (64 bytes), no beat, a resume that completes,
       and the headroom of the PREEMPTED context equal to what the other
       context leaves.
   * - ``preempt-open-wg``
     - A workgroup of four of which two packets are held back for 2,000
       cycles after the ``PREEMPT``, then sent, followed by a new workgroup
       of the same context.
     - PREEMPTING with no image write and no PREEMPTED beat while the
       workgroup is open, context 1 goes on, all four warps are saved, the
       new workgroup is dropped and counted in ``C_DROPPED``.
   * - ``preempt-p2``
     - Context A saved with eight warps, context B on 12 slots and context C
       on 4, with C sending small workgroups all along. ``RESUME`` of A,
       then ``PREEMPT`` of B.
     - A waits in RESUMING, B's save completes while A waits, A then
       resumes, and no warp of C launches between the ``RESUME`` and B's
       first PREEMPTED beat.
   * - ``preempt-two-resumes``
     - Contexts A and B saved with four warps each, context C on every slot
       with warps that end one by one, and ``RESUME`` of A, then of B.
     - While both wait, every context's headroom shows no free slot and 236
       free blocks (A's four blocks claimed, B's none). A becomes ENABLED
       before B, after at least four of C's warps ended, and B after at
       least eight and at most ten.
   * - ``preempt-resume-headroom``
     - Context A saved with four warps of four blocks, context 1 on 14 slots
       of four blocks that end one by one, a ``RESUME`` of A and a workgroup
       of context 2 on the stream.
     - With two slots and 16 blocks claimed, every headroom output and
       ``C_HEADROOM`` reads no slot and 184 blocks, and 188 blocks after the
       first end. Context 2 is placed only after the second end of
       context 1, which makes A's reservation whole.
   * - ``preempt-p3-stream``
     - Memory answers every read 170 cycles after its address. Context 1
       streams unit-stride loads, eight lines in flight per warp on two
       warps, while context 0 is restored with four warps of eight blocks.
     - Context 1's read rate during the restore is at least 85% of its rate
       before, and the data master never holds offered read data for more
       than 8 cycles in a row during the restore. The test prints both
       rates, the restore rate and the longest hold.
   * - ``preempt-fp64-c`` (C build)
     - Four warps of DFMA, DMUL and DADD chains, preempted four times just
       after a DFMA writes back.
     - Every image and result matches the model.
   * - ``preempt-sampler`` (G build)
     - Three warps with two SAMPLEs each outstanding at a sampler that
       answers after 1,500 to 1,800 cycles.
     - No image line is written while a request waits, the save and the
       resume complete, and every SAMPLE result matches the model.

Drains and exclusive accesses
-----------------------------

These top-level tests run on both variants (the ``-c`` runs on C). The
memory slave's exclusive monitor follows AMBA AXI4, section A7.2.4, in every
test: an exclusive write whose address, size or length differs from the last
exclusive read of its ID gets OKAY and writes nothing, and the testbench
reports it as an error, because the design must never send one. An SLM
access is seen as a write cycle of a RAM inside the SLM, because the faulting
context's window is zeroed by its next ``ENABLE`` and no other context can
read it.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Test
     - Traffic
     - Passes when
   * - ``fault-older-writes``
     - One warp of context 0, full mask: instruction 1, then ``ENDIF`` on
       an empty stack or ``ICMP`` with condition 7, then ``ST [r3 + 64]``
       and ``EXIT``. Instruction 1 is a global ST, a global ATOM.ADD (each
       with both faults), an SLM ST, an SLM ATOM.ADD and, on G, an RTWRITE.
     - The fault record has the code and the PC of instruction 2, the warp
       ends FAULTED, instruction 1 takes effect (the store's words or the
       atomic's sums in memory after an exclusive read and write, an SLM
       write, or the render-target packet), and the younger store never
       reaches the data master. The model requires every store, atomic and
       RTWRITE of the warp that is older than its precise fault.
   * - ``atom-half-line``
     - One warp, channel mask ``0x00FF``, ``ATOM.ADD r4, [r1], r2`` on
       bytes 0 to 31 of line ``0x00700000``, then a store of ``r4``.
     - Each exclusive write has the address, size and length of its
       exclusive read, strobes only bytes of channels 0 to 7 and gets
       EXOKAY, and memory holds the model's sums and returned values.
   * - ``kill-done-beats``
     - With ``m_done_tready`` held low: ``PREEMPT`` of a warp spinning on
       ``JMP`` to itself, then ``KILL`` (PREEMPTING or PREEMPTED, either
       is accepted); ``KILL`` of the spinning warp in ENABLED; ``KILL`` in
       ENABLED while an ended warp's OK beat waits. ``m_done_tready`` stays
       low for 400 more cycles of ``IRQ_STATUS`` reads.
     - Kill-done is not set while the beat waits, it is set within 2,000
       cycles of ``m_done_tready`` high, the beat leaves before it, and no
       beat of the context follows it.

Cover points
------------

Each cover point is a covergroup in a module of ``dv/cov/`` that is bound
into the RTL, and the same files are compiled into ``make test`` by the
simulator. The tables name each cover point as ``covergroup.coverpoint``,
list its bins, and name tests that hit them.

Corner cases of the requirements
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 40 28

   * - Cover point
     - Bins
     - Hit by
   * - ``cg_corner_issue.corner_cp``
     - ``empty_orders_scoreboard``: an instruction with no enabled channel
       retires at issue and releases its destination.
       ``lone_lane3_quad3``: mask ``8000``.
       ``ffma_one_bank_scc``: FFMA under SCC with all three sources in one
       bank
     - ``corner``
   * - ``cg_corner_simt.corner_cp``
     - ``nested_loops_at_limit``: a LOOP pushes the 16th frame with at
       least two loop frames on the stack
     - ``stack-limit``, ``rand-ctrl``
   * - ``cg_corner_kill.corner_cp``
     - ``loads_while_other_slm_atomics_meet``: a context is killed with
       loads outstanding within 64 cycles of another context's SLM atomics
       meeting on one bank
     - ``mem-kill-slm``

Compaction and operands
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 40 28

   * - Cover point
     - Bins
     - Hit by
   * - ``cg_issue_occupancy.occupancy``
     - Port (FPU, INT) by active channels (0 to 16) by mode (BCC, SCC), 68
       bins, with its three coverpoints ``cg_issue_occupancy.port_cp``,
       ``cg_issue_occupancy.active_cp`` and ``cg_issue_occupancy.mode_cp``.
       0 channels is an empty instruction, which retires at issue.
     - ``cov-occupancy``, ``rand-arith``, ``corner``
   * - ``cg_issue_banks.one_bank``
     - Port (FPU, INT) by operand set (two sources in one bank, three
       sources in one bank), with ``cg_issue_banks.port_cp`` and
       ``cg_issue_banks.sources_cp``
     - ``rand-arith``, ``corner``

Mask stack
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 40 28

   * - Cover point
     - Bins
     - Hit by
   * - ``cg_simt_stack.depth_cp``
     - Depth left by a control instruction, 0 to 16, and
       ``overflow_fault``, a push onto a full stack
     - ``stack-limit``, ``rand-ctrl``

Load-store ordering
~~~~~~~~~~~~~~~~~~~

The rule numbers are those of the ordering rules in the LSU ordering
document. Each bin is one event of the rule.

.. list-table::
   :header-rows: 1
   :widths: 32 40 28

   * - Cover point
     - Bin ``seen`` when
     - Hit by
   * - ``cg_lsu_l1_order.r1_load_waits_write``
     - A load is replayed because a write is open on its line (rule 1, and
       rule 7 for an atomic)
     - ``mem-r5``, ``mem-random-1``, ``case-store_data_hazard``
   * - ``cg_lsu_l1_order.r1_region_burst``
     - A full-line miss reads its whole region
     - ``mem-review-4``, ``mem-r3``, ``cov-miss-full``
   * - ``cg_lsu_l1_order.r1_burst_skips_open_write``
     - A full-line miss reads its own line only, because the other line has
       an open write
     - ``mem-r5``
   * - ``cg_lsu_l1_order.r2_write_marks_fill``
     - A write is sent while the fill of its line is outstanding
     - ``mem-r5``, ``case-store_data_hazard``
   * - ``cg_lsu_l1_order.r2_marked_fill_not_installed``
     - A marked fill serves its loads and is not installed
     - ``mem-r5``, ``mem-review-4``
   * - ``cg_lsu_l1_order.r6_write_waits_fill``
     - A write reaches the lookup stage while a fill of its line has
       waiting loads (rule 6)
     - ``mem-review-1``, ``mem-random-1``, ``cov-kill-writes``
   * - ``cg_lsu_l1_order.r8_inval_marks_fill``
     - An invalidation finds a fill of its context outstanding
     - ``mem-review-4``, ``cov-inval-fill``
   * - ``cg_lsu_l1_order.r9_held_store_pass``
     - A held store passes the tag pipeline again and is sent
     - ``mem-review-1``, ``mem-random-1``, ``cov-kill-writes``
   * - ``cg_lsu_l1_order.r9_atomic_write_pass``
     - The write phase of an atomic passes the pipeline and is sent
     - ``mem-r4``, ``mem-r5``
   * - ``cg_lsu_l1_order.r10_replay_race``
     - A load in the lookup stage is replayed because of a fill, an update
       or an invalidation of its sets
     - ``mem-r5``, ``mem-random-1``, ``cov-inval-fill``
   * - ``cg_lsu_l1_order.r10_inval_with_fill``
     - An invalidation and a fill completion fall in one cycle
     - ``cov-inval-fill``
   * - ``cg_lsu_l1_order.r11_replay_with_warp``
     - The same warp's request in the tag stage is replayed with a waiting
       one
     - ``mem-review-1``, ``mem-random-1``
   * - ``cg_lsu_l1_order.r11_behind_replay``
     - A new request waits behind its warp's request in the replay queue
     - ``mem-review-1``, ``mem-random-1``
   * - ``cg_lsu_l1_order.r11_no_miss_entry``
     - A missing load finds no free miss entry
     - ``cov-miss-full``
   * - ``cg_lsu_l1_order.drain_load_dropped``
     - A load of a draining context is dropped at lookup
     - ``cov-kill-slm``
   * - ``cg_lsu_l1_order.drain_store_sent``
     - A store of a draining context is sent at lookup
     - ``cov-kill-stores``
   * - ``cg_lsu_l1_order.drain_atomic_taken``
     - An atomic of a draining context reaches lookup and goes on to the
       write table
     - ``cov-kill-writes``
   * - ``cg_lsu_write_order.r5_write_behind_write``
     - A write is held behind an open write of its line
     - ``mem-random-1``, ``cov-kill-stores``
   * - ``cg_lsu_write_order.r6_write_held_by_fill``
     - A write is held by a fill with waiting loads
     - ``mem-review-1``, ``cov-kill-writes``
   * - ``cg_lsu_write_order.drain_atomic_carried``
     - An atomic stays in the write table, to be carried out, while its
       context drains
     - ``cov-kill-writes``
   * - ``cg_lsu_write_order.r3_exclusive_read``
     - Bins ``exokay``, ``okay_no_monitor``, ``slverr``, ``decerr``: the
       response to an atomic's exclusive read
     - ``mem-r4``, ``mem-errors``
   * - ``cg_lsu_write_order.r3_exclusive_write``
     - Bins ``exokay``, ``okay``, ``slverr``, ``decerr``: the response to
       an atomic's exclusive write
     - ``mem-r4``, ``cov-decerr``
   * - ``cg_lsu_write_order.r3_retry``
     - Bins ``retried`` and ``limit_reached``: an OKAY to the exclusive
       write below and at the retry limit
     - ``mem-r4``
   * - ``cg_lsu_slm_order.r4_access``
     - Bins ``load_bank_replay``, ``store_bank_replay`` and
       ``atomic_bank_replay`` (enabled channels meet on one bank at
       different words), ``load_same_word_merge`` and ``atomic_same_word``
     - ``cov-slm-conflict``, ``mem-isolation``, ``mem-kill-slm``
   * - ``cg_lsu_slm_order.drain_slm_load_dropped``
     - An SLM load of a draining context is dropped before its first access
     - ``mem-kill-slm``
   * - ``cg_lsu_slm_order.drain_slm_write_carried``
     - An SLM store or atomic of a draining context makes its access
     - ``cov-kill-slm``

Faults, kill, responses and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 32 40 28

   * - Cover point
     - Bins
     - Hit by
   * - ``cg_fault_record.code_cp``
     - One bin per fault code, 1 to 14, sampled as the record is made
     - ``faults``, ``mem-r4``, ``mem-r10``, ``mem-errors``,
       ``msg-errors``, ``dispatch``, ``stack-limit``, ``mem-kill-slm``,
       ``mem-isolation``
   * - ``cg_kill.kill_cp``
     - ``loads``, ``stores``, ``atomics``, ``slm``, ``samples``: a running
       context is killed while it has that kind of work outstanding
     - ``mem-kill-slm``, ``cov-kill-slm``, ``cov-kill-writes``,
       ``cov-kill-stores``, ``msg-kill``
   * - ``cg_axi_response.ifetch_r``
     - ``okay``, ``slverr``, ``decerr`` on the fetch read channel. A fetch
       is never exclusive, so EXOKAY is not a bin.
     - ``faults``, ``cov-decerr``, and every other test for OKAY
   * - ``cg_axi_response.mem_r``
     - ``okay``, ``exokay``, ``slverr``, ``decerr`` on the data read
       channel
     - ``mem-r4``, ``mem-errors``
   * - ``cg_axi_response.mem_b``
     - ``okay``, ``exokay``, ``slverr``, ``decerr`` on the write response
       channel
     - ``mem-r4``, ``mem-errors``, ``cov-decerr``
   * - ``cg_reset.reset_cp``
     - Reset asserted during a dispatch packet, an APB access, fetch reads,
       data reads, data writes, SAMPLEs awaiting their response, and a
       render-target packet. A dispatch beat, an APB access and a sampler
       response beat presented in the first cycle with ``rst_n`` high.
     - ``reset-mid``, ``mem-reset``, ``msg-reset``, ``reset``

Preemption
~~~~~~~~~~

The first four cover points below watch the ports of the top, through the
module ``ceu_preempt_cov``. For them, a context's state is the one its last
read of ``CTX_STATE`` or ``C_CTRL`` showed.

.. list-table::
   :header-rows: 1
   :widths: 32 40 28

   * - Cover point
     - Bins
     - Hit by
   * - ``cg_preempt_kill.state_cp``
     - ``preempting``, ``preempted``, ``resuming``: a ``KILL`` accepted
       for a context that last read as that state
     - ``preempt-kill-stop``, ``preempt-kill-saved``, ``preempt-kill-wait``
   * - ``cg_preempt_refused.kind_cp``
     - ``preempt``, ``resume``: a refused ``PREEMPT`` or ``RESUME``.
       ``save_base``, ``save_size``: a refused write of ``C_SAVE_BASE`` or
       ``C_SAVE_SIZE``
     - ``preempt-refused``
   * - ``cg_preempt_beat.kind_cp``
     - ``preempted``: a beat with the PREEMPTED flag.
       ``final_after_save``: the final beat of a warp that was saved
     - every preemption test that resumes
   * - ``cg_preempt_fault.code_cp``
     - ``save``, ``restore``: a ``C_FCAUSE`` read that shows a save or a
       restore fault
     - ``preempt-save-error``, ``preempt-restore-error-header``,
       ``preempt-image-fields``

The module ``ceu_preempt_flow_cov`` is bound into the core. It sees the
core's APB, dispatch and data master ports, and the signals between the
control block, dispatch and the save engine: the context states, the save
bases and quotas, the fault reports of the units, the invalidation requests,
and the save engine's image commands and responses, reservations and
launches. It follows each context through the phases below, from the state
that the control block drives and the engine's traffic.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Phase
     - The context is in it while
   * - stop
     - PREEMPTING, and dispatch still holds a workgroup of the context open
       or has an ended warp of it to free (``disp_quiet`` low)
   * - quiesce
     - PREEMPTING, dispatch is quiet for the context, and no image line of
       it has been sent to the data master
   * - write
     - PREEMPTING, after the first image write command of the context
   * - saved
     - PREEMPTED
   * - wait
     - RESUMING, the reservation has been asked for and is not whole
   * - stream
     - RESUMING, the reservation is whole and no warp has been launched
   * - launch
     - RESUMING, after the first restore launch of the context

A restore fault is put down to a cause from the image lines that the engine
received. A read error counts when the line at the fault's address came
with ``SLVERR`` or ``DECERR``. Otherwise, for the header line, every field
check that the line fails is sampled, with the quotas of the cycle in which
the line arrived, and for a record's first state line, the record checks.
An access of the shaders is told from the image's own by its address,
because the engine's commands are seen before they reach the data master.

.. list-table::
   :header-rows: 1
   :widths: 32 40 28

   * - Cover point
     - Bins
     - Hit by
   * - ``cg_preempt_phase.phase_cp``
     - ``stop``, ``quiesce``, ``write``, ``wait_room``, ``stream``,
       ``launch``: a context enters the phase
     - ``preempt-kill-stop`` for ``stop``, every save for ``quiesce`` and
       ``write``, and ``preempt-barrier``, ``preempt-exited`` and
       ``preempt-stack16`` for ``wait_room``, ``stream`` and ``launch``
   * - ``cg_preempt_kill_phase.phase_cp``
     - ``stop``, ``quiesce``, ``write``, ``saved``, ``wait_room``,
       ``stream``, ``launch``: a ``KILL`` accepted in that phase
     - ``preempt-kill-stop``, ``-quiesce``, ``-write``, ``-saved``,
       ``-wait``, ``-stream``. No test kills a context after its first
       restore launch yet, so ``launch`` has no test.
   * - ``cg_preempt_error.cause_cp``
     - ``save_write``: a save fault. ``read_header``, ``read_record``: a
       restore fault on a read error of the header or of a record line.
       Header fields: ``format``, ``ctx`` (not the context), ``warps``
       (above 16), ``blocks`` (above 256), ``bytes``, ``dir_entry`` (above
       32), ``dir_beyond`` (an entry at or above the warp count is not 0),
       ``dir_sum`` (the entries do not add up to the block count),
       ``first_clear`` (bit 0 clear with warps), ``first_beyond`` (a bit at
       or above the warp count), ``workgroups`` (not the number of first
       bits), ``quota_warps`` and ``quota_blocks`` (in range but above the
       quota). Record fields: ``record_depth`` (above 16),
       ``record_blocks`` (not the directory entry), ``record_wg_warps``
       (not the records of the workgroup)
     - ``preempt-save-error``, ``preempt-restore-error-header``,
       ``preempt-restore-error-record``, ``preempt-image-fields``,
       ``preempt-quota-lowered``
   * - ``cg_preempt_race.race_cp``
     - ``preempt_fault_setup``: a ``PREEMPT`` of an ENABLED context refused
       for a fault reported in its setup cycle. ``preempt_fault_access``:
       a ``PREEMPT`` accepted with a fault of its context reported in its
       access cycle. ``fault_preempting``: a unit reports a fault of a
       PREEMPTING context. ``preempt_enable``, ``preempt_inval``,
       ``resume_inval``: a ``PREEMPT`` refused during an ``ENABLE`` or an
       ``INVAL`` of its context, and a ``RESUME`` refused during an
       ``INVAL``. ``inval_preempting``, ``inval_preempted``,
       ``inval_resuming``: an ``INVAL`` accepted in that state.
       ``preempt_open_workgroup``: a ``PREEMPT`` accepted while a workgroup
       of the context is open at the dispatch port.
       ``kill_writes_in_flight``, ``kill_reads_in_flight``: a ``KILL``
       while image writes or reads of the context are outstanding.
       ``error_reads_in_flight``: a restore fault while other image reads
       of the context are outstanding. ``quota_preempted``,
       ``save_base_preempted``: a ``C_QUOTA`` or ``C_SAVE_BASE`` write
       accepted in PREEMPTED. ``shader_save_area``: a data read or write
       of the shaders that falls in the save area (133,184 bytes from
       ``C_SAVE_BASE``) of a context that is PREEMPTING, PREEMPTED or
       RESUMING. ``reset_save``, ``reset_restore``: reset asserted while a
       context is in a phase of a save or of a restore
     - ``preempt-fault-race``, ``preempt-refused``, ``preempt-open-wg``,
       ``preempt-kill-write``, ``preempt-kill-stream``,
       ``preempt-restore-error-record``, ``preempt-quota-lowered``,
       ``preempt-reset-save``, ``preempt-reset-restore``. No test makes a
       shader access to a save area or an ``INVAL`` in RESUMING yet, so
       ``shader_save_area`` and ``inval_resuming`` have no test.
