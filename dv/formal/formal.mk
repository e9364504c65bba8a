# =============================================================================
# formal.mk : SymbiYosys proofs of the core units and the query order
# =============================================================================
# Included from the top Makefile. make formal runs the CI set of proofs and
# covers, FORMAL_JOBS at a time. make formal-deep runs the deeper set, which
# takes far longer and stays out of CI. Each task passes only when sby ends
# with PASS, so a failed, undecided or timed-out proof fails the target.

SBY         ?= sby
FORMAL_DIR  := $(BUILD)/formal
FORMAL_JOBS ?= 4

FORMAL_CORE_SBY  := dv/formal/sre_formal_core.sby
FORMAL_ORDER_SBY := dv/formal/sre_formal_order.sby
FORMAL_CORE_DEPS := $(FORMAL_CORE_SBY) dv/formal/sre_formal_core.sv dv/formal/sre_formal_core.f \
                    $(filter rtl/common/% rtl/core/sre_heavy% rtl/core/sre_light% rtl/core/sre_query%, \
                      $(RTL_SOURCES)) $(HEADERS)
FORMAL_ORDER_DEPS := $(FORMAL_ORDER_SBY) dv/formal/sre_formal_order.sv \
                     dv/formal/sre_formal_order.f $(RTL_SOURCES) $(HEADERS)

FORMAL_CORE_CI    := packet bytes reinstall evict_query evict_bytes cover reinstall_cover \
                     packet_cover bytes_cover evict_query_cover evict_bytes_cover
FORMAL_CORE_DEEP  := packet3 prefixed mixed packet_tables bytes_tables reinstall_bytes one_bucket \
                     state state_bytes state_cover

# Tasks that fail on the current design, listed in the README as known
# issues. make formal leaves them out, and each still runs by its own target.
FORMAL_KNOWN_FAIL :=

# longest first, so the four job slots stay busy
FORMAL_ALL_CI     := core_packet core_bytes core_reinstall order core_evict_bytes core_evict_query \
                     core_cover core_reinstall_cover core_packet_cover core_bytes_cover \
                     core_evict_bytes_cover core_evict_query_cover order_cover order_prove
FORMAL_CI_TASKS   := $(filter-out $(FORMAL_KNOWN_FAIL),$(FORMAL_ALL_CI))
FORMAL_DEEP_TASKS := $(addprefix core_,$(FORMAL_CORE_DEEP))

.PHONY: formal formal-deep formal-tasks formal-deep-tasks
.PHONY: $(addprefix formal-,$(FORMAL_ALL_CI) $(FORMAL_DEEP_TASKS))

formal:
	@$(call need,$(SBY))
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j $(FORMAL_JOBS) formal-tasks
	@echo "formal: passed $(FORMAL_CI_TASKS)"
	@echo "formal: left out as known failures: $(or $(FORMAL_KNOWN_FAIL),none)"

formal-deep:
	@$(call need,$(SBY))
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j $(FORMAL_JOBS) formal-deep-tasks
	@echo "formal-deep: passed $(FORMAL_DEEP_TASKS)"

formal-tasks: $(addprefix formal-,$(FORMAL_CI_TASKS))

formal-deep-tasks: $(addprefix formal-,$(FORMAL_DEEP_TASKS))

# sby_task: sby file, task name, work folder name
define sby_task
	@mkdir -p $(FORMAL_DIR)
	@rm -rf $(FORMAL_DIR)/$(3)
	@start=$$(date +%s); status=0; \
	  $(SBY) -f $(1) -d $(FORMAL_DIR)/$(3) $(2) > $(FORMAL_DIR)/$(3).log 2>&1 || status=$$?; \
	  grep -E "summary:|DONE" $(FORMAL_DIR)/$(3).log | tail -n 4; \
	  echo "formal $(3): $$(cat $(FORMAL_DIR)/$(3)/status 2>/dev/null || echo ERROR)" \
	    "in $$(( $$(date +%s) - start )) s"; \
	  test $$status -eq 0 && grep -q "^PASS" $(FORMAL_DIR)/$(3)/status
endef

$(addprefix formal-core_,$(FORMAL_CORE_CI) $(FORMAL_CORE_DEEP)): \
formal-core_%: $(FORMAL_CORE_DEPS)
	$(call sby_task,$(FORMAL_CORE_SBY),$*,core_$*)

formal-order formal-order_prove formal-order_cover: formal-%: $(FORMAL_ORDER_DEPS)
	$(call sby_task,$(FORMAL_ORDER_SBY),$*,$*)
