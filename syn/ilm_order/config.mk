export DESIGN_NAME = ilm_order
export VERILOG_TOP_PARAMS = Cfg ilm_pkg::IlmCfgImpl

# The reciprocal square root table is a 1024 x 15 ROM, which becomes gates, and the flow counts
# it as a memory. RAM arrays still go through the wrappers, which move anything over 4,096 bits to macros.
export SYNTH_MEMORY_MAX_BITS = 15360

include $(dir $(DESIGN_CONFIG))../common.mk
