export DESIGN_NAME = ilm_qr_route_syn
export DESIGN_NICKNAME = ilm_qr_route

# its four QR word ports, 3,338 pins in all, need a longer die edge than the cells give at 40 %
export CORE_UTILIZATION = 30

include $(dir $(DESIGN_CONFIG))../common.mk

export VERILOG_FILES += $(ILM_ROOT)/syn/ilm_qr_route/ilm_qr_route_syn.sv
