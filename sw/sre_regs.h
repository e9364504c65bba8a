/* =============================================================================
 * sre_regs.h : Sunrise-ES registers and host memory formats
 * =============================================================================
 */
#ifndef SRE_REGS_H
#define SRE_REGS_H

/* -----------------------------------------------------------------------------
 * Identification
 * -----------------------------------------------------------------------------
 */
#define SRE_ID_VALUE                 0x53524553u
#define SRE_VERSION_VALUE            0x00010000u

/* -----------------------------------------------------------------------------
 * Register offsets (bytes from the AXI4-Lite base)
 * -----------------------------------------------------------------------------
 */
#define SRE_REG_ID                   0x000u
#define SRE_REG_VERSION              0x004u
#define SRE_REG_CTRL                 0x008u
#define SRE_REG_STATUS               0x00Cu
#define SRE_REG_EPOCH                0x010u
#define SRE_REG_IRQ_STATUS           0x014u
#define SRE_REG_IRQ_ENABLE           0x018u
#define SRE_REG_IRQ_PENDING          0x01Cu
#define SRE_REG_CFG_MODE             0x020u
#define SRE_REG_CFG_EPOCH_LEN        0x024u
#define SRE_REG_ACT_MODE             0x028u
#define SRE_REG_ACT_EPOCH_LEN        0x02Cu
#define SRE_REG_GEOMETRY             0x030u
#define SRE_REG_SLOT_BASE_LO         0x040u
#define SRE_REG_SLOT_BASE_HI         0x044u
#define SRE_REG_SLOT_STRIDE          0x048u
#define SRE_REG_RING_COUNT           0x04Cu
#define SRE_REG_COMP_BASE_LO         0x050u
#define SRE_REG_COMP_BASE_HI         0x054u
#define SRE_REG_PRODUCER             0x058u
#define SRE_REG_CONSUMER             0x05Cu
#define SRE_REG_FAIL_EPOCH           0x060u
#define SRE_REG_FAIL_SLOT            0x064u
#define SRE_REG_CLOSED_EPOCH         0x070u
#define SRE_REG_CLOSED_RECORDS       0x074u
#define SRE_REG_CLOSED_FILTERED      0x078u
#define SRE_REG_CLOSED_BYTES_LO      0x07Cu
#define SRE_REG_CLOSED_BYTES_HI      0x080u
#define SRE_REG_CNT_BASE             0x100u
#define SRE_REG_MATRIX_BASE          0x400u
/* last matrix word of the default size (76 columns) */
#define SRE_REG_MATRIX_LAST          0x8BCu

/* counter n: low word first, which latches the high word (bits 47:32) */
#define SRE_REG_CNT_LO(n)            (SRE_REG_CNT_BASE + 8u * (unsigned)(n))
#define SRE_REG_CNT_HI(n)            (SRE_REG_CNT_BASE + 8u * (unsigned)(n) + 4u)

/* matrix column c (0 to 75 at the default size), word w (0 to 3) holds key
 * bits 32w+31 to 32w */
#define SRE_REG_MATRIX(c, w)         (SRE_REG_MATRIX_BASE + 16u * (unsigned)(c) + 4u * (unsigned)(w))

/* -----------------------------------------------------------------------------
 * GEOMETRY
 * -----------------------------------------------------------------------------
 */
#define SRE_GEO_TABLES(g)            ((unsigned)(g) & 0xFFu)
#define SRE_GEO_DEPTH_LOG2(g)        (((unsigned)(g) >> 8) & 0xFFu)
#define SRE_GEO_LIGHT_LOG2(g)        (((unsigned)(g) >> 16) & 0xFFu)
/* geometry of the default size: 4 sub-tables of 2^11 buckets, 2^16 counters */
#define SRE_GEOMETRY_DEFAULT         0x00100B04u

/* hash columns of a geometry, four matrix words each */
#define SRE_GEO_HASH_COLS(g) \
  (SRE_GEO_TABLES(g) * SRE_GEO_DEPTH_LOG2(g) + 2u * SRE_GEO_LIGHT_LOG2(g))

