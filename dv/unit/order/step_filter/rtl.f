+incdir+rtl
rtl/ilm_pkg.sv
rtl/ilm_ram_1r1w.sv
rtl/ilm_fifo.sv
rtl/ilm_order_mult.sv
rtl/ilm_order_filter_msb.sv
rtl/ilm_order_filter_phi.sv
rtl/ilm_order_filter_eta.sv
rtl/ilm_order_filter_out.sv
rtl/ilm_order_filter.sv
dv/unit/order/ilm_order_bench_pkg.sv
