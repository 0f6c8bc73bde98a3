/* Shadbush-CC register map, byte offsets on the APB port */
#ifndef SB_REGS_H
#define SB_REGS_H

/* Cache numbers, also the cache field of every AXI ID */
#define SB_CACHE_QPC  0u
#define SB_CACHE_CQC  1u
#define SB_CACHE_SRQC 2u
#define SB_CACHE_MPT  3u
#define SB_CACHE_MTT  4u
#define SB_NUM_CACHES 5u

/* Requesters of each cache */
#define SB_REQ_CLIENT(n)   (n)
#define SB_REQ_XLATE       6u
#define SB_REQ_PREFETCH    7u
#define SB_REQ_MAINT       8u
#define SB_NUM_REQUESTERS  9u

/* Identifier */
#define SB_ID                   0x000u
#define SB_ID_MAGIC_SHIFT       16u
#define SB_ID_MAGIC_MASK        0xffff0000u
#define SB_ID_MAJOR_SHIFT       8u
#define SB_ID_MAJOR_MASK        0x0000ff00u
#define SB_ID_MINOR_SHIFT       0u
#define SB_ID_MINOR_MASK        0x000000ffu
#define SB_ID_MAGIC_VALUE       0x5342u
#define SB_ID_MAJOR_VALUE       1u
#define SB_ID_MINOR_VALUE       1u

/* Error classes, one bit each in ERR_ENABLE, IRQ_STATUS and IRQ_ENABLE */
#define SB_CLASS_FILL           (1u << 0)
#define SB_CLASS_WRITE_BACK     (1u << 1)
#define SB_CLASS_ECC_SINGLE     (1u << 2)
#define SB_CLASS_ECC_DOUBLE     (1u << 3)
#define SB_CLASS_MAINT          (1u << 4)  /* IRQ_STATUS and IRQ_ENABLE only */
#define SB_CLASS_ALL            0x0000000fu

/* Interrupts and error recording */
#define SB_IRQ_STATUS           0x010u
#define SB_IRQ_ENABLE           0x014u
#define SB_ERR_ENABLE           0x020u

/* Error record */
#define SB_ERR_RECORD                 0x024u
#define SB_ERR_RECORD_VALID           (1u << 0)
#define SB_ERR_RECORD_OVERFLOW        (1u << 1)
#define SB_ERR_RECORD_KIND_SHIFT      4u
#define SB_ERR_RECORD_KIND_MASK       0x00000070u
#define SB_ERR_RECORD_CACHE_SHIFT     8u
#define SB_ERR_RECORD_CACHE_MASK      0x00000700u
#define SB_ERR_INDEX                  0x028u
#define SB_ERR_INDEX_MASK             0x00ffffffu

/* Error kinds in ERR_RECORD.KIND */
#define SB_ERR_FILL_SLVERR      0u
#define SB_ERR_FILL_DECERR      1u
#define SB_ERR_WB_SLVERR        2u
#define SB_ERR_WB_DECERR        3u
#define SB_ERR_ECC_SINGLE       4u
#define SB_ERR_ECC_DOUBLE       5u

/* Arbiter weights, four bits per requester, 0 acts as 1 */
#define SB_WEIGHT0              0x040u
#define SB_WEIGHT1              0x044u
#define SB_WEIGHT_BITS          4u
#define SB_WEIGHT_MASK          0xfu
#define SB_WEIGHT_REG(r)        ((r) < 8u ? SB_WEIGHT0 : SB_WEIGHT1)
#define SB_WEIGHT_SHIFT(r)      (((r) & 7u) * SB_WEIGHT_BITS)

/* PID reserve */
#define SB_PID_RESERVE          0x048u
#define SB_PID_RESERVE_MASK     0x000000ffu

/* Tables, one block of four words per cache */
#define SB_TABLE_FIRST          0x100u
#define SB_TABLE_STRIDE         0x010u
#define SB_TABLE_BASE_LO(c)     (SB_TABLE_FIRST + (c) * SB_TABLE_STRIDE + 0x0u)
#define SB_TABLE_BASE_HI(c)     (SB_TABLE_FIRST + (c) * SB_TABLE_STRIDE + 0x4u)
#define SB_TABLE_SIZE(c)        (SB_TABLE_FIRST + (c) * SB_TABLE_STRIDE + 0x8u)
#define SB_TABLE_BASE_LO_MASK   0xffffffc0u
#define SB_TABLE_BASE_ALIGN     64u

