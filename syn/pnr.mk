# =============================================================================
# pnr.mk : layout of each unit at the reduced sizes
# =============================================================================

PNR_BUILD     := $(abspath $(BUILD))/pnr
PNR_UNITS     ?= sre_heavy sre_light sre_hash sre_csr sre_epoch sre_ingress sre_query sre_export
PNR_THREADS   ?= 4
PNR_MAX_CELLS ?= 60000
PNR_REPORT    := $(CURDIR)/scripts/pnr_report.py
UNIT          ?=

# -----------------------------------------------------------------------------
# Expected tiles
# -----------------------------------------------------------------------------
# The sizes are read from config.mk. A heavy sub-table holds 256-bit buckets in
# four tile columns of 128 words, and a light row holds eight counters per
# 64-bit word. The tile count of each netlist shows that the sizes took effect.
pnr_size        = $(shell sed -n 's/^PNR_$(1) *:= *\([0-9]*\).*/\1/p' $(SYNTH_CONFIG))
PNR_TABLES     := $(call pnr_size,HEAVY_TABLES)
PNR_DEPTH      := $(call pnr_size,HEAVY_DEPTH)
PNR_COUNTERS   := $(call pnr_size,LIGHT_COUNTERS)
PNR_TILE_WORDS := 128

pnr_tiles_sre_heavy := $(shell echo $$(( 2 * $(PNR_TABLES) * 4 * \
                         (($(PNR_DEPTH) + $(PNR_TILE_WORDS) - 1) / $(PNR_TILE_WORDS)) )))
pnr_tiles_sre_light := $(shell echo $$(( 2 * 2 * \
                         (($(PNR_COUNTERS) / 8 + $(PNR_TILE_WORDS) - 1) / $(PNR_TILE_WORDS)) )))
# The export keeps a 16-beat buffer of 8 tiles for each stream of at least 16
# beats: the heavy stream (T B / 2), the light words below the heavy depth
# (B / 4 from B = 8) and the light words above it.
pnr_export_low      := $(shell echo $$(( $(PNR_DEPTH) >= 8 ? $(PNR_DEPTH) / 4 : 0 )))
pnr_tiles_sre_export := $(shell echo $$(( 8 * ( ($(PNR_TABLES) * $(PNR_DEPTH) / 2 >= 16) + \
                          ($(pnr_export_low) >= 16) + \
                          ($(PNR_COUNTERS) / 32 - $(pnr_export_low) >= 16) ) )))
pnr_tiles_sre_top   := $(shell echo $$(( $(pnr_tiles_sre_heavy) + $(pnr_tiles_sre_light) + \
                         $(pnr_tiles_sre_export) )))
pnr_tiles            = $(or $(pnr_tiles_$(1)),0)

# units that pass rst_n through one gate to a ready or valid port
PNR_RESET_READY := sre_ingress sre_query sre_export sre_csr sre_top

pnr_flow = MAKEFLAGS= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
           DESIGN_CONFIG=$(SYNTH_CONFIG) WORK_HOME=$(PNR_BUILD)/$(1) \
           PNR_UNIT=$(1) NUM_CORES=$(PNR_THREADS)

# -----------------------------------------------------------------------------
# One unit
# -----------------------------------------------------------------------------
# A unit whose synthesized netlist holds more than PNR_MAX_CELLS cells is not
# laid out, because routing it would need more memory than the machine has.
# It still fails the target.
define pnr_unit
	@echo "pnr: $(1)"
	@rm -rf $(PNR_BUILD)/$(1)
	@mkdir -p $(PNR_BUILD)/$(1)
	@( $(call pnr_flow,$(1)) synth > $(PNR_BUILD)/$(1)/flow.log 2>&1 \
	     || { tail -20 $(PNR_BUILD)/$(1)/flow.log >&2; exit 1; }; \
	   python3 $(PNR_REPORT) --synth --max-cells $(PNR_MAX_CELLS) \
	     --macros $(call pnr_tiles,$(1)) $(PNR_BUILD)/$(1) || exit 1; \
	   $(call pnr_flow,$(1)) finish >> $(PNR_BUILD)/$(1)/flow.log 2>&1 \
	     || { tail -20 $(PNR_BUILD)/$(1)/flow.log >&2; exit 1; }; \
	   python3 $(PNR_REPORT) $(if $(filter $(1),$(PNR_RESET_READY)),--reset-ready) \
	     $(PNR_BUILD)/$(1) > $(PNR_BUILD)/$(1)/summary.txt \
	     || { cat $(PNR_BUILD)/$(1)/summary.txt; exit 1; }; \
	   cat $(PNR_BUILD)/$(1)/summary.txt \
	 ) || echo "$(1)" >> $(PNR_BUILD)/failed.txt

endef

# -----------------------------------------------------------------------------
# pnr
# -----------------------------------------------------------------------------
.PHONY: pnr pnr-tools

pnr-tools:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" \
	  || { echo "error: FLOW_HOME does not hold OpenROAD-flow-scripts" >&2; exit 1; }
	@for tool in yosys openroad python3; do \
	  command -v $$tool >/dev/null 2>&1 \
	    || { echo "error: $$tool is required but was not found" >&2; exit 127; }; \
	done
	@test -z "$(UNIT)" || echo " $(PNR_UNITS) " | grep -q " $(UNIT) " \
	  || { echo "error: $(UNIT) is not one of $(PNR_UNITS)" >&2; exit 1; }

pnr: pnr-tools
	@mkdir -p $(PNR_BUILD)
	@rm -f $(PNR_BUILD)/failed.txt
	$(foreach unit,$(or $(UNIT),$(PNR_UNITS)),$(call pnr_unit,$(unit)))
	@if test -s $(PNR_BUILD)/failed.txt; then \
	  echo "error: layout failed on $$(tr '\n' ' ' < $(PNR_BUILD)/failed.txt)" >&2; exit 1; \
	fi
	@echo "pnr: passed $(or $(UNIT),$(PNR_UNITS))"
