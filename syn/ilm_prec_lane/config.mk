export DESIGN_NAME = ilm_prec_lane
# ilm_prec u_solve.g_lane[0].u_lane, one of four solver lanes
export VERILOG_TOP_PARAMS = Contexts 2 ColW 2

# same memory limit as ilm_prec
export SYNTH_MEMORY_MAX_BITS = 15360

include $(dir $(DESIGN_CONFIG))../common.mk
