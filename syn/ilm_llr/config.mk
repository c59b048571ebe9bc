export DESIGN_NAME = ilm_llr_syn
export DESIGN_NICKNAME = ilm_llr

include $(dir $(DESIGN_CONFIG))../common.mk

export VERILOG_FILES += $(dir $(DESIGN_CONFIG))ilm_llr_syn.sv
