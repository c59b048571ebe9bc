`include "ilm_typedef.svh"

module ilm_prec_tb
  import ilm_pkg::*;
#(
`ifdef ILM_CFG_IMPL
    parameter ilm_cfg_t Cfg = IlmCfgImpl,
`elsif ILM_CFG_WIDE
    // IlmCfgWide with the 64 precoder lanes that a 200-cycle job needs at 64 ports and 16 layers
    parameter ilm_cfg_t Cfg = '{
        ports: IlmCfgWide.ports,
        layers: IlmCfgWide.layers,
        prbs: IlmCfgWide.prbs,
        ues: IlmCfgWide.ues,
        qr_lanes: IlmCfgWide.qr_lanes,
        qr_lane_macs: IlmCfgWide.qr_lane_macs,
        order_fill_lanes: IlmCfgWide.order_fill_lanes,
        order_front_lanes: IlmCfgWide.order_front_lanes,
        order_select_lanes: IlmCfgWide.order_select_lanes,
        order_sort_lanes: IlmCfgWide.order_sort_lanes,
        order_filter_lanes: IlmCfgWide.order_filter_lanes,
        order_rsqrt_units: IlmCfgWide.order_rsqrt_units,
        prec_macs: 64
    },
`else
    parameter ilm_cfg_t Cfg = IlmCfgRef,
`endif
    localparam int unsigned Layers = Cfg.layers,
    localparam int unsigned LayerW = layer_w(Cfg),
    localparam int unsigned LayerCntW = layer_cnt_w(Cfg),
    localparam int unsigned RowW = qr_row_w(Cfg),
    localparam int unsigned WsWordW = ws_word_w(Cfg),
    localparam int unsigned SatIncW = max2(IncW, $clog2(prec_sat_flags(Cfg) + 1))
) (
    input logic clk,
    input logic rst_n,

    input  logic                     qr_valid,
    output logic                     qr_ready,
    input  logic [              1:0] qr_kind,
    input  logic [         RowW-1:0] qr_row,
    input  logic [ Layers*2*QrW-1:0] qr_data,
    input  logic                     qr_last,
    input  logic [         SeqW-1:0] job_seq,
    input  logic [         TagW-1:0] job_tag,
    input  logic                     job_dir,
    input  logic [       GroupW-1:0] job_group,
    input  logic [              2:0] job_prb_count,
    input  logic [    LayerCntW-1:0] job_layers,
    input  logic [              1:0] job_mode,
    input  logic [              3:0] job_list_size,
    input  logic [   Layers*UeW-1:0] job_layer_ue,
    input  logic [     Layers*4-1:0] job_layer_code,
    input  logic [             15:0] job_sigma_mant,
    input  logic [              5:0] job_sigma_exp,
    input  logic [         ExpW-1:0] head_exponent,
    input  logic [Layers*LayerW-1:0] head_perm,
    input  logic [          QrW-1:0] head_sigma,
    input  logic [   Layers*QrW-1:0] head_inv_mant,
    input  logic [  Layers*ExpW-1:0] head_inv_exp,
    input  logic                     head_saturated,
    input  logic [             15:0] power_limit,

    output logic               ws_valid,
    input  logic               ws_ready,
    output logic [   SeqW-1:0] ws_seq,
    output logic [ GroupW-1:0] ws_group,
    output logic [        6:0] ws_word,
    output logic [WsWordW-1:0] ws_data,
    output logic               ws_last,

    output logic [SatIncW-1:0] sat_inc
);

  `ILM_TYPEDEF_ALL(Cfg)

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
      .qr_word       (word),
      .power_limit   (power_limit),
      .ws_write_valid(ws_valid),
      .ws_write_ready(ws_ready),
      .ws_write      (write),
      .sat_inc       (sat_inc)
  );

  assign ws_seq   = write.seq;
  assign ws_group = write.group;
  assign ws_word  = write.word;
  assign ws_data  = write.data;
  assign ws_last  = write.last;

endmodule
