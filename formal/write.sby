[options]
mode prove
# k-induction, so a pass holds at every depth
depth 4
timeout 300

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top ilm_formal_write --blackboxed-module ilm_order_mult --blackboxed-module ilm_order_cmult --blackboxed-module ilm_ram_1r1w --blackboxed-module ilm_rsqrt_table --blackboxed-module ilm_order_weight --blackboxed-module ilm_order_pool --blackboxed-module ilm_order_gram ilm_pkg.sv ilm_fifo.sv ilm_ram_1r1w.sv fakeregfile_128x64.sv ilm_order_mult.sv ilm_order_cmult.sv ilm_order_pool.sv ilm_order_gram.sv ilm_order_weight.sv ilm_order_inverse.sv ilm_order_correct.sv ilm_order_select.sv ilm_order_sort.sv ilm_order_stage.sv ilm_order_filter.sv ilm_order_output.sv ilm_rsqrt_table.sv ilm_rsqrt.sv ilm_order.sv ilm_formal_pkg.sv ilm_formal_section.sv ilm_formal_write.sv
cutpoint -blackbox
# the sections become free outputs under their contracts
# assumptions are proved by sections.sby
select -set cut w:u_order.u_inverse.idle w:u_order.u_inverse.r_release w:u_order.u_inverse.out_valid w:u_order.u_inverse.out_header
select -set cut @cut w:u_order.u_correct.in_ready w:u_order.u_correct.gram_ready w:u_order.u_correct.out_valid w:u_order.u_correct.out_header
select -set cut @cut w:u_order.g_select*.u_select.in_ready w:u_order.g_select*.u_select.out_valid w:u_order.g_select*.u_select.out_header
select -set cut @cut w:u_order.g_sort*.u_sort.in_ready w:u_order.g_sort*.u_sort.out_valid w:u_order.g_sort*.u_sort.out_header
select -set cut @cut w:u_order.u_stage.in_ready w:u_order.u_stage.out_valid w:u_order.u_stage.out_header
select -set cut @cut w:u_order.u_filter.in_ready w:u_order.u_filter.out_valid w:u_order.u_filter.out_header w:u_order.u_filter.q_release
# the data the output section writes
select -set cut @cut w:u_order.u_output.in_row_exp w:u_order.u_output.in_row_bits w:u_order.u_output.in_live w:u_order.u_output.in_weight_mant w:u_order.u_output.in_weight_shift w:u_order.u_output.in_feedback w:u_order.u_output.in_feedback_shift w:u_order.u_output.f_read_data
cutpoint @cut
opt_clean
hierarchy -top ilm_formal_write

[files]
../rtl/ilm_pkg.sv
../rtl/ilm_fifo.sv
../rtl/ilm_ram_1r1w.sv
../syn/models/fakeregfile_128x64.sv
../rtl/ilm_order_mult.sv
../rtl/ilm_order_cmult.sv
../rtl/ilm_order_pool.sv
../rtl/ilm_order_gram.sv
../rtl/ilm_order_weight.sv
../rtl/ilm_order_inverse.sv
../rtl/ilm_order_correct.sv
../rtl/ilm_order_select.sv
../rtl/ilm_order_sort.sv
../rtl/ilm_order_stage.sv
../rtl/ilm_order_filter.sv
../rtl/ilm_order_output.sv
../rtl/ilm_rsqrt_table.sv
../rtl/ilm_rsqrt.sv
../rtl/ilm_order.sv
ilm_formal_pkg.sv
ilm_formal_section.sv
ilm_formal_write.sv
