/* Atherstone-RSU register map: byte offsets from the APB base, fields, reset values, opcodes */
#ifndef ATH_RSU_REGS_H
#define ATH_RSU_REGS_H

/* Global registers */
#define ATH_RSU_ID                  0x000u
#define ATH_RSU_CTRL                0x004u
#define ATH_RSU_THRESHOLD           0x008u
#define ATH_RSU_TIMEOUT             0x00Cu
#define ATH_RSU_WATERMARK           0x010u
#define ATH_RSU_PREFIX              0x014u
#define ATH_RSU_HIT_THRESHOLD       0x018u
#define ATH_RSU_HIT_TIMEOUT         0x01Cu
#define ATH_RSU_CMD                 0x020u
#define ATH_RSU_SAVE_ADDR           0x024u
#define ATH_RSU_RESTORE_ADDR        0x028u
#define ATH_RSU_RESTORE_COUNT       0x02Cu
#define ATH_RSU_SAVE_RECORDS        0x030u
#define ATH_RSU_RESTORE_RECORDS     0x034u
#define ATH_RSU_CONFIG              0x038u
#define ATH_RSU_STATUS              0x040u
#define ATH_RSU_IRQ_STATUS          0x044u
#define ATH_RSU_IRQ_ENABLE          0x048u
#define ATH_RSU_FREE_COUNT          0x04Cu
#define ATH_RSU_HIT_STATUS          0x050u
#define ATH_RSU_HIT_HELD            0x054u

/* Per-context block at 0x100 + 0x20 * context */
#define ATH_RSU_NUM_CTX             4u
#define ATH_RSU_CTX_BASE            0x100u
#define ATH_RSU_CTX_STRIDE          0x020u
#define ATH_RSU_CTX_CFG_OFS         0x00u
#define ATH_RSU_CTX_EXP_OFS         0x04u
#define ATH_RSU_CTX_BASE_X_OFS      0x08u
#define ATH_RSU_CTX_BASE_Y_OFS      0x0Cu
#define ATH_RSU_CTX_BASE_Z_OFS      0x10u
#define ATH_RSU_CTX_QUOTA_OFS       0x14u
#define ATH_RSU_CTX_OCC_OFS         0x18u
#define ATH_RSU_CTX_KEY_OFS         0x1Cu
#define ATH_RSU_CTX_REG(ctx, ofs)   (ATH_RSU_CTX_BASE + ATH_RSU_CTX_STRIDE * (ctx) + (ofs))
#define ATH_RSU_CTX_CFG(ctx)        ATH_RSU_CTX_REG(ctx, ATH_RSU_CTX_CFG_OFS)
#define ATH_RSU_CTX_EXP(ctx)        ATH_RSU_CTX_REG(ctx, ATH_RSU_CTX_EXP_OFS)
#define ATH_RSU_CTX_BASE_X(ctx)     ATH_RSU_CTX_REG(ctx, ATH_RSU_CTX_BASE_X_OFS)
#define ATH_RSU_CTX_BASE_Y(ctx)     ATH_RSU_CTX_REG(ctx, ATH_RSU_CTX_BASE_Y_OFS)
#define ATH_RSU_CTX_BASE_Z(ctx)     ATH_RSU_CTX_REG(ctx, ATH_RSU_CTX_BASE_Z_OFS)
#define ATH_RSU_CTX_QUOTA(ctx)      ATH_RSU_CTX_REG(ctx, ATH_RSU_CTX_QUOTA_OFS)
#define ATH_RSU_CTX_OCC(ctx)        ATH_RSU_CTX_REG(ctx, ATH_RSU_CTX_OCC_OFS)
#define ATH_RSU_CTX_KEY(ctx)        ATH_RSU_CTX_REG(ctx, ATH_RSU_CTX_KEY_OFS)

