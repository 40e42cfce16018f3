UNIT_TESTS += unit-model

MODEL_TEST_DIR := $(BUILD)/unit/model
MODEL_TEST_SOURCES := dv/unit/model/main.cpp dv/unit/model/test_asm.cpp \
  dv/unit/model/test_model.cpp dv/unit/model/test_cases.cpp dv/unit/model/test_random.cpp \
  dv/asm/gsc_asm.cpp \
  dv/model/gsc_model.cpp dv/model/gsc_fp.cpp dv/model/gsc_sfu.cpp dv/model/gsc_case.cpp
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -ffp-contract=off -fno-fast-math

.PHONY: unit-model
unit-model:
	@mkdir -p $(MODEL_TEST_DIR)
	$(CXX) $(MODEL_CXXFLAGS) -o $(MODEL_TEST_DIR)/model_selftest $(MODEL_TEST_SOURCES)
	$(CXX) $(MODEL_CXXFLAGS) -o $(MODEL_TEST_DIR)/gsc_run dv/model/gsc_run.cpp \
	  dv/asm/gsc_asm.cpp dv/model/gsc_model.cpp dv/model/gsc_fp.cpp dv/model/gsc_sfu.cpp dv/model/gsc_case.cpp
	$(MODEL_TEST_DIR)/model_selftest dv/tests/cases
