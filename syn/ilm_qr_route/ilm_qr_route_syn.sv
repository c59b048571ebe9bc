`include "ilm_typedef.svh"

module ilm_qr_route_syn
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgImpl
) (
    clk,
    rst_n,
    lane_valid,
    lane_ready,
    lane_word,
    ul_valid,
    ul_ready,
    ul_word,
    dl_valid,
    dl_ready,
    dl_word
);

  `ILM_TYPEDEF_ALL(Cfg)

  input logic clk;
  input logic rst_n;
  input logic [Cfg.qr_lanes-1:0] lane_valid;
  output logic [Cfg.qr_lanes-1:0] lane_ready;
  input ilm_qr_word_t [Cfg.qr_lanes-1:0] lane_word;
  output logic ul_valid;
  input logic ul_ready;
  output ilm_qr_word_t ul_word;
  output logic dl_valid;
  input logic dl_ready;
  output ilm_qr_word_t dl_word;

  ilm_qr_route #(
      .Cfg    (Cfg),
      .QrWordT(ilm_qr_word_t)
  ) u_qr_route (
      .clk       (clk),
      .rst_n     (rst_n),
      .lane_valid(lane_valid),
      .lane_ready(lane_ready),
      .lane_word (lane_word),
      .ul_valid  (ul_valid),
      .ul_ready  (ul_ready),
      .ul_word   (ul_word),
      .dl_valid  (dl_valid),
      .dl_ready  (dl_ready),
      .dl_word   (dl_word)
  );

endmodule
