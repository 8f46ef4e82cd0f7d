Interface
=========

Canterbury-EU is delivered as two top levels that share one core. The
graphics variant ``ceu_g_top`` has the sampler and render-target message
ports. The compute variant ``ceu_c_top`` drops them and adds FP64 arithmetic.
Everything else at the ports is identical. The widths, fields and codes named
here are the macros of ``ceu_defs.vh``, and software finds the same values in
the C header ``sw/ceu_regs.h``.

Both tops run on one clock, ``clk``, at 333 MHz. Every input is sampled and
every output changes at the rising edge of ``clk``. There is no other clock
and no clock crossing.

Clock and reset
---------------

``rst_n`` is a synchronous, active-low reset. It is sampled at the rising
edge of ``clk`` like any other input, so it must be held low for at least one
rising edge. Each unit of the block registers it once before any logic sees
it, and every unit's register is loaded at the same edge, so the logic is in
reset one cycle after ``rst_n``. Counting the first
cycle in which ``rst_n`` is low as cycle 0, the logic is in reset from cycle 1
up to and including the first cycle in which ``rst_n`` is high again, and it
returns every control state to its reset value at each rising edge that ends
such a cycle. The register file, caches and SLM are not cleared by reset, and
nothing that you can observe depends on their contents before they are
written.

The block is timed at 3.0 ns with every input arriving between 50 ps and
1,500 ps after the rising edge of ``clk``, driven by a BUFx2 cell, and with
every output valid by 1,500 ps after the edge and held for at least 50 ps
after it, into a 2 fF load.

No transfer completes at a port of the block while the logic is in reset, in
either direction. Every ready and valid output, ``irq``, the headroom outputs
and the APB response are gated by a register that follows ``rst_n`` with the
same delay, so they are low or zero in every cycle in which the logic is in
reset, also after power-up from an unknown state, and no output is reached
from ``rst_n`` through logic alone. In cycle 0 the block still runs, so a
transfer can complete at the end of it and is then lost to the reset like any
other work in progress. The address, data and user fields take their reset
values at the end of cycle 1 and carry no meaning while their valid is low.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Port
     - While the logic is in reset
   * - ``s_dispatch_tready``
     - Low. A packet in progress is lost, and the front end must restart its
       stream with a header beat after reset.
   * - ``m_done_tvalid``
     - Low. A completion beat not yet taken is lost.
   * - ``m_axi_ifetch_arvalid``, ``m_axi_mem_arvalid``, ``m_axi_mem_awvalid``,
       ``m_axi_mem_wvalid``
     - Low. Outstanding transactions and a write burst in progress are
       dropped, so the fabric must be reset with the block.
   * - ``m_axi_ifetch_rready``, ``m_axi_mem_rready``, ``m_axi_mem_bready``
     - Low.
   * - ``s_apb_pready``, ``s_apb_pslverr``, ``s_apb_prdata``
     - Low, low, zero. An APB transfer in progress waits (see below).
   * - ``irq``
     - Low.
   * - ``ctx_headroom_warps``, ``ctx_headroom_blocks``
     - Zero. They show the reset quotas from the second cycle after the logic
       leaves reset.
   * - ``m_sampler_req_tvalid``, ``m_rt_tvalid``
     - Low (G only). A packet in progress is cut off, and the sampler and
       render target must be reset with the block.
   * - ``s_sampler_rsp_tready``
     - Low (G only).

The logic leaves reset at the end of the first cycle in which ``rst_n`` is
high, so a transfer presented in that cycle waits at least one cycle. The
first transfer after reset is accepted at the earliest at the end of the
second cycle in which ``rst_n`` is high. An APB transfer whose setup or
access phase falls in a cycle in which the logic is in reset waits until the
logic has left reset and is then refused: its access phase ends with
``PSLVERR`` high, ``PRDATA`` zero and no effect. Reset leaves every context
DISABLED with the register values given in the register map.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 10 54

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Core clock, 333 MHz.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low.
   * - ``s_dispatch_tvalid``
     - in
     - 1
     - Dispatch stream beat valid.
   * - ``s_dispatch_tready``
     - out
     - 1
     - Dispatch stream beat accepted.
   * - ``s_dispatch_tdata``
     - in
     - 128
     - Header or payload beat.
   * - ``s_dispatch_tlast``
     - in
     - 1
     - Last beat of a warp packet.
   * - ``m_done_tvalid``
     - out
     - 1
     - Completion beat valid.
   * - ``m_done_tready``
     - in
     - 1
     - Completion beat accepted.
   * - ``m_done_tdata``
     - out
     - ``CEU_DONE_W`` (32)
     - Completion beat.
   * - ``m_axi_ifetch_ar*``
     - out
     - AXI4
     - Instruction fetch read address: ``arid`` (``CEU_IF_ID_W``),
       ``araddr`` (32), ``arlen``, ``arsize``, ``arburst``, ``arlock``,
       ``arcache``, ``arprot``, ``arqos``, ``aruser`` (``CEU_AXI_USER_W``).
       ``arready`` is an input.
   * - ``m_axi_ifetch_r*``
     - in
     - AXI4
     - Instruction fetch read data: ``rid``, ``rdata`` (128), ``rresp``,
       ``rlast``. ``rready`` is an output.
   * - ``m_axi_mem_aw*``, ``m_axi_mem_w*``, ``m_axi_mem_b*``,
       ``m_axi_mem_ar*``, ``m_axi_mem_r*``
     - out/in
     - AXI4
     - Data master with 256-bit data and ``CEU_MEM_ID_W`` (4) ID bits,
       ``awuser`` and ``aruser`` of ``CEU_AXI_USER_W`` bits.
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1
     - APB4 control.
   * - ``s_apb_paddr``
     - in
     - ``CEU_APB_ADDR_W`` (12)
     - Byte address. Bits 1:0 are ignored.
   * - ``s_apb_pwdata``
     - in
     - 32
     - Write data.
   * - ``s_apb_pstrb``
     - in
     - 4
     - Write strobes. A write must have all four set.
   * - ``s_apb_pprot``
     - in
     - 3
     - Ignored.
   * - ``s_apb_prdata``
     - out
     - 32
     - Read data, valid in the access phase of a read.
   * - ``s_apb_pready``
     - out
     - 1
     - High whenever the logic is not in reset (see "Clock and reset").
       Outside reset, transfers have no wait states.
   * - ``s_apb_pslverr``
     - out
     - 1
     - The transfer was refused. Valid in the access phase.
   * - ``irq``
     - out
     - 1
     - Level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``.
   * - ``ctx_headroom_warps``
     - out
     - 4 x 5
     - Warp slots that each context can still take, context ``c`` at bits
       ``5*c+4:5*c``.
   * - ``ctx_headroom_blocks``
     - out
     - 4 x 9
     - Register blocks that each context can still take, context ``c`` at
       bits ``9*c+8:9*c``.
   * - ``m_sampler_req_*``
     - out
     - AXI4-Stream, 256
     - Sampler requests (G only): ``tvalid``, ``tready`` (in), ``tdata``,
       ``tlast``.
   * - ``s_sampler_rsp_*``
     - in
     - AXI4-Stream, 256
     - Sampler responses (G only): ``tvalid``, ``tready`` (out), ``tdata``,
       ``tlast``.
   * - ``m_rt_*``
     - out
     - AXI4-Stream, 256
     - Render-target writes (G only): ``tvalid``, ``tready`` (in), ``tdata``,
       ``tlast``.


Dispatch stream
---------------

The command front end sends one packet per warp. A packet is a header beat
followed by ``NPAYLOAD`` payload registers of four beats each, and it ends at
the beat that has ``tlast`` set. The stream has no ``tkeep`` or ``tstrb``, so
every byte of every beat is valid. Reserved header bits are ignored.

.. list-table:: Header beat
   :header-rows: 1
   :widths: 20 12 68

   * - Field
     - Bits
     - Meaning
   * - ``CEU_DH_CTX``
     - 1:0
     - Context of the workgroup.
   * - ``CEU_DH_FIRST``
     - 2
     - The packet opens a new workgroup.
   * - ``CEU_DH_BLOCKS``
     - 13:8
     - Register blocks of 8 registers that each warp of the workgroup needs,
       0 to 32.
   * - ``CEU_DH_WARPS``
     - 20:16
     - Warps in the workgroup, 1 to 16. The value 0 is taken as 1.
   * - ``CEU_DH_NPAYLOAD``
     - 31:24
     - Payload registers that follow, written to ``r0`` upwards.
   * - ``CEU_DH_PC``
     - 63:32
     - Kernel PC, the byte address of the warp's first instruction.
   * - ``CEU_DH_MASK``
     - 79:64
     - Channel mask. It becomes the warp's active mask.
   * - ``CEU_DH_TAG``
     - 95:80
     - Dispatch tag, returned in the warp's completion beat.

