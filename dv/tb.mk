TB_BUILD := $(BUILD)/tb
TB_CPP := $(abspath $(wildcard dv/tb/*.cpp))
TB_MODEL_CPP := $(abspath $(wildcard dv/model/ilm_*.cpp))
TB_DEPS := $(wildcard dv/tb/*.cpp dv/tb/*.h dv/model/*.cpp dv/model/*.h include/*.h rtl/*.sv rtl/*.f)

# -O2 for the generated and the harness C++, never -march=native
TB_VERILATOR_FLAGS := --cc --exe --build -j 0 --assert --x-assign unique --x-initial unique \
	--top-module ilm_top --prefix Vilm_top -Wno-fatal \
	-CFLAGS "-O2 -std=c++17 -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/model -I$(CURDIR)/include" \
	-MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2"

TOP_TESTS += test-top test-top-ref

.PHONY: test-top test-top-ref tb-build

$(TB_BUILD)/impl/Vilm_top: $(TB_DEPS)
	@mkdir -p $(TB_BUILD)/impl
	$(VERILATOR) $(TB_VERILATOR_FLAGS) -f rtl/ilm_impl.f $(TB_CPP) $(TB_MODEL_CPP) \
		--Mdir $(TB_BUILD)/impl/obj -o ../Vilm_top >$(TB_BUILD)/impl/build.log 2>&1 \
		|| { tail -n 40 $(TB_BUILD)/impl/build.log; exit 1; }

$(TB_BUILD)/ref/Vilm_top: $(TB_DEPS)
	@mkdir -p $(TB_BUILD)/ref
	$(VERILATOR) $(TB_VERILATOR_FLAGS) -CFLAGS -DILM_TB_REFERENCE -f rtl/ilm_ref.f $(TB_CPP) $(TB_MODEL_CPP) \
		--Mdir $(TB_BUILD)/ref/obj -o ../Vilm_top >$(TB_BUILD)/ref/build.log 2>&1 \
		|| { tail -n 40 $(TB_BUILD)/ref/build.log; exit 1; }

tb-build: $(TB_BUILD)/impl/Vilm_top $(TB_BUILD)/ref/Vilm_top

# TB_ONLY names one test of the case list, as the mutant table does
TB_ONLY ?=
tb_cases = $(if $(TB_ONLY),<(grep -E '^$(TB_ONLY) ' $(1)),$(1))

test-top: $(TB_BUILD)/impl/Vilm_top
	dv/tb/run_tests.sh $< $(call tb_cases,dv/tests/cases/top_impl.txt) $(TB_BUILD)/impl/logs test-top

test-top-ref: $(TB_BUILD)/ref/Vilm_top
	dv/tb/run_tests.sh $< $(call tb_cases,dv/tests/cases/top_ref.txt) $(TB_BUILD)/ref/logs test-top-ref
