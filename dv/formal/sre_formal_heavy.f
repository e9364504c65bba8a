// =============================================================================
// sre_formal_heavy.f : files of the heavy part proof, as sby copies them
// =============================================================================
--top sre_formal_heavy
+incdir+.
sre_ram_1r1w.v
sre_heavy_fetch.v
sre_heavy_order.v
sre_heavy_tests.v
sre_heavy_decide.v
sre_heavy_store.v
sre_heavy.v
sre_formal_heavy.sv
