TB_BUILD := $(BUILD)/tb
TB_CPP := $(abspath dv/tb/harness.cpp dv/tb/main.cpp)
TB_DEPS := $(wildcard dv/tb/*.h dv/model/*.h include/*.h rtl/*.sv rtl/*.f) dv/tb/harness.cpp dv/tb/main.cpp

# Tests, slot planning and the model never see the Verilated class, so they are compiled once
# and linked into both configurations. A mutant's build points TB_LIB_DIR at the unchanged
# tree's objects, which it then never rebuilds.
TB_LIB_CPP := $(filter-out dv/tb/harness.cpp dv/tb/main.cpp,$(wildcard dv/tb/*.cpp)) \
	$(wildcard dv/model/ilm_*.cpp)
TB_LIB_DIR ?= $(TB_BUILD)/lib
TB_LIB_OBJS := $(addprefix $(TB_LIB_DIR)/,$(notdir $(TB_LIB_CPP:.cpp=.o)))
TB_LIB_CXXFLAGS := -O2 -std=c++17 -faligned-new -Idv/tb -Idv/model -Iinclude

# built once by the calling make before test-top and test-top-ref run side by side
TEST_SHARED += $(TB_LIB_OBJS)

# -O1 for the generated C++ and -O0 for its run-once code, never -march=native. That compiles in
# half the CPU time of -O2 and runs test-top about 15 % slower, which pays because every test-top
# mutant rebuilds the model. -CFLAGS carries no -O level, which would override OPT_FAST.
TB_VERILATOR_FLAGS := --cc --exe --build -j $(VERILATOR_JOBS) --assert --x-assign unique --x-initial unique $(COVERAGE_FLAGS) $(INLINE_FLAGS) \
	--top-module ilm_top --prefix Vilm_top -Wno-fatal \
	-CFLAGS "-std=c++17 -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/model -I$(CURDIR)/include" \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

TOP_TESTS += test-top test-top-ref test-top-wide

.PHONY: test-top test-top-ref test-top-wide tb-build

ifeq ($(TB_LIB_DIR),$(TB_BUILD)/lib)
$(TB_LIB_DIR)/%.o: dv/tb/%.cpp $(wildcard dv/tb/*.h dv/model/*.h include/*.h)
	@mkdir -p $(TB_LIB_DIR)
	$(CXX) $(TB_LIB_CXXFLAGS) -c $< -o $@

$(TB_LIB_DIR)/%.o: dv/model/%.cpp $(wildcard dv/model/*.h)
	@mkdir -p $(TB_LIB_DIR)
	$(CXX) $(TB_LIB_CXXFLAGS) -c $< -o $@
endif

# Verilator's own make does not relink when only a listed object changed, so the binary goes first
$(TB_BUILD)/impl/Vilm_top: $(TB_DEPS) $(TB_LIB_OBJS)
	@mkdir -p $(TB_BUILD)/impl
	rm -f $@
	$(VERILATOR) $(TB_VERILATOR_FLAGS) -f rtl/ilm_impl.f $(TB_CPP) $(abspath $(TB_LIB_OBJS)) \
		--Mdir $(TB_BUILD)/impl/obj -o ../Vilm_top >$(TB_BUILD)/impl/build.log 2>&1 \
		|| { tail -n 40 $(TB_BUILD)/impl/build.log; exit 1; }

$(TB_BUILD)/ref/Vilm_top: $(TB_DEPS) $(TB_LIB_OBJS)
	@mkdir -p $(TB_BUILD)/ref
	rm -f $@
	$(VERILATOR) $(TB_VERILATOR_FLAGS) -CFLAGS -DILM_TB_REFERENCE -f rtl/ilm_ref.f $(TB_CPP) \
		$(abspath $(TB_LIB_OBJS)) \
		--Mdir $(TB_BUILD)/ref/obj -o ../Vilm_top >$(TB_BUILD)/ref/build.log 2>&1 \
		|| { tail -n 40 $(TB_BUILD)/ref/build.log; exit 1; }

$(TB_BUILD)/wide/Vilm_top: $(TB_DEPS) $(TB_LIB_OBJS)
	@mkdir -p $(TB_BUILD)/wide
	rm -f $@
	$(VERILATOR) $(TB_VERILATOR_FLAGS) -CFLAGS -DILM_TB_WIDE -f rtl/ilm_wide.f $(TB_CPP) \
		$(abspath $(TB_LIB_OBJS)) \
		--Mdir $(TB_BUILD)/wide/obj -o ../Vilm_top >$(TB_BUILD)/wide/build.log 2>&1 \
		|| { tail -n 40 $(TB_BUILD)/wide/build.log; exit 1; }

tb-build: $(TB_BUILD)/impl/Vilm_top $(TB_BUILD)/ref/Vilm_top $(TB_BUILD)/wide/Vilm_top

# TB_ONLY names one test of the case list, as the mutant table does
TB_ONLY ?=
tb_cases = $(if $(TB_ONLY),<(grep -E '^$(TB_ONLY) ' $(1)),$(1))

test-top: $(TB_BUILD)/impl/Vilm_top
	dv/tb/run_tests.sh $< $(call tb_cases,dv/tests/cases/top_impl.txt) $(TB_BUILD)/impl/logs test-top

test-top-ref: $(TB_BUILD)/ref/Vilm_top
	dv/tb/run_tests.sh $< $(call tb_cases,dv/tests/cases/top_ref.txt) $(TB_BUILD)/ref/logs test-top-ref

test-top-wide: $(TB_BUILD)/wide/Vilm_top
	dv/tb/run_tests.sh $< $(call tb_cases,dv/tests/cases/top_wide.txt) $(TB_BUILD)/wide/logs test-top-wide

# Outside make test: the full-slot, weight-timing and DDDSU runs of the wide configuration, each a
# case of its own from top_wide_long.txt, with a longer wall-clock limit
WIDE_LONG := full-slot weight-timing dddsu

.PHONY: $(addprefix test-top-wide-,$(WIDE_LONG))

$(addprefix test-top-wide-,$(WIDE_LONG)): test-top-wide-%: $(TB_BUILD)/wide/Vilm_top
	TB_TIMEOUT=$${TB_TIMEOUT:-36000} dv/tb/run_tests.sh $< \
		<(grep -E "^wide_$(subst -,_,$*) " dv/tests/cases/top_wide_long.txt) $(TB_BUILD)/wide/$*/logs $@
