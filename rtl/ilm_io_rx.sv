module ilm_io_rx
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter type AllocT,
    parameter type VecBeatT,
    parameter int unsigned CreditW = 12,
    localparam int unsigned AxisW = axis_w(Cfg),
    localparam int unsigned VectorLlrW = llr_total_w(Cfg)
) (
    input logic clk,
    input logic rst_n,

    input  logic               s_axis_rx_tvalid,
    output logic               s_axis_rx_tready,
    input  logic [  AxisW-1:0] s_axis_rx_tdata,
    input  logic [RxUserW-1:0] s_axis_rx_tuser,
    input  logic               s_axis_rx_tlast,

    input  ilm_slot_t                active_slot,
    output logic      [         4:0] active_alloc_index,
    input  AllocT                    active_alloc,
    input  logic      [TimeoutW-1:0] idle_timeout,
    input  logic                     swap,
    input  logic                     slot_start,
    input  logic                     wait_turn,

    output logic             vec_valid,
    output VecBeatT          vec_beat,
    output ilm_prefetch_t    prefetch,
    output ilm_prefetch_t    group_prefetch,
    input  ilm_cache_state_t sfa_cache,
    input  ilm_cache_state_t llr_cache,

    input  logic [   CreditW-1:0] credit_free,
    input  logic                  slot_reserved,
    output logic                  admit_valid,
    output logic [           3:0] admit_alloc,
    output logic [VectorLlrW-1:0] admit_llrs,

    output logic           slot_taken,
    output logic           slot_has_vectors,
    output ilm_io_events_t events
);

  localparam int unsigned Beats = beats_per_vector(Cfg);
  // The first group's terms reach both caches up to StartupCycles after the swap, each reader
  // on its own weight-store port. The data fifo holds every beat a line-rate source sends in
  // that time, so the slot starts at line rate.
  localparam int unsigned CombinerWords = ws_filter_words(Cfg) + 1;
  localparam int unsigned DetectorWords = ws_feedback_words(Cfg) + ws_record_words(Cfg);
  localparam int unsigned StartupCycles =
      (CombinerWords > DetectorWords ? CombinerWords : DetectorWords) + 8;
  localparam int unsigned StartupBeats = (StartupCycles * Beats + VectorPeriod - 1) / VectorPeriod;
  localparam int unsigned DataDepth = StartupBeats + 2 * Beats + 2;
  localparam int unsigned TagDepth = (DataDepth + Beats - 1) / Beats + 2;
  localparam int unsigned DataCountW = $clog2(DataDepth + 1);
  localparam int unsigned TagCountW = $clog2(TagDepth + 1);

  typedef struct packed {
    ilm_vec_tag_t          tag;
    logic [1:0]            drop;
    logic [VectorLlrW-1:0] llrs;
  } entry_t;

  logic                          data_push;
  logic         [     AxisW-1:0] data;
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
  logic                          last_allocated;
  logic                          later_symbols;
  logic         [VectorLlrW-1:0] span_llrs;

  // only the downlink side reads these, to mark its unallocated and last vectors
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          allocated;
  logic                          last_vector;
  /* verilator lint_on UNUSEDSIGNAL */

  ilm_io_frame #(
      .Cfg      (Cfg),
      .AllocT   (AllocT),
      .Downlink (1'b0),
      .DataDepth(DataDepth),
      .TagDepth (TagDepth)
  ) u_frame (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_tvalid     (s_axis_rx_tvalid),
      .s_axis_tready     (s_axis_rx_tready),
      .s_axis_tdata      (s_axis_rx_tdata),
      .s_axis_tuser      (s_axis_rx_tuser),
      .s_axis_tlast      (s_axis_rx_tlast),
      .active_slot       (active_slot),
      .active_alloc_index(active_alloc_index),
      .active_alloc      (active_alloc),
      .idle_timeout      (idle_timeout),
      .swap              (swap),
      .slot_start        (slot_start),
      .wait_turn         (wait_turn),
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
      .slot_done         (slot_taken),
      .slot_has_vectors  (slot_has_vectors),
      .events            (events)
  );

  // uplink symbols end at their last allocated vector

  always_comb begin
    tag_entry.tag = tag;
    tag_entry.tag.last_of_symbol = last_allocated;
    tag_entry.tag.last_of_slot = last_allocated && !later_symbols;
    tag_entry.drop = tag_drop;
    tag_entry.llrs = span_llrs;
  end

  ilm_io_admit #(
      .Cfg      (Cfg),
      .VecBeatT (VecBeatT),
      .CreditW  (CreditW),
      .entry_t  (entry_t),
      .DataDepth(DataDepth),
      .TagDepth (TagDepth)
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
      .llr_cache    (llr_cache),
      .credit_free  (credit_free),
      .slot_reserved(slot_reserved),
      .admit_valid  (admit_valid),
      .admit_alloc  (admit_alloc),
      .admit_llrs   (admit_llrs),
      .vec_valid    (vec_valid),
      .vec_beat     (vec_beat)
  );

  // The list detector is asked for the next group as soon as a group's first vector leaves here.
  // Its fill would otherwise wait for that vector to cross the combining array, and a 16-layer
  // fill does not then end within the group.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_prefetch <= '0;
    end else begin
      group_prefetch.valid <= vec_valid && vec_beat.beat == '0 && !swap
          && vec_beat.tag.first_of_group && vec_beat.tag.next_valid
          && vec_beat.tag.next_group != vec_beat.tag.group;
      group_prefetch.group <= vec_beat.tag.next_group;
    end
  end

`ifndef SYNTHESIS
  ilm_io_rx_slot_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_start |-> !tag_valid && !data_valid && data_count == '0);
`endif

endmodule
