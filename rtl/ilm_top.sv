`include "ilm_typedef.svh"

module ilm_top
  import ilm_pkg::*;
#(
`ifdef ILM_CFG_IMPL
    parameter ilm_cfg_t Cfg = IlmCfgImpl,
`elsif ILM_CFG_WIDE
    parameter ilm_cfg_t Cfg = IlmCfgWide,
`else
    parameter ilm_cfg_t Cfg = IlmCfgRef,
`endif
    localparam int unsigned AxisW = axis_w(Cfg),
    localparam int unsigned DlAxisW = dl_axis_w(Cfg),
    localparam int unsigned LlrAxisW = llr_axis_w(Cfg)
) (
    input logic clk,
    input logic rst_n,

    input  logic               s_axis_ce_tvalid,
    output logic               s_axis_ce_tready,
    input  logic [AxisW-1:0]   s_axis_ce_tdata,
    input  logic [CeUserW-1:0] s_axis_ce_tuser,
    input  logic               s_axis_ce_tlast,

    input  logic               s_axis_rx_tvalid,
    output logic               s_axis_rx_tready,
    input  logic [AxisW-1:0]   s_axis_rx_tdata,
    input  logic [RxUserW-1:0] s_axis_rx_tuser,
    input  logic               s_axis_rx_tlast,

    input  logic               s_axis_dl_tvalid,
    output logic               s_axis_dl_tready,
    input  logic [DlAxisW-1:0] s_axis_dl_tdata,
    input  logic [RxUserW-1:0] s_axis_dl_tuser,
    input  logic               s_axis_dl_tlast,

    output logic                  m_axis_llr_tvalid,
    input  logic                  m_axis_llr_tready,
    output logic [LlrAxisW-1:0]   m_axis_llr_tdata,
    output logic [LlrAxisW/8-1:0] m_axis_llr_tkeep,
    output logic [UeW-1:0]        m_axis_llr_tdest,
    output logic [LlrUserW-1:0]   m_axis_llr_tuser,
    output logic                  m_axis_llr_tlast,

    output logic               m_axis_tx_tvalid,
    input  logic               m_axis_tx_tready,
    output logic [AxisW-1:0]   m_axis_tx_tdata,
    output logic [TxUserW-1:0] m_axis_tx_tuser,
    output logic               m_axis_tx_tlast,

    input  logic                psel,
    input  logic                penable,
    input  logic                pwrite,
    input  logic [ApbAddrW-1:0] paddr,
    input  logic [ApbDataW-1:0] pwdata,
    input  logic [3:0]          pstrb,
    input  logic [2:0]          pprot,
    output logic [ApbDataW-1:0] prdata,
    output logic                pready,
    output logic                pslverr,

    output logic irq
);

  `ILM_TYPEDEF_ALL(Cfg)

  localparam int unsigned QrLaneW = qr_lane_w(Cfg);
  localparam int unsigned WeightIncW = weight_inc_w(Cfg);

  logic rst_n_sync;

  ilm_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_n_sync)
  );

  // control plane

  logic                                 commit_req;
  logic [PageW-1:0]                     write_page;
  logic                                 write_page_valid;
  logic [NumPages-1:0]                  page_clear;
  logic [PageW-1:0]                     desc_rd_page;
  logic [3:0]                           desc_rd_index;
  ilm_desc_t                            desc_rd_data;
  ilm_slot_cfg_t     [NumPages-1:0]     page_cfg;
  ilm_page_e         [NumPages-1:0]     page_state;
  logic              [NumPages-1:0][TagW-1:0] page_tag;
  logic [TagW-1:0]                      next_tag;
  logic                                 tag_load;
  logic [TagW-1:0]                      tag_load_value;
  ilm_sched_events_t                    sched_events;
  ilm_io_events_t                       io_events;
  ilm_count_inc_t                       count_inc;
  logic [DeadlineW-1:0]                 deadline;
  logic [TimeoutW-1:0]                  idle_timeout;

  ilm_slot_t     pending_slot;
  ilm_slot_t     active_slot;
  ilm_slot_cfg_t pending_cfg;
  ilm_slot_cfg_t active_cfg;
  logic [4:0]    pending_alloc_index;
  ilm_alloc_t    pending_alloc;
  logic [4:0]    active_alloc_index;
  ilm_alloc_t    active_alloc;
  ilm_ue_totals_t ue_totals;
  logic          ce_first_beat;
  logic          retire;
  logic [SeqW-1:0] retire_seq;
  logic          active_done;
  logic          swap;
  logic          active_bank;

  ilm_regs #(
      .Cfg      (Cfg),
      .CountIncT(ilm_count_inc_t)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .irq             (irq),
      .commit_req      (commit_req),
      .write_page      (write_page),
      .write_page_valid(write_page_valid),
      .page_clear      (page_clear),
      .desc_rd_page    (desc_rd_page),
      .desc_rd_index   (desc_rd_index),
      .desc_rd_data    (desc_rd_data),
      .page_cfg        (page_cfg),
      .page_state      (page_state),
      .page_tag        (page_tag),
      .next_tag        (next_tag),
      .tag_load        (tag_load),
      .tag_load_value  (tag_load_value),
      .pending_slot    (pending_slot),
      .active_slot     (active_slot),
      .sched_events    (sched_events),
      .io_events       (io_events),
      .count_inc       (count_inc),
      .deadline        (deadline),
      .idle_timeout    (idle_timeout)
  );

  ilm_sched #(
      .Cfg   (Cfg),
      .AllocT(ilm_alloc_t)
  ) u_sched (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .commit_req         (commit_req),
      .write_page         (write_page),
      .write_page_valid   (write_page_valid),
      .page_clear         (page_clear),
      .desc_rd_page       (desc_rd_page),
      .desc_rd_index      (desc_rd_index),
      .desc_rd_data       (desc_rd_data),
      .page_cfg           (page_cfg),
      .page_state         (page_state),
      .page_tag           (page_tag),
      .next_tag           (next_tag),
      .tag_load           (tag_load),
      .tag_load_value     (tag_load_value),
      .deadline           (deadline),
      .events             (sched_events),
      .pending_slot       (pending_slot),
      .active_slot        (active_slot),
      .pending_cfg        (pending_cfg),
      .active_cfg         (active_cfg),
      .pending_alloc_index(pending_alloc_index),
      .pending_alloc      (pending_alloc),
      .active_alloc_index (active_alloc_index),
      .active_alloc       (active_alloc),
      .ue_totals          (ue_totals),
      .ce_first_beat      (ce_first_beat),
      .retire             (retire),
      .retire_seq         (retire_seq),
      .active_done        (active_done),
      .swap               (swap),
      .active_bank        (active_bank)
  );

  // weight engine

  logic           ce_valid;
  logic           ce_ready;
  ilm_ce_beat_t   ce_beat;
  logic [QrLaneW-1:0] ce_lane;
  logic           qr_valid;
  logic           qr_ready;
  ilm_qr_word_t   qr_word;
  logic           ws_write_valid;
  logic           ws_write_ready;
  ilm_ws_write_t  ws_write;
  logic           order_ws_valid;
  logic           order_ws_ready;
  ilm_ws_write_t  order_ws_write;
  logic           prec_ws_valid;
  logic           prec_ws_ready;
  ilm_ws_write_t  prec_ws_write;

  logic [Cfg.qr_lanes-1:0] rsqrt_req_valid;
  logic [Cfg.qr_lanes-1:0] rsqrt_req_ready;
  ilm_rsqrt_req_t [Cfg.qr_lanes-1:0] rsqrt_req;
  logic [Cfg.qr_lanes-1:0] rsqrt_rsp_valid;
  ilm_rsqrt_rsp_t rsqrt_rsp;

  logic [WeightIncW-1:0] qr_sat_inc;
  logic [WeightIncW-1:0] order_sat_inc;
  logic [prec_inc_w(Cfg)-1:0] prec_sat_inc;

  logic [Cfg.qr_lanes-1:0] lane_ce_valid;
  logic [Cfg.qr_lanes-1:0] lane_ce_ready;
  logic [Cfg.qr_lanes-1:0] lane_valid;
  logic [Cfg.qr_lanes-1:0] lane_ready;
  ilm_qr_word_t [Cfg.qr_lanes-1:0] lane_word;
  logic [Cfg.qr_lanes-1:0][IncW-1:0] lane_sat_inc;

  // each job's estimates go to the lane of the beat at the head
  for (genvar lane = 0; lane < Cfg.qr_lanes; lane++) begin : g_qr_lane
    assign lane_ce_valid[lane] = ce_valid && (ce_lane == QrLaneW'(lane));

    ilm_qr #(
        .Cfg    (Cfg),
        .CeBeatT(ilm_ce_beat_t),
        .QrWordT(ilm_qr_word_t)
    ) u_qr (
        .clk            (clk),
        .rst_n          (rst_n_sync),
        .ce_valid       (lane_ce_valid[lane]),
        .ce_ready       (lane_ce_ready[lane]),
        .ce_beat        (ce_beat),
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
    qr_sat_inc = '0;
    for (int lane = 0; lane < Cfg.qr_lanes; lane++) qr_sat_inc += WeightIncW'(lane_sat_inc[lane]);
  end

  logic         prec_qr_valid;
  logic         prec_qr_ready;
  ilm_qr_word_t prec_qr_word;

  ilm_qr_route #(
      .Cfg    (Cfg),
      .QrWordT(ilm_qr_word_t)
  ) u_qr_route (
      .clk       (clk),
      .rst_n     (rst_n_sync),
      .lane_valid(lane_valid),
      .lane_ready(lane_ready),
      .lane_word (lane_word),
      .ul_valid  (qr_valid),
      .ul_ready  (qr_ready),
      .ul_word   (qr_word),
      .dl_valid  (prec_qr_valid),
      .dl_ready  (prec_qr_ready),
      .dl_word   (prec_qr_word)
  );

  ilm_rsqrt #(
      .Requesters(Cfg.qr_lanes)
  ) u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n_sync),
      .req_valid(rsqrt_req_valid),
      .req_ready(rsqrt_req_ready),
      .req      (rsqrt_req),
      .rsp_valid(rsqrt_rsp_valid),
      .rsp      (rsqrt_rsp)
  );

  ilm_order #(
      .Cfg        (Cfg),
      .QrWordT    (ilm_qr_word_t),
      .WsWriteT   (ilm_ws_write_t),
      .OrderTokenT(ilm_order_token_t),
      .GroupRecT  (ilm_group_rec_t)
  ) u_order (
      .clk           (clk),
      .rst_n         (rst_n_sync),
      .qr_valid      (qr_valid),
      .qr_ready      (qr_ready),
      .qr_word       (qr_word),
      .ws_write_valid(order_ws_valid),
      .ws_write_ready(order_ws_ready),
      .ws_write      (order_ws_write),
      .sat_inc       (order_sat_inc)
  );

  ilm_prec #(
      .Cfg     (Cfg),
      .QrWordT (ilm_qr_word_t),
      .WsWriteT(ilm_ws_write_t),
      .PrecJobT(ilm_prec_job_t),
      .DlRecT  (ilm_dl_rec_t)
  ) u_prec (
      .clk           (clk),
      .rst_n         (rst_n_sync),
      .qr_valid      (prec_qr_valid),
      .qr_ready      (prec_qr_ready),
      .qr_word       (prec_qr_word),
      .power_limit   (pending_cfg.power_limit),
      .ws_write_valid(prec_ws_valid),
      .ws_write_ready(prec_ws_ready),
      .ws_write      (prec_ws_write),
      .sat_inc       (prec_sat_inc)
  );

  // downlink jobs come first in a slot, and whole jobs reach the store in sequence order
  ilm_ws_merge #(
      .Inputs  (2),
      .WsWriteT(ilm_ws_write_t)
  ) u_ws_merge (
      .clk       (clk),
      .rst_n     (rst_n_sync),
      .slot_start(swap),
      .in_valid  ({order_ws_valid, prec_ws_valid}),
      .in_ready  ({order_ws_ready, prec_ws_ready}),
      .in_data   ({order_ws_write, prec_ws_write}),
      .out_valid (ws_write_valid),
      .out_ready (ws_write_ready),
      .out_data  (ws_write)
  );

  // weight store

  logic        [WsReaders-1:0] ws_req_valid;
  logic        [WsReaders-1:0] ws_req_ready;
  ilm_ws_req_t [WsReaders-1:0] ws_req;
  logic        [WsReaders-1:0] ws_rsp_valid;
  ilm_ws_rsp_t [WsReaders-1:0] ws_rsp;

  ilm_wstore #(
      .Cfg     (Cfg),
      .WsWriteT(ilm_ws_write_t),
      .WsRspT  (ilm_ws_rsp_t)
  ) u_wstore (
      .clk        (clk),
      .rst_n      (rst_n_sync),
      .active_bank(active_bank),
      .write_valid(ws_write_valid),
      .write_ready(ws_write_ready),
      .write      (ws_write),
      .retire     (retire),
      .retire_seq (retire_seq),
      .req_valid  (ws_req_valid),
      .req_ready  (ws_req_ready),
      .req        (ws_req),
      .rsp_valid  (ws_rsp_valid),
      .rsp        (ws_rsp)
  );

  // datapath

  logic             vec_valid;
  ilm_vec_beat_t    vec_beat;
  ilm_prefetch_t    prefetch;
  ilm_prefetch_t    sfa_prefetch;
  logic             sfa_flush;
  logic             dl_mode;
  ilm_cache_state_t sfa_cache;
  ilm_cache_state_t llr_cache;
  logic             layer_valid;
  ilm_layer_vec_t   layer_vec;
  logic             llr_valid;
  ilm_llr_vec_t     llr_vec;
  logic [IncW-1:0]  sfa_sat_inc;
  logic [IncW-1:0]  llr_clip_inc;
  logic             tx_valid;
  ilm_vec_beat_t    tx_beat;
  logic [IncW-1:0]  tx_clip_inc;

  ilm_sfa #(
      .Cfg      (Cfg),
      .VecBeatT (ilm_vec_beat_t),
      .LayerVecT(ilm_layer_vec_t),
      .WsRspT   (ilm_ws_rsp_t),
      .GroupRecT(ilm_group_rec_t),
      .DlRecT   (ilm_dl_rec_t)
  ) u_sfa (
      .clk         (clk),
      .rst_n       (rst_n_sync),
      .flush       (sfa_flush),
      .dl_mode     (dl_mode),
      .dl_scale    (active_cfg.dl_scale),
      .prefetch    (sfa_prefetch),
      .cache_state (sfa_cache),
      .ws_req_valid(ws_req_valid[WsReadSfa]),
      .ws_req_ready(ws_req_ready[WsReadSfa]),
      .ws_req      (ws_req[WsReadSfa]),
      .ws_rsp_valid(ws_rsp_valid[WsReadSfa]),
      .ws_rsp      (ws_rsp[WsReadSfa]),
      .vec_valid   (vec_valid),
      .vec_beat    (vec_beat),
      .out_valid   (layer_valid),
      .out         (layer_vec),
      .sat_inc     (sfa_sat_inc),
      .tx_valid    (tx_valid),
      .tx_beat     (tx_beat),
      .tx_clip_inc (tx_clip_inc)
  );

  logic                           det_valid;
  logic           [          1:0] det_pair;
  ilm_det_vec_t                   det_vec;
  ilm_cand_t      [CandLanes-1:0] det_cand;
  logic           [     IncW-1:0] detect_sat_inc;

  // the list detector holds the terms ilm_llr needs, so its fill state gates admission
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
      .rst_n       (rst_n_sync),
      .swap        (swap),
      .prefetch    (prefetch),
      .cache_state (llr_cache),
      .ws_req_valid(ws_req_valid[WsReadChase]),
      .ws_req_ready(ws_req_ready[WsReadChase]),
      .ws_req      (ws_req[WsReadChase]),
      .ws_rsp_valid(ws_rsp_valid[WsReadChase]),
      .ws_rsp      (ws_rsp[WsReadChase]),
      .in_valid    (layer_valid),
      .in_vec      (layer_vec),
      .out_valid   (det_valid),
      .out_pair    (det_pair),
      .out_vec     (det_vec),
      .out_cand    (det_cand),
      .sat_inc     (detect_sat_inc)
  );

  ilm_llr #(
      .Cfg    (Cfg),
      .CandT  (ilm_cand_t),
      .DetVecT(ilm_det_vec_t),
      .DetRecT(ilm_det_rec_t),
      .LlrVecT(ilm_llr_vec_t)
  ) u_llr (
      .clk      (clk),
      .rst_n    (rst_n_sync),
      .llr_scale(active_cfg.llr_scale),
      .in_valid (det_valid),
      .in_pair  (det_pair),
      .in_vec   (det_vec),
      .in_cand  (det_cand),
      .out_valid(llr_valid),
      .out      (llr_vec),
      .clip_inc (llr_clip_inc)
  );

  ilm_io #(
      .Cfg     (Cfg),
      .AllocT  (ilm_alloc_t),
      .JobT    (ilm_job_t),
      .CeBeatT (ilm_ce_beat_t),
      .VecBeatT(ilm_vec_beat_t),
      .LlrVecT (ilm_llr_vec_t)
  ) u_io (
      .clk                (clk),
      .rst_n              (rst_n_sync),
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
      .events             (io_events)
  );

  // saturation counters

  always_comb begin
    count_inc = '0;
    count_inc.sfa_sat = sfa_sat_inc;
    count_inc.llr_clip = llr_clip_inc;
    count_inc.detect_sat = detect_sat_inc;
    count_inc.tx_clip = tx_clip_inc;
    count_inc.weight_sat = qr_sat_inc + order_sat_inc + WeightIncW'(prec_sat_inc);
  end

