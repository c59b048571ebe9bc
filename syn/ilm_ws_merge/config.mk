export DESIGN_NAME = ilm_ws_merge
# the uplink and downlink writers, as ilm_top builds it
export VERILOG_TOP_PARAMS = Inputs 2

include $(dir $(DESIGN_CONFIG))../common.mk
