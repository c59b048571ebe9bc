module ilm_io_frame_walk
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter type AllocT,
    parameter bit Downlink = 1'b0,
    localparam int unsigned VectorLlrW = llr_total_w(Cfg)
) (
    input logic clk,
    input logic rst_n,

    // reads the slot's tag, map, group size and allocation range only
    /* verilator lint_off UNUSEDSIGNAL */
    input  ilm_slot_t                      active_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic          [           4:0] active_alloc_index,
    input  AllocT                          active_alloc,
    input  logic                           slot_start,
    output logic          [NumSymbols-1:0] start_mask,
    output ilm_prefetch_t                  prefetch,

    input logic pos_beat,
    input logic pos_advance,
    input logic pos_jump,
    input logic pos_reset,

    input  logic         [SymW-1:0] tag_symbol,
    input  logic                    tag_erased,
    output ilm_vec_tag_t            tag,

    output logic [           1:0] beat_index,
    output logic                  walk_end,
    output logic                  allocated,
    output logic                  last_vector,
    output logic                  last_allocated,
    output logic                  later_symbols,
    output logic [VectorLlrW-1:0] span_llrs,
    output logic                  slot_has_vectors,

    // framing state, read by the assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic symbol_head,
    input logic alloc_owned,
    input logic slot_open
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned Beats = Downlink ? 1 : beats_per_vector(Cfg);
  localparam int unsigned Prbs = Cfg.prbs;
  localparam logic [3:0] LastSc = 4'(ScPerPrb - 1);
  localparam ilm_sym_e SymbolKind = Downlink ? ILM_SYM_DL : ILM_SYM_UL;

  typedef struct packed {
    logic [VectorLlrW-1:0] llrs;
    logic [PrbW-1:0]       prb_start;
    logic [PrbW-1:0]       prb_end;
    logic [GroupW-1:0]     group_first;
    logic [GroupW-1:0]     group_last;
  } span_t;

  // a span keeps the few allocation fields that the walk needs
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic span_t to_span(AllocT alloc);
    span_t span;
    span.prb_start = alloc.prb_start;
    span.prb_end = alloc.prb_start + alloc.prb_count;
    span.group_first = alloc.group_first;
    span.group_last = alloc.group_first + alloc.group_count - 1'b1;
    span.llrs = alloc.llr_total;
    return span;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // slot parameters

  logic  [      TagW-1:0] slot_tag;
  logic  [NumSymbols-1:0] symbol_mask;
  logic  [           4:0] alloc_end;
  logic  [           4:0] first_index;
  span_t                  first_span;
  logic                   has_groups;
  logic  [           1:0] group_shift;
  logic  [           1:0] start_shift;
  logic  [           4:0] start_first;
  logic  [           4:0] start_end;

  always_comb begin
    for (int s = 0; s < NumSymbols; s++) begin
      start_mask[s] = active_slot.symbol_map[s] == SymbolKind;
    end
    case (active_slot.group_size)
      3'd2: start_shift = 2'd1;
      3'd4: start_shift = 2'd2;
      default: start_shift = 2'd0;
    endcase
  end

  // downlink allocations come first in the slot's table, uplink ones from ul_alloc_first
  assign start_first = Downlink ? '0 : active_slot.ul_alloc_first;
  assign start_end   = Downlink ? active_slot.ul_alloc_first : active_slot.alloc_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_tag <= '0;
      symbol_mask <= '0;
      alloc_end <= '0;
      first_index <= '0;
      first_span <= '0;
      has_groups <= 1'b0;
      group_shift <= '0;
    end else if (slot_start) begin
      slot_tag <= active_slot.tag;
      symbol_mask <= start_mask;
      alloc_end <= start_end;
      first_index <= start_first;
      first_span <= to_span(active_alloc);
      has_groups <= start_first < start_end;
      group_shift <= start_shift;
    end
  end

  assign prefetch.valid   = slot_start && start_mask != '0 && start_first < start_end;
  assign prefetch.group   = active_alloc.group_first;
  assign slot_has_vectors = has_groups && symbol_mask != '0;

  // position

  logic  [  PrbW-1:0] prb;
  logic  [       3:0] sc_in_prb;
  logic  [   ScW-1:0] sc;
  // group_first of the current span is never needed, only that of the first and next spans
  /* verilator lint_off UNUSEDSIGNAL */
  span_t              cur;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               cur_valid;
  logic  [       3:0] cur_index;
  logic  [       4:0] next_index;
  logic               next_exists;
  span_t              next_span;
  logic  [GroupW-1:0] group;

  assign active_alloc_index = slot_start ? start_first : next_index;
  assign next_exists = next_index < alloc_end;
  assign next_span = to_span(active_alloc);
  assign walk_end = prb == PrbW'(Prbs);
  assign allocated = cur_valid && prb >= cur.prb_start;
  assign last_vector = prb == PrbW'(Prbs - 1) && sc_in_prb == LastSc;
  assign last_allocated = prb == cur.prb_end - 1'b1 && sc_in_prb == LastSc && !next_exists;
  assign later_symbols = (symbol_mask >> tag_symbol >> 1) != '0;
  assign span_llrs = cur.llrs;
  assign group = GroupW'(prb >> group_shift);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prb <= '0;
      sc_in_prb <= '0;
      beat_index <= '0;
      sc <= '0;
      cur <= '0;
      cur_valid <= 1'b0;
      cur_index <= '0;
      next_index <= '0;
    end else if (slot_start) begin
      prb <= '0;
      sc_in_prb <= '0;
      beat_index <= '0;
      sc <= '0;
      cur <= to_span(active_alloc);
      cur_valid <= start_first < start_end;
      cur_index <= start_first[3:0];
      next_index <= start_first + 1'b1;
    end else begin
      unique case (1'b1)
        pos_beat: beat_index <= beat_index + 1'b1;
        pos_advance: begin
          beat_index <= '0;
          sc <= sc + 1'b1;
          if (sc_in_prb == LastSc) begin
            sc_in_prb <= '0;
            prb <= prb + 1'b1;
            if (cur_valid && prb + 1'b1 == cur.prb_end) begin
              cur_valid <= next_exists;
              if (next_exists) begin
                cur <= next_span;
                cur_index <= next_index[3:0];
                next_index <= next_index + 1'b1;
              end
            end
          end else begin
            sc_in_prb <= sc_in_prb + 1'b1;
          end
        end
        pos_jump: begin
          beat_index <= '0;
          sc_in_prb  <= '0;
          if (cur_valid) begin
            prb <= cur.prb_start;
            sc  <= ScW'({cur.prb_start, 3'b000}) + ScW'({cur.prb_start, 2'b00});
          end else begin
            prb <= PrbW'(Prbs);
          end
        end
        pos_reset: begin
          prb <= '0;
          sc_in_prb <= '0;
          beat_index <= '0;
          sc <= '0;
          cur <= first_span;
          cur_valid <= has_groups;
          cur_index <= first_index[3:0];
          next_index <= first_index + 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  // vector tag

  always_comb begin
    tag = '0;
    tag.dir = Downlink ? ILM_DIR_DL : ILM_DIR_UL;
    tag.slot_tag = slot_tag;
    tag.symbol = tag_symbol;
    tag.sc = sc;
    tag.group = group;
    tag.alloc = cur_index;
    tag.first_of_group = sc_in_prb == '0 && (prb & ((PrbW'(1) << group_shift) - 1'b1)) == '0;
    if (group != cur.group_last) begin
      tag.next_group = group + 1'b1;
      tag.next_valid = 1'b1;
    end else if (next_exists) begin
      tag.next_group = next_span.group_first;
      tag.next_valid = 1'b1;
    end else if (later_symbols) begin
      tag.next_group = first_span.group_first;
      tag.next_valid = 1'b1;
    end
    tag.erased = tag_erased;
  end

