export DESIGN_NAME = ilm_rsqrt
# one requester per QR lane, as ilm_top builds it at the implementation configuration
export VERILOG_TOP_PARAMS = Requesters 2

# the 1024 x 15 seed table is a ROM, which becomes gates
export SYNTH_MEMORY_MAX_BITS = 15360

include $(dir $(DESIGN_CONFIG))../common.mk
