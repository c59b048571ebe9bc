CACHE_BUILD := $(BUILD)/cache
CACHE_SRC := rtl/ilm_pkg.sv rtl/ilm_coef_entries.sv rtl/ilm_refill_observer.sv rtl/ilm_coef_cache.sv dv/unit/cache/ilm_coef_cache_tb.sv
CACHE_DEPS := $(CACHE_SRC) rtl/ilm_typedef.svh

# -O2 for the generated C++, never -march=native
CACHE_VERILATOR_FLAGS := --binary --timing --assert $(COVERAGE_FLAGS) $(INLINE_FLAGS) -j $(VERILATOR_JOBS) -Wno-fatal --top-module ilm_coef_cache_tb -Irtl \
	-CFLAGS -O2 -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2"

UNIT_TESTS += test-cache

.PHONY: test-cache

# the reference bench and a wide one, whose store words are four detector words
$(CACHE_BUILD)/Vcache: $(CACHE_DEPS)
	@mkdir -p $(CACHE_BUILD)
	$(VERILATOR) $(CACHE_VERILATOR_FLAGS) $(CACHE_SRC) --Mdir $(CACHE_BUILD)/obj -o ../Vcache \
		>$(CACHE_BUILD)/build.log 2>&1 || { tail -n 40 $(CACHE_BUILD)/build.log; exit 1; }

$(CACHE_BUILD)/Vcache_wide: $(CACHE_DEPS)
	@mkdir -p $(CACHE_BUILD)
	$(VERILATOR) $(CACHE_VERILATOR_FLAGS) +define+ILM_CFG_WIDE $(CACHE_SRC) --Mdir $(CACHE_BUILD)/obj_wide \
		-o ../Vcache_wide >$(CACHE_BUILD)/build_wide.log 2>&1 || { tail -n 40 $(CACHE_BUILD)/build_wide.log; exit 1; }

test-cache: $(CACHE_BUILD)/Vcache $(CACHE_BUILD)/Vcache_wide
	@$(call cover_clean,test-cache)
	$(CACHE_BUILD)/Vcache $(call cover_arg,test-cache,cache) | tee $(CACHE_BUILD)/run.log
	grep -q '^PASS coef_cache$$' $(CACHE_BUILD)/run.log
	$(CACHE_BUILD)/Vcache_wide $(call cover_arg,test-cache,wide) | tee $(CACHE_BUILD)/run_wide.log
	grep -q '^PASS coef_cache$$' $(CACHE_BUILD)/run_wide.log
