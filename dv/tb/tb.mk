# =============================================================================
# tb.mk : top-level testbench build and tests
# =============================================================================
# Included from the top Makefile, with paths relative to the repository root.

TB_BUILD        ?= $(BUILD)/tb
TB_OBJ          := $(TB_BUILD)/obj
TB_BINARY       := $(TB_OBJ)/Vtb_top
TB_SMALL_BUILD  ?= $(BUILD)/tb_small
TB_SMALL_OBJ    := $(TB_SMALL_BUILD)/obj
TB_SMALL_BINARY := $(TB_SMALL_OBJ)/Vtb_top
VERILATOR       ?= verilator

TB_TESTS        := smoke key_modes count_modes heavy_rules random_100k install_flag

# fixed seed and watchdog limit in cycles of each test
TB_SEED_smoke         := 11
TB_SEED_key_modes     := 23
TB_SEED_count_modes   := 37
TB_SEED_heavy_rules   := 41
TB_SEED_random_100k   := 59
TB_SEED_install_flag  := 67

TB_CYCLES_smoke         := 100000
TB_CYCLES_key_modes     := 200000
TB_CYCLES_count_modes   := 200000
TB_CYCLES_heavy_rules   := 300000
TB_CYCLES_random_100k   := 1000000
TB_CYCLES_install_flag  := 100000

# each test group adds its tests, seeds and limits in a fragment of its own
include dv/tb/tests_hazard.mk dv/tb/tests_epoch.mk dv/tb/tests_export.mk \
        dv/tb/tests_accuracy.mk dv/tb/tests_axil.mk
include dv/tb/tests_audit.mk
include dv/tb/tests_ring.mk
include dv/tb/tests_gaps.mk
include dv/tb/tests_soak.mk
include dv/tb/tests_matrix.mk
include dv/tb/tests_window.mk

# The reduced-size tests set TB_SMALL_PARAMS, the parameter overrides of
# tb_top, and TB_SMALL_TESTS, which run on a second binary built with them.
TB_SMALL_PARAMS ?=
TB_SMALL_TESTS  ?=
include dv/tb/tests_small.mk

# tests that fail, listed in the README as known issues;
# test-top runs every test, and make test and test-top-ci leave these out
TB_KNOWN_FAIL   :=

