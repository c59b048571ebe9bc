CACHE_BUILD := $(BUILD)/cache
CACHE_SRC := rtl/ilm_pkg.sv rtl/ilm_coef_entries.sv rtl/ilm_refill_observer.sv rtl/ilm_coef_cache.sv dv/unit/cache/ilm_coef_cache_tb.sv

# -O2 for the generated C++, never -march=native
CACHE_VERILATOR_FLAGS := --binary --timing --assert $(COVERAGE_FLAGS) $(INLINE_FLAGS) -j $(VERILATOR_JOBS) -Wno-fatal --top-module ilm_coef_cache_tb \
	-CFLAGS -O2 -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2"

UNIT_TESTS += test-cache

.PHONY: test-cache

$(CACHE_BUILD)/Vcache: $(CACHE_SRC)
	@mkdir -p $(CACHE_BUILD)
	$(VERILATOR) $(CACHE_VERILATOR_FLAGS) $(CACHE_SRC) --Mdir $(CACHE_BUILD)/obj -o ../Vcache \
		>$(CACHE_BUILD)/build.log 2>&1 || { tail -n 40 $(CACHE_BUILD)/build.log; exit 1; }

test-cache: $(CACHE_BUILD)/Vcache
	@$(call cover_clean,test-cache)
	$< $(call cover_arg,test-cache,cache) | tee $(CACHE_BUILD)/run.log
	grep -q '^PASS coef_cache$$' $(CACHE_BUILD)/run.log
