Compaction
==========

A warp has 16 channels and each ALU pipe has four lanes, so an instruction
passes through its pipe in up to four compressed cycles of four channels. The
compaction mode, set in the ``MODE`` register and captured for each
instruction when it issues, decides how the channels of the execution mask
are packed into those cycles. The method is the intra-warp compaction of
"SIMD Divergence Optimization through Intra-Warp Compaction", sections "Basic
Cycle Compression (BCC)", "Swizzled Cycle Compression (SCC)" and "Control
Algorithm for Swizzling".

Schedules
---------

For an execution mask ``M``, quad ``q`` holds channels ``4q`` to ``4q+3``, and
the rank of an enabled channel is the number of enabled channels below it.

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Mode
     - Compressed cycles
     - Lane ``l`` of cycle ``k`` takes
   * - OFF
     - 4
     - channel ``4k + l``
   * - BCC
     - the number of non-empty quads
     - channel ``4q + l`` of the ``k``-th non-empty quad ``q``
   * - SCC
     - ``max(1, ceil(popcount(M) / 4))``
     - the enabled channel of rank ``4k + l``

A lane whose channel is not in ``M`` is disabled for that cycle, performs no
operation and writes nothing. Under SCC every lane of every cycle but the last
is enabled, and the last cycle uses lanes 0 upwards.

The SCC hardware swizzles each quad once, rotating the quad's enabled channels
by the number of enabled channels in the quads below it, and then lets each
lane pick one quad per cycle. This gives exactly the rank rule. On writeback
each lane's result goes back to the channel it came from, so every enabled
channel's result lands once, in its own channel, and disabled channels keep
their old values.

Occupancy
---------

The occupancy of an instruction is the number of cycles in which its pipe
executes one of its compressed cycles.

.. list-table::
   :header-rows: 1
   :widths: 36 20 22 22

   * - Instruction
     - OFF
     - BCC
     - SCC
   * - FP32, FP16x2, conversion, integer
     - 4
     - non-empty quads
     - ``max(1, ceil(n / 4))``
   * - SFU (one lane)
     - 16
     - 4 per non-empty quad
     - ``n``
   * - FP64 (C variant, one FP64 datapath)
     - 16
     - 4 per non-empty quad
     - ``4 * ceil(n / 4)``

Here ``n`` is ``popcount(M)``. An instruction whose execution mask is empty is
the exception. It enables no lane, reads no register, writes nothing and never
enters the pipe, so its occupancy is 0 in every mode. It retires at issue once
its own hazards are clear. Under SCC and OFF it holds its port's issue slot
for one cycle, which is the ``max(1, ...)`` of the SCC count, and under BCC
it holds none. The issue stage reports this count in ``CEU_RET_CHARGE`` of
the instruction's retire event and passes it to the arbiter as its charge.
The arbiter charges every grant at least one cycle of deficit, also under
BCC, so that a context issuing only empty instructions cannot take a port
from the others.

Pipe busy
---------

A pipe is busy in a cycle in which it accepts a compressed cycle. The busy
fraction of a run is its busy cycles over its elapsed cycles, counted in
steady state. The ``FPU_BUSY`` and ``INT_BUSY`` counters count busy cycles and
``CYCLES`` counts elapsed cycles.