/* -----------------------------------------------------------------------------
 * CTRL
 * -----------------------------------------------------------------------------
 */
#define SRE_CTRL_SWAP                (1u << 0)
#define SRE_CTRL_ARM                 (1u << 1)
#define SRE_CTRL_EXPORT_EN           (1u << 2)
#define SRE_CTRL_LIGHT_EN            (1u << 3)

/* -----------------------------------------------------------------------------
 * STATUS
 * -----------------------------------------------------------------------------
 */
#define SRE_STATUS_READY             (1u << 0)
#define SRE_STATUS_BANK              (1u << 1)
#define SRE_STATUS_PENDING           (1u << 2)
#define SRE_STATUS_BUSY              (1u << 3)
#define SRE_STATUS_ARMED             (1u << 4)
#define SRE_STATUS_WAITING           (1u << 5)
#define SRE_STATUS_GEN_SHIFT         16u
#define SRE_STATUS_GEN_MASK          0xFFFF0000u

/* -----------------------------------------------------------------------------
 * IRQ_STATUS, IRQ_ENABLE and IRQ_PENDING
 * -----------------------------------------------------------------------------
 */
#define SRE_IRQ_EPOCH_CLOSED         (1u << 0)
#define SRE_IRQ_EXPORT_DONE          (1u << 1)
#define SRE_IRQ_DATA_ERROR           (1u << 2)
#define SRE_IRQ_COMP_ERROR           (1u << 3)
#define SRE_IRQ_ALL                  0xFu

/* -----------------------------------------------------------------------------
 * CFG_MODE and ACT_MODE
 * -----------------------------------------------------------------------------
 */
#define SRE_MODE_KEY_SHIFT           0u
#define SRE_MODE_KEY_MASK            0x03u
#define SRE_MODE_COUNT_SHIFT         2u
#define SRE_MODE_COUNT_MASK          0x04u
#define SRE_MODE_LAMBDA_SHIFT        4u
#define SRE_MODE_LAMBDA_MASK         0x70u

#define SRE_KEY_V4_TUPLE             0u
#define SRE_KEY_V6_PREFIX            1u
#define SRE_KEY_SRC                  2u
#define SRE_KEY_DST                  3u
#define SRE_COUNT_PACKETS            0u
#define SRE_COUNT_BYTES              1u
#define SRE_LAMBDA_LOG2_MIN          1u
#define SRE_LAMBDA_LOG2_MAX          5u

#define SRE_MODE(key, count, lambda_log2)                  \
  ((((unsigned)(key) << SRE_MODE_KEY_SHIFT) & SRE_MODE_KEY_MASK) |       \
   (((unsigned)(count) << SRE_MODE_COUNT_SHIFT) & SRE_MODE_COUNT_MASK) | \
   (((unsigned)(lambda_log2) << SRE_MODE_LAMBDA_SHIFT) & SRE_MODE_LAMBDA_MASK))

/* reset configuration: 5-tuple keys, packets, lambda 8, timer off */
#define SRE_MODE_RESET               SRE_MODE(SRE_KEY_V4_TUPLE, SRE_COUNT_PACKETS, 3u)

/* -----------------------------------------------------------------------------
 * Ring registers
 * -----------------------------------------------------------------------------
 */
#define SRE_SLOT_ALIGN_MASK          0x00000FFFu
#define SRE_COMP_ALIGN_MASK          0x0000003Fu
#define SRE_RING_INDEX_MASK          0x0000FFFFu

/* -----------------------------------------------------------------------------
 * Counter indices
 * -----------------------------------------------------------------------------
 */
