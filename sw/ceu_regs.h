/* Canterbury-EU control registers */

#ifndef CEU_REGS_H
#define CEU_REGS_H

/* Identification */
#define CEU_ID_G                    0x43455547u
#define CEU_ID_C                    0x43455543u

/* Global registers */
#define CEU_REG_ID                  0x000u
#define CEU_REG_CAPS                0x004u
#define CEU_REG_MODE                0x008u
#define CEU_REG_RETRY               0x00Cu
#define CEU_REG_IRQ_STATUS          0x010u
#define CEU_REG_IRQ_ENABLE          0x014u
#define CEU_REG_CTX_STATE           0x018u
#define CEU_REG_CYCLES              0x020u
#define CEU_REG_FPU_BUSY            0x024u
#define CEU_REG_INT_BUSY            0x028u
#define CEU_REG_ISSUED_FPU          0x030u
#define CEU_REG_ISSUED_INT          0x034u
#define CEU_REG_ISSUED_LSU          0x038u
#define CEU_REG_ISSUED_CTRL         0x03Cu
#define CEU_REG_PERF_CLEAR          0x040u
#define CEU_REG_MSG_ERRORS          0x044u

/* Per-context registers */
#define CEU_CONTEXTS                4u
#define CEU_REG_CTX_BASE            0x100u
#define CEU_REG_CTX_STRIDE          0x040u
#define CEU_REG_CTX(ctx, reg)       (CEU_REG_CTX_BASE + CEU_REG_CTX_STRIDE * (ctx) + (reg))
#define CEU_REG_C_CTRL              0x00u
#define CEU_REG_C_QUOTA             0x04u
#define CEU_REG_C_WEIGHT            0x08u
#define CEU_REG_C_SLM_BASE          0x0Cu
#define CEU_REG_C_SLM_LIMIT         0x10u
#define CEU_REG_C_FCAUSE            0x14u
#define CEU_REG_C_FPC               0x18u
#define CEU_REG_C_FADDR             0x1Cu
#define CEU_REG_C_HEADROOM          0x20u
#define CEU_REG_C_DROPPED           0x24u
#define CEU_REG_C_ISSUED            0x28u
#define CEU_REG_C_RETIRED           0x2Cu
#define CEU_REG_C_SAVE_BASE         0x30u
#define CEU_REG_C_SAVE_SIZE         0x34u

/* CAPS */
#define CEU_CAPS_VARIANT_C          (1u << 0)
#define CEU_CAPS_WARPS_SHIFT        8u
#define CEU_CAPS_WARPS_MASK         (0xFFu << CEU_CAPS_WARPS_SHIFT)
#define CEU_CAPS_CONTEXTS_SHIFT     16u
#define CEU_CAPS_CONTEXTS_MASK      (0xFFu << CEU_CAPS_CONTEXTS_SHIFT)

/* MODE */
#define CEU_MODE_MASK               0x3u
#define CEU_MODE_OFF                0u
#define CEU_MODE_BCC                1u
#define CEU_MODE_SCC                2u

/* RETRY */
#define CEU_RETRY_MASK              0xFFu
#define CEU_RETRY_RESET             16u

/* IRQ_STATUS and IRQ_ENABLE */
#define CEU_IRQ_FAULT(ctx)          (1u << (ctx))
#define CEU_IRQ_KILL_DONE(ctx)      (1u << (4u + (ctx)))
#define CEU_IRQ_FAULT_MASK          0x0Fu
#define CEU_IRQ_KILL_DONE_MASK      0xF0u
#define CEU_IRQ_MSG_ERROR           (1u << 8)
#define CEU_IRQ_PREEMPT_DONE(ctx)   (1u << (9u + (ctx)))
#define CEU_IRQ_PREEMPT_DONE_MASK   0x1E00u
#define CEU_IRQ_MASK                0x1FFFu

/* CTX_STATE */
#define CEU_CTX_STATE_SHIFT(ctx)    (4u * (ctx))
#define CEU_CTX_STATE_MASK          0x7u
#define CEU_CTX_STATE_GET(val, ctx) (((val) >> CEU_CTX_STATE_SHIFT(ctx)) & CEU_CTX_STATE_MASK)

/* Context states */
#define CEU_CTX_DISABLED            0u
#define CEU_CTX_ENABLED             1u
#define CEU_CTX_DRAINING            2u
#define CEU_CTX_HALTED              3u
#define CEU_CTX_PREEMPTING          4u
#define CEU_CTX_PREEMPTED           5u
#define CEU_CTX_RESUMING            6u

/* C_CTRL commands (write) and status (read) */
#define CEU_CCTRL_ENABLE            (1u << 0)
#define CEU_CCTRL_KILL              (1u << 1)
#define CEU_CCTRL_INVAL             (1u << 2)
#define CEU_CCTRL_DISABLE           (1u << 3)
#define CEU_CCTRL_PREEMPT           (1u << 4)
#define CEU_CCTRL_RESUME            (1u << 5)
#define CEU_CCTRL_STATE_MASK        0x7u
#define CEU_CCTRL_BUSY              (1u << 4)

/* C_QUOTA and C_HEADROOM */
#define CEU_QUOTA_WARPS_SHIFT       0u
#define CEU_QUOTA_WARPS_MASK        (0x1Fu << CEU_QUOTA_WARPS_SHIFT)
#define CEU_QUOTA_BLOCKS_SHIFT      16u
#define CEU_QUOTA_BLOCKS_MASK       (0x1FFu << CEU_QUOTA_BLOCKS_SHIFT)
#define CEU_QUOTA_WARPS_MAX         16u
#define CEU_QUOTA_BLOCKS_MAX        256u
#define CEU_QUOTA(warps, blocks)    (((warps) << CEU_QUOTA_WARPS_SHIFT) | ((blocks) << CEU_QUOTA_BLOCKS_SHIFT))

