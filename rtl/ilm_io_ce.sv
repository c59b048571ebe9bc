module ilm_io_ce
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter type AllocT,
    parameter type JobT,
    parameter type CeBeatT,
    localparam int unsigned AxisW = axis_w(Cfg),
    localparam int unsigned QrLaneW = qr_lane_w(Cfg)
) (
    input logic clk,
    input logic rst_n,

    input  logic               s_axis_ce_tvalid,
    output logic               s_axis_ce_tready,
    input  logic [  AxisW-1:0] s_axis_ce_tdata,
    input  logic [CeUserW-1:0] s_axis_ce_tuser,
    input  logic               s_axis_ce_tlast,

    // the walk reads a few fields of the slot, its sigma and each allocation entry
    /* verilator lint_off UNUSEDSIGNAL */
    input  ilm_slot_t           pending_slot,
    input  ilm_slot_cfg_t       pending_cfg,
    output logic          [4:0] pending_alloc_index,
    input  AllocT               pending_alloc,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic ce_first_beat,

    output logic                 ce_valid,
    input  logic                 ce_ready,
    output CeBeatT               ce_beat,
    output logic   [QrLaneW-1:0] ce_lane,

    output ilm_io_events_t events
);

  localparam int unsigned Beats = beats_per_vector(Cfg);
  localparam int unsigned LayerW = layer_w(Cfg);
  localparam logic [QrLaneW-1:0] LastLane = QrLaneW'(Cfg.qr_lanes - 1);
  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  typedef enum logic [3:0] {
    CE_IDLE,
    CE_ENTER,
    CE_POSITION,
    CE_HEAD,
    CE_LOAD,
    CE_PAD,
    CE_FILL,
    CE_DISCARD,
    CE_TRIM
  } state_e;

  typedef enum logic [1:0] {
    FILL_NONE,
    FILL_TO,
    FILL_ALL
  } fill_e;

  // walk key orders downlink before uplink, then by prb
  typedef logic [PrbW:0] key_t;

  function automatic key_t walk_key(logic dir, logic [PrbW-1:0] prb);
    return {dir == ILM_DIR_UL, prb};
  endfunction

  state_e               state;
  fill_e                fill_mode;
  key_t                 target;
  logic   [   TagW-1:0] walk_tag;
  logic                 walk_valid;
  logic   [        4:0] alloc_index;
  logic   [   PrbW-1:0] prb;
  logic   [ LayerW-1:0] column;
  logic   [        1:0] beat;
  logic   [ CeExpW-1:0] exponent;
  logic                 finished;
  state_e               resume;
  logic                 first_sent;
  logic                 pending_block;
  logic                 ready_q;
  logic   [QrLaneW-1:0] job_lane;

  assign pending_alloc_index = alloc_index;
  assign s_axis_ce_tready = ready_q;

  // block header on the offered beat

  logic [  PrbW-1:0] block_prb;
  logic              block_dir;
  logic [CeExpW-1:0] block_exponent;
  logic [  TagW-1:0] block_tag;
  logic [  TagW-1:0] tag_age;
  key_t              block_key;

  assign block_prb = s_axis_ce_tuser[8:0];
  assign block_dir = s_axis_ce_tuser[9];
  assign block_exponent = s_axis_ce_tuser[15:10];
  assign block_tag = s_axis_ce_tuser[23:16];
  assign tag_age = block_tag - walk_tag;
  assign block_key = walk_key(block_dir, block_prb);

  // walk position

  logic [       1:0] group_shift;
  logic [  PrbW-1:0] group_mask;
  logic [  PrbW-1:0] prb_end;
  logic [GroupW-1:0] group;
  logic [  PrbW-1:0] group_base;
  logic [  PrbW-1:0] group_left;
  logic              group_start;
  logic              group_end;
  logic              prb_last;
  logic              block_end;
  key_t              walk_position;
  logic              walk_done;
  logic              last_alloc;
  JobT               job;

  always_comb begin
    case (pending_slot.group_size)
      3'd2: group_shift = 2'd1;
      3'd4: group_shift = 2'd2;
      default: group_shift = 2'd0;
    endcase
    group_mask = (PrbW'(1) << group_shift) - 1'b1;
    prb_end = pending_alloc.prb_start + pending_alloc.prb_count;
    group = GroupW'(prb >> group_shift);
    group_base = prb & ~group_mask;
    group_left = prb_end - group_base;
    group_start = (prb & group_mask) == '0 || prb == pending_alloc.prb_start;
    group_end = ((prb + 1'b1) & group_mask) == '0 || prb + 1'b1 == prb_end;
    prb_last = prb + 1'b1 == prb_end;
    block_end = column == LayerW'(pending_alloc.layers - 1'b1) && beat == 2'(Beats - 1);
    walk_position = walk_key(pending_alloc.dir, prb);
    walk_done = alloc_index >= pending_slot.alloc_count;
    last_alloc = 6'(alloc_index) + 6'd1 >= 6'(pending_slot.alloc_count);

    job.seq = pending_alloc.seq_first + SeqW'(group - pending_alloc.group_first);
    job.tag = walk_tag;
    job.dir = pending_alloc.dir;
    job.group = group;
    job.prb_count = (group_left > (PrbW'(1) << group_shift)) ? 3'(1 << group_shift) : 3'(group_left);
    job.layers = pending_alloc.layers;
    job.mode = pending_alloc.mode;
    job.list_size = pending_alloc.list_size;
    job.layer_ue = pending_alloc.layer_ue;
    job.layer_code = pending_alloc.layer_code;
    job.sigma_mant = pending_alloc.dir ? pending_cfg.alpha_mant : pending_cfg.sigma_mant;
    job.sigma_exp = pending_alloc.dir ? pending_cfg.alpha_exp : pending_cfg.sigma_exp;
  end

  // beats toward the qr lane

  logic                   out_push;
  logic                   out_push_ready;
  CeBeatT                 out_beat;
  logic   [OutCountW-1:0] out_count;
  logic                   out_room;

  assign out_room = 32'(out_count) < OutDepth;

  ilm_fifo #(
      .T    (CeBeatT),
      .Depth(OutDepth)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(out_push),
      .push_ready(out_push_ready),
      .push_data (out_beat),
      .pop_valid (ce_valid),
      .pop_ready (ce_ready),
      .pop_data  (ce_beat),
      .count     (out_count)
  );

  // lane of the head beat, reset because ilm_top selects ce_ready by it in every cycle
  logic [QrLaneW-1:0] head_lane;

  assign ce_lane = head_lane;

  // walk

  state_e   state_n;
  state_e   advance_state;
  fill_e    fill_mode_n;
  logic     take;
  logic     advance;
  logic     restart;
  ilm_frm_e cause;

  assign take = s_axis_ce_tvalid && ready_q;

  // the deadline count starts in the cycle of the beat itself
  assign ce_first_beat = take && pending_block && !first_sent;
  assign restart = state == CE_IDLE && pending_slot.valid
      && (!walk_valid || pending_slot.tag != walk_tag);

  always_comb begin
    state_n = state;
    fill_mode_n = fill_mode;
    out_push = 1'b0;
    out_beat = '0;
    out_beat.lane = job_lane;
    out_beat.job = job;
    out_beat.prb = 2'(prb & group_mask);
    out_beat.column = column;
    out_beat.beat = beat;
    out_beat.exponent = exponent;
    out_beat.last = group_end && block_end;
    advance = 1'b0;
    cause = ILM_FRM_NONE;

    unique case (state)
      CE_IDLE: begin
        if (restart) begin
          state_n = CE_ENTER;
        end
      end

      // the allocation entry is read one cycle after its index changes
      CE_ENTER: begin
        if (walk_done) begin
          state_n = CE_IDLE;
          fill_mode_n = FILL_NONE;
          if (fill_mode == FILL_TO) begin
            cause   = ILM_FRM_CE_UNMATCHED;
            state_n = CE_DISCARD;
          end
        end else begin
          state_n = CE_POSITION;
        end
      end

      CE_POSITION: begin
        if (!group_start || out_room) begin
          out_push = group_start;
          out_beat.header = 1'b1;
          out_beat.prb = '0;
          out_beat.column = '0;
          out_beat.beat = '0;
          out_beat.exponent = '0;
          out_beat.last = 1'b0;
          if (fill_mode == FILL_ALL || (fill_mode == FILL_TO && walk_position < target)) begin
            state_n = CE_FILL;
          end else begin
            fill_mode_n = FILL_NONE;
            state_n = CE_HEAD;
          end
        end
      end

      CE_HEAD: begin
        if (s_axis_ce_tvalid) begin
          if (tag_age == '0) begin
            if (block_key == walk_position) begin
              state_n = CE_LOAD;
            end else if (block_key > walk_position) begin
              cause = ILM_FRM_CE_MISSING;
              fill_mode_n = FILL_TO;
              state_n = CE_FILL;
            end else begin
              cause   = ILM_FRM_CE_UNMATCHED;
              state_n = CE_DISCARD;
            end
          end else if (tag_age[TagW-1]) begin
            cause   = ILM_FRM_CE_STALE;
            state_n = CE_DISCARD;
          end else begin
            // a newer slot's block ends this walk and waits for its own slot
            cause = ILM_FRM_CE_MISSING;
            fill_mode_n = FILL_ALL;
            state_n = CE_FILL;
          end
        end
      end

      CE_LOAD: begin
        if (take) begin
          out_push = 1'b1;
          out_beat.data = s_axis_ce_tdata;
          if (block_end) begin
            advance = 1'b1;
            if (!s_axis_ce_tlast) begin
              cause = ILM_FRM_CE_LENGTH;
            end
          end else if (s_axis_ce_tlast) begin
            cause   = ILM_FRM_CE_LENGTH;
            state_n = CE_PAD;
          end
        end
      end

      CE_PAD: begin
        out_push = out_room;
        advance  = out_room && block_end;
      end

      CE_FILL: begin
        out_push = out_room;
        out_beat.zero = 1'b1;
        out_beat.exponent = '0;
        advance = out_room && block_end;
      end

      CE_DISCARD: begin
        if (take && s_axis_ce_tlast) begin
          state_n = finished ? CE_IDLE : CE_HEAD;
        end
      end

      CE_TRIM: begin
        if (take && s_axis_ce_tlast) begin
          state_n = resume;
        end
      end

      default: begin
      end
    endcase

    // the walk ends with the push of its last beat, so nothing below reads the pending slot
    // again, which may already have been replaced by the time a long block is trimmed
    advance_state = CE_POSITION;
    if (prb_last && last_alloc) begin
      advance_state = CE_IDLE;
      if (fill_mode == FILL_TO) begin
        cause = ILM_FRM_CE_UNMATCHED;
        advance_state = CE_DISCARD;
      end
    end else if (prb_last) begin
      advance_state = CE_ENTER;
    end

    if (advance) begin
      state_n = (state == CE_LOAD && !s_axis_ce_tlast) ? CE_TRIM : advance_state;
      if (prb_last && last_alloc) begin
        fill_mode_n = FILL_NONE;
      end
    end
  end

  logic ready_n;

  assign ready_n = (state_n == CE_DISCARD || state_n == CE_TRIM)
      || (state_n == CE_LOAD && 32'(out_count) + 32'(out_push) - 32'(ce_valid && ce_ready) < OutDepth);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= CE_IDLE;
      fill_mode <= FILL_NONE;
      target <= '0;
      walk_tag <= '0;
      walk_valid <= 1'b0;
      alloc_index <= '0;
      prb <= '0;
      column <= '0;
      beat <= '0;
      exponent <= '0;
      finished <= 1'b0;
      resume <= CE_IDLE;
      first_sent <= 1'b0;
      pending_block <= 1'b0;
      ready_q <= 1'b0;
      job_lane <= '0;
      head_lane <= '0;
      events <= '0;
    end else begin
      state <= state_n;
      fill_mode <= fill_mode_n;
      ready_q <= ready_n;
      events.framing <= cause != ILM_FRM_NONE;
      events.cause <= cause;

      if (restart) begin
        walk_tag <= pending_slot.tag;
        walk_valid <= 1'b1;
        alloc_index <= '0;
        first_sent <= 1'b0;
        finished <= 1'b0;
      end

      if (state == CE_ENTER && walk_done) begin
        finished <= 1'b1;
      end

      if (state == CE_HEAD && s_axis_ce_tvalid) begin
        target <= block_key;
        exponent <= block_exponent;
        pending_block <= tag_age == '0;
        column <= '0;
        beat <= '0;
      end

      if (ce_first_beat) begin
        first_sent <= 1'b1;
      end

      // jobs go to the lanes in turn, in sequence order
      if (out_push && out_beat.last) begin
        job_lane <= (job_lane == LastLane) ? '0 : job_lane + 1'b1;
      end
      if (ce_valid && ce_ready && ce_beat.last) begin
        head_lane <= (head_lane == LastLane) ? '0 : head_lane + 1'b1;
      end

      if (take) begin
        pending_block <= 1'b0;
      end

      if (state == CE_ENTER && !walk_done) begin
        prb <= pending_alloc.prb_start;
      end

      if (state == CE_POSITION && state_n == CE_FILL) begin
        column <= '0;
        beat   <= '0;
      end

      // column and beat counters of the block in progress
      if (out_push && !out_beat.header) begin
        if (beat == 2'(Beats - 1)) begin
          beat   <= '0;
          column <= block_end ? '0 : column + 1'b1;
        end else begin
          beat <= beat + 1'b1;
        end
      end

      if (advance) begin
        column <= '0;
        beat   <= '0;
        resume <= advance_state;
        if (prb_last && last_alloc) begin
          finished <= 1'b1;
        end
        if (prb_last) begin
          alloc_index <= alloc_index + 1'b1;
        end else begin
          prb <= prb + 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  ilm_io_ce_out_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_push_ready);
  ilm_io_ce_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ce_valid && !ce_ready |=> ce_valid && $stable(
      ce_beat
  ));
  // the rest of a discarded or trimmed block is taken even after its slot has left PENDING
  ilm_io_ce_ready_only_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_ce_tready && state != CE_DISCARD && state != CE_TRIM |-> state == CE_LOAD
      && pending_slot.valid && walk_valid && pending_slot.tag == walk_tag);
  ilm_io_ce_header_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_push && out_beat.header |-> column == '0 && beat == '0);
  ilm_io_ce_layers_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      state != CE_IDLE && state != CE_ENTER && !finished |-> pending_alloc.layers != '0
      && 32'(pending_alloc.layers) <= Cfg.layers);

  // lane turn
  ilm_io_ce_lane_turn :
  assert property (@(posedge clk) disable iff (!rst_n) ce_valid |-> ce_beat.lane == head_lane);
  ilm_io_ce_input_stable :
  assume property (@(posedge clk) disable iff (!rst_n)
      s_axis_ce_tvalid && !s_axis_ce_tready |=> s_axis_ce_tvalid && $stable(
      s_axis_ce_tuser
  ));
`endif

endmodule