Payload register ``j`` is carried by beats ``4j+1`` to ``4j+4`` of the
packet, counting the header as beat 0. Beat ``4j+1+k`` carries channels
``4k`` to ``4k+3`` of register ``rj``, with channel ``4k`` in bits 31:0 and
channel ``4k+3`` in bits 127:96.

These rules decide what a packet writes:

* The packet ends at the beat with ``tlast``, whatever ``NPAYLOAD`` says.
* A header beat with ``tlast`` set is a warp with no payload.
* When ``tlast`` comes before the last beat of register ``rj``, the channels
  of ``rj`` that were received are written and its other channels read as
  zero. Registers after it are not written.
* Beats after beat ``4*NPAYLOAD`` are discarded.
* Payload registers at or above ``8*BLOCKS`` are discarded.
* Every register of the warp's allocation that the payload does not write
  reads as zero.

The warp starts at the kernel PC with the channel mask as its active mask,
an empty mask stack and every predicate bit clear. A warp whose channel mask
is zero is launched as usual and runs no channel.

Warp launch
~~~~~~~~~~~

Dispatch writes a placed warp's registers through one register-file writer
per bank, so up to four registers are written in a cycle. Each payload
register is written as soon as its fourth beat arrives. The zero fill of the
registers at or above ``NPAYLOAD`` starts when the warp's blocks are taken
and runs beside the payload, one register per bank and cycle, wherever no
higher-priority writer claims the bank. The registers below ``NPAYLOAD`` that
a short packet leaves unwritten are zeroed once ``tlast`` has arrived. The
warp is launched when every register is written.

A warp of ``R`` registers with ``P`` payload registers, placed while no
other writer uses the banks, issues its first instruction at most
``4*P + ceil(R/4) + 16`` cycles after its header beat is accepted, when its
first instruction hits in the instruction cache. The ``launch-time`` test
measures this for 32 and 256 registers.

Workgroups
~~~~~~~~~~

Warps of one workgroup arrive back to back. A header with ``FIRST`` set opens
a workgroup of ``WARPS`` warps, each needing ``BLOCKS`` register blocks, and
the following headers belong to it until ``WARPS`` packets have been consumed.
While a workgroup is open, the ``CTX``, ``FIRST``, ``WARPS`` and ``BLOCKS``
fields of its later headers are ignored. When no workgroup is open, a header
opens one whether ``FIRST`` is set or not. The ``PC``, ``MASK``, ``TAG`` and
``NPAYLOAD`` fields are taken from every header.

The whole workgroup's warp slots and register blocks are reserved at its
first header, all or nothing. At the first header, the workgroup is treated
by the first rule of this list that applies:

1. The context is not ENABLED. The workgroup is consumed and dropped, and no
   fault is raised.
2. The workgroup exceeds the context's quota outright: ``WARPS`` is above the
   warp quota, ``WARPS * BLOCKS`` is above the block quota, or ``BLOCKS`` is
   above 32. The workgroup is consumed and dropped, and a fault
   ``CEU_FAULT_QUOTA`` of the context is reported, which starts its drain.
3. The context's used warps plus ``WARPS`` are within its warp quota, its
   used blocks plus ``WARPS * BLOCKS`` are within its block quota, and at
   least ``WARPS`` slots and ``WARPS * BLOCKS`` blocks are free. The
   workgroup is placed.
4. Otherwise the stream is held (``s_dispatch_tready`` low) at the header,
   and the rules are applied again in the next cycle, with the quotas and
   context state of that cycle.

Used warps and blocks count the slots and blocks held by the context's live
warps and those reserved for its open workgroup. Free slots and blocks exclude
those reserved.

When the context stops being ENABLED while its workgroup is open, other
than by ``PREEMPT``, the workgroup's reservation is released at once, and its remaining packets are
consumed and dropped as they arrive, even if the context is enabled again in
the meantime. A warp whose header was accepted before that point has its slot
and is launched, and is then freed by the drain with status FAULTED or
KILLED.

A warp is dropped when its header is accepted, and its remaining beats are
consumed and discarded. Every packet consumed produces exactly one completion
beat, with status DROPPED for a dropped warp. Every dropped warp also counts
in the context's ``C_DROPPED`` register.

Completion stream
-----------------

Each warp produces one completion beat on ``m_done_*``.

.. list-table:: Completion beat
   :header-rows: 1
   :widths: 22 12 66

   * - Field
     - Bits
     - Meaning
   * - ``CEU_DONE_TAG``
     - 15:0
     - Dispatch tag of the warp.
   * - ``CEU_DONE_CTX``
     - 17:16
     - Context of the warp's workgroup.
   * - ``CEU_DONE_STATUS``
     - 19:18
     - How the warp ended (below).
   * - ``CEU_DONE_SLOT``
     - 23:20
     - Warp slot. Zero for a dropped warp.
   * - ``CEU_DONE_PREEMPTED``
     - 24
     - The warp was saved by a preemption and freed. The beat is not final
       (see Preemption), and its status is OK.
   * - ``CEU_DONE_RSVD``
     - 31:25
     - Zero.

.. list-table:: Completion status
   :header-rows: 1
   :widths: 22 10 68

   * - Status
     - Code
     - Meaning
   * - ``CEU_DONE_OK``
     - 0
     - The warp executed EXIT for its last channel.
   * - ``CEU_DONE_FAULTED``
     - 1
     - The warp was freed by the drain that a fault of its context started.
   * - ``CEU_DONE_KILLED``
     - 2
     - The warp was freed by the drain that a ``KILL`` command started.
   * - ``CEU_DONE_DROPPED``
     - 3
     - The warp was consumed from the stream and never launched.

Beats leave in the order in which warps end. A launched warp ends when
dispatch starts to free it (the beat is queued before its slot and blocks are
returned), and a dropped warp ends when its header is accepted. A warp that
has executed EXIT ends only once every memory operation it issued has
completed, so its stores have their write responses before its beat is
queued. When
``m_done_tready`` is low, the beat waits with ``tdata`` stable, and the warps
behind it wait to be freed or dropped, so no beat is ever lost. A warp that
has executed EXIT keeps its slot and blocks until its beat has been loaded
into the output register.

Register allocation
-------------------

Registers are allocated in blocks of 8 from a pool of 256 blocks. Any free
blocks will do, because each warp keeps its own map of up to 32 blocks, so
the pool never fragments and the free count alone decides whether a
workgroup fits. A warp owns registers ``r0`` to ``r(8*BLOCKS-1)``. An
instruction that names a register outside that range faults (see the
instruction set, section Register bounds).

The headroom outputs tell the front end how much each context can still take
without holding the stream:

* ``ctx_headroom_warps[c] = min(quota_warps[c] - used_warps[c], free_slots)``
* ``ctx_headroom_blocks[c] = min(quota_blocks[c] - used_blocks[c], free_blocks)``

A negative difference, after a quota has been lowered, reads as zero. The
outputs are registered and show the state of the previous cycle. They do not
depend on the context state. ``C_HEADROOM`` reads the same values. The
slots and blocks that a waiting resume has claimed count as used by its
context and are not free (see Preemption).

Control registers
-----------------

The APB slave has no wait states. A transfer completes in its access phase,
with ``s_apb_prdata`` and ``s_apb_pslverr`` valid while ``s_apb_psel``,
``s_apb_penable`` and ``s_apb_pready`` are high. Both are registered at the
end of the setup phase. A read therefore returns the value its register held
in the setup cycle, and a write's legality is decided from the address, data,
strobes and context state of the setup cycle. A write takes effect at the end
of its access phase, so the logic sees it from the next cycle on. A
transfer whose setup or access phase falls in a cycle in which the logic is
in reset is refused as "Clock and reset" says.

A ``DISABLE`` is also judged in its setup cycle against dispatch and the
fault reports. It is refused with ``PSLVERR``, like a ``DISABLE`` of a
context with a live warp, when in its setup cycle dispatch is deciding on
a header of the context or a unit reports a fault of the context. A header
counts because dispatch can place it in that same cycle, and the context
then has a live warp from the access cycle on. Dispatch decides on a header
while it is at the head of dispatch's two-beat buffer, no packet is in
progress and every earlier warp has been launched, until it is placed or
dropped. When dispatch is idle and its buffer is empty, that starts in the
cycle after the dispatch port accepts the header beat. Dispatch reports the
quota fault of a dropped workgroup in the cycle after the header is dropped.
A header that dispatch starts to decide on in the access cycle of a legal
``DISABLE``, or later, is never placed. It is dropped by rule 2 of the
workgroup rules in the access cycle itself, or by rule 1 from the next
cycle on, when the context reads DISABLED. A fault reported in the access
cycle of a legal ``DISABLE`` wins over it: the write ends without
``PSLVERR``, and the context drains and halts with the fault recorded.

