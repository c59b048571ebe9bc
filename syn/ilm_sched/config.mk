export DESIGN_NAME = ilm_sched
export VERILOG_TOP_PARAMS = Cfg ilm_pkg::IlmCfgImpl

include $(dir $(DESIGN_CONFIG))../common.mk
