SFA_BUILD := $(BUILD)/sfa_tb
SFA_TB := dv/unit/sfa/ilm_sfa_tb.sv
SFA_DEPS := $(SFA_TB) $(wildcard rtl/*.sv rtl/*.f)

SFA_VERILATOR_FLAGS := --binary --timing -j $(VERILATOR_JOBS) --assert --x-assign unique --x-initial unique $(COVERAGE_FLAGS) $(INLINE_FLAGS) \
	--top-module ilm_sfa_tb -Wno-fatal \
	-CFLAGS "-O2" -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2"

UNIT_TESTS += test-sfa

.PHONY: test-sfa

$(SFA_BUILD)/%/Vilm_sfa_tb: $(SFA_DEPS)
	@mkdir -p $(SFA_BUILD)/$*
	$(VERILATOR) $(SFA_VERILATOR_FLAGS) -f rtl/ilm_$*.f $(SFA_TB) \
		--Mdir $(SFA_BUILD)/$*/obj -o ../Vilm_sfa_tb >$(SFA_BUILD)/$*/build.log 2>&1 \
		|| { tail -n 40 $(SFA_BUILD)/$*/build.log; exit 1; }

test-sfa: $(if $(FIRST_FAIL),,$(SFA_BUILD)/impl/Vilm_sfa_tb $(SFA_BUILD)/ref/Vilm_sfa_tb)
	@$(call cover_clean,test-sfa)
	$(call build_on_demand,$(SFA_BUILD)/impl/Vilm_sfa_tb)
	$(SFA_BUILD)/impl/Vilm_sfa_tb +verilator+seed+1 $(call cover_arg,test-sfa,impl) | tee $(SFA_BUILD)/impl/run.log
	grep -q '^PASS' $(SFA_BUILD)/impl/run.log
	$(call build_on_demand,$(SFA_BUILD)/ref/Vilm_sfa_tb)
	$(SFA_BUILD)/ref/Vilm_sfa_tb +verilator+seed+1 $(call cover_arg,test-sfa,ref) | tee $(SFA_BUILD)/ref/run.log
	grep -q '^PASS' $(SFA_BUILD)/ref/run.log
