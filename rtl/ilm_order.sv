module ilm_order
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter type QrWordT,
    parameter type WsWriteT,
    parameter type OrderTokenT,
    parameter type GroupRecT,
    localparam int unsigned WeightIncW = weight_inc_w(Cfg)
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic   qr_valid,
    output logic   qr_ready,
    input  QrWordT qr_word,

    output logic    ws_write_valid,
    input  logic    ws_write_ready,
    output WsWriteT ws_write,

    output logic [WeightIncW-1:0] sat_inc
);

  localparam int unsigned Layers = Cfg.layers;
  localparam int unsigned Ports = Cfg.ports;
  localparam int unsigned QWordW = order_q_word_w(Cfg);
  localparam int unsigned GramWordW = order_gram_word_w(Cfg);
  localparam int unsigned PsiWordW = order_psi_word_w(Cfg);
  localparam int unsigned XiWordW = order_xi_word_w(Cfg);
  localparam int unsigned QWords = OrderQSlots * Ports;
  localparam int unsigned RWords = OrderRSlots * Layers;
  localparam int unsigned RowWords = OrderRowSlots * Layers;
  localparam int unsigned PsiWords = OrderPsiSlots * Layers;
  localparam int unsigned StageWords = OrderStageSlots * Layers;
  localparam int unsigned QAddrW = $clog2(QWords);
  localparam int unsigned RAddrW = $clog2(RWords);
  localparam int unsigned RowAddrW = $clog2(RowWords);
  localparam int unsigned PsiAddrW = $clog2(PsiWords);
  localparam int unsigned StageAddrW = $clog2(StageWords);
  localparam int unsigned RGramWords = 2 * RWords;
  localparam int unsigned RGramAddrW = $clog2(RGramWords);
  localparam int unsigned RGramW = (GramWordW > QWordW) ? GramWordW : QWordW;
  localparam int unsigned RsqrtUsers = 2;
  localparam int unsigned RsqrtSelect = 0;
  localparam int unsigned RsqrtSort = 1;
  localparam int unsigned SatFlags = order_sat_flags(Cfg);

  // tokens between the steps

  logic                        fill_valid;
  logic                        fill_ready;
  OrderTokenT                  fill_token;
  logic                        front_valid;
  logic                        front_ready;
  OrderTokenT                  front_token;
  logic                        select_valid;
  logic                        select_ready;
  OrderTokenT                  select_token;
  logic                        sort_valid;
  logic                        sort_ready;
  OrderTokenT                  sort_token;

  // shared row RAMs, one writing step and one reading step each

  logic                        q_we;
  logic       [    QAddrW-1:0] q_waddr;
  logic       [    QWordW-1:0] q_wdata;
  logic                        q_re;
  logic       [    QAddrW-1:0] q_raddr;
  logic       [    QWordW-1:0] q_rdata;

  logic                        r_we;
  logic       [    RAddrW-1:0] r_waddr;
  logic       [    QWordW-1:0] r_wdata;
  logic                        r_re;
  logic       [    RAddrW-1:0] r_raddr;
  logic       [    QWordW-1:0] r_rdata;

  logic                        gram_we;
  logic       [    RAddrW-1:0] gram_waddr;
  logic       [ GramWordW-1:0] gram_wdata;
  logic                        gram_re;
  logic       [    RAddrW-1:0] gram_raddr;
  logic       [ GramWordW-1:0] gram_rdata;

  logic                        row_we;
  logic       [  RowAddrW-1:0] row_waddr;
  logic       [    QWordW-1:0] row_wdata;
  logic                        row_re;
  logic       [  RowAddrW-1:0] row_raddr;
  logic       [    QWordW-1:0] row_rdata;

  logic                        psi_we;
  logic       [  PsiAddrW-1:0] psi_waddr;
  logic       [  PsiWordW-1:0] psi_wdata;
  logic                        psi_re;
  logic       [  PsiAddrW-1:0] psi_raddr;
  logic       [  PsiWordW-1:0] psi_rdata;

  logic                        stage_we;
  logic       [StageAddrW-1:0] stage_waddr;
  logic       [    QWordW-1:0] stage_wdata;
  logic                        stage_re;
  logic       [StageAddrW-1:0] stage_raddr;
  logic       [    QWordW-1:0] stage_rdata;

  logic                        xi_we;
  logic       [StageAddrW-1:0] xi_waddr;
  logic       [   XiWordW-1:0] xi_wdata;
  logic                        xi_re;
  logic       [StageAddrW-1:0] xi_raddr;
  logic       [   XiWordW-1:0] xi_rdata;

  ilm_ram_1r1w #(
      .Words(QWords),
      .Width(QWordW)
  ) u_q_ram (
      .clk  (clk),
      .we   (q_we),
      .waddr(q_waddr),
      .wdata(q_wdata),
      .re   (q_re),
      .raddr(q_raddr),
      .rdata(q_rdata)
  );

  // The r and gram rings share one wrapper, with the gram rows above the R rows. The fill writes
  // them in different states and the front reads them in different phases of its program, and
  // each reader takes the word in the cycle after its read.

  logic                  r_gram_we;
  logic [RGramAddrW-1:0] r_gram_waddr;
  logic [    RGramW-1:0] r_gram_wdata;
  logic                  r_gram_re;
  logic [RGramAddrW-1:0] r_gram_raddr;
  logic [    RGramW-1:0] r_gram_rdata;

  assign r_gram_we = r_we || gram_we;
  assign r_gram_waddr = gram_we ? RGramAddrW'(RWords) + RGramAddrW'(gram_waddr)
      : RGramAddrW'(r_waddr);
  assign r_gram_wdata = gram_we ? RGramW'(gram_wdata) : RGramW'(r_wdata);
  assign r_gram_re = r_re || gram_re;
  assign r_gram_raddr = gram_re ? RGramAddrW'(RWords) + RGramAddrW'(gram_raddr)
      : RGramAddrW'(r_raddr);
  assign r_rdata = QWordW'(r_gram_rdata);
  assign gram_rdata = GramWordW'(r_gram_rdata);

  ilm_ram_1r1w #(
      .Words(RGramWords),
      .Width(RGramW)
  ) u_r_gram_ram (
      .clk  (clk),
      .we   (r_gram_we),
      .waddr(r_gram_waddr),
      .wdata(r_gram_wdata),
      .re   (r_gram_re),
      .raddr(r_gram_raddr),
      .rdata(r_gram_rdata)
  );

  ilm_ram_1r1w #(
      .Words(RowWords),
      .Width(QWordW)
  ) u_row_ram (
      .clk  (clk),
      .we   (row_we),
      .waddr(row_waddr),
      .wdata(row_wdata),
      .re   (row_re),
      .raddr(row_raddr),
      .rdata(row_rdata)
  );

  ilm_ram_1r1w #(
      .Words(PsiWords),
      .Width(PsiWordW)
  ) u_psi_ram (
      .clk  (clk),
      .we   (psi_we),
      .waddr(psi_waddr),
      .wdata(psi_wdata),
      .re   (psi_re),
      .raddr(psi_raddr),
      .rdata(psi_rdata)
  );

  ilm_ram_1r1w #(
      .Words(StageWords),
      .Width(QWordW)
  ) u_stage_ram (
      .clk  (clk),
      .we   (stage_we),
      .waddr(stage_waddr),
      .wdata(stage_wdata),
      .re   (stage_re),
      .raddr(stage_raddr),
      .rdata(stage_rdata)
  );

  ilm_ram_1r1w #(
      .Words(StageWords),
      .Width(XiWordW)
  ) u_xi_ram (
      .clk  (clk),
      .we   (xi_we),
      .waddr(xi_waddr),
      .wdata(xi_wdata),
      .re   (xi_re),
      .raddr(xi_raddr),
      .rdata(xi_rdata)
  );

  // reciprocal square roots of the selection and the post-sort, one shared unit or one each

  logic           [RsqrtUsers-1:0] rsqrt_req_valid;
  logic           [RsqrtUsers-1:0] rsqrt_req_ready;
  ilm_rsqrt_req_t [RsqrtUsers-1:0] rsqrt_req;
  logic           [RsqrtUsers-1:0] rsqrt_rsp_valid;
  ilm_rsqrt_rsp_t [RsqrtUsers-1:0] rsqrt_rsp;

  if (Cfg.order_rsqrt_units > 1) begin : g_rsqrt_each
    for (genvar user = 0; user < RsqrtUsers; user++) begin : g_user
      ilm_rsqrt #(
          .Requesters(1)
      ) u_rsqrt (
          .clk      (clk),
          .rst_n    (rst_n),
          .req_valid(rsqrt_req_valid[user]),
          .req_ready(rsqrt_req_ready[user]),
          .req      (rsqrt_req[user]),
          .rsp_valid(rsqrt_rsp_valid[user]),
          .rsp      (rsqrt_rsp[user])
      );
    end
  end else begin : g_rsqrt_shared
    ilm_rsqrt_rsp_t shared_rsp;

    ilm_rsqrt #(
        .Requesters(RsqrtUsers)
    ) u_rsqrt (
        .clk      (clk),
        .rst_n    (rst_n),
        .req_valid(rsqrt_req_valid),
        .req_ready(rsqrt_req_ready),
        .req      (rsqrt_req),
        .rsp_valid(rsqrt_rsp_valid),
        .rsp      (shared_rsp)
    );

    assign rsqrt_rsp = {RsqrtUsers{shared_rsp}};
  end

  // steps

  logic [WeightIncW-1:0] front_sat_inc;
  logic [WeightIncW-1:0] select_sat_inc;
  logic [WeightIncW-1:0] sort_sat_inc;
  logic [WeightIncW-1:0] filter_sat_inc;

  ilm_order_fill #(
      .Cfg        (Cfg),
      .QrWordT    (QrWordT),
      .OrderTokenT(OrderTokenT)
  ) u_fill (
      .clk       (clk),
      .rst_n     (rst_n),
      .qr_valid  (qr_valid),
      .qr_ready  (qr_ready),
      .qr_word   (qr_word),
      .q_we      (q_we),
      .q_waddr   (q_waddr),
      .q_wdata   (q_wdata),
      .r_we      (r_we),
      .r_waddr   (r_waddr),
      .r_wdata   (r_wdata),
      .gram_we   (gram_we),
      .gram_waddr(gram_waddr),
      .gram_wdata(gram_wdata),
      .out_valid (fill_valid),
      .out_ready (fill_ready),
      .out_token (fill_token)
  );

  ilm_order_front #(
      .Cfg        (Cfg),
      .OrderTokenT(OrderTokenT)
  ) u_front (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (fill_valid),
      .in_ready  (fill_ready),
      .in_token  (fill_token),
      .r_re      (r_re),
      .r_raddr   (r_raddr),
      .r_rdata   (r_rdata),
      .gram_re   (gram_re),
      .gram_raddr(gram_raddr),
      .gram_rdata(gram_rdata),
      .row_we    (row_we),
      .row_waddr (row_waddr),
      .row_wdata (row_wdata),
      .psi_we    (psi_we),
      .psi_waddr (psi_waddr),
      .psi_wdata (psi_wdata),
      .out_valid (front_valid),
      .out_ready (front_ready),
      .out_token (front_token),
      .sat_inc   (front_sat_inc)
  );

  ilm_order_select #(
      .Cfg        (Cfg),
      .OrderTokenT(OrderTokenT)
  ) u_select (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (front_valid),
      .in_ready       (front_ready),
      .in_token       (front_token),
      .psi_re         (psi_re),
      .psi_raddr      (psi_raddr),
      .psi_rdata      (psi_rdata),
      .rsqrt_req_valid(rsqrt_req_valid[RsqrtSelect]),
      .rsqrt_req_ready(rsqrt_req_ready[RsqrtSelect]),
      .rsqrt_req      (rsqrt_req[RsqrtSelect]),
      .rsqrt_rsp_valid(rsqrt_rsp_valid[RsqrtSelect]),
      .rsqrt_rsp      (rsqrt_rsp[RsqrtSelect]),
      .out_valid      (select_valid),
      .out_ready      (select_ready),
      .out_token      (select_token),
      .sat_inc        (select_sat_inc)
  );

  ilm_order_sort #(
      .Cfg        (Cfg),
      .OrderTokenT(OrderTokenT)
  ) u_sort (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (select_valid),
      .in_ready       (select_ready),
      .in_token       (select_token),
      .row_re         (row_re),
      .row_raddr      (row_raddr),
      .row_rdata      (row_rdata),
      .stage_we       (stage_we),
      .stage_waddr    (stage_waddr),
      .stage_wdata    (stage_wdata),
      .xi_we          (xi_we),
      .xi_waddr       (xi_waddr),
      .xi_wdata       (xi_wdata),
      .rsqrt_req_valid(rsqrt_req_valid[RsqrtSort]),
      .rsqrt_req_ready(rsqrt_req_ready[RsqrtSort]),
      .rsqrt_req      (rsqrt_req[RsqrtSort]),
      .rsqrt_rsp_valid(rsqrt_rsp_valid[RsqrtSort]),
      .rsqrt_rsp      (rsqrt_rsp[RsqrtSort]),
      .out_valid      (sort_valid),
      .out_ready      (sort_ready),
      .out_token      (sort_token),
      .sat_inc        (sort_sat_inc)
  );

  ilm_order_filter #(
      .Cfg        (Cfg),
      .OrderTokenT(OrderTokenT),
      .WsWriteT   (WsWriteT),
      .GroupRecT  (GroupRecT)
  ) u_filter (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (sort_valid),
      .in_ready      (sort_ready),
      .in_token      (sort_token),
      .stage_re      (stage_re),
      .stage_raddr   (stage_raddr),
      .stage_rdata   (stage_rdata),
      .xi_re         (xi_re),
      .xi_raddr      (xi_raddr),
      .xi_rdata      (xi_rdata),
      .q_re          (q_re),
      .q_raddr       (q_raddr),
      .q_rdata       (q_rdata),
      .ws_write_valid(ws_write_valid),
      .ws_write_ready(ws_write_ready),
      .ws_write      (ws_write),
      .sat_inc       (filter_sat_inc)
  );

  // saturation count

  logic [WeightIncW-1:0] sat_sum;

  assign sat_sum = front_sat_inc + select_sat_inc + sort_sat_inc + filter_sat_inc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_inc <= '0;
    end else begin
      sat_inc <= sat_sum;
    end
  end

  // assertions

