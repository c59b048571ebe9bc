export DESIGN_NAME = ilm_io
export VERILOG_TOP_PARAMS = Cfg ilm_pkg::IlmCfgImpl

# The uplink tag FIFO is a 32 x 146 flop array in ilm_fifo, which the flow counts as a memory.
# It sits below every RAM macro's size, so the limit is raised for it rather than mapped.
export SYNTH_MEMORY_MAX_BITS = 5120

include $(dir $(DESIGN_CONFIG))../common.mk
