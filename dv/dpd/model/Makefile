# =============================================================================
# Makefile
# Build and self-test of the DPD reference model
# =============================================================================

include $(dir $(lastword $(MAKEFILE_LIST)))model.mk

ROOT             := $(abspath $(DPD_MODEL_DIR)/../../..)
DPD_TB_BUILD_DIR ?= $(ROOT)/build/dpd
BUILD_DIR        := $(DPD_TB_BUILD_DIR)/model

CXX      ?= g++
CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra

.PHONY: all check clean

all: $(BUILD_DIR)/kcf_dpd_model_test

$(BUILD_DIR)/kcf_dpd_model_test: $(DPD_MODEL_SOURCES) $(DPD_MODEL_TESTS) $(DPD_MODEL_HEADERS)
	@mkdir -p $(BUILD_DIR)
	$(CXX) $(CXXFLAGS) -I$(DPD_MODEL_DIR) -o $@ $(DPD_MODEL_SOURCES) $(DPD_MODEL_TESTS)

check: $(BUILD_DIR)/kcf_dpd_model_test
	$(BUILD_DIR)/kcf_dpd_model_test

clean:
	rm -rf $(BUILD_DIR)
