Design review
=============

The architecture plan was reviewed before design work by reviewers who had
only the requirements and the plan, and a second set of cases was found later
by reading the plan. Each row gives the failing case, its severity, the fix
now in the design or the reason for none, and the test or run that covers it.
A row marked "not yet covered" has no test yet.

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
     - not yet covered
   * - R2
     - Contiguous register allocation fragments the pool, a workgroup is
       half placed, and its warps wait at a barrier for a warp that can never
       be placed while it holds the dispatch stream.
     - deadlock
     - Per-warp block map, so the free count alone decides. A workgroup is
       reserved all or nothing at its first header, and one over its
       context's quota is dropped with a dispatch fault.
     - not yet covered
   * - R3
     - A reused context ID hits the previous process's L1 lines, I-cache
       lines and SLM data.
     - isolation break
     - Enabling a context invalidates its L1 and I-cache lines and zeroes
       its SLM window. An APB command invalidates on demand, and kill-done
       waits for outstanding fills.
     - not yet covered
   * - R4
     - An exclusive atomic retries forever on a slave without an exclusive
       monitor, or on an error response.
     - corruption, livelock
     - OKAY to the exclusive read abandons the atomic with a fault and no
       write, an error is a data fault, only OKAY to the write after an
       EXOKAY read is retried, up to a limit set by software.
     - not yet covered (load-store unit not built; protocol model only)
   * - R5
     - A region fill overtakes a store to one of its lines and installs the
       line without the store's data.
     - data corruption
     - A region burst never reads a line with an unacknowledged write, and a
       fill installs a line only if no write to it was outstanding during
       its read.
     - not yet covered (load-store unit not built; protocol model only)
   * - R6
     - The instruction fetched behind an IF issues under the old mask before
       SIMT control writes the new one.
     - data corruption
     - After a control instruction is granted the warp issues nothing until
       the new mask and PC are written, and decode drops what was fetched
       behind a control instruction.
     - not yet covered
   * - R7
     - Every warp maps a register to the same bank, so 16 warps running the
       same code collide on one bank.
     - target miss
     - Bank is ``(r + slot) mod 4``.
     - not yet covered
   * - R8
     - Write-queue slots reserved at issue cap loads in flight and ALU
       throughput.
     - target miss
     - ALU pipes reserve a result buffer when an instruction starts in the
       pipe and have four. Loads claim a write when their data is ready.
     - not yet covered
   * - R9
     - The 85% benchmark had no three-source integer operation, and "busy"
       was undefined.
     - target miss
     - IMAD on the integer pipe, and busy is defined in the specification.
     - not yet covered
   * - R10
     - An SLM address fault is found after a younger store of the same warp
       has reached memory.
     - minor
     - A warp issues nothing after a memory instruction until its address
       check has passed.
     - not yet covered (load-store unit not built)
   * - R11
     - The occupancy target did not say what an all-disabled instruction,
       FP64 or the SFU take.
     - minor
     - Specified in the Compaction document, section Occupancy.
     - not yet covered
   * - R12
     - Two collector units per port cap the pipes at about 69% busy.
     - target miss
     - Four collector units per ALU port and two for the load-store port.
     - not yet covered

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
     - Settled in the load-store protocol.
     - not yet covered
   * - S2
     - A store overtakes an older atomic to the same word, the atomic's
       exclusive write fails, and the retry adds to the stored value.
     - data corruption
     - Settled in the load-store protocol.
     - not yet covered
   * - S3
     - A context with no live warps extends its SLM window over another
       context's old data and reads it.
     - isolation break
     - An SLM window can be changed only while the context is disabled or
       halted, so the next enable zeroes the new window.
     - not yet covered
   * - S4
     - A fill in flight during an invalidation installs stale data after it.
     - isolation break
     - Invalidation marks the context's outstanding fills so that they are
       not installed.
     - not yet covered
   * - S5
     - Contexts alternating between the FPU and integer ports lose their
       deficit whenever they have no ready warp, and 4:2:1:1 weights give
       equal shares.
     - target miss
     - A context with live warps keeps its unused deficit, capped at one
       quantum.
     - not yet covered
