/* ========================================================================== */
/* tsp_llc_regs.h : Transept-LLC APB register map                            */
/* ========================================================================== */

#ifndef TSP_LLC_REGS_H
#define TSP_LLC_REGS_H

/* ========================================================================== */
/* Register offsets                                                          */
/* ========================================================================== */

#define TSP_REG_ID           0x0000u
#define TSP_REG_STATUS       0x0004u
#define TSP_REG_IRQ_STATUS   0x0010u
#define TSP_REG_IRQ_MASK     0x0014u
#define TSP_REG_CE_COUNT     0x0018u
#define TSP_REG_UE_COUNT     0x001Cu
#define TSP_REG_VIOL_COUNT   0x0020u
#define TSP_REG_FAULT_LOST   0x0024u
#define TSP_REG_EPOCH_LEN    0x0030u
#define TSP_REG_TOKEN_RATE   0x0034u
#define TSP_REG_TOKEN_DEPTH  0x0038u
#define TSP_REG_ADV_WEIGHTS  0x003Cu
#define TSP_REG_FAULT_REC0   0x0040u
#define TSP_REG_FAULT_REC1   0x0044u
#define TSP_REG_FAULT_REC2   0x0048u
#define TSP_REG_FAULT_POP    0x004Cu
#define TSP_REG_FAULT_COUNT  0x0050u
#define TSP_REG_CMD_ARG0     0x0060u
#define TSP_REG_CMD_ARG1     0x0064u
#define TSP_REG_CMD_ARG2     0x0068u
#define TSP_REG_CMD_PUSH     0x006Cu
#define TSP_REG_CPL0         0x0070u
#define TSP_REG_CPL1         0x0074u
#define TSP_REG_CPL_POP      0x0078u
#define TSP_REG_CPL2         0x007Cu
#define TSP_REG_MON_SEL      0x0080u
#define TSP_REG_MON_DATA     0x0084u
#define TSP_REG_TRK_SEL      0x0088u
#define TSP_REG_TRK_DATA     0x008Cu
#define TSP_REG_ADV_MASK     0x0100u
#define TSP_REG_PART_MASK    0x0200u

/* advisor candidate colors [32w+31:32w] */
#define TSP_REG_ADV_MASK_WORD(w)      (TSP_REG_ADV_MASK + 4u * (w))

/* partition p, colors [32w+31:32w] */
#define TSP_REG_PART_MASK_WORD(p, w)  (TSP_REG_PART_MASK + 32u * (p) + 4u * (w))

/* ========================================================================== */
/* Reset values                                                              */
/* ========================================================================== */

#define TSP_ID_VALUE             0x54535001u
#define TSP_TOKEN_RATE_RESET     0x0000002Du
#define TSP_TOKEN_DEPTH_RESET    0x00000010u
#define TSP_ADV_WEIGHTS_RESET    0x10001000u
#define TSP_ADV_MASK_RESET       0xFFFFFFFFu
#define TSP_PART_MASK_RESET      0xFFFFFFFFu

/* ========================================================================== */
/* STATUS                                                                    */
/* ========================================================================== */

#define TSP_STATUS_INIT_DONE     (1u << 0)
#define TSP_STATUS_CMD_FULL      (1u << 1)
#define TSP_STATUS_CPL_VALID     (1u << 2)
#define TSP_STATUS_FAULT_VALID   (1u << 3)

/* ========================================================================== */
/* IRQ_STATUS and IRQ_MASK                                                   */
/* ========================================================================== */

#define TSP_IRQ_UE               (1u << 0)
#define TSP_IRQ_FATAL            (1u << 1)
#define TSP_IRQ_VIOL             (1u << 2)
#define TSP_IRQ_MEM_ERR          (1u << 3)
#define TSP_IRQ_CPL              (1u << 4)
#define TSP_IRQ_LOST             (1u << 5)
#define TSP_IRQ_CE               (1u << 6)
#define TSP_IRQ_ALL              0x7Fu

/* ========================================================================== */
/* ADV_WEIGHTS                                                               */
/* ========================================================================== */

#define TSP_ADV_ALPHA_A_SHIFT    16u
#define TSP_ADV_ALPHA_A_MASK     0xFFFF0000u
#define TSP_ADV_ALPHA_B_SHIFT    0u
#define TSP_ADV_ALPHA_B_MASK     0x0000FFFFu
#define TSP_ADV_FRAC_BITS        12u
#define TSP_ADV_MASK_WORDS       8u

