# =============================================================================
# sre_formal_core.sby : proof and cover tasks of the core units
# =============================================================================
[tasks]
packet            ci bmc free ops
bytes             ci bmc free ops
prefixed          deep bmc shapes ops
reinstall         ci bmc shapes tables
evict_query       ci bmc shapes ops
evict_bytes       ci bmc shapes tables
cover             ci covers
reinstall_cover   ci covers shapes
packet_cover      ci covers free
bytes_cover       ci covers free
evict_query_cover ci covers shapes
evict_bytes_cover ci covers shapes
packet3           deep bmc free ops
mixed             deep bmc free ops
packet_tables     deep bmc free tables
bytes_tables      deep bmc free tables
reinstall_bytes   deep bmc shapes tables
one_bucket        deep bmc shapes tables
state             deep bmc readback tables
state_bytes       deep bmc readback tables
state_cover       deep covers readback

[options]
bmc: mode bmc
covers: mode cover
free: depth 26
shapes: depth 29
cover: depth 32
readback: depth 36
ci: timeout 2400
deep: timeout 3600

# bitwuzla proves the 128-bit key fields of the table checks far faster
[engines]
ops: smtbmc yices
covers: smtbmc yices
tables: smtbmc bitwuzla

[script]
packet:            read_slang -f sre_formal_core.f -G COUNT_MODES=0 -G MAX_OPS=2 -G LAST_OP_STEP=15 -G CHECK_TABLES=0
bytes:             read_slang -f sre_formal_core.f -G COUNT_MODES=1 -G MAX_OPS=2 -G LAST_OP_STEP=15 -G CHECK_TABLES=0
prefixed:          read_slang -f sre_formal_core.f -G COUNT_MODES=0 -G SHAPE=6 -G MAX_OPS=4 -G LAST_OP_STEP=17 -G CHECK_TABLES=0
reinstall:         read_slang -f sre_formal_core.f -G COUNT_MODES=0 -G SHAPE=4 -G LAST_OP_STEP=40
evict_query:       read_slang -f sre_formal_core.f -G COUNT_MODES=0 -G SHAPE=5 -G LAST_OP_STEP=40 -G CHECK_TABLES=0
evict_bytes:       read_slang -f sre_formal_core.f -G COUNT_MODES=1 -G SHAPE=2 -G LAST_OP_STEP=40
cover:             read_slang -f sre_formal_core.f -G COUNT_MODES=2 -G WIDE_PACKETS=1 -G MAX_OPS=8 -G LAST_OP_STEP=24 -G CHECK_TABLES=0
reinstall_cover:   read_slang -f sre_formal_core.f -G COUNT_MODES=0 -G SHAPE=4 -G LAST_OP_STEP=40 -G CHECK_TABLES=0
packet_cover:      read_slang -f sre_formal_core.f -G COUNT_MODES=0 -G MAX_OPS=2 -G LAST_OP_STEP=15 -G CHECK_TABLES=0 -G RESULT_COVER=1
bytes_cover:       read_slang -f sre_formal_core.f -G COUNT_MODES=1 -G MAX_OPS=2 -G LAST_OP_STEP=15 -G CHECK_TABLES=0 -G RESULT_COVER=1
evict_query_cover: read_slang -f sre_formal_core.f -G COUNT_MODES=0 -G SHAPE=5 -G LAST_OP_STEP=40 -G CHECK_TABLES=0 -G RESULT_COVER=1
evict_bytes_cover: read_slang -f sre_formal_core.f -G COUNT_MODES=1 -G SHAPE=2 -G LAST_OP_STEP=40 -G CHECK_TABLES=0 -G RESULT_COVER=1
packet3:           read_slang -f sre_formal_core.f -G COUNT_MODES=0 -G MAX_OPS=3 -G LAST_OP_STEP=15 -G CHECK_TABLES=0
mixed:             read_slang -f sre_formal_core.f -G COUNT_MODES=2 -G WIDE_PACKETS=1 -G MAX_OPS=2 -G LAST_OP_STEP=15 -G CHECK_TABLES=0
packet_tables:     read_slang -f sre_formal_core.f -G COUNT_MODES=0 -G MAX_OPS=2 -G LAST_OP_STEP=15 -G CHECK_OPS=0
bytes_tables:      read_slang -f sre_formal_core.f -G COUNT_MODES=1 -G MAX_OPS=2 -G LAST_OP_STEP=15 -G CHECK_OPS=0
reinstall_bytes:   read_slang -f sre_formal_core.f -G COUNT_MODES=1 -G SHAPE=1 -G LAST_OP_STEP=40
one_bucket:        read_slang -f sre_formal_core.f -G COUNT_MODES=1 -G SHAPE=3 -G LAST_OP_STEP=40
state:             read_slang -f sre_formal_core.f -G COUNT_MODES=0 -G SHAPE=4 -G LAST_OP_STEP=40 -G CHECK_OPS=0
state_bytes:       read_slang -f sre_formal_core.f -G COUNT_MODES=1 -G SHAPE=1 -G LAST_OP_STEP=40 -G CHECK_OPS=0
state_cover:       read_slang -f sre_formal_core.f -G COUNT_MODES=0 -G SHAPE=4 -G LAST_OP_STEP=40 -G CHECK_OPS=0 -G CHECK_TABLES=0 -G READBACK_COVER=1
prep -top sre_formal_core
memory_map -formal
opt_clean

[files]
rtl/sre_defs.vh
rtl/common/sre_ram_1r1w.v
rtl/common/sre_fifo.v
rtl/common/sre_skid_buffer.v
rtl/core/sre_heavy_fetch.v
rtl/core/sre_heavy_order.v
rtl/core/sre_heavy_tests.v
rtl/core/sre_heavy_decide.v
rtl/core/sre_heavy_store.v
rtl/core/sre_heavy.v
rtl/core/sre_light_row.v
rtl/core/sre_light.v
rtl/core/sre_query.v
dv/formal/sre_formal_core.sv
dv/formal/sre_formal_core.f
