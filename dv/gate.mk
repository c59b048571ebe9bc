# gate-level sign-off, outside CI
# Each unit's netlist from its own synth-UNIT run replaces the unit's RTL in the top-level harness,
# which runs GATE_TEST against the model. Icarus then starts the same netlist from X, resets it and
# checks its control outputs (dv/gate/control.txt). gate-reset-top joins every unit netlist under
# the synthesized glue of ilm_top for the same check of the whole block.
GATE_ALL := ilm_regs ilm_sched ilm_wstore ilm_llr ilm_qr ilm_order ilm_prec ilm_sfa ilm_chase ilm_io
GATE_UNITS ?= $(GATE_ALL)
GATE_TEST ?= ul_dl_short
GATE_TIMEOUT ?= 43200
GATE_BUILD := $(BUILD)/gate
GATE_CONTROL := dv/gate/control.txt
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(GATE_CELL_DIR)/empty.v
GATE_MODELS := $(sort $(wildcard syn/models/*.sv))
GATE_RESULTS := $(BUILD)/syn/results/asap7
GATE_NETLISTS = $(foreach unit,$(GATE_ALL),$(GATE_RESULTS)/$(unit)/base/1_2_yosys.v)
GATE_GLUE = $(GATE_RESULTS)/ilm_top_glue/base/1_2_yosys.v
IVERILOG ?= iverilog
VVP ?= vvp
# GNU time for wall-clock seconds and the peak resident memory of the largest process
GATE_TIME ?= /usr/bin/time
gate_timed = $(GATE_TIME) -f '%e %M' -o $(1)

# Gate builds compile without coverage. The cell models carry specify blocks and timescales, which
# Verilator ignores, so those two warnings are silenced.
GATE_VERILATOR_FLAGS = --cc --exe --build -j $(VERILATOR_JOBS) --assert --x-assign unique --x-initial unique \
	--top-module ilm_top --prefix Vilm_top -Wno-fatal -Wno-SPECIFYIGN -Wno-TIMESCALEMOD \
	-CFLAGS "-std=c++17 -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/model -I$(CURDIR)/include" \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

.PHONY: gate gate-reset-top $(addprefix gate-sim-,$(GATE_ALL)) $(addprefix gate-reset-,$(GATE_ALL))

gate:
	@[ -n "$(strip $(GATE_UNITS))" ] || { echo "gate: GATE_UNITS is empty"; exit 1; }
	@for unit in $(GATE_UNITS); do \
		case " $(GATE_ALL) " in *" $$unit "*) ;; *) echo "gate: $$unit is not a unit"; exit 1 ;; esac; \
	done
	for unit in $(GATE_UNITS); do \
		$(MAKE) --no-print-directory gate-sim-$$unit || true; \
		$(MAKE) --no-print-directory gate-reset-$$unit || true; \
	done
	$(PYTHON) dv/gate/summary.py $(GATE_BUILD) $(GATE_UNITS)

# a missing netlist fails the target that needs it
$(GATE_RESULTS)/%/base/1_2_yosys.v:
	@echo "gate: no netlist $@, which make synth-$* leaves"
	@exit 1

# the unit's RTL file leaves the list and its netlist takes its place
$(GATE_BUILD)/%/Vilm_top: $(GATE_RESULTS)/%/base/1_2_yosys.v dv/gate/param_netlist.py $(TB_DEPS) $(TB_LIB_OBJS)
	@mkdir -p $(GATE_BUILD)/$*
	rm -f $@ $(GATE_BUILD)/$*/build.time
	$(PYTHON) dv/gate/param_netlist.py $* $< $(GATE_BUILD)/$*/netlist.v
	grep -v -x 'rtl/$*.sv' rtl/ilm_impl.f >$(GATE_BUILD)/$*/files.f
	@[ $$(wc -l <rtl/ilm_impl.f) -eq $$(($$(wc -l <$(GATE_BUILD)/$*/files.f) + 1)) ] \
		|| { echo "gate: rtl/$*.sv is not listed once in rtl/ilm_impl.f"; exit 1; }
	$(call gate_timed,$(GATE_BUILD)/$*/build.time.tmp) $(VERILATOR) $(GATE_VERILATOR_FLAGS) \
		-f $(GATE_BUILD)/$*/files.f $(GATE_BUILD)/$*/netlist.v $(GATE_MODELS) $(GATE_CELLS) \
		$(TB_CPP) $(abspath $(TB_LIB_OBJS)) --Mdir $(GATE_BUILD)/$*/obj -o ../Vilm_top \
		>$(GATE_BUILD)/$*/build.log 2>&1 || { tail -n 40 $(GATE_BUILD)/$*/build.log; exit 1; }
	mv $(GATE_BUILD)/$*/build.time.tmp $(GATE_BUILD)/$*/build.time

$(addprefix gate-sim-,$(GATE_ALL)): gate-sim-%:
	@mkdir -p $(GATE_BUILD)/$*
	rm -f $(GATE_BUILD)/$*/sim.result $(GATE_BUILD)/$*/sim.time
	$(MAKE) --no-print-directory $(GATE_BUILD)/$*/Vilm_top
	@grep -q -E '^$(GATE_TEST) ' dv/tests/cases/top_impl.txt \
		|| { echo "gate: $(GATE_TEST) is not in dv/tests/cases/top_impl.txt"; exit 1; }
	ILM_COVERAGE_DIR= TB_JOBS=1 TB_TIMEOUT=$(GATE_TIMEOUT) $(call gate_timed,$(GATE_BUILD)/$*/sim.time) \
		dv/tb/run_tests.sh $(GATE_BUILD)/$*/Vilm_top <(grep -E '^$(GATE_TEST) ' dv/tests/cases/top_impl.txt) \
		$(GATE_BUILD)/$*/logs gate-$* | tee $(GATE_BUILD)/$*/sim.result

# bit ranges of the struct fields named in the control list, from the package itself
$(GATE_BUILD)/fields/fields.txt: $(GATE_CONTROL) dv/gate/fields.py rtl/ilm_pkg.sv
	@mkdir -p $(GATE_BUILD)/fields
	$(PYTHON) dv/gate/fields.py $(GATE_CONTROL) $(GATE_BUILD)/fields/fields.sv
	$(VERILATOR) --binary -Wno-fatal -DILM_CFG_IMPL --top-module ilm_gate_fields rtl/ilm_pkg.sv \
		$(GATE_BUILD)/fields/fields.sv --Mdir $(GATE_BUILD)/fields/obj -o ../fields \
		>$(GATE_BUILD)/fields/build.log 2>&1 || { tail -n 20 $(GATE_BUILD)/fields/build.log; exit 1; }
	$(GATE_BUILD)/fields/fields >$@.tmp
	mv $@.tmp $@

# reset_check DIR MODULE NETLISTS BENCH-ARGUMENTS
define reset_check
	@mkdir -p $(1)
	rm -f $(1)/reset.result $(1)/reset.time $(1)/reset-build.time
	$(PYTHON) dv/gate/reset_bench.py --module $(2) --netlist $(firstword $(3)) --control $(GATE_CONTROL) \
		--fields $(GATE_BUILD)/fields/fields.txt $(4) --out $(1)/reset_bench.v
	$(call gate_timed,$(1)/reset-build.time) $(IVERILOG) -g2012 -o $(1)/reset_bench.vvp \
		-s ilm_gate_reset_bench $(1)/reset_bench.v $(3) $(GATE_MODELS) $(GATE_CELLS) \
		>$(1)/reset-build.log 2>&1 || { grep -v 'sorry: ifnone' $(1)/reset-build.log | tail -n 20; exit 1; }
	$(call gate_timed,$(1)/reset.time) $(VVP) -n $(1)/reset_bench.vvp >$(1)/reset.log 2>&1 \
		|| { tail -n 20 $(1)/reset.log; exit 1; }
	@grep -E '^(output|flops) ' $(1)/reset.log || true
	@grep -E '^(PASS|FAIL) reset check' $(1)/reset.log | tee $(1)/reset.result
	@grep -q -E '^PASS reset check' $(1)/reset.result || { grep '^unknown' $(1)/reset.log | head -n 40; exit 1; }
endef

$(addprefix gate-reset-,$(GATE_ALL)): gate-reset-%: $(GATE_RESULTS)/%/base/1_2_yosys.v \
		$(GATE_BUILD)/fields/fields.txt dv/gate/reset_bench.py
	$(call reset_check,$(GATE_BUILD)/$*,$*,$<,)

# the glue is mapped with every unit left as a black box, as make synth-top does
gate-reset-top: $(GATE_NETLISTS) $(GATE_BUILD)/fields/fields.txt dv/gate/reset_bench.py
	$(TOP_FLOW) DESIGN_CONFIG=$(CURDIR)/syn/ilm_top/glue.mk $(GATE_GLUE)
	$(call reset_check,$(GATE_BUILD)/ilm_top,ilm_top,$(GATE_GLUE) $(GATE_NETLISTS),--units $(GATE_ALL))