/* Treelet table, entries 0 to 15: TREE_LO at 0x300 + 8 * entry, TREE_HI at 0x304 + 8 * entry */
#define ATH_RSU_NUM_TREELETS        16u
#define ATH_RSU_TREE_BASE           0x300u
#define ATH_RSU_TREE_STRIDE         0x008u
#define ATH_RSU_TREE_LO(entry)      (ATH_RSU_TREE_BASE + ATH_RSU_TREE_STRIDE * (entry))
#define ATH_RSU_TREE_HI(entry)      (ATH_RSU_TREE_BASE + ATH_RSU_TREE_STRIDE * (entry) + 0x4u)

/* Counters, 32 bits, wrapping, cleared by CTRL.COUNTER_CLEAR */
#define ATH_RSU_CNT_RAYS_IN         0x200u
#define ATH_RSU_CNT_RAYS_OUT        0x204u
#define ATH_RSU_CNT_PACKETS         0x208u
#define ATH_RSU_CNT_FULL_PACKETS    0x20Cu
#define ATH_RSU_CNT_RAYS_DROPPED    0x210u
#define ATH_RSU_CNT_NAN_RAYS        0x214u
#define ATH_RSU_CNT_CLOSE_FILL      0x218u
#define ATH_RSU_CNT_CLOSE_MARKER    0x21Cu
#define ATH_RSU_CNT_CLOSE_TIMEOUT   0x220u
#define ATH_RSU_CNT_CLOSE_PRESSURE  0x224u
#define ATH_RSU_CNT_CLOSE_STANDING  0x228u
#define ATH_RSU_CNT_IN_STALL        0x22Cu
#define ATH_RSU_CNT_OUT_STALL       0x230u
#define ATH_RSU_CNT_RAYS_SAVED      0x234u
#define ATH_RSU_CNT_RAYS_RESTORED   0x238u
#define ATH_RSU_CNT_HITS_IN         0x240u
#define ATH_RSU_CNT_HITS_OUT        0x244u
#define ATH_RSU_CNT_HIT_PACKETS     0x248u
#define ATH_RSU_CNT_HITS_DROPPED    0x24Cu
#define ATH_RSU_CNT_HIT_CLOSE_FILL      0x250u
#define ATH_RSU_CNT_HIT_CLOSE_FLUSH     0x254u
#define ATH_RSU_CNT_HIT_CLOSE_STANDING  0x258u
#define ATH_RSU_CNT_HIT_CLOSE_BINS      0x25Cu
#define ATH_RSU_CNT_HIT_CLOSE_TIMEOUT   0x264u
#define ATH_RSU_CNT_HIT_OUT_STALL   0x268u
#define ATH_RSU_CNT_RAYS_IN1        0x26Cu
#define ATH_RSU_CNT_IN1_STALL       0x270u

/* ID: block code, major and minor version (release 1.5, both builds) */
#define ATH_RSU_ID_VALUE            0x41540105u
#define ATH_RSU_ID_CODE_SHIFT       16u
#define ATH_RSU_ID_CODE_MASK        0xFFFF0000u
#define ATH_RSU_ID_CODE             0x4154u
#define ATH_RSU_ID_MAJOR_SHIFT      8u
#define ATH_RSU_ID_MAJOR_MASK       0x0000FF00u
#define ATH_RSU_ID_MINOR_SHIFT      0u
#define ATH_RSU_ID_MINOR_MASK       0x000000FFu

/* CONFIG, read only: build options */
#define ATH_RSU_CONFIG_PAYLOAD_FP16 0x00000001u

/* CTRL */
#define ATH_RSU_CTRL_COUNTER_CLEAR  0x00000001u

/* THRESHOLD */
#define ATH_RSU_THRESHOLD_SHIFT     0u
#define ATH_RSU_THRESHOLD_MASK      0x000007FFu
#define ATH_RSU_THRESHOLD_MIN       64u
#define ATH_RSU_THRESHOLD_MAX       1024u
#define ATH_RSU_THRESHOLD_RESET     1024u

/* TIMEOUT, in cycles, 0 disables */
#define ATH_RSU_TIMEOUT_SHIFT       0u
#define ATH_RSU_TIMEOUT_MASK        0x0000FFFFu
#define ATH_RSU_TIMEOUT_RESET       0u

