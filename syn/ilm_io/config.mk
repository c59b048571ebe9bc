export DESIGN_NAME = ilm_io_syn
export DESIGN_NICKNAME = ilm_io

# The LLR staging buffer of ilm_io_llr is a 32 x 146 flop array, which the flow counts as a
# memory. It sits below every RAM macro's size, so the limit is raised for it rather than mapped.
export SYNTH_MEMORY_MAX_BITS = 5120

include $(dir $(DESIGN_CONFIG))../common.mk

export VERILOG_FILES += $(dir $(DESIGN_CONFIG))ilm_io_syn.sv
