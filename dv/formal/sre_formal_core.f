// =============================================================================
// sre_formal_core.f : files of the core unit proofs, as sby copies them
// =============================================================================
--top sre_formal_core
+incdir+.
sre_ram_1r1w.v
sre_fifo.v
sre_skid_buffer.v
sre_heavy_fetch.v
sre_heavy_order.v
sre_heavy_tests.v
sre_heavy_decide.v
sre_heavy_store.v
sre_heavy.v
sre_light_row.v
sre_light.v
sre_query.v
sre_formal_core.sv
