export DESIGN_NAME = ilm_qr_cmul
# ilm_qr u_core.u_array.g_bank[0].u_cmul, one of four multipliers of the core's MAC array

include $(dir $(DESIGN_CONFIG))../common.mk
