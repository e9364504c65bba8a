// =============================================================================
// sre_formal_light.f : files of the light part proofs, as sby copies them
// =============================================================================
--top sre_formal_light
+incdir+.
sre_ram_1r1w.v
sre_light_row.v
sre_light.v
sre_formal_light.sv
