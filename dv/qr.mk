QR_BUILD := $(BUILD)/qr
QR_RTL := rtl/ilm_pkg.sv rtl/ilm_fifo.sv rtl/ilm_skid.sv rtl/ilm_rsqrt_table.sv rtl/ilm_rsqrt.sv \
	rtl/ilm_qr_cmul.sv rtl/ilm_qr_norm2.sv rtl/ilm_qr_matrix.sv rtl/ilm_qr_load.sv \
	rtl/ilm_qr_scale.sv rtl/ilm_qr_sat.sv rtl/ilm_qr_array.sv rtl/ilm_qr_core.sv rtl/ilm_qr_out.sv \
	rtl/ilm_qr.sv rtl/ilm_qr_route.sv dv/unit/qr/ilm_qr_tb.sv
QR_CPP := $(abspath dv/unit/qr/tb_qr.cpp $(wildcard dv/model/ilm_*.cpp))
QR_DEPS := $(QR_RTL) rtl/ilm_typedef.svh $(QR_CPP) $(wildcard dv/model/*.h)
QR_SEEDS_REF := 1 2
QR_SEEDS_IMPL := 3 4
QR_SEEDS_WIDE := 5

# -O1 for the generated and the bench C++, never -march=native. -CFLAGS carries no -O level,
# which would override OPT_FAST.
QR_VERILATOR_FLAGS = --cc --exe --build -j $(VERILATOR_JOBS) --assert --x-assign unique --x-initial unique $(COVERAGE_FLAGS) $(INLINE_FLAGS) \
	--top-module ilm_qr_tb -Wno-fatal -Irtl \
	-CFLAGS "-std=c++17 -I$(CURDIR)/dv/model $(1)" \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

UNIT_TESTS += test-qr test-qr-wide

.PHONY: test-qr test-qr-wide

$(QR_BUILD)/ref/Vilm_qr_tb: $(QR_DEPS)
	@mkdir -p $(QR_BUILD)/ref
	$(VERILATOR) $(call QR_VERILATOR_FLAGS,) $(QR_RTL) $(QR_CPP) \
		--Mdir $(QR_BUILD)/ref/obj -o ../Vilm_qr_tb >$(QR_BUILD)/ref/build.log 2>&1 \
		|| { tail -n 40 $(QR_BUILD)/ref/build.log; exit 1; }

$(QR_BUILD)/impl/Vilm_qr_tb: $(QR_DEPS)
	@mkdir -p $(QR_BUILD)/impl
	$(VERILATOR) $(call QR_VERILATOR_FLAGS,-DILM_QR_TB_IMPL) +define+ILM_QR_TB_IMPL \
		$(QR_RTL) $(QR_CPP) \
		--Mdir $(QR_BUILD)/impl/obj -o ../Vilm_qr_tb >$(QR_BUILD)/impl/build.log 2>&1 \
		|| { tail -n 40 $(QR_BUILD)/impl/build.log; exit 1; }

test-qr: $(if $(FIRST_FAIL),,$(QR_BUILD)/ref/Vilm_qr_tb $(QR_BUILD)/impl/Vilm_qr_tb)
	@$(call cover_clean,test-qr)
	$(call build_on_demand,$(QR_BUILD)/ref/Vilm_qr_tb)
	@for seed in $(QR_SEEDS_REF); do \
		$(call cover_env,test-qr,ref_$$seed) $(QR_BUILD)/ref/Vilm_qr_tb --seed=$$seed --dump=$(QR_BUILD)/ref/dump_$$seed.txt \
			| tee $(QR_BUILD)/ref/run_$$seed.txt; done
	$(call build_on_demand,$(QR_BUILD)/impl/Vilm_qr_tb)
	@for seed in $(QR_SEEDS_IMPL); do \
		$(call cover_env,test-qr,impl_$$seed) $(QR_BUILD)/impl/Vilm_qr_tb --seed=$$seed --dump=$(QR_BUILD)/impl/dump_$$seed.txt \
			| tee $(QR_BUILD)/impl/run_$$seed.txt; done
	$(PYTHON) dv/unit/qr/check_qr.py $(foreach seed,$(QR_SEEDS_REF),$(QR_BUILD)/ref/dump_$(seed).txt) \
		$(foreach seed,$(QR_SEEDS_IMPL),$(QR_BUILD)/impl/dump_$(seed).txt)

$(QR_BUILD)/wide/Vilm_qr_tb: $(QR_DEPS)
	@mkdir -p $(QR_BUILD)/wide
	$(VERILATOR) $(call QR_VERILATOR_FLAGS,-DILM_QR_TB_WIDE) +define+ILM_QR_TB_WIDE \
		$(QR_RTL) $(QR_CPP) \
		--Mdir $(QR_BUILD)/wide/obj -o ../Vilm_qr_tb >$(QR_BUILD)/wide/build.log 2>&1 \
		|| { tail -n 40 $(QR_BUILD)/wide/build.log; exit 1; }

test-qr-wide: $(if $(FIRST_FAIL),,$(QR_BUILD)/wide/Vilm_qr_tb)
	@$(call cover_clean,test-qr-wide)
	$(call build_on_demand,$(QR_BUILD)/wide/Vilm_qr_tb)
	@for seed in $(QR_SEEDS_WIDE); do \
		$(call cover_env,test-qr-wide,wide_$$seed) $(QR_BUILD)/wide/Vilm_qr_tb --seed=$$seed --dump=$(QR_BUILD)/wide/dump_$$seed.txt \
			| tee $(QR_BUILD)/wide/run_$$seed.txt; done
	$(PYTHON) dv/unit/qr/check_qr.py $(foreach seed,$(QR_SEEDS_WIDE),$(QR_BUILD)/wide/dump_$(seed).txt)
