# The same stimulus from different initial flop values must give the same outputs, cycle for cycle
INIT_SEEDS := 1 2 3

TOP_TESTS += test-top-init

.PHONY: test-top-init

test-top-init: $(TB_BUILD)/impl/Vilm_top
	dv/tb/init_seeds.sh $< dv/tests/cases/top_init.txt $(TB_BUILD)/init/logs "$(INIT_SEEDS)"

# Both targets build the same binary in the same folder, so this one waits for test-top to avoid
# two Verilator builds racing on its objects.
run-test-top-init: run-test-top
