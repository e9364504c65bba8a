# =============================================================================
# model.mk : reference model build and self-test
# =============================================================================

MODEL_SRC_DIR   := dv/model
MODEL_BUILD_DIR := $(BUILD)/model
MODEL_CC        ?= gcc
MODEL_CXX       ?= g++
MODEL_CFLAGS    := -O2 -Wall -Wextra -Werror
MODEL_SOURCES   := $(MODEL_SRC_DIR)/sre_model.c \
                   $(MODEL_SRC_DIR)/sre_model_export.c \
                   $(MODEL_SRC_DIR)/sre_truth.c
MODEL_HEADERS   := $(MODEL_SRC_DIR)/sre_model.h
MODEL_DPI_SVH   := $(MODEL_SRC_DIR)/sre_model_dpi.svh
MODEL_DPI_DIR   := $(MODEL_BUILD_DIR)/dpi
MODEL_DPI_HDR   := $(MODEL_DPI_DIR)/Vsre_model_dpi_top__Dpi.h

.PHONY: model-selftest model-dpi-check

model-selftest: $(MODEL_BUILD_DIR)/test_model model-dpi-check
	$(MODEL_BUILD_DIR)/test_model

$(MODEL_BUILD_DIR)/test_model: $(MODEL_SRC_DIR)/test_model.c $(MODEL_SOURCES) $(MODEL_HEADERS)
	@mkdir -p $(MODEL_BUILD_DIR)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(MODEL_SRC_DIR)/test_model.c $(MODEL_SOURCES)

# The simulator's own prototypes of the imports must agree with the C
# declarations, in C and in C++.
$(MODEL_DPI_HDR): $(MODEL_DPI_SVH)
	@mkdir -p $(MODEL_DPI_DIR)
	printf 'module sre_model_dpi_top;\n`include "sre_model_dpi.svh"\nendmodule\n' \
	  > $(MODEL_DPI_DIR)/sre_model_dpi_top.sv
	verilator --dpi-hdr-only --Mdir $(MODEL_DPI_DIR) -I$(MODEL_SRC_DIR) \
	  $(MODEL_DPI_DIR)/sre_model_dpi_top.sv

model-dpi-check: $(MODEL_DPI_HDR) $(MODEL_SOURCES) $(MODEL_HEADERS)
	$(eval MODEL_SVDPI_DIR := $(shell verilator --getenv VERILATOR_ROOT)/include/vltstd)
	test -f $(MODEL_SVDPI_DIR)/svdpi.h
	printf '#include "Vsre_model_dpi_top__Dpi.h"\n#include "sre_model.h"\n' \
	  > $(MODEL_DPI_DIR)/prototypes.c
	$(MODEL_CC) $(MODEL_CFLAGS) -fsyntax-only -I$(MODEL_DPI_DIR) -I$(MODEL_SRC_DIR) \
	  -I$(MODEL_SVDPI_DIR) $(MODEL_DPI_DIR)/prototypes.c
	$(MODEL_CXX) $(MODEL_CFLAGS) -fsyntax-only -x c++ -I$(MODEL_DPI_DIR) -I$(MODEL_SRC_DIR) \
	  -I$(MODEL_SVDPI_DIR) $(MODEL_DPI_DIR)/prototypes.c
	$(MODEL_CC) $(MODEL_CFLAGS) -fsyntax-only -I$(MODEL_SVDPI_DIR) \
	  -include $(MODEL_DPI_HDR) $(MODEL_SOURCES)
