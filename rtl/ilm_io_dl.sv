module ilm_io_dl
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter int unsigned CreditW = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic               s_axis_dl_tvalid,
    output logic               s_axis_dl_tready,
    input  logic [  AxisW-1:0] s_axis_dl_tdata,
    input  logic [RxUserW-1:0] s_axis_dl_tuser,
    input  logic               s_axis_dl_tlast,

    // reads the slot's tag, map, group size and downlink allocation count only
    /* verilator lint_off UNUSEDSIGNAL */
    input  ilm_slot_t                 active_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [         4:0] active_alloc_index,
    input  ilm_alloc_t                active_alloc,
    input  logic       [TimeoutW-1:0] idle_timeout,
    input  logic                      swap,
    input  logic                      slot_start,

    output logic             vec_valid,
    output ilm_vec_beat_t    vec_beat,
    output ilm_prefetch_t    prefetch,
    input  ilm_cache_state_t sfa_cache,

    input  logic [CreditW-1:0] credit_free,
    output logic               admit_valid,

    output ilm_io_events_t events
);

  localparam int unsigned Beats = beats_per_vector(Cfg);
  localparam int unsigned Prbs = Cfg.prbs;
  // the first group's precoder reaches the array up to StartupCycles after the swap, and the
  // data fifo holds every beat a source can send in that time
  localparam int unsigned StartupCycles = ws_precoder_words(Cfg) + 8;
  localparam int unsigned DataDepth = StartupCycles + 3;
  localparam int unsigned TagDepth = DataDepth + 2;
  localparam int unsigned DataCountW = $clog2(DataDepth + 1);
  localparam int unsigned TagCountW = $clog2(TagDepth + 1);
  localparam logic [3:0] LastSc = 4'(ScPerPrb - 1);

  typedef struct packed {
    logic [PrbW-1:0]   prb_start;
    logic [PrbW-1:0]   prb_end;
    logic [GroupW-1:0] group_first;
    logic [GroupW-1:0] group_last;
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
  } dl_beat_t;

  typedef enum logic [2:0] {
    DL_SEEK,
    DL_HEAD,
    DL_DATA,
    DL_DISCARD,
    DL_FILL,
    DL_WAIT
  } state_e;

  typedef enum logic [1:0] {
    FILL_PAD,
    FILL_INDEX,
    FILL_CLOSE
  } fill_e;

  typedef enum logic [1:0] {
    POS_HOLD,
    POS_ADVANCE,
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
  logic  [NumSymbols-1:0] dl_mask;
  logic  [           4:0] alloc_count;
  span_t                  first_span;
  logic                   has_groups;
  logic  [           1:0] group_shift;
  logic  [NumSymbols-1:0] start_mask;
  logic  [           1:0] start_shift;

  always_comb begin
    for (int s = 0; s < NumSymbols; s++) begin
      start_mask[s] = active_slot.symbol_map[s] == ILM_SYM_DL;
    end
    case (active_slot.group_size)
      3'd2: start_shift = 2'd1;
      3'd4: start_shift = 2'd2;
      default: start_shift = 2'd0;
    endcase
  end

  // downlink allocation groups come first in the slot's table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_tag <= '0;
      dl_mask <= '0;
      alloc_count <= '0;
      first_span <= '0;
      has_groups <= 1'b0;
      group_shift <= '0;
    end else if (slot_start) begin
      slot_tag <= active_slot.tag;
      dl_mask <= start_mask;
      alloc_count <= active_slot.ul_alloc_first;
      first_span <= to_span(active_alloc);
      has_groups <= active_slot.ul_alloc_first != '0;
      group_shift <= start_shift;
    end
  end

  assign prefetch.valid = slot_start && start_mask != '0 && active_slot.ul_alloc_first != '0;
  assign prefetch.group = active_alloc.group_first;

  // framing state

  state_e                    state;
  fill_e                     fill_mode;
  logic     [      SymW-1:0] fill_target;
  logic     [NumSymbols-1:0] remaining;
  logic     [      SymW-1:0] symbol;
  logic     [      PrbW-1:0] prb;
  logic     [           3:0] sc_in_prb;
  logic     [       ScW-1:0] sc;
  // group_first of the current span is never needed, only that of the first and next spans
  /* verilator lint_off UNUSEDSIGNAL */
  span_t                     cur;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      cur_valid;
  logic     [           3:0] cur_index;
  logic     [           4:0] next_index;
  logic                      hold_valid;
  dl_beat_t                  hold;
  logic                      packet_start;
  logic     [  TimeoutW-1:0] idle_count;
  logic                      ready_q;

  assign s_axis_dl_tready   = ready_q;
  assign active_alloc_index = slot_start ? '0 : next_index;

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
  dl_beat_t                  in_beat;
  logic                      in_sos;
  logic     [      SymW-1:0] in_symbol;

  assign axis_take = s_axis_dl_tvalid && ready_q;
  assign hold_take = hold_valid && !slot_start && (state == DL_SEEK || state == DL_HEAD)
      && 32'(data_count) < DataDepth && 32'(tag_count) < TagDepth;
  assign in_valid = axis_take || hold_take;
  assign in_beat = hold_valid ? hold : '{
          data: s_axis_dl_tdata,
          user: s_axis_dl_tuser,
          last: s_axis_dl_tlast
      };
  assign in_sos = in_beat.user[4];
  assign in_symbol = in_beat.user[SymW-1:0];

  // position

  logic                    slot_open;
  logic         [SymW-1:0] expected;
  logic                    allocated;
  logic                    next_exists;
  span_t                   next_span;
  logic                    last_vector;
  logic         [SymW-1:0] tag_symbol;
  ilm_vec_tag_t            position_tag;

  assign slot_open = remaining != '0;
  assign expected = lowest(remaining);
  assign allocated = cur_valid && prb >= cur.prb_start;
  assign next_exists = next_index < alloc_count;
  assign next_span = to_span(active_alloc);
  assign last_vector = prb == PrbW'(Prbs - 1) && sc_in_prb == LastSc;

  always_comb begin
    logic [GroupW-1:0] group;
    logic              later_dl;

    later_dl = (dl_mask >> tag_symbol >> 1) != '0;
    group = GroupW'(prb >> group_shift);

    position_tag = '0;
    position_tag.dir = ILM_DIR_DL;
    position_tag.slot_tag = slot_tag;
    position_tag.symbol = tag_symbol;
    position_tag.sc = sc;
    position_tag.group = group;
    position_tag.alloc = cur_index;
    position_tag.unallocated = !allocated;
    position_tag.last_of_symbol = last_vector;
    position_tag.last_of_slot = last_vector && !later_dl;
    if (allocated) begin
      position_tag.first_of_group = sc_in_prb == '0
          && (prb & ((PrbW'(1) << group_shift) - 1'b1)) == '0;
      if (group != cur.group_last) begin
        position_tag.next_group = group + 1'b1;
        position_tag.next_valid = 1'b1;
      end else if (next_exists) begin
        position_tag.next_group = next_span.group_first;
        position_tag.next_valid = 1'b1;
      end else if (later_dl) begin
        position_tag.next_group = first_span.group_first;
        position_tag.next_valid = 1'b1;
      end
    end
  end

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
  logic                      tag_erased;
  logic                      timeout;
  logic                      idle;
  ilm_frm_e                  cause;

  assign idle = slot_open && ready_q && !s_axis_dl_tvalid
      && (state == DL_SEEK || state == DL_HEAD || state == DL_DATA || state == DL_DISCARD);
  assign timeout = idle && idle_timeout != '0 && idle_count + 1'b1 >= idle_timeout;

  always_comb begin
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
    tag_symbol = symbol;
    cause = ILM_FRM_NONE;
    left = remaining & ~(NumSymbols'(1) << symbol);

    unique case (state)
      DL_SEEK, DL_HEAD: begin
        if (in_valid) begin
          if (in_sos && (state == DL_HEAD || !slot_open)) begin
            // start of slot while a slot runs, or before one is active
            hold_store = 1'b1;
            if (state == DL_HEAD) begin
              cause = ILM_FRM_DL_EARLY_SOS;
              symbol_n = expected;
              fill_mode_n = FILL_CLOSE;
              state_n = DL_FILL;
            end else begin
              state_n = DL_WAIT;
            end
          end else if (!in_sos && state == DL_SEEK) begin
            if (packet_start) begin
              cause = ILM_FRM_DL_NO_SOS;
            end
          end else if (remaining[in_symbol] && in_symbol == expected) begin
            symbol_n = in_symbol;
            tag_symbol = in_symbol;
            state_n = DL_DATA;
            data_push = allocated;
            tag_push = 1'b1;
            pos_op = POS_ADVANCE;
            if (in_beat.last) begin
              cause = ILM_FRM_DL_LENGTH;
              fill_mode_n = FILL_PAD;
              state_n = DL_FILL;
            end
          end else if (remaining[in_symbol]) begin
            cause = ILM_FRM_DL_INDEX;
            hold_store = 1'b1;
            hold_started = 1'b1;
            symbol_n = expected;
            fill_mode_n = FILL_INDEX;
            fill_target_n = in_symbol;
            state_n = DL_FILL;
          end else begin
            cause   = ILM_FRM_DL_INDEX;
            state_n = in_beat.last ? DL_HEAD : DL_DISCARD;
          end
        end else if (timeout) begin
          cause = ILM_FRM_DL_TIMEOUT;
          symbol_n = expected;
          fill_mode_n = FILL_CLOSE;
          state_n = DL_FILL;
        end
      end

      DL_DATA: begin
        if (in_valid && in_sos) begin
          cause = ILM_FRM_DL_EARLY_SOS;
          hold_store = 1'b1;
          fill_mode_n = FILL_CLOSE;
          state_n = DL_FILL;
        end else if (in_valid) begin
          data_push = allocated;
          tag_push  = 1'b1;
          if (last_vector) begin
            remaining_n = left;
            pos_op = POS_RESET;
            if (in_beat.last) begin
              state_n = left != '0 ? DL_HEAD : DL_WAIT;
            end else begin
              cause   = ILM_FRM_DL_LENGTH;
              state_n = DL_DISCARD;
            end
          end else if (in_beat.last) begin
            cause = ILM_FRM_DL_LENGTH;
            pos_op = POS_ADVANCE;
            fill_mode_n = FILL_PAD;
            state_n = DL_FILL;
          end else begin
            pos_op = POS_ADVANCE;
          end
        end else if (timeout) begin
          cause = ILM_FRM_DL_TIMEOUT;
          fill_mode_n = FILL_CLOSE;
          state_n = DL_FILL;
        end
      end

      DL_DISCARD: begin
        if (in_valid && in_sos) begin
          hold_store = 1'b1;
          if (slot_open) begin
            cause = ILM_FRM_DL_EARLY_SOS;
            symbol_n = expected;
            fill_mode_n = FILL_CLOSE;
            state_n = DL_FILL;
          end else begin
            state_n = DL_WAIT;
          end
        end else if (in_valid && in_beat.last) begin
          state_n = slot_open ? DL_HEAD : DL_WAIT;
        end else if (!in_valid && timeout) begin
          cause = ILM_FRM_DL_TIMEOUT;
          symbol_n = expected;
          fill_mode_n = FILL_CLOSE;
          state_n = DL_FILL;
        end
      end

      DL_FILL: begin
        if (prb == PrbW'(Prbs)) begin
          remaining_n = left;
          pos_op = POS_RESET;
          unique case (fill_mode)
            FILL_PAD: state_n = left != '0 ? DL_HEAD : DL_WAIT;
            FILL_INDEX: begin
              if (lowest(left) == fill_target) begin
                state_n = DL_HEAD;
              end else begin
                symbol_n = lowest(left);
              end
            end
            default: begin
              if (left != '0) begin
                symbol_n = lowest(left);
              end else begin
                state_n = DL_WAIT;
              end
            end
          endcase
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
    tag_entry.tag.erased = tag_erased || !allocated;
    tag_entry.drop = '0;
    tag_entry.llrs = 7'(Beats);
  end

  // registers

  logic ready_n;
  logic hold_n;

  assign hold_n = hold_store || (hold_valid && !hold_clear);
  assign ready_n = !swap && !hold_n
      && (state_n == DL_SEEK || state_n == DL_HEAD || state_n == DL_DATA || state_n == DL_DISCARD)
      && 32'(data_count) + 32'(data_push) - 32'(data_pop) < DataDepth
      && 32'(tag_count) + 32'(tag_push) - 32'(tag_pop) < TagDepth;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= DL_SEEK;
      fill_mode <= FILL_PAD;
      fill_target <= '0;
      remaining <= '0;
      symbol <= '0;
      prb <= '0;
      sc_in_prb <= '0;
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

      if (axis_take && state == DL_SEEK) begin
        packet_start <= in_beat.last || in_sos;
      end else if (slot_start) begin
        packet_start <= 1'b1;
      end

      if (slot_start) begin
        state <= start_mask != '0 ? DL_SEEK : DL_WAIT;
        remaining <= start_mask;
        symbol <= '0;
        prb <= '0;
        sc_in_prb <= '0;
        sc <= '0;
        cur <= to_span(active_alloc);
        cur_valid <= active_slot.ul_alloc_first != '0;
        cur_index <= '0;
        next_index <= 5'd1;
      end else begin
        state <= state_n;
        fill_mode <= fill_mode_n;
        fill_target <= fill_target_n;
        remaining <= remaining_n;
        symbol <= symbol_n;

        unique case (pos_op)
          POS_ADVANCE: begin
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
          POS_RESET: begin
            prb <= '0;
            sc_in_prb <= '0;
            sc <= '0;
            cur <= first_span;
            cur_valid <= has_groups;
            cur_index <= '0;
            next_index <= 5'd1;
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

  // credits are counted in beats here, so the allocation and llr count are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [3:0] admit_alloc;
  logic [6:0] admit_llrs;
  /* verilator lint_on UNUSEDSIGNAL */

  ilm_io_admit #(
      .Cfg        (Cfg),
      .CreditW    (CreditW),
      .entry_t    (entry_t),
      .DataDepth  (DataDepth),
      .TagDepth   (TagDepth),
      .VectorBeats(1)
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
  ilm_io_dl_hold_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(axis_take && hold_valid));
  ilm_io_dl_slot_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_start |-> (state == DL_WAIT || state == DL_SEEK)
      && !tag_valid && !data_valid && data_count == '0);
  ilm_io_dl_alloc_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      !slot_start && cur_valid && next_exists |-> next_span.prb_start >= cur.prb_end);
  ilm_io_dl_alloc_direction :
  assert property (@(posedge clk) disable iff (!rst_n)
      !slot_start && cur_valid |-> next_index <= alloc_count);
  ilm_io_dl_prb_range :
  assert property (@(posedge clk) disable iff (!rst_n) prb <= PrbW'(Prbs));
  ilm_io_dl_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      vec_valid |-> vec_beat.beat == '0 && vec_beat.last_beat);
`endif

endmodule
