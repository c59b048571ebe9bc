[options]
mode prove
# k-induction, so a pass holds at every depth
depth 4
timeout 300

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -DILM_FORMAL_STEPS -DILM_FORMAL_STEP_SELECT --top ilm_formal_write --blackboxed-module ilm_order_fill --blackboxed-module ilm_order_front --blackboxed-module ilm_order_sort --blackboxed-module ilm_order_filter --blackboxed-module ilm_order_select_coef --blackboxed-module ilm_order_select_engine --blackboxed-module ilm_order_select_lane --blackboxed-module ilm_order_select_pick --blackboxed-module ilm_order_select_slot --blackboxed-module ilm_order_select_walk --blackboxed-module ilm_ram_1r1w --blackboxed-module ilm_rsqrt_table --blackboxed-module ilm_order_mult ilm_pkg.sv ilm_fifo.sv ilm_ram_1r1w.sv fakeregfile_128x64.sv ilm_order_fill.sv ilm_order_front_accum.sv ilm_order_front_dstore.sv ilm_order_front_issue.sv ilm_order_front_lane.sv ilm_order_front_operand.sv ilm_order_front_result.sv ilm_order_front_row.sv ilm_order_front_scale.sv ilm_order_front_sched.sv ilm_order_front_tbank.sv ilm_order_front.sv ilm_order_select_coef.sv ilm_order_select_engine.sv ilm_order_select_lane.sv ilm_order_select_pick.sv ilm_order_select_slot.sv ilm_order_select_walk.sv ilm_order_select.sv ilm_order_sort_coef.sv ilm_order_sort_lane.sv ilm_order_sort_norm.sv ilm_order_sort_rows.sv ilm_order_sort_rsqrt.sv ilm_order_sort_walk.sv ilm_order_sort_weight.sv ilm_order_sort.sv ilm_order_filter_eta.sv ilm_order_filter_msb.sv ilm_order_filter_out.sv ilm_order_filter_phi.sv ilm_order_filter.sv ilm_order_mult.sv ilm_rsqrt_table.sv ilm_rsqrt.sv ilm_order.sv ilm_formal_pkg.sv ilm_formal_step.sv ilm_formal_slot.sv ilm_formal_write.sv
# written by formal/order_sby.py
# the other steps, the RAMs and the select datapath become free outputs
# assumptions are proved by step_front.sby
cutpoint -blackbox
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
../rtl/ilm_order_front_tbank.sv
../rtl/ilm_order_front.sv
../rtl/ilm_order_select_coef.sv
../rtl/ilm_order_select_engine.sv
../rtl/ilm_order_select_lane.sv
../rtl/ilm_order_select_pick.sv
../rtl/ilm_order_select_slot.sv
../rtl/ilm_order_select_walk.sv
../rtl/ilm_order_select.sv
../rtl/ilm_order_sort_coef.sv
../rtl/ilm_order_sort_lane.sv
../rtl/ilm_order_sort_norm.sv
../rtl/ilm_order_sort_rows.sv
../rtl/ilm_order_sort_rsqrt.sv
../rtl/ilm_order_sort_walk.sv
../rtl/ilm_order_sort_weight.sv
../rtl/ilm_order_sort.sv
../rtl/ilm_order_filter_eta.sv
../rtl/ilm_order_filter_msb.sv
../rtl/ilm_order_filter_out.sv
../rtl/ilm_order_filter_phi.sv
../rtl/ilm_order_filter.sv
../rtl/ilm_order_mult.sv
../rtl/ilm_rsqrt_table.sv
../rtl/ilm_rsqrt.sv
../rtl/ilm_order.sv
ilm_formal_pkg.sv
ilm_formal_step.sv
ilm_formal_slot.sv
ilm_formal_write.sv
