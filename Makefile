# =============================================================================
# Makefile : lint, elaboration, tests, coverage, formal and mutants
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

COMMON_CHECKERS := dv/checkers/sre_fifo_base_checker.sv \
                   dv/checkers/sre_fifo_checker.sv \
                   dv/checkers/sre_fifo_ram_checker.sv \
                   dv/checkers/sre_skid_buffer_checker.sv \
                   dv/checkers/sre_ram_1r1w_checker.sv \
                   dv/checkers/sre_binds_common.sv

# -----------------------------------------------------------------------------
# Designs for lint and elab
# -----------------------------------------------------------------------------
# Each entry is a top module followed by its parameter overrides, separated by
# colons. A top under rtl/common is read with the shared modules only, a TCP
# monitor top with rtl/sre_tcpm.f, and any other top with rtl/sre.f.
DESIGNS := sre_top \
           sre_top:HEAVY_TABLES=4:HEAVY_DEPTH=128:LIGHT_COUNTERS=1024 \
           sre_top:HEAVY_TABLES=2:HEAVY_DEPTH=4:LIGHT_COUNTERS=64 \
           sre_tcpm_top \
           sre_tcpm_top:CONN_ENTRIES=128:TRACK_SLOTS=128:EVT_DEPTH=32 \
           sre_tcpm_top:CONN_ENTRIES=16:TRACK_SLOTS=16:EVT_DEPTH=32

design_top    = $(word 1,$(subst :, ,$(1)))
design_params = $(wordlist 2,100,$(subst :, ,$(1)))
design_tag    = $(subst =,,$(subst :,_,$(1)))
design_files  = $(if $(wildcard rtl/common/$(call design_top,$(1)).v),$(COMMON_SOURCES),\
                  $(if $(filter sre_tcpm_%,$(call design_top,$(1))),-f $(TCPM_RTL_F),-f $(RTL_F)))

# -----------------------------------------------------------------------------
# Unit tests
# -----------------------------------------------------------------------------
# A test NAME needs NAME_TOP and NAME_SOURCES (Verilog, SystemVerilog and C
# files for DPI), or NAME_BUILD naming another test whose binary it runs.
# NAME_DEPS lists included files that only trigger a rebuild, NAME_VFLAGS adds
# Verilator options and NAME_ARGS adds run-time arguments. The run passes only
# when the simulation exits with status zero and prints a line that reads PASS.
TESTS := common ingress epoch epoch_reduced export export_smallest export_reduced heavy heavy_saturate heavy_packet_saturate heavy_small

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
                 rtl/core/sre_hash.v \
                 dv/checkers/sre_epoch_checker.sv \
                 dv/checkers/sre_csr_checker.sv \
                 dv/checkers/sre_hash_checker.sv \
                 dv/unit/epoch/tb_sre_epoch.sv
# the harness compares every value through one 64-bit check task
epoch_VFLAGS  := -Wno-WIDTHEXPAND

# the epoch and CSR testbench again at a reduced size
epoch_reduced_TOP     := $(epoch_TOP)
epoch_reduced_SOURCES := $(epoch_SOURCES)
epoch_reduced_VFLAGS  := $(epoch_VFLAGS) -GHEAVY_TABLES=2 -GHEAVY_DEPTH=128 -GLIGHT_COUNTERS=1024

export_TOP     := tb_sre_export
export_SOURCES := rtl/common/sre_ram_1r1w.v \
                  rtl/common/sre_fifo.v \
                  rtl/common/sre_fifo_ram.v \
                  rtl/common/sre_skid_buffer.v \
                  rtl/core/sre_export_stream.v \
                  rtl/core/sre_export_writer.v \
                  rtl/core/sre_export_sweep.v \
                  rtl/core/sre_export.v \
                  $(SIM_MODELS) \
                  $(COMMON_CHECKERS) \
                  dv/checkers/sre_export_checker.sv \
                  dv/checkers/sre_export_stream_checker.sv \
                  dv/unit/export/tb_sre_export.sv

