module ilm_order_front_tb
  import ilm_pkg::*;
  import ilm_order_bench_pkg::*;
#(
    parameter ilm_cfg_t Cfg = BenchCfg,
    localparam int unsigned TokenW = $bits(ilm_order_token_t),
    localparam int unsigned RAddrW = $clog2(OrderRSlots * Cfg.layers),
    localparam int unsigned RowAddrW = $clog2(OrderRowSlots * Cfg.layers),
    localparam int unsigned PsiAddrW = $clog2(OrderPsiSlots * Cfg.layers),
    localparam int unsigned QWordW = order_q_word_w(Cfg),
    localparam int unsigned GramWordW = order_gram_word_w(Cfg),
    localparam int unsigned PsiWordW = order_psi_word_w(Cfg)
) (
    input logic clk,
    input logic rst_n,

    input  logic                        in_valid,
    output logic                        in_ready,
    input  logic [          TokenW-1:0] tok_bits,
    input  logic [       LayerCntW-1:0] tok_layers,
    input  logic [                 1:0] tok_mode,
    input  logic [                 3:0] tok_list_size,
    input  logic [             QrW-1:0] tok_sigma,
    input  logic [ BenchLayers*QrW-1:0] tok_inv_mant,
    input  logic [BenchLayers*ExpW-1:0] tok_inv_exp,
    input  logic                        tok_singular,

    input logic                 r_we,
    input logic [   RAddrW-1:0] r_waddr,
    input logic [   QWordW-1:0] r_wdata,
    input logic                 gram_we,
    input logic [   RAddrW-1:0] gram_waddr,
    input logic [GramWordW-1:0] gram_wdata,

    output logic                row_we,
    output logic [RowAddrW-1:0] row_waddr,
    output logic [  QWordW-1:0] row_wdata,
    output logic                psi_we,
    output logic [PsiAddrW-1:0] psi_waddr,
    output logic [PsiWordW-1:0] psi_wdata,

    output logic                            out_valid,
    input  logic                            out_ready,
    output logic [ BenchLayers*OrderHW-1:0] out_row_h,
    output logic [BenchLayers*OrderMuW-1:0] out_row_mu,
    output logic                            out_rest_same,

    output logic [WeightIncW-1:0] sat_inc
);

  ilm_order_token_t token;
  ilm_order_token_t taken;
  ilm_order_token_t result;
  ilm_order_token_t taken_rest;
  ilm_order_token_t result_rest;

  always_comb begin
    token = tok_bits;
    token.job.layers = tok_layers;
    token.job.mode = tok_mode;
    token.job.list_size = tok_list_size;
    token.sigma = tok_sigma;
    token.inv_r_mant = tok_inv_mant;
    token.inv_r_exp = tok_inv_exp;
    token.singular = tok_singular;
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      taken <= token;
    end
  end

  logic                 r_re;
  logic [   RAddrW-1:0] r_raddr;
  logic [   QWordW-1:0] r_rdata;
  logic                 gram_re;
  logic [   RAddrW-1:0] gram_raddr;
  logic [GramWordW-1:0] gram_rdata;

  ilm_ram_1r1w #(
      .Words(OrderRSlots * Cfg.layers),
      .Width(QWordW)
  ) u_r_ram (
      .clk  (clk),
      .we   (r_we),
      .waddr(r_waddr),
      .wdata(r_wdata),
      .re   (r_re),
      .raddr(r_raddr),
      .rdata(r_rdata)
  );

  ilm_ram_1r1w #(
      .Words(OrderRSlots * Cfg.layers),
      .Width(GramWordW)
  ) u_gram_ram (
      .clk  (clk),
      .we   (gram_we),
      .waddr(gram_waddr),
      .wdata(gram_wdata),
      .re   (gram_re),
      .raddr(gram_raddr),
      .rdata(gram_rdata)
  );

  ilm_order_front #(
      .Cfg        (Cfg),
      .OrderTokenT(ilm_order_token_t)
  ) u_front (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_ready  (in_ready),
      .in_token  (token),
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
      .out_valid (out_valid),
      .out_ready (out_ready),
      .out_token (result),
      .sat_inc   (sat_inc)
  );

  assign out_row_h  = result.row_h;
  assign out_row_mu = result.row_mu;

  // every field but the front's own must pass unchanged
  always_comb begin
    taken_rest = taken;
    taken_rest.row_h = '0;
    taken_rest.row_mu = '0;
    result_rest = result;
    result_rest.row_h = '0;
    result_rest.row_mu = '0;
  end

  assign out_rest_same = taken_rest == result_rest;

endmodule