/* WATERMARK, in free slots */
#define ATH_RSU_WATERMARK_SHIFT     0u
#define ATH_RSU_WATERMARK_MASK      0x00000FFFu
#define ATH_RSU_WATERMARK_MAX       2048u
#define ATH_RSU_WATERMARK_RESET     64u

/* PREFIX, 0 turns prefix breaks off */
#define ATH_RSU_PREFIX_SHIFT        0u
#define ATH_RSU_PREFIX_MASK         0x0000001Fu
#define ATH_RSU_PREFIX_MAX          30u
#define ATH_RSU_PREFIX_RESET        0u

/* HIT_THRESHOLD, in hits */
#define ATH_RSU_HIT_THRESHOLD_SHIFT 0u
#define ATH_RSU_HIT_THRESHOLD_MASK  0x000000FFu
#define ATH_RSU_HIT_THRESHOLD_MIN   16u
#define ATH_RSU_HIT_THRESHOLD_MAX   224u
#define ATH_RSU_HIT_THRESHOLD_RESET 128u

/* HIT_TIMEOUT, in cycles, 0 disables */
#define ATH_RSU_HIT_TIMEOUT_SHIFT   0u
#define ATH_RSU_HIT_TIMEOUT_MASK    0x0000FFFFu
#define ATH_RSU_HIT_TIMEOUT_RESET   0u

/* CMD */
#define ATH_RSU_CMD_OPCODE_SHIFT    0u
#define ATH_RSU_CMD_OPCODE_MASK     0x0000000Fu
#define ATH_RSU_CMD_CTX_SHIFT       8u
#define ATH_RSU_CMD_CTX_MASK        0x00000300u
#define ATH_RSU_CMD_ENABLE          1u
#define ATH_RSU_CMD_DISABLE         2u
#define ATH_RSU_CMD_FLUSH           3u
#define ATH_RSU_CMD_ABORT           4u
#define ATH_RSU_CMD_SAVE            5u
#define ATH_RSU_CMD_RESTORE         6u
#define ATH_RSU_CMD_HIT_FLUSH       7u  /* context field ignored */
#define ATH_RSU_CMD_WORD(op, ctx) \
  ((((op) << ATH_RSU_CMD_OPCODE_SHIFT) & ATH_RSU_CMD_OPCODE_MASK) | \
   (((ctx) << ATH_RSU_CMD_CTX_SHIFT) & ATH_RSU_CMD_CTX_MASK))

/* SAVE_ADDR and RESTORE_ADDR, 16-byte aligned */
#define ATH_RSU_ADDR_MASK           0xFFFFFFF0u
#define ATH_RSU_SAVE_ADDR_RESET     0u
#define ATH_RSU_RESTORE_ADDR_RESET  0u

/* RESTORE_COUNT, SAVE_RECORDS and RESTORE_RECORDS, in 48-byte records */
#define ATH_RSU_RECORD_COUNT_MASK   0x0000FFFFu
#define ATH_RSU_RESTORE_COUNT_RESET 0u
#define ATH_RSU_RECORD_BYTES        48u

/* STATUS */
#define ATH_RSU_STATUS_CTX_STATE_SHIFT(ctx)  (2u * (ctx))
#define ATH_RSU_STATUS_CTX_STATE_MASK(ctx)   (0x3u << (2u * (ctx)))
#define ATH_RSU_STATUS_SAVE_BUSY     0x00000100u
#define ATH_RSU_STATUS_RESTORE_BUSY  0x00000200u
#define ATH_RSU_STATUS_BATCH_BUSY    0x00000400u
#define ATH_RSU_STATUS_PASS1_BUSY    0x00000800u
#define ATH_RSU_STATUS_PASS2_BUSY    0x00001000u

