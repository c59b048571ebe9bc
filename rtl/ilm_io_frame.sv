module ilm_io_frame
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter type AllocT,
    parameter bit Downlink = 1'b0,
    parameter int unsigned DataDepth = 4,
    parameter int unsigned TagDepth = 4,
    localparam int unsigned InW = Downlink ? dl_axis_w(Cfg) : axis_w(Cfg),
    localparam int unsigned VectorLlrW = llr_total_w(Cfg),
    localparam int unsigned DataCountW = $clog2(DataDepth + 1),
    localparam int unsigned TagCountW = $clog2(TagDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic               s_axis_tvalid,
    output logic               s_axis_tready,
    input  logic [    InW-1:0] s_axis_tdata,
    input  logic [RxUserW-1:0] s_axis_tuser,
    input  logic               s_axis_tlast,

    input  ilm_slot_t                    active_slot,
    output logic          [         4:0] active_alloc_index,
    input  AllocT                        active_alloc,
    input  logic          [TimeoutW-1:0] idle_timeout,
    input  logic                         swap,
    input  logic                         slot_start,
    input  logic                         wait_turn,
    output ilm_prefetch_t                prefetch,

    output logic                          data_push,
    output logic         [       InW-1:0] data,
    input  logic                          data_pop,
    input  logic         [DataCountW-1:0] data_count,
    output logic                          tag_push,
    output ilm_vec_tag_t                  tag,
    output logic         [           1:0] tag_drop,
    input  logic                          tag_pop,
    input  logic         [ TagCountW-1:0] tag_count,

    output logic                  allocated,
    output logic                  last_vector,
    output logic                  last_allocated,
    output logic                  later_symbols,
    output logic [VectorLlrW-1:0] span_llrs,

    output logic           slot_done,
    output logic           slot_has_vectors,
    output ilm_io_events_t events
);

  localparam int unsigned Beats = Downlink ? 1 : beats_per_vector(Cfg);

  localparam ilm_frm_e CauseNoSos = Downlink ? ILM_FRM_DL_NO_SOS : ILM_FRM_RX_NO_SOS;
  localparam ilm_frm_e CauseEarlySos = Downlink ? ILM_FRM_DL_EARLY_SOS : ILM_FRM_RX_EARLY_SOS;
  localparam ilm_frm_e CauseIndex = Downlink ? ILM_FRM_DL_INDEX : ILM_FRM_RX_INDEX;
  localparam ilm_frm_e CauseShort = Downlink ? ILM_FRM_DL_LENGTH : ILM_FRM_RX_SHORT;
  localparam ilm_frm_e CauseLong = Downlink ? ILM_FRM_DL_LENGTH : ILM_FRM_RX_LONG;
  localparam ilm_frm_e CauseTimeout = Downlink ? ILM_FRM_DL_TIMEOUT : ILM_FRM_RX_TIMEOUT;

  typedef struct packed {
    logic [InW-1:0]     data;
    logic [RxUserW-1:0] user;
    logic               last;
  } beat_t;

  typedef enum logic [2:0] {
    FRAME_SEEK,
    FRAME_HEAD,
    FRAME_DATA,
    FRAME_DISCARD,
    FRAME_FILL,
    FRAME_WAIT
  } state_e;

  typedef enum logic [1:0] {
    FILL_PAD,
    FILL_INDEX,
    FILL_CLOSE
  } fill_e;

  typedef enum logic [2:0] {
    POS_HOLD,
    POS_BEAT,
    POS_ADVANCE,
    POS_JUMP,
    POS_RESET
  } pos_op_e;

  function automatic logic [SymW-1:0] lowest(logic [NumSymbols-1:0] mask);
    lowest = '0;
    for (int s = NumSymbols - 1; s >= 0; s--) begin
      if (mask[s]) begin
        lowest = SymW'(s);
      end
    end
  endfunction

  // framing state

  state_e                  state;
  fill_e                   fill_mode;
  logic   [      SymW-1:0] fill_target;
  logic   [NumSymbols-1:0] remaining;
  logic   [      SymW-1:0] symbol;
  logic                    hold_valid;
  beat_t                   hold;
  logic                    packet_start;
  logic   [  TimeoutW-1:0] idle_count;
  logic                    ready_q;

  assign s_axis_tready = ready_q;

  // beat source

  logic             axis_take;
  logic             hold_take;
  logic             in_valid;
  beat_t            in_beat;
  logic             in_sos;
  logic  [SymW-1:0] in_symbol;

  assign axis_take = s_axis_tvalid && ready_q;
  assign hold_take = hold_valid && !slot_start && !wait_turn
      && (state == FRAME_SEEK || state == FRAME_HEAD)
      && 32'(data_count) < DataDepth && 32'(tag_count) < TagDepth;
  assign in_valid = axis_take || hold_take;
  assign in_beat = hold_valid ? hold : '{
          data: s_axis_tdata,
          user: s_axis_tuser,
          last: s_axis_tlast
      };
  assign in_sos = in_beat.user[4];
  assign in_symbol = in_beat.user[SymW-1:0];
  assign data = in_beat.data;

  // indices 14 and 15 name no symbol, so they read entry 0 and are refused by in_known
  logic            in_known;
  logic [SymW-1:0] in_entry;
  logic            in_remaining;

  assign in_known = 32'(in_symbol) < NumSymbols;
  assign in_entry = in_known ? in_symbol : '0;
  assign in_remaining = in_known && remaining[in_entry];

  // allocation walk

  logic [NumSymbols-1:0] start_mask;
  logic                  pos_beat;
  logic                  pos_advance;
  logic                  pos_jump;
  logic                  pos_reset;
  logic [      SymW-1:0] tag_symbol;
  logic                  tag_erased;
  logic [           1:0] beat_index;
  logic                  walk_end;
  logic                  slot_open;
  logic [      SymW-1:0] expected;
  logic                  carries_tag;

  assign slot_open = remaining != '0;
  assign expected  = lowest(remaining);

  ilm_io_frame_walk #(
      .Cfg     (Cfg),
      .AllocT  (AllocT),
      .Downlink(Downlink)
  ) u_walk (
      .clk               (clk),
      .rst_n             (rst_n),
      .active_slot       (active_slot),
      .active_alloc_index(active_alloc_index),
      .active_alloc      (active_alloc),
      .slot_start        (slot_start),
      .start_mask        (start_mask),
      .prefetch          (prefetch),
      .pos_beat          (pos_beat),
      .pos_advance       (pos_advance),
      .pos_jump          (pos_jump),
      .pos_reset         (pos_reset),
      .tag_symbol        (tag_symbol),
      .tag_erased        (tag_erased),
      .tag               (tag),
      .beat_index        (beat_index),
      .walk_end          (walk_end),
      .allocated         (allocated),
      .last_vector       (last_vector),
      .last_allocated    (last_allocated),
      .later_symbols     (later_symbols),
      .span_llrs         (span_llrs),
      .slot_has_vectors  (slot_has_vectors),
      .symbol_head       (state == FRAME_SEEK || state == FRAME_HEAD),
      .alloc_owned       (Downlink ? state != FRAME_WAIT : !wait_turn),
      .slot_open         (slot_open)
  );

  // a downlink vector outside every allocation still gets a tag because the transmit port
  // carries every subcarrier, while an uplink one is skipped
  assign carries_tag = Downlink || allocated;

  // framing decisions

  state_e                    state_n;
  fill_e                     fill_mode_n;
  logic     [      SymW-1:0] fill_target_n;
  logic     [NumSymbols-1:0] remaining_n;
  logic     [      SymW-1:0] symbol_n;
  pos_op_e                   pos_op;
  logic                      hold_store;
  logic                      hold_started;
  logic                      hold_clear;
  logic                      timeout;
  logic                      idle;
  ilm_frm_e                  cause;

  assign idle = slot_open && ready_q && !s_axis_tvalid
      && (state == FRAME_SEEK || state == FRAME_HEAD || state == FRAME_DATA
          || state == FRAME_DISCARD);
  assign timeout = idle && idle_timeout != '0 && idle_count + 1'b1 >= idle_timeout;

  always_comb begin
    logic vector_end;
    logic [NumSymbols-1:0] left;

    state_n = state;
    fill_mode_n = fill_mode;
    fill_target_n = fill_target;
    remaining_n = remaining;
    symbol_n = symbol;
    pos_op = POS_HOLD;
    hold_store = 1'b0;
    hold_started = 1'b0;
    hold_clear = hold_take;
    data_push = 1'b0;
    tag_push = 1'b0;
    tag_erased = 1'b0;
    tag_drop = '0;
    tag_symbol = symbol;
    cause = ILM_FRM_NONE;
    vector_end = Beats == 1 || beat_index == 2'(Beats - 1);
    left = remaining & ~(NumSymbols'(1) << symbol);

    unique case (state)
      FRAME_SEEK, FRAME_HEAD: begin
        if (in_valid) begin
          if (in_sos && (state == FRAME_HEAD || !slot_open)) begin
            // start of slot while a slot runs, or before one is active
            hold_store = 1'b1;
            if (state == FRAME_HEAD) begin
              cause = CauseEarlySos;
              symbol_n = expected;
              fill_mode_n = FILL_CLOSE;
              state_n = FRAME_FILL;
            end else begin
              state_n = FRAME_WAIT;
            end
          end else if (!in_sos && state == FRAME_SEEK) begin
            if (packet_start) begin
              cause = CauseNoSos;
            end
          end else if (in_remaining && in_symbol == expected) begin
            symbol_n = in_symbol;
            tag_symbol = in_symbol;
            state_n = FRAME_DATA;
            data_push = allocated;
            if (vector_end) begin
              tag_push = carries_tag;
              pos_op   = POS_ADVANCE;
            end else begin
              pos_op = POS_BEAT;
            end
            if (in_beat.last && !(vector_end && last_vector)) begin
              cause = CauseShort;
              if (!vector_end) begin
                tag_push = carries_tag;
                tag_erased = 1'b1;
                tag_drop = beat_index + 1'b1;
                pos_op = POS_ADVANCE;
              end
              fill_mode_n = FILL_PAD;
              state_n = FRAME_FILL;
            end
          end else if (in_remaining) begin
            cause = CauseIndex;
            hold_store = 1'b1;
            hold_started = 1'b1;
            symbol_n = expected;
            fill_mode_n = FILL_INDEX;
            fill_target_n = in_symbol;
            state_n = FRAME_FILL;
          end else begin
            cause   = CauseIndex;
            state_n = in_beat.last ? FRAME_HEAD : FRAME_DISCARD;
          end
        end else if (timeout) begin
          cause = CauseTimeout;
          symbol_n = expected;
          fill_mode_n = FILL_CLOSE;
          state_n = FRAME_FILL;
        end
      end

      FRAME_DATA: begin
        if (in_valid && in_sos) begin
          cause = CauseEarlySos;
          hold_store = 1'b1;
        end else if (in_valid) begin
          data_push = allocated;
          if (vector_end) begin
            tag_push = carries_tag;
          end
          if (vector_end && last_vector) begin
            remaining_n = left;
            pos_op = POS_RESET;
            if (in_beat.last) begin
              state_n = left != '0 ? FRAME_HEAD : FRAME_WAIT;
            end else begin
              cause   = CauseLong;
              state_n = FRAME_DISCARD;
            end
          end else if (in_beat.last) begin
            cause = CauseShort;
            if (!vector_end) begin
              tag_push   = carries_tag;
              tag_erased = 1'b1;
              tag_drop   = beat_index + 1'b1;
            end
            pos_op = POS_ADVANCE;
            fill_mode_n = FILL_PAD;
            state_n = FRAME_FILL;
          end else begin
            pos_op = vector_end ? POS_ADVANCE : POS_BEAT;
          end
        end else if (timeout) begin
          cause = CauseTimeout;
        end

        // close the slot from the current vector, erasing a partly received one
        if ((in_valid && in_sos) || (!in_valid && timeout)) begin
          if (beat_index != '0) begin
            tag_push = carries_tag;
            tag_erased = 1'b1;
            tag_drop = beat_index;
            pos_op = POS_ADVANCE;
          end
          fill_mode_n = FILL_CLOSE;
          state_n = FRAME_FILL;
        end
      end

      FRAME_DISCARD: begin
        if (in_valid && in_sos) begin
          hold_store = 1'b1;
          if (slot_open) begin
            cause = CauseEarlySos;
            symbol_n = expected;
            fill_mode_n = FILL_CLOSE;
            state_n = FRAME_FILL;
          end else begin
            state_n = FRAME_WAIT;
          end
        end else if (in_valid && in_beat.last) begin
          state_n = slot_open ? FRAME_HEAD : FRAME_WAIT;
        end else if (!in_valid && timeout) begin
          cause = CauseTimeout;
          symbol_n = expected;
          fill_mode_n = FILL_CLOSE;
          state_n = FRAME_FILL;
        end
      end

      FRAME_FILL: begin
        if (walk_end) begin
          remaining_n = left;
          pos_op = POS_RESET;
          unique case (fill_mode)
            FILL_PAD: state_n = left != '0 ? FRAME_HEAD : FRAME_WAIT;
            FILL_INDEX: begin
              if (lowest(left) == fill_target) begin
                state_n = FRAME_HEAD;
              end else begin
                symbol_n = lowest(left);
              end
            end
            default: begin
              if (left != '0) begin
                symbol_n = lowest(left);
              end else begin
                state_n = FRAME_WAIT;
              end
            end
          endcase
        end else if (!carries_tag) begin
          pos_op = POS_JUMP;
        end else if (32'(tag_count) < TagDepth) begin
          tag_push = 1'b1;
          tag_erased = 1'b1;
          pos_op = POS_ADVANCE;
        end
      end

      default: begin
      end
    endcase
  end

  assign pos_beat = pos_op == POS_BEAT;
  assign pos_advance = pos_op == POS_ADVANCE;
  assign pos_jump = pos_op == POS_JUMP;
  assign pos_reset = pos_op == POS_RESET;

  // registers

  state_e start_state;
  state_e state_next;
  logic   ready_n;
  logic   hold_n;

  // take tready from the state a slot starts in, not the one it leaves, because a slot with no
  // symbol of this direction starts in FRAME_WAIT and a beat taken there would be lost
  assign start_state = start_mask != '0 ? FRAME_SEEK : FRAME_WAIT;
  assign state_next = slot_start ? start_state : state_n;

  assign hold_n = hold_store || (hold_valid && !hold_clear);
  assign ready_n = !swap && !wait_turn && !hold_n
      && (state_next == FRAME_SEEK || state_next == FRAME_HEAD || state_next == FRAME_DATA
          || state_next == FRAME_DISCARD)
      && 32'(data_count) + 32'(data_push) - 32'(data_pop) < DataDepth
      && 32'(tag_count) + 32'(tag_push) - 32'(tag_pop) < TagDepth;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= FRAME_SEEK;
      fill_mode <= FILL_PAD;
      fill_target <= '0;
      remaining <= '0;
      symbol <= '0;
      hold_valid <= 1'b0;
      packet_start <= 1'b1;
      idle_count <= '0;
      ready_q <= 1'b0;
      events <= '0;
    end else begin
      ready_q <= ready_n;
      hold_valid <= hold_n;
      events.framing <= cause != ILM_FRM_NONE;
      events.cause <= cause;

      if (axis_take || !idle || timeout) begin
        idle_count <= '0;
      end else begin
        idle_count <= idle_count + 1'b1;
      end

      if (axis_take && state == FRAME_SEEK) begin
        packet_start <= in_beat.last || in_sos;
      end else if (slot_start) begin
        packet_start <= 1'b1;
      end

      if (slot_start) begin
        state <= start_state;
        remaining <= start_mask;
        symbol <= '0;
      end else begin
        state <= state_n;
        fill_mode <= fill_mode_n;
        fill_target <= fill_target_n;
        remaining <= remaining_n;
        symbol <= symbol_n;
      end
    end
  end

  // a beat parked while skipped symbols are filled has already started the slot, so its sos is
  // dropped to keep it from closing the slot when it is taken again
  always_ff @(posedge clk) begin
    if (hold_store) begin
      hold <= in_beat;
      if (hold_started) begin
        hold.user[4] <= 1'b0;
      end
    end
  end

  assign slot_done = remaining == '0 && state == FRAME_WAIT;

`ifndef SYNTHESIS
  // groups named to the coefficient caches since the slot started

  logic              arrival;
  logic              opens;
  logic              names;
  logic              slot_last;
  logic              arrived;
  logic [GroupW-1:0] arrived_group;
  logic              named;
  logic [GroupW-1:0] named_group;
  logic              last_arrived;
  logic [GroupW-1:0] group;

  // only allocated vectors read coefficients, and the caches see them in this order
  assign group = tag.group;
  assign arrival = tag_push && allocated;
  assign opens = arrival && (!arrived || group != arrived_group);
  assign names = opens && tag.next_valid && tag.next_group != group;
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
        arrived_group <= group;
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

  ilm_io_frame_hold_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(axis_take && hold_valid));
  ilm_io_frame_take_framed :
  assert property (@(posedge clk) disable iff (!rst_n)
      axis_take |-> !slot_start && (state == FRAME_SEEK || state == FRAME_HEAD
      || state == FRAME_DATA || state == FRAME_DISCARD));
  ilm_io_frame_slot_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_start |-> state == FRAME_WAIT || state == FRAME_SEEK);
  ilm_io_frame_symbol_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(in_entry) < NumSymbols && 32'(symbol) < NumSymbols && 32'(fill_target) < NumSymbols);

  // parked beats
  logic [SymW-1:0] hold_symbol;

  assign hold_symbol = hold.user[SymW-1:0];

  // a beat parked by an INDEX fill has its sos cleared and waits for its own symbol
  ilm_io_frame_hold_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state == FRAME_FILL && fill_mode == FILL_INDEX) || (hold_valid && !hold.user[4])
      |-> hold_valid && !hold.user[4] && 32'(hold_symbol) < NumSymbols && remaining[hold_symbol]
      && ((state == FRAME_FILL && fill_mode == FILL_INDEX && fill_target == hold_symbol)
          || (state == FRAME_HEAD && hold_symbol == expected)));
  // a beat parked at a start of slot can carry any index, 14 and 15 among them
  ilm_io_frame_hold_sos :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_valid && hold.user[4] |-> state == FRAME_WAIT || state == FRAME_SEEK
      || (state == FRAME_FILL && fill_mode == FILL_CLOSE));
  // the slot's last vector names no group beyond its own, which the caches were asked for last
  ilm_io_frame_last_named :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_last |-> !names && named && named_group == group);
  ilm_io_frame_none_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) arrival |-> !last_arrived);
`endif

endmodule
