# =============================================================================
# gate.mk : netlist simulation of sre_top at the reduced sizes
# =============================================================================
# Included from the top Makefile, with paths relative to the repository root.

GATE_BUILD    := $(abspath $(BUILD))/gate
GATE_SYNTH    := $(GATE_BUILD)/synth
GATE_NETLIST  := $(GATE_SYNTH)/results/asap7/sre/base/1_2_yosys.v
GATE_CELL_DIR  = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_LIB_DIR   = $(FLOW_HOME)/platforms/asap7/lib/NLDM
GATE_MACROS   := dv/models/fakeregfile_128x64.v
GATE_TEST     ?= small_smoke
IVERILOG      ?= iverilog
VVP           ?= vvp

# the netlist size and tile count come from the layout configuration
GATE_TABLES   := $(PNR_TABLES)
GATE_DEPTH    := $(PNR_DEPTH)
GATE_COUNTERS := $(PNR_COUNTERS)
GATE_TILES    := $(call pnr_tiles,sre_top)

.PHONY: gate-netlist gate-x gate-test

# -----------------------------------------------------------------------------
# Netlist
# -----------------------------------------------------------------------------
# The flow synthesizes sre_top whole with the layout configuration. The tile
# count shows that the reduced sizes took effect.
#
# The flow call stays behind a variable, because make runs a recipe line that
# names $(MAKE) even under -n, and the cleared MAKEFLAGS would drop the -n.
gate_flow = MAKEFLAGS= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
            DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(GATE_SYNTH) \
            PNR_UNIT=sre_top NUM_CORES=2

$(GATE_NETLIST): $(RTL_SOURCES) $(HEADERS) $(BLACKBOXES) syn/config.mk syn/constraints.sdc
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" \
	  || { echo "error: FLOW_HOME does not hold OpenROAD-flow-scripts" >&2; exit 1; }
	@$(call need,yosys)
	@mkdir -p $(GATE_SYNTH)
	$(gate_flow) synth > $(GATE_SYNTH)/synth.log 2>&1 \
	  || { tail -20 $(GATE_SYNTH)/synth.log >&2; exit 1; }
	@tiles=$$(grep -c '^ *fakeregfile_128x64 ' $@); \
	  test "$$tiles" -eq $(GATE_TILES) \
	    || { echo "error: netlist holds $$tiles tiles, the reduced sizes give $(GATE_TILES)" >&2; \
	         rm -f $@; exit 1; }
	@touch $@

gate-netlist: $(GATE_NETLIST)

# -----------------------------------------------------------------------------
# gate-x
# -----------------------------------------------------------------------------
# Icarus starts every flop and tile word at X
gate-x: $(GATE_NETLIST) dv/gate/tb_gate_x.v $(GATE_MACROS)
	@$(call need,$(IVERILOG))
	@mkdir -p $(GATE_BUILD)/x
	$(IVERILOG) -g2005 -Irtl -s tb_gate_x -o $(GATE_BUILD)/x/sim \
	  dv/gate/tb_gate_x.v $(GATE_NETLIST) $(GATE_MACROS) \
	  $(wildcard $(GATE_CELL_DIR)/*RVT*.v) $(GATE_CELL_DIR)/empty.v \
	  > $(GATE_BUILD)/x/build.log 2>&1 || { tail -20 $(GATE_BUILD)/x/build.log >&2; exit 1; }
	$(VVP) -n $(GATE_BUILD)/x/sim 2>&1 | tee $(GATE_BUILD)/x/run.log
	@grep -qx 'PASS' $(GATE_BUILD)/x/run.log || { echo "error: gate-x did not pass" >&2; exit 1; }

# -----------------------------------------------------------------------------
# gate-test
# -----------------------------------------------------------------------------
# Verilator takes the cells from their Liberty functions. The netlist is
# flattened and renamed so that a sized shell can stand in for sre_top. The
# bound checkers are left out, as their RTL modules are gone, and
# SRE_GATE_NETLIST tells the testbench that no RTL hierarchy is left to reach.
GATE_TB_OBJ   := $(GATE_BUILD)/tb/obj
GATE_TB_BIN   := $(GATE_TB_OBJ)/Vtb_top
GATE_FLAT     := $(GATE_BUILD)/tb/sre_top_netlist.v

GATE_FLAT_SCRIPT = read_liberty -ignore_miss_func $(foreach family,AO INVBUF OA SEQ SIMPLE,$(wildcard $(GATE_LIB_DIR)/asap7sc7p5t_$(family)_RVT_SS_*.lib*)); \
                   read_verilog -sv $(BLACKBOXES); \
                   read_verilog $(GATE_NETLIST); \
                   hierarchy -check -top sre_top; \
                   setattr -mod -unset keep_hierarchy; \
                   flatten; \
                   opt_clean -purge; \
                   rename sre_top sre_top_netlist; \
                   write_verilog -noattr $(GATE_FLAT)

$(GATE_FLAT): $(GATE_NETLIST)
	@mkdir -p $(GATE_BUILD)/tb
	yosys -q -l $(GATE_BUILD)/tb/flatten.log -p '$(GATE_FLAT_SCRIPT)'

$(GATE_TB_BIN): $(GATE_FLAT) dv/gate/sre_top_gate.v dv/gate/gate_waivers.vlt $(TB_SV) $(TB_SVH) $(TB_C) $(GATE_MACROS)
	@$(call need,$(VERILATOR))
	@mkdir -p $(GATE_TB_OBJ)
	$(VERILATOR) $(TB_FLAGS) --Mdir $(GATE_TB_OBJ) \
	  -GHEAVY_TABLES=$(GATE_TABLES) -GHEAVY_DEPTH=$(GATE_DEPTH) -GLIGHT_COUNTERS=$(GATE_COUNTERS) \
	  -DSRE_GATE_HEAVY_TABLES=$(GATE_TABLES) -DSRE_GATE_HEAVY_DEPTH=$(GATE_DEPTH) \
	  -DSRE_GATE_LIGHT_COUNTERS=$(GATE_COUNTERS) -DSRE_GATE_NETLIST \
	  dv/gate/gate_waivers.vlt $(TB_WAIVERS) $(GATE_FLAT) dv/gate/sre_top_gate.v $(GATE_MACROS) \
	  $(TB_SV) $(TB_C) -o Vtb_top > $(GATE_BUILD)/tb/build.log 2>&1 \
	  || { tail -30 $(GATE_BUILD)/tb/build.log >&2; exit 1; }

gate-test: $(GATE_TB_BIN)
	@test -n "$(TB_SEED_$(GATE_TEST))" || { echo "error: no seed for test $(GATE_TEST)" >&2; exit 1; }
	status=0; \
	  $(GATE_TB_BIN) +TEST=$(GATE_TEST) +SEED=$(TB_SEED_$(GATE_TEST)) \
	    +MAX_CYCLES=$(TB_CYCLES_$(GATE_TEST)) \
	    +verilator+rand+reset+2 +verilator+seed+$(TB_SEED_$(GATE_TEST)) \
	    > $(GATE_BUILD)/tb/$(GATE_TEST).log 2>&1 || status=$$?; \
	  grep -E "^(PASS|ERROR)|Fatal|records," $(GATE_BUILD)/tb/$(GATE_TEST).log | tail -n 20; \
	  test $$status -eq 0 && grep -q "^PASS $(GATE_TEST)$$" $(GATE_BUILD)/tb/$(GATE_TEST).log
