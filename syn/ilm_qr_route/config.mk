export DESIGN_NAME = ilm_qr_route
export VERILOG_TOP_PARAMS = Cfg ilm_pkg::IlmCfgImpl

# its four QR word ports, 3,338 pins in all, need a longer die edge than the cells give at 40 %
export CORE_UTILIZATION = 30

include $(dir $(DESIGN_CONFIG))../common.mk
