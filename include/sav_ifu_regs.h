/* Savona-IFU APB register map: byte offsets and field masks. */
#ifndef SAV_IFU_REGS_H
#define SAV_IFU_REGS_H

/* IDENTIFICATION (read-only) */
#define SAV_IFU_ID_OFFSET              0x000u
#define SAV_IFU_ID_VALUE               0x53410100u
#define SAV_IFU_ID_MINOR_MASK          0x000000ffu
#define SAV_IFU_ID_MINOR_SHIFT         0
#define SAV_IFU_ID_MAJOR_MASK          0x0000ff00u
#define SAV_IFU_ID_MAJOR_SHIFT         8
#define SAV_IFU_ID_PART_MASK           0xffff0000u
#define SAV_IFU_ID_PART_SHIFT          16

/* CONTROL (read-write, reset 0x1) */
#define SAV_IFU_CTRL_OFFSET            0x004u
#define SAV_IFU_CTRL_RESET             0x00000001u
#define SAV_IFU_CTRL_PREFETCH_EN_MASK  0x00000001u
#define SAV_IFU_CTRL_PREFETCH_EN_SHIFT 0
/* Writing 1 clears every event counter. Reads as 0. */
#define SAV_IFU_CTRL_CNT_CLEAR_MASK    0x00000002u
#define SAV_IFU_CTRL_CNT_CLEAR_SHIFT   1

/* THROTTLE DEPTH (read-write, reset 0x4, writes above 8 saturate to 8) */
#define SAV_IFU_THROTTLE_OFFSET        0x008u
#define SAV_IFU_THROTTLE_RESET         0x00000004u
#define SAV_IFU_THROTTLE_DEPTH_MASK    0x0000000fu
#define SAV_IFU_THROTTLE_DEPTH_SHIFT   0
#define SAV_IFU_THROTTLE_DEPTH_MAX     8u

/* STATUS (sticky, write 1 to clear, reset 0x0) */
#define SAV_IFU_STATUS_OFFSET          0x00cu
#define SAV_IFU_STATUS_RESET           0x00000000u
#define SAV_IFU_STATUS_PASS_DIRTY_MASK 0x00000001u
#define SAV_IFU_STATUS_PASS_DIRTY_SHIFT 0

/* EVENT COUNTERS (read-only, 64 bits as LO and HI halves)
 * Reading LO copies the counter's upper half into one shared shadow register, and any
 * HI read returns that shadow. Read LO first, then HI of the same counter. */
#define SAV_IFU_CNT_BASE               0x100u
#define SAV_IFU_CNT_STRIDE             0x8u
#define SAV_IFU_CNT_LO_OFFSET(index)   (SAV_IFU_CNT_BASE + SAV_IFU_CNT_STRIDE * (index))
#define SAV_IFU_CNT_HI_OFFSET(index)   (SAV_IFU_CNT_BASE + SAV_IFU_CNT_STRIDE * (index) + 0x4u)
#define SAV_IFU_CNT_COUNT              17u

#define SAV_IFU_CNT_CYCLES             0u
#define SAV_IFU_CNT_BYTES_DELIVERED    1u
#define SAV_IFU_CNT_DEMAND_MISSES      2u
#define SAV_IFU_CNT_PB_HITS            3u
#define SAV_IFU_CNT_MSHR_MERGES        4u
#define SAV_IFU_CNT_PREFETCH_ISSUED    5u
#define SAV_IFU_CNT_PREFETCH_DROPPED   6u
#define SAV_IFU_CNT_BTB_LOOKUPS        7u
#define SAV_IFU_CNT_BTB_MISSES         8u
#define SAV_IFU_CNT_WALKS              9u
#define SAV_IFU_CNT_INSTALLS           10u
#define SAV_IFU_CNT_FIFO_HITS          11u
#define SAV_IFU_CNT_SNOOPS             12u
#define SAV_IFU_CNT_SNOOP_INVALIDATIONS 13u
#define SAV_IFU_CNT_REDIRECTS          14u
#define SAV_IFU_CNT_TRAIN_DROPS        15u
#define SAV_IFU_CNT_COMMITTED_BTB_MISSES 16u

#endif /* SAV_IFU_REGS_H */
