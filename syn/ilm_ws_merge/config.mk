export DESIGN_NAME = ilm_ws_merge_syn
export DESIGN_NICKNAME = ilm_ws_merge
# the uplink and downlink writers, as ilm_top builds it
export VERILOG_TOP_PARAMS = Inputs 2

# three 288-bit records need a longer die edge than the cells give at 40 %
export CORE_UTILIZATION = 15

include $(dir $(DESIGN_CONFIG))../common.mk

export VERILOG_FILES += $(dir $(DESIGN_CONFIG))ilm_ws_merge_syn.sv
