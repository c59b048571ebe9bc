PREC_BUILD := $(BUILD)/prec_tb
PREC_CASES := dv/tests/cases/prec.txt
PREC_TB := dv/unit/prec/ilm_prec_tb.sv
PREC_CPP := $(abspath dv/unit/prec/tb_prec.cpp $(wildcard dv/model/ilm_*.cpp))
PREC_DEPS := $(PREC_TB) $(PREC_CPP) $(wildcard dv/model/*.h rtl/*.sv rtl/*.svh rtl/*.f)
MERGE_TB := dv/unit/prec/ilm_ws_merge_tb.sv

# -O1 for the generated and the bench C++, never -march=native. -CFLAGS carries no -O level,
# which would override OPT_FAST.
PREC_VERILATOR_FLAGS = --cc --exe --build -j $(VERILATOR_JOBS) --assert --x-assign unique --x-initial unique $(COVERAGE_FLAGS) $(INLINE_FLAGS) \
	--top-module ilm_prec_tb -Wno-fatal \
	-CFLAGS "-std=c++17 -I$(CURDIR)/dv/model $(1)" \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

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

$(PREC_BUILD)/wide/Vilm_prec_tb: $(PREC_DEPS)
	@mkdir -p $(PREC_BUILD)/wide
	$(VERILATOR) $(call PREC_VERILATOR_FLAGS,-DILM_CFG_WIDE) -f rtl/ilm_wide.f $(PREC_TB) $(PREC_CPP) \
		--Mdir $(PREC_BUILD)/wide/obj -o ../Vilm_prec_tb >$(PREC_BUILD)/wide/build.log 2>&1 \
		|| { tail -n 40 $(PREC_BUILD)/wide/build.log; exit 1; }

$(PREC_BUILD)/merge/Vilm_ws_merge_tb: $(MERGE_TB) rtl/ilm_pkg.sv rtl/ilm_typedef.svh rtl/ilm_ws_merge.sv
	@mkdir -p $(PREC_BUILD)/merge
	$(VERILATOR) --binary --timing --assert $(COVERAGE_FLAGS) $(INLINE_FLAGS) -Wno-fatal --top-module ilm_ws_merge_tb \
		-CFLAGS -O2 -Irtl rtl/ilm_pkg.sv rtl/ilm_ws_merge.sv $(MERGE_TB) \
		--Mdir $(PREC_BUILD)/merge/obj -o ../Vilm_ws_merge_tb >$(PREC_BUILD)/merge/build.log 2>&1 \
		|| { tail -n 40 $(PREC_BUILD)/merge/build.log; exit 1; }

# the merge bench fails unless it prints its summary with no failure
test-prec: $(PREC_BUILD)/merge/Vilm_ws_merge_tb $(if $(FIRST_FAIL),,$(addprefix $(PREC_BUILD)/,ref/Vilm_prec_tb impl/Vilm_prec_tb wide/Vilm_prec_tb))
	@$(call cover_clean,test-prec)
	$(PREC_BUILD)/merge/Vilm_ws_merge_tb +verilator+seed+1 $(call cover_arg,test-prec,merge) >$(PREC_BUILD)/merge/run.log 2>&1 || true
	grep -E "^(PASS|FAIL) |^  error: " $(PREC_BUILD)/merge/run.log || true
	grep -q "^1 passed, 0 failed$$" $(PREC_BUILD)/merge/run.log
	dv/unit/prec/run.sh $(PREC_BUILD) $(PREC_CASES)

# equivalence of ilm_ws_merge with the copy in MUTANT_GOLD, for mutant rows
.PHONY: prove-ws-merge

prove-ws-merge:
	dv/mutants/prove.sh $(BUILD) ilm_ws_merge $(MUTANT_GOLD)
