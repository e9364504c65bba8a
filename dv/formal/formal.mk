# =============================================================================
# formal.mk : SymbiYosys proofs of the sketch
# =============================================================================
# Included from the top Makefile. make formal runs the CI set of proofs and
# covers, FORMAL_JOBS at a time. make formal-deep runs the long bounded check
# of the composed row sum and the bounded core tasks from reset, which stay
# out of CI. Each task passes only when sby ends with PASS, so a failed,
# undecided or timed-out proof fails the target.

SBY         ?= sby
FORMAL_DIR  := $(BUILD)/formal
FORMAL_JOBS ?= 4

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

include dv/formal/formal_heavy.mk
include dv/formal/formal_light.mk
include dv/formal/formal_inv.mk

# -----------------------------------------------------------------------------
# Core and order harnesses
# -----------------------------------------------------------------------------
FORMAL_CORE_SBY  := dv/formal/sre_formal_core.sby
FORMAL_ORDER_SBY := dv/formal/sre_formal_order.sby
FORMAL_CORE_DEPS := $(FORMAL_CORE_SBY) dv/formal/sre_formal_core.sv dv/formal/sre_formal_core.f \
                    $(filter rtl/common/% rtl/core/sre_heavy% rtl/core/sre_light% rtl/core/sre_query%, \
                      $(RTL_SOURCES)) $(HEADERS)
FORMAL_ORDER_DEPS := $(FORMAL_ORDER_SBY) dv/formal/sre_formal_order.sv \
                     dv/formal/sre_formal_order.f $(RTL_SOURCES) $(HEADERS)

# The core tasks start from reset and a clear and reach at most a few
# operations. The proofs from an arbitrary state cover what they check except
# the heavy clear, so core_reinstall, which clears both banks and then checks
# every table word, stays in CI and the others run only in make formal-deep.
FORMAL_CORE_TASKS := packet bytes reinstall evict_query evict_bytes cover reinstall_cover \
                     packet_cover bytes_cover evict_query_cover evict_bytes_cover packet3 prefixed \
                     mixed packet_tables bytes_tables reinstall_bytes one_bucket state state_bytes \
                     state_cover

# -----------------------------------------------------------------------------
# Task sets
# -----------------------------------------------------------------------------
# Tasks that fail on the current design, listed in the README as known
# issues. make formal leaves them out, and each still runs by its own target.
FORMAL_KNOWN_FAIL :=

# The heavy fragment names its CI and deep tasks, and every light task runs
# in CI. Longest first, so the job slots stay busy.
FORMAL_ALL_CI     := $(addprefix heavy_,$(FORMAL_HEAVY_CI)) core_reinstall order order_cover \
                     $(addprefix light_,$(FORMAL_LIGHT_TASKS)) inv_row_sum order_prove inv_estimate \
                     inv_row_sum_cover inv_estimate_cover
FORMAL_CI_TASKS   := $(filter-out $(FORMAL_KNOWN_FAIL),$(FORMAL_ALL_CI))
FORMAL_DEEP_TASKS := inv_row_sum_bmc $(addprefix heavy_,$(FORMAL_HEAVY_DEEP)) \
                     $(addprefix core_,$(filter-out reinstall,$(FORMAL_CORE_TASKS)))

.PHONY: formal formal-deep formal-tasks formal-deep-tasks
.PHONY: $(addprefix formal-,$(FORMAL_DEEP_TASKS) order order_prove order_cover)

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

$(addprefix formal-core_,$(FORMAL_CORE_TASKS)): formal-core_%: $(FORMAL_CORE_DEPS)
	$(call sby_task,$(FORMAL_CORE_SBY),$*,core_$*)

formal-order formal-order_prove formal-order_cover: formal-%: $(FORMAL_ORDER_DEPS)
	$(call sby_task,$(FORMAL_ORDER_SBY),$*,$*)
