MODEL_BUILD := $(BUILD)/model
MODEL_CXX ?= g++
# -O2 only, never -march=native
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -Idv/model
MODEL_LIB_SRCS := $(wildcard dv/model/ilm_*.cpp)
MODEL_HDRS := $(wildcard dv/model/*.h)
MODEL_CASES := dv/tests/cases/model_dump.txt
DETECT_CASES := dv/tests/cases/detect_dump.txt
ACCURACY_SWEEPS := dv/tests/cases/accuracy.txt
ACCURACY_DL_SWEEPS := dv/tests/cases/accuracy_dl.txt
PREC_CASES := dv/tests/cases/prec_dump.txt

UNIT_TESTS += test-model accuracy accuracy-dl

.PHONY: test-model accuracy accuracy-dl

$(MODEL_BUILD)/test_model: $(MODEL_LIB_SRCS) dv/model/test_model.cpp dv/model/test_support.cpp $(MODEL_HDRS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $(filter %.cpp,$^) -o $@

$(MODEL_BUILD)/test_downlink: $(MODEL_LIB_SRCS) dv/model/test_downlink.cpp dv/model/test_support.cpp $(MODEL_HDRS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $(filter %.cpp,$^) -o $@

$(MODEL_BUILD)/model_dump: $(MODEL_LIB_SRCS) dv/model/model_dump.cpp $(MODEL_HDRS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $(filter %.cpp,$^) -o $@

$(MODEL_BUILD)/detect_dump: $(MODEL_LIB_SRCS) dv/model/detect_dump.cpp $(MODEL_HDRS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $(filter %.cpp,$^) -o $@

$(MODEL_BUILD)/accuracy: $(MODEL_LIB_SRCS) dv/model/accuracy.cpp $(MODEL_HDRS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $(filter %.cpp,$^) -o $@

# model self-tests, then the NumPy, SciPy and py3gpp checks on dumped cases
test-model: $(MODEL_BUILD)/test_model $(MODEL_BUILD)/test_downlink $(MODEL_BUILD)/model_dump $(MODEL_BUILD)/detect_dump \
		$(MODEL_BUILD)/prec_dump
	$(MODEL_BUILD)/test_model
	$(MODEL_BUILD)/test_downlink
	$(MODEL_BUILD)/model_dump $(MODEL_CASES) $(MODEL_BUILD)/cases.txt
	$(PYTHON) dv/py/check_model.py $(MODEL_BUILD)/cases.txt
	$(MODEL_BUILD)/detect_dump $(DETECT_CASES) $(MODEL_BUILD)/detect.txt
	$(PYTHON) dv/py/check_detect.py $(MODEL_BUILD)/detect.txt
	$(MODEL_BUILD)/prec_dump $(PREC_CASES) $(MODEL_BUILD)/prec_cases.txt
	$(PYTHON) dv/py/check_prec.py $(MODEL_BUILD)/prec_cases.txt

accuracy: $(MODEL_BUILD)/accuracy
	$(MODEL_BUILD)/accuracy $(ACCURACY_SWEEPS)

$(MODEL_BUILD)/prec_dump: $(MODEL_LIB_SRCS) dv/model/prec_dump.cpp $(MODEL_HDRS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $(filter %.cpp,$^) -o $@

$(MODEL_BUILD)/accuracy_dl: $(MODEL_LIB_SRCS) dv/model/accuracy_dl.cpp $(MODEL_HDRS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $(filter %.cpp,$^) -o $@

# downlink port EVM at full load against the float64 RZF
accuracy-dl: $(MODEL_BUILD)/accuracy_dl
	$(MODEL_BUILD)/accuracy_dl $(ACCURACY_DL_SWEEPS)
