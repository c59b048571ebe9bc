`include "ilm_typedef.svh"

module ilm_qr_syn
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgImpl
) (
    clk,
    rst_n,
    ce_valid,
    ce_ready,
    ce_beat,
    rsqrt_req_valid,
    rsqrt_req_ready,
    rsqrt_req,
    rsqrt_rsp_valid,
    rsqrt_rsp,
    result_valid,
    result_ready,
    result,
    sat_inc
);

  `ILM_TYPEDEF_ALL(Cfg)

  input logic clk;
  input logic rst_n;
  input logic ce_valid;
  output logic ce_ready;
  input ilm_ce_beat_t ce_beat;
  output logic rsqrt_req_valid;
  input logic rsqrt_req_ready;
  output ilm_rsqrt_req_t rsqrt_req;
  input logic rsqrt_rsp_valid;
  input ilm_rsqrt_rsp_t rsqrt_rsp;
  output logic result_valid;
  input logic result_ready;
  output ilm_qr_word_t result;
  output logic [IncW-1:0] sat_inc;

  ilm_qr #(
      .Cfg    (Cfg),
      .CeBeatT(ilm_ce_beat_t),
      .QrWordT(ilm_qr_word_t)
  ) u_qr (
      .clk            (clk),
      .rst_n          (rst_n),
      .ce_valid       (ce_valid),
      .ce_ready       (ce_ready),
      .ce_beat        (ce_beat),
      .rsqrt_req_valid(rsqrt_req_valid),
      .rsqrt_req_ready(rsqrt_req_ready),
      .rsqrt_req      (rsqrt_req),
      .rsqrt_rsp_valid(rsqrt_rsp_valid),
      .rsqrt_rsp      (rsqrt_rsp),
      .result_valid   (result_valid),
      .result_ready   (result_ready),
      .result         (result),
      .sat_inc        (sat_inc)
  );

endmodule