A ``KILL`` is not refused for a fault. A fault reported in its setup cycle
starts the drain in the access cycle, where the ``KILL`` then finds the
context DRAINING and has no effect, so the fault is recorded and the warps
end FAULTED. A fault reported in its access cycle and the ``KILL`` both take
effect: the fault is recorded and the warps end KILLED.

A write is refused with ``PSLVERR``, and has no effect, when:

* the offset is unmapped or the register is read-only;
* ``s_apb_pstrb`` is not ``4'hF``;
* the value breaks a rule given for the register below.

A read of an unmapped offset returns 0 with ``PSLVERR``. A read of a
write-only register returns 0 without error. Reserved bits read as 0 and
are ignored on write.

.. list-table:: Global registers
   :header-rows: 1
   :widths: 10 18 8 16 48

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - see field
     - 0x43455547 ("CEUG") on G, 0x43455543 ("CEUC") on C.
   * - 0x004
     - ``CAPS``
     - RO
     - see field
     - [0] variant, 1 for C. [15:8] warp slots, 16. [23:16] contexts, 4.
   * - 0x008
     - ``MODE``
     - RW
     - 2 (SCC)
     - [1:0] compaction mode: 0 off, 1 BCC, 2 SCC. A write of 3 is refused.
   * - 0x00C
     - ``RETRY``
     - RW
     - 16
     - [7:0] atomic retry limit.
   * - 0x010
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - [3:0] fault of context 0 to 3. [7:4] kill-done (drain complete) of
       context 0 to 3. [8] message error (``CEU_IRQ_MSG_ERROR``), set by
       every event that counts in ``MSG_ERRORS``. [12:9] preempt-done of
       context 0 to 3 (``CEU_IRQ_PREEMPT_DONE``), set when the context
       becomes PREEMPTED. Write 1 to clear a bit. An event in the same cycle
       as the clear leaves the bit set.
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - [12:0] same layout as ``IRQ_STATUS``.
   * - 0x018
     - ``CTX_STATE``
     - RO
     - 0
     - [4c+2:4c] state of context ``c`` (below). Bit 4c+3 reads 0.
   * - 0x020
     - ``CYCLES``
     - RO
     - 0
     - Cycles since reset or ``PERF_CLEAR``.
   * - 0x024
     - ``FPU_BUSY``
     - RO
     - 0
     - Cycles in which the FPU pipe accepted a compressed cycle.
   * - 0x028
     - ``INT_BUSY``
     - RO
     - 0
     - Cycles in which the integer pipe accepted a compressed cycle.
   * - 0x030
     - ``ISSUED_FPU``
     - RO
     - 0
     - Grants on the FPU port.
   * - 0x034
     - ``ISSUED_INT``
     - RO
     - 0
     - Grants on the INT port.
   * - 0x038
     - ``ISSUED_LSU``
     - RO
     - 0
     - Grants on the LSU port.
   * - 0x03C
     - ``ISSUED_CTRL``
     - RO
     - 0
     - Grants on the CTRL port.
   * - 0x040
     - ``PERF_CLEAR``
     - WO
     - none
     - Any write clears every counter: the seven above and ``C_DROPPED``,
       ``C_ISSUED`` and ``C_RETIRED`` of every context.
   * - 0x044
     - ``MSG_ERRORS``
     - RO
     - 0
     - Message errors that no context could be charged with (see Message
       ports). ``PERF_CLEAR`` does not clear it. It stays 0 on C.

Counters are 32 bits wide and wrap. A counter reads the value it had at the
end of the previous cycle. An event in the cycle of a ``PERF_CLEAR`` write is
not counted.

Each context ``c`` has a block of registers at ``0x100 + 0x40 * c``.

.. list-table:: Per-context registers
   :header-rows: 1
   :widths: 10 18 8 16 48

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``C_CTRL``
     - RW
     - 0
     - Write: one command bit, [0] ENABLE, [1] KILL, [2] INVAL, [3] DISABLE,
       [4] PREEMPT, [5] RESUME. A write with none or more than one of these
       bits set is refused.
       Read: [2:0] state, [4] busy (an ENABLE or INVAL is in progress).
   * - 0x04
     - ``C_QUOTA``
     - RW
     - 16, 256
     - [4:0] warp slots, 0 to 16. [24:16] register blocks, 0 to 256. A write
       with either field above its range is refused.
   * - 0x08
     - ``C_WEIGHT``
     - RW
     - 1
     - [7:0] arbitration weight. 0 is taken as 1.
   * - 0x0C
     - ``C_SLM_BASE``
     - RW
     - 0
     - [16:0] first byte of the SLM window.
   * - 0x10
     - ``C_SLM_LIMIT``
     - RW
     - 0
     - [16:0] byte after the last byte of the SLM window.
   * - 0x14
     - ``C_FCAUSE``
     - RO
     - 0
     - [31] a fault is recorded. [7:0] fault code. [11:8] warp slot.
   * - 0x18
     - ``C_FPC``
     - RO
     - 0
     - PC of the faulting instruction.
   * - 0x1C
     - ``C_FADDR``
     - RO
     - 0
     - Address of the faulting access.
   * - 0x20
     - ``C_HEADROOM``
     - RO
     - 0
     - [4:0] warp slots, [24:16] register blocks, as on the headroom outputs.
   * - 0x24
     - ``C_DROPPED``
     - RO
     - 0
     - Dropped warps.
   * - 0x28
     - ``C_ISSUED``
     - RO
     - 0
     - Instructions granted for the context on all four ports.
   * - 0x2C
     - ``C_RETIRED``
     - RO
     - 0
     - Warps completed with status OK. A beat with the PREEMPTED flag does
       not count.
   * - 0x30
     - ``C_SAVE_BASE``
     - RW
     - 0
     - Byte address of the context's save image, in the context's own
       address space. A write with bits 5:0 not zero, or while the context
       is PREEMPTING or RESUMING, is refused.
   * - 0x34
     - ``C_SAVE_SIZE``
     - RO
     - 0
     - [17:0] bytes of the last save image written, set when the context
       becomes PREEMPTED.

The global offset 0x01C, offsets 0x048 to 0x0FF, offsets 0x38 to 0x3F of
each context block and every offset from 0x200 up are unmapped.

SLM window
~~~~~~~~~~

The window of a context covers the SLM bytes from ``C_SLM_BASE`` up to but
not including ``C_SLM_LIMIT``. A window whose base is not below its limit is
empty. A write to ``C_SLM_BASE`` or ``C_SLM_LIMIT`` is refused when:

* the context is not DISABLED or HALTED, or an ENABLE is in progress;
* the value is not a multiple of 128 or is above 65536;
* the resulting window is not empty and overlaps the non-empty window of
  another context.

Because the window can only change while the context is DISABLED or HALTED,
the next ENABLE zeroes the new window before any warp of the context is
accepted. To move a window, write the new base first when it lies above the
old limit (the window is then empty) and the new limit first otherwise.

Context states
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 8 76

   * - State
     - Code
     - Meaning
   * - DISABLED
     - 0
     - Reset state. Dispatches are dropped.
   * - ENABLED
     - 1
     - Warps are accepted and run.
   * - DRAINING
     - 2
     - A fault or ``KILL`` stopped the context. Its warps are being freed.
       Dispatches are dropped.
   * - HALTED
     - 3
     - The drain is complete. Dispatches are dropped, and the fault record
       is kept for software.
   * - PREEMPTING
     - 4
     - ``PREEMPT`` stopped the context. Its instructions in flight complete
       and its warps are being saved. Dispatches are dropped.
   * - PREEMPTED
     - 5
     - The context's warps are in its save image and hold no slot or
       block. Dispatches are dropped.
   * - RESUMING
     - 6
     - ``RESUME`` is placing the saved warps again. Dispatches are dropped.

The commands of ``C_CTRL`` act as follows. A command refused with
``PSLVERR`` has no effect.

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - Command
     - Accepted in
     - Effect
   * - ENABLE
     - DISABLED, HALTED, and no ENABLE in progress
     - Invalidates the context's I-cache and L1 lines, zeroes its SLM
       window and clears its fault record. The state then becomes ENABLED.
       Until the invalidation and the zeroing are done the state still reads
       DISABLED or HALTED and ``C_CTRL`` bit 4 is set, so you poll
       ``CTX_STATE`` or ``C_CTRL`` for ENABLED.
   * - KILL
     - ENABLED, PREEMPTING, PREEMPTED, RESUMING
     - Starts a drain (DRAINING). Its warps end with status KILLED. When
       no fault is recorded, the code ``CEU_FAULT_KILL`` is recorded with
       slot, PC and address 0, and the fault interrupt is not raised.
       Preemption gives the cases of the last three states.
   * - INVAL
     - any state
     - Invalidates the context's I-cache and L1 lines, and marks its fills
       in flight so that they are not installed. ``C_CTRL`` bit 4 is set
       until this is done.
   * - DISABLE
     - HALTED, or ENABLED with no live warp and no completion beat of its
       warps waiting on ``m_done_*``, while no header of the context is
       decided on, no fault of it is reported and no ENABLE is in progress
     - The state becomes DISABLED.
   * - PREEMPT
     - ENABLED, while no fault of the context is reported and no ENABLE or
       INVAL of it is in progress
     - The state becomes PREEMPTING (see Preemption).
   * - RESUME
     - PREEMPTED, while no INVAL of the context is in progress
     - The state becomes RESUMING (see Preemption).

