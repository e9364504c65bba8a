# =============================================================================
# synth.mk : full-size synthesis and slow-corner timing
# =============================================================================

SYNTH_BUILD   := $(abspath $(BUILD))/synth
SYNTH_CONFIG  := $(CURDIR)/syn/config.mk
SYNTH_THREADS ?= 4
STA           ?= sta

SYNTH_RESULTS := $(SYNTH_BUILD)/results/asap7/sre/base
ORFS_MAKE      = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
                 DESIGN_CONFIG=$(SYNTH_CONFIG) WORK_HOME=$(SYNTH_BUILD) NUM_CORES=$(SYNTH_THREADS)

# Every line that the summary must hold
SYNTH_TOTALS := 'Standard cells' 'Macros' 'WNS' 'TNS' 'Failing endpoints'
SYNTH_GROUPS := u_ingress u_hash u_heavy u_heavy.fetch u_heavy.decide u_heavy.store \
                u_light u_query u_epoch u_export u_csr heavy_tile_mux light_tile_mux outputs

.PHONY: synth

synth:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" \
	  || { echo "error: FLOW_HOME does not hold OpenROAD-flow-scripts" >&2; exit 1; }
	@for tool in yosys openroad $(STA); do \
	  command -v $$tool >/dev/null 2>&1 \
	    || { echo "error: $$tool is required but was not found" >&2; exit 127; }; \
	done
	@mkdir -p $(SYNTH_BUILD)
	$(ORFS_MAKE) synth
	@test -s $(SYNTH_RESULTS)/1_2_yosys.v || { echo "error: no synthesized netlist" >&2; exit 1; }
	SYNTH_LIBS="$$($(ORFS_MAKE) -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	SYNTH_NETLIST=$(SYNTH_RESULTS)/1_2_yosys.v \
	SYNTH_SDC=$(CURDIR)/syn/constraints.sdc \
	SYNTH_OUT=$(SYNTH_BUILD) \
	  $(STA) -no_init -no_splash -exit syn/timing.tcl > $(SYNTH_BUILD)/sta.log 2>&1 \
	  || { tail -20 $(SYNTH_BUILD)/sta.log >&2; exit 1; }
	@for total in $(SYNTH_TOTALS); do \
	  grep -q "^$$total  *[-0-9]" $(SYNTH_BUILD)/timing_summary.txt \
	    || { echo "error: timing summary lacks $$total" >&2; exit 1; }; \
	done
	@for group in $(SYNTH_GROUPS); do \
	  grep -q "^$$group  *[-0-9.]* .* failing [0-9]*$$" $(SYNTH_BUILD)/timing_summary.txt \
	    || { echo "error: timing summary lacks the worst path of $$group" >&2; exit 1; }; \
	done
	@if grep -qi '^error' $(SYNTH_BUILD)/sta.log; then \
	  grep -i '^error' $(SYNTH_BUILD)/sta.log >&2; exit 1; \
	fi
	@cat $(SYNTH_BUILD)/timing_summary.txt
	@grep -q '^Failing endpoints  0$$' $(SYNTH_BUILD)/timing_summary.txt \
	  || { echo "error: setup paths fail the 2.604 ns clock" >&2; exit 1; }
