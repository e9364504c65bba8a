# =============================================================================
# ingress.mk : monitor ingress and hash unit test, H3 table
# =============================================================================
# Included from tcpm.mk. The test drives one ingress into three hash units, at
# the default size and at both size limits, and passes only after checking
# every output field of at least 100,000 TCP records against a reference
# written from the specification.

TESTS += tcpm_ingress

tcpm_ingress_TOP     := tb_sre_tcpm_ingress
tcpm_ingress_SOURCES := $(COMMON_SOURCES) \
                        $(SIM_MODELS) \
                        $(COMMON_CHECKERS) \
                        rtl/tcpm/sre_tcpm_ingress.v \
                        rtl/tcpm/sre_tcpm_hash.v \
                        dv/tcpm/checkers/sre_tcpm_ingress_checker.sv \
                        dv/tcpm/checkers/sre_tcpm_hash_checker.sv \
                        dv/tcpm/unit/ingress/tb_sre_tcpm_ingress.sv
tcpm_ingress_DEPS    := $(TCPM_HEADERS)
tcpm_ingress_VFLAGS  := +incdir+rtl/tcpm

# -----------------------------------------------------------------------------
# H3 column table
# -----------------------------------------------------------------------------
# tcpm-h3 rewrites the committed table, and tcpm-h3-check fails when a fresh
# draw differs from it.
TCPM_H3_SCRIPT := scripts/gen_tcpm_h3.py
TCPM_H3_TABLE  := rtl/tcpm/sre_tcpm_h3.vh

.PHONY: tcpm-h3 tcpm-h3-check

tcpm-h3:
	@$(call need,python3)
	python3 $(TCPM_H3_SCRIPT) $(TCPM_H3_TABLE)

tcpm-h3-check:
	@$(call need,python3)
	@mkdir -p $(BUILD)/tcpm
	python3 $(TCPM_H3_SCRIPT) $(BUILD)/tcpm/sre_tcpm_h3.vh
	cmp $(BUILD)/tcpm/sre_tcpm_h3.vh $(TCPM_H3_TABLE)
	@echo "tcpm-h3-check: $(TCPM_H3_TABLE) matches a fresh draw"
