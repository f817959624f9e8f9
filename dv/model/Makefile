# =============================================================================
# Makefile
# Build and self-test of the reference models
# =============================================================================

include $(dir $(lastword $(MAKEFILE_LIST)))model.mk

ROOT      := $(abspath $(KCF_MODEL_DIR)/../..)
BUILD_DIR := $(ROOT)/build/model

CXX      ?= g++
CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra

.PHONY: all check clean

all: $(BUILD_DIR)/test_model

$(BUILD_DIR)/test_model: $(KCF_MODEL_SOURCES) $(KCF_MODEL_DIR)/test_model.cpp $(KCF_MODEL_HEADERS)
	@mkdir -p $(BUILD_DIR)
	$(CXX) $(CXXFLAGS) -I$(KCF_MODEL_DIR) -o $@ $(KCF_MODEL_SOURCES) $(KCF_MODEL_DIR)/test_model.cpp

check: $(BUILD_DIR)/test_model
	$(BUILD_DIR)/test_model

clean:
	rm -rf $(BUILD_DIR)
