module ilm_qr_route
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter type QrWordT,
    localparam int unsigned Lanes = Cfg.qr_lanes,
    localparam int unsigned LaneW = qr_lane_w(Cfg)
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic   [Lanes-1:0] lane_valid,
    output logic   [Lanes-1:0] lane_ready,
    input  QrWordT [Lanes-1:0] lane_word,

    output logic   ul_valid,
    input  logic   ul_ready,
    output QrWordT ul_word,

    output logic   dl_valid,
    input  logic   dl_ready,
    output QrWordT dl_word
);

  logic [LaneW-1:0] turn;
  logic [LaneW-1:0] next_turn;
  logic job_dir;
  QrWordT head;
  logic head_valid;
  logic head_dir;
  logic take;
  logic ul_push;
  logic dl_push;
  logic ul_push_ready;
  logic dl_push_ready;

  assign head = lane_word[turn];
  assign head_valid = lane_valid[turn];
  assign head_dir = (head.kind == ILM_QRW_HEADER) ? head.header.job.dir : job_dir;

  assign ul_push = head_valid && (head_dir == ILM_DIR_UL) && ul_push_ready;
  assign dl_push = head_valid && (head_dir == ILM_DIR_DL) && dl_push_ready;
  assign take = ul_push || dl_push;

  // ready only with a word on offer, as the head's direction comes from a fifo entry without reset
  always_comb begin
    lane_ready = '0;
    lane_ready[turn] = take;
  end

  // lanes take jobs in turn from reset, so results leave in the same turn
  if (Lanes == 1) begin : g_single
    assign next_turn = '0;
  end else if ((Lanes & (Lanes - 1)) == 0) begin : g_wrap
    assign next_turn = turn + 1'b1;
  end else begin : g_count
    assign next_turn = (turn == LaneW'(Lanes - 1)) ? '0 : turn + 1'b1;
  end

  // a job's words follow its header, then the turn passes to the next lane
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn <= '0;
      job_dir <= ILM_DIR_UL;
    end else if (take) begin
      if (head.kind == ILM_QRW_HEADER) job_dir <= head.header.job.dir;
      if (head.last) turn <= next_turn;
    end
  end

  ilm_skid #(
      .T(QrWordT)
  ) u_ul (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ul_push),
      .in_ready (ul_push_ready),
      .in_data  (head),
      .out_valid(ul_valid),
      .out_ready(ul_ready),
      .out_data (ul_word)
  );

  ilm_skid #(
      .T(QrWordT)
  ) u_dl (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dl_push),
      .in_ready (dl_push_ready),
      .in_data  (head),
      .out_valid(dl_valid),
      .out_ready(dl_ready),
      .out_data (dl_word)
  );

`ifndef SYNTHESIS
  // sequence of released headers: consecutive within a slot, from zero in a new one
  logic seen_header;
  logic [TagW-1:0] last_tag;
  logic [SeqW-1:0] last_seq;
  logic in_job;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_header <= 1'b0;
      last_tag <= '0;
      last_seq <= '0;
      in_job <= 1'b0;
    end else if (take) begin
      if (head.kind == ILM_QRW_HEADER) begin
        seen_header <= 1'b1;
        last_tag <= head.header.job.tag;
        last_seq <= head.header.job.seq;
      end
      in_job <= !head.last;
    end
  end

  ilm_qr_route_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && head.kind == ILM_QRW_HEADER && seen_header |->
      ((head.header.job.tag == last_tag) ? (head.header.job.seq == last_seq + 1'b1)
                                         : (head.header.job.seq == '0)));
  ilm_qr_route_header_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> (head.kind == ILM_QRW_HEADER) == !in_job);
  ilm_qr_route_one_output :
  assert property (@(posedge clk) disable iff (!rst_n) !(ul_push && dl_push));
  ilm_qr_route_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|(lane_valid & lane_ready)) == take && $onehot0(
      lane_ready
  ));
  ilm_qr_route_lane_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid && !take |=> head_valid && $stable(
      head
  ));
  ilm_qr_route_ul_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ul_valid && !ul_ready |=> ul_valid && $stable(
      ul_word
  ));
  ilm_qr_route_dl_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dl_valid && !dl_ready |=> dl_valid && $stable(
      dl_word
  ));
  ilm_qr_route_ul_dir :
  assert property (@(posedge clk) disable iff (!rst_n)
      ul_valid && ul_word.kind == ILM_QRW_HEADER |-> ul_word.header.job.dir == ILM_DIR_UL);
  ilm_qr_route_full_turn :
  cover property (@(posedge clk) disable iff (!rst_n)
      take && head.last && turn == LaneW'(Lanes - 1));
  ilm_qr_route_dl_dir :
  assert property (@(posedge clk) disable iff (!rst_n)
      dl_valid && dl_word.kind == ILM_QRW_HEADER |-> dl_word.header.job.dir == ILM_DIR_DL);
`endif

endmodule
