[options]
mode prove
# k-induction, so a pass holds at every depth
depth 4
timeout 300

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DILM_FORMAL_SECTIONS --top ilm_formal_write --blackboxed-module ilm_order_mult --blackboxed-module ilm_order_cmult --blackboxed-module ilm_ram_1r1w --blackboxed-module ilm_rsqrt_table --blackboxed-module ilm_order_weight --blackboxed-module ilm_order_pool --blackboxed-module ilm_order_gram --blackboxed-module ilm_order_output ilm_pkg.sv ilm_fifo.sv ilm_ram_1r1w.sv fakeregfile_128x64.sv ilm_order_mult.sv ilm_order_cmult.sv ilm_order_pool.sv ilm_order_gram.sv ilm_order_weight.sv ilm_order_inverse.sv ilm_order_correct.sv ilm_order_select.sv ilm_order_sort.sv ilm_order_stage.sv ilm_order_filter.sv ilm_order_output.sv ilm_rsqrt_table.sv ilm_rsqrt.sv ilm_order.sv ilm_formal_pkg.sv ilm_formal_section.sv ilm_formal_write.sv
cutpoint -blackbox
# every input of the sections is free
select -set cut w:u_order.u_inverse.start w:u_order.u_inverse.header w:u_order.u_inverse.r_matrix w:u_order.u_inverse.rsqrt_req_ready w:u_order.u_inverse.rsqrt_rsp_valid w:u_order.u_inverse.rsqrt_rsp w:u_order.u_inverse.pool_req_ready w:u_order.u_inverse.pool_rsp_re w:u_order.u_inverse.pool_rsp_im w:u_order.u_inverse.out_ready
select -set cut @cut w:u_order.u_correct.in_valid w:u_order.u_correct.in_header w:u_order.u_correct.in_tau w:u_order.u_correct.in_tau_exp w:u_order.u_correct.in_gain w:u_order.u_correct.in_row_exp w:u_order.u_correct.in_live w:u_order.u_correct.in_weight_mant w:u_order.u_correct.in_weight_shift w:u_order.u_correct.pool_req_ready w:u_order.u_correct.pool_rsp_re w:u_order.u_correct.pool_rsp_im w:u_order.u_correct.gram_valid w:u_order.u_correct.gram w:u_order.u_correct.out_ready
select -set cut @cut w:u_order.g_select*.u_select.in_valid w:u_order.g_select*.u_select.in_header w:u_order.g_select*.u_select.in_rows w:u_order.g_select*.u_select.in_gain w:u_order.g_select*.u_select.in_row_exp w:u_order.g_select*.u_select.in_live w:u_order.g_select*.u_select.in_weight_mant w:u_order.g_select*.u_select.in_weight_shift w:u_order.g_select*.u_select.pool_req_ready w:u_order.g_select*.u_select.pool_rsp_valid w:u_order.g_select*.u_select.pool_rsp_tag w:u_order.g_select*.u_select.pool_rsp_re w:u_order.g_select*.u_select.pool_rsp_im w:u_order.g_select*.u_select.rsqrt_req_ready w:u_order.g_select*.u_select.rsqrt_rsp_valid w:u_order.g_select*.u_select.rsqrt_rsp w:u_order.g_select*.u_select.out_ready
select -set cut @cut w:u_order.g_sort*.u_sort.in_valid w:u_order.g_sort*.u_sort.in_header w:u_order.g_sort*.u_sort.in_rows w:u_order.g_sort*.u_sort.in_select_valid w:u_order.g_sort*.u_sort.in_select w:u_order.g_sort*.u_sort.in_gain w:u_order.g_sort*.u_sort.in_row_exp w:u_order.g_sort*.u_sort.in_live w:u_order.g_sort*.u_sort.in_weight_mant w:u_order.g_sort*.u_sort.in_weight_shift w:u_order.g_sort*.u_sort.pool_req_ready w:u_order.g_sort*.u_sort.pool_rsp_valid w:u_order.g_sort*.u_sort.pool_rsp_tag w:u_order.g_sort*.u_sort.pool_rsp_re w:u_order.g_sort*.u_sort.pool_rsp_im w:u_order.g_sort*.u_sort.rsqrt_req_ready w:u_order.g_sort*.u_sort.rsqrt_rsp_valid w:u_order.g_sort*.u_sort.rsqrt_rsp w:u_order.g_sort*.u_sort.out_ready
select -set cut @cut w:u_order.u_stage.in_valid w:u_order.u_stage.in_header w:u_order.u_stage.in_detect w:u_order.u_stage.in_singular w:u_order.u_stage.in_rows w:u_order.u_stage.in_xi w:u_order.u_stage.in_mse w:u_order.u_stage.in_gain w:u_order.u_stage.in_row_exp w:u_order.u_stage.in_live w:u_order.u_stage.in_weight_mant w:u_order.u_stage.in_weight_shift w:u_order.u_stage.pool_req_ready w:u_order.u_stage.pool_rsp_valid w:u_order.u_stage.pool_rsp_tag w:u_order.u_stage.pool_rsp_re w:u_order.u_stage.pool_rsp_im w:u_order.u_stage.rsqrt_req_ready w:u_order.u_stage.rsqrt_rsp_valid w:u_order.u_stage.rsqrt_rsp w:u_order.u_stage.out_ready
select -set cut @cut w:u_order.u_filter.in_valid w:u_order.u_filter.in_header w:u_order.u_filter.in_tau w:u_order.u_filter.in_gain w:u_order.u_filter.in_row_exp w:u_order.u_filter.in_live w:u_order.u_filter.in_weight_mant w:u_order.u_filter.in_weight_shift w:u_order.u_filter.in_feedback w:u_order.u_filter.in_feedback_shift w:u_order.u_filter.q_read_data w:u_order.u_filter.pool_req_ready w:u_order.u_filter.pool_rsp_re w:u_order.u_filter.pool_rsp_im w:u_order.u_filter.out_ready
# Yosys reads the pivot search of the post-sort engines as a logic loop, so its result is free
select -set cut @cut w:u_order.g_sort*.u_sort.least_row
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