TB_CI_TESTS     := $(filter-out $(TB_KNOWN_FAIL),$(TB_TESTS) $(TB_SMALL_TESTS))

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
TB_DUT_SOURCES ?= -f rtl/sre.f -f dv/sim_models.f $(wildcard dv/checkers/*.sv)
TB_SV          := dv/tb/sre_tb_if.sv dv/tb/sre_tb_pkg.sv $(wildcard dv/tb/sre_tb_cover.sv) dv/tb/tb_top.sv
TB_SVH         := $(wildcard dv/tb/*.svh) dv/model/sre_model_dpi.svh
TB_C           := $(wildcard dv/model/sre_model*.c) dv/model/sre_truth.c dv/tb/sre_tb_regs.c
TB_DEPS        := $(TB_SV) $(TB_SVH) $(TB_C) $(wildcard dv/tb/*.mk) $(wildcard rtl/*.f rtl/*.vh rtl/*/*.v) \
                  $(wildcard dv/*.f dv/models/*.v dv/checkers/*.sv) sw/sre_regs.h

TB_WAIVERS     := $(wildcard rtl/lint_waivers.vlt)

TB_FLAGS       := --binary --timing --assert -Wall \
                  --x-assign unique --x-initial unique \
                  --timescale 1ns/1ps --top-module tb_top \
                  -j 2 --build-jobs $(TB_BUILD_JOBS) \
                  -Irtl -Idv/model -Idv/tb \
                  -CFLAGS "-O2 -I$(abspath sw) -I$(abspath dv/model)"

# overrides are accepted with or without their -G
TB_SMALL_FLAGS := $(foreach param,$(TB_SMALL_PARAMS),-G$(patsubst -G%,%,$(param)))

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
# tb_build: object folder, extra options
define tb_build
	@$(call need,$(VERILATOR))
	@mkdir -p $(1)
	$(VERILATOR) $(TB_FLAGS) $(COV_FLAGS) $(COV_CONFIG) $(2) --Mdir $(1) $(TB_WAIVERS) \
	  $(TB_DUT_SOURCES) $(TB_SV) $(TB_C) -o Vtb_top > $(1)/../build.log 2>&1 \
	  || { tail -40 $(1)/../build.log >&2; exit 1; }
endef

$(TB_BINARY): $(TB_DEPS) $(COV_CONFIG)
	$(call tb_build,$(TB_OBJ),)

$(TB_SMALL_BINARY): $(TB_DEPS) $(COV_CONFIG)
	@test -n "$(TB_SMALL_FLAGS)" || { echo "error: TB_SMALL_PARAMS is empty" >&2; exit 1; }
	$(call tb_build,$(TB_SMALL_OBJ),$(TB_SMALL_FLAGS))

.PHONY: tb-build tb-small-build test-top test-top-ci accuracy \
        $(addprefix test-top-,$(TB_TESTS) $(TB_SMALL_TESTS)) \
        $(addprefix build-test-top-,$(TB_TESTS) $(TB_SMALL_TESTS))

tb-build: $(TB_BINARY)

# nothing to build while no reduced-size test is listed
tb-small-build: $(if $(TB_SMALL_TESTS),$(TB_SMALL_BINARY))

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
# A test passes only when the binary exits cleanly and the log holds the line
# PASS <name>. The watchdog of MAX_CYCLES ends a run that hangs.
tb_args = +TEST=$(1) +SEED=$(TB_SEED_$(1)) +MAX_CYCLES=$(TB_CYCLES_$(1)) \
          +verilator+rand+reset+2 +verilator+seed+$(TB_SEED_$(1))

TB_SHOWN := grep -E "^(PASS|ERROR)|Fatal|records,"

define tb_test
	@test -n "$(TB_SEED_$(1))" || { echo "error: no seed for test $(1)" >&2; exit 1; }
	@test -n "$(TB_CYCLES_$(1))" || { echo "error: no cycle limit for test $(1)" >&2; exit 1; }
	$(call run_test,test-top-$(1),$(2),$(call tb_args,$(1)),$(3)/$(1),'^PASS $(1)$$',$(TB_SHOWN))
endef

$(addprefix test-top-,$(TB_TESTS)): test-top-%: $(TB_BINARY)
	$(call tb_test,$*,$(TB_BINARY),$(TB_BUILD))

$(addprefix test-top-,$(TB_SMALL_TESTS)): test-top-%: $(TB_SMALL_BINARY)
	$(call tb_test,$*,$(TB_SMALL_BINARY),$(TB_SMALL_BUILD))

$(addprefix build-test-top-,$(TB_TESTS)): $(TB_BINARY)
	@echo "$<"

$(addprefix build-test-top-,$(TB_SMALL_TESTS)): $(TB_SMALL_BINARY)
	@echo "$<"

# runs as target|binary|output prefix, for make coverage
TB_RUNS = $(foreach test,$(filter $(TB_TESTS),$(TB_CI_TESTS)),test-top-$(test)|$(TB_BINARY)|$(TB_BUILD)/$(test)) \
          $(foreach test,$(filter $(TB_SMALL_TESTS),$(TB_CI_TESTS)),test-top-$(test)|$(TB_SMALL_BINARY)|$(TB_SMALL_BUILD)/$(test))

test-top: $(addprefix test-top-,$(TB_TESTS) $(TB_SMALL_TESTS))
	@echo "test-top: passed $(TB_TESTS) $(TB_SMALL_TESTS)"

test-top-ci: $(addprefix test-top-,$(TB_CI_TESTS))
	@echo "test-top-ci: passed $(TB_CI_TESTS)"

accuracy: $(addprefix test-top-,$(TB_ACCURACY_TESTS))
	@echo "accuracy: passed $(TB_ACCURACY_TESTS)"
