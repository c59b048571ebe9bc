SFA_BUILD := $(BUILD)/sfa_tb
SFA_TB := dv/unit/sfa/ilm_sfa_tb.sv
SFA_DEPS := $(SFA_TB) $(wildcard rtl/*.sv rtl/*.svh rtl/*.f)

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

test-sfa: $(if $(FIRST_FAIL),,$(addprefix $(SFA_BUILD)/,impl/Vilm_sfa_tb ref/Vilm_sfa_tb wide/Vilm_sfa_tb))
	@$(call cover_clean,test-sfa)
	$(call build_on_demand,$(SFA_BUILD)/impl/Vilm_sfa_tb)
	$(SFA_BUILD)/impl/Vilm_sfa_tb +verilator+seed+1 $(call cover_arg,test-sfa,impl) | tee $(SFA_BUILD)/impl/run.log
	grep -q '^PASS' $(SFA_BUILD)/impl/run.log
	$(call build_on_demand,$(SFA_BUILD)/ref/Vilm_sfa_tb)
	$(SFA_BUILD)/ref/Vilm_sfa_tb +verilator+seed+1 $(call cover_arg,test-sfa,ref) | tee $(SFA_BUILD)/ref/run.log
	grep -q '^PASS' $(SFA_BUILD)/ref/run.log
	$(call build_on_demand,$(SFA_BUILD)/wide/Vilm_sfa_tb)
	$(SFA_BUILD)/wide/Vilm_sfa_tb +verilator+seed+1 $(call cover_arg,test-sfa,wide) | tee $(SFA_BUILD)/wide/run.log
	grep -q '^PASS' $(SFA_BUILD)/wide/run.log

# the weight store at every configuration, read by both ports while the other bank fills
WSTORE_BUILD := $(BUILD)/wstore_tb
WSTORE_TB := dv/unit/sfa/ilm_wstore_tb.sv
WSTORE_SRC := rtl/ilm_pkg.sv rtl/ilm_ram_sp.sv rtl/ilm_wstore.sv $(WSTORE_TB)
WSTORE_CONFIGS := ref impl wide
WSTORE_DEFINE_ref :=
WSTORE_DEFINE_impl := +define+ILM_CFG_IMPL
WSTORE_DEFINE_wide := +define+ILM_CFG_WIDE

UNIT_TESTS += test-wstore

.PHONY: test-wstore

$(WSTORE_BUILD)/%/Vilm_wstore_tb: $(WSTORE_SRC) rtl/ilm_typedef.svh
	@mkdir -p $(WSTORE_BUILD)/$*
	$(VERILATOR) $(SFA_VERILATOR_FLAGS:ilm_sfa_tb=ilm_wstore_tb) -Irtl $(WSTORE_DEFINE_$*) $(WSTORE_SRC) \
		--Mdir $(WSTORE_BUILD)/$*/obj -o ../Vilm_wstore_tb >$(WSTORE_BUILD)/$*/build.log 2>&1 \
		|| { tail -n 40 $(WSTORE_BUILD)/$*/build.log; exit 1; }

test-wstore: $(if $(FIRST_FAIL),,$(addprefix $(WSTORE_BUILD)/,$(addsuffix /Vilm_wstore_tb,$(WSTORE_CONFIGS))))
	@$(call cover_clean,test-wstore)
	@for config in $(WSTORE_CONFIGS); do \
		$(if $(FIRST_FAIL),$(MAKE) --no-print-directory $(WSTORE_BUILD)/$$config/Vilm_wstore_tb &&) \
		$(WSTORE_BUILD)/$$config/Vilm_wstore_tb +verilator+seed+1 \
			$(call cover_arg,test-wstore,$$config) \
			| tee $(WSTORE_BUILD)/$$config/run.log && grep -q '^PASS' $(WSTORE_BUILD)/$$config/run.log \
			|| exit 1; \
	done
