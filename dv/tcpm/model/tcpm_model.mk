# =============================================================================
# tcpm_model.mk : TCP monitor reference model build and self-test
# =============================================================================

TCPM_MODEL_SRC_DIR   := dv/tcpm/model
TCPM_MODEL_BUILD_DIR := $(BUILD)/tcpm_model
TCPM_MODEL_CC        ?= gcc
TCPM_MODEL_CXX       ?= g++
TCPM_MODEL_CFLAGS    := -O2 -Wall -Wextra -Werror
TCPM_MODEL_SOURCES   := $(TCPM_MODEL_SRC_DIR)/sre_tcpm_model.c
TCPM_MODEL_HEADERS   := $(TCPM_MODEL_SRC_DIR)/sre_tcpm_model.h
TCPM_MODEL_DPI_SVH   := $(TCPM_MODEL_SRC_DIR)/sre_tcpm_model_dpi.svh
TCPM_MODEL_DPI_DIR   := $(TCPM_MODEL_BUILD_DIR)/dpi
TCPM_MODEL_DPI_HDR   := $(TCPM_MODEL_DPI_DIR)/Vsre_tcpm_model_dpi_top__Dpi.h

.PHONY: tcpm-model-selftest tcpm-model-dpi-check

tcpm-model-selftest: $(TCPM_MODEL_BUILD_DIR)/test_tcpm_model tcpm-model-dpi-check
	$(TCPM_MODEL_BUILD_DIR)/test_tcpm_model

$(TCPM_MODEL_BUILD_DIR)/test_tcpm_model: $(TCPM_MODEL_SRC_DIR)/test_tcpm_model.c \
                                         $(TCPM_MODEL_SOURCES) $(TCPM_MODEL_HEADERS)
	@mkdir -p $(TCPM_MODEL_BUILD_DIR)
	$(TCPM_MODEL_CC) $(TCPM_MODEL_CFLAGS) -o $@ $(TCPM_MODEL_SRC_DIR)/test_tcpm_model.c \
	  $(TCPM_MODEL_SOURCES)

# The simulator's own prototypes of the imports must agree with the C
# declarations, in C and in C++.
$(TCPM_MODEL_DPI_HDR): $(TCPM_MODEL_DPI_SVH)
	@mkdir -p $(TCPM_MODEL_DPI_DIR)
	printf 'module sre_tcpm_model_dpi_top;\n`include "sre_tcpm_model_dpi.svh"\nendmodule\n' \
	  > $(TCPM_MODEL_DPI_DIR)/sre_tcpm_model_dpi_top.sv
	verilator --dpi-hdr-only --Mdir $(TCPM_MODEL_DPI_DIR) -I$(TCPM_MODEL_SRC_DIR) \
	  $(TCPM_MODEL_DPI_DIR)/sre_tcpm_model_dpi_top.sv

tcpm-model-dpi-check: $(TCPM_MODEL_DPI_HDR) $(TCPM_MODEL_SOURCES) $(TCPM_MODEL_HEADERS)
	$(eval TCPM_MODEL_SVDPI_DIR := $(shell verilator --getenv VERILATOR_ROOT)/include/vltstd)
	test -f $(TCPM_MODEL_SVDPI_DIR)/svdpi.h
	printf '#include "Vsre_tcpm_model_dpi_top__Dpi.h"\n#include "sre_tcpm_model.h"\n' \
	  > $(TCPM_MODEL_DPI_DIR)/prototypes.c
	$(TCPM_MODEL_CC) $(TCPM_MODEL_CFLAGS) -fsyntax-only -I$(TCPM_MODEL_DPI_DIR) \
	  -I$(TCPM_MODEL_SRC_DIR) -I$(TCPM_MODEL_SVDPI_DIR) $(TCPM_MODEL_DPI_DIR)/prototypes.c
	$(TCPM_MODEL_CXX) $(TCPM_MODEL_CFLAGS) -fsyntax-only -x c++ -I$(TCPM_MODEL_DPI_DIR) \
	  -I$(TCPM_MODEL_SRC_DIR) -I$(TCPM_MODEL_SVDPI_DIR) $(TCPM_MODEL_DPI_DIR)/prototypes.c
	$(TCPM_MODEL_CC) $(TCPM_MODEL_CFLAGS) -fsyntax-only -I$(TCPM_MODEL_SVDPI_DIR) \
	  -include $(TCPM_MODEL_DPI_HDR) $(TCPM_MODEL_SOURCES)
