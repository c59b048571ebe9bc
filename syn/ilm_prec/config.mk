export DESIGN_NAME = ilm_prec
export VERILOG_TOP_PARAMS = Cfg ilm_pkg::IlmCfgImpl

# The reciprocal square root table is a 1024 x 15 ROM, which becomes gates, and the flow counts
# it as a memory. The two job buffers are flops read by every lane at once.
export SYNTH_MEMORY_MAX_BITS = 15360

include $(dir $(DESIGN_CONFIG))../common.mk