`ifndef SYNTHESIS
  logic [31:0] sat_flags;

  assign sat_flags = 32'(front_sat_inc) + 32'(select_sat_inc) + 32'(sort_sat_inc)
      + 32'(filter_sat_inc);

  ilm_order_sat_bound :
  assert property (@(posedge clk) disable iff (!rst_n) sat_flags <= SatFlags);

  ilm_order_fill_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid && !fill_ready |=> fill_valid && $stable(
      fill_token
  ));

  ilm_order_front_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_valid && !front_ready |=> front_valid && $stable(
      front_token
  ));

  ilm_order_select_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      select_valid && !select_ready |=> select_valid && $stable(
      select_token
  ));

  ilm_order_sort_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      sort_valid && !sort_ready |=> sort_valid && $stable(
      sort_token
  ));

  ilm_order_r_gram_write_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(r_we && gram_we));

  ilm_order_r_gram_read_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(r_re && gram_re));

  ilm_order_ws_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ws_write_valid && !ws_write_ready |=> ws_write_valid && $stable(
      ws_write
  ));

  // jobs leave in the order their headers arrived; the filter holds up to three, one in compute
  // and two whose words are still queued
  localparam int unsigned JobsHeld = OrderSteps + 2;

  logic [SeqW-1:0] taken_seq[JobsHeld+1];
  logic [$clog2(JobsHeld+2)-1:0] taken_count;
  logic take_header;
  logic retire;

  assign take_header = qr_valid && qr_ready && qr_word.kind == ILM_QRW_HEADER;
  assign retire = ws_write_valid && ws_write_ready && ws_write.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_count <= '0;
    end else begin
      taken_count <= taken_count + $bits(taken_count)'(take_header) - $bits(taken_count)'(retire);
    end
  end

  always_ff @(posedge clk) begin
    if (retire) begin
      for (int index = 0; index < JobsHeld; index++) begin
        taken_seq[index] <= taken_seq[index+1];
      end
    end
    if (take_header) begin
      taken_seq[32'(taken_count)-(retire?1 : 0)] <= qr_word.header.job.seq;
    end
  end

  ilm_order_retire_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire |-> taken_count != '0 && ws_write.seq == taken_seq[0]);

  ilm_order_jobs_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(taken_count) <= JobsHeld);
`endif

endmodule
