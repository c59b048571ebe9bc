`include "ilm_typedef.svh"

module ilm_sfa_syn
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgImpl
) (
    clk,
    rst_n,
    flush,
    dl_mode,
    dl_scale,
    prefetch,
    cache_state,
    ws_req_valid,
    ws_req_ready,
    ws_req,
    ws_rsp_valid,
    ws_rsp,
    vec_valid,
    vec_beat,
    out_valid,
    out,
    sat_inc,
    tx_valid,
    tx_beat,
    tx_clip_inc
);

  `ILM_TYPEDEF_ALL(Cfg)

  input logic clk;
  input logic rst_n;
  input logic flush;
  input logic dl_mode;
  input logic [DlScaleW-1:0] dl_scale;
  input ilm_prefetch_t prefetch;
  output ilm_cache_state_t cache_state;
  output logic ws_req_valid;
  input logic ws_req_ready;
  output ilm_ws_req_t ws_req;
  input logic ws_rsp_valid;
  input ilm_ws_rsp_t ws_rsp;
  input logic vec_valid;
  input ilm_vec_beat_t vec_beat;
  output logic out_valid;
  output ilm_layer_vec_t out;
  output logic [IncW-1:0] sat_inc;
  output logic tx_valid;
  output ilm_vec_beat_t tx_beat;
  output logic [IncW-1:0] tx_clip_inc;

  ilm_sfa #(
      .Cfg      (Cfg),
      .VecBeatT (ilm_vec_beat_t),
      .LayerVecT(ilm_layer_vec_t),
      .WsRspT   (ilm_ws_rsp_t),
      .GroupRecT(ilm_group_rec_t),
      .DlRecT   (ilm_dl_rec_t)
  ) u_sfa (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .dl_mode     (dl_mode),
      .dl_scale    (dl_scale),
      .prefetch    (prefetch),
      .cache_state (cache_state),
      .ws_req_valid(ws_req_valid),
      .ws_req_ready(ws_req_ready),
      .ws_req      (ws_req),
      .ws_rsp_valid(ws_rsp_valid),
      .ws_rsp      (ws_rsp),
      .vec_valid   (vec_valid),
      .vec_beat    (vec_beat),
      .out_valid   (out_valid),
      .out         (out),
      .sat_inc     (sat_inc),
      .tx_valid    (tx_valid),
      .tx_beat     (tx_beat),
      .tx_clip_inc (tx_clip_inc)
  );

endmodule
