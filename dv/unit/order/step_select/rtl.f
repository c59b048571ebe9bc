+incdir+rtl
rtl/ilm_pkg.sv
rtl/ilm_ram_1r1w.sv
rtl/ilm_rsqrt_table.sv
rtl/ilm_rsqrt.sv
rtl/ilm_order_codes_pkg.sv
rtl/ilm_order_select_lane.sv
rtl/ilm_order_select_walk.sv
rtl/ilm_order_select_coef.sv
rtl/ilm_order_select_pick.sv
rtl/ilm_order_select_slot.sv
rtl/ilm_order_select_operand.sv
rtl/ilm_order_select_update.sv
rtl/ilm_order_select_engine.sv
rtl/ilm_order_select.sv
dv/unit/order/ilm_order_bench_pkg.sv
