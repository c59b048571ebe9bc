# The same stimulus from different initial flop values must give the same outputs, cycle for cycle
INIT_SEEDS := 1 2 3

TOP_TESTS += test-top-init

.PHONY: test-top-init

test-top-init: $(TB_BUILD)/impl/Vilm_top
	dv/tb/init_seeds.sh $< dv/tests/cases/top_init.txt $(TB_BUILD)/init/logs "$(INIT_SEEDS)"

# Both targets build the same binary in the same folder, so this one waits for test-top to avoid
# two Verilator builds racing on its objects.
run-test-top-init: run-test-top

# Outside make test: the implementation case list from new initial flop seeds, each failure with
# the command that repeats it. SWEEP_SEEDS names the seeds, else SWEEP_COUNT are drawn and printed.
SWEEP_COUNT ?= 3
SWEEP_SEEDS ?=

.PHONY: test-top-sweep

test-top-sweep: $(TB_BUILD)/impl/Vilm_top
	seeds="$(SWEEP_SEEDS)"; [ -n "$$seeds" ] || seeds=$$(shuf -i 1-2147483647 -n $(SWEEP_COUNT) | xargs); \
	dv/tb/sweep_seeds.sh $< $(call tb_cases,dv/tests/cases/top_impl.txt) $(TB_BUILD)/sweep/logs test-top-sweep "$$seeds"
