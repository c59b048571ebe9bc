`include "ilm_typedef.svh"

module ilm_io_syn
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgImpl
) (
    clk,
    rst_n,
    s_axis_ce_tvalid,
    s_axis_ce_tready,
    s_axis_ce_tdata,
    s_axis_ce_tuser,
    s_axis_ce_tlast,
    s_axis_rx_tvalid,
    s_axis_rx_tready,
    s_axis_rx_tdata,
    s_axis_rx_tuser,
    s_axis_rx_tlast,
    s_axis_dl_tvalid,
    s_axis_dl_tready,
    s_axis_dl_tdata,
    s_axis_dl_tuser,
    s_axis_dl_tlast,
    m_axis_llr_tvalid,
    m_axis_llr_tready,
    m_axis_llr_tdata,
    m_axis_llr_tkeep,
    m_axis_llr_tdest,
    m_axis_llr_tuser,
    m_axis_llr_tlast,
    m_axis_tx_tvalid,
    m_axis_tx_tready,
    m_axis_tx_tdata,
    m_axis_tx_tuser,
    m_axis_tx_tlast,
    pending_slot,
    active_slot,
    pending_cfg,
    active_cfg,
    pending_alloc_index,
    pending_alloc,
    active_alloc_index,
    active_alloc,
    ue_totals,
    idle_timeout,
    swap,
    ce_first_beat,
    active_done,
    ce_valid,
    ce_ready,
    ce_beat,
    ce_lane,
    vec_valid,
    vec_beat,
    prefetch,
    sfa_prefetch,
    sfa_flush,
    dl_mode,
    sfa_cache,
    llr_cache,
    llr_valid,
    llr_vec,
    tx_valid,
    tx_beat,
    events
);

  `ILM_TYPEDEF_ALL(Cfg)

  localparam int unsigned AxisW = axis_w(Cfg);
  localparam int unsigned DlAxisW = dl_axis_w(Cfg);
  localparam int unsigned LlrAxisW = llr_axis_w(Cfg);
  localparam int unsigned QrLaneW = qr_lane_w(Cfg);

  input logic clk;
  input logic rst_n;
  input logic s_axis_ce_tvalid;
  output logic s_axis_ce_tready;
  input logic [AxisW-1:0] s_axis_ce_tdata;
  input logic [CeUserW-1:0] s_axis_ce_tuser;
  input logic s_axis_ce_tlast;
  input logic s_axis_rx_tvalid;
  output logic s_axis_rx_tready;
  input logic [AxisW-1:0] s_axis_rx_tdata;
  input logic [RxUserW-1:0] s_axis_rx_tuser;
  input logic s_axis_rx_tlast;
  input logic s_axis_dl_tvalid;
  output logic s_axis_dl_tready;
  input logic [DlAxisW-1:0] s_axis_dl_tdata;
  input logic [RxUserW-1:0] s_axis_dl_tuser;
  input logic s_axis_dl_tlast;
  output logic m_axis_llr_tvalid;
  input logic m_axis_llr_tready;
  output logic [LlrAxisW-1:0] m_axis_llr_tdata;
  output logic [LlrAxisW/8-1:0] m_axis_llr_tkeep;
  output logic [UeW-1:0] m_axis_llr_tdest;
  output logic [LlrUserW-1:0] m_axis_llr_tuser;
  output logic m_axis_llr_tlast;
  output logic m_axis_tx_tvalid;
  input logic m_axis_tx_tready;
  output logic [AxisW-1:0] m_axis_tx_tdata;
  output logic [TxUserW-1:0] m_axis_tx_tuser;
  output logic m_axis_tx_tlast;
  input ilm_slot_t pending_slot;
  input ilm_slot_t active_slot;
  input ilm_slot_cfg_t pending_cfg;
  input ilm_slot_cfg_t active_cfg;
  output logic [4:0] pending_alloc_index;
  input ilm_alloc_t pending_alloc;
  output logic [4:0] active_alloc_index;
  input ilm_alloc_t active_alloc;
  input ilm_ue_totals_t ue_totals;
  input logic [TimeoutW-1:0] idle_timeout;
  input logic swap;
  output logic ce_first_beat;
  output logic active_done;
  output logic ce_valid;
  input logic ce_ready;
  output ilm_ce_beat_t ce_beat;
  output logic [QrLaneW-1:0] ce_lane;
  output logic vec_valid;
  output ilm_vec_beat_t vec_beat;
  output ilm_prefetch_t prefetch;
  output ilm_prefetch_t sfa_prefetch;
  output logic sfa_flush;
  output logic dl_mode;
  input ilm_cache_state_t sfa_cache;
  input ilm_cache_state_t llr_cache;
  input logic llr_valid;
  input ilm_llr_vec_t llr_vec;
  input logic tx_valid;
  input ilm_vec_beat_t tx_beat;
  output ilm_io_events_t events;

  ilm_io #(
      .Cfg     (Cfg),
      .AllocT  (ilm_alloc_t),
      .JobT    (ilm_job_t),
      .CeBeatT (ilm_ce_beat_t),
      .VecBeatT(ilm_vec_beat_t),
      .LlrVecT (ilm_llr_vec_t)
  ) u_io (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axis_ce_tvalid   (s_axis_ce_tvalid),
      .s_axis_ce_tready   (s_axis_ce_tready),
      .s_axis_ce_tdata    (s_axis_ce_tdata),
      .s_axis_ce_tuser    (s_axis_ce_tuser),
      .s_axis_ce_tlast    (s_axis_ce_tlast),
      .s_axis_rx_tvalid   (s_axis_rx_tvalid),
      .s_axis_rx_tready   (s_axis_rx_tready),
      .s_axis_rx_tdata    (s_axis_rx_tdata),
      .s_axis_rx_tuser    (s_axis_rx_tuser),
      .s_axis_rx_tlast    (s_axis_rx_tlast),
      .s_axis_dl_tvalid   (s_axis_dl_tvalid),
      .s_axis_dl_tready   (s_axis_dl_tready),
      .s_axis_dl_tdata    (s_axis_dl_tdata),
      .s_axis_dl_tuser    (s_axis_dl_tuser),
      .s_axis_dl_tlast    (s_axis_dl_tlast),
      .m_axis_llr_tvalid  (m_axis_llr_tvalid),
      .m_axis_llr_tready  (m_axis_llr_tready),
      .m_axis_llr_tdata   (m_axis_llr_tdata),
      .m_axis_llr_tkeep   (m_axis_llr_tkeep),
      .m_axis_llr_tdest   (m_axis_llr_tdest),
      .m_axis_llr_tuser   (m_axis_llr_tuser),
      .m_axis_llr_tlast   (m_axis_llr_tlast),
      .m_axis_tx_tvalid   (m_axis_tx_tvalid),
      .m_axis_tx_tready   (m_axis_tx_tready),
      .m_axis_tx_tdata    (m_axis_tx_tdata),
      .m_axis_tx_tuser    (m_axis_tx_tuser),
      .m_axis_tx_tlast    (m_axis_tx_tlast),
      .pending_slot       (pending_slot),
      .active_slot        (active_slot),
      .pending_cfg        (pending_cfg),
      .active_cfg         (active_cfg),
      .pending_alloc_index(pending_alloc_index),
      .pending_alloc      (pending_alloc),
      .active_alloc_index (active_alloc_index),
      .active_alloc       (active_alloc),
      .ue_totals          (ue_totals),
      .idle_timeout       (idle_timeout),
      .swap               (swap),
      .ce_first_beat      (ce_first_beat),
      .active_done        (active_done),
      .ce_valid           (ce_valid),
      .ce_ready           (ce_ready),
      .ce_beat            (ce_beat),
      .ce_lane            (ce_lane),
      .vec_valid          (vec_valid),
      .vec_beat           (vec_beat),
      .prefetch           (prefetch),
      .sfa_prefetch       (sfa_prefetch),
      .sfa_flush          (sfa_flush),
      .dl_mode            (dl_mode),
      .sfa_cache          (sfa_cache),
      .llr_cache          (llr_cache),
      .llr_valid          (llr_valid),
      .llr_vec            (llr_vec),
      .tx_valid           (tx_valid),
      .tx_beat            (tx_beat),
      .events             (events)
  );

endmodule
