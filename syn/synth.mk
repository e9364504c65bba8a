# =============================================================================
# synth.mk : full-size synthesis and slow-corner timing
# =============================================================================

SYNTH_BUILD   := $(abspath $(BUILD))/synth
SYNTH_CONFIG  := $(CURDIR)/syn/config.mk
SYNTH_THREADS ?= 4
STA           ?= sta

SYNTH_RESULTS := $(SYNTH_BUILD)/results/asap7/sre/base
ORFS_MAKE      = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
                 DESIGN_CONFIG=$(SYNTH_CONFIG) WORK_HOME=$(SYNTH_BUILD) NUM_CORES=$(SYNTH_THREADS)$(synth_top_arg)

# Every line that the summary must hold
SYNTH_TOTALS := 'Standard cells' 'Macros' 'WNS' 'TNS' 'Failing endpoints'
SYNTH_GROUPS := u_ingress u_hash u_heavy u_heavy.fetch u_heavy.decide u_heavy.store \
                u_light u_query u_epoch u_export u_csr heavy_tile_mux light_tile_mux outputs

# -----------------------------------------------------------------------------
# TCP monitor
# -----------------------------------------------------------------------------
# synth-tcpm runs the same recipe on sre_tcpm_top in a folder of its own. The
# full sizes are read from config.mk. The connection table holds 256-bit
# entries in four tile columns, a tracker bank 128-bit slots in two and the
# event FIFO 512-bit events in eight, each 128 words deep.
synth_top_arg  = $(if $(SYNTH_TOP), SYNTH_TOP=$(SYNTH_TOP))
synth_sta_env  = $(if $(SYNTH_TOP),SYNTH_TOP=$(SYNTH_TOP) SYNTH_MACROS=$(SYNTH_MACROS) )
tcpm_size      = $(shell sed -n 's/^TCPM_$(1) *:= *\([0-9]*\).*/\1/p' $(SYNTH_CONFIG))
tcpm_tile_rows = (($(call tcpm_size,$(1)) + 127) / 128)

synth-tcpm: SYNTH_TOP     := sre_tcpm_top
synth-tcpm: SYNTH_BUILD   := $(abspath $(BUILD))/synth_tcpm
synth-tcpm: SYNTH_RESULTS  = $(SYNTH_BUILD)/results/asap7/sre_tcpm/base
synth-tcpm: SYNTH_MACROS   = $(shell echo $$(( 4 * $(call tcpm_tile_rows,CONN_ENTRIES) + \
                               2 * 2 * $(call tcpm_tile_rows,TRACK_SLOTS) + \
                               8 * $(call tcpm_tile_rows,EVT_DEPTH) )))
synth-tcpm: SYNTH_GROUPS  := u_ingress u_hash u_conn u_track u_event u_csr \
                             conn_tile_mux track_tile_mux outputs

.PHONY: synth synth-tcpm

synth synth-tcpm:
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
	SRE_SYN_DIR=$(CURDIR)/syn \
	SYNTH_OUT=$(SYNTH_BUILD) \
	  $(synth_sta_env)$(STA) -no_init -no_splash -exit syn/timing.tcl > $(SYNTH_BUILD)/sta.log 2>&1 \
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
