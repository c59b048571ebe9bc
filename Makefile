# Recipes run with pipefail, so a test piped into tee still fails.
SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
.DEFAULT_GOAL := help

export TMPDIR := /tmp

BUILD ?= build
FLOW_HOME ?= /opt/orfs/flow
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
# compile jobs of each Verilator build, 0 for one per core
VERILATOR_JOBS ?= 0

# Every test build counts lines, branch arms and cover properties, and each test run writes its
# own counts under COVERAGE_DIR, so make coverage needs no builds of its own. Toggle coverage is
# left out (see the test plan).
COVERAGE_FLAGS ?= --coverage-line --coverage-user
COVERAGE_DIR := $(abspath $(BUILD))/coverage

# MUTANT=1 builds a mutant's copy without coverage, module inlining or grouped C++ files. Every
# module then has C++ files of its own, so ccache compiles only the mutated one again. Such a
# build shares no objects with make test and runs about 1.7 times as long.
MUTANT ?=
ifneq ($(MUTANT),)
COVERAGE_FLAGS :=
endif
INLINE_FLAGS := $(if $(MUTANT),-fno-inline --output-groups 0)
ifneq ($(strip $(COVERAGE_FLAGS)),)
export ILM_COVERAGE_DIR := $(COVERAGE_DIR)
else
export ILM_COVERAGE_DIR :=
endif

# Verilator's generated make compiles through ccache where it is installed, which lets a mutant
# build reuse the objects of every file its edit leaves unchanged
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
endif

# cover_env TARGET RUN is the environment of one test run of a C++ bench, cover_arg TARGET RUN the
# arguments of a --binary bench, and cover_clean TARGET drops the counts of an earlier run
cover_env = $(if $(ILM_COVERAGE_DIR),ILM_COVERAGE_DAT=$(COVERAGE_DIR)/dat/$(1)/$(2).dat \
	ILM_COVER_FILE=$(COVERAGE_DIR)/points/$(1)/$(2).txt)
cover_arg = $(if $(ILM_COVERAGE_DIR),+verilator+coverage+file+$(COVERAGE_DIR)/dat/$(1)/$(2).dat)
cover_clean = $(if $(ILM_COVERAGE_DIR),rm -rf $(COVERAGE_DIR)/dat/$(1) $(COVERAGE_DIR)/points/$(1); \
	mkdir -p $(COVERAGE_DIR)/dat/$(1) $(COVERAGE_DIR)/points/$(1),true)

# FIRST_FAIL=1 stops a test target at its first failing run, as a mutant run needs no more. Such
# a target also builds each bench configuration only when its first run comes up, through
# build_on_demand, rather than as a prerequisite.
FIRST_FAIL ?=
export ILM_FIRST_FAIL := $(FIRST_FAIL)
build_on_demand = $(if $(FIRST_FAIL),$(MAKE) --no-print-directory $(1))
export ILM_BUILD_ON_DEMAND := $(if $(FIRST_FAIL),$(MAKE) --no-print-directory)

