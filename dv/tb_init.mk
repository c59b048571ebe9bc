# The same stimulus from different initial flop values must give the same outputs, cycle for cycle
INIT_SEEDS := 1 2 3

TOP_TESTS += test-top-init

.PHONY: test-top-init

test-top-init: $(TB_BUILD)/impl/Vilm_top
	dv/tb/init_seeds.sh $< dv/tests/cases/top_init.txt $(TB_BUILD)/init/logs "$(INIT_SEEDS)"
