`include "ilm_typedef.svh"

module ilm_io_frame_syn
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgImpl,
    parameter bit Downlink = 1'b0,
    parameter int unsigned DataDepth = 8,
    parameter int unsigned TagDepth = 10
) (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tuser,
    s_axis_tlast,
    active_slot,
    active_alloc_index,
    active_alloc,
    idle_timeout,
    swap,
    slot_start,
    wait_turn,
    prefetch,
    data_push,
    data,
    data_pop,
    data_count,
    tag_push,
    tag,
    tag_drop,
    tag_pop,
    tag_count,
    allocated,
    last_vector,
    last_allocated,
    later_symbols,
    span_llrs,
    slot_done,
    slot_has_vectors,
    events
);

  `ILM_TYPEDEF_ALL(Cfg)

  localparam int unsigned InW = Downlink ? dl_axis_w(Cfg) : axis_w(Cfg);
  localparam int unsigned VectorLlrW = llr_total_w(Cfg);
  localparam int unsigned DataCountW = $clog2(DataDepth + 1);
  localparam int unsigned TagCountW = $clog2(TagDepth + 1);

  input logic clk;
  input logic rst_n;
  input logic s_axis_tvalid;
  output logic s_axis_tready;
  input logic [InW-1:0] s_axis_tdata;
  input logic [RxUserW-1:0] s_axis_tuser;
  input logic s_axis_tlast;
  input ilm_slot_t active_slot;
  output logic [4:0] active_alloc_index;
  input ilm_alloc_t active_alloc;
  input logic [TimeoutW-1:0] idle_timeout;
  input logic swap;
  input logic slot_start;
  input logic wait_turn;
  output ilm_prefetch_t prefetch;
  output logic data_push;
  output logic [InW-1:0] data;
  input logic data_pop;
  input logic [DataCountW-1:0] data_count;
  output logic tag_push;
  output ilm_vec_tag_t tag;
  output logic [1:0] tag_drop;
  input logic tag_pop;
  input logic [TagCountW-1:0] tag_count;
  output logic allocated;
  output logic last_vector;
  output logic last_allocated;
  output logic later_symbols;
  output logic [VectorLlrW-1:0] span_llrs;
  output logic slot_done;
  output logic slot_has_vectors;
  output ilm_io_events_t events;

  ilm_io_frame #(
      .Cfg      (Cfg),
      .AllocT   (ilm_alloc_t),
      .Downlink (Downlink),
      .DataDepth(DataDepth),
      .TagDepth (TagDepth)
  ) u_io_frame (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_tvalid     (s_axis_tvalid),
      .s_axis_tready     (s_axis_tready),
      .s_axis_tdata      (s_axis_tdata),
      .s_axis_tuser      (s_axis_tuser),
      .s_axis_tlast      (s_axis_tlast),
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
      .slot_done         (slot_done),
      .slot_has_vectors  (slot_has_vectors),
      .events            (events)
  );

endmodule