ENABLE, DISABLE and writes to ``C_SLM_BASE`` and ``C_SLM_LIMIT`` are refused
in PREEMPTING, PREEMPTED and RESUMING.

A context in DRAINING becomes HALTED in the first cycle in which it has no
live warp, no completion beat of its warps waiting on ``m_done_*`` and no
I-cache or L1 fill outstanding, and then sets its kill-done bit in
``IRQ_STATUS``. Every beat of the context's warps (OK, FAULTED or KILLED)
has therefore been taken in an earlier cycle than the one that sets
kill-done, also while ``m_done_tready`` is held low. Kill-done is set by
every drain, whether a fault or a ``KILL`` started it.

Quota writes take effect for the next workgroup placed. Weight writes take
effect in the arbiters one cycle after the write completes. A lowered quota
does not affect warps already placed.

Faults
------

A fault of a context is reported by the unit that detects it. The first
fault since the context was last enabled is recorded in ``C_FCAUSE``,
``C_FPC`` and ``C_FADDR``, and later faults are not recorded. Recording a
fault sets the context's fault bit in ``IRQ_STATUS``. A fault of an ENABLED
context starts its drain. When several units report faults of one context in
one cycle, the report of the lowest source number below is recorded.

.. list-table::
   :header-rows: 1
   :widths: 24 8 10 58

   * - Code
     - Value
     - Precise
     - Cause
   * - ``CEU_FAULT_REG_BOUNDS``
     - 1
     - yes
     - Register index outside the warp's allocation.
   * - ``CEU_FAULT_SLM_BOUNDS``
     - 2
     - yes
     - SLM address outside the context's window.
   * - ``CEU_FAULT_STACK_OVER``
     - 3
     - yes
     - Push onto a full mask stack.
   * - ``CEU_FAULT_STACK_UNDER``
     - 4
     - yes
     - Pop from an empty mask stack.
   * - ``CEU_FAULT_STACK_FRAME``
     - 5
     - yes
     - Mismatched stack frame.
   * - ``CEU_FAULT_ILLEGAL``
     - 6
     - yes
     - Illegal or unsupported instruction.
   * - ``CEU_FAULT_MISALIGNED``
     - 7
     - yes
     - Misaligned memory access.
   * - ``CEU_FAULT_FETCH``
     - 8
     - yes
     - AXI error on an instruction fetch.
   * - ``CEU_FAULT_DATA``
     - 9
     - no
     - AXI error on a data read or write. The data is dropped.
   * - ``CEU_FAULT_NO_EXCL``
     - 10
     - no
     - An exclusive read was not supported. No write is made.
   * - ``CEU_FAULT_RETRY``
     - 11
     - no
     - The atomic retry limit was reached. No write is made.
   * - ``CEU_FAULT_QUOTA``
     - 12
     - n/a
     - A workgroup exceeded the context's quota and was dropped.
   * - ``CEU_FAULT_KILL``
     - 13
     - n/a
     - Recorded by ``KILL`` when no fault was recorded.
   * - ``CEU_FAULT_MSG``
     - 14
     - no
     - A sampler response reported an error or had the wrong length. No
       register is written (G only).
   * - ``CEU_FAULT_SAVE``
     - 15
     - n/a
     - A write of the save image was answered with an error. The save is
       abandoned.
   * - ``CEU_FAULT_RESTORE``
     - 16
     - n/a
     - A read of the save image was answered with an error, or a field of
       the image is out of range. The restore is abandoned.

.. list-table:: Fault record
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - code
     - The fault code.
   * - slot
     - The warp slot of the faulting instruction. 0 for quota, kill, save
       and restore faults.
   * - PC
     - The PC of the faulting instruction. For a quota fault, the kernel PC
       of the first header. 0 for kill, save and restore faults.
   * - address
     - The byte address of the faulting access for memory faults. For
       ``CEU_FAULT_DATA``, ``CEU_FAULT_NO_EXCL`` and ``CEU_FAULT_RETRY``,
       the 64-byte aligned address of the line. For ``CEU_FAULT_FETCH``,
       the PC of the faulting instruction. For a register-bounds fault, the
       number of the first register operand that fails, in the order src0,
       src1, src2, dst, and for a pair or quad its first register. For a
       quota fault, bits 31:0 of the first header. For a message fault, the
       word given in Message ports. For a save or restore fault, the byte
       address of the image line that failed. Otherwise 0.

.. list-table:: Fault sources, in priority order
   :header-rows: 1
   :widths: 24 8 68

   * - Source
     - Number
     - Unit
   * - ``CEU_FSRC_DISPATCH``
     - 0
     - Dispatch (quota).
   * - ``CEU_FSRC_SIMT``
     - 1
     - SIMT control (stack faults, illegal instructions, fetch errors).
   * - ``CEU_FSRC_FPU_ISS``
     - 2
     - FPU issue (register bounds).
   * - ``CEU_FSRC_INT_ISS``
     - 3
     - INT issue (register bounds).
   * - ``CEU_FSRC_LSU_ISS``
     - 4
     - LSU issue (register bounds).
   * - ``CEU_FSRC_LSU``
     - 5
     - Load-store unit (data errors, atomics).
   * - ``CEU_FSRC_MSG``
     - 6
     - Message unit.
   * - ``CEU_FSRC_LSU_AGU``
     - 7
     - Load-store address check (misaligned, SLM bounds).
   * - ``CEU_FSRC_CTXSAVE``
     - 8
     - Context save engine (save and restore faults).

A precise fault means that the faulting instruction has no effect and no
younger instruction of the warp has any effect. Older instructions complete.

Memory address faults
~~~~~~~~~~~~~~~~~~~~~

Every LD, ST and ATOM is checked before any of its channels is performed.
The check covers the channels of the execution mask, and the address of
channel ``c`` is ``src0[c] + imm`` with 32-bit wrap. A channel fails when:

* its address is not a multiple of the access size of 1, 2, 4 or 8 bytes
  (misaligned);
* the access is to SLM and its bytes do not all lie in the context's window,
  that is the window is empty or ``offset + size`` is above
  ``C_SLM_LIMIT - C_SLM_BASE`` (SLM bounds). The offset is the whole 32-bit
  address, so an offset of 65536 or more always fails.

When any channel fails, the instruction faults precisely. No channel reads
or writes memory, the destination keeps its value, and the instruction
retires with ``FAULT`` set. When a channel is misaligned the code is
``CEU_FAULT_MISALIGNED``, also when other channels are outside the window.
Otherwise it is ``CEU_FAULT_SLM_BOUNDS``. The recorded address is that of
the lowest executing channel that fails the check the code names, and for
SLM it is the offset, not ``C_SLM_BASE`` plus the offset.

A global access that passes goes to the byte address it names. An SLM access
that passes goes to SLM byte ``C_SLM_BASE + offset``.

An error response on the data master (``SLVERR`` or ``DECERR``) to a load,
a store or either phase of an atomic faults the context with
``CEU_FAULT_DATA``. This fault is not precise. The recorded PC is that of
the memory instruction, and the recorded address is the 64-byte aligned
address of the line whose access failed. The instruction writes no register
for the failed channels and retires with ``FAULT`` set.

Drain
~~~~~

A drain affects only its own context, and the other contexts continue. In
DRAINING:

* no instruction of the context is issued, except that after a ``KILL``
  each port can still grant one instruction of the context in the first
  cycle in which ``CTX_STATE`` reads DRAINING (its grant pulses in the next
  cycle). That instruction runs to completion like one already in a pipe,
  and the drain waits for it. After a fault no instruction of the context
  is granted from the cycle after the fault is reported;
* instructions already in a pipe complete and write back;
* loads still outstanding are drained and their data discarded, and stores
  are acknowledged;
* every warp of the context waiting at a barrier is released;
* each warp is freed, with its slot and register blocks, only once it is
  idle (no instruction in flight), and its completion beat is FAULTED or
  KILLED, or OK when it had already executed EXIT;
* dispatches of the context are dropped;
* kill-done is signalled only after the context's outstanding I-cache and L1
  fills have returned.

Preemption
----------