/* ========================================================================== */
/* Fault records                                                             */
/* ========================================================================== */

#define TSP_FAULT_LOG_DEPTH      32u

#define TSP_FAULT_REC0_VALID     (1u << 31)
#define TSP_FAULT_REC0_KIND_SHIFT 24u
#define TSP_FAULT_REC0_KIND_MASK  0x0F000000u
#define TSP_FAULT_REC0_UNIT_SHIFT 16u
#define TSP_FAULT_REC0_UNIT_MASK  0x001F0000u
#define TSP_FAULT_REC0_CORE_SHIFT 8u
#define TSP_FAULT_REC0_CORE_MASK  0x00000F00u
#define TSP_FAULT_REC0_PART_SHIFT 0u
#define TSP_FAULT_REC0_PART_MASK  0x0000000Fu

/* FAULT_REC1 holds line name bits [37:6], FAULT_REC2 bits [55:38] */
#define TSP_FAULT_REC2_MASK      0x0003FFFFu

#define TSP_FAULT_UNIT_IO        16u
#define TSP_FAULT_UNIT_TT        17u

#define TSP_FAULT_PART_VIOL      0u
#define TSP_FAULT_TAG_CE         1u
#define TSP_FAULT_TAG_UE         2u
#define TSP_FAULT_DATA_CE        3u
#define TSP_FAULT_DATA_UE        4u
#define TSP_FAULT_MEM_RD_ERR     5u
#define TSP_FAULT_MEM_WR_ERR     6u
#define TSP_FAULT_IO_BURST       7u
#define TSP_FAULT_TT_CE          8u
#define TSP_FAULT_TT_UE          9u

/* ========================================================================== */
/* Commands and completions                                                  */
/* ========================================================================== */

#define TSP_CMD_DEPTH            8u
#define TSP_CPL_DEPTH            8u

#define TSP_CMD_PUSH_OP_SHIFT    0u
#define TSP_CMD_PUSH_OP_MASK     0x0000000Fu
#define TSP_CMD_PUSH_TAG_SHIFT   8u
#define TSP_CMD_PUSH_TAG_MASK    0x0000FF00u
#define TSP_CMD_PUSH(op, tag) \
  ((((op) << TSP_CMD_PUSH_OP_SHIFT) & TSP_CMD_PUSH_OP_MASK) | \
   (((tag) << TSP_CMD_PUSH_TAG_SHIFT) & TSP_CMD_PUSH_TAG_MASK))

#define TSP_CMD_MIGRATE          1u
#define TSP_CMD_TT_LOOKUP        2u
#define TSP_CMD_ADVISE           3u
#define TSP_CMD_SNAPSHOT         4u
#define TSP_CMD_TT_PERMIT        5u

/* A page number is 36 bits: ARG0 takes bits [31:0] and ARG2[3:0] bits [35:32]. */
#define TSP_CMD_PAGE_ARG0(page)  ((unsigned)((page) & 0xFFFFFFFFu))
#define TSP_CMD_PAGE_ARG2(page)  ((unsigned)(((page) >> 32) & 0xFu))

#define TSP_CPL0_VALID           (1u << 31)
#define TSP_CPL0_STATUS_SHIFT    16u
#define TSP_CPL0_STATUS_MASK     0x000F0000u
#define TSP_CPL0_OP_SHIFT        8u
#define TSP_CPL0_OP_MASK         0x00000F00u
#define TSP_CPL0_TAG_SHIFT       0u
#define TSP_CPL0_TAG_MASK        0x000000FFu

#define TSP_CPL_OK               0u
#define TSP_CPL_NO_ENTRY         1u
#define TSP_CPL_BUSY_PAGE        2u
#define TSP_CPL_BAD_CMD          3u
#define TSP_CPL_NO_VICTIM        4u
#define TSP_CPL_UNSUPPORTED      5u
#define TSP_CPL_VICTIM_MOVED     6u
#define TSP_CPL_NO_CANDIDATE     7u
#define TSP_CPL_BAD_ARG          8u
#define TSP_CPL_TT_ERROR         9u

/* MIGRATE argument and result: ARG1 and CPL1 [7:0] hold a color */
#define TSP_CMD_MIGRATE_COLOR_MASK 0x000000FFu