`ifndef SYNTHESIS
  // refill streams open at the weight store

  logic [WsReaders-1:0][1:0] refills_open;

  for (genvar port = 0; port < WsReaders; port++) begin : g_refill_count
    always_ff @(posedge clk or negedge rst_n_sync) begin
      if (!rst_n_sync) begin
        refills_open[port] <= '0;
      end else begin
        refills_open[port] <= refills_open[port] + 2'(ws_req_valid[port] && ws_req_ready[port])
            - 2'(ws_rsp_valid[port] && ws_rsp[port].last);
      end
    end
  end

  // the bank swap takes active_done as proof that no refill of the active slot is outstanding
  ilm_top_done_drained :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      active_done |-> ws_req_valid == '0 && refills_open == '0);

  // The scheduler's registered setting views equal page_cfg only because ilm_regs never writes a
  // committed page. The check sits here because the formal bench drives page_cfg freely.
  ilm_top_active_cfg :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      active_slot.valid |-> active_cfg == page_cfg[active_slot.page]);
  ilm_top_pending_cfg :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      pending_slot.valid |-> pending_cfg == page_cfg[pending_slot.page]);

  // WEIGHT_SAT increment against the flags raised in the cycle
  int unsigned weight_flags;
  logic        weight_source_over;

  always_comb begin
    weight_flags = 32'(order_sat_inc) + 32'(prec_sat_inc);
    weight_source_over = 32'(prec_sat_inc) > prec_sat_flags(Cfg);
    for (int lane = 0; lane < Cfg.qr_lanes; lane++) begin
      weight_flags += 32'(lane_sat_inc[lane]);
      weight_source_over |= 32'(lane_sat_inc[lane]) > qr_lane_sat_flags(Cfg);
    end
  end

  ilm_top_weight_sat_sources :
  assert property (@(posedge clk) disable iff (!rst_n_sync) !weight_source_over);
  ilm_top_weight_sat_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n_sync)
      32'(count_inc.weight_sat) == weight_flags);
`endif

endmodule
