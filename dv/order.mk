ORDER_BUILD := $(BUILD)/order_tb
ORDER_CASES := dv/tests/cases/order.txt
ORDER_TB := dv/unit/order/ilm_order_bench_pkg.sv dv/unit/order/ilm_order_tb.sv
ORDER_CPP := $(abspath dv/unit/order/tb_order.cpp $(wildcard dv/model/ilm_*.cpp))
ORDER_DEPS := $(ORDER_TB) $(ORDER_CPP) $(wildcard dv/unit/order/*.h dv/model/*.h rtl/*.sv rtl/*.svh rtl/*.f)

# -O1 for the generated and the bench C++, never -march=native. -CFLAGS carries no -O level,
# which would override OPT_FAST.
ORDER_VERILATOR_FLAGS = --cc --exe --build -j $(VERILATOR_JOBS) --assert --x-assign unique --x-initial unique $(COVERAGE_FLAGS) $(INLINE_FLAGS) \
	--top-module $(or $(2),ilm_order_tb) -Wno-fatal \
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

# the wide build runs a short case list of its own
$(ORDER_BUILD)/wide/Vilm_order_tb: $(ORDER_DEPS)
	@mkdir -p $(ORDER_BUILD)/wide
	$(VERILATOR) $(call ORDER_VERILATOR_FLAGS,-DILM_CFG_WIDE) -f rtl/ilm_wide.f $(ORDER_TB) $(ORDER_CPP) \
		--Mdir $(ORDER_BUILD)/wide/obj -o ../Vilm_order_tb >$(ORDER_BUILD)/wide/build.log 2>&1 \
		|| { tail -n 40 $(ORDER_BUILD)/wide/build.log; exit 1; }

# ORDER_FIRST_FAIL=1 stops at the first failing case, as a mutant run needs no more, and
# ORDER_CONFIGS=impl runs the seeds of one configuration
ORDER_FIRST_FAIL ?=
ORDER_CONFIGS ?= ref impl wide

test-order: $(if $(FIRST_FAIL),,$(foreach config,$(ORDER_CONFIGS),$(ORDER_BUILD)/$(config)/Vilm_order_tb))
	ORDER_FIRST_FAIL=$(ORDER_FIRST_FAIL) ORDER_CONFIGS="$(ORDER_CONFIGS)" dv/unit/order/run.sh $(ORDER_BUILD) $(ORDER_CASES)

# Step benches. dv/unit/order/step_<step>/ holds the bench top ilm_order_<step>_tb.sv, its C++
# harness tb_<step>.cpp and rtl.f, the RTL files the step needs, so that a step builds without
# the others. test-order-<step> builds and runs both configurations with ORDER_STEP_SEED.
ORDER_STEPS := fill front select sort filter
ORDER_STEP_SEED ?= 1
ORDER_MODEL_CPP := $(abspath $(wildcard dv/model/ilm_*.cpp))

.PHONY: $(addprefix test-order-,$(ORDER_STEPS))

define ORDER_STEP_RULES
$(BUILD)/order_$(1)/$(2)/Vilm_order_$(1)_tb: $$(wildcard dv/unit/order/step_$(1)/*) $$(wildcard dv/unit/order/*.h dv/unit/order/*.sv dv/model/*.h rtl/*.sv rtl/*.svh) $$(ORDER_MODEL_CPP)
	@mkdir -p $(BUILD)/order_$(1)/$(2)
	$$(VERILATOR) $$(call ORDER_VERILATOR_FLAGS,$(3),ilm_order_$(1)_tb) $(if $(3),+define+ILM_CFG_IMPL) \
		-f dv/unit/order/step_$(1)/rtl.f dv/unit/order/step_$(1)/ilm_order_$(1)_tb.sv \
		$(abspath dv/unit/order/step_$(1)/tb_$(1).cpp) $$(ORDER_MODEL_CPP) \
		--Mdir $(BUILD)/order_$(1)/$(2)/obj -o ../Vilm_order_$(1)_tb >$(BUILD)/order_$(1)/$(2)/build.log 2>&1 \
		|| { tail -n 40 $(BUILD)/order_$(1)/$(2)/build.log; exit 1; }
endef

define ORDER_STEP_TEST
test-order-$(1): $(BUILD)/order_$(1)/ref/Vilm_order_$(1)_tb $(BUILD)/order_$(1)/impl/Vilm_order_$(1)_tb
	@status=0; for config in ref impl; do \
		$(BUILD)/order_$(1)/$$$$config/Vilm_order_$(1)_tb --seed=$$(ORDER_STEP_SEED) \
			>$(BUILD)/order_$(1)/$$$$config/run.log 2>&1 || status=1; \
		grep -E "^(PASS|FAIL|figure) |^  error: |^[0-9]+ passed" $(BUILD)/order_$(1)/$$$$config/run.log \
			| sed "s/^/$$$$config: /"; \
		grep -qE "^[0-9]+ passed, 0 failed$$$$" $(BUILD)/order_$(1)/$$$$config/run.log || status=1; \
	done; exit $$$$status
endef

$(foreach step,$(ORDER_STEPS),$(eval $(call ORDER_STEP_RULES,$(step),ref,)))
$(foreach step,$(ORDER_STEPS),$(eval $(call ORDER_STEP_RULES,$(step),impl,-DILM_CFG_IMPL)))
$(foreach step,$(ORDER_STEPS),$(eval $(call ORDER_STEP_TEST,$(step))))

# Job intervals at the wide configuration (64 ports, 16 layers), outside CI. The driver checks
# timing only: it sends QR words of random value and compares no word with the model.
ORDER_WIDE_DIR := $(ORDER_BUILD)/interval_wide

$(ORDER_WIDE_DIR)/Vilm_order_tb: $(ORDER_TB) dv/unit/order/wide/tb_interval.cpp $(wildcard rtl/*.sv rtl/*.svh) rtl/ilm_wide.f
	@mkdir -p $(ORDER_WIDE_DIR)
	$(VERILATOR) --cc --exe --build -j $(VERILATOR_JOBS) --assert --x-assign unique --x-initial unique \
		--top-module ilm_order_tb -Wno-fatal -CFLAGS "-std=c++17" \
		-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
		-f rtl/ilm_wide.f $(ORDER_TB) $(abspath dv/unit/order/wide/tb_interval.cpp) \
		--Mdir $(ORDER_WIDE_DIR)/obj -o ../Vilm_order_tb >$(ORDER_WIDE_DIR)/build.log 2>&1 \
		|| { tail -n 40 $(ORDER_WIDE_DIR)/build.log; exit 1; }

.PHONY: order-interval-wide

order-interval-wide: $(ORDER_WIDE_DIR)/Vilm_order_tb
	@$< --seed=1 >$(ORDER_WIDE_DIR)/run.log 2>&1; status=$$?; \
		grep -E "^(PASS|FAIL|figure) " $(ORDER_WIDE_DIR)/run.log; exit $$status