/* TT_LOOKUP result in CPL1 */
#define TSP_CPL1_MOVING          (1u << 9)
#define TSP_CPL1_PRESENT         (1u << 8)
#define TSP_CPL1_COLOR_MASK      0x000000FFu

/* ADVISE arguments in ARG1 */
#define TSP_ADVISE_COLOR_MASK    0x000000FFu
#define TSP_ADVISE_CORE_QUERY    (1u << 8)
#define TSP_ADVISE_CORE_SHIFT    12u
#define TSP_ADVISE_CORE_MASK     0x0000F000u

/* ADVISE result in CPL1: cost S(c) >> 12 and the color */
#define TSP_CPL1_COST_SHIFT      8u
#define TSP_CPL1_COST_MASK       0xFFFFFF00u

/* VICTIM_MOVED: CPL1 victim page bits [31:0], CPL2 the rest and the color it left */
#define TSP_CPL2_VICTIM_PAGE_MASK   0x0000000Fu
#define TSP_CPL2_VICTIM_COLOR_SHIFT 8u
#define TSP_CPL2_VICTIM_COLOR_MASK  0x0000FF00u

/* ========================================================================== */
/* Monitor window                                                            */
/* ========================================================================== */

#define TSP_MON_SEL_SLICE_SHIFT  16u
#define TSP_MON_SEL_SLICE_MASK   0x000F0000u
#define TSP_MON_SEL_SNAPSHOT     (1u << 8)
#define TSP_MON_SEL_KIND_SHIFT   4u
#define TSP_MON_SEL_KIND_MASK    0x00000070u
#define TSP_MON_SEL_INDEX_SHIFT  0u
#define TSP_MON_SEL_INDEX_MASK   0x0000000Fu
#define TSP_MON_SEL(slice, snap, kind, index) \
  ((((slice) << TSP_MON_SEL_SLICE_SHIFT) & TSP_MON_SEL_SLICE_MASK) | \
   ((snap) ? TSP_MON_SEL_SNAPSHOT : 0u) | \
   (((kind) << TSP_MON_SEL_KIND_SHIFT) & TSP_MON_SEL_KIND_MASK) | \
   (((index) << TSP_MON_SEL_INDEX_SHIFT) & TSP_MON_SEL_INDEX_MASK))

#define TSP_MON_HITS             0u
#define TSP_MON_MISSES           1u
#define TSP_MON_USAGE            2u
#define TSP_MON_OCC_COLOR        3u
#define TSP_MON_OCC_PART         4u

/* ========================================================================== */
/* Tracker window                                                            */
/* ========================================================================== */

#define TSP_TRK_ENTRIES          32u
#define TSP_TRK_SEL_SLICE_SHIFT  16u
#define TSP_TRK_SEL_SLICE_MASK   0x000F0000u
#define TSP_TRK_SEL_ENTRY_SHIFT  8u
#define TSP_TRK_SEL_ENTRY_MASK   0x00001F00u
#define TSP_TRK_SEL_WORD_SHIFT   0u
#define TSP_TRK_SEL_WORD_MASK    0x00000007u
#define TSP_TRK_SEL(slice, entry, word) \
  ((((slice) << TSP_TRK_SEL_SLICE_SHIFT) & TSP_TRK_SEL_SLICE_MASK) | \
   (((entry) << TSP_TRK_SEL_ENTRY_SHIFT) & TSP_TRK_SEL_ENTRY_MASK) | \
   (((word) << TSP_TRK_SEL_WORD_SHIFT) & TSP_TRK_SEL_WORD_MASK))

/* word 0: name bits [43:12]; word 1: valid and name bits [55:44] */
#define TSP_TRK_WORD_NAME_LOW    0u
#define TSP_TRK_WORD_NAME_HIGH   1u
#define TSP_TRK_WORD1_VALID      (1u << 31)
#define TSP_TRK_WORD1_NAME_MASK  0x00000FFFu

/* words 2 to 5: counts of cores 4(w-2) to 4(w-2)+3, 8 bits each, lowest core first */
#define TSP_TRK_WORD_COUNTS(core)  (2u + (core) / 4u)
#define TSP_TRK_COUNT_SHIFT(core)  (8u * ((core) % 4u))
#define TSP_TRK_COUNT_MASK       0xFFu

#endif /* TSP_LLC_REGS_H */
