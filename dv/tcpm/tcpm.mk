# =============================================================================
# tcpm.mk : TCP monitor sources and test fragments
# =============================================================================
# Included from the top Makefile after the sketch's source lists. Each
# fragment below adds its unit tests to TESTS, or its top-level tests to
# TCPM_TEST_TARGETS and TCPM_TB_RUNS.

TCPM_RTL_F       := rtl/sre_tcpm.f
TCPM_RTL_SOURCES := $(call list_files,$(TCPM_RTL_F))
TCPM_HEADERS     := rtl/sre_defs.vh rtl/sre_tcpm_defs.vh rtl/tcpm/sre_tcpm_h3.vh

TCPM_TEST_TARGETS :=
TCPM_TB_RUNS      :=

include dv/tcpm/model/tcpm_model.mk
include dv/tcpm/unit/ingress/ingress.mk
include dv/tcpm/unit/conn/conn.mk
include dv/tcpm/unit/track/track.mk
include dv/tcpm/tb/tcpm_tb.mk
