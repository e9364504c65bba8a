# =============================================================================
# Makefile : lint, elaboration checks and tests
# =============================================================================

SHELL       := bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD     ?= build
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
SEED      ?= 1

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
RTL_F        := rtl/sre.f
SIM_MODELS_F := dv/sim_models.f
WAIVERS      := rtl/lint_waivers.vlt
BLACKBOXES   := syn/fakeregfile_128x64_bb.v
HEADERS      := rtl/sre_defs.vh

list_files     = $(shell sed -n 's|^\([a-z][^ +]*\.s\?v\)$$|\1|p' $(1))
RTL_SOURCES    := $(call list_files,$(RTL_F))
COMMON_SOURCES := $(filter rtl/common/%,$(RTL_SOURCES))
SIM_MODELS     := $(call list_files,$(SIM_MODELS_F))

COMMON_CHECKERS := dv/checkers/sre_fifo_checker.sv \
                   dv/checkers/sre_skid_buffer_checker.sv \
                   dv/checkers/sre_ram_1r1w_checker.sv \
                   dv/checkers/sre_binds_common.sv

# -----------------------------------------------------------------------------
# Designs for lint and elab
# -----------------------------------------------------------------------------
# Each entry is a top module followed by its parameter overrides, separated by
# colons. A top under rtl/common is read with the shared modules only, and any
# other top with the whole of rtl/sre.f.
DESIGNS ?= sre_top

design_top    = $(word 1,$(subst :, ,$(1)))
design_params = $(wordlist 2,100,$(subst :, ,$(1)))
design_tag    = $(subst =,,$(subst :,_,$(1)))
design_files  = $(if $(wildcard rtl/common/$(call design_top,$(1)).v),$(COMMON_SOURCES),-f $(RTL_F))

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# A test NAME needs NAME_TOP and NAME_SOURCES (Verilog, SystemVerilog and C
# files for DPI), or NAME_BUILD naming another test whose binary it runs.
# NAME_DEPS lists included files that only trigger a rebuild, NAME_VFLAGS adds
# Verilator options and NAME_ARGS adds run-time arguments. The run passes only
# when the simulation exits with status zero and prints a line that reads PASS.
TESTS ?= common ingress epoch export heavy heavy_saturate heavy_packet_saturate

common_TOP     := tb_sre_common
common_SOURCES := $(COMMON_SOURCES) \
                  $(SIM_MODELS) \
                  $(COMMON_CHECKERS) \
                  dv/unit/common/tb_sre_stream_harness.sv \
                  dv/unit/common/tb_sre_ram_harness.sv \
                  dv/unit/common/tb_sre_common.sv

ingress_TOP     := tb_sre_ingress
ingress_SOURCES := rtl/core/sre_ingress.v \
                   rtl/core/sre_hash.v \
                   dv/checkers/sre_ingress_checker.sv \
                   dv/checkers/sre_hash_checker.sv \
                   dv/unit/ingress/tb_sre_ingress.sv

epoch_TOP     := tb_sre_epoch
epoch_SOURCES := rtl/core/sre_epoch.v \
                 rtl/core/sre_csr.v \
                 dv/checkers/sre_epoch_checker.sv \
                 dv/checkers/sre_csr_checker.sv \
                 dv/unit/epoch/tb_sre_epoch.sv
# the harness compares every value through one 64-bit check task
epoch_VFLAGS  := -Wno-WIDTHEXPAND

export_TOP     := tb_sre_export
export_SOURCES := rtl/common/sre_fifo.v \
                  rtl/common/sre_skid_buffer.v \
                  rtl/core/sre_export_stream.v \
                  rtl/core/sre_export_writer.v \
                  rtl/core/sre_export.v \
                  $(COMMON_CHECKERS) \
                  dv/checkers/sre_export_checker.sv \
                  dv/unit/export/tb_sre_export.sv

include dv/unit/heavy/heavy.mk

TEST_TIMEOUT ?= 3600

# -----------------------------------------------------------------------------
# Tool options
# -----------------------------------------------------------------------------
VERILATOR_COMMON := -j 2 +1364-2005ext+v +incdir+rtl
VERILATOR_LINT   := --lint-only -Wall $(VERILATOR_COMMON) $(WAIVERS)
VERILATOR_SIM    := --binary --timing --assert --build-jobs 2 $(VERILATOR_COMMON) \
                    --x-assign unique --x-initial unique --timescale 1ns/1ps
SIM_RUN_ARGS     := +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED)
SLANG_LINT       := -q --std 1364-2005 -Wextra -Werror +incdir+rtl

