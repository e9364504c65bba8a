# =============================================================================
# tcpm_tb.mk : TCP monitor top-level testbench build and tests
# =============================================================================
# Included from dv/tcpm/tcpm.mk, with paths relative to the repository root.

TCPM_TB_BUILD        ?= $(BUILD)/tcpm_tb
TCPM_TB_BINARY       := $(TCPM_TB_BUILD)/obj/Vtb_tcpm_top
TCPM_TB_SMALL_BUILD  ?= $(BUILD)/tcpm_tb_small
TCPM_TB_SMALL_BINARY := $(TCPM_TB_SMALL_BUILD)/obj/Vtb_tcpm_top

# The reduced-size build has entries and slots that collide within a few
# connections, and a tracker twice as deep as the connection table, so that
# initialization ends with the deeper table. Its tests are named small_<name>.
TCPM_TB_SMALL_PARAMS := -GCONN_ENTRIES=16 -GTRACK_SLOTS=32 -GEVT_DEPTH=32

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
TCPM_TESTS       := smoke random_mixed one_connection ack_distance retx_ack retx_with_ack \
                    fin_reuse reenable reset_recovery timeout_rewrite evt_fifo_full \
                    reset_traffic reset_alone reset_one_cycle first_cycle registers
TCPM_SMALL_TESTS := small_random_mixed small_entry_replace small_collision_ageout \
                    small_evt_fifo_full small_first_cycle small_registers

# fixed seed and watchdog limit in cycles of each test
TCPM_SEED_smoke                  := 301
TCPM_SEED_random_mixed           := 307
TCPM_SEED_one_connection         := 311
TCPM_SEED_ack_distance           := 313
TCPM_SEED_retx_ack               := 317
TCPM_SEED_retx_with_ack          := 331
TCPM_SEED_fin_reuse              := 337
TCPM_SEED_reenable               := 347
TCPM_SEED_reset_recovery         := 349
TCPM_SEED_timeout_rewrite        := 353
TCPM_SEED_evt_fifo_full          := 359
TCPM_SEED_reset_traffic          := 367
TCPM_SEED_reset_alone            := 373
TCPM_SEED_reset_one_cycle        := 431
TCPM_SEED_first_cycle            := 379
TCPM_SEED_registers              := 383
TCPM_SEED_small_random_mixed     := 389
TCPM_SEED_small_entry_replace    := 397
TCPM_SEED_small_collision_ageout := 401
TCPM_SEED_small_evt_fifo_full    := 409
TCPM_SEED_small_first_cycle      := 419
TCPM_SEED_small_registers        := 421

TCPM_CYCLES_smoke                  := 20000
TCPM_CYCLES_random_mixed           := 150000
TCPM_CYCLES_one_connection         := 60000
TCPM_CYCLES_ack_distance           := 20000
TCPM_CYCLES_retx_ack               := 20000
TCPM_CYCLES_retx_with_ack          := 20000
TCPM_CYCLES_fin_reuse              := 20000
TCPM_CYCLES_reenable               := 20000
TCPM_CYCLES_reset_recovery         := 40000
TCPM_CYCLES_timeout_rewrite        := 300000
TCPM_CYCLES_evt_fifo_full          := 100000
TCPM_CYCLES_reset_traffic          := 80000
TCPM_CYCLES_reset_alone            := 60000
TCPM_CYCLES_reset_one_cycle        := 200000
TCPM_CYCLES_first_cycle            := 30000
TCPM_CYCLES_registers              := 30000
TCPM_CYCLES_small_random_mixed     := 150000
TCPM_CYCLES_small_entry_replace    := 10000
TCPM_CYCLES_small_collision_ageout := 10000
TCPM_CYCLES_small_evt_fifo_full    := 100000
TCPM_CYCLES_small_first_cycle      := 10000
TCPM_CYCLES_small_registers        := 20000

# traffic tests of the generator and ground-truth checker, as TCPM_TRAFFIC_TESTS
include dv/tcpm/tb/tests_traffic.mk

TCPM_TB_TESTS       := $(TCPM_TESTS) $(filter-out small_%,$(TCPM_TRAFFIC_TESTS))
TCPM_TB_SMALL_TESTS := $(TCPM_SMALL_TESTS) $(filter small_%,$(TCPM_TRAFFIC_TESTS))

# tests that fail, listed in the README as known issues; test-tcpm runs every
# test, and make test and test-tcpm-ci leave these out
TCPM_KNOWN_FAIL :=

TCPM_CI_TESTS := $(filter-out $(TCPM_KNOWN_FAIL),$(TCPM_TB_TESTS) $(TCPM_TB_SMALL_TESTS))

TCPM_TEST_TARGETS += $(addprefix test-tcpm-,$(TCPM_CI_TESTS))

