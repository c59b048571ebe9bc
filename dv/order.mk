ORDER_BUILD := $(BUILD)/order_tb
ORDER_CASES := dv/tests/cases/order.txt
ORDER_TB := dv/unit/order/ilm_order_tb.sv
ORDER_CPP := $(abspath dv/unit/order/tb_order.cpp $(wildcard dv/model/ilm_*.cpp))
ORDER_DEPS := $(ORDER_TB) $(ORDER_CPP) $(wildcard dv/model/*.h rtl/*.sv rtl/*.f)

# -O1 for the generated and the bench C++, never -march=native. -CFLAGS carries no -O level,
# which would override OPT_FAST.
ORDER_VERILATOR_FLAGS = --cc --exe --build -j $(VERILATOR_JOBS) --assert --x-assign unique --x-initial unique $(COVERAGE_FLAGS) $(INLINE_FLAGS) \
	--top-module ilm_order_tb -Wno-fatal \
	-CFLAGS "-std=c++17 -I$(CURDIR)/dv/model $(1)" \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

UNIT_TESTS += test-order

.PHONY: test-order

$(ORDER_BUILD)/ref/Vilm_order_tb: $(ORDER_DEPS)
	@mkdir -p $(ORDER_BUILD)/ref
	$(VERILATOR) $(call ORDER_VERILATOR_FLAGS,) -f rtl/ilm_ref.f $(ORDER_TB) $(ORDER_CPP) \
		--Mdir $(ORDER_BUILD)/ref/obj -o ../Vilm_order_tb >$(ORDER_BUILD)/ref/build.log 2>&1 \
		|| { tail -n 40 $(ORDER_BUILD)/ref/build.log; exit 1; }

$(ORDER_BUILD)/impl/Vilm_order_tb: $(ORDER_DEPS)
	@mkdir -p $(ORDER_BUILD)/impl
	$(VERILATOR) $(call ORDER_VERILATOR_FLAGS,-DILM_CFG_IMPL) -f rtl/ilm_impl.f $(ORDER_TB) $(ORDER_CPP) \
		--Mdir $(ORDER_BUILD)/impl/obj -o ../Vilm_order_tb >$(ORDER_BUILD)/impl/build.log 2>&1 \
		|| { tail -n 40 $(ORDER_BUILD)/impl/build.log; exit 1; }

# ORDER_FIRST_FAIL=1 stops at the first failing case, as a mutant run needs no more, and
# ORDER_CONFIGS=impl runs the seeds of one configuration
ORDER_FIRST_FAIL ?=
ORDER_CONFIGS ?= ref impl

test-order: $(if $(FIRST_FAIL),,$(foreach config,$(ORDER_CONFIGS),$(ORDER_BUILD)/$(config)/Vilm_order_tb))
	ORDER_FIRST_FAIL=$(ORDER_FIRST_FAIL) ORDER_CONFIGS="$(ORDER_CONFIGS)" dv/unit/order/run.sh $(ORDER_BUILD) $(ORDER_CASES)
