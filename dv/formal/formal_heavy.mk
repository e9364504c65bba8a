# =============================================================================
# formal_heavy.mk : SymbiYosys tasks of the heavy part
# =============================================================================
# Included from formal.mk, which gives SBY, FORMAL_DIR and sby_task. The arith
# tasks prove the fetch arithmetic that every sequential task assumes, so a
# sequential result counts only together with all five of them.

FORMAL_HEAVY_SBY   := dv/formal/sre_formal_heavy.sby
FORMAL_HEAVY_DEPS  := $(FORMAL_HEAVY_SBY) dv/formal/sre_formal_heavy.sv dv/formal/sre_formal_heavy.f \
                      $(filter rtl/common/sre_ram_1r1w.v rtl/core/sre_heavy%,$(RTL_SOURCES)) \
                      $(HEADERS)

FORMAL_HEAVY_ARITH := arith_charge arith_grow arith_plain arith_fresh arith_flags
FORMAL_HEAVY_CI    := prove $(FORMAL_HEAVY_ARITH) cover
FORMAL_HEAVY_DEEP  := prove_packets prove_bytes
FORMAL_HEAVY_TASKS := $(FORMAL_HEAVY_CI) $(FORMAL_HEAVY_DEEP)

.PHONY: $(addprefix formal-heavy_,$(FORMAL_HEAVY_TASKS))

$(addprefix formal-heavy_,$(FORMAL_HEAVY_TASKS)): formal-heavy_%: $(FORMAL_HEAVY_DEPS)
	$(call sby_task,$(FORMAL_HEAVY_SBY),$*,heavy_$*)
