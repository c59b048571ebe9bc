module ilm_order_tb
  import ilm_pkg::*;
  import ilm_order_bench_pkg::*;
#(
    parameter ilm_cfg_t Cfg = BenchCfg
) (
    input logic clk,
    input logic rst_n,

    input  logic                          qr_valid,
    output logic                          qr_ready,
    input  logic [                   1:0] qr_kind,
    input  logic [qr_row_w(BenchCfg)-1:0] qr_row,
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

    output logic                           ws_valid,
    input  logic                           ws_ready,
    output logic [               SeqW-1:0] ws_seq,
    output logic [             GroupW-1:0] ws_group,
    output logic [                    6:0] ws_word,
    output logic [ws_word_w(BenchCfg)-1:0] ws_data,
    output logic                           ws_last,

    output logic [WeightIncW-1:0] sat_inc,

    // tokens offered and taken between the steps, for the step figures of the interval driver
    output logic [3:0] step_offer,
    output logic [3:0] step_take
);

  ilm_qr_word_t  word;
  ilm_ws_write_t write;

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

  ilm_order #(
      .Cfg        (Cfg),
      .QrWordT    (ilm_qr_word_t),
      .WsWriteT   (ilm_ws_write_t),
      .OrderTokenT(ilm_order_token_t),
      .GroupRecT  (ilm_group_rec_t)
  ) u_order (
      .clk           (clk),
      .rst_n         (rst_n),
      .qr_valid      (qr_valid),
      .qr_ready      (qr_ready),
      .qr_word       (word),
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

  assign step_offer = {
    u_order.sort_valid, u_order.select_valid, u_order.front_valid, u_order.fill_valid
  };

  assign step_take = {
    u_order.sort_valid && u_order.sort_ready,
    u_order.select_valid && u_order.select_ready,
    u_order.front_valid && u_order.front_ready,
    u_order.fill_valid && u_order.fill_ready
  };

endmodule
