// =============================================================================
// sre_formal_order.f : files of the query-order proof, as sby copies them
// =============================================================================
--top sre_formal_order
+incdir+.
sre_ram_1r1w.v
sre_fifo.v
sre_fifo_ram.v
sre_skid_buffer.v
sre_ingress.v
sre_hash.v
sre_heavy_fetch.v
sre_heavy_order.v
sre_heavy_tests.v
sre_heavy_decide.v
sre_heavy_store.v
sre_heavy.v
sre_light_row.v
sre_light.v
sre_query.v
sre_epoch.v
sre_export_stream.v
sre_export_writer.v
sre_export_sweep.v
sre_export.v
sre_csr.v
sre_top.v
sre_formal_order.sv
