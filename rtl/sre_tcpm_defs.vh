// =============================================================================
// sre_tcpm_defs.vh : TCP monitor widths, fields and encodings
// =============================================================================
`ifndef SRE_TCPM_DEFS_VH
`define SRE_TCPM_DEFS_VH

`include "sre_defs.vh"

// -----------------------------------------------------------------------------
// Stream ports
// -----------------------------------------------------------------------------
`define SRE_TCPM_USER_W           96
`define SRE_TCPM_EVT_W            512

// record side-band fields (s_axis_rec_tuser)
`define SRE_TCPM_USER_SEQ_LSB     0
`define SRE_TCPM_USER_ACK_LSB     32
`define SRE_TCPM_USER_LEN_LSB     64
`define SRE_TCPM_USER_FLAGS_LSB   80
`define SRE_TCPM_SEQ_W            32
`define SRE_TCPM_PAYLOAD_W        16
`define SRE_TCPM_FLAGS_W          8

// TCP flag bits, in wire order
`define SRE_TCPM_FLAG_FIN         0
`define SRE_TCPM_FLAG_SYN         1
`define SRE_TCPM_FLAG_RST         2
`define SRE_TCPM_FLAG_PSH         3
`define SRE_TCPM_FLAG_ACK         4
`define SRE_TCPM_FLAG_URG         5
`define SRE_TCPM_FLAG_ECE         6
`define SRE_TCPM_FLAG_CWR         7

`define SRE_TCPM_PROTO_TCP        8'd6
`define SRE_TCPM_V4_ADDR_W        32

// event beat fields
`define SRE_TCPM_EVT_SRC_LSB      0
`define SRE_TCPM_EVT_DST_LSB      128
`define SRE_TCPM_EVT_SPORT_LSB    256
`define SRE_TCPM_EVT_DPORT_LSB    272
`define SRE_TCPM_EVT_VER_LSB      288
`define SRE_TCPM_EVT_DIR_BIT      292
`define SRE_TCPM_EVT_RETX_BIT     293
`define SRE_TCPM_EVT_SAMPLE_BIT   294
`define SRE_TCPM_EVT_TIME_LSB     320
`define SRE_TCPM_EVT_LEN_LSB      368
`define SRE_TCPM_EVT_SEQ_LSB      384
`define SRE_TCPM_EVT_ACKED_LSB    416
`define SRE_TCPM_EVT_RTT_LSB      448
`define SRE_TCPM_RTT_FIELD_W      48

// -----------------------------------------------------------------------------
// Time
// -----------------------------------------------------------------------------
// The clock counter is 48 bits wide. Tables store its low 41 bits, which
// judge any age below 2^41 cycles (95 minutes at 384 MHz).
`define SRE_TCPM_TIME_W           48
`define SRE_TCPM_STAMP_W          41
`define SRE_TCPM_BOUND_W          42
`define SRE_TCPM_TIMEOUT_W        32
`define SRE_TCPM_TIMEOUT_SHIFT    9

// -----------------------------------------------------------------------------
// Sizes
// -----------------------------------------------------------------------------
`define SRE_TCPM_CONN_ENTRIES     4096
`define SRE_TCPM_TRACK_SLOTS      4096
`define SRE_TCPM_EVT_DEPTH        128
`define SRE_TCPM_SIZE_LOG2_MIN    4
`define SRE_TCPM_SIZE_LOG2_MAX    16
`define SRE_TCPM_EVT_DEPTH_MIN    32
`define SRE_TCPM_EVT_DEPTH_MAX    1024

// -----------------------------------------------------------------------------
// Hashes
// -----------------------------------------------------------------------------
// canonical tuple vector of the connection hash
`define SRE_TCPM_TUPLE_W          289
`define SRE_TCPM_TUPLE_LO_ADDR    0
`define SRE_TCPM_TUPLE_LO_PORT    128
`define SRE_TCPM_TUPLE_HI_ADDR    144
`define SRE_TCPM_TUPLE_HI_PORT    272
`define SRE_TCPM_TUPLE_V6_BIT     288

