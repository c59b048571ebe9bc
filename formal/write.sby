[options]
mode prove
# k-induction, so a pass holds at every depth
depth 2
timeout 300

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top ilm_formal_write --blackboxed-module ilm_order_front_accum --blackboxed-module ilm_order_front_dstore --blackboxed-module ilm_order_front_issue --blackboxed-module ilm_order_front_lane --blackboxed-module ilm_order_front_operand --blackboxed-module ilm_order_front_result --blackboxed-module ilm_order_front_row --blackboxed-module ilm_order_front_scale --blackboxed-module ilm_order_front_sched --blackboxed-module ilm_order_front_stages --blackboxed-module ilm_order_front_tbank --blackboxed-module ilm_order_select_coef --blackboxed-module ilm_order_select_engine --blackboxed-module ilm_order_select_lane --blackboxed-module ilm_order_select_operand --blackboxed-module ilm_order_select_pick --blackboxed-module ilm_order_select_slot --blackboxed-module ilm_order_select_update --blackboxed-module ilm_order_select_walk --blackboxed-module ilm_order_sort_coef --blackboxed-module ilm_order_sort_lane --blackboxed-module ilm_order_sort_norm --blackboxed-module ilm_order_sort_program --blackboxed-module ilm_order_sort_rows --blackboxed-module ilm_order_sort_rsqrt --blackboxed-module ilm_order_sort_update --blackboxed-module ilm_order_sort_walk --blackboxed-module ilm_order_sort_weight --blackboxed-module ilm_order_filter_eta --blackboxed-module ilm_order_filter_msb --blackboxed-module ilm_order_filter_phi --blackboxed-module ilm_ram_1r1w --blackboxed-module ilm_rsqrt_table --blackboxed-module ilm_order_mult ilm_pkg.sv ilm_fifo.sv ilm_ram_1r1w.sv fakeregfile_128x64.sv ilm_order_fill.sv ilm_order_front_accum.sv ilm_order_front_dstore.sv ilm_order_front_issue.sv ilm_order_front_lane.sv ilm_order_front_operand.sv ilm_order_front_result.sv ilm_order_front_row.sv ilm_order_front_scale.sv ilm_order_front_sched.sv ilm_order_front_stages.sv ilm_order_front_tbank.sv ilm_order_front.sv ilm_order_select_coef.sv ilm_order_select_engine.sv ilm_order_select_lane.sv ilm_order_select_operand.sv ilm_order_select_pick.sv ilm_order_select_slot.sv ilm_order_select_update.sv ilm_order_select_walk.sv ilm_order_select.sv ilm_order_sort_coef.sv ilm_order_sort_lane.sv ilm_order_sort_norm.sv ilm_order_sort_program.sv ilm_order_sort_rows.sv ilm_order_sort_rsqrt.sv ilm_order_sort_update.sv ilm_order_sort_walk.sv ilm_order_sort_weight.sv ilm_order_sort.sv ilm_order_filter_eta.sv ilm_order_filter_msb.sv ilm_order_filter_out.sv ilm_order_filter_phi.sv ilm_order_filter.sv ilm_order_codes_pkg.sv ilm_order_mult.sv ilm_rsqrt_table.sv ilm_rsqrt.sv ilm_order.sv ilm_formal_pkg.sv ilm_formal_step.sv ilm_formal_slot.sv ilm_formal_write.sv
# written by formal/order_sby.py
# the steps become free outputs under their contracts
# assumptions are proved by step_<step>.sby
cutpoint -blackbox
cutpoint w:u_order.u_fill.qr_ready
cutpoint w:u_order.u_fill.q_we
cutpoint w:u_order.u_fill.q_waddr
cutpoint w:u_order.u_fill.q_wdata
cutpoint w:u_order.u_fill.r_we
cutpoint w:u_order.u_fill.r_waddr
cutpoint w:u_order.u_fill.r_wdata
cutpoint w:u_order.u_fill.gram_we
cutpoint w:u_order.u_fill.gram_waddr
cutpoint w:u_order.u_fill.gram_wdata
cutpoint w:u_order.u_fill.out_valid
cutpoint w:u_order.u_fill.out_token
cutpoint w:u_order.u_front.in_ready
cutpoint w:u_order.u_front.r_re
cutpoint w:u_order.u_front.r_raddr
cutpoint w:u_order.u_front.gram_re
cutpoint w:u_order.u_front.gram_raddr
cutpoint w:u_order.u_front.row_we
cutpoint w:u_order.u_front.row_waddr
cutpoint w:u_order.u_front.row_wdata
cutpoint w:u_order.u_front.psi_we
cutpoint w:u_order.u_front.psi_waddr
cutpoint w:u_order.u_front.psi_wdata
cutpoint w:u_order.u_front.out_valid
cutpoint w:u_order.u_front.out_token
cutpoint w:u_order.u_front.sat_inc
cutpoint w:u_order.u_select.in_ready
cutpoint w:u_order.u_select.psi_re
cutpoint w:u_order.u_select.psi_raddr
cutpoint w:u_order.u_select.rsqrt_req_valid
cutpoint w:u_order.u_select.rsqrt_req
cutpoint w:u_order.u_select.out_valid
cutpoint w:u_order.u_select.out_token
cutpoint w:u_order.u_select.sat_inc
cutpoint w:u_order.u_sort.in_ready
cutpoint w:u_order.u_sort.row_re
cutpoint w:u_order.u_sort.row_raddr
cutpoint w:u_order.u_sort.stage_we
cutpoint w:u_order.u_sort.stage_waddr
cutpoint w:u_order.u_sort.stage_wdata
cutpoint w:u_order.u_sort.xi_we
cutpoint w:u_order.u_sort.xi_waddr
cutpoint w:u_order.u_sort.xi_wdata
cutpoint w:u_order.u_sort.rsqrt_req_valid
cutpoint w:u_order.u_sort.rsqrt_req
cutpoint w:u_order.u_sort.out_valid
cutpoint w:u_order.u_sort.out_token
cutpoint w:u_order.u_sort.sat_inc
cutpoint w:u_order.u_filter.in_ready
cutpoint w:u_order.u_filter.stage_re
cutpoint w:u_order.u_filter.stage_raddr
cutpoint w:u_order.u_filter.xi_re
cutpoint w:u_order.u_filter.xi_raddr
cutpoint w:u_order.u_filter.q_re
cutpoint w:u_order.u_filter.q_raddr
cutpoint w:u_order.u_filter.ws_write_valid
cutpoint w:u_order.u_filter.ws_write
cutpoint w:u_order.u_filter.sat_inc
opt_clean
hierarchy -top ilm_formal_write

