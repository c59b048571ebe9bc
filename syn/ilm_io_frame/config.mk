export DESIGN_NAME = ilm_io_frame_syn
export DESIGN_NICKNAME = ilm_io_frame
# ilm_io u_rx.u_frame, the uplink one of its two frame parsers, with the wrapper's default
# parameters (uplink, 8 data beats, 10 tags)

# same memory limit as ilm_io
export SYNTH_MEMORY_MAX_BITS = 5120

include $(dir $(DESIGN_CONFIG))../common.mk

export VERILOG_FILES += $(dir $(DESIGN_CONFIG))ilm_io_frame_syn.sv