`define SRE_TCPM_HASH_W           32
`define SRE_TCPM_SIG_LSB          16
`define SRE_TCPM_SIG_W            14
`define SRE_TCPM_SLOT_HASH_IN_W   64
`define SRE_TCPM_SLOT_HASH_W      16

// -----------------------------------------------------------------------------
// Connection entry
// -----------------------------------------------------------------------------
`define SRE_TCPM_ENTRY_W          256
`define SRE_TCPM_ENT_VALID_BIT    0
`define SRE_TCPM_ENT_SIG_LSB      1
`define SRE_TCPM_ENT_TIME_LSB     15
`define SRE_TCPM_ENT_DIR0_LSB     56
`define SRE_TCPM_ENT_DIR1_LSB     156
`define SRE_TCPM_DIR_W            100

// fields of one direction, relative to its LSB
`define SRE_TCPM_DIR_END_LSB      0
`define SRE_TCPM_DIR_ACK_LSB      32
`define SRE_TCPM_DIR_KARN_LSB     64
`define SRE_TCPM_DIR_KARN_BIT     96
`define SRE_TCPM_DIR_DATA_BIT     97
`define SRE_TCPM_DIR_ACKED_BIT    98
`define SRE_TCPM_DIR_FIN_BIT      99

// -----------------------------------------------------------------------------
// Tracker slot
// -----------------------------------------------------------------------------
`define SRE_TCPM_SLOT_W           128
`define SRE_TCPM_SLOT_VALID_BIT   0
`define SRE_TCPM_SLOT_TAG_LSB     1
`define SRE_TCPM_SLOT_END_LSB     33
`define SRE_TCPM_SLOT_TIME_LSB    65
`define SRE_TCPM_SLOT_USED_W      106

// -----------------------------------------------------------------------------
// Pipeline timing
// -----------------------------------------------------------------------------
// Cycles from the hash output (HS) to the registered connection decision and
// to the registered tracker decision, and from a record's handshake to its
// event on m_axis_evt with an empty FIFO and m_axis_evt_tready high.
`define SRE_TCPM_HS_TO_CD         4
`define SRE_TCPM_HS_TO_KD         5
`define SRE_TCPM_EVT_LATENCY      11

// -----------------------------------------------------------------------------
// Register map (byte addresses)
// -----------------------------------------------------------------------------
`define SRE_TCPM_CSR_ADDR_W       12
`define SRE_TCPM_ID_VALUE         32'h5443_504D
`define SRE_TCPM_VERSION_VALUE    32'h0001_0000
`define SRE_TCPM_IDLE_RESET       32'h0010_0000
`define SRE_TCPM_SAMPLE_RESET     32'h0001_0000

`define SRE_TCPM_REG_ID           12'h000
`define SRE_TCPM_REG_VERSION      12'h004
`define SRE_TCPM_REG_CTRL         12'h008
`define SRE_TCPM_REG_STATUS       12'h00C
`define SRE_TCPM_REG_IDLE_TIMEOUT 12'h010
`define SRE_TCPM_REG_SAMPLE_TIMEOUT 12'h014
`define SRE_TCPM_REG_GEOMETRY     12'h018
`define SRE_TCPM_REG_CNT_BASE     12'h100

// control and status bits
`define SRE_TCPM_CTRL_ENABLE_BIT  0
`define SRE_TCPM_STAT_READY_BIT   0
`define SRE_TCPM_STAT_ENABLED_BIT 1

// geometry register fields
`define SRE_TCPM_GEO_CONN_LSB     0
`define SRE_TCPM_GEO_SLOTS_LSB    8
`define SRE_TCPM_GEO_EVT_LSB      16

// counter indices (each counter is a LO/HI pair at CNT_BASE + 8 * index)
`define SRE_TCPM_CNT_RECORDS      0
`define SRE_TCPM_CNT_TCP          1
`define SRE_TCPM_CNT_HELD         2
`define SRE_TCPM_CNT_INSTALLS     3
`define SRE_TCPM_CNT_REPLACEMENTS 4
`define SRE_TCPM_CNT_UNTRACKED    5
`define SRE_TCPM_CNT_SAMPLES      6
`define SRE_TCPM_CNT_RETRANS      7
`define SRE_TCPM_CNT_DUP_ACKS     8
`define SRE_TCPM_CNT_COLLISIONS   9
`define SRE_TCPM_CNT_DROPPED      10
`define SRE_TCPM_COUNTERS         11

`endif
