export DESIGN_NAME = ilm_qr_route
export VERILOG_TOP_PARAMS = Cfg ilm_pkg::IlmCfgImpl

include $(dir $(DESIGN_CONFIG))../common.mk
