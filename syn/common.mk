ILM_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/../..)
ILM_MACROS = fakeram7_64x256 fakeram7_256x256 fakeram7_256x32 fakeram7_2048x39 fakeregfile_128x64

export PLATFORM = asap7
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export VERILOG_FILES = $(addprefix $(ILM_ROOT)/,$(filter-out +%,$(file < $(ILM_ROOT)/rtl/ilm_impl.f)))
export VERILOG_DEFINES = -D ILM_CFG_IMPL
export VERILOG_INCLUDE_DIRS = $(ILM_ROOT)/rtl
export SDC_FILE = $(ILM_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

export ADDITIONAL_LEFS = $(foreach macro,$(ILM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(ILM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# the final report has only the worst slack over both corners
export POST_FINAL_REPORT_TCL = $(ILM_ROOT)/syn/corner_slack.tcl

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
