Known issues
============

This list holds every feature not yet built, every target not yet met or
measured, every check not yet run, and every weakness found by a probe or by
reasoning, each with its reason. A test that fails is run by ``make test`` and
reported as an expected failure when it is named in
``dv/known_failures.txt``. The one named there is listed under "Checks that
fail" below.

Checks that fail
----------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Check
     - Reason
   * - ``mutant-M44``
     - The fault sets the reset value of ``has_seq_reg`` in the write table
       of ``ceu_lsu_l1`` to ones. It survives every test, and it is
       equivalent only while write responses name an outstanding write,
       which the data master ensures by dropping a response for an ID with
       nothing outstanding. An eqy proof at the L1 cannot use that
       assumption, because it cuts the write table's command inputs free, and
       it left 38 partitions undecided. No waiver is left (M02 and M26 hold
       both), so the row fails ``make mutants`` and is listed here.

Targets not yet met or measured
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Target
     - State
   * - 333 MHz after place and route
     - Synthesis estimates of every unit and both tops meet 3.0 ns at the
       slow corner (``make synth``). Layout was tried for five units only:
       ``ceu_ctrl``, ``ceu_decode`` and ``ceu_simt`` routed with no DRC and
       met setup and hold at both corners; ``ceu_regfile`` routed but missed
       hold by 170 ps at the slow corner and 126 ps at the fast corner,
       because its input ports drive macro pins that sit behind about 330 to
       500 ps of clock tree; ``ceu_lsu_l1`` (161,170 cells) was placed and
       found no setup violation after the clock tree, but detailed routing
       left 2,194 violations, mostly metal-4 spacing and shorts at pins
       crowded near its macros, and extraction stopped. ``make pnr`` as a
       whole has not been run.

Checks not yet run
------------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Check
     - Reason
   * - Line and branch coverage
     - Not run. Every unit now runs at the top level, so coverage is due in
       CI, but the coverage build of the testbench has not been written.
   * - Arbiter proof in CI
     - ``make formal`` runs the arbiter wait-bound proof outside CI, because
       it takes far longer than the CI budget. CI runs the compaction proof
       and the mutant equivalence proofs, of which the proof of M43 over the
       L1 pipeline takes about five minutes.
   * - Share proof in CI
     - ``make formal-share`` proves the load-store share rule's wait bound at
       reduced size. It runs with ``make formal``, outside CI like the
       arbiter proof, and took 212 seconds on a loaded machine, so it could
       join CI.
   * - Routed-netlist equivalence and the gate-level test of ``make pnr``
     - Not written. The PDK's RAM macros have no simulation model in the
       project yet.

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
       per cycle, for L1 hits as for misses. Unit-stride loads reach 30.2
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
   * - Global instructions behind a busy L1
     - A global instruction that the L1 cannot take (all miss entries in
       use, or the replay queue full) waits in the address unit, and SLM and
       message instructions of every context wait behind it in the
       collectors. This is the memory path's own limit, which the share rule
       divides by weight, but it is not a destination hold.
   * - RTWRITE and sampler responses
     - An RTWRITE can wait at the message unit's input, and so hold the
       load-store collector output, while a sampler response is writing its
       registers, because both retire on one port. The wait lasts as long as
       those writes wait for a register bank.
   * - SLM credits
     - Issue counts an SLM credit back when the SLM's instruction stage
       leaves, which ``ceu_lsu`` tracks from the SLM's handshake. This
       relies on the SLM taking a new instruction when its stage is empty or
       its instruction leaves in that cycle. The port checker's
       ``a_slm_never_waits`` fails if the address unit ever waits for the
       SLM queue.
   * - SLM zeroing holds every context
     - While an ENABLE zeroes a context's window, SLM instructions of every
       context wait, not only those of the context being enabled.
   * - Partial SLM stores
     - A store that writes part of a 4-byte bank word reads, merges and
       rewrites the word, so it takes an extra bank cycle, because the RAM
       macros have no byte mask.
   * - Message unit throughput
     - The message unit takes at most one sampler response every 14 cycles
       and holds one packet per stream. Issue grants a message only into an
       empty packet buffer with no other message of its stream on the way,
       so by reasoning each stream takes at most one message per packet time
       plus the eight or so cycles from grant to the unit. This was not
       measured. No top-level test runs more than two SAMPLEs of one warp
       in flight.
   * - Sampler that never answers
     - A SAMPLE whose response never comes holds its warp, and a drain of its
       context waits for it without limit. The specification makes an answer
       the sampler's duty, and there is no time-out.
   * - L1 replays
     - A load that waits for an open write or a miss entry is replayed
       through the tag stage until it can proceed, which takes pipeline
       slots from other requests.
   * - Arbiter wait bound
     - Proved by PDR only at reduced size (four warps, two contexts, weights
       2:1, charges 1 to 3) and by bounded model checking to depth 64 at two
       warps. The bound derived for full size, which the concurrent assertion
       carries, is sound but loose (57,808 cycles for a weight-1 context).
   * - Unit-test models of SIMT control and the arbiter
     - Written by the designer of the same RTL, so they are not independent.
       The top-level ISA model, which also checks every control instruction,
       was written from the specification by a verifier who did not read
       the RTL.
   * - Dispatch places one warp at a time
     - Dispatch builds one warp at a time. Its zero fill now writes one
       register per bank and cycle, and a warp launches within the bound of
       the interface document (``launch-time``), but workgroups of many
       large warps still launch one warp after another.
   * - Thin timing margins
     - By the synthesis estimate, ``ceu_lsu_slm`` has 8 ps, ``ceu_opcoll``
       10 ps, ``ceu_simt`` 13 ps, ``ceu_lsu_axi`` 16 ps, ``ceu_msg`` 17 ps,
       ``ceu_lsu_l1`` 20 ps, ``ceu_arbiter`` 21 ps, ``ceu_lsu`` 15 ps,
       ``ceu_arbiter_share`` 25 ps, ``ceu_g_top`` 42 ps and ``ceu_c_top``
       87 ps. The figures of ``ceu_lsu``, ``ceu_arbiter_share`` and both
       tops were taken after the load-store holds changed, the others before.
       With ideal clocks and unbuffered nets ``ceu_lsu_l1`` is 905 ps short on
       the path from its response register through the miss table to the
       data RAM address, and ``ceu_g_top`` 1,362 ps on a path from the
       message unit to a register bank, which no unit-by-unit layout times.
   * - RCP accuracy margin
     - The worst RCP error sampled is 0.74 to 0.86 ulp against the 1 ulp
       bound. It was sampled, not checked over every input.
   * - Mutants M02 and M26
     - Both survive and are waived as equivalent by reasoning: M02 changes a
       default of ``push_second`` that every push overwrites and that the
       frame RAM ignores when no push occurs, and M26 changes the reset value
       of ``removed_reg``, which every launch overwrites before it is read.
       eqy runs on M02 decided every partition they reached and failed none,
       but did not finish within 15 minutes, so neither is proved.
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
   * - Unit file lists
     - The file lists of single units (for example ``rtl/fpu/fpu.f``) are
       parts of ``rtl/common.f`` and do not build alone.
