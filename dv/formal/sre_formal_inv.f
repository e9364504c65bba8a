// =============================================================================
// sre_formal_inv.f : files of the row sum and estimate proofs, as sby copies them
// =============================================================================
--top sre_formal_inv
+incdir+.
sre_ram_1r1w.v
sre_fifo.v
sre_heavy_fetch.v
sre_heavy_order.v
sre_heavy_tests.v
sre_heavy_decide.v
sre_heavy_store.v
sre_heavy.v
sre_light_row.v
sre_light.v
sre_query.v
sre_formal_inv.sv
