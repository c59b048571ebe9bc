CHASE_BUILD := $(BUILD)/chase_tb
CHASE_CASES := dv/tests/cases/chase.txt
CHASE_TB := dv/unit/chase/ilm_chase_tb.sv
CHASE_CPP := $(abspath dv/unit/chase/tb_chase.cpp $(wildcard dv/model/ilm_*.cpp))
CHASE_DEPS := $(CHASE_TB) $(CHASE_CPP) $(wildcard dv/model/*.h rtl/*.sv rtl/*.f)

# -O1 for the generated and the bench C++, never -march=native. -CFLAGS carries no -O level,
# which would override OPT_FAST.
CHASE_VERILATOR_FLAGS = --cc --exe --build -j $(VERILATOR_JOBS) --assert --x-assign unique --x-initial unique $(COVERAGE_FLAGS) $(INLINE_FLAGS) \
	--top-module ilm_chase_tb -Wno-fatal \
	-CFLAGS "-std=c++17 -I$(CURDIR)/dv/model $(1)" \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

UNIT_TESTS += test-chase

.PHONY: test-chase

$(CHASE_BUILD)/ref/Vilm_chase_tb: $(CHASE_DEPS)
	@mkdir -p $(CHASE_BUILD)/ref
	$(VERILATOR) $(call CHASE_VERILATOR_FLAGS,) -f rtl/ilm_ref.f $(CHASE_TB) $(CHASE_CPP) \
		--Mdir $(CHASE_BUILD)/ref/obj -o ../Vilm_chase_tb >$(CHASE_BUILD)/ref/build.log 2>&1 \
		|| { tail -n 40 $(CHASE_BUILD)/ref/build.log; exit 1; }

$(CHASE_BUILD)/impl/Vilm_chase_tb: $(CHASE_DEPS)
	@mkdir -p $(CHASE_BUILD)/impl
	$(VERILATOR) $(call CHASE_VERILATOR_FLAGS,-DILM_CFG_IMPL) -f rtl/ilm_impl.f $(CHASE_TB) $(CHASE_CPP) \
		--Mdir $(CHASE_BUILD)/impl/obj -o ../Vilm_chase_tb >$(CHASE_BUILD)/impl/build.log 2>&1 \
		|| { tail -n 40 $(CHASE_BUILD)/impl/build.log; exit 1; }

$(CHASE_BUILD)/wide/Vilm_chase_tb: $(CHASE_DEPS)
	@mkdir -p $(CHASE_BUILD)/wide
	$(VERILATOR) $(call CHASE_VERILATOR_FLAGS,-DILM_CFG_WIDE) -f rtl/ilm_wide.f $(CHASE_TB) $(CHASE_CPP) \
		--Mdir $(CHASE_BUILD)/wide/obj -o ../Vilm_chase_tb >$(CHASE_BUILD)/wide/build.log 2>&1 \
		|| { tail -n 40 $(CHASE_BUILD)/wide/build.log; exit 1; }

test-chase: $(if $(FIRST_FAIL),,$(CHASE_BUILD)/ref/Vilm_chase_tb $(CHASE_BUILD)/impl/Vilm_chase_tb \
		$(CHASE_BUILD)/wide/Vilm_chase_tb)
	dv/unit/chase/run.sh $(CHASE_BUILD) $(CHASE_CASES)

# equivalence of ilm_chase with the copy in MUTANT_GOLD, for mutant rows
.PHONY: prove-chase

prove-chase:
	dv/mutants/prove.sh $(BUILD) ilm_chase $(MUTANT_GOLD)
