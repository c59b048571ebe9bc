`include "ilm_typedef.svh"

module ilm_chase_tb
  import ilm_pkg::*;
#(
`ifdef ILM_CFG_IMPL
    parameter ilm_cfg_t Cfg = IlmCfgImpl
`elsif ILM_CFG_WIDE
    parameter ilm_cfg_t Cfg = IlmCfgWide
`else
    parameter ilm_cfg_t Cfg = IlmCfgRef
`endif
) (
    input logic clk,
    input logic rst_n,

    input logic              swap,
    input logic              prefetch_valid,
    input logic [GroupW-1:0] prefetch_group,

    output logic [       1:0] cache_valid,
    output logic [GroupW-1:0] cache_group_0,
    output logic [GroupW-1:0] cache_group_1,

    output logic              ws_req_valid,
    input  logic              ws_req_ready,
    output logic [GroupW-1:0] ws_req_group,
    output logic [       1:0] ws_req_region,
    input  logic              ws_rsp_valid,
    input  logic [GroupW-1:0] ws_rsp_group,
    input  logic [       6:0] ws_rsp_word,
    input  logic [ WordW-1:0] ws_rsp_data,
    input  logic              ws_rsp_last,

    input logic [11:0] llr_scale,

    input logic                           in_valid,
    input logic [             GroupW-1:0] in_group,
    input logic                           in_next_valid,
    input logic [             GroupW-1:0] in_next_group,
    input logic                           in_first,
    input logic                           in_erased,
    input logic [                ScW-1:0] in_sc,
    input logic [Cfg.layers*2*ZPartW-1:0] in_z,

    output logic                                        out_valid,
    output logic [                             ScW-1:0] out_sc,
    output logic [                          GroupW-1:0] out_group,
    output logic [Cfg.layers*MaxBitsPerSymbol*LlrW-1:0] out_llr,
    output logic [                    Cfg.layers*4-1:0] out_bits,
    output logic [                  Cfg.layers*UeW-1:0] out_ue,
    output logic [                            IncW-1:0] clip_inc,
    output logic [                            IncW-1:0] sat_inc
);

  `ILM_TYPEDEF_ALL(Cfg)

  ilm_prefetch_t    prefetch;
  ilm_cache_state_t cache_state;
  ilm_ws_req_t      ws_req;
  ilm_ws_rsp_t      ws_rsp;
  ilm_layer_vec_t   in_vec;

  always_comb begin
    prefetch.valid = prefetch_valid;
    prefetch.group = prefetch_group;
    ws_rsp.group = ws_rsp_group;
    ws_rsp.word = ws_rsp_word;
    ws_rsp.data = $bits(ws_rsp.data)'(ws_rsp_data);
    ws_rsp.last = ws_rsp_last;
    in_vec = '0;
    in_vec.tag.dir = ILM_DIR_UL;
    in_vec.tag.group = in_group;
    in_vec.tag.next_valid = in_next_valid;
    in_vec.tag.next_group = in_next_group;
    in_vec.tag.first_of_group = in_first;
    in_vec.tag.erased = in_erased;
    in_vec.tag.sc = in_sc;
    in_vec.z = in_z;
  end

  assign cache_valid   = cache_state.valid;
  assign cache_group_0 = cache_state.group[0];
  assign cache_group_1 = cache_state.group[1];
  assign ws_req_group  = ws_req.group;
  assign ws_req_region = ws_req.region;

  logic                         det_valid;
  logic         [          1:0] det_pair;
  ilm_det_vec_t                 det_vec;
  ilm_cand_t    [CandLanes-1:0] det_cand;
  ilm_llr_vec_t                 llr_vec;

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
      .out_valid   (det_valid),
      .out_pair    (det_pair),
      .out_vec     (det_vec),
      .out_cand    (det_cand),
      .sat_inc     (sat_inc)
  );

  ilm_llr #(
      .Cfg    (Cfg),
      .CandT  (ilm_cand_t),
      .DetVecT(ilm_det_vec_t),
      .DetRecT(ilm_det_rec_t),
      .LlrVecT(ilm_llr_vec_t)
  ) u_llr (
      .clk      (clk),
      .rst_n    (rst_n),
      .llr_scale(llr_scale),
      .in_valid (det_valid),
      .in_pair  (det_pair),
      .in_vec   (det_vec),
      .in_cand  (det_cand),
      .out_valid(out_valid),
      .out      (llr_vec),
      .clip_inc (clip_inc)
  );

  assign out_sc = llr_vec.tag.sc;
  assign out_group = llr_vec.tag.group;
  assign out_llr = llr_vec.llr;
  assign out_bits = llr_vec.bits;
  assign out_ue = llr_vec.ue;

endmodule
