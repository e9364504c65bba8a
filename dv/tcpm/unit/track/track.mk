# =============================================================================
# track.mk : segment tracker unit tests
# =============================================================================
# Included by tcpm.mk. Run one seed with make test-tcpm_track SEED=n. The
# testbench drives hash results of its own choosing into sre_tcpm_track, with
# the connection decision of each record taken from sre_tcpm_model_core, and
# compares every sample and collision with the model. The small test runs it
# with 16 slots per bank.

TCPM_TRACK_SOURCES := $(COMMON_SOURCES) \
                      $(SIM_MODELS) \
                      $(COMMON_CHECKERS) \
                      $(filter rtl/tcpm/sre_tcpm_track%,$(TCPM_RTL_SOURCES)) \
                      $(wildcard dv/tcpm/checkers/sre_tcpm_track*_checker.sv) \
                      dv/tcpm/unit/track/tb_sre_tcpm_track.sv \
                      $(sort dv/tcpm/model/sre_tcpm_model.c $(wildcard dv/tcpm/model/sre_tcpm_model*.c))
TCPM_TRACK_DEPS    := rtl/sre_tcpm_defs.vh \
                      dv/tcpm/model/sre_tcpm_model.h \
                      dv/tcpm/model/sre_tcpm_model_dpi.svh \
                      dv/tcpm/unit/common/sre_tcpm_unit_flows.svh
TCPM_TRACK_VFLAGS  := -Irtl/tcpm -Idv/tcpm/model -Idv/tcpm/unit/common \
                      -CFLAGS "-O2 -I$(abspath dv/tcpm/model)"

TESTS += tcpm_track tcpm_track_small

tcpm_track_TOP     := tb_sre_tcpm_track
tcpm_track_SOURCES := $(TCPM_TRACK_SOURCES)
tcpm_track_DEPS    := $(TCPM_TRACK_DEPS)
tcpm_track_VFLAGS  := $(TCPM_TRACK_VFLAGS)
tcpm_track_ARGS    := +records=150000

tcpm_track_small_TOP     := tb_sre_tcpm_track
tcpm_track_small_SOURCES := $(TCPM_TRACK_SOURCES)
tcpm_track_small_DEPS    := $(TCPM_TRACK_DEPS)
tcpm_track_small_VFLAGS  := $(TCPM_TRACK_VFLAGS) -GTRACK_SLOTS=16
tcpm_track_small_ARGS    := +records=150000