#define SRE_CNT_RECORDS              0u
#define SRE_CNT_FILTERED             1u
#define SRE_CNT_QUERIES              2u
#define SRE_CNT_EVICTIONS            3u
#define SRE_CNT_VPLUS_SAT            4u
#define SRE_CNT_LIGHT_SAT            5u
#define SRE_CNT_DEFERRED             6u
#define SRE_CNT_EXPORTED             7u
#define SRE_CNT_DROPPED              8u
#define SRE_CNT_EXPORT_ERRORS        9u
#define SRE_COUNTERS                 10u
#define SRE_COUNTER_BITS             48u

/* -----------------------------------------------------------------------------
 * Export slot (byte offsets from the slot base, little-endian)
 * -----------------------------------------------------------------------------
 */
#define SRE_SLOT_HEAVY_OFFSET        0u
#define SRE_SLOT_HEAVY_BYTES         262144u
#define SRE_SLOT_LIGHT_OFFSET        262144u
#define SRE_SLOT_LIGHT_BYTES         131072u
#define SRE_SLOT_BYTES_HEAVY_ONLY    262144u
#define SRE_SLOT_BYTES_WITH_LIGHT    393216u

/* bucket b of sub-table t */
#define SRE_BUCKET_BYTES             32u
#define SRE_BUCKET_OFFSET(t, b)      (SRE_SLOT_HEAVY_OFFSET + 32u * (4u * (unsigned)(b) + (unsigned)(t)))

/* bucket fields (bit positions in the 256-bit bucket word) */
#define SRE_BKT_KEY_LSB              0u
#define SRE_BKT_VPLUS_LSB            128u
#define SRE_BKT_VMINUS_LSB           164u
#define SRE_BKT_VOTE_BITS            36u
#define SRE_BKT_FLAG_BIT             200u
#define SRE_BKT_VALID_BIT            201u
#define SRE_BKT_LIDX0_LSB            202u
#define SRE_BKT_LIDX1_LSB            218u

/* light word k of row r, 8 bytes each, row-interleaved in blocks of eight */
#define SRE_LIGHT_WORD_BYTES         8u
#define SRE_LIGHT_WORD_OFFSET(r, k)                                     \
  (SRE_SLOT_LIGHT_OFFSET + 128u * ((unsigned)(k) / 8u) + 64u * (unsigned)(r) + \
   8u * ((unsigned)(k) % 8u))

/* -----------------------------------------------------------------------------
 * Completion record (byte offsets from comp_base + 64 * slot)
 * -----------------------------------------------------------------------------
 */
#define SRE_COMP_BYTES               64u
#define SRE_COMP_EPOCH               0u  /* 32 bits */
#define SRE_COMP_GENERATION          4u  /* 16 bits */
#define SRE_COMP_MODE                6u  /* 16 bits, fields below */
#define SRE_COMP_ZERO0               8u  /* 32 bits, 17 used */
#define SRE_COMP_ZERO1               12u /* 32 bits, 17 used */
#define SRE_COMP_RECORDS             16u /* 32 bits */
#define SRE_COMP_FILTERED            20u /* 32 bits */
#define SRE_COMP_EVICTIONS           24u /* 32 bits */
#define SRE_COMP_BYTES_TOTAL         32u /* 64 bits, 48 used */
#define SRE_COMP_LOST0               40u /* 64 bits, 48 used */
#define SRE_COMP_LOST1               48u /* 64 bits, 48 used */
#define SRE_COMP_ROUNDING            56u /* 64 bits, 48 used */

/* fields of the 16-bit mode word at SRE_COMP_MODE */
#define SRE_COMP_MODE_KEY_SHIFT      0u
#define SRE_COMP_MODE_KEY_MASK       0x0003u
#define SRE_COMP_MODE_COUNT_SHIFT    2u
#define SRE_COMP_MODE_COUNT_MASK     0x0004u
#define SRE_COMP_MODE_LAMBDA_SHIFT   3u
#define SRE_COMP_MODE_LAMBDA_MASK    0x0038u
#define SRE_COMP_MODE_LIGHT          0x0100u
#define SRE_COMP_MODE_DATA_ERROR     0x0200u

#endif /* SRE_REGS_H */
