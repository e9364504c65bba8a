# =============================================================================
# conn.mk : connection table unit tests
# =============================================================================
# Included by tcpm.mk. Run one seed with make test-tcpm_conn SEED=n. The
# testbench drives hash results of its own choosing into sre_tcpm_conn and
# compares every decision with sre_tcpm_model_core. The small test runs it
# with 16 entries, where the indices of every pool collide.

TCPM_CONN_SOURCES := $(COMMON_SOURCES) \
                     $(SIM_MODELS) \
                     $(COMMON_CHECKERS) \
                     $(filter rtl/tcpm/sre_tcpm_conn%,$(TCPM_RTL_SOURCES)) \
                     $(wildcard dv/tcpm/checkers/sre_tcpm_conn*_checker.sv) \
                     dv/tcpm/unit/conn/tb_sre_tcpm_conn.sv \
                     $(sort dv/tcpm/model/sre_tcpm_model.c $(wildcard dv/tcpm/model/sre_tcpm_model*.c))
TCPM_CONN_DEPS    := rtl/sre_tcpm_defs.vh \
                     dv/tcpm/model/sre_tcpm_model.h \
                     dv/tcpm/model/sre_tcpm_model_dpi.svh \
                     dv/tcpm/unit/common/sre_tcpm_unit_flows.svh
TCPM_CONN_VFLAGS  := -Irtl/tcpm -Idv/tcpm/model -Idv/tcpm/unit/common \
                     -CFLAGS "-O2 -I$(abspath dv/tcpm/model)"

TESTS += tcpm_conn tcpm_conn_small

tcpm_conn_TOP     := tb_sre_tcpm_conn
tcpm_conn_SOURCES := $(TCPM_CONN_SOURCES)
tcpm_conn_DEPS    := $(TCPM_CONN_DEPS)
tcpm_conn_VFLAGS  := $(TCPM_CONN_VFLAGS)
tcpm_conn_ARGS    := +records=150000

tcpm_conn_small_TOP     := tb_sre_tcpm_conn
tcpm_conn_small_SOURCES := $(TCPM_CONN_SOURCES)
tcpm_conn_small_DEPS    := $(TCPM_CONN_DEPS)
tcpm_conn_small_VFLAGS  := $(TCPM_CONN_VFLAGS) -GCONN_ENTRIES=16
tcpm_conn_small_ARGS    := +records=150000
