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
PREC_DUMP_CASES := dv/tests/cases/prec_dump.txt
ACCURACY_WIDE_SWEEPS := dv/tests/cases/accuracy_wide.txt
ACCURACY_DL_WIDE_SWEEPS := dv/tests/cases/accuracy_dl_wide.txt
ACCURACY_THREADS ?= 2

# the model library and the support code are compiled once and linked into every program
MODEL_LIB_OBJS := $(patsubst dv/model/%.cpp,$(MODEL_BUILD)/obj/%.o,$(MODEL_LIB_SRCS))
MODEL_PROGRAMS := test_model test_downlink test_wide model_dump detect_dump accuracy accuracy_dl prec_dump

# built once by the calling make before test-model, accuracy and accuracy-dl run side by side
TEST_SHARED += $(MODEL_LIB_OBJS) $(MODEL_BUILD)/obj/test_support.o

UNIT_TESTS += test-model accuracy accuracy-dl

.PHONY: test-model accuracy accuracy-dl accuracy-wide accuracy-dl-wide

$(MODEL_BUILD)/obj/%.o: dv/model/%.cpp $(MODEL_HDRS)
	@mkdir -p $(MODEL_BUILD)/obj
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -c $< -o $@

$(MODEL_BUILD)/test_model $(MODEL_BUILD)/test_downlink $(MODEL_BUILD)/test_wide: $(MODEL_BUILD)/obj/test_support.o

$(addprefix $(MODEL_BUILD)/,$(MODEL_PROGRAMS)): $(MODEL_BUILD)/%: $(MODEL_BUILD)/obj/%.o $(MODEL_LIB_OBJS)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $^ -o $@

# model self-tests, the NumPy, SciPy and py3gpp checks on dumped cases, then the wide configuration's tests
test-model: $(MODEL_BUILD)/test_model $(MODEL_BUILD)/test_downlink $(MODEL_BUILD)/test_wide $(MODEL_BUILD)/model_dump \
		$(MODEL_BUILD)/detect_dump $(MODEL_BUILD)/prec_dump
	$(MODEL_BUILD)/test_model
	$(MODEL_BUILD)/test_downlink
	$(MODEL_BUILD)/model_dump $(MODEL_CASES) $(MODEL_BUILD)/cases.txt
	$(PYTHON) dv/py/check_model.py $(MODEL_BUILD)/cases.txt
	$(MODEL_BUILD)/detect_dump $(DETECT_CASES) $(MODEL_BUILD)/detect.txt
	$(PYTHON) dv/py/check_detect.py $(MODEL_BUILD)/detect.txt
	$(MODEL_BUILD)/prec_dump $(PREC_DUMP_CASES) $(MODEL_BUILD)/prec_cases.txt
	$(PYTHON) dv/py/check_prec.py $(MODEL_BUILD)/prec_cases.txt
	$(MODEL_BUILD)/test_wide dv/tests/known_issues.txt

accuracy: $(MODEL_BUILD)/accuracy
	$(MODEL_BUILD)/accuracy $(ACCURACY_SWEEPS) dv/tests/known_issues.txt

# downlink port EVM at full load against the float64 RZF
accuracy-dl: $(MODEL_BUILD)/accuracy_dl
	$(MODEL_BUILD)/accuracy_dl $(ACCURACY_DL_SWEEPS)

# outside CI: the same measurements at 64 ports and 16 layers, ACCURACY_THREADS=N to run N sweeps at once
accuracy-wide: $(MODEL_BUILD)/accuracy
	$(MODEL_BUILD)/accuracy $(ACCURACY_WIDE_SWEEPS) dv/tests/known_issues.txt $(ACCURACY_THREADS)

accuracy-dl-wide: $(MODEL_BUILD)/accuracy_dl
	$(MODEL_BUILD)/accuracy_dl $(ACCURACY_DL_WIDE_SWEEPS) $(ACCURACY_THREADS)