A context can be stopped in the middle of its warps and resumed later in
other slots and blocks. ``PREEMPT`` stops the context at an instruction
boundary, writes every live warp's architectural state and registers to a
save image in memory at ``C_SAVE_BASE``, and frees the warps' slots and
blocks. ``RESUME`` reads the image back, places the warps again and lets
them continue. A kernel that is preempted and resumed produces the results
of the same kernel run without preemption. The SLM window, quotas and
weight of the context are kept, and its SLM contents stay in place, because
no other context can reach them and the window cannot change in these
states.

Save
~~~~

A ``PREEMPT`` takes effect at the end of its access cycle (cycle ``A``),
and ``CTX_STATE`` reads PREEMPTING from cycle ``A + 1``. The save then runs
in three steps.

1. Stop. Each port can still grant one instruction of the context in cycle
   ``A + 1`` (its grant pulses in ``A + 2``), as after a ``KILL``, and none
   later. Nothing is discarded. A header of the context that dispatch places
   up to and including cycle ``A`` opens a workgroup that is completed: its
   remaining packets are accepted and its warps launched. A header that
   dispatch would place in cycle ``A`` itself is placed only when the
   context has a live warp in that cycle, and is dropped otherwise. Headers
   of the context that dispatch decides on from ``A + 1`` are dropped by
   rule 1 of the workgroup rules.
2. Quiesce. Instructions already granted complete, control instructions
   included, loads, atomics and sampler messages write their registers, and
   stores are acknowledged. A BAR in flight registers its arrival, and an
   arrival that completes its barrier releases it as usual. A warp that
   executes EXIT for its last channel ends with its OK beat. The context is
   quiescent when none of its instructions is anywhere in the block, its
   workgroup is not open, and every warp that has ended has been freed. A
   warp waiting at a barrier counts as quiescent.
3. Write. Every arrival still waiting at a barrier of the context is
   withdrawn, and the image is written. When every write of the image has
   been acknowledged, each saved warp is freed with a completion beat that
   has ``CEU_DONE_PREEMPTED`` set. Once the last of these beats has been
   taken, ``C_SAVE_SIZE`` is set, the state becomes PREEMPTED and the
   preempt-done bit is set. The slots and blocks of the saved warps are
   held until the last acknowledgement, and the context stays PREEMPTING
   while ``m_done_tready`` holds one of its beats back.

The resume PC of a warp is the address of its next unissued instruction,
and for a warp whose barrier arrival was withdrawn, the address of that BAR,
so the warp executes the BAR again after the resume and the barrier waits
for every warp of the workgroup again. A context with no live warp is saved
as a header line alone.

One save or restore stream runs at a time. A ``PREEMPT`` of another context
while one runs is accepted, its context stops and quiesces at once, and its
image is written once the engine is free. Streams wait for the engine in
the order of their commands.

Resume
~~~~~~

A ``RESUME`` takes effect at the end of its access cycle, and the state
reads RESUMING from the next cycle. The context's I-cache and L1 lines are
invalidated, because the image is written and read past the L1. Once the
invalidation is done and the engine is free, the header line is read. The
resume is a restore fault when a field of the header is out of range (see
the table below), in particular when its warps or blocks exceed the
context's quota.

Otherwise the whole context's warp slots, register blocks and workgroup
barriers are reserved before any record is read. A resume that cannot be
reserved at once waits without holding the engine, and claims slots and
blocks as they become free, ahead of new workgroups of the dispatch stream.
Only the oldest waiting resume claims, so two resumes never hold halves of
what each needs. A header of another context is placed only with what is
free after the claims of the same cycle. Claimed slots and blocks count as
used by the resuming context on the headroom outputs and in
``C_HEADROOM``.

When the reservation is whole, the records are read. Each workgroup is
placed from the reservation, its barrier starting with no arrival, its
warps' registers, SIMT state and resume PC are written, and each warp is
launched when all of its state is written. The slots may differ from those
the warps held before, and so may the blocks. When the last warp has
launched, the state becomes ENABLED. A launched warp runs from its launch
on, also while the context still reads RESUMING.

Completion beats
~~~~~~~~~~~~~~~~

A saved warp's beat has ``CEU_DONE_PREEMPTED`` set, status OK and the slot
it was freed from. The beat is not final: the warp's dispatch tag stays in
use until the warp's final beat after a resume, which has the flag clear.
Each launched warp therefore gives exactly one final beat and, before it,
one beat with the flag for each time it was saved. When a context is
killed after a saved warp's PREEMPTED beat was queued (in PREEMPTING after
the save, in PREEMPTED, or in RESUMING before the warp has been launched
again), no further beat comes for that warp, and its tag is free once the
context's kill-done bit is set.

Every completion beat of a context's warps is taken before the context's
kill-done bit is set, and every PREEMPTED beat of a save is taken before
the context reads PREEMPTED. A context that reads PREEMPTED therefore has
no beat waiting, and a ``KILL`` in that state sets kill-done at once.
Because a beat cannot be withdrawn once it is valid, a front end that
holds ``m_done_tready`` low delays kill-done and the end of a save until
it takes the beats.

Save image
~~~~~~~~~~

The image is a run of 64-byte lines at ``C_SAVE_BASE``, written and read
with ``aruser`` and ``awuser`` set to the context. A restore reads the
header line alone with a line read. It then reads two record lines that
share a 128-byte region with one region read, and any other record line
with a line read. The image holds a header line
and then one record per saved warp. Each record is two state lines followed
by the warp's ``8 * BLOCKS`` registers in register order, one line each,
with channel ``c`` in bytes ``4c`` to ``4c + 3`` as a unit-stride store of
the register would write them. The records of one workgroup follow each
other. Workgroups appear in increasing order of their lowest slot, and the
warps of a workgroup in increasing slot order. An image of ``W`` warps with
``B`` blocks in all takes ``64 + 128 * W + 512 * B`` bytes, at most 133,184.
Record ``k`` starts at byte ``64 + 128 * k + 512 * (D0 + ... + Dk-1)`` of
the image, where ``Dj`` is the directory entry of record ``j``, so every
record's address is known from the header. Bytes not named below are
written as zero and ignored by a restore.

.. list-table:: Header line
   :header-rows: 1
   :widths: 22 12 66

   * - Field
     - Bytes
     - Meaning
   * - ``CEU_SH_FORMAT``
     - 0 to 3
     - Format word ``CEU_SAVE_FORMAT``, 0x43455331.
   * - ``CEU_SH_CTX``
     - 4
     - Context, 0 to 3.
   * - ``CEU_SH_WGS``
     - 5
     - Workgroups, 0 to 16.
   * - ``CEU_SH_WARPS``
     - 6
     - Saved warps ``W``, 0 to 16.
   * - ``CEU_SH_BLOCKS``
     - 8 to 9
     - Register blocks of all saved warps ``B``, 0 to 256.
   * - ``CEU_SH_BYTES``
     - 12 to 15
     - Image size in bytes, ``64 + 128 * W + 512 * B``.
   * - ``CEU_SH_DIR``
     - 16 to 31
     - Byte ``16 + k``: register blocks of record ``k``, 0 to 32, for
       ``k`` below ``W``, and 0 beyond.
   * - ``CEU_SH_FIRST``
     - 32 to 33
     - Bit ``k``: record ``k`` is the first of its workgroup. Bit 0 is set
       when ``W`` is not 0, and no bit at or above ``W`` is set.

.. list-table:: First state line of a record
   :header-rows: 1
   :widths: 22 12 66

   * - Field
     - Bytes
     - Meaning
   * - ``CEU_SS_PC``
     - 0 to 3
     - Resume PC. Bits 3:0 are ignored by a restore.
   * - ``CEU_SS_ACTIVE``
     - 4 to 5
     - Active mask.
   * - ``CEU_SS_TAG``
     - 6 to 7
     - Dispatch tag.
   * - ``CEU_SS_PREDS``
     - 8 to 15
     - Predicate register ``p`` in bytes ``8 + 2p`` to ``9 + 2p``.
   * - ``CEU_SS_DEPTH``
     - 16
     - Mask stack depth, 0 to 16.
   * - ``CEU_SS_BLOCKS``
     - 17
     - Register blocks of the warp, equal to the record's directory entry.
   * - ``CEU_SS_WG_WARPS``
     - 18
     - Live warps of the warp's workgroup, equal to the number of records
       from the workgroup's first record up to the next first record.
   * - ``CEU_SS_LOOP``
     - 20 to 21
     - Bit ``f``: stack frame ``f`` (0 at the bottom) is a LOOP frame, and
       otherwise an IF frame.
   * - ``CEU_SS_ELSE``
     - 22 to 23
     - Bit ``f``: IF frame ``f`` has taken its ELSE.

.. list-table:: Second state line of a record
   :header-rows: 1
   :widths: 22 12 66

   * - Field
     - Bytes
     - Meaning
   * - ``CEU_SS_ENTRY``
     - 0 to 31
     - Bytes ``2f`` to ``2f + 1``: the entry mask of frame ``f``.
   * - ``CEU_SS_OTHER``
     - 32 to 63
     - Bytes ``32 + 2f`` to ``33 + 2f``: the else mask of an IF frame, or
       the continue mask of a LOOP frame.