# the export testbench again at the smallest size and at a reduced size
export_smallest_TOP     := $(export_TOP)
export_smallest_SOURCES := $(export_SOURCES)
export_smallest_VFLAGS  := -GHEAVY_TABLES=2 -GHEAVY_DEPTH=4 -GLIGHT_COUNTERS=64
export_reduced_TOP      := $(export_TOP)
export_reduced_SOURCES  := $(export_SOURCES)
export_reduced_VFLAGS   := -GHEAVY_TABLES=4 -GHEAVY_DEPTH=128 -GLIGHT_COUNTERS=1024

include dv/unit/heavy/heavy.mk

# TCP monitor designs, model, unit and top-level tests
include dv/tcpm/tcpm.mk

# equivalence proofs of surviving mutants
include dv/mutants/equiv/equiv.mk

# wall-clock limit of one simulation run in seconds
TEST_TIMEOUT ?= 3600

# -----------------------------------------------------------------------------
# Tool options
# -----------------------------------------------------------------------------
# threads of one Verilator build, and of the top-level builds that every
# top-level test waits for
SIM_BUILD_JOBS   ?= 2
TB_BUILD_JOBS    ?= $(SIM_BUILD_JOBS)

VERILATOR_COMMON := -j 2 +1364-2005ext+v +incdir+rtl
VERILATOR_LINT   := --lint-only -Wall $(VERILATOR_COMMON) $(WAIVERS)
VERILATOR_SIM    := --binary --timing --assert --build-jobs $(SIM_BUILD_JOBS) $(VERILATOR_COMMON) \
                    --x-assign unique --x-initial unique --timescale 1ns/1ps
SIM_RUN_ARGS     := +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED)
SLANG_LINT       := -q --std 1364-2005 -Wextra -Werror +incdir+rtl

need = command -v $(1) >/dev/null 2>&1 || { echo "error: $(1) is required but was not found" >&2; exit 127; }

# -----------------------------------------------------------------------------
# Test runs
# -----------------------------------------------------------------------------
# Every simulation binary is built once with coverage, and each run leaves its
# log, its coverage data and its result next to each other, so make coverage
# merges the data of make test without running a test again.
#
# run_test: target, binary, arguments, output prefix, PASS pattern, command
# that prints the lines of the log shown on a pass
define run_test
@mkdir -p $(dir $(4))
@rm -f $(4).log $(4).dat $(4).status
@start=$$SECONDS; status=0; \
  timeout $(TEST_TIMEOUT) $(2) $(3) +verilator+coverage+file+$(4).dat \
    > $(4).log 2>&1 || status=$$?; \
  seconds=$$((SECONDS - start)); \
  if test $$status -eq 124; then result="no result within $(TEST_TIMEOUT) s"; \
  elif test $$status -ne 0; then result="exit status $$status"; \
  elif ! grep -q $(5) $(4).log; then result="no PASS line"; \
  else result=pass; fi; \
  echo "$$result" > $(4).status; \
  if test "$$result" = pass; then \
    { $(6) $(4).log || true; } | sed 's/^/  /'; \
    echo "$(1): pass in $$seconds s"; \
  else \
    tail -n 40 $(4).log >&2; \
    echo "error: $(1) failed ($$result) after $$seconds s, log in $(4).log" >&2; \
    exit 1; \
  fi
endef

include dv/coverage.mk
include dv/model/model.mk
include dv/tb/tb.mk
include dv/formal/formal.mk
include syn/synth.mk
include syn/size_check.mk
# layout and netlist simulation, release steps outside CI
include syn/pnr.mk
include dv/gate/gate.mk

.PHONY: all lint elab test mutants-ci mutants-check clean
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

lint: tcpm-h3-check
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
test_build  = $(or $($(1)_BUILD),$(1))
unit_binary = $(BUILD)/test/$(call test_build,$(1))/Vtest

