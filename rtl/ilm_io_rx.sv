module ilm_io_rx
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter int unsigned CreditW = 12
) (
    input logic clk,
    input logic rst_n,

    input  logic               s_axis_rx_tvalid,
    output logic               s_axis_rx_tready,
    input  logic [  AxisW-1:0] s_axis_rx_tdata,
    input  logic [RxUserW-1:0] s_axis_rx_tuser,
    input  logic               s_axis_rx_tlast,

    // reads the slot's tag, map, group size and allocation range only
    /* verilator lint_off UNUSEDSIGNAL */
    input  ilm_slot_t                 active_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [         4:0] active_alloc_index,
    input  ilm_alloc_t                active_alloc,
    input  logic       [TimeoutW-1:0] idle_timeout,
    input  logic                      swap,
    input  logic                      slot_start,
    input  logic                      wait_turn,

    output logic             vec_valid,
    output ilm_vec_beat_t    vec_beat,
    output ilm_prefetch_t    prefetch,
    input  ilm_cache_state_t sfa_cache,
    input  ilm_cache_state_t llr_cache,

    input  logic [CreditW-1:0] credit_free,
    input  logic               slot_reserved,
    output logic               admit_valid,
    output logic [        3:0] admit_alloc,
    output logic [        6:0] admit_llrs,

    output logic           slot_taken,
    output logic           slot_has_vectors,
    output ilm_io_events_t events
);

  localparam int unsigned Beats = beats_per_vector(Cfg);
  localparam int unsigned Prbs = Cfg.prbs;
  // the first group's coefficients reach both caches up to StartupCycles after the swap, and the
  // data fifo holds every beat a source can send in that time, so the slot starts at line rate
  localparam int unsigned StartupCycles = ws_filter_words(Cfg) + 2 * WsRecordWords + 8;
  localparam int unsigned DataDepth = StartupCycles + 2 * Beats + 2;
  localparam int unsigned TagDepth = (DataDepth + Beats - 1) / Beats + 2;
  localparam int unsigned DataCountW = $clog2(DataDepth + 1);
  localparam int unsigned TagCountW = $clog2(TagDepth + 1);
  localparam logic [3:0] LastSc = 4'(ScPerPrb - 1);

  typedef struct packed {
    logic [PrbW-1:0]   prb_start;
    logic [PrbW-1:0]   prb_end;
    logic [GroupW-1:0] group_first;
    logic [GroupW-1:0] group_last;
    logic [6:0]        llrs;
  } span_t;

  typedef struct packed {
    ilm_vec_tag_t tag;
    logic [1:0]   drop;
    logic [6:0]   llrs;
  } entry_t;

  typedef struct packed {
    logic [AxisW-1:0]   data;
    logic [RxUserW-1:0] user;
    logic               last;
  } rx_beat_t;

  typedef enum logic [2:0] {
    RX_SEEK,
    RX_HEAD,
    RX_DATA,
    RX_DISCARD,
    RX_FILL,
    RX_WAIT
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

  // a span keeps the few allocation fields that the walk needs
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic span_t to_span(ilm_alloc_t alloc);
    span_t span;
    span.prb_start = alloc.prb_start;
    span.prb_end = alloc.prb_start + alloc.prb_count;
    span.group_first = alloc.group_first;
    span.group_last = alloc.group_first + alloc.group_count - 1'b1;
    span.llrs = alloc.llr_total;
    return span;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [SymW-1:0] lowest(logic [NumSymbols-1:0] mask);
    lowest = '0;
    for (int s = NumSymbols - 1; s >= 0; s--) begin
      if (mask[s]) begin
        lowest = SymW'(s);
      end
    end
  endfunction


  // slot parameters

  logic  [      TagW-1:0] slot_tag;
  logic  [NumSymbols-1:0] ul_mask;
  logic  [           4:0] alloc_count;
  logic  [           4:0] first_index;
  span_t                  first_span;
  logic                   has_groups;
  logic  [           1:0] group_shift;
  logic  [NumSymbols-1:0] start_mask;
  logic  [           1:0] start_shift;

  always_comb begin
    for (int s = 0; s < NumSymbols; s++) begin
      start_mask[s] = active_slot.symbol_map[s] == ILM_SYM_UL;
    end
    case (active_slot.group_size)
      3'd2: start_shift = 2'd1;
      3'd4: start_shift = 2'd2;
      default: start_shift = 2'd0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_tag <= '0;
      ul_mask <= '0;
      alloc_count <= '0;
      first_index <= '0;
      first_span <= '0;
      has_groups <= 1'b0;
      group_shift <= '0;
    end else if (slot_start) begin
      slot_tag <= active_slot.tag;
      ul_mask <= start_mask;
      alloc_count <= active_slot.alloc_count;
      first_index <= active_slot.ul_alloc_first;
      first_span <= to_span(active_alloc);
      has_groups <= active_slot.ul_alloc_first < active_slot.alloc_count;
      group_shift <= start_shift;
    end
  end

  assign prefetch.valid = slot_start && start_mask != '0
      && active_slot.ul_alloc_first < active_slot.alloc_count;
  assign prefetch.group = active_alloc.group_first;

  // framing state

  state_e                    state;
  fill_e                     fill_mode;
  logic     [      SymW-1:0] fill_target;
  logic     [NumSymbols-1:0] remaining;
  logic                      started;
  logic     [      SymW-1:0] symbol;
  logic     [      PrbW-1:0] prb;
  logic     [           3:0] sc_in_prb;
  logic     [           1:0] beat_index;
  logic     [       ScW-1:0] sc;
  // group_first of the current span is never needed, only that of the first and next spans
  /* verilator lint_off UNUSEDSIGNAL */
  span_t                     cur;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      cur_valid;
  logic     [           3:0] cur_index;
  logic     [           4:0] next_index;
  logic                      hold_valid;
  rx_beat_t                  hold;
  logic                      packet_start;
  logic     [  TimeoutW-1:0] idle_count;
  logic                      ready_q;

  assign s_axis_rx_tready   = ready_q;
  assign active_alloc_index = slot_start ? active_slot.ul_alloc_first : next_index;

  // fifos toward admission

  logic                      data_push;
  logic                      data_pop;
  logic                      data_valid;
  logic     [DataCountW-1:0] data_count;
  logic                      tag_push;
  entry_t                    tag_entry;
  logic                      tag_pop;
  logic                      tag_valid;
  logic     [ TagCountW-1:0] tag_count;

  // beat source

  logic                      axis_take;
  logic                      hold_take;
  logic                      in_valid;
  rx_beat_t                  in_beat;
  logic                      in_sos;
  logic     [      SymW-1:0] in_symbol;

  assign axis_take = s_axis_rx_tvalid && ready_q;
  assign hold_take = hold_valid && !slot_start && !wait_turn && (state == RX_SEEK || state == RX_HEAD)
      && 32'(data_count) < DataDepth && 32'(tag_count) < TagDepth;
  assign in_valid = axis_take || hold_take;
  assign in_beat = hold_valid ? hold : '{
          data: s_axis_rx_tdata,
          user: s_axis_rx_tuser,
          last: s_axis_rx_tlast
      };
  assign in_sos = in_beat.user[4];
  assign in_symbol = in_beat.user[SymW-1:0];

  // position helpers

  logic                          slot_open;
  logic         [      SymW-1:0] expected;
  logic                          allocated;
  logic                          next_exists;
  span_t                         next_span;
  logic                          last_vector;
  logic         [NumSymbols-1:0] later_mask;
  logic         [      SymW-1:0] tag_symbol;
  ilm_vec_tag_t                  position_tag;

  assign slot_open = remaining != '0;
  assign expected = lowest(remaining);
  assign allocated = cur_valid && prb >= cur.prb_start;
  assign next_exists = next_index < alloc_count;
  assign next_span = to_span(active_alloc);
  assign last_vector = prb == PrbW'(Prbs - 1) && sc_in_prb == LastSc;

  always_comb begin
    logic [GroupW-1:0] group;
    logic              alloc_end;
    logic              later_ul;

    later_mask = ul_mask >> tag_symbol;
    later_ul = (later_mask >> 1) != '0;
    group = GroupW'(prb >> group_shift);
    alloc_end = prb == cur.prb_end - 1'b1 && sc_in_prb == LastSc;

    position_tag = '0;
    position_tag.dir = ILM_DIR_UL;
    position_tag.slot_tag = slot_tag;
    position_tag.symbol = tag_symbol;
    position_tag.sc = sc;
    position_tag.group = group;
    position_tag.alloc = cur_index;
    position_tag.first_of_group = sc_in_prb == '0
        && (prb & ((PrbW'(1) << group_shift) - 1'b1)) == '0;
    position_tag.last_of_symbol = alloc_end && !next_exists;
    position_tag.last_of_slot = alloc_end && !next_exists && !later_ul;
    if (group != cur.group_last) begin
      position_tag.next_group = group + 1'b1;
      position_tag.next_valid = 1'b1;
    end else if (next_exists) begin
      position_tag.next_group = next_span.group_first;
      position_tag.next_valid = 1'b1;
    end else if (later_ul) begin
      position_tag.next_group = first_span.group_first;
      position_tag.next_valid = 1'b1;
    end
  end

  // framing decisions

  state_e                    state_n;
  fill_e                     fill_mode_n;
  logic     [      SymW-1:0] fill_target_n;
  logic     [NumSymbols-1:0] remaining_n;
  logic                      started_n;
  logic     [      SymW-1:0] symbol_n;
  pos_op_e                   pos_op;
  logic                      hold_store;
  logic                      hold_started;
  logic                      hold_clear;
  logic                      tag_erased;
  logic     [           1:0] tag_drop;
  logic                      timeout;
  logic                      idle;
  ilm_frm_e                  cause;

  assign idle = slot_open && ready_q && !s_axis_rx_tvalid
      && (state == RX_SEEK || state == RX_HEAD || state == RX_DATA || state == RX_DISCARD);
  assign timeout = idle && idle_timeout != '0 && idle_count + 1'b1 >= idle_timeout;

  always_comb begin
    logic vector_end;
    logic [NumSymbols-1:0] left;

    state_n = state;
    fill_mode_n = fill_mode;
    fill_target_n = fill_target;
    remaining_n = remaining;
    started_n = started;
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
    vector_end = beat_index == 2'(Beats - 1);
    left = remaining & ~(NumSymbols'(1) << symbol);

    unique case (state)
      RX_SEEK, RX_HEAD: begin
        if (in_valid) begin
          if (in_sos && (state == RX_HEAD || !slot_open)) begin
            // start of slot while a slot runs, or before one is active
            hold_store = 1'b1;
            if (state == RX_HEAD) begin
              cause = ILM_FRM_RX_EARLY_SOS;
              symbol_n = expected;
              fill_mode_n = FILL_CLOSE;
              state_n = RX_FILL;
            end else begin
              state_n = RX_WAIT;
            end
          end else if (!in_sos && state == RX_SEEK) begin
            if (packet_start) begin
              cause = ILM_FRM_RX_NO_SOS;
            end
          end else begin
            started_n = 1'b1;
            if (remaining[in_symbol] && in_symbol == expected) begin
              symbol_n = in_symbol;
              tag_symbol = in_symbol;
              state_n = RX_DATA;
              data_push = allocated;
              if (vector_end) begin
                tag_push = allocated;
                pos_op   = POS_ADVANCE;
              end else begin
                pos_op = POS_BEAT;
              end
              if (in_beat.last && !(vector_end && last_vector)) begin
                cause = ILM_FRM_RX_SHORT;
                if (!vector_end) begin
                  tag_push = allocated;
                  tag_erased = 1'b1;
                  tag_drop = beat_index + 1'b1;
                  pos_op = POS_ADVANCE;
                end
                fill_mode_n = FILL_PAD;
                state_n = RX_FILL;
              end
            end else if (remaining[in_symbol]) begin
              cause = ILM_FRM_RX_INDEX;
              hold_store = 1'b1;
              hold_started = 1'b1;
              symbol_n = expected;
              fill_mode_n = FILL_INDEX;
              fill_target_n = in_symbol;
              state_n = RX_FILL;
            end else begin
              cause   = ILM_FRM_RX_INDEX;
              state_n = in_beat.last ? RX_HEAD : RX_DISCARD;
            end
          end
        end else if (timeout) begin
          cause = ILM_FRM_RX_TIMEOUT;
          started_n = 1'b1;
          symbol_n = expected;
          fill_mode_n = FILL_CLOSE;
          state_n = RX_FILL;
        end
      end

      RX_DATA: begin
        if (in_valid && in_sos) begin
          cause = ILM_FRM_RX_EARLY_SOS;
          hold_store = 1'b1;
        end else if (in_valid) begin
          data_push = allocated;
          if (vector_end) begin
            tag_push = allocated;
          end
          if (vector_end && last_vector) begin
            remaining_n = left;
            pos_op = POS_RESET;
            if (in_beat.last) begin
              state_n = left != '0 ? RX_HEAD : RX_WAIT;
            end else begin
              cause   = ILM_FRM_RX_LONG;
              state_n = RX_DISCARD;
            end
          end else if (in_beat.last) begin
            cause = ILM_FRM_RX_SHORT;
            if (!vector_end) begin
              tag_push   = allocated;
              tag_erased = 1'b1;
              tag_drop   = beat_index + 1'b1;
            end
            pos_op = POS_ADVANCE;
            fill_mode_n = FILL_PAD;
            state_n = RX_FILL;
          end else begin
            pos_op = vector_end ? POS_ADVANCE : POS_BEAT;
          end
        end else if (timeout) begin
          cause = ILM_FRM_RX_TIMEOUT;
        end

        // close the slot from the current vector, erasing a partly received one
        if ((in_valid && in_sos) || (!in_valid && timeout)) begin
          if (beat_index != '0) begin
            tag_push = allocated;
            tag_erased = 1'b1;
            tag_drop = beat_index;
            pos_op = POS_ADVANCE;
          end
          fill_mode_n = FILL_CLOSE;
          state_n = RX_FILL;
        end
      end

      RX_DISCARD: begin
        if (in_valid && in_sos) begin
          hold_store = 1'b1;
          if (slot_open) begin
            cause = ILM_FRM_RX_EARLY_SOS;
            symbol_n = expected;
            fill_mode_n = FILL_CLOSE;
            state_n = RX_FILL;
          end else begin
            state_n = RX_WAIT;
          end
        end else if (in_valid && in_beat.last) begin
          state_n = slot_open ? RX_HEAD : RX_WAIT;
        end else if (!in_valid && timeout) begin
          cause = ILM_FRM_RX_TIMEOUT;
          symbol_n = expected;
          fill_mode_n = FILL_CLOSE;
          state_n = RX_FILL;
        end
      end

      RX_FILL: begin
        if (prb == PrbW'(Prbs)) begin
          remaining_n = left;
          pos_op = POS_RESET;
          unique case (fill_mode)
            FILL_PAD: state_n = left != '0 ? RX_HEAD : RX_WAIT;
            FILL_INDEX: begin
              if (lowest(left) == fill_target) begin
                state_n = RX_HEAD;
              end else begin
                symbol_n = lowest(left);
              end
            end
            default: begin
              if (left != '0) begin
                symbol_n = lowest(left);
              end else begin
                state_n = RX_WAIT;
              end
            end
          endcase
        end else if (!allocated) begin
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

  always_comb begin
    tag_entry.tag = position_tag;
    tag_entry.tag.erased = tag_erased;
    tag_entry.drop = tag_drop;
    tag_entry.llrs = cur.llrs;
  end

  // registers

  logic ready_n;
  logic hold_n;

  assign hold_n = hold_store || (hold_valid && !hold_clear);
  assign ready_n = !swap && !wait_turn && !hold_n
      && (state_n == RX_SEEK || state_n == RX_HEAD || state_n == RX_DATA || state_n == RX_DISCARD)
      && 32'(data_count) + 32'(data_push) - 32'(data_pop) < DataDepth
      && 32'(tag_count) + 32'(tag_push) - 32'(tag_pop) < TagDepth;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= RX_SEEK;
      fill_mode <= FILL_PAD;
      fill_target <= '0;
      remaining <= '0;
      started <= 1'b0;
      symbol <= '0;
      prb <= '0;
      sc_in_prb <= '0;
      beat_index <= '0;
      sc <= '0;
      cur <= '0;
      cur_valid <= 1'b0;
      cur_index <= '0;
      next_index <= '0;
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

      if (axis_take && state == RX_SEEK) begin
        packet_start <= in_beat.last || in_sos;
      end else if (slot_start) begin
        packet_start <= 1'b1;
      end

      if (slot_start) begin
        state <= start_mask != '0 ? RX_SEEK : RX_WAIT;
        remaining <= start_mask;
        started <= 1'b0;
        symbol <= '0;
        prb <= '0;
        sc_in_prb <= '0;
        beat_index <= '0;
        sc <= '0;
        cur <= to_span(active_alloc);
        cur_valid <= active_slot.ul_alloc_first < active_slot.alloc_count;
        cur_index <= active_slot.ul_alloc_first[3:0];
        next_index <= active_slot.ul_alloc_first + 1'b1;
      end else begin
        state <= state_n;
        fill_mode <= fill_mode_n;
        fill_target <= fill_target_n;
        remaining <= remaining_n;
        started <= started_n;
        symbol <= symbol_n;

        unique case (pos_op)
          POS_BEAT: beat_index <= beat_index + 1'b1;
          POS_ADVANCE: begin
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
          POS_JUMP: begin
            beat_index <= '0;
            sc_in_prb  <= '0;
            if (cur_valid) begin
              prb <= cur.prb_start;
              sc  <= ScW'({cur.prb_start, 3'b000}) + ScW'({cur.prb_start, 2'b00});
            end else begin
              prb <= PrbW'(Prbs);
            end
          end
          POS_RESET: begin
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

  assign slot_taken = remaining == '0 && state == RX_WAIT;
  assign slot_has_vectors = has_groups && ul_mask != '0;

  ilm_io_admit #(
      .Cfg      (Cfg),
      .CreditW  (CreditW),
      .entry_t  (entry_t),
      .DataDepth(DataDepth),
      .TagDepth (TagDepth)
  ) u_admit (
      .clk          (clk),
      .rst_n        (rst_n),
      .data_push    (data_push),
      .data_in      (in_beat.data),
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

`ifndef SYNTHESIS
  ilm_io_rx_hold_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(axis_take && hold_valid));
  ilm_io_rx_slot_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_start |-> (state == RX_WAIT || state == RX_SEEK)
      && !tag_valid && !data_valid && data_count == '0);
  ilm_io_rx_alloc_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !slot_start && cur_valid && next_exists |-> next_span.prb_start >= cur.prb_end);
  ilm_io_rx_prb_range :
  assert property (@(posedge clk) disable iff (!rst_n) prb <= PrbW'(Prbs));
`endif

endmodule
