// =============================================================================
// sre_defs.vh : shared widths, fields and encodings
// =============================================================================
`ifndef SRE_DEFS_VH
`define SRE_DEFS_VH

// -----------------------------------------------------------------------------
// Stream ports
// -----------------------------------------------------------------------------
`define SRE_REC_W               384
`define SRE_QRY_W               144
`define SRE_RSP_W               128
`define SRE_KEY_W               128
`define SRE_TAG_W               16

// record beat fields
`define SRE_REC_SRC_LSB         0
`define SRE_REC_DST_LSB         128
`define SRE_REC_SPORT_LSB       256
`define SRE_REC_DPORT_LSB       272
`define SRE_REC_PROTO_LSB       288
`define SRE_REC_LEN_LSB         296
`define SRE_REC_VER_LSB         312
`define SRE_ADDR_W              128
`define SRE_PORT_W              16
`define SRE_PROTO_W             8
`define SRE_LEN_W               16
`define SRE_VER_W               4

// query beat fields
`define SRE_QRY_KEY_LSB         0
`define SRE_QRY_TAG_LSB         128

// response beat fields
`define SRE_RSP_TAG_LSB         0
`define SRE_RSP_EST_LSB         16
`define SRE_RSP_FOUND_BIT       56
`define SRE_RSP_FLAG_BIT        57
`define SRE_RSP_MODE_BIT        58
`define SRE_RSP_EPOCH_LSB       64
`define SRE_RSP_GEN_LSB         96
`define SRE_EST_W               40

// -----------------------------------------------------------------------------
// Modes
// -----------------------------------------------------------------------------
`define SRE_KEY_MODE_W          2
`define SRE_KEY_MODE_V4_TUPLE   2'd0
`define SRE_KEY_MODE_V6_PREFIX  2'd1
`define SRE_KEY_MODE_SRC        2'd2
`define SRE_KEY_MODE_DST        2'd3
`define SRE_COUNT_PACKETS       1'b0
`define SRE_COUNT_BYTES         1'b1
`define SRE_LAMBDA_W            3
`define SRE_LAMBDA_LOG2_MIN     3'd1
`define SRE_LAMBDA_LOG2_MAX     3'd5

// increments
`define SRE_INC_W               16
`define SRE_UNITS_W             11
`define SRE_ROUND_W             6

// -----------------------------------------------------------------------------
// Sizes
// -----------------------------------------------------------------------------
// Defaults of the size parameters of sre_top and of the units under it. Every
// width that follows from a size is taken from the macros below, with the
// module's own parameters as arguments.
`define SRE_HEAVY_TABLES        4
`define SRE_HEAVY_DEPTH         2048
`define SRE_LIGHT_COUNTERS      65536
`define SRE_LIGHT_ROWS          2
`define SRE_LIGHT_PER_WORD      8

// matrix word index between the CSR block and the hash unit, wide enough for
// the 304 words of the default size at every size
`define SRE_MATRIX_INDEX_W      9

`define SRE_HEAVY_IDX_W(depth)              $clog2(depth)
`define SRE_LIGHT_IDX_W(counters)           $clog2(counters)
`define SRE_LIGHT_DEPTH(counters)           ((counters) / `SRE_LIGHT_PER_WORD)
`define SRE_MAINT_ADDR_W(counters)          $clog2((counters) / `SRE_LIGHT_PER_WORD)
`define SRE_ZERO_COUNT_W(counters)          ($clog2(counters) + 1)
`define SRE_HASH_COLS(tables, depth, counters) \
    ((tables) * $clog2(depth) + `SRE_LIGHT_ROWS * $clog2(counters))
`define SRE_MATRIX_W(tables, depth, counters) \
    (`SRE_HASH_COLS(tables, depth, counters) * `SRE_KEY_W)
`define SRE_MATRIX_WORDS(tables, depth, counters) \
    (`SRE_HASH_COLS(tables, depth, counters) * `SRE_KEY_W / 32)
`define SRE_HEAVY_AREA_BYTES(tables, depth) ((tables) * (depth) * 32)
`define SRE_LIGHT_AREA_BYTES(counters)      (`SRE_LIGHT_ROWS * (counters))

