module ilm_io
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter type AllocT,
    parameter type JobT,
    parameter type CeBeatT,
    parameter type VecBeatT,
    parameter type LlrVecT,
    localparam int unsigned AxisW = axis_w(Cfg),
    localparam int unsigned DlAxisW = dl_axis_w(Cfg),
    localparam int unsigned LlrAxisW = llr_axis_w(Cfg),
    localparam int unsigned QrLaneW = qr_lane_w(Cfg)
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

    input  logic               s_axis_dl_tvalid,
    output logic               s_axis_dl_tready,
    input  logic [DlAxisW-1:0] s_axis_dl_tdata,
    input  logic [RxUserW-1:0] s_axis_dl_tuser,
    input  logic               s_axis_dl_tlast,

    output logic                  m_axis_llr_tvalid,
    input  logic                  m_axis_llr_tready,
    output logic [  LlrAxisW-1:0] m_axis_llr_tdata,
    output logic [LlrAxisW/8-1:0] m_axis_llr_tkeep,
    output logic [       UeW-1:0] m_axis_llr_tdest,
    output logic [  LlrUserW-1:0] m_axis_llr_tuser,
    output logic                  m_axis_llr_tlast,

    output logic               m_axis_tx_tvalid,
    input  logic               m_axis_tx_tready,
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
    input  AllocT                         pending_alloc,
    output logic           [         4:0] active_alloc_index,
    input  AllocT                         active_alloc,
    input  ilm_ue_totals_t                ue_totals,
    input  logic           [TimeoutW-1:0] idle_timeout,
    input  logic                          swap,
    output logic                          ce_first_beat,
    output logic                          active_done,

    output logic                 ce_valid,
    input  logic                 ce_ready,
    output CeBeatT               ce_beat,
    output logic   [QrLaneW-1:0] ce_lane,

    output logic             vec_valid,
    output VecBeatT          vec_beat,
    output ilm_prefetch_t    prefetch,
    output ilm_prefetch_t    sfa_prefetch,
    output logic             sfa_flush,
    output logic             dl_mode,
    input  ilm_cache_state_t sfa_cache,
    input  ilm_cache_state_t llr_cache,
    input  logic             llr_valid,
    input  LlrVecT           llr_vec,
    input  logic             tx_valid,
    input  VecBeatT          tx_beat,

    output ilm_io_events_t events
);

  // The list detector holds more vectors in flight past 8 layers, so the LLR FIFO grows there to
  // keep admission at line rate.
  localparam int unsigned LlrFifoDepth = 128 * max2(1, Cfg.layers / 8);
  localparam int unsigned VectorLlrW = llr_total_w(Cfg);
  localparam int unsigned CreditW = $clog2(LlrFifoDepth * llr_per_beat(Cfg) + 1);
  localparam int unsigned TxFifoDepth = 12 * beats_per_vector(Cfg);
  localparam int unsigned TxCreditW = $clog2(TxFifoDepth + 1);

  // the scheduler shows the new active slot from the cycle after the swap
  logic slot_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_start <= 1'b0;
    end else begin
      slot_start <= swap;
    end
  end

  // direction of the datapath: a slot's downlink symbols, then its uplink symbols

  logic has_dl;
  logic dl_begin;
  logic dl_running;
  logic dl_last_written;
  logic dl_finish;
  logic dl_finish_q;
  logic dl_done;
  logic ul_start;
  logic ul_done;

  always_comb begin
    has_dl = 1'b0;
    for (int s = 0; s < NumSymbols; s++) begin
      has_dl = has_dl || active_slot.symbol_map[s] == ILM_SYM_DL;
    end
  end

  assign dl_begin  = slot_start && has_dl;
  assign dl_finish = dl_running && dl_last_written;
  assign dl_mode   = dl_begin || dl_running;
  // the uplink side starts a cycle after the array is flushed of downlink coefficients
  assign ul_start  = (slot_start && !has_dl) || dl_finish_q;
  assign sfa_flush = swap || dl_finish;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_running  <= 1'b0;
      dl_finish_q <= 1'b0;
      dl_done     <= 1'b1;
    end else begin
      dl_finish_q <= dl_finish;
      if (dl_begin) begin
        dl_running <= 1'b1;
      end else if (dl_finish) begin
        dl_running <= 1'b0;
      end
      if (swap) begin
        dl_done <= 1'b0;
      end else if ((slot_start && !has_dl) || dl_finish) begin
        dl_done <= 1'b1;
      end
    end
  end

  ilm_io_events_t ce_events;
  ilm_io_events_t rx_events;
  ilm_io_events_t dl_events;

  ilm_io_ce #(
      .Cfg    (Cfg),
      .AllocT (AllocT),
      .JobT   (JobT),
      .CeBeatT(CeBeatT)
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
      .ce_lane            (ce_lane),
      .events             (ce_events)
  );

  logic          [   CreditW-1:0] credit_free;
  logic                           slot_reserved;
  logic                           admit_valid;
  logic          [           3:0] admit_alloc;
  logic          [VectorLlrW-1:0] admit_llrs;
  logic                           slot_taken;
  logic                           slot_has_vectors;
  logic          [           4:0] rx_alloc_index;
  logic          [           4:0] dl_alloc_index;
  logic                           rx_vec_valid;
  VecBeatT                        rx_vec_beat;
  logic                           dl_vec_valid;
  VecBeatT                        dl_vec_beat;
  ilm_prefetch_t                  dl_prefetch;
  ilm_prefetch_t                  slot_prefetch;
  ilm_prefetch_t                  group_prefetch;
  logic          [ TxCreditW-1:0] tx_credit_free;
  logic                           dl_admit;

  assign active_alloc_index = dl_mode ? dl_alloc_index : rx_alloc_index;

  ilm_io_rx #(
      .Cfg     (Cfg),
      .AllocT  (AllocT),
      .VecBeatT(VecBeatT),
      .CreditW (CreditW)
  ) u_rx (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_rx_tvalid  (s_axis_rx_tvalid),
      .s_axis_rx_tready  (s_axis_rx_tready),
      .s_axis_rx_tdata   (s_axis_rx_tdata),
      .s_axis_rx_tuser   (s_axis_rx_tuser),
      .s_axis_rx_tlast   (s_axis_rx_tlast),
      .active_slot       (active_slot),
      .active_alloc_index(rx_alloc_index),
      .active_alloc      (active_alloc),
      .idle_timeout      (idle_timeout),
      .swap              (swap || dl_finish),
      .slot_start        (ul_start),
      .wait_turn         (dl_mode),
      .vec_valid         (rx_vec_valid),
      .vec_beat          (rx_vec_beat),
      .prefetch          (slot_prefetch),
      .group_prefetch    (group_prefetch),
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
      .Cfg    (Cfg),
      .LlrVecT(LlrVecT),
      .Depth  (LlrFifoDepth)
  ) u_llr (
      .clk              (clk),
      .rst_n            (rst_n),
      .swap             (swap),
      .slot_start       (ul_start),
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
      .active_done      (ul_done)
  );

  assign active_done = ul_done && dl_done;

  // downlink ports

  ilm_io_dl #(
      .Cfg     (Cfg),
      .AllocT  (AllocT),
      .VecBeatT(VecBeatT),
      .CreditW (TxCreditW)
  ) u_dl (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_dl_tvalid  (s_axis_dl_tvalid),
      .s_axis_dl_tready  (s_axis_dl_tready),
      .s_axis_dl_tdata   (s_axis_dl_tdata),
      .s_axis_dl_tuser   (s_axis_dl_tuser),
      .s_axis_dl_tlast   (s_axis_dl_tlast),
      .active_slot       (active_slot),
      .active_alloc_index(dl_alloc_index),
      .active_alloc      (active_alloc),
      .idle_timeout      (idle_timeout),
      .swap              (swap),
      .slot_start        (slot_start),
      .vec_valid         (dl_vec_valid),
      .vec_beat          (dl_vec_beat),
      .prefetch          (dl_prefetch),
      .sfa_cache         (sfa_cache),
      .credit_free       (tx_credit_free),
      .admit_valid       (dl_admit),
      .events            (dl_events)
  );

  ilm_io_tx #(
      .Cfg     (Cfg),
      .VecBeatT(VecBeatT),
      .Depth   (TxFifoDepth)
  ) u_tx (
      .clk             (clk),
      .rst_n           (rst_n),
      .dl_begin        (dl_begin),
      .admit_valid     (dl_admit),
      .credit_free     (tx_credit_free),
      .tx_valid        (tx_valid),
      .tx_beat         (tx_beat),
      .m_axis_tx_tvalid(m_axis_tx_tvalid),
      .m_axis_tx_tready(m_axis_tx_tready),
      .m_axis_tx_tdata (m_axis_tx_tdata),
      .m_axis_tx_tuser (m_axis_tx_tuser),
      .m_axis_tx_tlast (m_axis_tx_tlast),
      .last_written    (dl_last_written)
  );

  // the two directions never admit vectors in one cycle
  assign vec_valid = rx_vec_valid || dl_vec_valid;
  assign vec_beat = dl_vec_valid ? dl_vec_beat : rx_vec_beat;
  assign sfa_prefetch = dl_prefetch.valid ? dl_prefetch : slot_prefetch;
  assign prefetch = slot_prefetch.valid ? slot_prefetch : group_prefetch;

  // the estimate port wins when ports report in one cycle, then the uplink port
  always_comb begin
    events = dl_events;
    if (ce_events.framing) begin
      events = ce_events;
    end else if (rx_events.framing) begin
      events = rx_events;
    end
  end