Frames at and above the depth are written as zero. The masks of a frame are
those the instruction set's stack holds, with the channels that BREAK,
CONTINUE and EXIT removed from it.

A restore checks every field that the tables give a range or an equality
for. A value out of range or a mismatch is a restore fault with the address
of the line that holds it, and so is a warp count above the context's warp
quota or a block count above its block quota at the time the header is
read.

Meeting requests
~~~~~~~~~~~~~~~~

* A ``PREEMPT`` is refused with ``PSLVERR`` when a unit reports a fault of
  the context in its setup cycle. A fault reported in its access cycle wins
  over it: the write ends without ``PSLVERR``, and the context drains and
  halts with the fault recorded. A fault reported while the context is
  PREEMPTING starts a drain in the same way, and the save stops once its
  requests in flight are answered. The warps, which are still held, end
  FAULTED.
* A ``PREEMPT`` while an ENABLE or INVAL of the context is in progress is
  refused. A ``RESUME`` while an INVAL of the context is in progress is
  refused. An INVAL is accepted in every state.
* A ``PREEMPT`` of a context whose workgroup is open is accepted, and the
  workgroup is completed before the context quiesces, so a front end that
  holds back the last packets of a workgroup holds back the save too.
* A ``KILL`` in PREEMPTING or RESUMING starts a drain. The save or restore
  stops once its requests in flight are answered, and read data that
  arrive after the stop are discarded. A resume's reservation is released,
  launched warps end KILLED, and placed warps that were not yet launched
  are freed with no beat. A ``KILL`` in PREEMPTING after the save is done
  gives no further beat to the warps whose PREEMPTED beats were queued,
  frees the other saved warps with KILLED beats, and sets kill-done once
  every beat has been taken. A ``KILL`` in PREEMPTED makes the context
  HALTED at once, sets its kill-done bit and sends no beat.
* A write error on a save line is a ``CEU_FAULT_SAVE`` fault of the context
  with the line's address. A read error on the image or a field out of
  range is a ``CEU_FAULT_RESTORE`` fault with the line's address. Warps
  already launched then drain, and image reads in flight are received and
  discarded before the context halts.
* A quota lowered while the context is PREEMPTED applies to the resume.
* A ``C_SAVE_BASE`` write in PREEMPTED is accepted and moves the image that
  the next ``RESUME`` reads.
* A shader access to the save area of a context that is PREEMPTING,
  PREEMPTED or RESUMING, from any context, gives undefined image contents
  and undefined load results. The order between such an access and the
  image's own reads and writes is free.
* Reset abandons any save or restore. The image in memory is then
  undefined and the context is DISABLED.

AXI masters
-----------

Every read and write address carries the context ID of the request in
``aruser`` or ``awuser``. A downstream MMU can use it to select the
context's translation.

The instruction fetch master only reads. Each fill is a 64-byte INCR burst
of four 128-bit beats (``arlen`` 3, ``arsize`` 4, ``arburst`` INCR) at a
64-byte aligned address. ``arlock`` is 0. ``arcache``, ``arprot`` and
``arqos`` are constant. Bursts of different IDs may complete in any order,
and the beats of one burst must not be interleaved with those of another. A
burst with ``SLVERR`` or ``DECERR`` on any beat makes every instruction of the
line fault with ``CEU_FAULT_FETCH`` when it reaches the head of its warp.

The data master carries the line reads and writes of the L1 data cache, the
two phases of each global atomic, and the reads and writes of the save image
during a preemption or a resume. Its data bus is 256 bits wide, so a 64-byte
line takes two beats.

