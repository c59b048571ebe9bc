# top level with the units as timing models, outside CI
# Each unit comes from its own synth-UNIT run, whose report step is repeated only for a newer
# netlist. TOP_UNTIMED names units left without a model, whose ports are then not timed, and the
# report lists them.
TOP_UNITS := ilm_regs ilm_sched ilm_qr ilm_order ilm_prec ilm_wstore ilm_sfa ilm_chase ilm_llr ilm_io
TOP_UNTIMED ?=
STA ?= sta

TOP_WORK = $(CURDIR)/$(BUILD)/syn
TOP_GLUE = $(TOP_WORK)/results/asap7/ilm_top_glue/base
TOP_REPORT = $(TOP_WORK)/reports/asap7/ilm_top_glue/base
TOP_MODELS = $(TOP_WORK)/models
TOP_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile WORK_HOME=$(TOP_WORK)
TOP_LIBS = $$($(TOP_FLOW) -s DESIGN_CONFIG=$(CURDIR)/syn/ilm_top/glue.mk print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
TOP_MODELLED = $(filter-out $(TOP_UNTIMED),$(TOP_UNITS))

.PHONY: synth-top
synth-top:
	for unit in $(TOP_MODELLED); do \
		$(TOP_FLOW) DESIGN_CONFIG=$(CURDIR)/syn/$$unit/config.mk synth; \
		test $(TOP_WORK)/reports/asap7/$$unit/base/1_Post_synthesis.rpt -nt $(TOP_WORK)/results/asap7/$$unit/base/1_synth.odb \
		|| $(MAKE) --no-print-directory synth-$$unit; \
	done
	@mkdir -p $(TOP_MODELS) $(TOP_REPORT)
	for unit in $(TOP_MODELLED); do \
		LIBS="$(TOP_LIBS)" SDC=syn/constraint.sdc UNIT=$$unit \
		DESIGN=$$(sed -n 's/^export DESIGN_NAME = //p' syn/$$unit/config.mk) \
		NETLIST=$(TOP_WORK)/results/asap7/$$unit/base/1_2_yosys.v MODEL=$(TOP_MODELS)/$$unit.lib \
		$(STA) -no_init -exit syn/ilm_top/model.tcl >$(TOP_MODELS)/$$unit.log 2>&1 \
		|| { tail -n 20 $(TOP_MODELS)/$$unit.log; exit 1; }; \
	done
	$(TOP_FLOW) DESIGN_CONFIG=$(CURDIR)/syn/ilm_top/glue.mk $(TOP_GLUE)/1_2_yosys.v
	LIBS="$(TOP_LIBS)" SDC=syn/constraint.sdc NETLIST=$(TOP_GLUE)/1_2_yosys.v \
		MODELS="$(TOP_MODELLED:%=$(TOP_MODELS)/%.lib)" UNMODELLED="$(TOP_UNTIMED)" \
		$(STA) -no_init -exit syn/ilm_top/timing.tcl >$(TOP_REPORT)/timing.rpt 2>&1 \
		|| { tail -n 20 $(TOP_REPORT)/timing.rpt; exit 1; }
	TOP_UNTIMED="$(TOP_UNTIMED)" $(PYTHON) syn/report.py --top $(BUILD)/syn $(TOP_UNITS)
