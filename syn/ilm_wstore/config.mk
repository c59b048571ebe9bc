export DESIGN_NAME = ilm_wstore_syn
export DESIGN_NICKNAME = ilm_wstore

include $(dir $(DESIGN_CONFIG))../common.mk

export VERILOG_FILES += $(dir $(DESIGN_CONFIG))ilm_wstore_syn.sv
