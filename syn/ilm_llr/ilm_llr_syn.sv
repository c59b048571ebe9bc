`include "ilm_typedef.svh"

module ilm_llr_syn
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgImpl
) (
    clk,
    rst_n,
    llr_scale,
    in_valid,
    in_pair,
    in_vec,
    in_cand,
    out_valid,
    out,
    clip_inc
);

  `ILM_TYPEDEF_ALL(Cfg)

  input logic clk;
  input logic rst_n;
  input logic [LlrScaleW-1:0] llr_scale;
  input logic in_valid;
  input logic [1:0] in_pair;
  input ilm_det_vec_t in_vec;
  input ilm_cand_t [CandLanes-1:0] in_cand;
  output logic out_valid;
  output ilm_llr_vec_t out;
  output logic [IncW-1:0] clip_inc;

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
      .in_valid (in_valid),
      .in_pair  (in_pair),
      .in_vec   (in_vec),
      .in_cand  (in_cand),
      .out_valid(out_valid),
      .out      (out),
      .clip_inc (clip_inc)
  );

endmodule
