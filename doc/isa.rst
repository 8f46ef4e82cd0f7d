Instruction set
===============

Every Canterbury-EU instruction is 128 bits wide and is stored little-endian
at a 16-byte aligned byte address. A warp of 16 channels executes each
instruction for the channels of its execution mask. Each channel has 256
32-bit registers (``r0`` to ``r255``, as allocated to the warp), and each warp
has four 16-bit predicate registers (``p0`` to ``p3``) that hold one bit per
channel.

Encoding
--------

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - opcode
     - Operation. Bits 7:5 give the class: 0 FPU, 1 integer and SFU,
       2 memory, 3 control, 4 message (G variant only).
   * - 15:8
     - dst
     - Destination register.
   * - 23:16
     - src0
     - First source register.
   * - 31:24
     - src1
     - Second source register, unused when ``imm_en`` is set.
   * - 39:32
     - src2
     - Third source register.
   * - 41:40
     - gpred
     - Guard predicate register.
   * - 42
     - gen
     - Guard enable.
   * - 43
     - gneg
     - Guard negate.
   * - 45:44
     - preg
     - Predicate operand: destination of FCMP and ICMP, source of SEL.
   * - 46
     - pneg
     - Negate the predicate operand when it is read (SEL).
   * - 47
     - imm_en
     - Replace src1 by ``imm`` in every channel. The ``neg`` and ``abs``
       bits of source 1 then apply to ``imm``.
   * - 50:48
     - neg
     - Negate source 0, 1 or 2 (bit 48 is source 0). Floating-point
       operations only, ignored elsewhere. Ignored on the integer source of
       I2F and U2F.
   * - 53:51
     - abs
     - Absolute value of source 0, 1 or 2. Applied before ``neg``.
       Floating-point operations only, ignored elsewhere. Ignored on the
       integer source of I2F and U2F.
   * - 55:54
     - reserved
     - Must be zero.
   * - 58:56
     - size
     - Memory access size: 0 u8, 1 s8, 2 u16, 3 s16, 4 b32, 5 b64.
   * - 59
     - space
     - Memory space: 0 global, 1 shared local memory (SLM).
   * - 63:60
     - func
     - Sub-operation: compare condition, atomic operation, S2R selector,
       signedness or conversion half.
   * - 95:64
     - imm
     - Immediate operand or memory offset.
   * - 127:96
     - target
     - Byte address of the jump target of a control instruction.

Execution mask
--------------

