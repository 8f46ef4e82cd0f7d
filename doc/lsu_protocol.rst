LSU Ordering and Protocol Models
================================

The load-store unit keeps its L1 data cache write-through and non-allocating
for stores, tracks misses in miss entries that cover a 128-byte region, and
talks to memory over an AXI4 master whose read and write channels are not
ordered against each other. Responses on different IDs can return in any
order. The ordering rules below keep a warp's loads, stores and atomics
correct on that fabric. Two Murphi models check them before the LSU RTL is
written, and each counterexample they found is kept as a directed case for
the LSU testbench.

Ordering rules
--------------

Rules 1 to 4 are the rules the load-store unit was first planned with.
Rules 5 to 11 were settled with the models. A write below means a
store or a global atomic, and a write is *open* on its line from the moment
the LSU accepts it until its final response: the write response of a store,
or for an atomic the EXOKAY write response, its fault or its abandonment.
The rules apply in the order in which the L1 accepts or allocates requests.
Its read queue can be overtaken, so the data master may present a fill read
after a write or exclusive read that the L1 accepted later.

1. A load to a line waits while a write is open on that line, and a region
   burst never reads a line that has an open write. This includes an atomic
   between its read and write phases (rule 7).
2. A write sent while a fill of its line is outstanding marks that line in
   the miss entry. The fill then serves the loads already waiting on it and
   is not installed, and no new load merges into a marked line. Marks are
   kept per line, so the other line of a region burst still installs.
3. A global atomic reads the line with an exclusive read, applies every
   channel's operation in channel order, and writes the changed bytes with
   an exclusive write. OKAY to the exclusive read means the slave has no
   exclusive monitor, so the atomic is abandoned with no write and the
   context faults. SLVERR or DECERR in either phase is a data fault with no
   retry. Only OKAY to the write after an EXOKAY read is retried, from the
   read, and after the retry limit of the control block the context faults.
   With a limit of N an atomic makes at most N + 1 exclusive reads. Each
   sequence in flight has its own AXI ID, and a drain of the context does
   not stop a sequence. On EXOKAY the L1 copy, if valid, is updated.
4. SLM has 32 banks of 4 bytes. Channels that meet on one bank at different
   words are replayed in later cycles, channels on the same word are merged
   for loads, and atomics on one word are applied in channel order.
5. At most one write is outstanding per line. Later writes to the line start
   in the order the LSU accepted them, each after the final response of the
   one before. This keeps two stores of one warp, or a store behind an
   atomic, from reaching memory out of order, and keeps the L1 copy equal
   to memory once the last write is acknowledged.
6. A write to a line does not start while a fill of that line has loads
   waiting on it. Loads of every warp count, not only the writer's own. The
   unrequested line of a region burst has no waiting loads, so it does not
   hold the write back and is marked under rule 2 instead. An atomic's
   exclusive read may start while a fill of its line has waiting loads. Its
   exclusive write may not.
7. An atomic counts as an open write from acceptance, so a later load of the
   line waits for its final response (rule 1) and sees its result.
8. An invalidation of a context (the APB command, or enabling the context)
   marks every outstanding L1 fill of that context, including the
   unrequested line of a region burst. Those fills serve their waiting
   loads and are not installed, and no later load merges into them.
9. A store updates a valid L1 line when it is sent. A write that was held by
   rules 5 or 6 passes through the tag pipeline again when it starts, and
   makes its hit check and L1 update on that pass. The write phase of an
   atomic also passes through the pipeline, and its hit result is applied
   on EXOKAY.
10. A request in the lookup stage is replayed if a fill of its line
    completed, or the L1 was invalidated, in the cycle of its tag read or in
    the current cycle. When an invalidation and a fill completion fall in
    the same cycle, the invalidation wins and the line ends invalid.
11. A request that waits (rules 1 and 10, or no free miss entry) is replayed
    from the tag stage, and the same warp's request in the tag stage is
    replayed with it, so a warp's requests reach the lookup stage in program
    order. A held write waits in the outstanding write table, not in the
    pipeline, so it never blocks other warps.