/* Maintenance command queue */
#define SB_MAINT_CMD                  0x200u
#define SB_MAINT_CMD_OP_MASK          0x00000007u
#define SB_MAINT_CMD_CACHE_SHIFT      8u
#define SB_MAINT_CMD_CACHE_MASK       0x00000700u
#define SB_MAINT_OP_INVALIDATE        1u
#define SB_MAINT_OP_INVALIDATE_RANGE  2u
#define SB_MAINT_OP_WRITE_BACK_ALL    3u
#define SB_MAINT_OP_FLUSH_ALL         4u
#define SB_MAINT_OP_FORCE_UNLOCK      5u
#define SB_MAINT_CMD_VALUE(op, c)     (((op) & 7u) | (((c) & 7u) << 8))
#define SB_MAINT_FIRST                0x204u
#define SB_MAINT_LAST                 0x208u
#define SB_MAINT_INDEX_MASK           0x00ffffffu
#define SB_MAINT_STATUS               0x20Cu
#define SB_MAINT_STATUS_BUSY          (1u << 0)
#define SB_MAINT_STATUS_FULL          (1u << 1)
#define SB_MAINT_STATUS_COUNT_SHIFT   8u
#define SB_MAINT_STATUS_COUNT_MASK    0x00000700u
#define SB_MAINT_STATUS_LAST_SHIFT    16u
#define SB_MAINT_STATUS_LAST_MASK     0x00030000u
#define SB_MAINT_STATUS_DONE_SHIFT    24u
#define SB_MAINT_STATUS_DONE_MASK     0xff000000u
#define SB_MAINT_LAST_OK              0u
#define SB_MAINT_LAST_HOST_ERR        1u
#define SB_MAINT_LAST_NOT_CONFIGURED  2u
#define SB_MAINT_ERROR                0x210u
#define SB_MAINT_ERROR_HOST_ERR       (1u << 0)
#define SB_MAINT_ERROR_NOT_CONFIGURED (1u << 1)
#define SB_MAINT_QUEUE_DEPTH          4u

/* Scrubber: one line every INTERVAL cycles in each cache, 0 stops it */
#define SB_ECC_FIRST            0x300u
#define SB_SCRUB_INTERVAL       0x300u
#define SB_SCRUB_INTERVAL_MASK  0x0000ffffu

/* Event counters, 32 bits, wrapping, writable, one block of 0x20 per cache */
#define SB_COUNTERS_FIRST       0x400u
#define SB_COUNTERS_STRIDE      0x020u
#define SB_CNT_HIT              0u
#define SB_CNT_MISS             1u
#define SB_CNT_MERGE            2u
#define SB_CNT_EVICTION         3u
#define SB_CNT_ECC_CORRECTED    4u
#define SB_CNT_ECC_UNCORRECTED  5u
#define SB_CNT_PREFETCH_DROP    6u
#define SB_NUM_COUNTERS         7u
#define SB_COUNTER(c, k)        (SB_COUNTERS_FIRST + (c) * SB_COUNTERS_STRIDE + (k) * 4u)

/* PCIe functions of the NIC */
#define SB_NUM_FUNCTIONS        64u

/* Way masks, one register per function and a 4-bit field per cache. A write
   that leaves any field zero answers PSLVERR and changes nothing. */
#define SB_WAY_MASK_FIRST       0x800u
#define SB_WAY_MASK(f)          (SB_WAY_MASK_FIRST + (f) * 4u)
#define SB_WAY_MASK_BITS        4u
#define SB_WAY_MASK_FIELD       0xfu
#define SB_WAY_MASK_SHIFT(c)    ((c) * SB_WAY_MASK_BITS)
#define SB_WAY_MASK_QPC_MASK    0x0000000fu
#define SB_WAY_MASK_CQC_MASK    0x000000f0u
#define SB_WAY_MASK_SRQC_MASK   0x00000f00u
#define SB_WAY_MASK_MPT_MASK    0x0000f000u
#define SB_WAY_MASK_MTT_MASK    0x000f0000u
#define SB_WAY_MASK_RESET       0x000fffffu

/* Per-function hit counters, 32 bits, wrapping, writable, one block of 0x100 per cache */
#define SB_FUNC_HIT_FIRST       0xA00u
#define SB_FUNC_HIT_STRIDE      0x100u
#define SB_FUNC_HIT(c, f)       (SB_FUNC_HIT_FIRST + (c) * SB_FUNC_HIT_STRIDE + (f) * 4u)

#endif
