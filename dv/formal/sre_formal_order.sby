# =============================================================================
# sre_formal_order.sby : query order tasks of sre_top
# =============================================================================
[tasks]
order_prove
order
order_cover

[options]
order_prove: mode prove
order_prove: depth 20
order: mode bmc
order: depth 40
order_cover: mode cover
order_cover: depth 64
timeout 2400

# bitwuzla takes the full-width check to depth 40 in minutes, where yices
# stalls in the last steps
[engines]
order_prove: smtbmc yices
order: smtbmc bitwuzla
order_cover: smtbmc yices

[script]
order_prove: read_slang -f sre_formal_order.f -G TAG_BITS=2 -G FULL_PAYLOAD=0 -G LEMMAS=1
order:       read_slang -f sre_formal_order.f
order_cover: read_slang -f sre_formal_order.f -G FULL_PAYLOAD=0
prep -top sre_formal_order
memory_map -formal
opt_clean

[files]
rtl/sre_defs.vh
rtl/common/sre_ram_1r1w.v
rtl/common/sre_fifo.v
rtl/common/sre_fifo_ram.v
rtl/common/sre_skid_buffer.v
rtl/core/sre_ingress.v
rtl/core/sre_hash.v
rtl/core/sre_heavy_fetch.v
rtl/core/sre_heavy_order.v
rtl/core/sre_heavy_tests.v
rtl/core/sre_heavy_decide.v
rtl/core/sre_heavy_store.v
rtl/core/sre_heavy.v
rtl/core/sre_light_row.v
rtl/core/sre_light.v
rtl/core/sre_query.v
rtl/core/sre_epoch.v
rtl/core/sre_export_stream.v
rtl/core/sre_export_writer.v
rtl/core/sre_export_sweep.v
rtl/core/sre_export.v
rtl/core/sre_csr.v
rtl/core/sre_top.v
dv/formal/sre_formal_order.sv
dv/formal/sre_formal_order.f
