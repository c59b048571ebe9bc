export DESIGN_NAME = ilm_sched_syn
export DESIGN_NICKNAME = ilm_sched

include $(dir $(DESIGN_CONFIG))../common.mk

export VERILOG_FILES += $(dir $(DESIGN_CONFIG))ilm_sched_syn.sv