/* Context states, in STATUS and CTX_CFG.STATE */
#define ATH_RSU_STATE_DISABLED       0u
#define ATH_RSU_STATE_ACTIVE         1u
#define ATH_RSU_STATE_ABORTING       2u
#define ATH_RSU_STATE_SAVING         3u

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define ATH_RSU_IRQ_ABORT_DONE_SHIFT 0u
#define ATH_RSU_IRQ_ABORT_DONE(ctx)  (0x1u << (ATH_RSU_IRQ_ABORT_DONE_SHIFT + (ctx)))
#define ATH_RSU_IRQ_ABORT_DONE_MASK  0x0000000Fu
#define ATH_RSU_IRQ_SAVE_DONE_SHIFT  4u
#define ATH_RSU_IRQ_SAVE_DONE(ctx)   (0x1u << (ATH_RSU_IRQ_SAVE_DONE_SHIFT + (ctx)))
#define ATH_RSU_IRQ_SAVE_DONE_MASK   0x000000F0u
#define ATH_RSU_IRQ_RESTORE_DONE     0x00000100u
#define ATH_RSU_IRQ_SAVE_ERROR       0x00000200u
#define ATH_RSU_IRQ_RESTORE_ERROR    0x00000400u
#define ATH_RSU_IRQ_CMD_ERROR        0x00000800u
#define ATH_RSU_IRQ_RAY_DROPPED      0x00001000u
#define ATH_RSU_IRQ_NAN_RAY          0x00002000u
#define ATH_RSU_IRQ_STRAY_B          0x00004000u
#define ATH_RSU_IRQ_STRAY_R          0x00008000u
#define ATH_RSU_IRQ_WRONG_PORT       0x00010000u
#define ATH_RSU_IRQ_MASK             0x0001FFFFu
#define ATH_RSU_IRQ_STATUS_RESET     0u
#define ATH_RSU_IRQ_ENABLE_RESET     0u

/* FREE_COUNT and CTX_OCC, in slots */
#define ATH_RSU_SLOT_COUNT_MASK      0x00000FFFu
#define ATH_RSU_NUM_SLOTS            2048u

/* HIT_STATUS */
#define ATH_RSU_HIT_STATUS_OPEN_SHIFT      0u
#define ATH_RSU_HIT_STATUS_OPEN_MASK       0x000000FFu
#define ATH_RSU_HIT_STATUS_FREE_SHIFT      8u
#define ATH_RSU_HIT_STATUS_FREE_MASK       0x0000FF00u
#define ATH_RSU_HIT_STATUS_DRAIN_BUSY      0x00010000u
#define ATH_RSU_HIT_STATUS_FLUSH_PENDING   0x00020000u
#define ATH_RSU_HIT_ENTRIES_FREE_RESET     224u

/* HIT_HELD, eight bits per context */
#define ATH_RSU_HIT_HELD_SHIFT(ctx)  (8u * (ctx))
#define ATH_RSU_HIT_HELD_MASK(ctx)   (0xFFu << (8u * (ctx)))

/* CTX_CFG */
#define ATH_RSU_CTX_CFG_BYPASS       0x00000001u
/* Owning ray input; changed only while the context is DISABLED, holds no slot and no hit */
#define ATH_RSU_CTX_CFG_PORT         0x00000002u
#define ATH_RSU_CTX_CFG_STATE_SHIFT  4u
#define ATH_RSU_CTX_CFG_STATE_MASK   0x00000030u
#define ATH_RSU_CTX_CFG_RESET        0u

/* CTX_EXP, signed cell exponent. In treelet mode, written only while the context is
   DISABLED and holds no slot, and so are CTX_BASE_X, _Y, _Z */
#define ATH_RSU_CTX_EXP_SHIFT        0u
#define ATH_RSU_CTX_EXP_MASK         0x000000FFu
#define ATH_RSU_CTX_EXP_RESET        0u

/* CTX_BASE_X, _Y, _Z, signed base cell */
#define ATH_RSU_CTX_BASE_SHIFT       0u
#define ATH_RSU_CTX_BASE_MASK        0x00FFFFFFu
#define ATH_RSU_CTX_BASE_RESET       0u