[files]
../rtl/ilm_pkg.sv
../rtl/ilm_fifo.sv
../rtl/ilm_ram_1r1w.sv
../syn/models/fakeregfile_128x64.sv
../rtl/ilm_order_fill.sv
../rtl/ilm_order_front_accum.sv
../rtl/ilm_order_front_dstore.sv
../rtl/ilm_order_front_issue.sv
../rtl/ilm_order_front_lane.sv
../rtl/ilm_order_front_operand.sv
../rtl/ilm_order_front_result.sv
../rtl/ilm_order_front_row.sv
../rtl/ilm_order_front_scale.sv
../rtl/ilm_order_front_sched.sv
../rtl/ilm_order_front_stages.sv
../rtl/ilm_order_front_tbank.sv
../rtl/ilm_order_front.sv
../rtl/ilm_order_select_coef.sv
../rtl/ilm_order_select_engine.sv
../rtl/ilm_order_select_lane.sv
../rtl/ilm_order_select_operand.sv
../rtl/ilm_order_select_pick.sv
../rtl/ilm_order_select_slot.sv
../rtl/ilm_order_select_update.sv
../rtl/ilm_order_select_walk.sv
../rtl/ilm_order_select.sv
../rtl/ilm_order_sort_coef.sv
../rtl/ilm_order_sort_lane.sv
../rtl/ilm_order_sort_norm.sv
../rtl/ilm_order_sort_program.sv
../rtl/ilm_order_sort_rows.sv
../rtl/ilm_order_sort_rsqrt.sv
../rtl/ilm_order_sort_update.sv
../rtl/ilm_order_sort_walk.sv
../rtl/ilm_order_sort_weight.sv
../rtl/ilm_order_sort.sv
../rtl/ilm_order_filter_eta.sv
../rtl/ilm_order_filter_msb.sv
../rtl/ilm_order_filter_out.sv
../rtl/ilm_order_filter_phi.sv
../rtl/ilm_order_filter.sv
../rtl/ilm_order_codes_pkg.sv
../rtl/ilm_order_mult.sv
../rtl/ilm_rsqrt_table.sv
../rtl/ilm_rsqrt.sv
../rtl/ilm_order.sv
ilm_formal_pkg.sv
ilm_formal_step.sv
ilm_formal_slot.sv
ilm_formal_write.sv
../rtl/ilm_typedef.svh
