+incdir+rtl
rtl/ilm_pkg.sv
rtl/ilm_rst_sync.sv
rtl/ilm_skid.sv
rtl/ilm_fifo.sv
rtl/ilm_ram_sp.sv
rtl/ilm_ram_1r1w.sv
rtl/ilm_coef_entries.sv
rtl/ilm_refill_observer.sv
rtl/ilm_coef_cache.sv
rtl/ilm_io_ce.sv
rtl/ilm_io_llr.sv
rtl/ilm_io_admit.sv
rtl/ilm_io_frame_walk.sv
rtl/ilm_io_frame.sv
rtl/ilm_io_rx.sv
rtl/ilm_io_dl.sv
rtl/ilm_io_tx.sv
rtl/ilm_io.sv
rtl/ilm_chase_metric.sv
rtl/ilm_chase_fill.sv
rtl/ilm_chase_slots.sv
rtl/ilm_chase_list.sv
rtl/ilm_chase_stage.sv
rtl/ilm_chase.sv
rtl/ilm_llr_pam.sv
rtl/ilm_llr_scale.sv
rtl/ilm_llr_lane.sv
rtl/ilm_llr.sv
rtl/ilm_order_fill.sv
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
rtl/ilm_order_select_lane.sv
rtl/ilm_order_select_walk.sv
rtl/ilm_order_select_coef.sv
rtl/ilm_order_select_pick.sv
rtl/ilm_order_select_slot.sv
rtl/ilm_order_select_operand.sv
rtl/ilm_order_select_update.sv
rtl/ilm_order_select_engine.sv
rtl/ilm_order_select.sv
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
rtl/ilm_order_filter_msb.sv
rtl/ilm_order_filter_phi.sv
rtl/ilm_order_filter_eta.sv
rtl/ilm_order_filter_out.sv
rtl/ilm_order_filter.sv
rtl/ilm_rsqrt_table.sv
rtl/ilm_rsqrt.sv
rtl/ilm_order.sv
rtl/ilm_qr_cmul.sv
rtl/ilm_qr_norm2.sv
rtl/ilm_qr_scale.sv
rtl/ilm_qr_sat.sv
rtl/ilm_qr_array.sv
rtl/ilm_qr_core.sv
rtl/ilm_qr_load.sv
rtl/ilm_qr_matrix.sv
rtl/ilm_qr_out.sv
rtl/ilm_qr.sv
rtl/ilm_qr_route.sv
rtl/ilm_regs.sv
rtl/ilm_sched_commit.sv
rtl/ilm_sched.sv
rtl/ilm_sfa_lane.sv
rtl/ilm_sfa_dl.sv
rtl/ilm_sfa.sv
rtl/ilm_prec_mult.sv
rtl/ilm_prec_lane.sv
rtl/ilm_prec_bank.sv
rtl/ilm_prec_solve.sv
rtl/ilm_prec_pass.sv
rtl/ilm_prec_scale.sv
rtl/ilm_prec.sv
rtl/ilm_ws_merge.sv
rtl/ilm_wstore.sv
rtl/ilm_top.sv
