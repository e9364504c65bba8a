# =============================================================================
# size_check.mk : unsupported sketch sizes stop lint and synthesis
# =============================================================================
# Outside CI. An unsupported size must stop Verilator lint, slang and the
# read_slang front end of the OpenROAD flow with a log that names
# <unit>_size_not_supported, and the supported size must pass all three.

SIZE_CHECK_DIR := $(BUILD)/size_check

# -----------------------------------------------------------------------------
# Units and sizes
# -----------------------------------------------------------------------------
SIZE_CHECK_UNITS := sre_top sre_hash sre_csr sre_heavy sre_light sre_export sre_epoch

size_params_sre_top    := HEAVY_TABLES HEAVY_DEPTH LIGHT_COUNTERS
size_params_sre_hash   := HEAVY_TABLES HEAVY_DEPTH LIGHT_COUNTERS
size_params_sre_csr    := HEAVY_TABLES HEAVY_DEPTH LIGHT_COUNTERS
size_params_sre_heavy  := HEAVY_TABLES HEAVY_DEPTH LIGHT_COUNTERS
size_params_sre_light  := LIGHT_COUNTERS
size_params_sre_export := HEAVY_TABLES HEAVY_DEPTH LIGHT_COUNTERS
size_params_sre_epoch  := HEAVY_DEPTH LIGHT_COUNTERS

# Sizes of one case are joined by colons, and parameters left out keep their
# defaults. Counters 128 at depth 32 break only the rule of eight counters per
# bucket.
SIZE_CHECK_UNSUPPORTED := HEAVY_TABLES=3 \
                          HEAVY_DEPTH=96 \
                          HEAVY_DEPTH=4096 \
                          HEAVY_DEPTH=32:LIGHT_COUNTERS=128 \
                          LIGHT_COUNTERS=131072
SIZE_CHECK_SUPPORTED   := HEAVY_TABLES=4 HEAVY_DEPTH=128 LIGHT_COUNTERS=1024

# A case is run on a unit only when the unit declares every parameter it sets.
size_space      := $(subst ,, )
size_names       = $(foreach size,$(subst :, ,$(1)),$(firstword $(subst =, ,$(size))))
size_fits        = $(if $(filter-out $(size_params_$(1)),$(call size_names,$(2))),,$(2))
size_good        = $(subst $(size_space),:,$(strip \
                     $(filter $(addsuffix =%,$(size_params_$(1))),$(SIZE_CHECK_SUPPORTED))))

# unit/expectation/sizes
SIZE_CHECK_CASES := $(foreach unit,$(SIZE_CHECK_UNITS), \
                      $(foreach size,$(SIZE_CHECK_UNSUPPORTED), \
                        $(if $(call size_fits,$(unit),$(size)),$(unit)/fail/$(size))) \
                      $(unit)/pass/$(call size_good,$(unit)))

SIZE_CHECK_SYNTH_SOURCES := $(filter %.v,$(RTL_SOURCES)) $(BLACKBOXES)
SIZE_CHECK_SLANG_FRONT   := -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions -Irtl

# -----------------------------------------------------------------------------
# size-check
# -----------------------------------------------------------------------------
.PHONY: size-check

size-check:
	@$(call need,$(VERILATOR))
	@$(call need,$(SLANG))
	@$(call need,$(YOSYS))
	@rm -rf $(SIZE_CHECK_DIR)
	@mkdir -p $(SIZE_CHECK_DIR)
	@runs=0; misses=0; \
	for entry in $(SIZE_CHECK_CASES); do \
	  IFS=/ read -r unit expect sizes <<< "$$entry"; \
	  params="-G$${sizes//:/ -G}"; \
	  tag="$${unit}_$${sizes//[:=]/_}"; \
	  for tool in verilator slang yosys; do \
	    log=$(SIZE_CHECK_DIR)/$${tag}_$$tool.log; \
	    status=0; \
	    case $$tool in \
	      verilator) \
	        $(VERILATOR) $(VERILATOR_LINT) --top-module $$unit $$params \
	          -f $(RTL_F) $(SIM_MODELS) > $$log 2>&1 || status=$$?;; \
	      slang) \
	        $(SLANG) $(SLANG_LINT) --top $$unit $$params \
	          -f $(RTL_F) $(SIM_MODELS) > $$log 2>&1 || status=$$?;; \
	      yosys) \
	        $(YOSYS) -p "read_slang $(SIZE_CHECK_SLANG_FRONT) --top $$unit $$params \
	          $(SIZE_CHECK_SYNTH_SOURCES); hierarchy -check -top $$unit" \
	          > $$log 2>&1 || status=$$?;; \
	    esac; \
	    if ! test -r $$log; then \
	      result="no log"; \
	    elif test $$expect = pass; then \
	      if test $$status -eq 0; then result=ok; else result="failed, expected a pass"; fi; \
	    elif test $$status -eq 0; then \
	      result="passed, expected a failure"; \
	    elif ! grep -q "$${unit}_size_not_supported" $$log; then \
	      result="failed without naming $${unit}_size_not_supported"; \
	    else \
	      result=ok; \
	    fi; \
	    runs=$$((runs + 1)); \
	    test "$$result" = ok || misses=$$((misses + 1)); \
	    printf '%-11s %-50s %-10s %-5s %s\n' $$unit "$${sizes//:/ }" $$tool $$expect "$$result"; \
	  done; \
	done; \
	echo "size-check: $$((runs - misses)) of $$runs runs as expected, logs in $(SIZE_CHECK_DIR)"; \
	test $$misses -eq 0
