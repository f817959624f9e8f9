# =============================================================================
# model.mk
# Reference model sources for other makefiles
# =============================================================================

KCF_MODEL_DIR     := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
KCF_MODEL_SOURCES := $(KCF_MODEL_DIR)/kcf_model.cpp \
                     $(KCF_MODEL_DIR)/kcf_model_path.cpp \
                     $(KCF_MODEL_DIR)/kcf_model_fair.cpp \
                     $(KCF_MODEL_DIR)/kcf_model_numerics.cpp
KCF_MODEL_HEADERS := $(wildcard $(KCF_MODEL_DIR)/*.h)
