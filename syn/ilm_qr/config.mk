export DESIGN_NAME = ilm_qr_syn
export DESIGN_NICKNAME = ilm_qr

include $(dir $(DESIGN_CONFIG))../common.mk

export VERILOG_FILES += $(ILM_ROOT)/syn/ilm_qr/ilm_qr_syn.sv
