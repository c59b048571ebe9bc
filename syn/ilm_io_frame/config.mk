export DESIGN_NAME = ilm_io_frame
# ilm_io u_rx.u_frame, the uplink one of its two frame parsers
# (ilm_io_admit takes a type parameter that VERILOG_TOP_PARAMS cannot set)
export VERILOG_TOP_PARAMS = Cfg ilm_pkg::IlmCfgImpl Downlink 0 DataDepth 8 TagDepth 10

# same memory limit as ilm_io
export SYNTH_MEMORY_MAX_BITS = 5120

include $(dir $(DESIGN_CONFIG))../common.mk
