export DESIGN_NAME = ilm_wstore_syn
export DESIGN_NICKNAME = ilm_wstore

include $(dir $(DESIGN_CONFIG))../common.mk

export VERILOG_FILES += $(dir $(DESIGN_CONFIG))ilm_wstore_syn.sv

# The write-data flops drive the macros' data pins, whose fast-corner hold is 50 ps, and the repair
# after global routing left them up to 21 ps short with no margin. Hold is fixed 30 ps past zero.
export HOLD_SLACK_MARGIN = 30
