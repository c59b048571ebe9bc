+incdir+rtl
rtl/ilm_pkg.sv
rtl/ilm_ram_1r1w.sv
rtl/ilm_order_mult.sv
rtl/ilm_order_fill.sv
dv/unit/order/ilm_order_bench_pkg.sv