/* CTX_QUOTA */
#define ATH_RSU_CTX_QUOTA_MIN_SHIFT  0u
#define ATH_RSU_CTX_QUOTA_MIN_MASK   0x00000FFFu
#define ATH_RSU_CTX_QUOTA_MAX_SHIFT  16u
#define ATH_RSU_CTX_QUOTA_MAX_MASK   0x0FFF0000u
#define ATH_RSU_CTX_QUOTA_MAX_LIMIT  2048u
#define ATH_RSU_CTX_QUOTA_MIN_TOTAL  1024u
#define ATH_RSU_CTX_QUOTA_RESET      0x08000000u
#define ATH_RSU_CTX_QUOTA_WORD(min, max) \
  ((((min) << ATH_RSU_CTX_QUOTA_MIN_SHIFT) & ATH_RSU_CTX_QUOTA_MIN_MASK) | \
   (((max) << ATH_RSU_CTX_QUOTA_MAX_SHIFT) & ATH_RSU_CTX_QUOTA_MAX_MASK))

/* CTX_KEY, written only while the context is DISABLED and holds no slot */
#define ATH_RSU_CTX_KEY_MODE_SHIFT      0u
#define ATH_RSU_CTX_KEY_MODE_MASK       0x00000003u
#define ATH_RSU_CTX_KEY_MODE_ORIGIN     0u
#define ATH_RSU_CTX_KEY_MODE_DIRECTION  1u
#define ATH_RSU_CTX_KEY_MODE_TREELET    2u
#define ATH_RSU_CTX_KEY_DIR_BITS_SHIFT  4u
#define ATH_RSU_CTX_KEY_DIR_BITS_MASK   0x00000070u
#define ATH_RSU_CTX_KEY_DIR_BITS_MIN    1u
#define ATH_RSU_CTX_KEY_DIR_BITS_MAX    5u
#define ATH_RSU_CTX_KEY_DIR_BITS_RESET  3u
#define ATH_RSU_CTX_KEY_RESET           0x00000030u
#define ATH_RSU_CTX_KEY_WORD(mode, dir_bits) \
  ((((mode) << ATH_RSU_CTX_KEY_MODE_SHIFT) & ATH_RSU_CTX_KEY_MODE_MASK) | \
   (((dir_bits) << ATH_RSU_CTX_KEY_DIR_BITS_SHIFT) & ATH_RSU_CTX_KEY_DIR_BITS_MASK))

/* TREE_LO and TREE_HI: cells of the box in the owner's grid, x in [9:0], y in [19:10], z in
   [29:20]. A write is refused when the entry is enabled before or after it and its owner
   before or after it is a treelet-mode context that is not DISABLED or holds a slot. */
#define ATH_RSU_TREE_CELL_MASK          0x000003FFu
#define ATH_RSU_TREE_X_SHIFT            0u
#define ATH_RSU_TREE_Y_SHIFT            10u
#define ATH_RSU_TREE_Z_SHIFT            20u
#define ATH_RSU_TREE_CELLS_MASK         0x3FFFFFFFu
#define ATH_RSU_TREE_LO_OWNER_SHIFT     30u
#define ATH_RSU_TREE_LO_OWNER_MASK      0xC0000000u
#define ATH_RSU_TREE_HI_ENABLE          0x80000000u
#define ATH_RSU_TREE_LO_RESET           0x3FFFFFFFu
#define ATH_RSU_TREE_HI_RESET           0x00000000u
#define ATH_RSU_TREE_NONE               31u
#define ATH_RSU_TREE_CELLS(x, y, z) \
  ((((x) & ATH_RSU_TREE_CELL_MASK) << ATH_RSU_TREE_X_SHIFT) | \
   (((y) & ATH_RSU_TREE_CELL_MASK) << ATH_RSU_TREE_Y_SHIFT) | \
   (((z) & ATH_RSU_TREE_CELL_MASK) << ATH_RSU_TREE_Z_SHIFT))
#define ATH_RSU_TREE_LO_WORD(owner, x, y, z) \
  ((((owner) << ATH_RSU_TREE_LO_OWNER_SHIFT) & ATH_RSU_TREE_LO_OWNER_MASK) | \
   ATH_RSU_TREE_CELLS(x, y, z))
#define ATH_RSU_TREE_HI_WORD(enable, x, y, z) \
  (((enable) ? ATH_RSU_TREE_HI_ENABLE : 0u) | ATH_RSU_TREE_CELLS(x, y, z))

#endif /* ATH_RSU_REGS_H */
