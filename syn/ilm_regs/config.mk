export DESIGN_NAME = ilm_regs_syn
export DESIGN_NICKNAME = ilm_regs

include $(dir $(DESIGN_CONFIG))../common.mk

export VERILOG_FILES += $(dir $(DESIGN_CONFIG))ilm_regs_syn.sv