# runs as target|binary|output prefix, for make coverage
TCPM_TB_RUNS += \
  $(foreach test,$(filter $(TCPM_TB_TESTS),$(TCPM_CI_TESTS)),test-tcpm-$(test)|$(TCPM_TB_BINARY)|$(TCPM_TB_BUILD)/$(test)) \
  $(foreach test,$(filter $(TCPM_TB_SMALL_TESTS),$(TCPM_CI_TESTS)),test-tcpm-$(test)|$(TCPM_TB_SMALL_BINARY)|$(TCPM_TB_SMALL_BUILD)/$(test))

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
TCPM_TB_DUT     := -f $(TCPM_RTL_F) $(SIM_MODELS) $(COMMON_CHECKERS) $(wildcard dv/tcpm/checkers/*.sv)
TCPM_TB_SV      := dv/tcpm/tb/sre_tcpm_tb_if.sv dv/tcpm/tb/sre_tcpm_tb_pkg.sv \
                   dv/tcpm/tb/sre_tcpm_tb_cover.sv dv/tcpm/tb/tb_tcpm_top.sv
TCPM_TB_C       := dv/tcpm/model/sre_tcpm_model.c
TCPM_TB_WAIVERS := $(wildcard $(WAIVERS))
TCPM_TB_DEPS    := $(TCPM_TB_SV) $(wildcard dv/tcpm/tb/*.svh) $(wildcard dv/tcpm/tb/*.mk) \
                   dv/tcpm/model/sre_tcpm_model_dpi.svh dv/tcpm/model/sre_tcpm_model.h $(TCPM_TB_C) \
                   $(TCPM_RTL_F) $(TCPM_RTL_SOURCES) $(TCPM_HEADERS) $(SIM_MODELS) \
                   $(COMMON_CHECKERS) $(wildcard dv/tcpm/checkers/*.sv)

# Expanded when used, because the top Makefile sets the build jobs later
TCPM_TB_FLAGS = --binary --timing --assert -Wall \
                --x-assign unique --x-initial unique \
                --timescale 1ns/1ps --top-module tb_tcpm_top \
                -j 2 --build-jobs $(TB_BUILD_JOBS) \
                -Irtl -Irtl/tcpm -Idv/tcpm/model -Idv/tcpm/tb \
                -CFLAGS "-O2 -I$(abspath dv/tcpm/model)"

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
# tcpm_tb_build: object folder, extra options
define tcpm_tb_build
	@$(call need,$(VERILATOR))
	@mkdir -p $(1)
	$(VERILATOR) $(TCPM_TB_FLAGS) $(COV_FLAGS) $(COV_CONFIG) $(2) --Mdir $(1) $(TCPM_TB_WAIVERS) \
	  $(TCPM_TB_DUT) $(TCPM_TB_SV) $(TCPM_TB_C) -o Vtb_tcpm_top > $(1)/../build.log 2>&1 \
	  || { tail -40 $(1)/../build.log >&2; exit 1; }
endef

# The coverage configuration is named in coverage.mk, which the top Makefile
# reads after this file, so it is a prerequisite of the second expansion.
.SECONDEXPANSION:

$(TCPM_TB_BINARY): $$(TCPM_TB_DEPS) $$(COV_CONFIG)
	$(call tcpm_tb_build,$(TCPM_TB_BUILD)/obj,)

$(TCPM_TB_SMALL_BINARY): $$(TCPM_TB_DEPS) $$(COV_CONFIG)
	$(call tcpm_tb_build,$(TCPM_TB_SMALL_BUILD)/obj,$(TCPM_TB_SMALL_PARAMS))

.PHONY: tcpm-tb-build test-tcpm test-tcpm-ci \
        $(addprefix test-tcpm-,$(TCPM_TB_TESTS) $(TCPM_TB_SMALL_TESTS)) \
        $(addprefix build-test-tcpm-,$(TCPM_TB_TESTS) $(TCPM_TB_SMALL_TESTS))

tcpm-tb-build: $(TCPM_TB_BINARY) $(TCPM_TB_SMALL_BINARY)

# -----------------------------------------------------------------------------
# Test runs
# -----------------------------------------------------------------------------
# A test passes only when the binary exits cleanly and the log holds the line
# PASS <name>. The watchdog of MAX_CYCLES ends a run that hangs.
tcpm_tb_args = +TEST=$(1) +SEED=$(TCPM_SEED_$(1)) +MAX_CYCLES=$(TCPM_CYCLES_$(1)) \
               +verilator+rand+reset+2 +verilator+seed+$(TCPM_SEED_$(1))

TCPM_TB_SHOWN := grep -E "^(PASS|ERROR)|Fatal|records,"

define tcpm_tb_test
	@test -n "$(TCPM_SEED_$(1))" || { echo "error: no seed for test $(1)" >&2; exit 1; }
	@test -n "$(TCPM_CYCLES_$(1))" || { echo "error: no cycle limit for test $(1)" >&2; exit 1; }
	$(call run_test,test-tcpm-$(1),$(2),$(call tcpm_tb_args,$(1)),$(3)/$(1),'^PASS $(1)$$',$(TCPM_TB_SHOWN))
endef

$(addprefix test-tcpm-,$(TCPM_TB_TESTS)): test-tcpm-%: $(TCPM_TB_BINARY)
	$(call tcpm_tb_test,$*,$(TCPM_TB_BINARY),$(TCPM_TB_BUILD))

$(addprefix test-tcpm-,$(TCPM_TB_SMALL_TESTS)): test-tcpm-%: $(TCPM_TB_SMALL_BINARY)
	$(call tcpm_tb_test,$*,$(TCPM_TB_SMALL_BINARY),$(TCPM_TB_SMALL_BUILD))

$(addprefix build-test-tcpm-,$(TCPM_TB_TESTS)): $(TCPM_TB_BINARY)
	@echo "$<"

$(addprefix build-test-tcpm-,$(TCPM_TB_SMALL_TESTS)): $(TCPM_TB_SMALL_BINARY)
	@echo "$<"

test-tcpm: $(addprefix test-tcpm-,$(TCPM_TB_TESTS) $(TCPM_TB_SMALL_TESTS))
	@echo "test-tcpm: passed $(TCPM_TB_TESTS) $(TCPM_TB_SMALL_TESTS)"

test-tcpm-ci: $(addprefix test-tcpm-,$(TCPM_CI_TESTS))
	@echo "test-tcpm-ci: passed $(TCPM_CI_TESTS)"
