export DESIGN_NAME = ilm_sfa_syn
export DESIGN_NICKNAME = ilm_sfa

include $(dir $(DESIGN_CONFIG))../common.mk

export VERILOG_FILES += $(dir $(DESIGN_CONFIG))ilm_sfa_syn.sv