The execution mask of an instruction is the warp's active mask, ANDed with
the guard when ``gen`` is set::

   exec = active & (gen ? (p[gpred] ^ {16{gneg}}) : 16'hFFFF)

A channel outside the execution mask is not changed by the instruction: its
destination register, predicate bits and memory stay as they were. An
instruction whose execution mask is empty reads no register, writes nothing,
and retires without using a pipe cycle. It still waits for its own register
and predicate hazards, so it keeps the scoreboard order.

Register pairs
--------------

FP64 values and 64-bit memory data use an even-aligned register pair. The
pair ``r2n`` holds bits 31:0 and ``r2n+1`` holds bits 63:32. An odd register
number in a pair operand is an illegal encoding.

Floating-point rules
--------------------

Every FP32, FP16 and FP64 operation rounds to nearest even and takes and
produces subnormal numbers (no flush to zero). FFMA, HFMA2 and DFMA round
once. A NaN result is always the canonical quiet NaN: ``0x7FC00000`` (FP32),
``0x7E00`` (FP16) and ``0x7FF8000000000000`` (FP64). No exception flags are
kept. When ``imm_en`` is set on an FP32 operation, ``imm`` holds the FP32 bit
pattern. The ``abs`` and ``neg`` modifiers change only the sign bit, also of a
NaN, and apply to both halves of an FP16x2 operand.

FMIN and FMAX return the other operand when exactly one operand is a NaN,
and the canonical NaN when both are. They order -0.0 below +0.0.

FCMP compares two FP32 values. A compare with a NaN operand is false for
every condition except NE, which is true.

FPU instructions
----------------

.. list-table::
   :header-rows: 1
   :widths: 10 10 18 62

   * - Opcode
     - Name
     - Reads
     - Result per channel
   * - 0x00
     - FADD
     - src0, src1
     - ``dst = src0 + src1``
   * - 0x01
     - FMUL
     - src0, src1
     - ``dst = src0 * src1``
   * - 0x02
     - FFMA
     - src0, src1, src2
     - ``dst = src0 * src1 + src2``, rounded once
   * - 0x03
     - FMIN
     - src0, src1
     - minimum
   * - 0x04
     - FMAX
     - src0, src1
     - maximum
   * - 0x05
     - FCMP
     - src0, src1
     - ``p[preg] = cond(src0, src1)`` with ``func`` as the condition
   * - 0x08
     - HADD2
     - src0, src1
     - two FP16 sums, low half and high half separately
   * - 0x09
     - HMUL2
     - src0, src1
     - two FP16 products
   * - 0x0A
     - HFMA2
     - src0, src1, src2
     - two FP16 fused multiply-adds
   * - 0x0B
     - HMIN2
     - src0, src1
     - two FP16 minimums, FMIN rules
   * - 0x0C
     - HMAX2
     - src0, src1
     - two FP16 maximums, FMAX rules
   * - 0x10
     - I2F
     - src0
     - signed 32-bit integer to FP32
   * - 0x11
     - U2F
     - src0
     - unsigned 32-bit integer to FP32
   * - 0x12
     - F2I
     - src0
     - FP32 to signed 32-bit integer, rounded to nearest even, saturated to
       the integer range; NaN gives 0
   * - 0x13
     - F2U
     - src0
     - FP32 to unsigned 32-bit integer, rounded to nearest even, saturated
       (negative values give 0); NaN gives 0
   * - 0x14
     - F2H2
     - src0, src1
     - ``dst[15:0] = fp16(src0)``, ``dst[31:16] = fp16(src1)``
   * - 0x15
     - H2F
     - src0
     - FP16 to FP32, exact; ``func[0]`` selects the high half of src0
   * - 0x18
     - DFMA
     - src0, src1, src2 (pairs)
     - FP64 ``dst = src0 * src1 + src2`` (C variant)
   * - 0x19
     - DADD
     - src0, src1 (pairs)
     - FP64 sum (C variant)
   * - 0x1A
     - DMUL
     - src0, src1 (pairs)
     - FP64 product (C variant)
   * - 0x1C
     - F2D
     - src0
     - FP32 to FP64 into the pair ``dst`` (C variant)
   * - 0x1D
     - D2F
     - src0 (pair)
     - FP64 to FP32 (C variant)

The compare conditions in ``func[2:0]`` are 0 EQ, 1 NE, 2 LT, 3 LE, 4 GT and
5 GE. FP64 operations take no immediate.

Integer instructions
--------------------

Integer operations work on 32-bit two's complement values and wrap on
overflow. ``func[3]`` set selects the unsigned form where the table says so.

.. list-table::
   :header-rows: 1
   :widths: 10 10 18 62

   * - Opcode
     - Name
     - Reads
     - Result per channel
   * - 0x20
     - IADD
     - src0, src1
     - ``src0 + src1``
   * - 0x21
     - ISUB
     - src0, src1
     - ``src0 - src1``
   * - 0x22
     - IMUL
     - src0, src1
     - low 32 bits of the product
   * - 0x23
     - IMULHI
     - src0, src1
     - high 32 bits of the 64-bit product, signed or unsigned (``func[3]``)
   * - 0x24
     - IMAD
     - src0, src1, src2
     - low 32 bits of ``src0 * src1 + src2``
   * - 0x25
     - AND
     - src0, src1
     - bitwise and
   * - 0x26
     - OR
     - src0, src1
     - bitwise or
   * - 0x27
     - XOR
     - src0, src1
     - bitwise exclusive or
   * - 0x28
     - SHL
     - src0, src1
     - ``src0 << src1[4:0]``
   * - 0x29
     - SHR
     - src0, src1
     - logical right shift by ``src1[4:0]``
   * - 0x2A
     - SAR
     - src0, src1
     - arithmetic right shift by ``src1[4:0]``
   * - 0x2B
     - IMIN
     - src0, src1
     - minimum, signed or unsigned (``func[3]``)
   * - 0x2C
     - IMAX
     - src0, src1
     - maximum, signed or unsigned (``func[3]``)
   * - 0x2D
     - ICMP
     - src0, src1
     - ``p[preg] = cond(src0, src1)``, condition in ``func[2:0]``, unsigned
       when ``func[3]`` is set
   * - 0x2E
     - SEL
     - src0, src1, predicate
     - ``(p[preg] ^ pneg) ? src0 : src1``
   * - 0x2F
     - MOV
     - src0 or imm
     - ``imm_en ? imm : src0``
   * - 0x30
     - S2R
     - none
     - ``func`` 0: channel number (0 to 15), 1: warp slot, 2: context ID

SFU instructions
----------------

The special-function unit has one lane and runs on the integer port. Its
operations read ``src0`` as FP32 and write FP32, and ignore the ``abs`` and
``neg`` modifiers. Subnormal inputs are taken as
zero of the same sign, and results below the smallest normal number are
flushed to zero of the same sign. Errors are measured against the exact
result rounded to FP32 and are stated in units in the last place (ulp) of that
result, or as an absolute error.

.. list-table::
   :header-rows: 1
   :widths: 10 10 40 40

   * - Opcode
     - Name
     - Error bound
     - Special inputs
   * - 0x38
     - RCP
     - 1 ulp
     - ±0 gives ±inf, ±inf gives ±0, NaN gives NaN
   * - 0x39
     - RSQ
     - 2 ulp
     - +0 gives +inf, -0 gives -inf, negative gives NaN, +inf gives +0
   * - 0x3A
     - LG2
     - absolute 2^-21 for x in [0.5, 2], otherwise 2 ulp
     - ±0 gives -inf, negative gives NaN, +inf gives +inf
   * - 0x3B
     - EX2
     - 2 ulp
     - results below 2^-126 give +0, x >= 128 gives +inf, -inf gives +0
   * - 0x3C
     - SIN
     - absolute 2^-20 for abs(x) <= pi, absolute 2^-14 for abs(x) <= 1024
     - ±inf and NaN give NaN; larger inputs give a value in [-1, 1]
   * - 0x3D
     - COS
     - as SIN
     - as SIN

Memory instructions
-------------------

The address of channel ``c`` is ``src0[c] + imm`` (32-bit, wrapping), so
``imm`` is always the offset and ``imm_en`` is not used. For SLM the address
is an offset into the context's SLM window. An address that is not a multiple
of the access size (1, 2, 4 or 8 bytes) is misaligned. The address check
covers the channels of the execution mask only, and a failing instruction
faults precisely, as the interface specification describes under "Memory
address faults".

.. list-table::
   :header-rows: 1
   :widths: 10 10 18 62

   * - Opcode
     - Name
     - Reads
     - Effect per channel
   * - 0x40
     - LD
     - src0
     - ``dst = mem[addr]``, zero- or sign-extended by ``size``; b64 loads
       the pair ``dst``
   * - 0x41
     - ST
     - src0, src1
     - ``mem[addr] = src1`` truncated to ``size`` (u8 and s8 store a byte,
       u16 and s16 two bytes); b64 stores the pair ``src1``
   * - 0x42
     - ATOM
     - src0, src1, src2
     - ``dst = mem[addr]``, then ``mem[addr] = op(mem[addr], src1, src2)``,
       32-bit only

The atomic operation is ``func``: 0 ADD, 1 MIN (signed), 2 MAX (signed),
3 MINU, 4 MAXU, 5 AND, 6 OR, 7 XOR, 8 XCHG (``src1``), 9 CAS (store ``src2``
when the old value equals ``src1``), 10 FADD, 11 FMIN, 12 FMAX (FP32 rules
as above). Channels of one ATOM on the same address are applied in channel
order, and each returns the value it found.

Control instructions
--------------------

Control instructions act on the warp as a whole. Each warp has a mask stack
of 16 frames. An IF frame holds an entry mask and an else mask. A LOOP frame
holds an entry mask and a continue mask. The condition of IF, BREAK,
CONTINUE and EXIT is the execution mask (the guard), so that ``exec`` below is
the set of channels for which the condition holds. Every other control
instruction must have ``gen`` clear. The next PC is ``pc + 16`` unless a jump
is stated.

.. list-table::
   :header-rows: 1
   :widths: 10 10 80

   * - Opcode
     - Name
     - Effect
   * - 0x60
     - IF
     - Push an IF frame {entry = active, else = active & ~exec}. Set
       ``active = exec``. When it is empty, jump to ``target`` (the ELSE or
       ENDIF of this IF).
   * - 0x61
     - ELSE
     - The top frame must be an IF frame not yet in its else part. Set
       ``active`` to its else mask and mark the frame. When it is empty, jump
       to ``target`` (the ENDIF).
   * - 0x62
     - ENDIF
     - The top frame must be an IF frame. Pop it and set ``active`` to its
       entry mask.
   * - 0x63
     - LOOP
     - When ``active`` is empty, jump to ``target`` (the instruction after the
       ENDLOOP) and push nothing. Otherwise push a LOOP frame {entry =
       active, continue = 0}.
   * - 0x64
     - BREAK
     - Remove ``exec`` from ``active`` and from both masks of every frame above
       the innermost LOOP frame. When ``active`` is empty, jump to ``target``
       (the next ELSE, ENDIF or ENDLOOP at the same nesting level).
   * - 0x65
     - CONTINUE
     - As BREAK, and add ``exec`` to the continue mask of the innermost LOOP
       frame.
   * - 0x66
     - ENDLOOP
     - The top frame must be a LOOP frame. Set ``active |= continue`` and
       clear the continue mask. When ``active`` is not empty, jump to
       ``target`` (the first instruction of the loop body). Otherwise pop
       the frame and set ``active`` to its entry mask.
   * - 0x67
     - JMP
     - Jump to ``target``. The masks do not change.
   * - 0x68
     - EXIT
     - Remove ``exec`` from ``active`` and from every mask of every frame.
       When no channel remains in ``active`` or in any frame, the warp ends.
       Otherwise, when ``active`` is empty, jump to ``target``.
   * - 0x69
     - BAR
     - Wait until every warp of the workgroup has reached a BAR or ended.
       BAR does not order memory. A warp that shares data through memory
       with the other warps of its workgroup executes FENCE before BAR.
   * - 0x6A
     - FENCE
     - Wait until every memory operation of the warp has completed.
   * - 0x6B
     - NOP
     - No effect.

A push onto a stack that holds 16 frames faults with a stack overflow. ELSE,
ENDIF or ENDLOOP on an empty stack faults with a stack underflow. ELSE or
ENDIF whose top frame is a LOOP frame, a second ELSE on one frame, ENDLOOP
whose top frame is an IF frame, and BREAK or CONTINUE with no LOOP frame on
the stack fault with a frame mismatch. Each of these faults is precise: the
faulting instruction changes nothing.

A warp starts at the kernel PC of its dispatch packet, with the packet's
channel mask as its active mask, an empty stack and every predicate bit
clear.

Message instructions (G variant)
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 10 10 80

   * - Opcode
     - Name
     - Effect
   * - 0x80
     - SAMPLE
     - Send the coordinates ``src0`` and ``src1`` of the executing channels
       to the sampler with the sampler state index ``imm``, and write the
       four returned components to ``dst`` to ``dst+3``.
   * - 0x81
     - RTWRITE
     - Send the four registers ``src0`` to ``src0+3`` of the executing
       channels to render target ``imm``.

The ``dst`` of SAMPLE and the ``src0`` of RTWRITE are quad operands: four
registers starting at a multiple of 4. The ``src0`` and ``src1`` of SAMPLE
are single registers. ``imm`` is an index here, not an operand, so
``imm_en`` is not used.

Illegal encodings
-----------------

An instruction faults as illegal, precisely, when any of these holds:

* the opcode is not listed above;
* the reserved bits 55:54 are not zero;
* an FP64 opcode is used on the G variant, or a message opcode on the C
  variant;
* a pair operand names an odd register, or an FP64 operation sets
  ``imm_en``;
* a quad operand names a register that is not a multiple of 4;
* LD or ST has a ``size`` above 5, or ATOM has a ``size`` other than b32 or a
  ``func`` above 12;
* a memory or message instruction sets ``imm_en``;
* FCMP or ICMP has ``func[2:0]`` above 5, S2R has ``func`` above 2;
* a control instruction other than IF, BREAK, CONTINUE and EXIT sets
  ``gen``.

Register bounds
---------------

A warp owns ``8 * blocks`` registers, where ``blocks`` comes from its dispatch
header. Every register that an instruction reads or writes, including every
register of a pair or quad, must be below that count. Otherwise the
instruction faults precisely with a register-bounds fault and has no effect.
The check is made at issue, also for an instruction whose execution mask is
empty.
