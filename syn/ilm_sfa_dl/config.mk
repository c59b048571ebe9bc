export DESIGN_NAME = ilm_sfa_dl
# ilm_sfa u_dl, the downlink combiner
# (nothing repeats here, and the one lane is over 45,000 cells)
export VERILOG_TOP_PARAMS = Cfg ilm_pkg::IlmCfgImpl AmountW 7

include $(dir $(DESIGN_CONFIG))../common.mk