.. list-table:: Data master bursts
   :header-rows: 1
   :widths: 22 14 14 50

   * - Transfer
     - ``AxLEN``
     - Address
     - Notes
   * - Line read
     - 1
     - 64-byte aligned
     - ``arsize`` 5, ``arburst`` INCR.
   * - Region read
     - 3
     - 128-byte aligned
     - Both lines of a 128-byte region in one burst.
   * - Line write
     - 1
     - 64-byte aligned
     - ``wstrb`` carries the byte enables of the store. A write of the save
       image has every strobe set.
   * - Exclusive write
     - 1
     - 64-byte aligned
     - The write of a global atomic. It has the ID, address, size and length
       of its exclusive read, whichever half of the line its strobes touch.
       ``wstrb`` is set only on the words that the atomic writes.
   * - Half-line write
     - 0
     - 32-byte aligned
     - Sent instead of a line write when the write is not exclusive and its
       strobes touch only one 32-byte half of the line (the address is then
       that half's). Such a write with no strobe set is sent at the lower
       half.

.. list-table:: Data master constant fields
   :header-rows: 1
   :widths: 30 20 50

   * - Field
     - Value
     - Meaning
   * - ``arcache``, ``awcache``
     - 0b0011
     - Normal, non-cacheable, bufferable.
   * - ``arprot``, ``awprot``
     - 0b010
     - Unprivileged, non-secure, data.
   * - ``arqos``, ``awqos``
     - 0
     - No priority.

Exclusive accesses have ``arlock`` or ``awlock`` set and use IDs 12 to 15,
one for each atomic sequence that can be in flight. Every other transfer
uses IDs 0 to 11. A new transfer takes the next of these IDs in round-robin
order, skipping any ID whose tracking is full. Reads and writes are tracked
separately, so one ID number can be in use on both at once. Reads and writes
each have one round-robin pointer, which image transfers and L1 transfers
share.

Save image traffic is never exclusive, so it always uses IDs 0 to 11, and
its ``aruser`` and ``awuser`` carry the context being saved or restored. It
shares the IDs with the L1's traffic. When both have a transfer ready, the
master takes them in turn, separately for reads and for writes. The order
between an image transfer and an L1 transfer is free, and transfers that
share an ID keep the AXI order of that ID.

The master relies only on the ordering that AXI4 gives. Responses of one ID
must return in the order of their addresses. Responses of different IDs may
return in any order, and the read data beats of different IDs may be
interleaved. Reads and writes are not ordered against each other, so the
load-store unit orders them itself, as the document LSU Ordering and
Protocol Models describes.

.. list-table:: Data master limits
   :header-rows: 1
   :widths: 50 50

   * - Limit
     - Value
   * - Reads outstanding on one ID
     - 16
   * - Writes outstanding on one ID
     - 8
   * - Reads outstanding in all
     - 192 on IDs 0 to 11, plus up to 16 on each exclusive ID
   * - Writes outstanding in all
     - 96 on IDs 0 to 11, plus up to 8 on each exclusive ID

Because a full ID is skipped, at least 128 reads and 64 writes can always be
outstanding, whatever order the responses take. The L1 issues no more than
that (64 miss entries of two lines, and 64 writes). The limits are shared
with the save image traffic, so while an image streams, either source can
find every ID full and then waits for a response.

Every channel takes backpressure in any cycle. ``awvalid`` and ``wvalid`` are
offered independently, so the write data of a burst can come before, with
or after its address. ``bready`` is high whenever the logic is not in
reset.
``rready`` is low while two lines read for the L1 are still waiting to be
taken by the L1 and a line read for the L1 has had its first beat and not its
second, so the fabric must be able to hold read data. Lines of the save image
are always taken. A line is passed on
with the worst response of its two beats, in the order DECERR, SLVERR,
OKAY, EXOKAY, so that it reads EXOKAY only when both beats were EXOKAY. A
read beat with an ID that has nothing outstanding is taken and dropped. A
write response is matched to its write in the cycle after it is taken, and
it is dropped if its ID has no write outstanding in that cycle. Neither
happens on a fabric that keeps the protocol.

Message ports
-------------

The G variant sends the SAMPLE and RTWRITE instructions of the instruction
set as packets on three AXI4-Stream ports of 256 bits. A SAMPLE sends one
request on ``m_sampler_req_*`` and receives exactly one response on
``s_sampler_rsp_*``, which the unit writes to ``dst`` to ``dst+3``. An
RTWRITE sends one packet on ``m_rt_*`` and receives no response. The
streams have no ``tkeep``, ``tstrb``, ``tid`` or ``tdest``, so every byte of
every beat is valid and a packet is a run of beats ending at the beat with
``tlast``. A ``tvalid`` once raised holds with ``tdata`` and ``tlast``
until the beat is taken, and either side may hold the other off at any beat.

Beats are numbered from 0 within a packet. Beat 0 is the header. A data beat
carries half of one 512-bit register: channels 0 to 7 in the first beat of
the register and channels 8 to 15 in the second, channel ``8h+i`` in bits
``32i+31:32i`` of its beat.

Requests
~~~~~~~~

Both request streams use the same header.

.. list-table:: Request header (beat 0)
   :header-rows: 1
   :widths: 14 12 74

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - ``TAG``
     - Sampler: the request's tag, ``2 * SLOT + n``, where ``n`` (0 or 1)
       is the entry of the slot's tag table that the request holds. Render
       target: 0.
   * - 9:8
     - ``CTX``
     - Context of the warp.
   * - 13:10
     - ``SLOT``
     - Warp slot.
   * - 15:14
     - reserved
     - 0.
   * - 31:16
     - ``MASK``
     - Execution mask of the instruction, bit ``i`` for channel ``i``.
   * - 63:32
     - ``INDEX``
     - The instruction's ``imm``: the sampler state index for SAMPLE, the
       render target for RTWRITE.
   * - 255:64
     - reserved
     - 0.

.. list-table:: Request data beats
   :header-rows: 1
   :widths: 18 16 66

   * - Packet
     - Beats
     - Carries
   * - SAMPLE
     - 1, 2
     - Coordinate ``u``, the register ``src0``.
   * - SAMPLE
     - 3, 4
     - Coordinate ``v``, the register ``src1``. ``tlast`` is set on beat
       4.
   * - RTWRITE
     - ``2k+1``, ``2k+2``
     - Component ``k`` (0 to 3), the register ``src0+k``. ``tlast`` is
       set on beat 8.

Every field of a channel outside ``MASK`` is 0 in the data beats. Requests
leave on each stream in the order in which the unit takes the instructions
from the operand collectors, and the order between the two streams is free.

Sampler responses
~~~~~~~~~~~~~~~~~

.. list-table:: Response header (beat 0)
   :header-rows: 1
   :widths: 14 12 74

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - ``TAG``
     - The tag of the request answered.
   * - 8
     - ``ERR``
     - The sampler could not serve the request.
   * - 15:9
     - reserved
     - Ignored.
   * - 31:16
     - ``STATUS``
     - The sampler's own status code, kept in the fault address.
   * - 255:32
     - reserved
     - Ignored.

A response without ``ERR`` has nine beats. Beats ``2k+1`` and ``2k+2``
carry component ``k`` of every channel, which is written to ``dst+k``, and
``tlast`` is set on beat 8. The fields of channels outside the request's
``MASK`` are ignored. A response with ``ERR`` may have any length, and its
beats are taken up to ``tlast`` and discarded.

A tag is outstanding from the cycle in which its request header is first
presented until the outcome of its response is decided. Each slot has two
tag entries, so a warp has at most two SAMPLE requests outstanding, and a
third SAMPLE is not issued until a tag of its slot is free. It waits at the
head of its warp's instruction buffer and holds no collector. A SAMPLE or
RTWRITE also waits there while the packet of its stream has not been
completely sent, or another message of its stream is on its way to the unit,
so a stream held off by its ``tready`` never stops loads, stores or the
other stream. The sampler
must answer each request without waiting for a later one.
Responses may return in any order, and each is matched to its request by its
tag alone.

The unit takes no response beat from the last beat of a response until its
fourth write, so a response is taken at most every 14 cycles (nine beats,
one cycle to judge it and four writes). The four writes go to ``dst``,
``dst+1``, ``dst+2`` and ``dst+3`` in that order, one masked 512-bit
register write each, with ``MASK`` as channel enable, and the first is
offered in the second cycle after the last beat is taken. Each of the first three is
reported on the message retire port with ``CEU_RET_PART`` set. The fourth is
the retirement of the SAMPLE, and its scoreboard entry is released with it.
Nothing is written until the whole response has been taken, so a response
is written completely or not at all.

An RTWRITE retires, with no register write, in the cycle in which the unit
takes it and latches its sources. Its packet is sent afterwards, whole,
even if its context drains meanwhile. The warp can therefore end, and its
completion beat leave, before the packet has been sent.

Errors, kill and drain
~~~~~~~~~~~~~~~~~~~~~~

The outcome of a response is decided in the cycle after its last beat is
taken, by the first row of this table that applies, with the tags and context
states of that cycle.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Response
     - Outcome
   * - ``TAG`` is not outstanding
     - Taken up to ``tlast`` and discarded. One message error.
   * - The tag was invalidated by a slot free (below)
     - Discarded. Nothing is written, retired or released. One message
       error if ``ERR`` is set or the length is wrong.
   * - The request's context is not ENABLED
     - Discarded. The SAMPLE retires as dropped (``CEU_RET_FAULT`` with
       ``CEU_FAULT_KILL``) and releases its entry, with no write. One
       message error if ``ERR`` is set or the length is wrong.
   * - ``ERR`` set
     - Discarded. The SAMPLE retires with ``CEU_RET_FAULT`` and
       ``CEU_FAULT_MSG`` and no write, and the context faults (cause 1).
   * - ``tlast`` before beat 8
     - The packet ends at ``tlast``. The SAMPLE faults as for ``ERR``
       (cause 2).
   * - No ``tlast`` on beat 8
     - Beats are taken up to ``tlast`` and discarded. The SAMPLE faults as
       for ``ERR`` (cause 3).
   * - Otherwise
     - Written to ``dst`` to ``dst+3`` as above.

A message error is an error that cannot be charged to a running context. It
increments ``MSG_ERRORS`` and sets bit ``CEU_IRQ_MSG_ERROR`` of
``IRQ_STATUS``. A message fault is reported on source ``CEU_FSRC_MSG`` with
code ``CEU_FAULT_MSG``, the slot and PC of the SAMPLE, and this address:

.. list-table:: Message fault address
   :header-rows: 1
   :widths: 14 86

   * - Bits
     - Value
   * - 7:0
     - ``TAG`` of the response.
   * - 9:8
     - Cause: 1 ``ERR`` set, 2 packet too short, 3 packet too long.
   * - 15:10
     - 0.
   * - 31:16
     - ``STATUS`` of the response header.

A fault or ``KILL`` affects the message unit as follows:

* A SAMPLE whose context is not ENABLED in the cycle before its request
  header would be presented is dropped. It retires as dropped
  (``CEU_RET_FAULT`` with ``CEU_FAULT_KILL``) with no packet and no write,
  and frees its tag.
* An RTWRITE is never dropped. Every RTWRITE that reaches the message
  unit was granted before its context stopped issuing (see Drain), so its
  packet is sent whole on ``m_rt_*`` and it retires without a fault, also
  when its context is no longer ENABLED.
* A request whose header has been presented is sent whole.
* Responses to the context's requests are taken and discarded, as the
  table gives.
* The context does not halt, and kill-done is not signalled, while any of
  its sampler requests awaits a response or any of its render-target
  packets is not completely sent. The sampler must therefore answer every
  request.

A dropped SAMPLE does not stop the warp's program order at that point.
Younger instructions that do not read its destination can have retired on
other ports before it, because the order across ports is free. The SAMPLE
releases its scoreboard entry in the cycle in which it retires, so the warp
stays busy until then, and its completion beat comes after that
retirement.

When dispatch frees a slot, the slot's tags in use are invalidated, so a
warp launched later into that slot never receives an earlier warp's data. A
SAMPLE of that slot whose request has not started is then sent or dropped as
usual, but it does not retire, and a response of that slot whose writes have
begun makes no further write or report. Dispatch frees a slot only when its
scoreboard is idle, which is after its SAMPLEs have retired, so this does
not happen in normal operation.

A response sent after a reset for a request made before it is taken as an
unknown tag, or as the answer to a later request that holds the same tag,
so the sampler must be reset with the block.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Meeting
     - Outcome
   * - Register bank, reads and writes in one cycle
     - Writes win over reads. A bank promises a read (``rd_req`` with
       ``rd_gnt`` high) only while no accepted write waits for it. A read
       promised in cycle ``c`` is made in ``c + 1`` and returns the row with
       every write accepted before ``c`` and none accepted from ``c`` on,
       and a write accepted in ``c`` is made from ``c + 2`` on. A bank makes
       its writes in the order they were accepted. Among writes accepted in
       one cycle the FPU writeback goes first, then the integer writeback,
       the load-store unit, the message unit, and dispatch last. A losing
       request waits, and no write is lost.
   * - Two ports retiring instructions of one warp
     - The order across ports is free. Each instruction retires exactly
       once.
   * - Barrier
     - The waiting warps of a workgroup are released together when every
       warp of the workgroup has arrived or ended, and every warp of the
       workgroup has been dispatched. A drain of the context releases them
       at once.
   * - APB write during traffic
     - The write takes effect from the next cycle. A quota change does not
       affect workgroups already placed.
   * - Dispatch for a draining, halted or disabled context
     - Dropped, with a DROPPED completion beat and a ``C_DROPPED`` count.
   * - ``KILL`` or fault while a workgroup is half dispatched
     - Warps already accepted are launched and drained. The remaining warps
       are dropped.
   * - ``KILL`` and a fault of one context, fault in the setup cycle
     - The write is not refused. The fault starts the drain, the fault is
       recorded, and the warps end FAULTED.
   * - ``KILL`` and a fault of one context, fault in the access cycle
     - Both take effect. The fault is recorded, and the warps end KILLED.
   * - ``DISABLE`` and a header of the context decided on in the setup
       cycle
     - The write is refused with ``PSLVERR``, the context stays ENABLED, and
       the header is placed or dropped by the workgroup rules.
   * - ``DISABLE`` and a header of the context first decided on in the
       access cycle
     - The context becomes DISABLED, and the header is dropped with a
       DROPPED completion beat (see Control registers).
   * - ``DISABLE`` and a fault of one context, fault in the setup cycle
     - The write is refused with ``PSLVERR``. The fault is recorded and the
       context drains and then halts.
   * - ``DISABLE`` and a fault of one context, fault in the access cycle
     - The write is not refused, but the fault wins. The fault is recorded
       and the context drains and then halts.
   * - Warp completion and a dropped warp in one cycle
     - The freed warp's beat leaves first.
   * - SLM channels of one instruction on one bank at different words
     - Served in later cycles, in channel order. A load or store channel is
       served in the first cycle in which every lower channel still waiting
       on its bank is on its own word. A b64 access occupies two adjacent
       banks of one row. Atomic channels wait in the same way, and up to
       four words on different banks are worked on at once.
   * - SLM channels of one instruction on one word
     - Loads read it once. Stores are merged byte by byte, and where two
       channels write one byte the higher channel's byte is kept. Atomics
       are applied one channel per cycle (every three cycles for an FP32
       add) in channel order, and each channel returns the value it found,
       so it sees the result of the channel before it.
   * - SLM instructions of one or several contexts on one bank or word
     - Served in the order in which the SLM accepted them. Every access of
       an instruction takes effect before any access of the next one.
   * - SLM, global and message instructions of one warp
     - A warp's LD, ST, ATOM, SAMPLE and RTWRITE instructions reach the
       address check and the message unit in program order, and an
       instruction is passed on only after the check of every older memory
       instruction of the warp has passed, so an address fault stays
       precise. After that the SLM, the L1 and the two message streams
       proceed independently. A warp's SLM instructions take effect in
       program order, its global ones in program order under the rules
       above, and its messages leave each stream in program order. The
       order between the SLM, the L1 and the message streams is free. An
       SLM instruction or a message can take effect before an older global
       instruction of the warp whose check has passed, and after a younger
       one, and the same holds between SLM instructions and messages.
       FENCE waits until every memory operation of the warp has completed,
       so every access after it takes effect after every access before it.
       A later instruction that reads the destination of a load or a SAMPLE
       waits until that instruction has retired.
   * - SLM or message instruction and a global instruction that the L1
       cannot take
     - A global instruction waits at the head of its warp's instruction
       buffer while the path from the address check to the L1 is full, and
       holds no collector and no stage of the address check. Global
       instructions that have passed their check wait for the L1 in their
       own queue, in the order of their checks. SLM and message
       instructions of every context pass them, so the SLM and the
       sampler are never held up by an L1 whose miss entries are all in
       use. The context weights apply to every instruction of the
       load-store port by deficit round robin. While the miss entries are
       all in use, only the global instructions of a context that leads a
       busy context which lags are held back, and its SLM and message
       instructions still issue, so global instructions that wait on
       memory never slow the SLM or message instructions of another
       context.
   * - SLM instruction of a context that starts draining
     - The rule is the same for a ``KILL`` and a fault, and for every warp of
       the context, the faulting warp's instructions older than the fault
       included. A store or atomic that reached the load-store port before
       the drain makes every access. A store completes normally. A load
       that has not yet made its first access completes with one piece
       that has ``ERR`` set, code ``CEU_FAULT_KILL`` and every executing
       channel, and it makes no access. A load in progress finishes its
       accesses. Pieces of loads and atomics that return after the drain
       began write no register, and their instructions complete with
       ``ERR`` and ``CEU_FAULT_KILL``.
   * - SLM zeroing and instructions
     - Zeroing writes one 128-byte row of the window per cycle, from
       ``C_SLM_BASE`` up, and holds every SLM instruction of every context
       until it is done. The context being enabled has no instruction in
       flight, because dispatch drops its headers until it reads ENABLED.
   * - Accesses of one channel on the same bytes, global or SLM
     - Every aligned access of one channel (1, 2, 4 or 8 bytes, b64
       included) is single-copy atomic. A load that returns a byte of a
       store or atomic returns, in every other byte it reads that this write
       covered, the same write's value or a later one's.
   * - Load and an open store or atomic on one L1 line (same context)
     - The load waits until the write has its final response (the write
       response of a store, or the end of the atomic), then reads the line
       with the write in it. A write is open from the cycle the L1 accepts
       it, so a load of the same warp issued after the write always sees
       it, and one issued before it never does.
   * - Two stores or atomics on one line, any warps
     - They reach memory one at a time, in the order the L1 accepted them.
       Each starts only after the final response of the one before.
   * - Store or atomic to a line whose fill has waiting loads
     - The write is held until that fill has returned. The waiting loads
       get the line as it was before the write.
   * - Store or atomic to a line whose fill has no waiting loads (the
       unrequested line of a region read)
     - The write is sent at once. The fill is not installed, and the line
       is read again by the next load that misses on it.
   * - Two loads of one line while its fill is outstanding
     - Both are served by the same fill, and only one read is made. A load
       of the other line of the region adds a read of that line to the
       same miss entry.
   * - Fill into a set whose four ways hold valid lines
     - The L1 holds 32 KiB in 128 sets of four 64-byte lines, and address
       bits 12:6 select the set. A fill takes an invalid way of the set if
       there is one, and otherwise the way that pseudo-LRU replacement
       picks. That way is never the one hit or filled last in the set,
       unless a fill into the set was made in the cycle of that hit.
   * - Load of a line whose outstanding fill was overtaken by a write or an
       invalidation
     - The load waits until that fill has returned, then misses and reads
       the line again.
   * - Invalidation of a context and a fill of that context in one cycle
     - The invalidation wins and the line ends invalid. Every fill of the
       context outstanding at the invalidation serves its waiting loads and
       is not installed.
   * - Invalidation and a request in the tag or lookup stage
     - The request is looked up again after the invalidation and misses on
       every line of the invalidated context.
   * - Atomic on a line held in the L1
     - The L1 copy is updated with the atomic's result when the exclusive
       write answers EXOKAY, unless the line was replaced or invalidated in
       the meantime.
   * - Another agent writes a line that the L1 holds
     - The L1 is not kept coherent with other agents. Loads of the context
       may return the old data until the context's lines are invalidated by
       the ``INVAL`` command or by the next ENABLE.
   * - Loads, stores or atomics of different contexts on one address
     - They do not meet. Lines, miss entries and open writes are kept per
       context.
   * - Kill or fault of a context with L1 work outstanding
     - The rule is the same for a ``KILL`` and a fault, and for every warp of
       the context, the faulting warp's instructions older than the fault
       included. Every store and global atomic that reached the load-store
       port before the drain takes effect in memory, under the ordering
       rules above. A store is written and completes with its write
       response. An atomic makes its exclusive read and write, with its
       retries and its error outcomes, and then completes with ``ERR`` and
       ``CEU_FAULT_KILL`` and writes no register. A load that has not been
       sent can be dropped, and a load that returns completes with ``ERR``
       and ``CEU_FAULT_KILL``. ``ctx_busy`` stays high until every one of
       them has sent its piece, so kill-done waits for the write responses
       of the stores and the ends of the atomics.
   * - Pieces of one instruction
     - The pieces of the lines of one instruction reach the return unit in
       any order, each exactly once.
   * - Register bank, a sampler response write and other writes
     - The FPU, integer and load-store writebacks go ahead of the message
       unit's write, and the message unit goes ahead of dispatch. The
       write waits, and the unit takes no response beat meanwhile.
   * - Two outstanding SAMPLEs, of one warp or of different warps
     - Their responses may return in any order. Each is written only to the
       slot and registers of the request that its tag names.
   * - SAMPLE followed by an instruction that reads or writes
       ``dst`` to ``dst+3``, or RTWRITE of registers that a SAMPLE writes
     - The scoreboard holds the later instruction until the SAMPLE has
       retired.
   * - SAMPLE and RTWRITE of one warp
     - The order between the two streams is free.
   * - ``KILL`` or a fault while SAMPLEs or RTWRITEs of the context are
       outstanding
     - An RTWRITE granted before the context stopped issuing is sent on
       ``m_rt_*`` and completes, like any instruction older than a precise
       fault. Unsent SAMPLE requests are dropped, sent ones are answered and
       their responses discarded. The drain and kill-done wait for the last
       response and until every RTWRITE of the context has been sent.
