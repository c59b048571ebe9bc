FORMAL_BUILD := $(BUILD)/formal
FORMAL_ORDER_STEPS := fill front select sort filter
FORMAL_PROOFS := handover order route route3 route4 lanes write $(addprefix step_,$(FORMAL_ORDER_STEPS)) cache frame
# step_<step>.sby proves the step contracts that write.sby assumes, and the write simulation runs
# both.
# The refill proofs (cache, frame) have no simulation of their own, because their rules are
# concurrent assertions of the units and run in every top-level test.
FORMAL_SIMS := handover order route lanes write
FORMAL_RTL := rtl/ilm_pkg.sv rtl/ilm_ram_sp.sv rtl/ilm_sched_commit.sv rtl/ilm_sched.sv rtl/ilm_wstore.sv \
	rtl/ilm_skid.sv rtl/ilm_qr_route.sv rtl/ilm_fifo.sv rtl/ilm_io_ce.sv
FORMAL_BENCH := formal/ilm_formal_pkg.sv formal/ilm_formal_env.sv formal/ilm_formal_bench.sv
# the benches form their structs with the macro of this file
FORMAL_INCLUDE := rtl/ilm_typedef.svh
FORMAL_ORDER_RTL := rtl/ilm_pkg.sv rtl/ilm_fifo.sv rtl/ilm_ram_1r1w.sv rtl/ilm_qr_cmul.sv \
	$(sort $(wildcard rtl/ilm_order_*.sv)) rtl/ilm_rsqrt_table.sv rtl/ilm_rsqrt.sv rtl/ilm_order.sv
FORMAL_ORDER_BENCH := formal/ilm_formal_pkg.sv formal/ilm_formal_step.sv formal/ilm_formal_slot.sv \
	formal/ilm_formal_write.sv
FORMAL_SEEDS := 1 2 3 4
FORMAL_CYCLES := 200000

UNIT_TESTS += formal

# -O1 for the generated and the driver C++, never -march=native. -CFLAGS carries no -O level,
# which would override OPT_FAST.
# UNUSEDPARAM is off because these builds take only two units of the package's design.
FORMAL_VERILATOR_FLAGS := --cc --exe --build -j $(VERILATOR_JOBS) --assert --x-assign unique --x-initial unique \
	--prefix Vformal -Irtl -Wall -Wno-UNUSEDPARAM -CFLAGS "-std=c++17" \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

.PHONY: formal formal-prove formal-sim
.PHONY: $(addprefix formal-prove-,$(FORMAL_PROOFS)) $(addprefix formal-sim-,$(FORMAL_SIMS))

formal: formal-prove formal-sim

formal-prove: $(addprefix formal-prove-,$(FORMAL_PROOFS))

formal-sim: $(addprefix formal-sim-,$(FORMAL_SIMS))

FORMAL_BENCH_PROOFS := handover order route lanes

$(addprefix formal-prove-,$(FORMAL_BENCH_PROOFS)): formal-prove-%: formal/%.sby formal/ilm_formal_%.sv \
		$(FORMAL_RTL) $(FORMAL_BENCH) $(FORMAL_INCLUDE) syn/models/fakeram7_64x256.sv
	formal/prove.sh $< $(FORMAL_BUILD)/$*

# the route proof again with three and four lanes
formal-prove-route3 formal-prove-route4: formal-prove-%: formal/%.sby formal/ilm_formal_route.sv \
		$(FORMAL_RTL) $(FORMAL_BENCH) $(FORMAL_INCLUDE)
	formal/prove.sh $< $(FORMAL_BUILD)/$*

FORMAL_ORDER_PROOFS := write $(addprefix step_,$(FORMAL_ORDER_STEPS))

# formal/order_sby.py writes these .sby files from the step files, and --check fails if a step
# file was added or removed since
$(addprefix formal-prove-,$(FORMAL_ORDER_PROOFS)): formal-prove-%: formal/%.sby $(FORMAL_ORDER_RTL) \
		$(FORMAL_ORDER_BENCH) $(FORMAL_INCLUDE) syn/models/fakeregfile_128x64.sv formal/order_sby.py
	python3 formal/order_sby.py --check
	formal/prove.sh $< $(FORMAL_BUILD)/$*

formal-prove-cache: formal-prove-%: formal/%.sby rtl/ilm_pkg.sv rtl/ilm_coef_entries.sv \
		rtl/ilm_refill_observer.sv rtl/ilm_coef_cache.sv rtl/ilm_chase_fill.sv formal/ilm_formal_pkg.sv \
		formal/ilm_formal_fill.sv formal/ilm_formal_cache.sv $(FORMAL_INCLUDE)
	formal/prove.sh $< $(FORMAL_BUILD)/$*

formal-prove-frame: formal-prove-%: formal/%.sby rtl/ilm_pkg.sv $(wildcard rtl/ilm_io_frame*.sv) \
		formal/ilm_formal_pkg.sv formal/ilm_formal_walk.sv formal/ilm_formal_frame.sv $(FORMAL_INCLUDE)
	formal/prove.sh $< $(FORMAL_BUILD)/$*

# the files of each simulation, ahead of its wrapper
FORMAL_SIM_FILES_write := $(FORMAL_ORDER_RTL) formal/ilm_formal_pkg.sv formal/ilm_formal_step.sv \
	formal/ilm_formal_slot.sv
$(FORMAL_BUILD)/sim/write/Vformal: $(FORMAL_ORDER_RTL) $(FORMAL_ORDER_BENCH)

$(FORMAL_BUILD)/sim/%/Vformal: formal/ilm_formal_%.sv formal/sim_main.cpp $(FORMAL_RTL) $(FORMAL_BENCH) \
		$(FORMAL_INCLUDE)
	@mkdir -p $(FORMAL_BUILD)/sim/$*
	$(VERILATOR) $(FORMAL_VERILATOR_FLAGS) -CFLAGS -DILM_FORMAL_PROOF_$* --top-module ilm_formal_$* \
		$(or $(FORMAL_SIM_FILES_$*),$(FORMAL_RTL) $(FORMAL_BENCH)) $< \
		$(abspath formal/sim_main.cpp) --Mdir $(FORMAL_BUILD)/sim/$*/obj -o ../Vformal \
		>$(FORMAL_BUILD)/sim/$*/build.log 2>&1 || { tail -n 40 $(FORMAL_BUILD)/sim/$*/build.log; exit 1; }

$(addprefix formal-sim-,$(FORMAL_SIMS)): formal-sim-%: $(FORMAL_BUILD)/sim/%/Vformal
	@failed=0; for seed in $(FORMAL_SEEDS); do \
		log=$(FORMAL_BUILD)/sim/$*/seed_$$seed.log; \
		if $< --seed=$$seed --cycles=$(FORMAL_CYCLES) >$$log 2>&1 && grep -q "^PASS seed $$seed$$" $$log; then \
			echo "PASS $* twins, $$(grep '^seed ' $$log)"; \
		else \
			echo "FAIL $* twins, seed $$seed"; tail -n 5 $$log | sed 's/^/  /'; failed=1; \
		fi; \
	done; exit $$failed
