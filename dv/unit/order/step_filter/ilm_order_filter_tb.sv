module ilm_order_filter_tb
  import ilm_pkg::*;
  import ilm_order_bench_pkg::*;
#(
    parameter ilm_cfg_t Cfg = BenchCfg,
    localparam int unsigned QWordW = order_q_word_w(Cfg),
    localparam int unsigned XiWordW = order_xi_word_w(Cfg),
    localparam int unsigned StageAddrW = $clog2(OrderStageSlots * Cfg.layers),
    localparam int unsigned QAddrW = $clog2(OrderQSlots * Cfg.ports),
    localparam int unsigned JunkW = 1024,
    localparam int unsigned Lanes = Cfg.order_filter_lanes,
    localparam int unsigned Cols = (Lanes < Cfg.layers) ? Lanes : Cfg.layers,
    localparam int unsigned Rows = Lanes / Cols,
    localparam int unsigned Group = (Lanes < ws_entries(Cfg)) ? Lanes : ws_entries(Cfg),
    localparam int unsigned PhiWords = 2 * ((Cfg.layers + Rows - 1) / Rows) * (Cfg.ports / Group),
    localparam int unsigned EtaWords = 2 * Cfg.layers * ((Cfg.layers + Group - 1) / Group),
    localparam int unsigned ValueWordW = Group * 2 * 33
) (
    input logic clk,
    input logic rst_n,

    input  logic                                in_valid,
    output logic                                in_ready,
    input  logic [                    SeqW-1:0] tok_seq,
    input  logic [                  GroupW-1:0] tok_group,
    input  logic [               LayerCntW-1:0] tok_layers,
    input  logic [                         1:0] tok_mode,
    input  logic [                         3:0] tok_list_size,
    input  logic [         BenchLayers*UeW-1:0] tok_layer_ue,
    input  logic [           BenchLayers*4-1:0] tok_layer_code,
    input  logic [      BenchLayers*LayerW-1:0] tok_perm,
    input  logic                                tok_singular,
    input  logic [      BenchLayers*LayerW-1:0] tok_pivot,
    input  logic [             BenchLayers-1:0] tok_row_live,
    input  logic [      BenchLayers*LayerW-1:0] tok_row_layer,
    input  logic [  BenchLayers*OrderGainW-1:0] tok_row_gain,
    input  logic [BenchLayers*OrderRowExpW-1:0] tok_row_exp,
    input  logic [ BenchLayers*WeightMantW-1:0] tok_w_mant,
    input  logic [BenchLayers*WeightShiftW-1:0] tok_w_shift,
    input  logic [ BenchLayers*WeightMantW-1:0] tok_v_mant,
    input  logic [BenchLayers*WeightShiftW-1:0] tok_v_shift,
    input  logic [  BenchLayers*OrderGainW-1:0] tok_fb_gain,
    input  logic [        BenchLayers*ExpW-1:0] tok_fb_exp,
    input  logic [                   JunkW-1:0] tok_junk,

    input logic                  stage_we,
    input logic [StageAddrW-1:0] stage_waddr,
    input logic [    QWordW-1:0] stage_wdata,
    input logic                  xi_we,
    input logic [StageAddrW-1:0] xi_waddr,
    input logic [   XiWordW-1:0] xi_wdata,
    input logic                  q_we,
    input logic [    QAddrW-1:0] q_waddr,
    input logic [    QWordW-1:0] q_wdata,

    output logic              ws_valid,
    input  logic              ws_ready,
    output logic [  SeqW-1:0] ws_seq,
    output logic [GroupW-1:0] ws_group,
    output logic [       6:0] ws_word,
    output logic [ WordW-1:0] ws_data,
    output logic              ws_last,

    output logic [WeightIncW-1:0] sat_inc,
    output logic                  out_start,

    output logic [            Rows-1:0] phi_we,
    output logic [$clog2(PhiWords)-1:0] phi_waddr,
    output logic [ Rows*ValueWordW-1:0] phi_wdata,
    output logic                        eta_we,
    output logic [$clog2(EtaWords)-1:0] eta_waddr,
    output logic [      ValueWordW-1:0] eta_wdata
);

  // fields the filter does not read carry noise
  ilm_order_token_t token;

  always_comb begin
    token = ilm_order_token_t'(tok_junk);
    token.job.seq = tok_seq;
    token.job.group = tok_group;
    token.job.layers = tok_layers;
    token.job.mode = tok_mode;
    token.job.list_size = tok_list_size;
    token.job.layer_ue = tok_layer_ue;
    token.job.layer_code = tok_layer_code;
    token.perm = tok_perm;
    token.singular = tok_singular;
    token.pivot = tok_pivot;
    token.row_live = tok_row_live;
    token.row_layer = tok_row_layer;
    token.row_gain = tok_row_gain;
    token.row_exp = tok_row_exp;
    token.w_mant = tok_w_mant;
    token.w_shift = tok_w_shift;
    token.v_mant = tok_v_mant;
    token.v_shift = tok_v_shift;
    token.fb_gain = tok_fb_gain;
    token.fb_exp = tok_fb_exp;
  end

  logic                  stage_re;
  logic [StageAddrW-1:0] stage_raddr;
  logic [    QWordW-1:0] stage_rdata;
  logic                  xi_re;
  logic [StageAddrW-1:0] xi_raddr;
  logic [   XiWordW-1:0] xi_rdata;
  logic                  q_re;
  logic [    QAddrW-1:0] q_raddr;
  logic [    QWordW-1:0] q_rdata;

  ilm_ram_1r1w #(
      .Words(OrderStageSlots * Cfg.layers),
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
      .Words(OrderStageSlots * Cfg.layers),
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

  ilm_ram_1r1w #(
      .Words(OrderQSlots * Cfg.ports),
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

  ilm_ws_write_t write;

  ilm_order_filter #(
      .Cfg        (Cfg),
      .OrderTokenT(ilm_order_token_t),
      .WsWriteT   (ilm_ws_write_t),
      .GroupRecT  (ilm_group_rec_t)
  ) u_filter (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (in_valid),
      .in_ready      (in_ready),
      .in_token      (token),
      .stage_re      (stage_re),
      .stage_raddr   (stage_raddr),
      .stage_rdata   (stage_rdata),
      .xi_re         (xi_re),
      .xi_raddr      (xi_raddr),
      .xi_rdata      (xi_rdata),
      .q_re          (q_re),
      .q_raddr       (q_raddr),
      .q_rdata       (q_rdata),
      .ws_write_valid(ws_valid),
      .ws_write_ready(ws_ready),
      .ws_write      (write),
      .sat_inc       (sat_inc)
  );

  assign ws_seq = write.seq;
  assign ws_group = write.group;
  assign ws_word = write.word;
  assign ws_data = write.data;
  assign ws_last = write.last;

  // a job's saturations are counted between its own hand-over to the output and the next one
  assign out_start = u_filter.hand_over;

  // phi and eta as the compute writes them, checked against the reference values
  assign phi_we = u_filter.phi_we;
  assign phi_waddr = u_filter.phi_waddr;
  assign phi_wdata = u_filter.phi_wdata;
  assign eta_we = u_filter.eta_we;
  assign eta_waddr = u_filter.eta_waddr;
  assign eta_wdata = u_filter.eta_wdata;

endmodule
