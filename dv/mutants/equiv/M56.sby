# =============================================================================
# M56.sby : event unit against mutant M56
# =============================================================================
# MUTANT_SOURCE names the mutant copy, whose module is renamed
# sre_tcpm_event_mutant. The event FIFO is four words deep, so its RAM is
# flops instead of macro tiles.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16
timeout 1200

[engines]
smtbmc yices

[script]
read_slang +incdir+. --top sre_tcpm_event_miter -G EVT_DEPTH=4 sre_ram_1r1w.v sre_fifo_ram.v sre_tcpm_event.v sre_tcpm_event_mutant.v sre_tcpm_event_miter.sv
prep -top sre_tcpm_event_miter
memory_map -formal
opt_clean

[files]
rtl/sre_defs.vh
rtl/sre_tcpm_defs.vh
rtl/common/sre_ram_1r1w.v
rtl/common/sre_fifo_ram.v
rtl/tcpm/sre_tcpm_event.v
sre_tcpm_event_mutant.v $MUTANT_SOURCE
dv/mutants/equiv/sre_tcpm_event_miter.sv
