module ilm_io
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef
) (
    input logic clk,
    input logic rst_n,

    input  logic               s_axis_ce_tvalid,
    output logic               s_axis_ce_tready,
    input  logic [  AxisW-1:0] s_axis_ce_tdata,
    input  logic [CeUserW-1:0] s_axis_ce_tuser,
    input  logic               s_axis_ce_tlast,

    input  logic               s_axis_rx_tvalid,
    output logic               s_axis_rx_tready,
    input  logic [  AxisW-1:0] s_axis_rx_tdata,
    input  logic [RxUserW-1:0] s_axis_rx_tuser,
    input  logic               s_axis_rx_tlast,

    // downlink port held closed in this build
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               s_axis_dl_tvalid,
    output logic               s_axis_dl_tready,
    input  logic [  AxisW-1:0] s_axis_dl_tdata,
    input  logic [RxUserW-1:0] s_axis_dl_tuser,
    input  logic               s_axis_dl_tlast,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                  m_axis_llr_tvalid,
    input  logic                  m_axis_llr_tready,
    output logic [  LlrAxisW-1:0] m_axis_llr_tdata,
    output logic [LlrAxisW/8-1:0] m_axis_llr_tkeep,
    output logic [       UeW-1:0] m_axis_llr_tdest,
    output logic [  LlrUserW-1:0] m_axis_llr_tuser,
    output logic                  m_axis_llr_tlast,

    output logic               m_axis_tx_tvalid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               m_axis_tx_tready,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [  AxisW-1:0] m_axis_tx_tdata,
    output logic [TxUserW-1:0] m_axis_tx_tuser,
    output logic               m_axis_tx_tlast,

    input  ilm_slot_t                     pending_slot,
    input  ilm_slot_t                     active_slot,
    // only sigma is read here, the rest of both configurations belongs to other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  ilm_slot_cfg_t                 pending_cfg,
    input  ilm_slot_cfg_t                 active_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           [         4:0] pending_alloc_index,
    input  ilm_alloc_t                    pending_alloc,
    output logic           [         4:0] active_alloc_index,
    input  ilm_alloc_t                    active_alloc,
    input  ilm_ue_totals_t                ue_totals,
    input  logic           [TimeoutW-1:0] idle_timeout,
    input  logic                          swap,
    output logic                          ce_first_beat,
    output logic                          active_done,

    output logic         ce_valid,
    input  logic         ce_ready,
    output ilm_ce_beat_t ce_beat,

    output logic             vec_valid,
    output ilm_vec_beat_t    vec_beat,
    output ilm_prefetch_t    prefetch,
    input  ilm_cache_state_t sfa_cache,
    input  ilm_cache_state_t llr_cache,
    input  logic             llr_valid,
    input  ilm_llr_vec_t     llr_vec,

    output ilm_io_events_t events
);

  localparam int unsigned LlrFifoDepth = 128;
  localparam int unsigned CreditW = $clog2(LlrFifoDepth * LlrPerBeat + 1);

  assign s_axis_dl_tready = 1'b0;
  assign m_axis_tx_tvalid = 1'b0;
  assign m_axis_tx_tdata  = '0;
  assign m_axis_tx_tuser  = '0;
  assign m_axis_tx_tlast  = 1'b0;

  // the scheduler shows the new active slot from the cycle after the swap
  logic slot_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_start <= 1'b0;
    end else begin
      slot_start <= swap;
    end
  end

  ilm_io_events_t ce_events;
  ilm_io_events_t rx_events;

  ilm_io_ce #(
      .Cfg(Cfg)
  ) u_ce (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axis_ce_tvalid   (s_axis_ce_tvalid),
      .s_axis_ce_tready   (s_axis_ce_tready),
      .s_axis_ce_tdata    (s_axis_ce_tdata),
      .s_axis_ce_tuser    (s_axis_ce_tuser),
      .s_axis_ce_tlast    (s_axis_ce_tlast),
      .pending_slot       (pending_slot),
      .pending_cfg        (pending_cfg),
      .pending_alloc_index(pending_alloc_index),
      .pending_alloc      (pending_alloc),
      .ce_first_beat      (ce_first_beat),
      .ce_valid           (ce_valid),
      .ce_ready           (ce_ready),
      .ce_beat            (ce_beat),
      .events             (ce_events)
  );

  logic [CreditW-1:0] credit_free;
  logic               slot_reserved;
  logic               admit_valid;
  logic [        3:0] admit_alloc;
  logic [        6:0] admit_llrs;
  logic               slot_taken;
  logic               slot_has_vectors;

  ilm_io_rx #(
      .Cfg    (Cfg),
      .CreditW(CreditW)
  ) u_rx (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_rx_tvalid  (s_axis_rx_tvalid),
      .s_axis_rx_tready  (s_axis_rx_tready),
      .s_axis_rx_tdata   (s_axis_rx_tdata),
      .s_axis_rx_tuser   (s_axis_rx_tuser),
      .s_axis_rx_tlast   (s_axis_rx_tlast),
      .active_slot       (active_slot),
      .active_alloc_index(active_alloc_index),
      .active_alloc      (active_alloc),
      .idle_timeout      (idle_timeout),
      .swap              (swap),
      .slot_start        (slot_start),
      .vec_valid         (vec_valid),
      .vec_beat          (vec_beat),
      .prefetch          (prefetch),
      .sfa_cache         (sfa_cache),
      .llr_cache         (llr_cache),
      .credit_free       (credit_free),
      .slot_reserved     (slot_reserved),
      .admit_valid       (admit_valid),
      .admit_alloc       (admit_alloc),
      .admit_llrs        (admit_llrs),
      .slot_taken        (slot_taken),
      .slot_has_vectors  (slot_has_vectors),
      .events            (rx_events)
  );

  ilm_io_llr #(
      .Cfg  (Cfg),
      .Depth(LlrFifoDepth)
  ) u_llr (
      .clk              (clk),
      .rst_n            (rst_n),
      .swap             (swap),
      .slot_start       (slot_start),
      .ue_totals        (ue_totals),
      .slot_taken       (slot_taken),
      .slot_has_vectors (slot_has_vectors),
      .admit_valid      (admit_valid),
      .admit_alloc      (admit_alloc),
      .admit_llrs       (admit_llrs),
      .credit_free      (credit_free),
      .slot_reserved    (slot_reserved),
      .llr_valid        (llr_valid),
      .llr_vec          (llr_vec),
      .m_axis_llr_tvalid(m_axis_llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .m_axis_llr_tdata (m_axis_llr_tdata),
      .m_axis_llr_tkeep (m_axis_llr_tkeep),
      .m_axis_llr_tdest (m_axis_llr_tdest),
      .m_axis_llr_tuser (m_axis_llr_tuser),
      .m_axis_llr_tlast (m_axis_llr_tlast),
      .active_done      (active_done)
  );

  // the estimate port wins when both ports report in one cycle
  assign events = ce_events.framing ? ce_events : rx_events;

`ifndef SYNTHESIS
  ilm_io_dl_closed :
  assert property (@(posedge clk) disable iff (!rst_n) !s_axis_dl_tready && !m_axis_tx_tvalid);
  ilm_io_event_cause :
  assert property (@(posedge clk) disable iff (!rst_n) events.framing == (events.cause != ILM_FRM_NONE));
`endif

endmodule
