export DESIGN_NAME = ilm_chase_syn
export DESIGN_NICKNAME = ilm_chase

include $(dir $(DESIGN_CONFIG))../common.mk

export VERILOG_FILES += $(dir $(DESIGN_CONFIG))ilm_chase_syn.sv
