// =============================================================================
// sre.f : RTL file list in compile order
// =============================================================================
+incdir+rtl

// shared modules
rtl/common/sre_ram_1r1w.v
rtl/common/sre_fifo.v
rtl/common/sre_fifo_ram.v
rtl/common/sre_skid_buffer.v

// core units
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