`ifndef SYNTHESIS
  // each cache is asked for the slot's first group before any vector of the slot reaches it
  logic sfa_flush_q;
  logic ul_admitted;
  logic ul_prefetched;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfa_flush_q   <= 1'b0;
      ul_admitted   <= 1'b0;
      ul_prefetched <= 1'b0;
    end else begin
      sfa_flush_q <= sfa_flush;
      if (swap) begin
        ul_admitted   <= 1'b0;
        ul_prefetched <= 1'b0;
      end else begin
        ul_admitted   <= ul_admitted || rx_vec_valid;
        ul_prefetched <= ul_prefetched || slot_prefetch.valid;
      end
    end
  end

  ilm_io_one_direction :
  assert property (@(posedge clk) disable iff (!rst_n) !(rx_vec_valid && dl_vec_valid));
  ilm_io_prefetch_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(slot_prefetch.valid && dl_prefetch.valid));
  ilm_io_prefetch_kinds :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(slot_prefetch.valid && group_prefetch.valid));
  ilm_io_group_prefetch_uplink :
  assert property (@(posedge clk) disable iff (!rst_n) group_prefetch.valid |-> ul_admitted);
  ilm_io_dl_drained :
  assert property (@(posedge clk) disable iff (!rst_n) ul_start |-> !dl_running);
  ilm_io_tx_in_part :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid |-> dl_running);
  ilm_io_sfa_prefetch_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      sfa_prefetch.valid |-> sfa_flush_q && !sfa_flush && !vec_valid);
  ilm_io_llr_prefetch_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_prefetch.valid |-> !swap && !ul_admitted && !ul_prefetched && !rx_vec_valid);
  ilm_io_event_cause :
  assert property (@(posedge clk) disable iff (!rst_n) events.framing == (events.cause != ILM_FRM_NONE));
`endif

endmodule
