module ilm_order_fill_tb
  import ilm_pkg::*;
  import ilm_order_bench_pkg::*;
#(
    parameter ilm_cfg_t Cfg = BenchCfg,
    localparam int unsigned QAddrW = $clog2(OrderQSlots * Cfg.ports),
    localparam int unsigned RAddrW = $clog2(OrderRSlots * Cfg.layers),
    localparam int unsigned QWordW = order_q_word_w(Cfg),
    localparam int unsigned GramWordW = order_gram_word_w(Cfg)
) (
    input logic clk,
    input logic rst_n,

    input  logic                          qr_valid,
    output logic                          qr_ready,
    input  logic [                   1:0] qr_kind,
    input  logic [                   5:0] qr_row,
    input  logic [ BenchLayers*2*QrW-1:0] qr_data,
    input  logic                          qr_last,
    input  logic [              SeqW-1:0] job_seq,
    input  logic [              TagW-1:0] job_tag,
    input  logic                          job_dir,
    input  logic [            GroupW-1:0] job_group,
    input  logic [                   2:0] job_prb_count,
    input  logic [         LayerCntW-1:0] job_layers,
    input  logic [                   1:0] job_mode,
    input  logic [                   3:0] job_list_size,
    input  logic [   BenchLayers*UeW-1:0] job_layer_ue,
    input  logic [     BenchLayers*4-1:0] job_layer_code,
    input  logic [                  15:0] job_sigma_mant,
    input  logic [                   5:0] job_sigma_exp,
    input  logic [              ExpW-1:0] head_exponent,
    input  logic [BenchLayers*LayerW-1:0] head_perm,
    input  logic [               QrW-1:0] head_sigma,
    input  logic [   BenchLayers*QrW-1:0] head_inv_mant,
    input  logic [  BenchLayers*ExpW-1:0] head_inv_exp,
    input  logic                          head_saturated,

    output logic                 q_we,
    output logic [   QAddrW-1:0] q_waddr,
    output logic [   QWordW-1:0] q_wdata,
    output logic                 r_we,
    output logic [   RAddrW-1:0] r_waddr,
    output logic [   QWordW-1:0] r_wdata,
    output logic                 gram_we,
    output logic [   RAddrW-1:0] gram_waddr,
    output logic [GramWordW-1:0] gram_wdata,

    output logic                          out_valid,
    input  logic                          out_ready,
    output logic [              SeqW-1:0] tok_seq,
    output logic [              TagW-1:0] tok_tag,
    output logic                          tok_dir,
    output logic [            GroupW-1:0] tok_group,
    output logic [                   2:0] tok_prb_count,
    output logic [         LayerCntW-1:0] tok_layers,
    output logic [                   1:0] tok_mode,
    output logic [                   3:0] tok_list_size,
    output logic [   BenchLayers*UeW-1:0] tok_layer_ue,
    output logic [     BenchLayers*4-1:0] tok_layer_code,
    output logic [                  15:0] tok_sigma_mant,
    output logic [                   5:0] tok_sigma_exp,
    output logic [              ExpW-1:0] tok_exponent,
    output logic [BenchLayers*LayerW-1:0] tok_perm,
    output logic [               QrW-1:0] tok_sigma,
    output logic [   BenchLayers*QrW-1:0] tok_inv_mant,
    output logic [  BenchLayers*ExpW-1:0] tok_inv_exp,
    output logic                          tok_singular,
    output logic                          tok_rest_zero
);

  ilm_qr_word_t     word;
  ilm_order_token_t token;
  ilm_order_token_t rest;

  always_comb begin
    word = '0;
    word.kind = ilm_qr_word_e'(qr_kind);
    word.row = qr_row;
    word.data = qr_data;
    word.last = qr_last;
    word.header.job.seq = job_seq;
    word.header.job.tag = job_tag;
    word.header.job.dir = job_dir;
    word.header.job.group = job_group;
    word.header.job.prb_count = job_prb_count;
    word.header.job.layers = job_layers;
    word.header.job.mode = job_mode;
    word.header.job.list_size = job_list_size;
    word.header.job.layer_ue = job_layer_ue;
    word.header.job.layer_code = job_layer_code;
    word.header.job.sigma_mant = job_sigma_mant;
    word.header.job.sigma_exp = job_sigma_exp;
    word.header.exponent = head_exponent;
    word.header.perm = head_perm;
    word.header.sigma = head_sigma;
    word.header.inv_r_mant = head_inv_mant;
    word.header.inv_r_exp = head_inv_exp;
    word.header.saturated = head_saturated;
  end

  ilm_order_fill #(
      .Cfg        (Cfg),
      .QrWordT    (ilm_qr_word_t),
      .OrderTokenT(ilm_order_token_t)
  ) u_fill (
      .clk       (clk),
      .rst_n     (rst_n),
      .qr_valid  (qr_valid),
      .qr_ready  (qr_ready),
      .qr_word   (word),
      .q_we      (q_we),
      .q_waddr   (q_waddr),
      .q_wdata   (q_wdata),
      .r_we      (r_we),
      .r_waddr   (r_waddr),
      .r_wdata   (r_wdata),
      .gram_we   (gram_we),
      .gram_waddr(gram_waddr),
      .gram_wdata(gram_wdata),
      .out_valid (out_valid),
      .out_ready (out_ready),
      .out_token (token)
  );

  assign tok_seq        = token.job.seq;
  assign tok_tag        = token.job.tag;
  assign tok_dir        = token.job.dir;
  assign tok_group      = token.job.group;
  assign tok_prb_count  = token.job.prb_count;
  assign tok_layers     = token.job.layers;
  assign tok_mode       = token.job.mode;
  assign tok_list_size  = token.job.list_size;
  assign tok_layer_ue   = token.job.layer_ue;
  assign tok_layer_code = token.job.layer_code;
  assign tok_sigma_mant = token.job.sigma_mant;
  assign tok_sigma_exp  = token.job.sigma_exp;
  assign tok_exponent   = token.exponent;
  assign tok_perm       = token.perm;
  assign tok_sigma      = token.sigma;
  assign tok_inv_mant   = token.inv_r_mant;
  assign tok_inv_exp    = token.inv_r_exp;
  assign tok_singular   = token.singular;

  // every field that later steps set must leave the fill step as zero
  always_comb begin
    rest = token;
    rest.job = '0;
    rest.exponent = '0;
    rest.perm = '0;
    rest.sigma = '0;
    rest.inv_r_mant = '0;
    rest.inv_r_exp = '0;
    rest.singular = 1'b0;
  end

  assign tok_rest_zero = rest == '0;

endmodule
