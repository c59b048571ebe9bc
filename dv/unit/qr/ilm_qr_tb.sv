`include "ilm_typedef.svh"

module ilm_qr_tb
  import ilm_pkg::*;
#(
`ifdef ILM_QR_TB_WIDE
    parameter ilm_cfg_t Cfg = IlmCfgWide,
`elsif ILM_QR_TB_IMPL
    parameter ilm_cfg_t Cfg = IlmCfgImpl,
`else
    parameter ilm_cfg_t Cfg = IlmCfgRef,
`endif
    localparam int unsigned Lanes = Cfg.qr_lanes,
    localparam int unsigned Layers = Cfg.layers,
    localparam int unsigned LaneW = qr_lane_w(Cfg),
    localparam int unsigned LayerW = layer_w(Cfg),
    localparam int unsigned LayerCntW = layer_cnt_w(Cfg),
    localparam int unsigned BeatPorts = ports_per_beat(Cfg)
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic                           ce_valid,
    output logic                           ce_ready,
    input  logic [              LaneW-1:0] ce_lane,
    input  logic                           ce_header,
    input  logic [               SeqW-1:0] ce_seq,
    input  logic [               TagW-1:0] ce_tag,
    input  logic                           ce_dir,
    input  logic [             GroupW-1:0] ce_group,
    input  logic [                    2:0] ce_prb_count,
    input  logic [          LayerCntW-1:0] ce_layers,
    input  logic [                   15:0] ce_sigma_mant,
    input  logic [                    5:0] ce_sigma_exp,
    input  logic [                    1:0] ce_prb,
    input  logic [             LayerW-1:0] ce_column,
    input  logic [                    1:0] ce_beat_index,
    input  logic                           ce_zero,
    input  logic [             CeExpW-1:0] ce_exponent,
    input  logic [BeatPorts*2*SampleW-1:0] ce_data,
    input  logic                           ce_last,

    input  logic                 probe_valid,
    output logic                 probe_ready,
    input  logic [ RsqrtInW-1:0] probe_value,
    input  logic [RsqrtTagW-1:0] probe_tag,
    output logic                 probe_rsp_valid,
    output logic                 lane_rsp_valid,
    output logic [      QrW-1:0] rsp_mant,
    output logic [     ExpW-1:0] rsp_exponent,
    output logic [RsqrtTagW-1:0] rsp_tag,

    output logic [        Lanes-1:0] lane_header,
    output logic                     ul_valid,
    input  logic                     ul_ready,
    output logic                     dl_valid,
    input  logic                     dl_ready,
    input  logic                     result_dl,
    output logic [              1:0] result_kind,
    output logic [qr_row_w(Cfg)-1:0] result_row,
    output logic [ Layers*2*QrW-1:0] result_data,
    output logic                     result_last,
    output logic                     result_dir,
    output logic [         SeqW-1:0] result_seq,
    output logic [         TagW-1:0] result_tag,
    output logic [       GroupW-1:0] result_group,
    output logic [    LayerCntW-1:0] result_layers,
    output logic [              2:0] result_prb_count,
    output logic [             15:0] result_sigma_mant,
    output logic [              5:0] result_sigma_exp,
    output logic [         ExpW-1:0] result_exponent,
    output logic [Layers*LayerW-1:0] result_perm,
    output logic [          QrW-1:0] result_sigma,
    output logic [   Layers*QrW-1:0] result_inv_mant,
    output logic [  Layers*ExpW-1:0] result_inv_exp,
    output logic                     result_saturated,

    output logic [IncW+LaneW-1:0] sat_inc
);

  `ILM_TYPEDEF_ALL(Cfg)

  ilm_ce_beat_t beat;
  ilm_qr_word_t word;
  ilm_qr_word_t ul_word;
  ilm_qr_word_t dl_word;
  logic [Lanes:0] rsqrt_req_valid;
  logic [Lanes:0] rsqrt_req_ready;
  ilm_rsqrt_req_t [Lanes:0] rsqrt_req;
  logic [Lanes:0] rsqrt_rsp_valid;
  ilm_rsqrt_rsp_t rsqrt_rsp;
  logic [Lanes-1:0] lane_ce_valid;
  logic [Lanes-1:0] lane_ce_ready;
  logic [Lanes-1:0] lane_valid;
  logic [Lanes-1:0] lane_ready;
  ilm_qr_word_t [Lanes-1:0] lane_word;
  logic [Lanes-1:0][IncW-1:0] lane_sat_inc;

  always_comb begin
    beat = '0;
    beat.lane = ce_lane;
    beat.header = ce_header;
    beat.job.seq = ce_seq;
    beat.job.tag = ce_tag;
    beat.job.dir = ce_dir;
    beat.job.group = ce_group;
    beat.job.prb_count = ce_prb_count;
    beat.job.layers = ce_layers;
    beat.job.sigma_mant = ce_sigma_mant;
    beat.job.sigma_exp = ce_sigma_exp;
    beat.prb = ce_prb;
    beat.column = ce_column;
    beat.beat = ce_beat_index;
    beat.zero = ce_zero;
    beat.exponent = ce_exponent;
    beat.data = ce_data;
    beat.last = ce_last;
  end

  // lanes and route wired as in ilm_top
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    assign lane_ce_valid[lane] = ce_valid && (ce_lane == LaneW'(lane));
    assign lane_header[lane] = lane_valid[lane] && lane_ready[lane]
        && lane_word[lane].kind == ILM_QRW_HEADER;

    ilm_qr #(
        .Cfg    (Cfg),
        .CeBeatT(ilm_ce_beat_t),
        .QrWordT(ilm_qr_word_t)
    ) u_qr (
        .clk            (clk),
        .rst_n          (rst_n),
        .ce_valid       (lane_ce_valid[lane]),
        .ce_ready       (lane_ce_ready[lane]),
        .ce_beat        (beat),
        .rsqrt_req_valid(rsqrt_req_valid[lane]),
        .rsqrt_req_ready(rsqrt_req_ready[lane]),
        .rsqrt_req      (rsqrt_req[lane]),
        .rsqrt_rsp_valid(rsqrt_rsp_valid[lane]),
        .rsqrt_rsp      (rsqrt_rsp),
        .result_valid   (lane_valid[lane]),
        .result_ready   (lane_ready[lane]),
        .result         (lane_word[lane]),
        .sat_inc        (lane_sat_inc[lane])
    );
  end

  assign ce_ready = lane_ce_ready[ce_lane];

  always_comb begin
    sat_inc = '0;
    for (int lane = 0; lane < Lanes; lane++) sat_inc += (IncW + LaneW)'(lane_sat_inc[lane]);
  end

  ilm_qr_route #(
      .Cfg    (Cfg),
      .QrWordT(ilm_qr_word_t)
  ) u_route (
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

  // the bench reads one port's word per evaluation
  assign word = result_dl ? dl_word : ul_word;

  // requester Lanes is the probe port
  assign rsqrt_req_valid[Lanes] = probe_valid;
  assign probe_ready = rsqrt_req_ready[Lanes];
  assign rsqrt_req[Lanes].value = probe_value;
  assign rsqrt_req[Lanes].tag = probe_tag;

  ilm_rsqrt #(
      .Requesters(Lanes + 1)
  ) u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(rsqrt_req_valid),
      .req_ready(rsqrt_req_ready),
      .req      (rsqrt_req),
      .rsp_valid(rsqrt_rsp_valid),
      .rsp      (rsqrt_rsp)
  );

  assign probe_rsp_valid = rsqrt_rsp_valid[Lanes];
  assign lane_rsp_valid = |rsqrt_rsp_valid[Lanes-1:0];
  assign rsp_mant = rsqrt_rsp.mant;
  assign rsp_exponent = rsqrt_rsp.exponent;
  assign rsp_tag = rsqrt_rsp.tag;

  assign result_kind = word.kind;
  assign result_row = word.row;
  assign result_data = word.data;
  assign result_last = word.last;
  assign result_dir = word.header.job.dir;
  assign result_seq = word.header.job.seq;
  assign result_tag = word.header.job.tag;
  assign result_group = word.header.job.group;
  assign result_layers = word.header.job.layers;
  assign result_prb_count = word.header.job.prb_count;
  assign result_sigma_mant = word.header.job.sigma_mant;
  assign result_sigma_exp = word.header.job.sigma_exp;
  assign result_exponent = word.header.exponent;
  assign result_perm = word.header.perm;
  assign result_sigma = word.header.sigma;
  assign result_inv_mant = word.header.inv_r_mant;
  assign result_inv_exp = word.header.inv_r_exp;
  assign result_saturated = word.header.saturated;

endmodule
