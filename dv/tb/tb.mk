# =============================================================================
# tb.mk : top-level testbench build and tests
# =============================================================================
# Included from the top Makefile, with paths relative to the repository root.

TB_BUILD       ?= $(BUILD)/tb
TB_OBJ         := $(TB_BUILD)/obj
TB_BINARY      := $(TB_OBJ)/Vtb_top
VERILATOR      ?= verilator

TB_TESTS       := smoke key_modes count_modes heavy_rules random_100k install_flag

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
        dv/tb/tests_accuracy.mk

# tests that fail on the current design, listed in the README as known issues;
# test-top runs every test, and test-top-ci leaves these out
TB_KNOWN_FAIL  ?=

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
TB_DUT_SOURCES ?= -f rtl/sre.f -f dv/sim_models.f $(wildcard dv/checkers/*.sv)
TB_SV          := dv/tb/sre_tb_if.sv dv/tb/sre_tb_pkg.sv dv/tb/tb_top.sv
TB_SVH         := $(wildcard dv/tb/*.svh) dv/model/sre_model_dpi.svh
TB_C           := $(wildcard dv/model/sre_model*.c) dv/model/sre_truth.c dv/tb/sre_tb_regs.c
TB_DEPS        := $(TB_SV) $(TB_SVH) $(TB_C) $(wildcard dv/tb/*.mk) $(wildcard rtl/*.f rtl/*.vh rtl/*/*.v) \
                  $(wildcard dv/*.f dv/models/*.v dv/checkers/*.sv) sw/sre_regs.h

TB_WAIVERS     := $(wildcard rtl/lint_waivers.vlt)

TB_FLAGS       := --binary --timing --assert -Wall \
                  --x-assign unique --x-initial unique \
                  --timescale 1ns/1ps --top-module tb_top \
                  -j 2 --build-jobs 2 --Mdir $(TB_OBJ) \
                  -Irtl -Idv/model -Idv/tb \
                  -CFLAGS "-O2 -I$(abspath sw) -I$(abspath dv/model)"

# -----------------------------------------------------------------------------
# Build and run
# -----------------------------------------------------------------------------
$(TB_BINARY): $(TB_DEPS)
	@mkdir -p $(TB_OBJ)
	$(VERILATOR) $(TB_FLAGS) $(TB_WAIVERS) $(TB_DUT_SOURCES) $(TB_SV) $(TB_C) -o Vtb_top

.PHONY: tb-build $(addprefix test-top-,$(TB_TESTS)) test-top test-top-ci accuracy

tb-build: $(TB_BINARY)

# A test passes only when the binary exits cleanly and the log ends in PASS.
$(addprefix test-top-,$(TB_TESTS)): test-top-%: $(TB_BINARY)
	@test -n "$(TB_SEED_$*)" || { echo "no seed for test $*"; exit 1; }
	status=0; \
	  $(TB_BINARY) +TEST=$* +SEED=$(TB_SEED_$*) +MAX_CYCLES=$(TB_CYCLES_$*) \
	    +verilator+rand+reset+2 +verilator+seed+$(TB_SEED_$*) \
	    > $(TB_BUILD)/$*.log 2>&1 || status=$$?; \
	  grep -E "^(PASS|ERROR)|Fatal|records," $(TB_BUILD)/$*.log | tail -n 20; \
	  test $$status -eq 0 && grep -q "^PASS $*$$" $(TB_BUILD)/$*.log

test-top: $(addprefix test-top-,$(TB_TESTS))
	@echo "test-top: passed $(TB_TESTS)"

# The accuracy runs take several minutes each, so CI leaves them to
# make accuracy.
TB_CI_TESTS    := $(filter-out $(TB_KNOWN_FAIL) $(TB_ACCURACY_TESTS),$(TB_TESTS))

test-top-ci: $(addprefix test-top-,$(TB_CI_TESTS))
	@echo "test-top-ci: passed $(TB_CI_TESTS)"

accuracy: $(addprefix test-top-,$(TB_ACCURACY_TESTS))
	@echo "accuracy: passed $(TB_ACCURACY_TESTS)"
