`include "ilm_typedef.svh"

module ilm_order_syn
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgImpl
) (
    clk,
    rst_n,
    qr_valid,
    qr_ready,
    qr_word,
    ws_write_valid,
    ws_write_ready,
    ws_write,
    sat_inc
);

  `ILM_TYPEDEF_ALL(Cfg)

  input logic clk;
  input logic rst_n;
  input logic qr_valid;
  output logic qr_ready;
  input ilm_qr_word_t qr_word;
  output logic ws_write_valid;
  input logic ws_write_ready;
  output ilm_ws_write_t ws_write;
  output logic [weight_inc_w(Cfg)-1:0] sat_inc;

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
      .qr_word       (qr_word),
      .ws_write_valid(ws_write_valid),
      .ws_write_ready(ws_write_ready),
      .ws_write      (ws_write),
      .sat_inc       (sat_inc)
  );

endmodule
