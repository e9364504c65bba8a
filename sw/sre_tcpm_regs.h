/* =============================================================================
 * sre_tcpm_regs.h : TCP monitor registers and event format
 * =============================================================================
 */
#ifndef SRE_TCPM_REGS_H
#define SRE_TCPM_REGS_H

/* -----------------------------------------------------------------------------
 * Identification
 * -----------------------------------------------------------------------------
 */
#define SRE_TCPM_ID_VALUE              0x5443504Du
#define SRE_TCPM_VERSION_VALUE         0x00010000u

/* -----------------------------------------------------------------------------
 * Register offsets (bytes from the AXI4-Lite base)
 * -----------------------------------------------------------------------------
 */
#define SRE_TCPM_REG_ID                0x000u
#define SRE_TCPM_REG_VERSION           0x004u
#define SRE_TCPM_REG_CTRL              0x008u
#define SRE_TCPM_REG_STATUS            0x00Cu
#define SRE_TCPM_REG_IDLE_TIMEOUT      0x010u
#define SRE_TCPM_REG_SAMPLE_TIMEOUT    0x014u
#define SRE_TCPM_REG_GEOMETRY          0x018u
#define SRE_TCPM_REG_CNT_BASE          0x100u

/* counter n: low word first, which latches the high word (bits 47:32) */
#define SRE_TCPM_REG_CNT_LO(n)         (SRE_TCPM_REG_CNT_BASE + 8u * (unsigned)(n))
#define SRE_TCPM_REG_CNT_HI(n)         (SRE_TCPM_REG_CNT_BASE + 8u * (unsigned)(n) + 4u)

/* -----------------------------------------------------------------------------
 * CTRL and STATUS
 * -----------------------------------------------------------------------------
 */
#define SRE_TCPM_CTRL_ENABLE           (1u << 0)

#define SRE_TCPM_STATUS_READY          (1u << 0)
#define SRE_TCPM_STATUS_ENABLED        (1u << 1)

/* -----------------------------------------------------------------------------
 * IDLE_TIMEOUT and SAMPLE_TIMEOUT
 * -----------------------------------------------------------------------------
 */
/* both count in units of 512 clock cycles */
#define SRE_TCPM_TIMEOUT_SHIFT         9u
#define SRE_TCPM_TIMEOUT_UNIT          512u

/* reset values: 2^29 cycles (1.4 s) idle, 2^25 cycles (87 ms) sample */
#define SRE_TCPM_IDLE_TIMEOUT_RESET    0x00100000u
#define SRE_TCPM_SAMPLE_TIMEOUT_RESET  0x00010000u

/* -----------------------------------------------------------------------------
 * GEOMETRY
 * -----------------------------------------------------------------------------
 */
#define SRE_TCPM_GEO_CONN_LOG2(g)      ((unsigned)(g) & 0xFFu)
#define SRE_TCPM_GEO_SLOTS_LOG2(g)     (((unsigned)(g) >> 8) & 0xFFu)
#define SRE_TCPM_GEO_EVT_LOG2(g)       (((unsigned)(g) >> 16) & 0xFFu)
/* geometry of the default size: 4,096 entries, 4,096 slots, 128 events */
#define SRE_TCPM_GEOMETRY_DEFAULT      0x00070C0Cu

/* -----------------------------------------------------------------------------
 * Counter indices
 * -----------------------------------------------------------------------------
 */
#define SRE_TCPM_CNT_RECORDS           0u
#define SRE_TCPM_CNT_TCP_RECORDS       1u
#define SRE_TCPM_CNT_HELD              2u
#define SRE_TCPM_CNT_INSTALLS          3u
#define SRE_TCPM_CNT_REPLACEMENTS      4u
#define SRE_TCPM_CNT_UNTRACKED         5u
#define SRE_TCPM_CNT_SAMPLES           6u
#define SRE_TCPM_CNT_RETRANSMISSIONS   7u
#define SRE_TCPM_CNT_DUP_ACKS          8u
#define SRE_TCPM_CNT_COLLISIONS        9u
#define SRE_TCPM_CNT_DROPPED_EVENTS    10u
#define SRE_TCPM_COUNTERS              11u
#define SRE_TCPM_COUNTER_BITS          48u

/* -----------------------------------------------------------------------------
 * Event beat (byte offsets in the 64-byte beat, little-endian)
 * -----------------------------------------------------------------------------
 */
#define SRE_TCPM_EVT_BYTES             64u
#define SRE_TCPM_EVT_SRC               0u  /* 128 bits, IPv4 in the low 32 */
#define SRE_TCPM_EVT_DST               16u /* 128 bits, IPv4 in the low 32 */
#define SRE_TCPM_EVT_SPORT             32u /* 16 bits */
#define SRE_TCPM_EVT_DPORT             34u /* 16 bits */
#define SRE_TCPM_EVT_INFO              36u /* 8 bits, fields below */
#define SRE_TCPM_EVT_TIME              40u /* 48 bits, clock cycles */
#define SRE_TCPM_EVT_PAYLOAD           46u /* 16 bits, retransmission only */
#define SRE_TCPM_EVT_SEQ               48u /* 32 bits, retransmission only */
#define SRE_TCPM_EVT_ACKED             52u /* 32 bits, sample only */
#define SRE_TCPM_EVT_RTT               56u /* 48 bits, clock cycles, sample only */

/* fields of the byte at SRE_TCPM_EVT_INFO */
#define SRE_TCPM_EVT_VERSION_MASK      0x0Fu
#define SRE_TCPM_EVT_DIRECTION         (1u << 4)
#define SRE_TCPM_EVT_RETRANSMIT        (1u << 5)
#define SRE_TCPM_EVT_SAMPLE            (1u << 6)

#endif /* SRE_TCPM_REGS_H */
