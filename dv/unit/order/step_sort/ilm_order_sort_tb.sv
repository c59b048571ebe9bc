module ilm_order_sort_tb
  import ilm_pkg::*;
  import ilm_order_bench_pkg::*;
#(
    parameter ilm_cfg_t Cfg = BenchCfg,
    localparam int unsigned Layers = Cfg.layers,
    localparam int unsigned QWordW = order_q_word_w(Cfg),
    localparam int unsigned XiWordW = order_xi_word_w(Cfg),
    localparam int unsigned RowAddrW = $clog2(OrderRowSlots * Layers),
    localparam int unsigned StageAddrW = $clog2(OrderStageSlots * Layers),
    localparam int unsigned JunkW = 2048
) (
    input logic clk,
    input logic rst_n,

    input  logic                            in_valid,
    output logic                            in_ready,
    input  logic [               JunkW-1:0] tok_junk,
    input  logic [           LayerCntW-1:0] tok_layers,
    input  logic [                     1:0] tok_mode,
    input  logic [       BenchLayers*4-1:0] tok_layer_code,
    input  logic [  BenchLayers*LayerW-1:0] tok_perm,
    input  logic                            tok_singular,
    input  logic [ BenchLayers*OrderHW-1:0] tok_row_h,
    input  logic [BenchLayers*OrderMuW-1:0] tok_row_mu,
    input  logic                            tok_first_valid,
    input  logic [              LayerW-1:0] tok_first,
    input  logic [                 QrW-1:0] tok_sigma,
    input  logic [                ExpW-1:0] tok_exponent,

    input logic                row_we,
    input logic [RowAddrW-1:0] row_waddr,
    input logic [  QWordW-1:0] row_wdata,

    output logic                  stage_we,
    output logic [StageAddrW-1:0] stage_waddr,
    output logic [    QWordW-1:0] stage_wdata,
    output logic                  xi_we,
    output logic [StageAddrW-1:0] xi_waddr,
    output logic [   XiWordW-1:0] xi_wdata,

    input  logic                other_valid,
    input  logic                other_mirror,
    input  logic [RsqrtInW-1:0] other_value,
    output logic                other_ready,

    output logic                                out_valid,
    input  logic                                out_ready,
    output logic [      BenchLayers*LayerW-1:0] out_pivot,
    output logic [             BenchLayers-1:0] out_row_live,
    output logic [      BenchLayers*LayerW-1:0] out_row_layer,
    output logic [  BenchLayers*OrderGainW-1:0] out_row_gain,
    output logic [BenchLayers*OrderRowExpW-1:0] out_row_exp,
    output logic [ BenchLayers*WeightMantW-1:0] out_w_mant,
    output logic [BenchLayers*WeightShiftW-1:0] out_w_shift,
    output logic [ BenchLayers*WeightMantW-1:0] out_v_mant,
    output logic [BenchLayers*WeightShiftW-1:0] out_v_shift,
    output logic [  BenchLayers*OrderGainW-1:0] out_fb_gain,
    output logic [        BenchLayers*ExpW-1:0] out_fb_exp,
    output logic                                out_rest_kept,

    output logic [WeightIncW-1:0] sat_inc
);

  // fields the sort step does not read carry noise
  ilm_order_token_t token;

  always_comb begin
    token = ilm_order_token_t'(tok_junk);
    token.job.layers = tok_layers;
    token.job.mode = tok_mode;
    token.job.layer_code = tok_layer_code;
    token.perm = tok_perm;
    token.singular = tok_singular;
    token.row_h = tok_row_h;
    token.row_mu = tok_row_mu;
    token.first_valid = tok_first_valid;
    token.first = tok_first;
    token.sigma = tok_sigma;
    token.exponent = tok_exponent;
  end

  logic                row_re;
  logic [RowAddrW-1:0] row_raddr;
  logic [  QWordW-1:0] row_rdata;

  ilm_ram_1r1w #(
      .Words(OrderRowSlots * Layers),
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

  // the reciprocal square root, with the bench in the select step's place

  logic           [1:0] rsqrt_req_valid;
  logic           [1:0] rsqrt_req_ready;
  ilm_rsqrt_req_t [1:0] rsqrt_req;
  logic           [1:0] rsqrt_rsp_valid;
  ilm_rsqrt_rsp_t       rsqrt_rsp;

  // a mirrored requester asks whenever the sort step does, so the arbiter makes every other
  // sort request wait a cycle
  assign rsqrt_req_valid[0] = other_valid || (other_mirror && rsqrt_req_valid[1]);
  assign rsqrt_req[0].value = other_value;
  assign rsqrt_req[0].tag = '1;
  assign other_ready = rsqrt_req_ready[0];

  ilm_rsqrt #(
      .Requesters(2)
  ) u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(rsqrt_req_valid),
      .req_ready(rsqrt_req_ready),
      .req      (rsqrt_req),
      .rsp_valid(rsqrt_rsp_valid),
      .rsp      (rsqrt_rsp)
  );

  ilm_order_token_t result;

  ilm_order_sort #(
      .Cfg        (Cfg),
      .OrderTokenT(ilm_order_token_t)
  ) u_sort (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (in_valid),
      .in_ready       (in_ready),
      .in_token       (token),
      .row_re         (row_re),
      .row_raddr      (row_raddr),
      .row_rdata      (row_rdata),
      .stage_we       (stage_we),
      .stage_waddr    (stage_waddr),
      .stage_wdata    (stage_wdata),
      .xi_we          (xi_we),
      .xi_waddr       (xi_waddr),
      .xi_wdata       (xi_wdata),
      .rsqrt_req_valid(rsqrt_req_valid[1]),
      .rsqrt_req_ready(rsqrt_req_ready[1]),
      .rsqrt_req      (rsqrt_req[1]),
      .rsqrt_rsp_valid(rsqrt_rsp_valid[1]),
      .rsqrt_rsp      (rsqrt_rsp),
      .out_valid      (out_valid),
      .out_ready      (out_ready),
      .out_token      (result),
      .sat_inc        (sat_inc)
  );

  assign out_pivot = result.pivot;
  assign out_row_live = result.row_live;
  assign out_row_layer = result.row_layer;
  assign out_row_gain = result.row_gain;
  assign out_row_exp = result.row_exp;
  assign out_w_mant = result.w_mant;
  assign out_w_shift = result.w_shift;
  assign out_v_mant = result.v_mant;
  assign out_v_shift = result.v_shift;
  assign out_fb_gain = result.fb_gain;
  assign out_fb_exp = result.fb_exp;

  // every field the step does not own leaves as it came in
  ilm_order_token_t accepted;

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      accepted <= token;
    end
  end

  function automatic ilm_order_token_t others(ilm_order_token_t value);
    ilm_order_token_t masked;
    masked = value;
    masked.pivot = '0;
    masked.row_live = '0;
    masked.row_layer = '0;
    masked.row_gain = '0;
    masked.row_exp = '0;
    masked.w_mant = '0;
    masked.w_shift = '0;
    masked.v_mant = '0;
    masked.v_shift = '0;
    masked.fb_gain = '0;
    masked.fb_exp = '0;
    return masked;
  endfunction

  assign out_rest_kept = others(result) == others(accepted);

endmodule
