`include "ilm_typedef.svh"

module ilm_formal_walk
  import ilm_pkg::*;
  import ilm_formal_pkg::*;
#(
    parameter ilm_cfg_t Cfg = FormalCfg,
    parameter bit Downlink = 1'b0
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  ilm_formal_walk_stim_t stim,
    output logic                  table_ok,
    output logic                  named_ok,
    output logic                  after_ok,
    output logic                  walk_ok,
    output logic                  hold_index_ok,
    output logic                  hold_sos_ok
);

  `ILM_TYPEDEF_ALL(Cfg)

  localparam int unsigned InW = Downlink ? dl_axis_w(Cfg) : axis_w(Cfg);
  localparam int unsigned DataCountW = $clog2(FormalDataDepth + 1);
  localparam int unsigned TagCountW = $clog2(FormalTagDepth + 1);

  // slot and allocation table, taken at a swap while the walk is idle

  ilm_slot_t                              active_slot;
  ilm_formal_span_t [FormalAllocs-1:0]    spans;
  logic                                   swap;
  logic                                   swap_q;
  logic                                   slot_start;
  logic             [               1:0]  shift;
  logic             [               4:0]  active_alloc_index;
  ilm_alloc_t                             active_alloc;

  assign swap = stim.swap && u_frame.remaining == '0 && !slot_start;
  assign slot_start = stim.slot_start && swap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_q <= 1'b0;
      active_slot <= '0;
      spans <= '0;
    end else begin
      swap_q <= swap;
      if (swap) begin
        active_slot.alloc_count <= 5'(stim.alloc_count);
        active_slot.ul_alloc_first <= 5'(stim.ul_alloc_first);
        active_slot.group_size <= stim.group_size;
        active_slot.symbol_map <= stim.symbol_map;
        spans <= stim.spans;
      end
    end
  end

  always_comb begin
    case (active_slot.group_size)
      3'd2: shift = 2'd1;
      3'd4: shift = 2'd2;
      default: shift = 2'd0;
    endcase
  end

  // the scheduler's expansion of a table entry, and '0 past the slot's count
  always_comb begin
    ilm_formal_span_t span;
    logic [PrbW-1:0] mask;
    span = spans[active_alloc_index[1:0]];
    mask = PrbW'((1 << shift) - 1);
    active_alloc = '0;
    if (active_alloc_index < active_slot.alloc_count) begin
      active_alloc.valid = 1'b1;
      active_alloc.prb_start = PrbW'(span.start);
      active_alloc.prb_count = PrbW'(span.count);
      active_alloc.group_first = GroupW'(PrbW'(span.start) >> shift);
      active_alloc.group_count = GroupW'((PrbW'(span.count) + mask) >> shift);
    end
  end

  // the commit checks: spans in range, aligned to the group size, each direction's spans in
  // PRB order without overlap
  always_comb begin
    logic [2:0] mask;
    mask = 3'((1 << shift) - 1);
    table_ok = active_slot.alloc_count <= 5'(FormalAllocs) &&
        active_slot.ul_alloc_first <= active_slot.alloc_count;
    for (int a = 0; a < FormalAllocs; a++) begin
      if (5'(a) < active_slot.alloc_count) begin
        table_ok &= spans[a].count != '0 && 4'(spans[a].start) + 4'(spans[a].count) <= 4'(Cfg.prbs);
        table_ok &= (3'(spans[a].start) & mask) == '0;
        table_ok &= (spans[a].count & mask) == '0 ||
            4'(spans[a].start) + 4'(spans[a].count) == 4'(Cfg.prbs);
      end
      if (a + 1 < FormalAllocs && 5'(a + 1) < active_slot.alloc_count &&
          5'(a + 1) != active_slot.ul_alloc_first) begin
        table_ok &= 4'(spans[a+1].start) >= 4'(spans[a].start) + 4'(spans[a].count);
      end
    end
  end

  // admission fifos that take their heads at any time

  logic                  data_push;
  logic                  data_pop;
  logic [DataCountW-1:0] data_count;
  logic                  tag_push;
  logic                  tag_pop;
  logic [ TagCountW-1:0] tag_count;

  assign data_pop = stim.data_pop && data_count != '0;
  assign tag_pop  = stim.tag_pop && tag_count != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_count <= '0;
      tag_count  <= '0;
    end else begin
      data_count <= data_count + DataCountW'(data_push) - DataCountW'(data_pop);
      tag_count  <= tag_count + TagCountW'(tag_push) - TagCountW'(tag_pop);
    end
  end

  // the walk under proof

  // the beats' data, drop counts and events are not read by the rule
  // verilator lint_off UNUSEDSIGNAL
  logic                 s_axis_tready;
  logic [      InW-1:0] data;
  logic [          1:0] tag_drop;
  logic                 last_vector;
  logic [llr_total_w(Cfg)-1:0] span_llrs;
  logic                 slot_done;
  logic                 slot_has_vectors;
  ilm_io_events_t       events;
  // verilator lint_on UNUSEDSIGNAL
  ilm_prefetch_t        prefetch;
  ilm_vec_tag_t         tag;
  logic                 allocated;
  logic                 last_allocated;
  logic                 later_symbols;

  ilm_io_frame #(
      .Cfg      (Cfg),
      .AllocT   (ilm_alloc_t),
      .Downlink (Downlink),
      .DataDepth(FormalDataDepth),
      .TagDepth (FormalTagDepth)
  ) u_frame (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_tvalid     (stim.valid),
      .s_axis_tready     (s_axis_tready),
      .s_axis_tdata      ('0),
      .s_axis_tuser      (stim.user),
      .s_axis_tlast      (stim.last),
      .active_slot       (active_slot),
      .active_alloc_index(active_alloc_index),
      .active_alloc      (active_alloc),
      .idle_timeout      (TimeoutW'(stim.timeout)),
      .swap              (swap),
      .slot_start        (slot_start),
      .wait_turn         (stim.wait_turn),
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

  // groups named to the caches since the slot started, as the walk's own assertions count them

  logic              arrival;
  logic              opens;
  logic              names;
  logic              slot_last;
  logic              arrived;
  logic [GroupW-1:0] arrived_group;
  logic              named;
  logic [GroupW-1:0] named_group;
  logic              last_arrived;

  assign arrival = tag_push && allocated;
  assign opens = arrival && (!arrived || tag.group != arrived_group);
  assign names = opens && tag.next_valid && tag.next_group != tag.group;
  assign slot_last = arrival && last_allocated && !later_symbols;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrived <= 1'b0;
      arrived_group <= '0;
      named <= 1'b0;
      named_group <= '0;
      last_arrived <= 1'b0;
    end else if (slot_start) begin
      arrived <= 1'b0;
      named <= prefetch.valid;
      named_group <= prefetch.group;
      last_arrived <= 1'b0;
    end else begin
      if (arrival) begin
        arrived <= 1'b1;
        arrived_group <= tag.group;
      end
      if (names) begin
        named <= 1'b1;
        named_group <= tag.next_group;
      end
      if (slot_last) begin
        last_arrived <= 1'b1;
      end
    end
  end

  assign named_ok = !slot_last || (!names && named && named_group == tag.group);
  assign after_ok = !arrival || !last_arrived;

  // lemmas: the walk's position against the table, and the group the caches expect next

  localparam logic [2:0] FrameSeek = 3'd0;
  localparam logic [2:0] FrameHead = 3'd1;
  localparam logic [2:0] FrameData = 3'd2;
  localparam logic [2:0] FrameDiscard = 3'd3;
  localparam logic [2:0] FrameFill = 3'd4;
  localparam logic [2:0] FrameWait = 3'd5;
  localparam logic [1:0] FillIndex = 2'd1;
  localparam logic [1:0] FillClose = 2'd2;

  function automatic logic [GroupW-1:0] group_of(logic [PrbW-1:0] prb, logic [1:0] by);
    return GroupW'(prb >> by);
  endfunction

  function automatic logic [SymW-1:0] lowest(logic [NumSymbols-1:0] mask);
    lowest = '0;
    for (int k = NumSymbols - 1; k >= 0; k--) begin
      if (mask[k]) begin
        lowest = SymW'(k);
      end
    end
  endfunction

  logic [NumSymbols-1:0] start_mask;
  logic [           4:0] start_first;
  logic [           4:0] start_end;
  ilm_alloc_t            first_alloc;
  ilm_alloc_t            cur_alloc;
  logic                  in_symbol;
  logic [      SymW-1:0] cur_symbol;
  logic                  later;
  logic                  later_left;
  logic                  here;
  logic [    GroupW-1:0] here_group;
  logic [    GroupW-1:0] here_next;
  logic [    GroupW-1:0] ahead_group;
  logic                  ahead;
  logic                  passed;
  logic                  group_start;
  logic                  at_first;
  logic [    GroupW-1:0] before_group;
  logic [    GroupW-1:0] expect_group;
  logic                  slot_ok;
  logic [      PrbW-1:0] last_end;
  logic [      PrbW-1:0] before_end;
  logic                  position_ok;
  logic                  observer_ok;

  always_comb begin
    for (int k = 0; k < NumSymbols; k++) begin
      start_mask[k] = active_slot.symbol_map[k] == (Downlink ? ILM_SYM_DL : ILM_SYM_UL);
    end
  end

  assign start_first = Downlink ? '0 : active_slot.ul_alloc_first;
  assign start_end = Downlink ? active_slot.ul_alloc_first : active_slot.alloc_count;

  // the table entries at the first and current indices, as the scheduler expands them
  always_comb begin
    logic [PrbW-1:0] mask;
    mask = PrbW'((1 << shift) - 1);
    first_alloc = '0;
    first_alloc.prb_start = PrbW'(spans[start_first[1:0]].start);
    first_alloc.prb_count = PrbW'(spans[start_first[1:0]].count);
    first_alloc.group_first = GroupW'(PrbW'(spans[start_first[1:0]].start) >> shift);
    first_alloc.group_count = GroupW'((PrbW'(spans[start_first[1:0]].count) + mask) >> shift);
    cur_alloc = '0;
    cur_alloc.prb_start = PrbW'(spans[u_frame.u_walk.cur_index[1:0]].start);
    cur_alloc.prb_count = PrbW'(spans[u_frame.u_walk.cur_index[1:0]].count);
    cur_alloc.group_first = GroupW'(PrbW'(spans[u_frame.u_walk.cur_index[1:0]].start) >> shift);
    cur_alloc.group_count = GroupW'((PrbW'(spans[u_frame.u_walk.cur_index[1:0]].count) + mask) >> shift);
  end

  // ends of the slot's last span and of the span before the current one
  always_comb begin
    ilm_formal_span_t last_span;
    ilm_formal_span_t before_span;
    last_span = spans[2'(u_frame.u_walk.alloc_end - 1'b1)];
    before_span = spans[2'(u_frame.u_walk.cur_index - 1'b1)];
    last_end = PrbW'(last_span.start) + PrbW'(last_span.count);
    before_end = PrbW'(before_span.start) + PrbW'(before_span.count);
  end

  // the symbol the walk stands in, and whether an allocated vector lies ahead in the slot
  assign in_symbol = u_frame.state == FrameData || u_frame.state == FrameFill;
  assign cur_symbol = in_symbol ? u_frame.symbol : lowest(u_frame.remaining);
  assign later = (u_frame.u_walk.symbol_mask >> cur_symbol >> 1) != '0;
  assign later_left = (u_frame.remaining & ~(NumSymbols'(1) << cur_symbol)) != '0;
  assign here = u_frame.u_walk.cur_valid && u_frame.u_walk.prb >= u_frame.u_walk.cur.prb_start;
  assign here_group = group_of(u_frame.u_walk.prb, u_frame.u_walk.group_shift);
  // the group of the last allocated vector pushed before the walk's position, whose own vector is
  // pushed with its last beat
  assign group_start = u_frame.u_walk.sc_in_prb == '0 &&
      (u_frame.u_walk.prb & PrbW'((1 << u_frame.u_walk.group_shift) - 1)) == '0;

  always_comb begin
    if (here && !group_start) begin
      before_group = here_group;
    end else if (here && u_frame.u_walk.prb != u_frame.u_walk.cur.prb_start) begin
      before_group = here_group - 1'b1;
    end else if (u_frame.u_walk.cur_valid && 5'(u_frame.u_walk.cur_index) != u_frame.u_walk.first_index) begin
      before_group = group_of(before_end - 1'b1, u_frame.u_walk.group_shift);
    end else begin
      before_group = group_of(last_end - 1'b1, u_frame.u_walk.group_shift);
    end
  end

  // at or before the slot's first allocated vector, so nothing has reached the caches yet
  assign at_first = cur_symbol == lowest(u_frame.u_walk.symbol_mask) && u_frame.u_walk.cur_valid &&
      5'(u_frame.u_walk.cur_index) == u_frame.u_walk.first_index && (u_frame.u_walk.prb < u_frame.u_walk.cur.prb_start ||
      (u_frame.u_walk.prb == u_frame.u_walk.cur.prb_start && u_frame.u_walk.sc_in_prb == '0));

  assign passed = u_frame.remaining == '0 || (in_symbol && !later_left && !u_frame.u_walk.cur_valid);
  assign ahead = u_frame.remaining != '0 && (u_frame.u_walk.cur_valid || (u_frame.u_walk.has_groups && later_left));

  always_comb begin
    if (u_frame.u_walk.cur_valid) begin
      ahead_group = group_of(here ? u_frame.u_walk.prb : u_frame.u_walk.cur.prb_start, u_frame.u_walk.group_shift);
    end else begin
      ahead_group = u_frame.u_walk.first_span.group_first;
    end
    if (here_group != u_frame.u_walk.cur.group_last) begin
      here_next = here_group + 1'b1;
    end else if (u_frame.u_walk.next_exists) begin
      here_next = u_frame.u_walk.next_span.group_first;
    end else if (later) begin
      here_next = u_frame.u_walk.first_span.group_first;
    end else begin
      here_next = here_group;
    end
    expect_group = (arrived && here && here_group == arrived_group) ? here_next : ahead_group;
  end

  assign slot_ok = u_frame.remaining == '0 || (!swap_q &&
      u_frame.u_walk.symbol_mask == start_mask && (u_frame.remaining & ~start_mask) == '0 &&
      u_frame.u_walk.group_shift == shift && u_frame.u_walk.alloc_end == start_end &&
      u_frame.u_walk.first_index == start_first && u_frame.u_walk.has_groups == (start_first < start_end) &&
      (!u_frame.u_walk.has_groups || u_frame.u_walk.first_span == u_frame.u_walk.to_span(first_alloc)));

  assign position_ok = u_frame.u_walk.prb <= PrbW'(Cfg.prbs) && u_frame.u_walk.sc_in_prb <= 4'd11 &&
      (u_frame.state == FrameFill || u_frame.u_walk.prb < PrbW'(Cfg.prbs)) &&
      (u_frame.u_walk.prb < PrbW'(Cfg.prbs) || (u_frame.u_walk.sc_in_prb == '0 && u_frame.u_walk.beat_index == '0)) &&
      32'(u_frame.u_walk.beat_index) < u_frame.u_walk.Beats &&
      (u_frame.state != FrameWait || u_frame.remaining == '0) &&
      (u_frame.remaining != '0 || u_frame.state == FrameWait || u_frame.state == FrameSeek ||
       u_frame.state == FrameDiscard) &&
      (!in_symbol || (u_frame.remaining[u_frame.symbol] && u_frame.symbol == lowest(u_frame.remaining))) &&
      (u_frame.state != FrameFill || u_frame.fill_mode != FillIndex ||
       (32'(u_frame.fill_target) < NumSymbols && u_frame.remaining[u_frame.fill_target] &&
        u_frame.fill_target > u_frame.symbol)) &&
      (in_symbol || u_frame.remaining == '0 || (u_frame.u_walk.prb == '0 && u_frame.u_walk.sc_in_prb == '0 &&
       u_frame.u_walk.beat_index == '0 && u_frame.u_walk.cur == u_frame.u_walk.first_span &&
       u_frame.u_walk.cur_valid == u_frame.u_walk.has_groups && u_frame.u_walk.cur_index == u_frame.u_walk.first_index[3:0] &&
       u_frame.u_walk.next_index == u_frame.u_walk.first_index + 1'b1)) &&
      (u_frame.remaining == '0 || !u_frame.u_walk.cur_valid || (u_frame.u_walk.cur == u_frame.u_walk.to_span(cur_alloc) &&
       5'(u_frame.u_walk.cur_index) >= u_frame.u_walk.first_index && 5'(u_frame.u_walk.cur_index) < u_frame.u_walk.alloc_end &&
       u_frame.u_walk.next_index == 5'(u_frame.u_walk.cur_index) + 1'b1 &&
       u_frame.u_walk.prb < u_frame.u_walk.cur.prb_end)) &&
      (u_frame.remaining == '0 || u_frame.u_walk.cur_valid || !u_frame.u_walk.has_groups || !in_symbol ||
       (u_frame.u_walk.next_index == u_frame.u_walk.alloc_end && u_frame.u_walk.prb >= last_end)) &&
      (u_frame.remaining == '0 || !u_frame.u_walk.cur_valid || 5'(u_frame.u_walk.cur_index) == u_frame.u_walk.first_index ||
       u_frame.u_walk.prb >= before_end);

  assign observer_ok = (!ahead || (named && named_group == expect_group)) &&
      (!last_arrived || !ahead) && (!arrived || !passed || last_arrived) &&
      (!arrived || u_frame.remaining == '0 || arrived_group == before_group) &&
      (u_frame.u_walk.has_groups || !(arrived || named || last_arrived)) &&
      (u_frame.remaining == '0 || !u_frame.u_walk.has_groups || arrived == !at_first) &&
      (u_frame.remaining == '0 || u_frame.remaining ==
       (u_frame.u_walk.symbol_mask & ~((NumSymbols'(1) << lowest(u_frame.remaining)) - 1'b1)));

  assign walk_ok = slot_ok && position_ok && observer_ok;

  // twins of the walk's hold_index and hold_sos assertions
  logic [SymW-1:0] hold_symbol;
  logic            index_fill;
  logic            index_held;

  assign hold_symbol = u_frame.hold.user[SymW-1:0];
  assign index_fill = u_frame.state == FrameFill && u_frame.fill_mode == FillIndex;
  assign index_held = u_frame.hold_valid && !u_frame.hold.user[4];

  assign hold_index_ok = !(index_fill || index_held) || (index_held &&
      32'(hold_symbol) < NumSymbols && u_frame.remaining[hold_symbol] &&
      ((index_fill && u_frame.fill_target == hold_symbol) ||
       (u_frame.state == FrameHead && hold_symbol == lowest(u_frame.remaining))));
  assign hold_sos_ok = !u_frame.hold_valid || !u_frame.hold.user[4] ||
      u_frame.state == FrameWait || u_frame.state == FrameSeek ||
      (u_frame.state == FrameFill && u_frame.fill_mode == FillClose);

endmodule
