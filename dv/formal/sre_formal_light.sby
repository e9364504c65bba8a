# =============================================================================
# sre_formal_light.sby : light part proof and cover
# =============================================================================
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 12
timeout 1200

[engines]
smtbmc yices

[script]
prove: read_slang -f sre_formal_light.f
cover: read_slang -f sre_formal_light.f -G COVERS=1
prep -top sre_formal_light
memory_map -formal
opt_clean

[files]
rtl/sre_defs.vh
rtl/common/sre_ram_1r1w.v
rtl/core/sre_light_row.v
rtl/core/sre_light.v
dv/formal/sre_formal_light.sv
dv/formal/sre_formal_light.f
