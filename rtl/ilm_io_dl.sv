module ilm_io_dl
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter type AllocT,
    parameter type VecBeatT,
    parameter int unsigned CreditW = 8,
    localparam int unsigned DlAxisW = dl_axis_w(Cfg)
) (
    input logic clk,
    input logic rst_n,

    input  logic               s_axis_dl_tvalid,
    output logic               s_axis_dl_tready,
    input  logic [DlAxisW-1:0] s_axis_dl_tdata,
    input  logic [RxUserW-1:0] s_axis_dl_tuser,
    input  logic               s_axis_dl_tlast,

    input  ilm_slot_t                active_slot,
    output logic      [         4:0] active_alloc_index,
    input  AllocT                    active_alloc,
    input  logic      [TimeoutW-1:0] idle_timeout,
    input  logic                     swap,
    input  logic                     slot_start,

    output logic             vec_valid,
    output VecBeatT          vec_beat,
    output ilm_prefetch_t    prefetch,
    input  ilm_cache_state_t sfa_cache,

    input  logic [CreditW-1:0] credit_free,
    output logic               admit_valid,

    output ilm_io_events_t events
);

  localparam int unsigned Beats = beats_per_vector(Cfg);
  // the first group's precoder reaches the array up to StartupCycles after the swap, and the
  // data fifo holds every beat a line-rate source sends in that time, one per vector
  localparam int unsigned StartupCycles = ws_precoder_words(Cfg) + 8;
  localparam int unsigned DataDepth = (StartupCycles + VectorPeriod - 1) / VectorPeriod + 3;
  localparam int unsigned SymbolW = Cfg.layers * 2 * SampleW;
  localparam int unsigned TagDepth = DataDepth + 2;
  localparam int unsigned DataCountW = $clog2(DataDepth + 1);
  localparam int unsigned TagCountW = $clog2(TagDepth + 1);
  localparam int unsigned VectorLlrW = llr_total_w(Cfg);

  typedef struct packed {
    ilm_vec_tag_t          tag;
    logic [1:0]            drop;
    logic [VectorLlrW-1:0] llrs;
  } entry_t;

  logic                          data_push;
  logic         [   DlAxisW-1:0] data;
  logic                          data_pop;
  logic                          data_valid;
  logic         [DataCountW-1:0] data_count;
  logic                          tag_push;
  ilm_vec_tag_t                  tag;
  logic         [           1:0] tag_drop;
  entry_t                        tag_entry;
  logic                          tag_pop;
  logic                          tag_valid;
  logic         [ TagCountW-1:0] tag_count;
  logic                          allocated;
  logic                          last_vector;
  logic                          later_symbols;

  // the downlink slot ends on the transmit side, and credits are counted in beats, so the
  // allocation, llr count and uplink slot state are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          last_allocated;
  logic         [VectorLlrW-1:0] span_llrs;
  logic                          slot_done;
  logic                          slot_has_vectors;
  logic         [           3:0] admit_alloc;
  logic         [VectorLlrW-1:0] admit_llrs;
  /* verilator lint_on UNUSEDSIGNAL */

  ilm_io_frame #(
      .Cfg      (Cfg),
      .AllocT   (AllocT),
      .Downlink (1'b1),
      .DataDepth(DataDepth),
      .TagDepth (TagDepth)
  ) u_frame (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_tvalid     (s_axis_dl_tvalid),
      .s_axis_tready     (s_axis_dl_tready),
      .s_axis_tdata      (s_axis_dl_tdata),
      .s_axis_tuser      (s_axis_dl_tuser),
      .s_axis_tlast      (s_axis_dl_tlast),
      .active_slot       (active_slot),
      .active_alloc_index(active_alloc_index),
      .active_alloc      (active_alloc),
      .idle_timeout      (idle_timeout),
      .swap              (swap),
      .slot_start        (slot_start),
      .wait_turn         (1'b0),
      .prefetch          (prefetch),
      .data_push         (data_push),
      .data              (data),
      .data_pop          (data_pop),
      .data_count        (data_count),
      .tag_push          (tag_push),
      .tag               (tag),
      .tag_drop          (tag_drop),
      .tag_pop           (tag_pop),
      .tag_count         (tag_count),
      .allocated         (allocated),
      .last_vector       (last_vector),
      .last_allocated    (last_allocated),
      .later_symbols     (later_symbols),
      .span_llrs         (span_llrs),
      .slot_done         (slot_done),
      .slot_has_vectors  (slot_has_vectors),
      .events            (events)
  );

  // every subcarrier of a downlink symbol is sent, so a vector outside the allocations goes
  // through erased, with no group of its own

  always_comb begin
    tag_entry.tag = tag;
    tag_entry.tag.erased = tag.erased || !allocated;
    tag_entry.tag.unallocated = !allocated;
    tag_entry.tag.last_of_symbol = last_vector;
    tag_entry.tag.last_of_slot = last_vector && !later_symbols;
    if (!allocated) begin
      tag_entry.tag.first_of_group = 1'b0;
      tag_entry.tag.next_group = '0;
      tag_entry.tag.next_valid = 1'b0;
    end
    tag_entry.drop = tag_drop;
    tag_entry.llrs = VectorLlrW'(Beats);
  end

  ilm_io_admit #(
      .Cfg        (Cfg),
      .VecBeatT   (VecBeatT),
      .InW        (DlAxisW),
      .CreditW    (CreditW),
      .entry_t    (entry_t),
      .DataDepth  (DataDepth),
      .TagDepth   (TagDepth),
      .VectorBeats(1),
      .DataW      (SymbolW)
  ) u_admit (
      .clk          (clk),
      .rst_n        (rst_n),
      .data_push    (data_push),
      .data_in      (data),
      .data_pop     (data_pop),
      .data_valid   (data_valid),
      .data_count   (data_count),
      .tag_push     (tag_push),
      .tag_in       (tag_entry),
      .tag_pop      (tag_pop),
      .tag_valid    (tag_valid),
      .tag_count    (tag_count),
      .sfa_cache    (sfa_cache),
      .llr_cache    (sfa_cache),
      .credit_free  (credit_free),
      .slot_reserved(1'b1),
      .admit_valid  (admit_valid),
      .admit_alloc  (admit_alloc),
      .admit_llrs   (admit_llrs),
      .vec_valid    (vec_valid),
      .vec_beat     (vec_beat)
  );

`ifndef SYNTHESIS
  ilm_io_dl_slot_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_start |-> !tag_valid && !data_valid && data_count == '0);
  ilm_io_dl_no_drop :
  assert property (@(posedge clk) disable iff (!rst_n) tag_push |-> tag_drop == '0);
  ilm_io_dl_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      vec_valid |-> vec_beat.beat == '0 && vec_beat.last_beat);
`endif

endmodule
