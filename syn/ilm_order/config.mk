export DESIGN_NAME = ilm_order_syn
export DESIGN_NICKNAME = ilm_order

# The reciprocal square root table is a 1024 x 15 ROM, which becomes gates, and the flow counts
# it as a memory. RAM arrays still go through the wrappers, which move anything over 4,096 bits to macros.
export SYNTH_MEMORY_MAX_BITS = 15360

include $(dir $(DESIGN_CONFIG))../common.mk

export VERILOG_FILES += $(dir $(DESIGN_CONFIG))ilm_order_syn.sv
