# gate-level runs of the unit netlists, outside CI
# The file name sorts after tb.mk, whose variables are prerequisites here.
GATE_ALL := ilm_regs ilm_sched ilm_wstore ilm_llr ilm_qr ilm_order ilm_prec ilm_sfa ilm_chase ilm_io
GATE_UNITS ?= $(GATE_ALL)
GATE_TEST ?= ul_dl_short
GATE_TIMEOUT ?= 43200
GATE_BUILD := $(BUILD)/gate
GATE_CONTROL := dv/gate/control.txt
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(GATE_CELL_DIR)/empty.v
GATE_VERILATOR_CELLS = $(foreach file,$(GATE_CELLS),$(if $(findstring _SEQ_,$(notdir $(file))),,$(file))) dv/gate/asap7_seq.v
GATE_MODELS := $(sort $(wildcard syn/models/*.sv))
# results folder of the synth-UNIT runs, which may lie in another tree
GATE_NETLIST_DIR ?= $(BUILD)/syn/results
GATE_RESULTS = $(GATE_NETLIST_DIR)/asap7
gate_netlist = $(GATE_RESULTS)/$(1)/base/1_2_yosys.v
GATE_GLUE = $(call gate_netlist,ilm_top_glue)
IVERILOG ?= iverilog
VVP ?= vvp
# GNU time for wall-clock seconds and the peak resident memory of the largest process
GATE_TIME ?= /usr/bin/time
gate_timed = $(GATE_TIME) -f '%e %M' -o $(1)

# Gate builds compile without coverage. The cell models carry specify blocks and timescales, which
# Verilator ignores, so those two warnings are silenced. A second definition of a module would
# leave Verilator free to pick either, so that one stops the build.
GATE_VERILATOR_FLAGS = --cc --exe --build -j $(VERILATOR_JOBS) --assert --x-assign unique --x-initial unique \
	--top-module ilm_top --prefix Vilm_top -Wno-fatal -Wno-SPECIFYIGN -Wno-TIMESCALEMOD -Werror-MODDUP \
	-CFLAGS "-std=c++17 -I$(CURDIR)/dv/tb -I$(CURDIR)/dv/model -I$(CURDIR)/include" \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

.PHONY: gate gate-top gate-rtl gate-sim-top gate-reset-top
.PHONY: $(addprefix gate-sim-,$(GATE_ALL)) $(addprefix gate-reset-,$(GATE_ALL))

gate:
	@[ -n "$(strip $(GATE_UNITS))" ] || { echo "gate: GATE_UNITS is empty"; exit 1; }
	@for unit in $(GATE_UNITS); do \
		case " $(GATE_ALL) " in *" $$unit "*) ;; *) echo "gate: $$unit is not a unit"; exit 1 ;; esac; \
	done
	$(MAKE) --no-print-directory gate-rtl || true
	for unit in $(GATE_UNITS); do \
		$(MAKE) --no-print-directory gate-sim-$$unit || true; \
		$(MAKE) --no-print-directory gate-reset-$$unit || true; \
	done
	$(PYTHON) dv/gate/summary.py $(GATE_BUILD) $(GATE_UNITS)

# every unit of GATE_UNITS as its netlist in one build, and the joined netlist from X in Icarus
gate-top:
	$(MAKE) --no-print-directory gate-rtl || true
	$(MAKE) --no-print-directory gate-sim-top || true
	$(MAKE) --no-print-directory gate-reset-top || true
	$(PYTHON) dv/gate/summary.py $(GATE_BUILD) top

# A missing netlist fails the target that needs it. Make must never delete a netlist it found,
# here or in another tree.
.PRECIOUS: $(GATE_RESULTS)/%/base/1_2_yosys.v $(GATE_BUILD)/%/netlist.v $(GATE_BUILD)/%/renamed.v
$(GATE_RESULTS)/%/base/1_2_yosys.v:
	@echo "gate: no netlist $@, which make synth-$* leaves"
	@exit 1

$(GATE_BUILD)/%/netlist.v: $(GATE_RESULTS)/%/base/1_2_yosys.v dv/gate/param_netlist.py
	@mkdir -p $(@D)
	$(PYTHON) dv/gate/param_netlist.py --cfg $* $< $@

$(GATE_BUILD)/%/renamed.v: $(GATE_RESULTS)/%/base/1_2_yosys.v dv/gate/param_netlist.py
	@mkdir -p $(@D)
	$(PYTHON) dv/gate/param_netlist.py $* $< $@

# gate_build DIR UNITS: the units' RTL files leave the list and their netlists take their place
define gate_build
	@mkdir -p $(1)
	rm -f $(1)/Vilm_top $(1)/build.time
	grep -v -x -E '$(subst $() ,|,$(2:%=rtl/%\.sv))' rtl/ilm_impl.f >$(1)/files.f
	@[ $$(wc -l <rtl/ilm_impl.f) -eq $$(($$(wc -l <$(1)/files.f) + $(words $(2)))) ] \
		|| { echo "gate: each of $(2) must be listed once in rtl/ilm_impl.f"; exit 1; }
	$(call gate_timed,$(1)/build.time.tmp) $(VERILATOR) $(GATE_VERILATOR_FLAGS) \
		-f $(1)/files.f $(2:%=$(GATE_BUILD)/%/netlist.v) $(GATE_MODELS) $(GATE_VERILATOR_CELLS) \
		$(TB_CPP) $(abspath $(TB_LIB_OBJS)) --Mdir $(1)/obj -o ../Vilm_top \
		>$(1)/build.log 2>&1 || { tail -n 40 $(1)/build.log; exit 1; }
	mv $(1)/build.time.tmp $(1)/build.time
endef

$(GATE_BUILD)/%/Vilm_top: $(GATE_BUILD)/%/netlist.v dv/gate/asap7_seq.v $(TB_DEPS) $(TB_LIB_OBJS)
	$(call gate_build,$(GATE_BUILD)/$*,$*)

$(GATE_BUILD)/top/Vilm_top: $(GATE_UNITS:%=$(GATE_BUILD)/%/netlist.v) dv/gate/asap7_seq.v $(TB_DEPS) \
		$(TB_LIB_OBJS)
	$(call gate_build,$(GATE_BUILD)/top,$(GATE_UNITS))

# The harness prints a digest of the cycle and payload of every output transfer and APB read, so
# a netlist that matches the RTL cycle for cycle gives the RTL's digest.
gate-rtl: $(TB_BUILD)/impl/Vilm_top
	@mkdir -p $(GATE_BUILD)/rtl
	rm -f $(GATE_BUILD)/rtl/sim.result
	ILM_COVERAGE_DIR= TB_JOBS=1 dv/tb/run_tests.sh $< <(grep -E '^$(GATE_TEST) ' dv/tests/cases/top_impl.txt) \
		$(GATE_BUILD)/rtl/logs gate-rtl | tee $(GATE_BUILD)/rtl/sim.result

# gate_sim NAME: run GATE_TEST on the build in GATE_BUILD/NAME
define gate_sim
	@mkdir -p $(GATE_BUILD)/$(1)
	rm -f $(GATE_BUILD)/$(1)/sim.result $(GATE_BUILD)/$(1)/sim.time
	$(MAKE) --no-print-directory $(GATE_BUILD)/$(1)/Vilm_top
	@grep -q -E '^$(GATE_TEST) ' dv/tests/cases/top_impl.txt \
		|| { echo "gate: $(GATE_TEST) is not in dv/tests/cases/top_impl.txt"; exit 1; }
	ILM_COVERAGE_DIR= TB_JOBS=1 TB_TIMEOUT=$(GATE_TIMEOUT) $(call gate_timed,$(GATE_BUILD)/$(1)/sim.time) \
		dv/tb/run_tests.sh $(GATE_BUILD)/$(1)/Vilm_top <(grep -E '^$(GATE_TEST) ' dv/tests/cases/top_impl.txt) \
		$(GATE_BUILD)/$(1)/logs gate-$(1) | tee $(GATE_BUILD)/$(1)/sim.result
endef

$(addprefix gate-sim-,$(GATE_ALL)): gate-sim-%:
	$(call gate_sim,$*)

gate-sim-top:
	$(call gate_sim,top)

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

$(addprefix gate-reset-,$(GATE_ALL)): gate-reset-%: $(GATE_BUILD)/%/renamed.v \
		$(GATE_BUILD)/fields/fields.txt dv/gate/reset_bench.py
	$(call reset_check,$(GATE_BUILD)/$*,$*,$<,)

# The glue is the netlist of make synth-top, mapped with every unit left as a black box. Every
# unit is needed here, whatever GATE_UNITS says.
gate-reset-top: $(GATE_GLUE) $(GATE_ALL:%=$(GATE_BUILD)/%/renamed.v) $(GATE_BUILD)/fields/fields.txt \
		dv/gate/reset_bench.py
	$(call reset_check,$(GATE_BUILD)/top,ilm_top,$(GATE_GLUE) $(GATE_ALL:%=$(GATE_BUILD)/%/renamed.v),--units $(GATE_ALL))

# Reset checks of the RTL, which need no synthesis run. Yosys elaborates the unit to generic cells
# without mapping, and the same bench starts it from X in Icarus. Case statements become mux
# trees first, because a Verilog case on an unknown select falls to its default and would hide it.
GATE_RTL_BUILD := $(GATE_BUILD)/rtl_reset
GATE_RTL_SCRIPT = read_slang --top $* -G Cfg=ilm_pkg::IlmCfgImpl -f rtl/ilm_impl.f $(GATE_MODELS); \
	hierarchy -top $*; proc; flatten; opt_clean; memory -nomap; pmuxtree; bwmuxmap; opt_clean; \
	write_verilog -noattr $@.tmp

.PHONY: gate-reset-rtl $(addprefix gate-reset-rtl-,$(GATE_ALL))

gate-reset-rtl:
	@status=0; for unit in $(GATE_UNITS); do \
		$(MAKE) --no-print-directory gate-reset-rtl-$$unit || status=1; \
	done; exit $$status

$(GATE_RTL_BUILD)/%/generic.v: rtl/ilm_impl.f $(wildcard rtl/*.sv) $(GATE_MODELS)
	@mkdir -p $(@D)
	$(YOSYS) -q -l $(@D)/yosys.log -p '$(GATE_RTL_SCRIPT)'
	mv $@.tmp $@

$(addprefix gate-reset-rtl-,$(GATE_ALL)): gate-reset-rtl-%: $(GATE_RTL_BUILD)/%/generic.v \
		$(GATE_BUILD)/fields/fields.txt dv/gate/reset_bench.py
	$(call reset_check,$(GATE_RTL_BUILD)/$*,$*,$<,)