CONFIGS := ref impl wide
# Yosys did not finish reading the wide configuration's precoder alone in 15 minutes, so elaboration
# checks cover the other two (see the README's known issues)
ELAB_CONFIGS := ref impl
TOP := ilm_top
SYN_UNITS := $(patsubst syn/%/config.mk,%,$(wildcard syn/*/config.mk))

# test fragments append their make targets to these lists, and to TEST_SHARED the files that
# more than one of their targets build
UNIT_TESTS :=
TOP_TESTS :=
TEST_SHARED :=
-include $(sort $(wildcard dv/*.mk))

TESTS := $(UNIT_TESTS) $(TOP_TESTS)

.PHONY: help lint elab test coverage mutants synth pnr clean
.PHONY: $(addprefix lint-,$(CONFIGS)) $(addprefix elab-,$(ELAB_CONFIGS))
.PHONY: $(addprefix synth-,$(SYN_UNITS)) $(addprefix synth-sections-,$(SYN_UNITS)) $(addprefix pnr-,$(SYN_UNITS))

help:
	@echo "targets: lint elab test coverage mutants synth pnr gate clean test-top-sweep"
	@echo "tests: $(TESTS)"

# lint
# Verilator -Wall and the default slang warnings both fail the build.
# Waivers sit next to the code they cover.
lint: $(addprefix lint-,$(CONFIGS))

$(addprefix lint-,$(CONFIGS)): lint-%: rtl/ilm_%.f
	@mkdir -p $(BUILD)/lint/$*
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -f $< \
		--Mdir $(BUILD)/lint/$*/obj 2>&1 | tee $(BUILD)/lint/$*/verilator.log
	$(SLANG) --top $(TOP) -f $< --quiet -Werror 2>&1 | tee $(BUILD)/lint/$*/slang.log

# elaboration checks
# The hierarchy is kept and each module is checked on its own, because a flat netlist of the
# reference configuration needs several times the memory. A combinational loop through module
# ports is left to lint, where Verilator reports it as UNOPTFLAT. Instance caching, which
# read_slang leaves off by default, gives instances with identical bodies one shared module,
# so each body is checked once, in less than half the time.
elab: $(addprefix elab-,$(ELAB_CONFIGS))

ELAB_DIR = $(BUILD)/elab/$*
ELAB_LATCHES = t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr
ELAB_SCRIPT = read_slang --best-effort-hierarchy --disable-instance-caching=false --top $(TOP) -f $< $(wildcard syn/models/*.sv); \
	hierarchy -check -top $(TOP); proc; opt_clean; \
	tee -q -o $(ELAB_DIR)/check.log check; \
	tee -q -o $(ELAB_DIR)/latches.log select -count $(ELAB_LATCHES); \
	select w:* c:* t:$$* %d; write_json -selected $(ELAB_DIR)/netlist.json

$(addprefix elab-,$(ELAB_CONFIGS)): elab-%: rtl/ilm_%.f syn/elab_check.py
	@mkdir -p $(ELAB_DIR)
	rm -f $(ELAB_DIR)/{yosys.log,check.log,latches.log,netlist.json}
	$(YOSYS) -q -l $(ELAB_DIR)/yosys.log -p '$(ELAB_SCRIPT)'
	$(PYTHON) syn/elab_check.py $(ELAB_DIR)/{yosys.log,check.log,latches.log,netlist.json}

# tests
# Each test target runs as its own prerequisite of test, so make -j runs them side by side.
# Every fragment keeps its own build folder. A target's log is printed once it ends.
TEST_LOGS = $(BUILD)/test
TEST_RUNS := $(addprefix run-,$(TESTS))

.PHONY: $(TEST_RUNS)

$(TEST_RUNS): run-%: $(TEST_SHARED)
	@mkdir -p $(TEST_LOGS)
	@rm -f $(TEST_LOGS)/$*.passed $(TEST_LOGS)/$*.failed
	@if $(MAKE) --no-print-directory $* >$(TEST_LOGS)/$*.log 2>&1; then \
		touch $(TEST_LOGS)/$*.passed; else touch $(TEST_LOGS)/$*.failed; fi
	@echo "== $*"; cat $(TEST_LOGS)/$*.log

test: $(TEST_RUNS)
	@passed=0; failed=0; failures=; \
	for target in $(TESTS); do \
		if [ -f $(TEST_LOGS)/$$target.passed ]; then \
			passed=$$((passed + 1)); \
		else \
			failed=$$((failed + 1)); failures="$$failures $$target"; \
		fi; \
	done; \
	if [ -n "$$failures" ]; then echo "failed:$$failures"; fi; \
	if [ -z "$(strip $(TESTS))" ]; then echo "no test targets registered"; fi; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]

# coverage
# The counts of every test run are merged, reported per unit and checked against the line limit
# and the cover point list. Each test target clears its own counts when it starts.
COVER_POINTS ?= dv/tests/cases/cover_points.txt
COVER_EXCLUSIONS := dv/cover/exclusions.txt
VERILATOR_COVERAGE ?= verilator_coverage

coverage: $(TEST_RUNS)
	@[ -n "$(strip $(COVERAGE_FLAGS))" ] || { echo "coverage: COVERAGE_FLAGS is empty"; exit 1; }
	rm -rf $(COVERAGE_DIR)/report
	@mkdir -p $(COVERAGE_DIR)/report
	@find $(COVERAGE_DIR)/dat -name '*.dat' 2>/dev/null | sort >$(COVERAGE_DIR)/report/inputs.txt
	@[ -s $(COVERAGE_DIR)/report/inputs.txt ] || { echo "coverage: no counts under $(COVERAGE_DIR)/dat"; exit 1; }
	$(VERILATOR_COVERAGE) --write $(COVERAGE_DIR)/report/merged.dat $$(cat $(COVERAGE_DIR)/report/inputs.txt) \
		>$(COVERAGE_DIR)/report/merge.log 2>&1 || { tail -n 20 $(COVERAGE_DIR)/report/merge.log; exit 1; }
	$(VERILATOR_COVERAGE) --annotate $(COVERAGE_DIR)/report/annotated $(COVERAGE_DIR)/report/merged.dat \
		>$(COVERAGE_DIR)/report/annotate.log 2>&1 || { tail -n 20 $(COVERAGE_DIR)/report/annotate.log; exit 1; }
	$(PYTHON) dv/cover/report.py --merged $(COVERAGE_DIR)/report/merged.dat --points $(COVERAGE_DIR)/points \
		--cover-list $(COVER_POINTS) --exclusions $(COVER_EXCLUSIONS) --known dv/tests/known_issues.txt \
		--out $(COVERAGE_DIR)/report

# mutants
mutants:
	dv/mutants/run.sh

# Equivalence proof of a unit against the tree in MUTANT_GOLD. The mutant run calls it in the
# mutant's copy of the tree with MUTANT_GOLD set to the unchanged tree.
MUTANT_GOLD ?= $(CURDIR)
EQY ?= eqy
EQY_UNITS := $(patsubst dv/mutants/eqy/%.eqy,%,$(wildcard dv/mutants/eqy/*.eqy))

.PHONY: $(addprefix eqy-,$(EQY_UNITS))

$(addprefix eqy-,$(EQY_UNITS)): eqy-%: dv/mutants/eqy/%.eqy
	@mkdir -p $(BUILD)/eqy
	sed -e 's#$${GOLD}#$(abspath $(MUTANT_GOLD))#g' -e 's#$${GATE}#$(CURDIR)#g' $< >$(BUILD)/eqy/$*.eqy
	cd $(BUILD)/eqy && $(EQY) -f -j 2 $*.eqy >$*.log 2>&1 || { tail -n 20 $*.log; exit 1; }
	@grep -q 'DONE (PASS' $(BUILD)/eqy/$*.log || { tail -n 20 $(BUILD)/eqy/$*.log; exit 1; }
	@echo "proved $* equivalent to $(abspath $(MUTANT_GOLD))"

# synthesis and layout, outside CI
# Units run one at a time to keep memory within one machine.
ORFS = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/$< WORK_HOME=$(CURDIR)/$(BUILD)/syn

synth:
	for unit in $(SYN_UNITS); do $(MAKE) --no-print-directory synth-$$unit; done
	$(PYTHON) syn/report.py $(BUILD)/syn $(SYN_UNITS)

$(addprefix synth-,$(SYN_UNITS)): synth-%: syn/%/config.mk
	@mkdir -p $(BUILD)/syn
	$(ORFS) synth-report
	$(call constraint_check,$*)

# The constraints of a unit or sub-block are checked on its netlist: the stated clock, recovery and
# removal at every reset pin, rst_n timed to the outputs it reaches, and the receiver hold at every
# output. The top level's rst_n pin is asynchronous and false-pathed, so it is left out.
constraint_check = $(if $(filter ilm_top,$(1)),@echo "$(1): unit constraint checks do not apply to the top level",\
	LIBS="$(TOP_LIBS)" SDC=syn/constraint.sdc UNIT=$$(sed -n 's/^export DESIGN_NAME = //p' syn/$(1)/config.mk) \
	NETLIST=$(BUILD)/syn/results/asap7/$(1)/base/1_2_yosys.v $(STA) -no_init -exit syn/constraint_check.tcl \
	>$(BUILD)/syn/reports/asap7/$(1)/base/constraint_check.rpt 2>&1 \
	|| { grep -v '^Warning' $(BUILD)/syn/reports/asap7/$(1)/base/constraint_check.rpt | tail -n 20; exit 1; }; \
	grep '^pass\|^fail\|^constraint' $(BUILD)/syn/reports/asap7/$(1)/base/constraint_check.rpt)

# sections of a unit whose synthesis keeps its hierarchy, from the netlist of its synth-UNIT run
$(addprefix synth-sections-,$(SYN_UNITS)): synth-sections-%:
	@test -f $(BUILD)/syn/results/asap7/$*/base/1_2_yosys.v || { echo "no netlist of $*, run make synth-$*"; exit 1; }
	LIBS="$(TOP_LIBS)" SDC=syn/constraint.sdc UNIT=$* NETLIST=$(BUILD)/syn/results/asap7/$*/base/1_2_yosys.v \
		$(STA) -no_init -exit syn/sections.tcl >$(BUILD)/syn/reports/asap7/$*/base/sections.rpt 2>&1 \
		|| { tail -n 20 $(BUILD)/syn/reports/asap7/$*/base/sections.rpt; exit 1; }
	$(PYTHON) syn/report.py --sections $(BUILD)/syn $*

pnr:
	for unit in $(SYN_UNITS); do $(MAKE) --no-print-directory pnr-$$unit; done

$(addprefix pnr-,$(SYN_UNITS)): pnr-%: syn/%/config.mk
	@mkdir -p $(BUILD)/syn
	$(ORFS) synth
	$(call constraint_check,$*)
	$(ORFS)

include syn/ilm_top.mk

clean:
	rm -rf $(BUILD)
