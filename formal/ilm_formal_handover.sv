`include "ilm_typedef.svh"

module ilm_formal_handover
  import ilm_pkg::*;
  import ilm_formal_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    // the stimulus is padded to whole 32-bit words for the simulation driver
    // verilator lint_off UNUSEDSIGNAL
    input  logic                 [StimWords*32-1:0] stim_bits,
    // verilator lint_on UNUSEDSIGNAL
    output ilm_formal_activity_t                    activity
);

  `ILM_TYPEDEF_ALL(FormalCfg)

  // each proof observes only part of what the bench exposes
  // verilator lint_off UNUSEDSIGNAL
  ilm_formal_stim_t                       stim;
  ilm_sched_events_t                      events;
  ilm_slot_t                              pending_slot;
  ilm_slot_t                              active_slot;
  logic              [ NumPages-1:0]      page_clear;
  logic                                   swap;
  logic                                   active_bank;
  logic                                   active_done;
  logic                                   retire;
  logic              [     SeqW-1:0]      retire_seq;
  logic                                   write_valid;
  logic                                   write_ready;
  ilm_ws_write_t                          write;
  logic              [WsReaders-1:0]      rsp_valid;
  ilm_ws_rsp_t       [WsReaders-1:0]      rsp;
  logic              [WsReaders-1:0][1:0] bank_enable;
  logic              [WsReaders-1:0][1:0] bank_write;
  logic              [WsReaders-1:0]      response_valid;
  logic              [WsReaders-1:0]      response_bank;
  // verilator lint_on UNUSEDSIGNAL

  assign stim = stim_bits[StimW-1:0];

  ilm_formal_bench #(
      .Cfg     (FormalCfg),
      .AllocT  (ilm_alloc_t),
      .WsWriteT(ilm_ws_write_t),
      .WsRspT  (ilm_ws_rsp_t)
  ) u_bench (
      .clk           (clk),
      .rst_n         (rst_n),
      .stim          (stim),
      .events        (events),
      .pending_slot  (pending_slot),
      .active_slot   (active_slot),
      .page_clear    (page_clear),
      .swap          (swap),
      .active_bank   (active_bank),
      .active_done   (active_done),
      .retire        (retire),
      .retire_seq    (retire_seq),
      .write_valid   (write_valid),
      .write_ready   (write_ready),
      .write         (write),
      .rsp_valid     (rsp_valid),
      .rsp           (rsp),
      .bank_enable   (bank_enable),
      .bank_write    (bank_write),
      .response_valid(response_valid),
      .response_bank (response_bank)
  );

  // reference slot bookkeeping

  logic                commit_ok;
  logic                ref_bank;
  logic                ever_active;
  logic [         1:0] backlog;
  logic [    TagW-1:0] swap_count;
  logic [      SeqW:0] retired;
  logic                swap_due;
  logic [NumPages-1:0] clear_due;

  assign commit_ok = events.commit_done && events.commit_status == ILM_COMMIT_OK;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_bank <= 1'b0;
      ever_active <= 1'b0;
      backlog <= '0;
      swap_count <= '0;
      retired <= '0;
    end else begin
      backlog <= backlog + 2'(commit_ok) - 2'(swap);
      if (swap) begin
        ref_bank <= !ref_bank;
        ever_active <= 1'b1;
        swap_count <= swap_count + 1'b1;
        retired <= '0;
      end else if (retire) begin
        retired <= retired + 1'b1;
      end
    end
  end

  assign swap_due = backlog != '0 && retired == pending_slot.job_count &&
      (!ever_active || active_done);
  assign clear_due = (swap && ever_active) ? NumPages'(1) << active_slot.page : '0;

  // the reference counters against the scheduler's own
  logic bookkeeping_ok;
  logic active_unwritten;
  logic pending_unread;
  logic responses_active;

  // every read port of the weight store, reduced to one term each
  always_comb begin
    active_unwritten = 1'b1;
    pending_unread   = 1'b1;
    responses_active = 1'b1;
    for (int port = 0; port < WsReaders; port++) begin
      active_unwritten &= !bank_write[port][ref_bank];
      pending_unread &= !bank_enable[port][!ref_bank] || bank_write[port][!ref_bank];
      responses_active &= !response_valid[port] || response_bank[port] == ref_bank;
    end
  end

  assign bookkeeping_ok = ref_bank == active_bank && ever_active == active_slot.valid &&
      backlog == 2'(pending_slot.valid) + u_bench.queue_count && retired == u_bench.retired &&
      u_bench.next_tag == swap_count + TagW'(backlog);

`ifdef FORMAL
  assign activity = '0;
`else
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      activity <= '0;
    end else begin
      activity.commits <= activity.commits + 16'(commit_ok && activity.commits != '1);
      activity.swaps <= activity.swaps + 16'(swap && activity.swaps != '1);
      activity.retires <= activity.retires + 16'(retire && activity.retires != '1);
      activity.reads   <= activity.reads + 16'(|(rsp_valid & {rsp[1].last, rsp[0].last}) && activity.reads != '1);
    end
  end
`endif

  // properties

`ifdef FORMAL
  ilm_formal_handover_bookkeeping :
  assert property (@(posedge clk) !rst_n || bookkeeping_ok);
  ilm_formal_handover_no_active_write :
  assert property (@(posedge clk) !rst_n || active_unwritten);
  ilm_formal_handover_no_pending_read :
  assert property (@(posedge clk) !rst_n || pending_unread);
  ilm_formal_handover_response_bank :
  assert property (@(posedge clk) !rst_n || responses_active);
  ilm_formal_handover_swap_rule :
  assert property (@(posedge clk) !rst_n || swap == swap_due);
  ilm_formal_handover_page_roles :
  assert property (@(posedge clk) !rst_n ||
      (pending_slot.valid == (backlog != '0) && active_slot.valid == ever_active));
  ilm_formal_handover_commit_order :
  assert property (@(posedge clk) !rst_n || !swap || pending_slot.tag == swap_count);
  ilm_formal_handover_page_freed :
  assert property (@(posedge clk) !rst_n || page_clear == clear_due);
`else
  ilm_formal_handover_bookkeeping :
  assert property (@(posedge clk) disable iff (!rst_n) bookkeeping_ok);
  ilm_formal_handover_no_active_write :
  assert property (@(posedge clk) disable iff (!rst_n) active_unwritten);
  ilm_formal_handover_no_pending_read :
  assert property (@(posedge clk) disable iff (!rst_n) pending_unread);
  ilm_formal_handover_response_bank :
  assert property (@(posedge clk) disable iff (!rst_n) responses_active);
  ilm_formal_handover_swap_rule :
  assert property (@(posedge clk) disable iff (!rst_n) swap == swap_due);
  ilm_formal_handover_page_roles :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending_slot.valid == (backlog != '0) && active_slot.valid == ever_active);
  ilm_formal_handover_commit_order :
  assert property (@(posedge clk) disable iff (!rst_n) swap |-> pending_slot.tag == swap_count);
  ilm_formal_handover_page_freed :
  assert property (@(posedge clk) disable iff (!rst_n) page_clear == clear_due);
`endif

endmodule
