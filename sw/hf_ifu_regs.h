#ifndef HF_IFU_REGS_H
#define HF_IFU_REGS_H

/* offsets from the APB base of the instruction-fetch unit */
#define HF_IFU_ID 0x000u
#define HF_IFU_CONFIG 0x004u
#define HF_IFU_CTRL 0x008u
#define HF_IFU_CMD 0x00Cu
#define HF_IFU_STATUS 0x010u
#define HF_IFU_SIZES 0x014u
#define HF_IFU_CNT_LO(n) (0x100u + 8u * (n))
#define HF_IFU_CNT_HI(n) (0x104u + 8u * (n))

#define HF_IFU_ID_VALUE 0x48460001u

/* CONFIG, read only */
#define HF_IFU_CONFIG_DEC_WIDTH_SHIFT 0
#define HF_IFU_CONFIG_DEC_WIDTH_MASK 0x0000000Fu
#define HF_IFU_CONFIG_FETCH_BYTES_SHIFT 4
#define HF_IFU_CONFIG_FETCH_BYTES_MASK 0x00000FF0u
#define HF_IFU_CONFIG_IC_WAYS_SHIFT 12
#define HF_IFU_CONFIG_IC_WAYS_MASK 0x0000F000u
#define HF_IFU_CONFIG_IC_KIB_SHIFT 16
#define HF_IFU_CONFIG_IC_KIB_MASK 0x00FF0000u
/* clear in a build with the loop buffer */
#define HF_IFU_CONFIG_UOP_CACHE (1u << 24)

/* SIZES, read only */
#define HF_IFU_SIZES_TAGE_TABLES_SHIFT 0
#define HF_IFU_SIZES_TAGE_TABLES_MASK 0x0000000Fu
#define HF_IFU_SIZES_TAGE_LOG2_ENTRIES_SHIFT 4
#define HF_IFU_SIZES_TAGE_LOG2_ENTRIES_MASK 0x000000F0u
#define HF_IFU_SIZES_ITTAGE_TABLES_SHIFT 8
#define HF_IFU_SIZES_ITTAGE_TABLES_MASK 0x00000F00u
#define HF_IFU_SIZES_UOP_STORE_SHIFT 12
#define HF_IFU_SIZES_UOP_STORE_MASK 0x00FFF000u

/* CTRL, read and write; bit 0 enables the loop buffer where there is one */
#define HF_IFU_CTRL_UC_EN (1u << 0)
#define HF_IFU_CTRL_WAYPRED_EN (1u << 1)
#define HF_IFU_CTRL_PREFETCH_EN (1u << 2)
#define HF_IFU_CTRL_CTXFLUSH_EN (1u << 3)
#define HF_IFU_CTRL_RESET 0x00000007u

/* CMD, write only */
#define HF_IFU_CMD_PRED_FLUSH (1u << 0)
#define HF_IFU_CMD_CLEAR_COUNTERS (1u << 1)

/* STATUS, read only */
#define HF_IFU_STATUS_PRED_BUSY (1u << 0)
#define HF_IFU_STATUS_FENCE_BUSY (1u << 1)

/* event counters */
#define HF_IFU_CNT_COMMIT_BLOCKS 0u
#define HF_IFU_CNT_COMMIT_COND 1u
#define HF_IFU_CNT_MISS_COND 2u
#define HF_IFU_CNT_MISS_RET 3u
#define HF_IFU_CNT_MISS_INDIRECT 4u
#define HF_IFU_CNT_BTB_MISS 5u
#define HF_IFU_CNT_OVERRIDE 6u
#define HF_IFU_CNT_EARLY_REDIRECT 7u
#define HF_IFU_CNT_FETCH_BLOCKS 8u
#define HF_IFU_CNT_IC_ACCESS 9u
#define HF_IFU_CNT_IC_MISS 10u
#define HF_IFU_CNT_IC_WAY_READS 11u
#define HF_IFU_CNT_ITLB_MISS 12u
#define HF_IFU_CNT_WAY_REPLAY 13u
#define HF_IFU_CNT_UC_BLOCKS 14u
#define HF_IFU_CNT_UC_MISS 15u
#define HF_IFU_CNT_UC_FILL 16u
#define HF_IFU_CNT_UC_INVAL 17u
#define HF_IFU_CNT_UC_UOPS 18u
#define HF_IFU_CNT_DEC_UOPS 19u
#define HF_IFU_CNT_PF_ISSUED 20u
#define HF_IFU_CNT_PF_USED 21u
#define HF_IFU_CNT_PF_UNUSED 22u
#define HF_IFU_CNT_MISS_STALL 23u
#define HF_IFU_COUNTERS 24u

/* with the loop buffer, counters 14 to 18 count its blocks, captures, discards and
   micro-ops, and four more count the ends of its supply by cause */
#define HF_IFU_CNT_LB_END_MISMATCH 24u
#define HF_IFU_CNT_LB_END_REDIRECT 25u
#define HF_IFU_CNT_LB_END_FLUSH 26u
#define HF_IFU_CNT_LB_END_DISCARD 27u
#define HF_IFU_COUNTERS_LB 28u

#endif
