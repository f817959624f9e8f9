# =============================================================================
# model.mk
# DPD reference model sources for other makefiles
# =============================================================================

DPD_MODEL_DIR     := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
DPD_MODEL_TESTS   := $(wildcard $(DPD_MODEL_DIR)/*_test.cpp)
DPD_MODEL_SOURCES := $(filter-out $(DPD_MODEL_TESTS),$(wildcard $(DPD_MODEL_DIR)/*.cpp))
DPD_MODEL_HEADERS := $(wildcard $(DPD_MODEL_DIR)/*.h)