/* C_WEIGHT */
#define CEU_WEIGHT_MASK             0xFFu

/* C_SLM_BASE and C_SLM_LIMIT */
#define CEU_SLM_BYTES               65536u
#define CEU_SLM_GRANULE             128u
#define CEU_SLM_ADDR_MASK           0x1FFFFu

/* C_SAVE_BASE and C_SAVE_SIZE */
#define CEU_SAVE_BASE_ALIGN         64u
#define CEU_SAVE_SIZE_MASK          0x3FFFFu

/* C_FCAUSE */
#define CEU_FCAUSE_VALID            (1u << 31)
#define CEU_FCAUSE_CODE_SHIFT       0u
#define CEU_FCAUSE_CODE_MASK        (0xFFu << CEU_FCAUSE_CODE_SHIFT)
#define CEU_FCAUSE_SLOT_SHIFT       8u
#define CEU_FCAUSE_SLOT_MASK        (0xFu << CEU_FCAUSE_SLOT_SHIFT)

/* Fault codes */
#define CEU_FAULT_NONE              0u
#define CEU_FAULT_REG_BOUNDS        1u
#define CEU_FAULT_SLM_BOUNDS        2u
#define CEU_FAULT_STACK_OVER        3u
#define CEU_FAULT_STACK_UNDER       4u
#define CEU_FAULT_STACK_FRAME       5u
#define CEU_FAULT_ILLEGAL           6u
#define CEU_FAULT_MISALIGNED        7u
#define CEU_FAULT_FETCH             8u
#define CEU_FAULT_DATA              9u
#define CEU_FAULT_NO_EXCL           10u
#define CEU_FAULT_RETRY             11u
#define CEU_FAULT_QUOTA             12u
#define CEU_FAULT_KILL              13u
#define CEU_FAULT_MSG               14u
#define CEU_FAULT_SAVE              15u
#define CEU_FAULT_RESTORE           16u

/* Message fault address */
#define CEU_MSG_FADDR_TAG_MASK      0xFFu
#define CEU_MSG_FADDR_CAUSE_SHIFT   8u
#define CEU_MSG_FADDR_CAUSE_MASK    (0x3u << CEU_MSG_FADDR_CAUSE_SHIFT)
#define CEU_MSG_CAUSE_ERR           1u
#define CEU_MSG_CAUSE_SHORT         2u
#define CEU_MSG_CAUSE_LONG          3u
#define CEU_MSG_FADDR_STATUS_SHIFT  16u
#define CEU_MSG_FADDR_STATUS_MASK   (0xFFFFu << CEU_MSG_FADDR_STATUS_SHIFT)

/* Completion beat */
#define CEU_DONE_TAG_MASK           0xFFFFu
#define CEU_DONE_CTX_SHIFT          16u
#define CEU_DONE_CTX_MASK           (0x3u << CEU_DONE_CTX_SHIFT)
#define CEU_DONE_STATUS_SHIFT       18u
#define CEU_DONE_STATUS_MASK        (0x3u << CEU_DONE_STATUS_SHIFT)
#define CEU_DONE_SLOT_SHIFT         20u
#define CEU_DONE_SLOT_MASK          (0xFu << CEU_DONE_SLOT_SHIFT)
#define CEU_DONE_PREEMPTED          (1u << 24)
#define CEU_DONE_OK                 0u
#define CEU_DONE_FAULTED            1u
#define CEU_DONE_KILLED             2u
#define CEU_DONE_DROPPED            3u

/* Save image: 64-byte lines, a header line and one record per warp */
#define CEU_SAVE_LINE_BYTES         64u
#define CEU_SAVE_FORMAT             0x43455331u
#define CEU_SAVE_BYTES(warps, blocks) (64u + 128u * (warps) + 512u * (blocks))
#define CEU_SAVE_BYTES_MAX          133184u

/* Header line, byte offsets */
#define CEU_SH_FORMAT               0u
#define CEU_SH_CTX                  4u
#define CEU_SH_WGS                  5u
#define CEU_SH_WARPS                6u
#define CEU_SH_BLOCKS               8u
#define CEU_SH_BYTES                12u
#define CEU_SH_DIR                  16u
#define CEU_SH_DIR_ENTRY(k)         (CEU_SH_DIR + (k))
#define CEU_SH_FIRST                32u

/* First state line of a record, byte offsets */
#define CEU_SS_PC                   0u
#define CEU_SS_ACTIVE               4u
#define CEU_SS_TAG                  6u
#define CEU_SS_PREDS                8u
#define CEU_SS_PRED(p)              (CEU_SS_PREDS + 2u * (p))
#define CEU_SS_DEPTH                16u
#define CEU_SS_BLOCKS               17u
#define CEU_SS_WG_WARPS             18u
#define CEU_SS_LOOP                 20u
#define CEU_SS_ELSE                 22u

/* Second state line of a record, byte offsets */
#define CEU_SS_ENTRY                0u
#define CEU_SS_ENTRY_FRAME(f)       (CEU_SS_ENTRY + 2u * (f))
#define CEU_SS_OTHER                32u
#define CEU_SS_OTHER_FRAME(f)       (CEU_SS_OTHER + 2u * (f))

/* A record is two state lines and then one line per register */
#define CEU_SAVE_RECORD_BYTES(blocks) (128u + 512u * (blocks))

#endif