// supported sizes
`define SRE_TABLES_SUPPORTED(tables)        (((tables) == 2) || ((tables) == 4))
`define SRE_DEPTH_SUPPORTED(depth) \
    (((depth) >= 4) && ((depth) <= 2048) && (((depth) & ((depth) - 1)) == 0))
`define SRE_COUNTERS_SUPPORTED(counters) \
    (((counters) >= 64) && ((counters) <= 65536) && (((counters) & ((counters) - 1)) == 0))
`define SRE_SIZES_SUPPORTED(tables, depth, counters) \
    (`SRE_TABLES_SUPPORTED(tables) && `SRE_DEPTH_SUPPORTED(depth) && \
     `SRE_COUNTERS_SUPPORTED(counters) && ((counters) >= 8 * (depth)))

// -----------------------------------------------------------------------------
// Heavy bucket word
// -----------------------------------------------------------------------------
`define SRE_BUCKET_W            256
`define SRE_VOTE_W              36
`define SRE_VOTE_MAX            36'hF_FFFF_FFFF
`define SRE_THRESH_W            41
`define SRE_BKT_KEY_LSB         0
`define SRE_BKT_VPLUS_LSB       128
`define SRE_BKT_VMINUS_LSB      164
`define SRE_BKT_FLAG_BIT        200
`define SRE_BKT_VALID_BIT       201
`define SRE_BKT_LIDX0_LSB       202
`define SRE_BKT_LIDX1_LSB       218

// -----------------------------------------------------------------------------
// Light rows
// -----------------------------------------------------------------------------
`define SRE_LIGHT_WORD_W        64
`define SRE_LIGHT_MIN_W         16
`define SRE_TALLY_W             48

// -----------------------------------------------------------------------------
// Banks, maintenance and pipeline timing
// -----------------------------------------------------------------------------
`define SRE_BANKS                     2
`define SRE_RAM_RD_LATENCY            2
`define SRE_RAM_RD_LATENCY_REGISTERED 3
`define SRE_MAINT_RD_LATENCY          3
`define SRE_HEAVY_LATENCY             5
`define SRE_LIGHT_LATENCY             5
`define SRE_DRAIN_CYCLES              16

// -----------------------------------------------------------------------------
// Epochs and totals
// -----------------------------------------------------------------------------
`define SRE_EPOCH_W             32
`define SRE_GEN_W               16
`define SRE_TOTAL_W             32
`define SRE_BYTES_W             48
`define SRE_COUNTER_W           48

// -----------------------------------------------------------------------------
// Export
// -----------------------------------------------------------------------------
`define SRE_AXI_ADDR_W          64
`define SRE_AXI_DATA_W          512
`define SRE_AXI_STRB_W          64
`define SRE_AXI_ID_W            4
`define SRE_AXI_LEN_W           8
`define SRE_RING_IDX_W          16
`define SRE_COMP_BYTES          64

// completion record fields (bit offsets in the 512-bit beat)
`define SRE_CMP_EPOCH_LSB       0
`define SRE_CMP_GEN_LSB         32
`define SRE_CMP_KEY_MODE_LSB    48
`define SRE_CMP_COUNT_MODE_BIT  50
`define SRE_CMP_LAMBDA_LSB      51
`define SRE_CMP_LIGHT_BIT       56
`define SRE_CMP_ERROR_BIT       57
`define SRE_CMP_ZERO0_LSB       64
`define SRE_CMP_ZERO1_LSB       96
`define SRE_CMP_RECORDS_LSB     128
`define SRE_CMP_FILTERED_LSB    160
`define SRE_CMP_EVICTIONS_LSB   192
`define SRE_CMP_BYTES_LSB       256
`define SRE_CMP_LOST0_LSB       320
`define SRE_CMP_LOST1_LSB       384
`define SRE_CMP_ROUND_LSB       448

// AXI responses
`define SRE_RESP_OKAY           2'b00
`define SRE_RESP_SLVERR         2'b10
`define SRE_RESP_DECERR         2'b11

// -----------------------------------------------------------------------------
// Register map (byte addresses)
// -----------------------------------------------------------------------------
`define SRE_CSR_ADDR_W          12
`define SRE_ID_VALUE            32'h5352_4553
`define SRE_VERSION_VALUE       32'h0001_0000

`define SRE_REG_ID              12'h000
`define SRE_REG_VERSION         12'h004
`define SRE_REG_CTRL            12'h008
`define SRE_REG_STATUS          12'h00C
`define SRE_REG_EPOCH           12'h010
`define SRE_REG_IRQ_STATUS      12'h014
`define SRE_REG_IRQ_ENABLE      12'h018
`define SRE_REG_IRQ_PENDING     12'h01C
`define SRE_REG_CFG_MODE        12'h020
`define SRE_REG_CFG_EPOCH_LEN   12'h024
`define SRE_REG_ACT_MODE        12'h028
`define SRE_REG_ACT_EPOCH_LEN   12'h02C
`define SRE_REG_GEOMETRY        12'h030
`define SRE_REG_SLOT_BASE_LO    12'h040
`define SRE_REG_SLOT_BASE_HI    12'h044
`define SRE_REG_SLOT_STRIDE     12'h048
`define SRE_REG_RING_COUNT      12'h04C
`define SRE_REG_COMP_BASE_LO    12'h050
`define SRE_REG_COMP_BASE_HI    12'h054
`define SRE_REG_PRODUCER        12'h058
`define SRE_REG_CONSUMER        12'h05C
`define SRE_REG_FAIL_EPOCH      12'h060
`define SRE_REG_FAIL_SLOT       12'h064
`define SRE_REG_CLOSED_EPOCH    12'h070
`define SRE_REG_CLOSED_RECORDS  12'h074
`define SRE_REG_CLOSED_FILTERED 12'h078
`define SRE_REG_CLOSED_BYTES_LO 12'h07C
`define SRE_REG_CLOSED_BYTES_HI 12'h080
`define SRE_REG_CNT_BASE        12'h100
`define SRE_REG_MATRIX_BASE     12'h400

// counter indices (each counter is a LO/HI pair at CNT_BASE + 8 * index)
`define SRE_CNT_RECORDS         0
`define SRE_CNT_FILTERED        1
`define SRE_CNT_QUERIES         2
`define SRE_CNT_EVICTIONS       3
`define SRE_CNT_VPLUS_SAT       4
`define SRE_CNT_LIGHT_SAT       5
`define SRE_CNT_DEFERRED        6
`define SRE_CNT_EXPORTED        7
`define SRE_CNT_DROPPED         8
`define SRE_CNT_EXPORT_ERRORS   9
`define SRE_COUNTERS            10

// control bits
`define SRE_CTRL_SWAP_BIT       0
`define SRE_CTRL_ARM_BIT        1
`define SRE_CTRL_EXPORT_EN_BIT  2
`define SRE_CTRL_LIGHT_EN_BIT   3

// status bits
`define SRE_STAT_READY_BIT      0
`define SRE_STAT_BANK_BIT       1
`define SRE_STAT_PENDING_BIT    2
`define SRE_STAT_BUSY_BIT       3
`define SRE_STAT_ARMED_BIT      4
`define SRE_STAT_WAITING_BIT    5
`define SRE_STAT_GEN_LSB        16

// interrupt causes
`define SRE_IRQ_W               4
`define SRE_IRQ_EPOCH_CLOSED    0
`define SRE_IRQ_EXPORT_DONE     1
`define SRE_IRQ_DATA_ERROR      2
`define SRE_IRQ_COMP_ERROR      3

// geometry register fields
`define SRE_GEO_TABLES_LSB      0
`define SRE_GEO_DEPTH_LOG2_LSB  8
`define SRE_GEO_LIGHT_LOG2_LSB  16

// configuration mode register fields
`define SRE_CFG_KEY_MODE_LSB    0
`define SRE_CFG_COUNT_MODE_BIT  2
`define SRE_CFG_LAMBDA_LSB      4

`endif
