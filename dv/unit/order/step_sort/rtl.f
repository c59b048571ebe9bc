+incdir+rtl
rtl/ilm_pkg.sv
rtl/ilm_ram_1r1w.sv
rtl/ilm_rsqrt_table.sv
rtl/ilm_rsqrt.sv
rtl/ilm_order_mult.sv
rtl/ilm_order_sort_lane.sv
rtl/ilm_order_sort_norm.sv
rtl/ilm_order_sort_coef.sv
rtl/ilm_order_sort_walk.sv
rtl/ilm_order_sort_rsqrt.sv
rtl/ilm_order_sort_program.sv
rtl/ilm_order_sort_update.sv
rtl/ilm_order_sort_rows.sv
rtl/ilm_order_sort_weight.sv
rtl/ilm_order_sort.sv
dv/unit/order/ilm_order_bench_pkg.sv
