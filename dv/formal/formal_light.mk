# =============================================================================
# formal_light.mk : SymbiYosys proof and cover of the light part
# =============================================================================
# Included from formal.mk, which gives SBY, FORMAL_DIR and sby_task.

FORMAL_LIGHT_SBY   := dv/formal/sre_formal_light.sby
FORMAL_LIGHT_DEPS  := $(FORMAL_LIGHT_SBY) dv/formal/sre_formal_light.sv dv/formal/sre_formal_light.f \
                      $(filter rtl/common/sre_ram_1r1w.v rtl/core/sre_light%,$(RTL_SOURCES)) \
                      $(HEADERS)
FORMAL_LIGHT_TASKS := prove cover

.PHONY: $(addprefix formal-light_,$(FORMAL_LIGHT_TASKS))

$(addprefix formal-light_,$(FORMAL_LIGHT_TASKS)): formal-light_%: $(FORMAL_LIGHT_DEPS)
	$(call sby_task,$(FORMAL_LIGHT_SBY),$*,light_$*)
