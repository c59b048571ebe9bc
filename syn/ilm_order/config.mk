export DESIGN_NAME = ilm_order
export VERILOG_TOP_PARAMS = Cfg ilm_pkg::IlmCfgImpl

# The reciprocal square root table is a 1024 x 15 ROM, which becomes gates, and the flow counts
# it as a memory. RAM arrays still go through the wrappers, which move anything over 4,096 bits to macros.
export SYNTH_MEMORY_MAX_BITS = 15360

# Flat runs did not finish within 1.5 h and 8 GB in the final ABC mapping. Sections are kept as
# modules of their own, so ABC maps one section at a time.
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 1000

include $(dir $(DESIGN_CONFIG))../common.mk
