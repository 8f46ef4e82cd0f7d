// Canterbury-EU shared definitions

`ifndef CEU_DEFS_VH
`define CEU_DEFS_VH

// Machine sizes
`define CEU_CHANNELS        16
`define CEU_LANES           4
`define CEU_QUADS           4
`define CEU_WARPS           16
`define CEU_SLOT_W          4
`define CEU_CONTEXTS        4
`define CEU_CTX_W           2
`define CEU_PC_W            32
`define CEU_REG_W           8
`define CEU_INSTR_W         128
`define CEU_DATA_W          32
`define CEU_VEC_W           512
`define CEU_QUAD_W          128

// Register file
`define CEU_BANKS           4
`define CEU_BANK_ROWS       512
`define CEU_ROW_W           9
`define CEU_BLOCKS          256
`define CEU_BLOCK_W         8
`define CEU_BLOCK_REGS      8
`define CEU_MAP_ENTRIES     32
`define CEU_NBLK_W          6
`define CEU_MAP_W           (`CEU_WARPS * `CEU_MAP_ENTRIES * `CEU_BLOCK_W)

// Per-warp structures
`define CEU_IBUF_DEPTH      2
`define CEU_SB_ENTRIES      8
`define CEU_SB_ID_W         3
`define CEU_STACK_DEPTH     16
`define CEU_PREDS           4
`define CEU_SEQ_W           8

// Issue ports
`define CEU_PORTS           4
`define CEU_PORT_W          2
`define CEU_PORT_FPU        2'd0
`define CEU_PORT_INT        2'd1
`define CEU_PORT_LSU        2'd2
`define CEU_PORT_CTRL       2'd3
`define CEU_ALU_COLLECTORS  4
`define CEU_LSU_COLLECTORS  3
`define CEU_WQ_DEPTH        8
`define CEU_WQ_ID_W         3

// Compaction modes
`define CEU_MODE_OFF        2'd0
`define CEU_MODE_BCC        2'd1
`define CEU_MODE_SCC        2'd2

// Variants
`define CEU_VARIANT_G       1'b0
`define CEU_VARIANT_C       1'b1

// ---------------------------------------------------------------------------
// Instruction fields
// ---------------------------------------------------------------------------
`define CEU_I_OP            7:0
`define CEU_I_DST           15:8
`define CEU_I_SRC0          23:16
`define CEU_I_SRC1          31:24
`define CEU_I_SRC2          39:32
`define CEU_I_GPRED         41:40
`define CEU_I_GEN           42
`define CEU_I_GNEG          43
`define CEU_I_PREG          45:44
`define CEU_I_PNEG          46
`define CEU_I_IMMEN         47
`define CEU_I_NEG           50:48
`define CEU_I_ABS           53:51
`define CEU_I_RSVD0         55:54
`define CEU_I_SIZE          58:56
`define CEU_I_SPACE         59
`define CEU_I_FUNC          63:60
`define CEU_I_IMM           95:64
`define CEU_I_TARGET        127:96

// Opcode classes, from opcode[7:5]
`define CEU_CLASS_FPU       3'd0
`define CEU_CLASS_INT       3'd1
`define CEU_CLASS_LSU       3'd2
`define CEU_CLASS_CTRL      3'd3
`define CEU_CLASS_MSG       3'd4

// FPU opcodes
`define CEU_OP_FADD         8'h00
`define CEU_OP_FMUL         8'h01
`define CEU_OP_FFMA         8'h02
`define CEU_OP_FMIN         8'h03
`define CEU_OP_FMAX         8'h04
`define CEU_OP_FCMP         8'h05
`define CEU_OP_HADD2        8'h08
`define CEU_OP_HMUL2        8'h09
`define CEU_OP_HFMA2        8'h0A
`define CEU_OP_HMIN2        8'h0B
`define CEU_OP_HMAX2        8'h0C
`define CEU_OP_I2F          8'h10
`define CEU_OP_U2F          8'h11
`define CEU_OP_F2I          8'h12
`define CEU_OP_F2U          8'h13
`define CEU_OP_F2H2         8'h14
`define CEU_OP_H2F          8'h15
`define CEU_OP_DFMA         8'h18
`define CEU_OP_DADD         8'h19
`define CEU_OP_DMUL         8'h1A
`define CEU_OP_F2D          8'h1C
`define CEU_OP_D2F          8'h1D

// Integer opcodes
`define CEU_OP_IADD         8'h20
`define CEU_OP_ISUB         8'h21
`define CEU_OP_IMUL         8'h22
`define CEU_OP_IMULHI       8'h23
`define CEU_OP_IMAD         8'h24
`define CEU_OP_AND          8'h25
`define CEU_OP_OR           8'h26
`define CEU_OP_XOR          8'h27
`define CEU_OP_SHL          8'h28
`define CEU_OP_SHR          8'h29
`define CEU_OP_SAR          8'h2A
`define CEU_OP_IMIN         8'h2B
`define CEU_OP_IMAX         8'h2C
`define CEU_OP_ICMP         8'h2D
`define CEU_OP_SEL          8'h2E
`define CEU_OP_MOV          8'h2F
`define CEU_OP_S2R          8'h30

// SFU opcodes, issued on the integer port
`define CEU_OP_RCP          8'h38
`define CEU_OP_RSQ          8'h39
`define CEU_OP_LG2          8'h3A
`define CEU_OP_EX2          8'h3B
`define CEU_OP_SIN          8'h3C
`define CEU_OP_COS          8'h3D

// Memory opcodes
`define CEU_OP_LD           8'h40
`define CEU_OP_ST           8'h41
`define CEU_OP_ATOM         8'h42

// Control opcodes
`define CEU_OP_IF           8'h60
`define CEU_OP_ELSE         8'h61
`define CEU_OP_ENDIF        8'h62
`define CEU_OP_LOOP         8'h63
`define CEU_OP_BREAK        8'h64
`define CEU_OP_CONT         8'h65
`define CEU_OP_ENDLOOP      8'h66
`define CEU_OP_JMP          8'h67
`define CEU_OP_EXIT         8'h68
`define CEU_OP_BAR          8'h69
`define CEU_OP_FENCE        8'h6A
`define CEU_OP_NOP          8'h6B

// Message opcodes (G variant)
`define CEU_OP_SAMPLE       8'h80
`define CEU_OP_RTWRITE      8'h81

// Compare conditions (func field of FCMP and ICMP)
`define CEU_CMP_EQ          3'd0
`define CEU_CMP_NE          3'd1
`define CEU_CMP_LT          3'd2
`define CEU_CMP_LE          3'd3
`define CEU_CMP_GT          3'd4
`define CEU_CMP_GE          3'd5
// func[3] selects an unsigned compare, minimum or maximum, or an unsigned high multiply
`define CEU_FUNC_UNSIGNED   3

// S2R selectors (func field)
`define CEU_S2R_CHANNEL     4'd0
`define CEU_S2R_SLOT        4'd1
`define CEU_S2R_CONTEXT     4'd2

// Memory sizes (size field)
`define CEU_SIZE_U8         3'd0
`define CEU_SIZE_S8         3'd1
`define CEU_SIZE_U16        3'd2
`define CEU_SIZE_S16        3'd3
`define CEU_SIZE_B32        3'd4
`define CEU_SIZE_B64        3'd5

// Atomic operations (func field of ATOM)
`define CEU_ATOM_ADD        4'd0
`define CEU_ATOM_MIN        4'd1
`define CEU_ATOM_MAX        4'd2
`define CEU_ATOM_MINU       4'd3
`define CEU_ATOM_MAXU       4'd4
`define CEU_ATOM_AND        4'd5
`define CEU_ATOM_OR         4'd6
`define CEU_ATOM_XOR        4'd7
`define CEU_ATOM_XCHG       4'd8
`define CEU_ATOM_CAS        4'd9
`define CEU_ATOM_FADD       4'd10
`define CEU_ATOM_FMIN       4'd11
`define CEU_ATOM_FMAX       4'd12

// ---------------------------------------------------------------------------
// Pipe feed and result buses (collector to pipe, pipe to writeback)
// ---------------------------------------------------------------------------
// Operation word carried with every compressed cycle
`define CEU_POP_W           24
`define CEU_POP_OP          7:0
`define CEU_POP_FUNC        11:8
`define CEU_POP_NEG         14:12
`define CEU_POP_ABS         17:15
`define CEU_POP_IMM         18
`define CEU_POP_RSVD        23:19

// Tag returned with every result: port-local result buffer, cycle index, last cycle
`define CEU_PTAG_W          9
`define CEU_PTAG_BUF        2:0
`define CEU_PTAG_CYCLE      6:3
`define CEU_PTAG_FIRST      7
`define CEU_PTAG_LAST       8

// Pipe latencies in cycles from feed to result
`define CEU_FPU_LAT         6
`define CEU_FP64_LAT        8
`define CEU_INT_LAT         4
`define CEU_SFU_LAT         13

// ---------------------------------------------------------------------------
// Decoded instruction summary kept beside each buffered instruction
// ---------------------------------------------------------------------------
`define CEU_INFO_W          20
`define CEU_INFO_PORT       1:0
`define CEU_INFO_SRC_RD     4:2
`define CEU_INFO_SRC_PAIR   7:5
`define CEU_INFO_DST_WR     8
`define CEU_INFO_DST_PAIR   9
`define CEU_INFO_PRED_RD    10
`define CEU_INFO_PRED_WR    11
`define CEU_INFO_MEM        12
`define CEU_INFO_ONE_LANE   13
`define CEU_INFO_QUARTER    14
`define CEU_INFO_ILLEGAL    15
`define CEU_INFO_FETCH_ERR  16
`define CEU_INFO_GUARD_RD   17
`define CEU_INFO_MSG        18
// SAMPLE writes dst to dst+3, RTWRITE reads src0 to src0+3
`define CEU_INFO_QUAD       19

// ---------------------------------------------------------------------------
// Issued instruction (issue stage to operand collector)
// ---------------------------------------------------------------------------
`define CEU_PHYS_W          11
`define CEU_ISS_W           320
`define CEU_ISS_INSTR      127:0
`define CEU_ISS_PC         159:128
`define CEU_ISS_INFO       179:160
`define CEU_ISS_SLOT       183:180
`define CEU_ISS_CTX        185:184
`define CEU_ISS_EXEC       201:186
`define CEU_ISS_PSEL       217:202
`define CEU_ISS_SB_ID      220:218
`define CEU_ISS_SEQ        228:221
`define CEU_ISS_MODE       230:229
// physical address {bank[1:0], row[8:0]} of each register; PB is the second register of a pair
`define CEU_ISS_SRC0_PA    241:231
`define CEU_ISS_SRC1_PA    252:242
`define CEU_ISS_SRC2_PA    263:253
`define CEU_ISS_DST_PA     274:264
`define CEU_ISS_SRC0_PB    285:275
`define CEU_ISS_SRC1_PB    296:286
`define CEU_ISS_SRC2_PB    307:297
`define CEU_ISS_DST_PB     318:308
`define CEU_ISS_RSVD       319:319

// ---------------------------------------------------------------------------
// Retire event (one per instruction, observed by the testbench)
// ---------------------------------------------------------------------------
`define CEU_RET_PORTS       10
`define CEU_RET_FPU_WB      0
`define CEU_RET_INT_WB      1
`define CEU_RET_LSU_WB      2
`define CEU_RET_CTRL        3
`define CEU_RET_FPU_ISS     4
`define CEU_RET_INT_ISS     5
`define CEU_RET_LSU_ISS     6
`define CEU_RET_DISPATCH    7
`define CEU_RET_LSU_AGU     8
`define CEU_RET_MSG         9

`define CEU_RET_W           1280
`define CEU_RET_SLOT        3:0
`define CEU_RET_CTX         5:4
`define CEU_RET_SEQ         13:6
`define CEU_RET_PC          45:14
`define CEU_RET_OP          53:46
`define CEU_RET_OP_LAUNCH   8'hFF
`define CEU_RET_EXEC        69:54
`define CEU_RET_DST         77:70
`define CEU_RET_DST_WR      78
`define CEU_RET_DST_PAIR    79
`define CEU_RET_WMASK       95:80
`define CEU_RET_PRED_WR     96
`define CEU_RET_PREG        98:97
`define CEU_RET_PMASK       114:99
`define CEU_RET_ACTIVE      130:115
`define CEU_RET_NEXT_PC     162:131
`define CEU_RET_FAULT       163
`define CEU_RET_CODE        171:164
`define CEU_RET_DEPTH       176:172
// A register write made for the instruction before it retires
`define CEU_RET_PART        177
// Issue-slot cycles of an instruction that retires at issue, as its schedule counts them
`define CEU_RET_CHARGE      182:178
// Launch events: a warp placed from a save image, and the warp's dispatch tag
`define CEU_RET_RESTORE     183
`define CEU_RET_TAG         199:184
`define CEU_RET_RSVD        255:200
`define CEU_RET_DATA        767:256
`define CEU_RET_DATA_HI     1279:768

// Scoreboard release inputs
`define CEU_RELS            8
`define CEU_REL_FPU_WB      0
`define CEU_REL_INT_WB      1
`define CEU_REL_LSU_WB      2
`define CEU_REL_FPU_ISS     3
`define CEU_REL_INT_ISS     4
`define CEU_REL_LSU_ISS     5
`define CEU_REL_LSU_AGU     6
`define CEU_REL_MSG         7

// Source-done inputs: the instruction has latched its sources
`define CEU_SDS             7
`define CEU_SD_FPU_COLL     0
`define CEU_SD_INT_COLL     1
`define CEU_SD_LSU_COLL     2
`define CEU_SD_FPU_ISS      3
`define CEU_SD_INT_ISS      4
`define CEU_SD_LSU_ISS      5
`define CEU_SD_MSG          6

// Register file writers, lowest index first on a bank
`define CEU_RF_WRITERS      8
`define CEU_RFW_FPU         0
`define CEU_RFW_INT         1
`define CEU_RFW_LSU         2
`define CEU_RFW_MSG         3
// Dispatch has one writer per bank, writer CEU_RFW_DISPATCH + b on bank b
`define CEU_RFW_DISPATCH    4
`define CEU_RFW_DISP_PORTS  4

// Predicate writers (compares)
`define CEU_PW_PORTS        2
`define CEU_PW_FPU          0
`define CEU_PW_INT          1

// ---------------------------------------------------------------------------
// Fault codes
// ---------------------------------------------------------------------------
`define CEU_FAULT_W             8
`define CEU_FAULT_NONE          8'd0
`define CEU_FAULT_REG_BOUNDS    8'd1
`define CEU_FAULT_SLM_BOUNDS    8'd2
`define CEU_FAULT_STACK_OVER    8'd3
`define CEU_FAULT_STACK_UNDER   8'd4
`define CEU_FAULT_STACK_FRAME   8'd5
`define CEU_FAULT_ILLEGAL       8'd6
`define CEU_FAULT_MISALIGNED    8'd7
`define CEU_FAULT_FETCH         8'd8
`define CEU_FAULT_DATA          8'd9
`define CEU_FAULT_NO_EXCL       8'd10
`define CEU_FAULT_RETRY         8'd11
`define CEU_FAULT_QUOTA         8'd12
`define CEU_FAULT_KILL          8'd13
`define CEU_FAULT_MSG           8'd14
`define CEU_FAULT_SAVE          8'd15
`define CEU_FAULT_RESTORE       8'd16

// Fault report bus: {code, ctx, slot, pc, addr}
`define CEU_FREP_W          78
`define CEU_FREP_CODE       7:0
`define CEU_FREP_CTX        9:8
`define CEU_FREP_SLOT       13:10
`define CEU_FREP_PC         45:14
`define CEU_FREP_ADDR       77:46
`define CEU_FSRC            9
`define CEU_FSRC_DISPATCH   0
`define CEU_FSRC_SIMT       1
`define CEU_FSRC_FPU_ISS    2
`define CEU_FSRC_INT_ISS    3
`define CEU_FSRC_LSU_ISS    4
`define CEU_FSRC_LSU        5
`define CEU_FSRC_MSG        6
`define CEU_FSRC_LSU_AGU    7
`define CEU_FSRC_CTXSAVE    8

// ---------------------------------------------------------------------------
// Context states
// ---------------------------------------------------------------------------
`define CEU_CTX_DISABLED    2'd0
`define CEU_CTX_ENABLED     2'd1
`define CEU_CTX_DRAINING    2'd2
`define CEU_CTX_HALTED      2'd3

// Context state as software reads it. The execution units follow the run
// state above, in which PREEMPTING and RESUMING read ENABLED and PREEMPTED
// reads HALTED.
`define CEU_PST_W           3
`define CEU_PST_DISABLED    3'd0
`define CEU_PST_ENABLED     3'd1
`define CEU_PST_DRAINING    3'd2
`define CEU_PST_HALTED      3'd3
`define CEU_PST_PREEMPTING  3'd4
`define CEU_PST_PREEMPTED   3'd5
`define CEU_PST_RESUMING    3'd6

// ---------------------------------------------------------------------------
// Dispatch header beat and completion beat
// ---------------------------------------------------------------------------
`define CEU_DH_CTX          1:0
`define CEU_DH_FIRST        2
`define CEU_DH_RSVD0        7:3
`define CEU_DH_BLOCKS       13:8
`define CEU_DH_RSVD1        15:14
`define CEU_DH_WARPS        20:16
`define CEU_DH_RSVD2        23:21
`define CEU_DH_NPAYLOAD     31:24
`define CEU_DH_PC           63:32
`define CEU_DH_MASK         79:64
`define CEU_DH_TAG          95:80
`define CEU_DH_RSVD3        127:96

`define CEU_DONE_W          32
`define CEU_DONE_TAG        15:0
`define CEU_DONE_CTX        17:16
`define CEU_DONE_STATUS     19:18
`define CEU_DONE_SLOT       23:20
`define CEU_DONE_PREEMPTED  24
`define CEU_DONE_RSVD       31:25
`define CEU_DONE_OK         2'd0
`define CEU_DONE_FAULTED    2'd1
`define CEU_DONE_KILLED     2'd2
`define CEU_DONE_DROPPED    2'd3

// ---------------------------------------------------------------------------
// AXI
// ---------------------------------------------------------------------------
`define CEU_AXI_ADDR_W      32
`define CEU_IF_DATA_W       128
`define CEU_IF_ID_W         2
`define CEU_MEM_DATA_W      256
`define CEU_MEM_ID_W        4
`define CEU_AXI_USER_W      2
`define CEU_RESP_OKAY       2'b00
`define CEU_RESP_EXOKAY     2'b01
`define CEU_RESP_SLVERR     2'b10
`define CEU_RESP_DECERR     2'b11

// Message ports (G)
`define CEU_MSG_DATA_W      256

// ---------------------------------------------------------------------------
// Load-store unit
// ---------------------------------------------------------------------------
`define CEU_LINE_BYTES      64
`define CEU_LINE_W          512
`define CEU_LINE_ADDR_W     26
`define CEU_L1_WAYS         4
`define CEU_L1_SETS         128
`define CEU_MISS_ENTRIES    64
`define CEU_MISS_ID_W       6
`define CEU_WTAB_ENTRIES    32
`define CEU_ITAB_ENTRIES    128
`define CEU_ITAB_W          7
`define CEU_XSEQS           4
`define CEU_AXI_TAG_W       8

// Memory operation kinds
`define CEU_MOP_LD          2'd0
`define CEU_MOP_ST          2'd1
`define CEU_MOP_ATOM        2'd2

// Operand latches of a load-store collector unit, 512 bits each
`define CEU_LSRC_SRC0_LO    0
`define CEU_LSRC_SRC0_HI    1
`define CEU_LSRC_SRC1_LO    2
`define CEU_LSRC_SRC1_HI    3
`define CEU_LSRC_SRC2_LO    4
`define CEU_LSRC_SRC2_HI    5
`define CEU_LSRC_N          6

// Memory instruction after the address check (to the coalescer or SLM)
`define CEU_LI_W            1600
`define CEU_LI_ITAB         6:0
`define CEU_LI_CTX          8:7
`define CEU_LI_SLOT         12:9
`define CEU_LI_OP           14:13
`define CEU_LI_SIZE         17:15
`define CEU_LI_FUNC         21:18
`define CEU_LI_SPACE        22
`define CEU_LI_EXEC         38:23
`define CEU_LI_RSVD         63:39
`define CEU_LI_ADDR         575:64
`define CEU_LI_DATA0        1087:576
`define CEU_LI_DATA1        1599:1088

// Line request (coalescer to L1 pipeline)
`define CEU_LR_W            1280
`define CEU_LR_KIND         1:0
`define CEU_LR_CTX          3:2
`define CEU_LR_SLOT         7:4
`define CEU_LR_ITAB         14:8
`define CEU_LR_LINE         40:15
`define CEU_LR_MASK         56:41
`define CEU_LR_OFFS         152:57
`define CEU_LR_SIZE         155:153
`define CEU_LR_FUNC         159:156
`define CEU_LR_FULL         160
`define CEU_LR_LAST         161
`define CEU_LR_RSVD         191:162
`define CEU_LR_STRB         255:192
`define CEU_LR_DATA0        767:256
`define CEU_LR_DATA1        1279:768

// Completion piece (L1, SLM and drops to the return unit)
`define CEU_LP_W            1280
`define CEU_LP_ITAB         6:0
`define CEU_LP_MASK         22:7
`define CEU_LP_RAW          23
`define CEU_LP_ERR          24
`define CEU_LP_RSVD0        31:25
`define CEU_LP_CODE         39:32
`define CEU_LP_ADDR         71:40
`define CEU_LP_OFFS         167:72
`define CEU_LP_RSVD1        255:168
`define CEU_LP_DATA_LO      767:256
`define CEU_LP_DATA_HI      1279:768

// ---------------------------------------------------------------------------
// APB register map (byte offsets)
// ---------------------------------------------------------------------------
`define CEU_APB_ADDR_W      12
`define CEU_REG_ID          12'h000
`define CEU_REG_CAPS        12'h004
`define CEU_REG_MODE        12'h008
`define CEU_REG_RETRY       12'h00C
`define CEU_REG_IRQ_STATUS  12'h010
`define CEU_REG_IRQ_ENABLE  12'h014
`define CEU_REG_CTX_STATE   12'h018
`define CEU_REG_CYCLES      12'h020
`define CEU_REG_FPU_BUSY    12'h024
`define CEU_REG_INT_BUSY    12'h028
`define CEU_REG_ISSUED_FPU  12'h030
`define CEU_REG_ISSUED_INT  12'h034
`define CEU_REG_ISSUED_LSU  12'h038
`define CEU_REG_ISSUED_CTRL 12'h03C
`define CEU_REG_PERF_CLEAR  12'h040
`define CEU_REG_MSG_ERRORS  12'h044

// IRQ_STATUS bits beyond the per-context fault and kill-done bits
`define CEU_IRQ_MSG_ERROR   8
// Preempt-done of context c is bit CEU_IRQ_PREEMPT_DONE + c
`define CEU_IRQ_PREEMPT_DONE 9
`define CEU_IRQ_W           13

// Per-context block: 0x100 + 0x40 * context
`define CEU_REG_CTX_BASE    12'h100
`define CEU_REG_CTX_STRIDE  12'h040
`define CEU_REG_C_CTRL      6'h00
`define CEU_REG_C_QUOTA     6'h04
`define CEU_REG_C_WEIGHT    6'h08
`define CEU_REG_C_SLM_BASE  6'h0C
`define CEU_REG_C_SLM_LIMIT 6'h10
`define CEU_REG_C_FCAUSE    6'h14
`define CEU_REG_C_FPC       6'h18
`define CEU_REG_C_FADDR     6'h1C
`define CEU_REG_C_HEADROOM  6'h20
`define CEU_REG_C_DROPPED   6'h24
`define CEU_REG_C_ISSUED    6'h28
`define CEU_REG_C_RETIRED   6'h2C
`define CEU_REG_C_SAVE_BASE 6'h30
`define CEU_REG_C_SAVE_SIZE 6'h34

// Context control command bits
`define CEU_CCTRL_ENABLE    0
`define CEU_CCTRL_KILL      1
`define CEU_CCTRL_INVAL     2
`define CEU_CCTRL_DISABLE   3
`define CEU_CCTRL_PREEMPT   4
`define CEU_CCTRL_RESUME    5

// SLM
`define CEU_SLM_BYTES       65536
`define CEU_SLM_ADDR_W      16
`define CEU_SLM_BANKS       32
`define CEU_SLM_GRANULE     128

// ---------------------------------------------------------------------------
// Save image (lines of 64 bytes)
// ---------------------------------------------------------------------------
`define CEU_SAVE_FORMAT     32'h4345_5331
`define CEU_SAVE_BYTES_W    18
`define CEU_SAVE_MAX_LINES  2081

// Header line
`define CEU_SH_FORMAT       31:0
`define CEU_SH_CTX          39:32
`define CEU_SH_WGS          47:40
`define CEU_SH_WARPS        55:48
`define CEU_SH_RSVD0        63:56
`define CEU_SH_BLOCKS       79:64
`define CEU_SH_RSVD1        95:80
`define CEU_SH_BYTES        127:96
// Record k needs blocks DIR[8k+7:8k]
`define CEU_SH_DIR          255:128
// Bit k: record k opens a workgroup
`define CEU_SH_FIRST        271:256
`define CEU_SH_RSVD2        511:272

// First state line of a warp record
`define CEU_SS_PC           31:0
`define CEU_SS_ACTIVE       47:32
`define CEU_SS_TAG          63:48
// Predicate p at bits 16p+79:16p+64
`define CEU_SS_PREDS        127:64
`define CEU_SS_DEPTH        135:128
`define CEU_SS_BLOCKS       143:136
`define CEU_SS_WG_WARPS     151:144
`define CEU_SS_RSVD0        159:152
// Bit f: frame f is a loop frame; an IF frame has taken its ELSE
`define CEU_SS_LOOP         175:160
`define CEU_SS_ELSE         191:176
`define CEU_SS_RSVD1        511:192

// Second state line: the two masks of frame f at bits 16f+15:16f of each half
`define CEU_SS_ENTRY        255:0
`define CEU_SS_OTHER        511:256

`endif
