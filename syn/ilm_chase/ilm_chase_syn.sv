`include "ilm_typedef.svh"

module ilm_chase_syn
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgImpl
) (
    clk,
    rst_n,
    swap,
    prefetch,
    cache_state,
    ws_req_valid,
    ws_req_ready,
    ws_req,
    ws_rsp_valid,
    ws_rsp,
    in_valid,
    in_vec,
    out_valid,
    out_pair,
    out_vec,
    out_cand,
    sat_inc
);

  `ILM_TYPEDEF_ALL(Cfg)

  input logic clk;
  input logic rst_n;
  input logic swap;
  input ilm_prefetch_t prefetch;
  output ilm_cache_state_t cache_state;
  output logic ws_req_valid;
  input logic ws_req_ready;
  output ilm_ws_req_t ws_req;
  input logic ws_rsp_valid;
  input ilm_ws_rsp_t ws_rsp;
  input logic in_valid;
  input ilm_layer_vec_t in_vec;
  output logic out_valid;
  output logic [1:0] out_pair;
  output ilm_det_vec_t out_vec;
  output ilm_cand_t [CandLanes-1:0] out_cand;
  output logic [IncW-1:0] sat_inc;

  ilm_chase #(
      .Cfg      (Cfg),
      .LayerVecT(ilm_layer_vec_t),
      .WsRspT   (ilm_ws_rsp_t),
      .CandT    (ilm_cand_t),
      .DetVecT  (ilm_det_vec_t),
      .DetRecT  (ilm_det_rec_t),
      .GroupRecT(ilm_group_rec_t)
  ) u_chase (
      .clk         (clk),
      .rst_n       (rst_n),
      .swap        (swap),
      .prefetch    (prefetch),
      .cache_state (cache_state),
      .ws_req_valid(ws_req_valid),
      .ws_req_ready(ws_req_ready),
      .ws_req      (ws_req),
      .ws_rsp_valid(ws_rsp_valid),
      .ws_rsp      (ws_rsp),
      .in_valid    (in_valid),
      .in_vec      (in_vec),
      .out_valid   (out_valid),
      .out_pair    (out_pair),
      .out_vec     (out_vec),
      .out_cand    (out_cand),
      .sat_inc     (sat_inc)
  );

endmodule
