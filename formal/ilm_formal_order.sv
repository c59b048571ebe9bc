`include "ilm_typedef.svh"

module ilm_formal_order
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

  // jobs finished at the write port and jobs retired, per pending slot

  // a job retires at most this many cycles after its last word is accepted
  localparam int unsigned RetireLatency = 2;

  logic                     last_accepted;
  logic [RetireLatency-1:0] recent_last;
  logic [           SeqW:0] finished;
  logic [           SeqW:0] retired;
  logic [           SeqW:0] in_flight;
  logic [           SeqW:0] recent_count;

  assign last_accepted = write_valid && write_ready && write.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_last <= '0;
      finished <= '0;
      retired <= '0;
    end else begin
      recent_last <= {recent_last[RetireLatency-2:0], last_accepted};
      if (swap) begin
        finished <= '0;
        retired  <= '0;
      end else begin
        finished <= finished + (SeqW + 1)'(last_accepted);
        retired  <= retired + (SeqW + 1)'(retire);
      end
    end
  end

  assign in_flight = finished - retired;

  always_comb begin
    recent_count = '0;
    for (int i = 0; i < RetireLatency; i++) begin
      recent_count = recent_count + (SeqW + 1)'(recent_last[i]);
    end
  end

  // the reference counters against the scheduler's own
  logic bookkeeping_ok;

  assign bookkeeping_ok = retired == u_bench.retired && finished == u_bench.emitted &&
      recent_last == {retire, u_bench.stage_last};

`ifdef FORMAL
  assign activity = '0;
`else
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      activity <= '0;
    end else begin
      activity.commits <= activity.commits +
          16'(events.commit_done && events.commit_status == ILM_COMMIT_OK && activity.commits != '1);
      activity.swaps <= activity.swaps + 16'(swap && activity.swaps != '1);
      activity.retires <= activity.retires + 16'(retire && activity.retires != '1);
      activity.reads <= activity.reads + 16'(|(rsp_valid & {rsp[1].last, rsp[0].last}) && activity.reads != '1);
    end
  end
`endif

  // properties

`ifdef FORMAL
  ilm_formal_order_bookkeeping :
  assert property (@(posedge clk) !rst_n || bookkeeping_ok);
  ilm_formal_order_sequence :
  assert property (@(posedge clk) !rst_n || !retire ||
      (retire_seq == retired[SeqW-1:0] && retired < pending_slot.job_count));
  ilm_formal_order_complete :
  assert property (@(posedge clk) !rst_n || (retired <= finished && in_flight <= recent_count));
  ilm_formal_order_before_swap :
  assert property (@(posedge clk) !rst_n || !swap ||
      (retired == pending_slot.job_count && finished == retired));
`else
  ilm_formal_order_bookkeeping :
  assert property (@(posedge clk) disable iff (!rst_n) bookkeeping_ok);
  ilm_formal_order_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire |-> retire_seq == retired[SeqW-1:0] && retired < pending_slot.job_count);
  ilm_formal_order_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      retired <= finished && in_flight <= recent_count);
  ilm_formal_order_before_swap :
  assert property (@(posedge clk) disable iff (!rst_n)
      swap |-> retired == pending_slot.job_count && finished == retired);
`endif

endmodule
