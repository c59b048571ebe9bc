export DESIGN_NAME = ilm_chase_metric
# ilm_chase g_stage[1].u_stage.g_metric[0].u_metric, one of 15 metric scalers
# (a whole stage is over 45,000 cells)

include $(dir $(DESIGN_CONFIG))../common.mk
