export DESIGN_NAME = ilm_prec_syn
export DESIGN_NICKNAME = ilm_prec

# The reciprocal square root table is a 1024 x 15 ROM, which becomes gates, and the flow counts
# it as a memory. The two job buffers are flops read by every lane at once.
export SYNTH_MEMORY_MAX_BITS = 15360

include $(dir $(DESIGN_CONFIG))../common.mk

export VERILOG_FILES += $(dir $(DESIGN_CONFIG))ilm_prec_syn.sv