# runs as target|binary|output prefix, for make coverage
UNIT_RUNS = $(foreach test,$(TESTS),test-$(test)|$(call unit_binary,$(test))|$(BUILD)/test/$(test)/run)

# The longest runs come first, because make -j starts prerequisites in the
# order listed and the suite takes as long as its latest long run.
TEST_LONGEST := test-top-accuracy_s08 test-top-accuracy_s10 test-top-accuracy_s12 \
                test-top-vplus_saturation_bytes test-heavy_saturate test-heavy_packet_saturate \
                test-top-cfg_rewrite test-top-cfg_commit_race test-top-swap_in_flight \
                test-top-random_100k
TEST_TARGETS := $(addprefix test-,$(TESTS)) $(addprefix test-top-,$(TB_CI_TESTS)) $(TCPM_TEST_TARGETS)

test: $(filter $(TEST_TARGETS),$(TEST_LONGEST)) $(filter-out $(TEST_LONGEST),$(TEST_TARGETS)) \
      model-selftest tcpm-model-selftest
	@echo "test: passed model-selftest, tcpm-model-selftest, $(words $(TESTS)) unit tests ($(TESTS))," \
	  "$(words $(TB_CI_TESTS)) top-level tests ($(TB_CI_TESTS)) and" \
	  "$(words $(TCPM_TEST_TARGETS)) TCP monitor top-level tests"

.SECONDARY: $(foreach test,$(TESTS),$(call unit_binary,$(test)))

$(BUILD)/test/%/Vtest: $$($$*_SOURCES) $$($$*_DEPS) $(HEADERS) $(COV_CONFIG) Makefile
	@$(call need,$(VERILATOR))
	@test -n "$($*_TOP)" || { echo "error: test $* has no $*_TOP" >&2; exit 1; }
	@rm -rf $(BUILD)/test/$*/obj
	@mkdir -p $(BUILD)/test/$*
	$(VERILATOR) $(VERILATOR_SIM) $(COV_FLAGS) $(COV_CONFIG) $($*_VFLAGS) --top-module $($*_TOP) \
	  -Mdir $(BUILD)/test/$*/obj -o ../Vtest $($*_SOURCES) > $(BUILD)/test/$*/build.log 2>&1 \
	  || { tail -40 $(BUILD)/test/$*/build.log >&2; exit 1; }

test-%: $$(call unit_binary,$$*)
	$(call run_test,test-$*,$<,$(SIM_RUN_ARGS) $($*_ARGS),$(BUILD)/test/$*/run,-x 'PASS',tail -n 3)

# build-<target> builds the binary that <target> runs, for the mutant runs
build-test-%: $$(call unit_binary,$$*)
	@echo "$<"

# -----------------------------------------------------------------------------
# mutants
# -----------------------------------------------------------------------------
# The table is drawn once by scripts/draw_mutants.py and committed before any
# run. MUTANT_UNITS lists the units whose mutants run in CI.
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_UNITS := ingress hash heavy light query epoch export csr common \
                tcpm_ingress tcpm_hash tcpm_conn tcpm_track tcpm_event tcpm_csr
MUTANT_WORK  ?= $(BUILD)/mutants

# A survivor proved equivalent is waived in dv/mutants/waivers.tsv, and its
# proof runs with the mutants.
mutants-ci: mutant-equiv
	@test -f $(MUTANT_TABLE) || { echo "error: $(MUTANT_TABLE) is missing" >&2; exit 1; }
	MUTANT_WORK=$(MUTANT_WORK) MUTANT_BUILD=$(BUILD) bash scripts/run_mutants.sh $(MUTANT_TABLE) $(MUTANT_UNITS)

# finds the line of every mutant in the tree without building anything
mutants-check:
	@test -f $(MUTANT_TABLE) || { echo "error: $(MUTANT_TABLE) is missing" >&2; exit 1; }
	bash scripts/run_mutants.sh --check $(MUTANT_TABLE)

clean:
	rm -rf $(BUILD)
