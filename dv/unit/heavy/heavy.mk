# =============================================================================
# heavy.mk : heavy part unit tests
# =============================================================================
# Included by the top Makefile after its source lists. Run one seed with
# make test-heavy SEED=n. The saturation test grows flows to the vote+ and
# vote- limits with maximum-length records and runs about 2.3 million ops.

HEAVY_SOURCES := $(COMMON_SOURCES) \
                 $(SIM_MODELS) \
                 $(COMMON_CHECKERS) \
                 $(filter rtl/core/sre_heavy%,$(RTL_SOURCES)) \
                 dv/checkers/sre_heavy_checker.sv \
                 dv/unit/heavy/tb_sre_heavy.sv

heavy_TOP     := tb_sre_heavy
heavy_SOURCES := $(HEAVY_SOURCES)
heavy_ARGS    := +test=random +ops=200000

heavy_saturate_TOP     := tb_sre_heavy
heavy_saturate_SOURCES := $(HEAVY_SOURCES)
heavy_saturate_ARGS    := +test=saturate
