+incdir+rtl
rtl/ilm_pkg.sv
rtl/ilm_ram_1r1w.sv
rtl/ilm_order_mult.sv
rtl/ilm_order_codes_pkg.sv
rtl/ilm_order_front_lane.sv
rtl/ilm_order_front_accum.sv
rtl/ilm_order_front_dstore.sv
rtl/ilm_order_front_tbank.sv
rtl/ilm_order_front_operand.sv
rtl/ilm_order_front_sched.sv
rtl/ilm_order_front_issue.sv
rtl/ilm_order_front_row.sv
rtl/ilm_order_front_scale.sv
rtl/ilm_order_front_result.sv
rtl/ilm_order_front_stages.sv
rtl/ilm_order_front.sv
dv/unit/order/ilm_order_bench_pkg.sv
