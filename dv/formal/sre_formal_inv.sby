# =============================================================================
# sre_formal_inv.sby : row sum composition and estimate bound tasks
# =============================================================================
[tasks]
row_sum        prove_rows
row_sum_bmc    bmc_rows
estimate       prove_estimate
row_sum_cover  covers rows_cover
estimate_cover covers estimate_cover

[options]
prove_rows: mode prove
prove_rows: depth 4
bmc_rows: mode bmc
bmc_rows: depth 20
prove_estimate: mode prove
prove_estimate: depth 2
covers: mode cover
rows_cover: depth 13
estimate_cover: depth 24
prove_rows: timeout 1200
prove_estimate: timeout 1200
covers: timeout 1200
bmc_rows: timeout 5400

# bitwuzla closes the estimate induction about ten times faster than yices
[engines]
prove_rows: smtbmc yices
bmc_rows: smtbmc yices
prove_estimate: smtbmc bitwuzla
covers: smtbmc yices

[script]
row_sum:        read_slang -f sre_formal_inv.f -G PART=0 -G HEAVY_HALF_PROVED=1
row_sum_bmc:    read_slang -f sre_formal_inv.f -G PART=0
estimate:       read_slang -f sre_formal_inv.f -G PART=1
row_sum_cover:  read_slang -f sre_formal_inv.f -G PART=0 -G COVERS=1
estimate_cover: read_slang -f sre_formal_inv.f -G PART=1 -G COVERS=1
prep -top sre_formal_inv
memory_map -formal
opt_clean

[files]
rtl/sre_defs.vh
rtl/common/sre_ram_1r1w.v
rtl/common/sre_fifo.v
rtl/core/sre_heavy_fetch.v
rtl/core/sre_heavy_order.v
rtl/core/sre_heavy_tests.v
rtl/core/sre_heavy_decide.v
rtl/core/sre_heavy_store.v
rtl/core/sre_heavy.v
rtl/core/sre_light_row.v
rtl/core/sre_light.v
rtl/core/sre_query.v
dv/formal/sre_formal_inv.sv
dv/formal/sre_formal_inv.f