A kill or fault drains the context as follows. Every store and atomic that
reached the LSU before the drain still takes effect under the rules above:
a store is sent and gets its write response, and an atomic makes its
exclusive read and write with its retries and its error outcomes. An
atomic's old values are discarded. Loads that have not been sent are
dropped, and load data that returns is discarded. Kill-done is signalled
when every AXI transaction of the context has completed (fills, writes and
exclusive phases), which is stricter than waiting for fills alone.

Models
------

Both models use two warps, two lines in one 128-byte region, two miss
entries and one exclusive sequence, which is the smallest size at which
requests collide. The data of a line is one word, and every write stores a
value unique to that operation, so a checker knows which write a load saw
and where that write stands in memory order.

The fabric is modelled as it behaves. Every read and write is performed at
the slave at some point after it is issued, and its response returns at some
later point, in any order against every other transaction. Each transaction
is given its own ID, so no rule relies on AXI ID order. A region burst reads
its two lines as two separate accesses and returns them together. The slave
keeps an exclusive monitor per line, which every write to the line clears,
whether a store of this block, a successful exclusive write or a store of
another master. The slave is one of
four kinds, chosen in the start state: with a monitor, without one (OKAY to
an exclusive read, and the exclusive write performed as a plain write), with
SLVERR on exclusive reads, or with SLVERR on exclusive writes.

.. list-table::
   :header-rows: 1

   * - Model
     - Level
     - Programs
     - Progress check
   * - ``model/lsu_msg.m``
     - messages: each LSU decision, slave access and response is one step
     - every pair of programs of up to two operations per warp (load, store,
       atomic) over both lines, with at most one atomic in all
     - deadlock detection, because the state graph has no cycle besides the
       finished state
   * - ``model/lsu_pipe.m``
     - cycles: tag stage, lookup stage, write-table issue, one read response
       port followed by the fill stage, and one write response port, with
       tags, valid bits, miss entries with line bits and marks, and the
       outstanding write table
     - two operations for warp 0 and one for warp 1, with at most one atomic
     - liveness (from every state the finished state is reachable), because
       replays form cycles

Programs that differ only by swapping the two lines or the two warps are
checked once. Each model runs twice, once with an APB kill that can fall at
any point and once with another agent rewriting a line followed by an
invalidation. In the second run the rewrite falls while a miss entry is in
use, because an invalidation with no fill in flight cannot leave a stale
line. In both runs an atomic's error outcome faults the context and starts
the same drain as a kill.

