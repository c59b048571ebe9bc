`include "ilm_typedef.svh"

module ilm_prec_syn
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgImpl
) (
    clk,
    rst_n,
    qr_valid,
    qr_ready,
    qr_word,
    power_limit,
    ws_write_valid,
    ws_write_ready,
    ws_write,
    sat_inc
);

  `ILM_TYPEDEF_ALL(Cfg)

  localparam int unsigned SatIncW = max2(IncW, $clog2(prec_sat_flags(Cfg) + 1));

  input logic clk;
  input logic rst_n;
  input logic qr_valid;
  output logic qr_ready;
  input ilm_qr_word_t qr_word;
  input logic [PowerLimitW-1:0] power_limit;
  output logic ws_write_valid;
  input logic ws_write_ready;
  output ilm_ws_write_t ws_write;
  output logic [SatIncW-1:0] sat_inc;

  ilm_prec #(
      .Cfg     (Cfg),
      .QrWordT (ilm_qr_word_t),
      .WsWriteT(ilm_ws_write_t),
      .PrecJobT(ilm_prec_job_t),
      .DlRecT  (ilm_dl_rec_t)
  ) u_prec (
      .clk           (clk),
      .rst_n         (rst_n),
      .qr_valid      (qr_valid),
      .qr_ready      (qr_ready),
      .qr_word       (qr_word),
      .power_limit   (power_limit),
      .ws_write_valid(ws_write_valid),
      .ws_write_ready(ws_write_ready),
      .ws_write      (ws_write),
      .sat_inc       (sat_inc)
  );

endmodule
