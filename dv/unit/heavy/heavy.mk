# =============================================================================
# heavy.mk : heavy part unit tests
# =============================================================================
# Included by the top Makefile after its source lists. Run one seed with
# make test-heavy SEED=n. The saturation test grows flows to the vote+ and
# vote- limits with maximum-length records and runs about 2.3 million ops. The
# packet saturation test drives one key to vote+ overflow in packet mode with
# increments of 65,535 and runs about 1.1 million ops. The small test runs the
# random test with two sub-tables of four buckets and 64 light counters, the
# size of the formal harness, where the keys of every pool collide.

HEAVY_SOURCES := $(COMMON_SOURCES) \
                 $(SIM_MODELS) \
                 $(COMMON_CHECKERS) \
                 $(filter rtl/core/sre_heavy%,$(RTL_SOURCES)) \
                 dv/checkers/sre_heavy_checker.sv \
                 dv/unit/heavy/tb_sre_heavy.sv

heavy_TOP     := tb_sre_heavy
heavy_SOURCES := $(HEAVY_SOURCES)
heavy_ARGS    := +test=random +ops=200000

# The saturation tests run the binary of the random test with other
# arguments, so the three share one build.
heavy_saturate_BUILD        := heavy
heavy_saturate_ARGS         := +test=saturate
heavy_packet_saturate_BUILD := heavy
heavy_packet_saturate_ARGS  := +test=packet_saturate

heavy_small_TOP     := tb_sre_heavy
heavy_small_SOURCES := $(HEAVY_SOURCES)
heavy_small_VFLAGS  := -GHEAVY_TABLES=2 -GHEAVY_DEPTH=4 -GLIGHT_COUNTERS=64
heavy_small_ARGS    := +test=random +ops=200000
