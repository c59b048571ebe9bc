PREC_BUILD := $(BUILD)/prec_tb
PREC_CASES := dv/tests/cases/prec.txt
PREC_TB := dv/unit/prec/ilm_prec_tb.sv
PREC_CPP := $(abspath dv/unit/prec/tb_prec.cpp $(wildcard dv/model/ilm_*.cpp))
PREC_DEPS := $(PREC_TB) $(PREC_CPP) $(wildcard dv/model/*.h rtl/*.sv rtl/*.f)

# -O2 for the generated and the bench C++, never -march=native
PREC_VERILATOR_FLAGS = --cc --exe --build -j 0 --assert --x-assign unique --x-initial unique \
	--top-module ilm_prec_tb -Wno-fatal \
	-CFLAGS "-O2 -std=c++17 -I$(CURDIR)/dv/model $(1)" \
	-MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2"

UNIT_TESTS += test-prec

.PHONY: test-prec

$(PREC_BUILD)/ref/Vilm_prec_tb: $(PREC_DEPS)
	@mkdir -p $(PREC_BUILD)/ref
	$(VERILATOR) $(call PREC_VERILATOR_FLAGS,) -f rtl/ilm_ref.f $(PREC_TB) $(PREC_CPP) \
		--Mdir $(PREC_BUILD)/ref/obj -o ../Vilm_prec_tb >$(PREC_BUILD)/ref/build.log 2>&1 \
		|| { tail -n 40 $(PREC_BUILD)/ref/build.log; exit 1; }

$(PREC_BUILD)/impl/Vilm_prec_tb: $(PREC_DEPS)
	@mkdir -p $(PREC_BUILD)/impl
	$(VERILATOR) $(call PREC_VERILATOR_FLAGS,-DILM_CFG_IMPL) -f rtl/ilm_impl.f $(PREC_TB) $(PREC_CPP) \
		--Mdir $(PREC_BUILD)/impl/obj -o ../Vilm_prec_tb >$(PREC_BUILD)/impl/build.log 2>&1 \
		|| { tail -n 40 $(PREC_BUILD)/impl/build.log; exit 1; }

test-prec: $(PREC_BUILD)/ref/Vilm_prec_tb $(PREC_BUILD)/impl/Vilm_prec_tb
	dv/unit/prec/run.sh $(PREC_BUILD) $(PREC_CASES)
