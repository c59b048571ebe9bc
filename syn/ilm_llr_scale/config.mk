export DESIGN_NAME = ilm_llr_scale
# ilm_llr g_lane[0].u_lane.g_dim[0].g_fold[0].u_scale, one of eight bit scalers

include $(dir $(DESIGN_CONFIG))../common.mk