need = command -v $(1) >/dev/null 2>&1 || { echo "error: $(1) is required but was not found" >&2; exit 127; }

include dv/model/model.mk
include dv/tb/tb.mk
include dv/coverage.mk
include syn/synth.mk

.PHONY: all lint elab test mutants-ci clean
.SECONDEXPANSION:

all: lint elab test

# -----------------------------------------------------------------------------
# lint
# -----------------------------------------------------------------------------
define lint_design
	$(VERILATOR) $(VERILATOR_LINT) --top-module $(call design_top,$(1)) \
	  $(addprefix -G,$(call design_params,$(1))) $(call design_files,$(1)) $(SIM_MODELS)
	$(SLANG) $(SLANG_LINT) --top $(call design_top,$(1)) \
	  $(addprefix -G,$(call design_params,$(1))) $(call design_files,$(1)) $(SIM_MODELS)

endef

lint:
	@$(call need,$(VERILATOR))
	@$(call need,$(SLANG))
	$(foreach design,$(DESIGNS),$(call lint_design,$(design)))
	@echo "lint: clean on $(words $(DESIGNS)) designs"

# -----------------------------------------------------------------------------
# elab
# -----------------------------------------------------------------------------
# The design is read with the macros as black boxes, flattened, and then
# rejected on any latch, combinational loop, undriven net or multiple driver.
define elab_script
read_verilog -sv $(BLACKBOXES); \
read_slang --std 1364-2005 +incdir+rtl --top $(call design_top,$(1)) \
  $(addprefix -G,$(call design_params,$(1))) $(call design_files,$(1)); \
hierarchy -check -top $(call design_top,$(1)); \
proc; \
flatten; \
select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$_DLATCH_* t:$$_DLATCHSR_*; \
check -assert -nolatches; \
stat
endef

define elab_design
	$(YOSYS) -q -l $(BUILD)/elab/$(call design_tag,$(1)).log \
	  -p '$(call elab_script,$(1))' > /dev/null

endef

elab:
	@$(call need,$(YOSYS))
	@mkdir -p $(BUILD)/elab
	$(foreach design,$(DESIGNS),$(call elab_design,$(design)))
	@echo "elab: clean on $(words $(DESIGNS)) designs"

# -----------------------------------------------------------------------------
# test
# -----------------------------------------------------------------------------
test: model-selftest $(addprefix test-,$(TESTS)) test-top-ci
	@echo "test: passed model-selftest $(TESTS) top ($(TB_CI_TESTS))"

test_build = $(or $($(1)_BUILD),$(1))

.SECONDARY: $(foreach test,$(TESTS),$(BUILD)/test/$(call test_build,$(test))/Vtest)

$(BUILD)/test/%/Vtest: $$($$*_SOURCES) $$($$*_DEPS) $(HEADERS) Makefile
	@$(call need,$(VERILATOR))
	@test -n "$($*_TOP)" || { echo "error: test $* has no $*_TOP" >&2; exit 1; }
	@rm -rf $(BUILD)/test/$*/obj
	@mkdir -p $(BUILD)/test/$*
	$(VERILATOR) $(VERILATOR_SIM) $($*_VFLAGS) --top-module $($*_TOP) \
	  -Mdir $(BUILD)/test/$*/obj -o ../Vtest $($*_SOURCES) > $(BUILD)/test/$*/build.log 2>&1 \
	  || { tail -40 $(BUILD)/test/$*/build.log >&2; exit 1; }

test-%: $(BUILD)/test/$$(call test_build,$$*)/Vtest
	@mkdir -p $(BUILD)/test/$*
	timeout $(TEST_TIMEOUT) $< $(SIM_RUN_ARGS) $($*_ARGS) 2>&1 | tee $(BUILD)/test/$*/run.log
	@grep -qx 'PASS' $(BUILD)/test/$*/run.log || { echo "error: test $* did not pass" >&2; exit 1; }

# -----------------------------------------------------------------------------
# mutants
# -----------------------------------------------------------------------------
# The table is drawn once by scripts/draw_mutants.py and committed before any
# run. MUTANT_UNITS lists the units whose mutants run in CI.
MUTANT_TABLE ?= dv/mutants/mutants.tsv
MUTANT_UNITS ?= ingress hash heavy light query epoch export csr

mutants-ci:
	@test -f $(MUTANT_TABLE) || { echo "error: $(MUTANT_TABLE) is missing" >&2; exit 1; }
	bash scripts/run_mutants.sh $(MUTANT_TABLE) $(MUTANT_UNITS)

clean:
	rm -rf $(BUILD)