The drain in the models follows the rule above. A request counts as
having reached the LSU once the L1 accepts it (the message model's lookup,
or the pipeline model's entry into the tag stage). A store or atomic that
is replayed before its first pass completes stays accepted and enters the
tag stage again during the drain. When the drain begins, requests that the
L1 has not accepted are skipped, and a load in the tag or lookup stage is
dropped. Every accepted store is sent, and every accepted atomic runs its
exclusive sequence with its retries and error outcomes. Loads whose fill
returns during the drain are dropped. No request is accepted once the drain
has begun.

The properties checked are these.

.. list-table::
   :header-rows: 1

   * - Property
     - Failing message
   * - A load never returns a younger write of its own warp.
     - load returned the value of a younger write of its warp
   * - A load returns its warp's latest earlier write to the line, or a
       write after it in memory order.
     - load missed an earlier write of its warp
   * - A warp's loads of one line never go back in memory order.
     - load went back in memory order
   * - A load accepted after an invalidation sees the rewritten data.
     - load after invalidation returned stale data
   * - A valid L1 line equals memory whenever no write to it is in flight.
     - L1 line differs from memory with no write in flight
   * - A warp's writes to a line reach memory in program order.
     - writes of a warp reached memory out of program order
   * - An exclusive write succeeds only when no write came between its read
       and itself.
     - exclusive write succeeded over another write
   * - A finished write updated memory exactly once, and an atomic that
       ended in a fault or was never accepted did not update it.
     - finished write updated memory other than once, abandoned atomic
       updated memory, operation updated memory twice
   * - A store or atomic that the L1 accepted is never dropped, and only
       one that it had not accepted when the drain began is skipped.
     - store or atomic dropped after it was accepted
   * - Only an atomic ends in a fault, and with a slave that has a monitor
       only after a failed exclusive write beyond the retry limit.
     - write faulted with no error outcome
   * - An atomic ends within the retry limit.
     - atomic did not end within the retry limit
   * - Kill-done comes only with no transaction outstanding and every
       accepted store and atomic ended.
     - kill done with a transaction outstanding, kill done before an
       accepted write ended
   * - A response arrives only for a request that the LSU has outstanding.
     - fill response for no outstanding read, write response for no
       outstanding store, and the like
   * - A waiting load always has a read outstanding for it (pipeline).
     - load waits on a miss entry that has no read for it
   * - A warp's requests are accepted in program order (pipeline).
     - warp requests out of program order
   * - Every operation and transaction ends.
     - deadlock, or the liveness property in the pipeline model

What the models leave out:

- SLM, its banks and its atomics (rule 4), which do not touch the fabric.
- Line replacement. The two lines of a region fall in different sets and no
  other line competes for a way, so a line leaves the L1 only by
  invalidation.
- Error responses to plain loads and stores, which take the drain path that
  the kill run already covers.
- Requests in the L1's input buffer when a drain begins. The L1 accepts them
  during the drain, but the models accept no request after it has begun, so
  a store or atomic that enters the L1 during a drain is not checked here.
- Register writes. A drained atomic completes with ``ERR`` and
  ``CEU_FAULT_KILL`` and discards its old value, and only its effect on
  memory is checked.
- More than one context, so isolation between contexts is not checked here.
- Data widths, byte masks and the coalescer. A line holds one word, and an
  atomic's arithmetic is reduced to writing a new value.
- Another master's data writes, except the one rewrite before an
  invalidation. Another master's stores only clear the exclusive monitor.
- In the pipeline model, a second operation for warp 1 and the choice of a
  single-line read for a fully covered load (it always bursts when rule 1
  allows). The message model covers both. A pipeline run with them was
  stopped at the five-minute limit after about four million states.

Running the models
------------------

Rumur generates the checkers (the Debian package ``rumur``). From the
repository root, run:

.. code-block:: sh

   make model

or ``make -C model all``. The make file generates C into ``build/model/``,
compiles it with ``cc -O2 -mcx16`` and runs each checker with a limit of 300
seconds. A configuration that finds an error, or does not finish in time,
fails the target. The targets ``msg`` and ``pipe`` run one model, and
``counterexamples`` runs every configuration with one rule removed. Each of
those must fail with its expected message, and the target fails if a
configuration finds no error or a different one. Set ``THREADS`` to change
the checker threads (2 by default). The whole target took about 15 minutes
on a loaded machine, about half of it compiling the 29 generated checkers.

Results
-------

Measured by ``make model`` with rumur 2025.02.02 and two checker threads on
a shared machine under load:

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Rules fired
     - Time
   * - lsu_msg, kill
     - 1,907,968
     - 4,625,300
     - 37 s
   * - lsu_msg, rewrite and invalidate
     - 6,529,452
     - 17,070,343
     - 132 s
   * - lsu_pipe, kill
     - 335,435
     - 1,458,316
     - 27 s
   * - lsu_pipe, rewrite and invalidate
     - 1,200,669
     - 4,860,660
     - 85 s

Every run found no error, and each of the 25 configurations of
``counterexamples`` gave its expected counterexample in the same run.

The drain checks were each shown to fail by breaking the drain in a copy of
a model. These copies are not part of ``make model``.

.. list-table::
   :header-rows: 1

   * - Break
     - Model
     - Error found
   * - The drain drops a held store or atomic, or skips a held store
     - both
     - store or atomic dropped after it was accepted
   * - The drain drops a store or atomic in the tag or lookup stage
     - pipeline
     - store or atomic dropped after it was accepted
   * - An atomic does not retry during a drain, or is ended by an exclusive
       read response during a drain
     - both
     - write faulted with no error outcome
   * - Kill-done ignores held writes (message model) or replayed writes
       (pipeline model)
     - both
     - kill done before an accepted write ended
   * - An OKAY exclusive read goes on to the write, and an OKAY write ends
       the atomic in a fault
     - both
     - abandoned atomic updated memory
   * - A held atomic does not start during a drain
     - both
     - deadlock, or the liveness property in the pipeline model
   * - A replayed store or atomic does not enter the tag stage during a drain
     - pipeline
     - the liveness property

Removing held writes from kill-done found no error in the pipeline model.
There a held write either starts in the cycle it is held or waits for a
transaction, a fill or an atomic that kill-done already waits for. With each
rule removed, the models gave these counterexamples, each of which is a
directed case.

.. list-table::
   :header-rows: 1

   * - Rule removed
     - Model
     - Counterexample
     - Directed cases
   * - 6
     - both
     - A warp loads A (miss) and stores to A. The store is sent, the slave
       performs it before the read, and the load returns the store's value.
     - ``case_a_load_before_store``
   * - 5
     - both
     - A warp stores twice to A under different IDs, and the slave performs
       the second first. With an atomic ahead of a store, the store clears
       the monitor, the retry reads the store's value, and the atomic's write
       lands after the store.
     - ``case_b_store_after_atomic``, ``case_b_two_stores``,
       ``case_b_stores_two_warps``
   * - 8
     - both
     - A fill is performed, memory is rewritten and the L1 invalidated, and
       the old fill then installs the old data.
     - ``case_c_invalidate_during_fill``, ``case_c_region_half``
   * - 7
     - both
     - A warp issues an atomic to A and then a load of A. The load is served
       before the atomic's write and misses the atomic's result. Rule 1 as
       first written covered only the atomic's write phase.
     - ``case_d_load_after_atomic``
   * - 1, burst part, design review R5
     - both
     - A store to B is in flight, and a fully covered load of A bursts the
       region, reads B before the store lands, and installs the old B.
     - ``r5_region_burst``
   * - 2, atomic part, design review R5
     - both
     - An atomic write to A is sent while A is the unrequested line of a
       burst in flight. The write does not mark the entry, and the burst
       installs the old A.
     - ``r5_atomic_marks_fill``
   * - 3, form before design review R4
     - both
     - With "retry unless EXOKAY", a slave without a monitor performs the
       exclusive write and answers OKAY, so the atomic retries after it has
       already written. An SLVERR in either phase retries forever.
     - ``r4_no_monitor``, ``r4_read_error``, ``r4_write_error``
   * - 3, retry limit, design review R4
     - both
     - Another master clears the monitor before every exclusive write, and
       the atomic retries without end.
     - ``r4_retry_limit``, ``r4_retry_success``
   * - 10
     - pipeline
     - A load merges into a fill in the cycle the fill completes and is
       never served. A store in the lookup stage in the cycle its line's
       fill completes finds the line invalid, skips the L1 update, and the
       fill installs the old data. The same happens to a store whose tag
       read fell in the cycle the fill was written.
     - ``pipe_fill_race_load``, ``pipe_fill_race_store``,
       ``pipe_fill_race_tag``
   * - 11
     - pipeline
     - A load replays behind an open write, and its warp's next request in
       the tag stage enters the lookup stage ahead of it.
     - ``pipe_replay_order``
   * - Fill stage mark, read only in the response register cycle
     - pipeline
     - A region burst's response waits in the read port while warp 1's
       store to the unrequested line is sent and marks the entry. The fill
       stage uses the mark read a cycle earlier and installs the old line.
     - ``pipe_fill_stage_mark``

The kill cases ``kill_loads_outstanding``, ``kill_between_phases`` and
``kill_writes_taken`` have no failing configuration of their own. They check
the drain paths of loads, of an atomic between its phases, and of a store
and an atomic taken just before the drain. The case
``region_line_read_again`` has none either. It reads one line of a region
again under the same miss entry while the other line of the region's burst
is still outstanding, which the L1 checker must accept.

Decisions made for the models
-----------------------------

The first rules left these points open, and the models settle them as the
rules above state:

- Marks are per line, not per miss entry, so a write to one line of a region
  does not stop the other line from installing.
- Rule 6 holds a write behind any warp's waiting loads rather than only the
  writer's own. The check is then one bit per line of the miss entry, and
  the cost falls only on the held write, which waits in the write table.
- Rule 5 covers stores of two warps as well. Without it, the L1 copy of a
  line hit by two warps' stores could end different from memory.
- An atomic is an open write from acceptance (rule 7). The message model
  found the case that needs it, a load served between an older atomic's
  two phases.
- The pipeline has a tag stage, which reads the tag RAM, and a lookup
  stage, which compares the tags, reads the valid flops, miss entries and
  write table, and updates them in the same cycle. The data RAM access is
  folded into the lookup stage. A read response waits one cycle in the
  read port and completes in the fill stage, where it writes tag and valid
  bit and serves the loads that were waiting at the start of that cycle.
  The arrays write the line into the data RAM in the next cycle.
- A held write starts through the tag pipeline again (rule 9), because its
  L1 hit check must see fills that completed while it was held.
- Waiting is done by replay, not by stalling the lookup stage, so that a
  load that waits for a write response does not block every other warp.
- Kill-done waits for every transaction of the context, so that no write of
  a drained context lands after the context is enabled again.
- No rule relies on AXI ID order, because the models give every
  transaction its own ID.

Points settled by the L1 design
-------------------------------

The L1 follows the rules and the model decisions above. Where they leave a
choice, it makes the following one.

- Requests from the coalescer are first registered in an input buffer of
  two requests, so that the request port reaches no table in the cycle it
  is sampled. The buffer keeps the coalescer's order, and the L1 accepts a
  request when it moves from the buffer into the tag stage. A request in the
  buffer reads and holds no L1 state, so the buffer opens no window for the
  rules, and it keeps its context busy for kill-done.
- A load that waits is put in a replay queue of four requests and passes the
  tag stage again. It goes to the front of the queue when its warp already
  has requests there, so that a warp's requests keep their order, and to the
  back otherwise, so that one long wait does not hold up other warps. A
  request of the same warp in the tag stage is replayed behind it. New
  requests of a warp are not accepted while the queue holds one of its
  requests.
- A store or atomic takes a write table entry when the L1 accepts it from
  the input buffer, and its data is written to the table then. When the
  request reaches the lookup stage it becomes an open write. A store is sent
  on that first pass when it may start at once (no older open write on the
  line, no waiting loads, room in the command queue and its way of the data
  RAM free), and is held otherwise. This is the same check as a held write's
  start, made one pass earlier.
- Rule 10 is widened because the models have no replacement. A fill,
  atomic L1 update or invalidation of either set of the request's region in
  its tag cycle replays the request, since the tags it read may be stale. In
  the current cycle, a fill of the request's own region or an update of its
  sets replays it. A fill of another region into the same set in the current
  cycle does not, because the lookup stage uses the tags and data read
  before that fill, but a hit store or an atomic's write pass is not sent in
  a cycle in which a fill line is applied, and waits for another pass. A hit on a way whose
  data RAM was written in the tag cycle or in the cycle before is replayed
  as well, because the read of that way either did not take place or
  missed the write.
- The arrays register every data RAM write (install, atomic L1 update and
  hit store) and apply it one cycle later, so that the victim pick of an
  install reaches no RAM pin. The write's way, set and data are fixed when
  it is requested, and a read of that way in the request cycle or the
  cycle after is refused as above, so no lookup sees the line between the
  two cycles. An install shares no cycle with an update or a store, and an
  update and a store in one cycle go to different ways, so the held data
  needs one register for the install or update and one for the store.
- A load of a line whose fill is marked waits for that fill and then misses
  again, rather than taking a second miss entry for the region. A region
  therefore has at most one miss entry per context.
- The exclusive write of an atomic carries every byte of each word that an
  enabled channel names, changed or not, and the L1 update on EXOKAY writes
  the same words. The L1 update is skipped when the line was replaced or
  invalidated between the write's pass through the pipeline and EXOKAY.
- The channels of a global atomic are applied by one ``ceu_lsu_atom_alu``,
  one every two cycles (the word is read, then the result is registered)
  or every four cycles for an FP32 add, whose result the ALU gives two
  cycles after its operands. The sequence waits for that result before it
  reads the next channel's word, so a channel that names the word of an
  earlier channel sees that channel's result.
- The registered result is merged into the sequence's line in the next
  cycle, which is always the read of the next channel or the end of the
  operation. That read takes the registered result when it names the same
  word. The line is therefore complete in the cycle before the sequence
  reports that it is done, and an atomic's latency is the same as with a
  direct write.
- The write table keeps the next free entry in a register. The free entries
  other than that one are kept as registered flags, and an accept moves the
  pick to the lowest of them. When none is left, the entry of a piece sent
  in that cycle becomes the pick. Which free entry is used has no effect on
  the rules.
- The write table registers the lookup stage's decision (hold, send or the
  atomic's write pass) and applies it to the entry one cycle later. In that
  cycle the entry already reads as the decided state, so the lookup of the
  next request and a held write's start see the decision as before.
- The SLM's atomic unit applies the channels of an atomic on one word in
  channel order, one per cycle, and each channel takes the result of the
  channel before it as its old value. For an FP32 add it waits instead: a
  channel is applied three cycles after the one before, when the ALU's
  result is ready. No forward is built, because the next channel needs the
  whole rounded sum. Up to four words are worked on together, and they
  wait together.
- During a drain an atomic runs as it would otherwise, retries included,
  and an EXOKAY still updates the L1 copy. Its piece is ``ERR`` with
  ``CEU_FAULT_KILL`` whatever the outcome, because its data is discarded.
- Each read response line is registered when it is taken (the response
  register) and is applied one cycle later, in the fill stage. The fill
  stage cycle counts as the fill's completion for rule 10, and the fill
  serves the loads that were waiting at its start. A line in the response
  register has not completed. Its entry still has the read out, so a load
  in the lookup stage merges into it and a write marks it, as before.
- The fill stage was added so that the miss table is no longer read between
  the response register and the victim pick and data RAM address of the
  install. In the response register cycle the fill reads its entry's
  region and context, which cannot change while the entry has a read out,
  and the line's out and mark bits. A write sent or an invalidation in that
  same cycle marks the line in the entry only at the end of the cycle, so
  the fill adds it itself (a bypass of the mark): the line does not install
  if the lookup stage sends a write to it or the context is invalidated in
  the response register cycle. The list of waiting loads is read in the
  fill stage, so a load that merges in the response register cycle is
  served. With these, the fill stage sees every miss entry and write change
  made in the cycle before it, exactly as the single-cycle fill did, and
  the rules above hold unchanged. The pipeline model checks this, and with
  the mark read only in the response register cycle it finds the stale
  install of the counterexample table.
- The write table checks evictions one cycle after the install, so that the
  victim pick of the arrays drives no compare in the table. An atomic's L1
  update is checked against that registered eviction when it is applied,
  and no update is applied in an install cycle, so an update never writes
  a way that was just given to another line.
- The L1 registers ``ctx_state``, so a drain takes effect there one cycle
  after the state changes. A load decided in that cycle completes as it
  would have before the drain.
- The SLM registers which contexts are draining, so a drain takes effect
  there one cycle after ``ctx_state`` shows it. An SLM load whose first
  access is made in that cycle finishes its accesses, as one already in
  progress does. Stores and atomics always make every access.
- An invalidation request is carried out in the cycle after ``inval_req``,
  so ``inval_busy`` is high for exactly that cycle.
- Read tags are ``{0, line, entry}`` for a single-line fill,
  ``{0, 0, entry}`` for a region pair, and ``{1, 00000, sequence}`` for an
  exclusive read. Write tags are ``{000, table entry}`` for a store and
  ``{1, 00000, sequence}`` for an exclusive write.

Throughput of unit-stride loads
-------------------------------

A unit-stride b32 load of 16 channels reads one 64-byte line, and two such
instructions share a region pair read. To sustain 24 bytes per cycle
against a 170-cycle memory latency, 24 x 170 = 4,080 bytes must be in
flight, which is 32 regions of 128 bytes, or 33 with the few cycles of the
tag stage, lookup stage and response path. The 64 miss entries hold twice
that. The instruction table of 128 entries allows 128 x 64 = 8,192 bytes of
loads in flight, and the 128 waiting-load slots allow one per instruction.
At 24 bytes per cycle the tag stage carries 0.375 requests per cycle against
its one per cycle, and the response path 0.375 fill lines per cycle against
its one. The memory data bus, at 32 bytes per cycle, is the tightest limit.

Directed cases
--------------

Each counterexample is kept as a directed case in ``dv/tests/cases/lsu/``,
one file per case with the extension ``.case``. The expected results are
those of the rules above, worked out by hand from the rules. The LSU
testbench will run them once the LSU exists.

A case file is plain text, one directive per line. A ``#`` starts a comment,
and blank lines are ignored. Lines are named ``A`` and ``B``, the two 64-byte
lines of one 128-byte region (``A`` at offset 0). Values are decimal and
refer to the first 32-bit word of the line. Operations are named
``W.N``, the N-th operation (from 0) of warp W.

.. list-table::
   :header-rows: 1

   * - Directive
     - Meaning
   * - ``case NAME``
     - name of the case, equal to the file name
   * - ``memory LINE VALUE``
     - initial memory word of the line (0 when not given)
   * - ``cached LINE``
     - the line starts valid in the L1 with its memory value
   * - ``slave exclusive`` or ``slave no-exclusive``
     - whether the slave has an exclusive monitor (exclusive by default)
   * - ``retry-limit N``
     - atomic retry limit in the control block (1 by default)
   * - ``program W load LINE [full]``
     - next operation of warp W, a load of one word, or of the whole line
       with ``full`` (a full load may burst the region)
   * - ``program W store LINE VALUE``
     - next operation of warp W, a store of one word
   * - ``program W atomic-add LINE VALUE``
     - next operation of warp W, a global atomic add of one word
   * - ``step ACTION``
     - next action of the forced order, see below
   * - ``expect load W.N VALUE|dropped``
     - value the load writes to its register, or no register write
   * - ``expect atomic W.N VALUE|dropped``
     - old value the atomic returns, or no register write
   * - ``expect memory LINE VALUE``
     - memory word once every step has been applied
   * - ``expect fault KIND``
     - ``none``, ``data``, ``exclusive-unsupported`` or ``retry-limit`` for
       the context's first fault record
   * - ``expect no-transaction TXN``
     - the transaction never appears on the AXI master
   * - ``expect kill-done after TXN``
     - kill-done is signalled, and not before the response of TXN

A transaction is named ``fill W.N [LINE]`` (the read that serves load W.N,
with the line for one half of a region burst), ``write W.N``, or
``exread W.N #K`` and ``exwrite W.N #K`` (the K-th attempt of atomic W.N).
The actions are these:

- ``issue W.N``: warp W presents operation N to the LSU. A warp presents
  nothing else, and it presents its operations in program order.
- ``perform TXN``: the memory model performs the transaction at the slave,
  reading the data or applying the write, and sets or checks the monitor.
- ``respond TXN [okay|exokay|slverr]``: the memory model returns the
  response, by default the one the slave gives.
- ``respond TXN same-cycle tag|lookup W.N``: the read response is presented
  in the cycle in which request W.N is in the tag or lookup stage. For a
  held store, the lookup is the pass that sends the write.
- ``respond TXN same-cycle invalidate``: the read response is presented
  so that the fill's response register cycle falls in the cycle in which
  the invalidation command for the context is carried out.
- ``other-store LINE``: another master stores into the line's monitored
  granule. The line's word is unchanged.
- ``rewrite LINE VALUE``: another agent writes the word directly in memory.
- ``invalidate``: the APB invalidation command for the context.
- ``kill``: the APB kill of the context.

The steps give the order the memory model prefers, and it applies them in
that order. A step whose transaction has not been issued yet is deferred.
The memory model goes on with the next step and applies a deferred step as
soon as its transaction is issued, keeping deferred steps in their listed
order. With the rules above some orders cannot occur (for example, a held
store cannot be performed before the fill it waits for), so their steps are
applied later or, if the transaction is never issued, dropped and listed in
the log. The expectations alone decide the result. Under the rules as they
were first written, the listed order reproduces the
counterexample and the expectations fail.