`ifndef SYNTHESIS
  ilm_io_frame_walk_one_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(pos_beat) + 32'(pos_advance) + 32'(pos_jump) + 32'(pos_reset) <= 1);
  // the first beat of a symbol is taken at the symbol's first vector, which is never its last
  ilm_io_frame_walk_head_at_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      symbol_head |-> prb == '0 && sc_in_prb == '0 && beat_index == '0);
  // the allocation read port belongs to the uplink side once the downlink side waits for the
  // next swap, and to the downlink side while the uplink side waits its turn
  ilm_io_frame_walk_alloc_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !slot_start && alloc_owned && cur_valid && next_exists
      |-> next_span.prb_start >= cur.prb_end);
  // Each allocation the walk takes is in range and aligned to the group size. A slot with no
  // symbol of this direction can leave an entry of the other direction or none in cur.
  ilm_io_frame_walk_alloc_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      !slot_start && cur_valid && slot_open
      |-> cur.prb_start < cur.prb_end && cur.prb_end <= PrbW'(Prbs)
      && (cur.prb_start & ((PrbW'(1) << group_shift) - 1'b1)) == '0
      && ((cur.prb_end & ((PrbW'(1) << group_shift) - 1'b1)) == '0 || cur.prb_end == PrbW'(Prbs)));
  ilm_io_frame_walk_alloc_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      !slot_start && cur_valid |-> next_index <= alloc_end);
  ilm_io_frame_walk_prb_range :
  assert property (@(posedge clk) disable iff (!rst_n) prb <= PrbW'(Prbs));
  if (Beats == 1) begin : g_one_beat
    ilm_io_frame_walk_one_beat :
    assert property (@(posedge clk) disable iff (!rst_n) beat_index == '0);
  end
`endif

endmodule
