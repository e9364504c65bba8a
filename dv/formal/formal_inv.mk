# =============================================================================
# formal_inv.mk : row sum composition and estimate bound proofs
# =============================================================================
# Included from formal.mk, which gives SBY, FORMAL_DIR and sby_task.

FORMAL_INV_SBY   := dv/formal/sre_formal_inv.sby
FORMAL_INV_DEPS  := $(FORMAL_INV_SBY) dv/formal/sre_formal_inv.sv dv/formal/sre_formal_inv.f \
                    $(filter rtl/common/sre_ram_1r1w.v rtl/common/sre_fifo.v rtl/core/sre_heavy% \
                      rtl/core/sre_light% rtl/core/sre_query%,$(RTL_SOURCES)) $(HEADERS)
FORMAL_INV_TASKS := row_sum row_sum_bmc estimate row_sum_cover estimate_cover

.PHONY: $(addprefix formal-inv_,$(FORMAL_INV_TASKS))

$(addprefix formal-inv_,$(FORMAL_INV_TASKS)): formal-inv_%: $(FORMAL_INV_DEPS)
	$(call sby_task,$(FORMAL_INV_SBY),$*,inv_$*)
