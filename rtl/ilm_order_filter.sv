module ilm_order_filter
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter type OrderTokenT,
    parameter type WsWriteT,
    parameter type GroupRecT,
    localparam int unsigned Layers = Cfg.layers,
    localparam int unsigned WeightIncW = weight_inc_w(Cfg),
    localparam int unsigned Ports = Cfg.ports,
    localparam int unsigned QWordW = order_q_word_w(Cfg),
    localparam int unsigned XiWordW = order_xi_word_w(Cfg),
    localparam int unsigned StageAddrW = $clog2(OrderStageSlots * Layers),
    localparam int unsigned QAddrW = $clog2(OrderQSlots * Ports)
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic       in_valid,
    output logic       in_ready,
    input  OrderTokenT in_token,

    output logic                  stage_re,
    output logic [StageAddrW-1:0] stage_raddr,
    input  logic [    QWordW-1:0] stage_rdata,
    output logic                  xi_re,
    output logic [StageAddrW-1:0] xi_raddr,
    input  logic [   XiWordW-1:0] xi_rdata,
    output logic                  q_re,
    output logic [    QAddrW-1:0] q_raddr,
    input  logic [    QWordW-1:0] q_rdata,

    output logic    ws_write_valid,
    input  logic    ws_write_ready,
    output WsWriteT ws_write,

    output logic [WeightIncW-1:0] sat_inc
);

  localparam int unsigned Lanes = Cfg.order_filter_lanes;
  localparam int unsigned Cols = (Lanes < Layers) ? Lanes : Layers;
  localparam int unsigned Rows = Lanes / Cols;
  localparam int unsigned Passes = (Layers + Rows - 1) / Rows;
  localparam int unsigned Group = (Lanes < ws_entries(Cfg)) ? Lanes : ws_entries(Cfg);
  localparam int unsigned PhiSlotWords = Passes * (Ports / Group);
  localparam int unsigned PhiAddrW = $clog2(2 * PhiSlotWords);
  localparam int unsigned Terms = Layers - 1;
  localparam int unsigned EtaSlotWords = Group * (Terms / Group) * (Terms / Group + 1) / 2
      + (Terms / Group + 1) * (Terms % Group);
  localparam int unsigned EtaAddrW = $clog2(2 * EtaSlotWords);
  localparam int unsigned ValueW = 33;
  localparam int unsigned ValueWordW = Group * 2 * ValueW;
  localparam int unsigned BorrowPW = ValueW + OrderGainW + 1 - 24;
  localparam int unsigned TopW = 12;
  localparam int unsigned StageWords = OrderStageSlots * Layers;
  localparam int unsigned QWords = OrderQSlots * Ports;
  localparam bit Shared = Cols < Layers;
  localparam int unsigned SharedAddrW = $clog2(2 * PhiSlotWords + 2 * EtaSlotWords);

  // The compute of a job overlaps the word output of the job before it, so phi and eta keep two
  // job slots. A job leaves the compute when the output has taken the job before.

  logic       busy;
  logic       starting;
  logic       phi_done;
  logic       eta_done;
  logic       phi_finished;
  logic       eta_finished;
  logic       out_busy;
  logic       hand_over;
  OrderTokenT job;

  assign in_ready  = !busy;
  assign hand_over = busy && phi_finished && eta_finished && !out_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      starting <= 1'b0;
      phi_finished <= 1'b0;
      eta_finished <= 1'b0;
    end else begin
      starting <= in_valid && in_ready;
      if (in_valid && in_ready) begin
        busy <= 1'b1;
        phi_finished <= 1'b0;
        eta_finished <= 1'b0;
      end else begin
        if (phi_done) begin
          phi_finished <= 1'b1;
        end
        if (eta_done) begin
          eta_finished <= 1'b1;
        end
        if (hand_over) begin
          busy <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      job <= in_token;
    end
  end

  // read slots of the shared RAMs and the job slot of phi and eta

  logic [StageAddrW-1:0] stage_base;
  logic [    QAddrW-1:0] q_base;
  logic                  slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_base <= '0;
      q_base <= '0;
      slot <= 1'b0;
    end else if (hand_over) begin
      stage_base <= (32'(stage_base) + Layers == StageWords) ? '0
          : stage_base + StageAddrW'(Layers);
      q_base <= (32'(q_base) + Ports == QWords) ? '0 : q_base + QAddrW'(Ports);
      slot <= !slot;
    end
  end

  // filter rows against the Q1 rows

  logic        [      Rows-1:0]                 phi_we;
  logic        [  PhiAddrW-1:0]                 phi_waddr;
  logic        [      Rows-1:0][ValueWordW-1:0] phi_wdata;
  logic        [      Rows-1:0]                 phi_re;
  logic        [  PhiAddrW-1:0]                 phi_raddr;
  logic        [      Rows-1:0][ValueWordW-1:0] phi_rdata;
  logic                                         f_any;
  logic signed [      TopW-1:0]                 f_top;
  logic                                         lend_free;
  logic                                         borrow;
  logic signed [    ValueW-1:0]                 borrow_a;
  logic        [OrderGainW-1:0]                 borrow_b;
  logic signed [  BorrowPW-1:0]                 borrow_p;

  ilm_order_filter_phi #(
      .Cfg(Cfg)
  ) u_phi (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (starting),
      .layers     (job.job.layers),
      .row_live   (job.row_live),
      .row_gain   (job.row_gain),
      .row_exp    (job.row_exp),
      .stage_base (stage_base),
      .q_base     (q_base),
      .slot       (slot),
      .stage_re   (stage_re),
      .stage_raddr(stage_raddr),
      .stage_rdata(stage_rdata),
      .q_re       (q_re),
      .q_raddr    (q_raddr),
      .q_rdata    (q_rdata),
      .phi_we     (phi_we),
      .phi_waddr  (phi_waddr),
      .phi_wdata  (phi_wdata),
      .top_any    (f_any),
      .top_exp    (f_top),
      .done       (phi_done),
      .lend_free  (lend_free),
      .borrow     (borrow),
      .borrow_a   (borrow_a),
      .borrow_b   (borrow_b),
      .borrow_p   (borrow_p)
  );

  for (genvar bank = 1; bank < Rows; bank++) begin : g_phi_bank
    ilm_ram_1r1w #(
        .Words(2 * PhiSlotWords),
        .Width(ValueWordW)
    ) u_phi_ram (
        .clk  (clk),
        .we   (phi_we[bank]),
        .waddr(phi_waddr),
        .wdata(phi_wdata[bank]),
        .re   (phi_re[bank]),
        .raddr(phi_raddr),
        .rdata(phi_rdata[bank])
    );
  end

  // feedback terms of the detection modes

  logic        [    Layers-1:0][3:0] stage_code;
  logic                              detect;
  logic                              eta_we;
  logic        [  EtaAddrW-1:0]      eta_waddr;
  logic        [ValueWordW-1:0]      eta_wdata;
  logic                              eta_re;
  logic        [  EtaAddrW-1:0]      eta_raddr;
  logic        [ValueWordW-1:0]      eta_rdata;
  logic                              fb_any;
  logic signed [      TopW-1:0]      fb_top;

  assign detect = job.job.mode == ILM_MODE_DF || job.job.mode == ILM_MODE_CHASE;

  // the feedback terms read the codes from the third cycle of their program on
  always_ff @(posedge clk) begin
    for (int stage = 0; stage < Layers; stage++) begin
      stage_code[stage] <= job.job.layer_code[job.row_layer[stage]];
    end
  end

  ilm_order_filter_eta #(
      .Cfg(Cfg)
  ) u_eta (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (starting),
      .layers   (job.job.layers),
      .detect   (detect),
      .live     (job.row_live),
      .pivot    (job.pivot),
      .code     (stage_code),
      .fb_gain  (job.fb_gain),
      .fb_exp   (job.fb_exp),
      .xi_base  (stage_base),
      .slot     (slot),
      .xi_re    (xi_re),
      .xi_raddr (xi_raddr),
      .xi_rdata (xi_rdata),
      .eta_we   (eta_we),
      .eta_waddr(eta_waddr),
      .eta_wdata(eta_wdata),
      .top_any  (fb_any),
      .top_exp  (fb_top),
      .done     (eta_done),
      .lend_free(lend_free),
      .borrow_p (borrow_p),
      .borrow   (borrow),
      .borrow_a (borrow_a),
      .borrow_b (borrow_b)
  );

  // With one gain multiplier the eta words sit above the phi words of bank 0, because eta then
  // never writes in a cycle in which phi does, and the output reads one kind of word a cycle.
  if (Shared) begin : g_shared_ram
    logic                   value_we;
    logic [SharedAddrW-1:0] value_waddr;
    logic [ ValueWordW-1:0] value_wdata;
    logic                   value_re;
    logic [SharedAddrW-1:0] value_raddr;
    logic [ ValueWordW-1:0] value_rdata;

    assign value_we = phi_we[0] || eta_we;
    assign value_waddr = eta_we ? SharedAddrW'(2 * PhiSlotWords) + SharedAddrW'(eta_waddr)
        : SharedAddrW'(phi_waddr);
    assign value_wdata = eta_we ? eta_wdata : phi_wdata[0];
    assign value_re = phi_re[0] || eta_re;
    assign value_raddr = eta_re ? SharedAddrW'(2 * PhiSlotWords) + SharedAddrW'(eta_raddr)
        : SharedAddrW'(phi_raddr);
    assign phi_rdata[0] = value_rdata;
    assign eta_rdata = value_rdata;

    ilm_ram_1r1w #(
        .Words(2 * PhiSlotWords + 2 * EtaSlotWords),
        .Width(ValueWordW)
    ) u_value_ram (
        .clk  (clk),
        .we   (value_we),
        .waddr(value_waddr),
        .wdata(value_wdata),
        .re   (value_re),
        .raddr(value_raddr),
        .rdata(value_rdata)
    );
  end else begin : g_own_rams
    ilm_ram_1r1w #(
        .Words(2 * PhiSlotWords),
        .Width(ValueWordW)
    ) u_phi_ram (
        .clk  (clk),
        .we   (phi_we[0]),
        .waddr(phi_waddr),
        .wdata(phi_wdata[0]),
        .re   (phi_re[0]),
        .raddr(phi_raddr),
        .rdata(phi_rdata[0])
    );

    ilm_ram_1r1w #(
        .Words(2 * EtaSlotWords),
        .Width(ValueWordW)
    ) u_eta_ram (
        .clk  (clk),
        .we   (eta_we),
        .waddr(eta_waddr),
        .wdata(eta_wdata),
        .re   (eta_re),
        .raddr(eta_raddr),
        .rdata(eta_rdata)
    );
  end

  // shifts, coefficients, records and the weight-store words

  ilm_order_filter_out #(
      .Cfg        (Cfg),
      .OrderTokenT(OrderTokenT),
      .WsWriteT   (WsWriteT),
      .GroupRecT  (GroupRecT)
  ) u_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (hand_over),
      .token         (job),
      .filter_any    (f_any),
      .filter_top    (f_top),
      .fb_any        (fb_any),
      .fb_top        (fb_top),
      .slot          (slot),
      .busy          (out_busy),
      .phi_re        (phi_re),
      .phi_raddr     (phi_raddr),
      .phi_rdata     (phi_rdata),
      .eta_re        (eta_re),
      .eta_raddr     (eta_raddr),
      .eta_rdata     (eta_rdata),
      .ws_write_valid(ws_write_valid),
      .ws_write_ready(ws_write_ready),
      .ws_write      (ws_write),
      .sat_inc       (sat_inc)
  );

  // assertions

`ifndef SYNTHESIS
  ilm_order_filter_accept_idle :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_ready |-> !busy);

  ilm_order_filter_done_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(phi_done && phi_finished) && !(eta_done && eta_finished));

  if (Shared) begin : g_check_shared
    ilm_order_filter_value_write_apart :
    assert property (@(posedge clk) disable iff (!rst_n) !(phi_we[0] && eta_we));

    ilm_order_filter_value_read_apart :
    assert property (@(posedge clk) disable iff (!rst_n) !(phi_re[0] && eta_re));
  end

  ilm_order_filter_hand_over_done :
  assert property (@(posedge clk) disable iff (!rst_n) hand_over |-> !phi_done && !eta_done);

  ilm_order_filter_write_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ws_write_valid && !ws_write_ready |=> ws_write_valid && $stable(
      ws_write
  ));
`endif

endmodule
