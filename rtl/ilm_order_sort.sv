module ilm_order_sort
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter type OrderTokenT,
    localparam int unsigned Layers = Cfg.layers,
    localparam int unsigned WeightIncW = weight_inc_w(Cfg),
    localparam int unsigned RowAddrW = $clog2(OrderRowSlots * Layers),
    localparam int unsigned StageAddrW = $clog2(OrderStageSlots * Layers),
    localparam int unsigned QWordW = order_q_word_w(Cfg),
    localparam int unsigned XiWordW = order_xi_word_w(Cfg)
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic       in_valid,
    output logic       in_ready,
    input  OrderTokenT in_token,

    output logic                row_re,
    output logic [RowAddrW-1:0] row_raddr,
    input  logic [  QWordW-1:0] row_rdata,

    output logic                  stage_we,
    output logic [StageAddrW-1:0] stage_waddr,
    output logic [    QWordW-1:0] stage_wdata,

    output logic                  xi_we,
    output logic [StageAddrW-1:0] xi_waddr,
    output logic [   XiWordW-1:0] xi_wdata,

    output logic           rsqrt_req_valid,
    input  logic           rsqrt_req_ready,
    output ilm_rsqrt_req_t rsqrt_req,
    input  logic           rsqrt_rsp_valid,
    input  ilm_rsqrt_rsp_t rsqrt_rsp,

    output logic       out_valid,
    input  logic       out_ready,
    output OrderTokenT out_token,

    output logic [WeightIncW-1:0] sat_inc
);

  localparam int unsigned Lanes = Cfg.order_sort_lanes;
  localparam int unsigned Beats = (Layers + Lanes - 1) / Lanes;
  localparam int unsigned BeatW = $clog2(Beats + 1);
  localparam bit Split = Lanes == 1;
  localparam int unsigned LaneBeats = Split ? 2 * Beats : Beats;
  localparam int unsigned LaneBeatW = $clog2(LaneBeats + 1);
  localparam int unsigned RowW = (Layers > 1) ? $clog2(Layers) : 1;
  localparam int unsigned CountW = $clog2(Layers + 1);
  localparam int unsigned LayerW = layer_w(Cfg);
  localparam int unsigned LayerCntW = layer_cnt_w(Cfg);
  localparam int unsigned RowSlotW = $clog2(OrderRowSlots);
  localparam int unsigned StageSlotW = (OrderStageSlots > 1) ? $clog2(OrderStageSlots) : 1;
  localparam int unsigned NormW = 2 * QrW - 1 + $clog2(2 * Layers);
  localparam int unsigned TickW = 8;
  localparam int unsigned SatW = $clog2(4 * Lanes + 3);
  localparam logic [OrderMuW-1:0] MuOne = OrderMuW'(1) << (OrderMuW - 1);
  localparam logic [OrderMuW-1:0] LiveFloor = OrderMuW'(1) << QrW;
  localparam logic [OrderXiW-1:0] XiOne = OrderXiW'(1) << 16;

  // request ticks of a post-sort step, and the spacing of LMMSE rows
  localparam int unsigned AlphaAt = 2;
  localparam int unsigned BetaAt = 4;
  localparam int unsigned RowSpacing = 6;

  typedef logic [TickW-1:0] tick_t;

  typedef enum logic [1:0] {
    SORT_IDLE,
    SORT_DETECT,
    SORT_LMMSE,
    SORT_DONE
  } sort_state_e;

  function automatic logic code_valid(logic [3:0] code);
    return code >= ILM_MOD_QPSK && code <= ILM_MOD_QAM256;
  endfunction

  function automatic logic [BeatW-1:0] beats_for(logic [CountW-1:0] entries);
    logic [BeatW-1:0] count;
    count = BeatW'(Beats);
    for (int beat = Beats; beat >= 1; beat--) begin
      if (beat * Lanes >= int'(entries)) count = BeatW'(beat);
    end
    return count;
  endfunction

  function automatic logic [LaneBeatW-1:0] lane_beats_for(logic [CountW-1:0] entries);
    return LaneBeatW'(beats_for(entries)) * LaneBeatW'(LaneBeats / Beats);
  endfunction

  // job

  sort_state_e                  state;
  OrderTokenT                   tok;
  logic        [    CountW-1:0] layers;
  logic        [ LaneBeatW-1:0] beats;
  logic        [  RowSlotW-1:0] row_slot;
  logic        [StageSlotW-1:0] stage_slot;
  logic                         accept;
  logic                         detect_in;
  logic                         skip_in;
  logic        [    CountW-1:0] layers_in;
  logic        [    Layers-1:0] rows_in;
  logic        [           3:0] codes      [Layers];

  // the next job may enter in the cycle the finished one leaves
  assign in_ready = state == SORT_IDLE || (state == SORT_DONE && out_ready);
  assign accept = in_valid && in_ready;
  assign layers_in = (in_token.job.layers > LayerCntW'(Layers)) ? CountW'(Layers)
      : CountW'(in_token.job.layers);
  assign skip_in = in_token.singular || layers_in == '0;
  assign detect_in = in_token.job.mode == ILM_MODE_DF || in_token.job.mode == ILM_MODE_CHASE;

  always_comb begin
    for (int row = 0; row < Layers; row++) begin
      rows_in[row] = CountW'(row) < layers_in;
      codes[row]   = tok.job.layer_code[tok.perm[RowW'(row)]];
    end
  end

  // program state

  tick_t                          tick;
  logic  [  CountW-1:0]           taken_count;
  logic  [    RowW-1:0]           stage;
  logic  [  Layers-1:0]           taken;
  logic  [  Layers-1:0][RowW-1:0] pivots;
  logic  [    RowW-1:0]           pivot_row;
  logic  [OrderMuW-1:0]           pivot_mu;
  logic                           pivot_final;
  logic                           skip;
  tick_t                          xi_read_at;
  logic                           stepping;
  logic                           pivot_event;
  logic                           pick_final;
  logic  [    RowW-1:0]           pick_row;
  logic  [   NormW-1:0]           pick_norm;
  logic  [OrderMuW-1:0]           pick_mu;

  // a stage asks for its weights after its pivot request, the last stage at once, and step 0
  // then asks for the noise level, squared by the weight multiplier two cycles before
  logic                           alpha_tick;
  tick_t                          beta_at;
  tick_t                          noise_at;
  logic                           noise_tick;

  assign alpha_tick = stepping && !pivot_final && tick == tick_t'(AlphaAt);
  assign beta_at = pivot_final ? tick_t'(BetaAt - AlphaAt) : tick_t'(BetaAt);
  assign noise_at = beta_at + tick_t'(BetaAt - AlphaAt);
  assign noise_tick = stepping && taken_count == CountW'(1) && tick == noise_at;

  // row walks: the job's rows into the norms, and per step the dot products, coefficients,
  // omega updates and xi updates of the rows left

  logic                 load_active;
  logic [     RowW-1:0] load_row;
  logic                 dot_active;
  logic [     RowW-1:0] dot_row;
  logic [LaneBeatW-1:0] dot_beat;
  logic                 dot_last_beat;
  logic                 coef_active;
  logic [     RowW-1:0] coef_row;
  logic                 coef_first_beat;
  logic                 update_active;
  logic [     RowW-1:0] update_row;
  logic [LaneBeatW-1:0] update_beat;
  logic                 update_first_row;
  logic                 update_last_beat;
  logic                 update_last_row;
  logic                 xi_active;
  logic [     RowW-1:0] xi_row;
  logic [LaneBeatW-1:0] xi_beat;
  logic                 xi_last_beat;
  logic [     RowW-1:0] xi_stage;

  // rows read from the shared row RAM: loaded for the post-sort, or copied in LMMSE

  logic                 load_valid;
  logic [     RowW-1:0] load_row_1;
  logic [    BeatW-1:0] load_beat_1;
  logic                 load_first_row_1;
  logic                 load_first_beat_1;
  logic                 load_last_beat_1;
  logic                 load_last_row_1;
  logic [ RowAddrW-1:0] row_base;
  logic [     RowW-1:0] copy_row;
  logic                 copy_read;
  logic                 copy_valid;
  logic [     RowW-1:0] copy_row_1;

  // the first row is read in the cycle of acceptance, before a job leaving the step has moved
  // the slot on
  logic [ RowSlotW-1:0] row_slot_next;
  logic [ RowSlotW-1:0] row_slot_now;

  assign row_slot_next = (row_slot == RowSlotW'(OrderRowSlots - 1)) ? '0 : row_slot + 1'b1;
  assign row_slot_now = (state == SORT_DONE && out_ready) ? row_slot_next : row_slot;
  assign row_base = RowAddrW'(row_slot_now * Layers);
  assign copy_row = RowW'(tick - 1'b1);
  assign copy_read = state == SORT_LMMSE && tick != '0 && tick <= tick_t'(layers);

  always_comb begin
    row_re = load_active || copy_read;
    row_raddr = row_base + RowAddrW'(load_active ? load_row : copy_row);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_valid <= 1'b0;
    end else begin
      copy_valid <= copy_read;
    end
  end

  always_ff @(posedge clk) begin
    copy_row_1 <= copy_row;
  end

  // shared reciprocal square root

  logic                       alpha_valid;
  logic        [RsqrtInW-1:0] alpha_value;
  logic                       beta_valid;
  logic        [RsqrtInW-1:0] beta_value;
  logic        [   2*QrW-1:0] noise_square;
  logic        [     QrW-1:0] iota;
  logic signed [    ExpW-1:0] iota_exp;
  logic        [     QrW-1:0] p1;
  logic signed [    ExpW-1:0] p1_exp;
  logic        [     QrW-1:0] g1;
  logic signed [    ExpW-1:0] g1_exp;
  logic        [     QrW-1:0] noise_mant;
  logic signed [    ExpW-1:0] noise_exp;
  logic        [  CountW-1:0] copy_next;
  logic        [         2:0] copy_phase;
  logic                       copy_more;

  assign copy_more = state == SORT_LMMSE && copy_next < layers && tick != '0;

  always_comb begin
    alpha_valid = 1'b0;
    alpha_value = RsqrtInW'(pivot_mu);
    beta_valid  = 1'b0;
    beta_value  = RsqrtInW'(MuOne - pivot_mu);
    if (pivot_event && pick_final) begin
      alpha_valid = 1'b1;
      alpha_value = RsqrtInW'(pick_mu);
    end
    if (alpha_tick) begin
      alpha_valid = 1'b1;
    end
    if (stepping && tick == beta_at) begin
      beta_valid = 1'b1;
    end
    if (copy_more && copy_phase == '0) begin
      alpha_valid = 1'b1;
      alpha_value = RsqrtInW'(tok.row_mu[RowW'(copy_next)]);
    end
    if (copy_more && copy_phase == 3'(BetaAt - AlphaAt)) begin
      beta_valid = 1'b1;
      beta_value = RsqrtInW'(MuOne - tok.row_mu[RowW'(copy_next)]);
    end
  end

  ilm_order_sort_rsqrt u_rsqrt (
      .clk        (clk),
      .rst_n      (rst_n),
      .pivot_valid(pivot_event && !pick_final),
      .pivot_value(RsqrtInW'(pick_norm)),
      .alpha_valid(alpha_valid),
      .alpha_value(alpha_value),
      .beta_valid (beta_valid),
      .beta_value (beta_value),
      .noise_valid(noise_tick),
      .noise_value(RsqrtInW'(noise_square)),
      .req_valid  (rsqrt_req_valid),
      .req_ready  (rsqrt_req_ready),
      .req        (rsqrt_req),
      .rsp_valid  (rsqrt_rsp_valid),
      .rsp        (rsqrt_rsp),
      .iota       (iota),
      .iota_exp   (iota_exp),
      .p1         (p1),
      .p1_exp     (p1_exp),
      .g1         (g1),
      .g1_exp     (g1_exp),
      .noise_mant (noise_mant),
      .noise_exp  (noise_exp)
  );

  // rows: working RAMs, lanes, coefficients and norms

  logic [ QWordW-1:0] omega_rdata;
  logic [XiWordW-1:0] xi_rdata;
  logic               norm_valid;
  logic [   RowW-1:0] norm_row;
  logic               norm_first_row;
  logic               norm_last_row;
  logic [  NormW-1:0] norm;
  logic [2*Lanes-1:0] update_clip;
  logic [2*Lanes-1:0] xi_clip;
  logic               coef_clip;

  ilm_order_sort_rows #(
      .Cfg(Cfg)
  ) u_rows (
      .clk             (clk),
      .rst_n           (rst_n),
      .load_valid      (load_valid),
      .load_row        (load_row_1),
      .load_beat       (load_beat_1),
      .load_first_beat (load_first_beat_1),
      .load_last_beat  (load_last_beat_1),
      .load_first_row  (load_first_row_1),
      .load_last_row   (load_last_row_1),
      .load_rdata      (row_rdata),
      .pivot_read      (stepping && tick == tick_t'(1)),
      .pivot_take      (stepping && tick == tick_t'(2)),
      .xi_read         (stepping && tick == xi_read_at),
      .xi_take         (stepping && tick == xi_read_at + 1'b1),
      .pivot_row       (pivot_row),
      .omega_rdata     (omega_rdata),
      .xi_rdata        (xi_rdata),
      .dot_valid       (dot_active),
      .dot_row         (dot_row),
      .dot_beat        (dot_beat),
      .dot_last_beat   (dot_last_beat),
      .coef_valid      (coef_active && coef_first_beat),
      .coef_row        (coef_row),
      .iota            (iota),
      .iota_exp        (iota_exp),
      .skip            (skip),
      .update_valid    (update_active),
      .update_row      (update_row),
      .update_beat     (update_beat),
      .update_last_beat(update_last_beat),
      .update_first_row(update_first_row),
      .update_last_row (update_last_row),
      .xi_valid        (xi_active),
      .xi_row          (xi_row),
      .xi_beat         (xi_beat),
      .xi_last_beat    (xi_last_beat),
      .xi_stage        (xi_stage),
      .pivots          (pivots),
      .norm_valid      (norm_valid),
      .norm_row        (norm_row),
      .norm_first_row  (norm_first_row),
      .norm_last_row   (norm_last_row),
      .norm            (norm),
      .update_clip     (update_clip),
      .xi_clip         (xi_clip),
      .coef_clip       (coef_clip)
  );

  // pivot choice and the step program

  ilm_order_sort_program #(
      .Layers(Layers),
      .Lanes (Lanes),
      .TickW (TickW)
  ) u_program (
      .clk              (clk),
      .rst_n            (rst_n),
      .detecting        (state == SORT_DETECT),
      .start            (accept),
      .start_rows       (rows_in),
      .tick             (tick),
      .layers           (layers),
      .beats            (beats),
      .first_valid      (tok.first_valid),
      .first            (RowW'(tok.first)),
      .load_start       (accept && detect_in && !skip_in),
      .load_beats       (beats_for(layers_in)),
      .norm_valid       (norm_valid),
      .norm             (norm),
      .norm_row         (norm_row),
      .norm_first_row   (norm_first_row),
      .norm_last_row    (norm_last_row),
      .stepping         (stepping),
      .taken_count      (taken_count),
      .stage            (stage),
      .taken            (taken),
      .pivot_event      (pivot_event),
      .pick_final       (pick_final),
      .pick_row         (pick_row),
      .pick_norm        (pick_norm),
      .pick_mu          (pick_mu),
      .pivot_row        (pivot_row),
      .pivot_mu         (pivot_mu),
      .pivot_final      (pivot_final),
      .skip             (skip),
      .pivots           (pivots),
      .xi_read_at       (xi_read_at),
      .load_active      (load_active),
      .load_row         (load_row),
      .load_valid       (load_valid),
      .load_row_1       (load_row_1),
      .load_beat_1      (load_beat_1),
      .load_first_row_1 (load_first_row_1),
      .load_first_beat_1(load_first_beat_1),
      .load_last_beat_1 (load_last_beat_1),
      .load_last_row_1  (load_last_row_1),
      .dot_active       (dot_active),
      .dot_row          (dot_row),
      .dot_beat         (dot_beat),
      .dot_last_beat    (dot_last_beat),
      .coef_active      (coef_active),
      .coef_row         (coef_row),
      .coef_first_beat  (coef_first_beat),
      .update_active    (update_active),
      .update_row       (update_row),
      .update_beat      (update_beat),
      .update_first_row (update_first_row),
      .update_last_beat (update_last_beat),
      .update_last_row  (update_last_row),
      .xi_active        (xi_active),
      .xi_row           (xi_row),
      .xi_beat          (xi_beat),
      .xi_last_beat     (xi_last_beat),
      .xi_stage         (xi_stage)
  );

  // stage RAM rows: omega^s and xi^s of the pivot as taken, or the LMMSE rows as they are

  logic [StageAddrW-1:0] stage_base;

  assign stage_base = StageAddrW'(stage_slot * Layers);

  always_comb begin
    stage_we = (stepping && tick == tick_t'(2)) || copy_valid;
    stage_waddr = stage_base + StageAddrW'(copy_valid ? copy_row_1 : stage);
    stage_wdata = copy_valid ? row_rdata : omega_rdata;
  end

  always_comb begin
    logic [Layers-1:0][2*OrderXiW-1:0] word;
    word = xi_rdata;
    for (int column = 0; column < Layers; column++) begin
      if (RowW'(column) == pivot_row) begin
        word[column] = {OrderXiW'(0), XiOne};
      end else if (!taken[column]) begin
        word[column] = '0;
      end
    end
    xi_we = stepping && tick == xi_read_at + 1'b1;
    xi_waddr = stage_base + StageAddrW'(stage);
    xi_wdata = word;
  end

  // weights, one row at a time from its alpha request on

  logic                           weight_start;
  logic        [        RowW-1:0] weight_row;
  logic                           ctx_we;
  logic        [        RowW-1:0] ctx_row;
  logic        [    OrderMuW-1:0] ctx_d;
  logic        [             3:0] ctx_code;
  logic signed [     OrderHW-1:0] ctx_h;
  logic                           v_valid;
  logic        [        RowW-1:0] v_row;
  logic        [ WeightMantW-1:0] v_mant;
  logic        [WeightShiftW-1:0] v_shift;
  logic                           w_valid;
  logic        [        RowW-1:0] w_row;
  logic        [ WeightMantW-1:0] w_mant;
  logic        [WeightShiftW-1:0] w_shift;
  logic                           w_clamp;
  logic                           g_valid;
  logic        [        RowW-1:0] g_row;
  logic        [  OrderGainW-1:0] g_gain;
  logic signed [        ExpW-1:0] g_exp;
  logic signed [OrderRowExpW-1:0] g_row_exp;
  logic                           big_g_valid;
  logic        [        RowW-1:0] big_g_row;
  logic        [  OrderGainW-1:0] big_g;

  always_comb begin
    ctx_we = stepping && tick == tick_t'(1);
    ctx_row = stage;
    ctx_d = MuOne - pivot_mu;
    ctx_code = codes[pivot_row];
    ctx_h = '0;
    if (copy_read) begin
      ctx_we = 1'b1;
      ctx_row = copy_row;
      ctx_d = MuOne - tok.row_mu[copy_row];
      ctx_code = codes[copy_row];
      ctx_h = $signed(tok.row_h[copy_row]);
    end
  end

  always_comb begin
    weight_start = 1'b0;
    weight_row   = stage;
    if (pivot_event && pick_final) begin
      weight_start = 1'b1;
      weight_row   = RowW'(taken_count);
    end
    if (alpha_tick) begin
      weight_start = 1'b1;
    end
    if (copy_more && copy_phase == '0) begin
      weight_start = 1'b1;
      weight_row   = RowW'(copy_next);
    end
  end

  ilm_order_sort_weight #(
      .Cfg(Cfg)
  ) u_weight (
      .clk         (clk),
      .rst_n       (rst_n),
      .square_valid(stepping && taken_count == CountW'(1) && tick == noise_at - tick_t'(2)),
      .square_value(tok.sigma),
      .square      (noise_square),
      .ctx_we      (ctx_we),
      .ctx_row     (ctx_row),
      .ctx_d       (ctx_d),
      .ctx_code    (ctx_code),
      .ctx_h       (ctx_h),
      .start       (weight_start),
      .start_row   (weight_row),
      .detect      (state == SORT_DETECT),
      .exponent    (tok.exponent),
      .p1          (p1),
      .p1_exp      (p1_exp),
      .g1          (g1),
      .g1_exp      (g1_exp),
      .noise_mant  (noise_mant),
      .noise_exp   (noise_exp),
      .v_valid     (v_valid),
      .v_row       (v_row),
      .v_mant      (v_mant),
      .v_shift     (v_shift),
      .w_valid     (w_valid),
      .w_row       (w_row),
      .w_mant      (w_mant),
      .w_shift     (w_shift),
      .w_clamp     (w_clamp),
      .g_valid     (g_valid),
      .g_row       (g_row),
      .g           (g_gain),
      .g_exp       (g_exp),
      .row_exp     (g_row_exp),
      .big_g_valid (big_g_valid),
      .big_g_row   (big_g_row),
      .big_g       (big_g)
  );

  // control

  logic last_row_done;

  assign last_row_done = big_g_valid && CountW'(big_g_row) == layers - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= SORT_IDLE;
      tick <= '0;
      row_slot <= '0;
      stage_slot <= '0;
      copy_next <= '0;
      copy_phase <= '0;
      layers <= '0;
      beats <= '0;
    end else begin
      if (tick != '1) begin
        tick <= tick + 1'b1;
      end
      if (state == SORT_DONE && out_ready) begin
        state <= SORT_IDLE;
        row_slot <= row_slot_next;
        stage_slot <= (stage_slot == StageSlotW'(OrderStageSlots - 1)) ? '0 : stage_slot + 1'b1;
      end
      if (accept) begin
        layers <= layers_in;
        beats <= lane_beats_for(layers_in);
        tick <= tick_t'(1);
        copy_next <= '0;
        copy_phase <= '0;
        if (skip_in) begin
          state <= SORT_DONE;
        end else if (detect_in) begin
          state <= SORT_DETECT;
        end else begin
          state <= SORT_LMMSE;
        end
      end
      case (state)
        SORT_DETECT: begin
          if (pivot_event) begin
            tick <= tick_t'(1);
          end
          if (last_row_done) begin
            state <= SORT_DONE;
          end
        end
        SORT_LMMSE: begin
          if (copy_more) begin
            copy_phase <= (copy_phase == 3'(RowSpacing - 1)) ? '0 : copy_phase + 1'b1;
            if (copy_phase == 3'(RowSpacing - 1)) begin
              copy_next <= copy_next + 1'b1;
            end
          end
          if (last_row_done) begin
            state <= SORT_DONE;
          end
        end
        default: ;
      endcase
    end
  end

  // the token: the step's own fields cleared on entry, then the row view as it is formed

  always_ff @(posedge clk) begin
    if (accept) begin
      tok <= in_token;
      tok.pivot <= '0;
      tok.row_live <= '0;
      tok.row_gain <= '0;
      tok.row_exp <= '0;
      tok.w_mant <= '0;
      tok.w_shift <= '0;
      tok.v_mant <= '0;
      tok.v_shift <= '0;
      tok.fb_gain <= '0;
      tok.fb_exp <= '0;
      for (int row = 0; row < Layers; row++) begin
        tok.row_layer[row] <= (row < int'(layers_in) && (skip_in || !detect_in))
            ? in_token.perm[row] : '0;
      end
    end else begin
      if (pivot_event) begin
        tok.pivot[RowW'(taken_count)] <= LayerW'(pick_row);
        tok.row_layer[RowW'(taken_count)] <= tok.perm[pick_row];
      end
      if (ctx_we) begin
        tok.row_live[ctx_row] <= code_valid(ctx_code) && ctx_d >= LiveFloor;
      end
      if (v_valid && tok.row_live[v_row] && state == SORT_DETECT) begin
        tok.v_mant[v_row]  <= v_mant;
        tok.v_shift[v_row] <= v_shift;
      end
      if (w_valid && tok.row_live[w_row]) begin
        tok.w_mant[w_row]  <= w_mant;
        tok.w_shift[w_row] <= w_shift;
      end
      if (g_valid && tok.row_live[g_row]) begin
        tok.row_exp[g_row] <= g_row_exp;
        if (state == SORT_DETECT) begin
          tok.fb_gain[g_row] <= g_gain;
          tok.fb_exp[g_row]  <= g_exp;
        end else begin
          tok.row_gain[g_row] <= g_gain;
        end
      end
      if (big_g_valid && tok.row_live[big_g_row] && state == SORT_DETECT) begin
        tok.row_gain[big_g_row] <= big_g;
      end
    end
  end

  assign out_valid = state == SORT_DONE;
  assign out_token = tok;

  // saturations: updates of omega and xi, replaced s_j, clamped live w_m

  logic [SatW-1:0] sat_count;

  always_comb begin
    sat_count = SatW'(coef_clip) + SatW'(w_valid && w_clamp && tok.row_live[w_row]);
    for (int flag = 0; flag < 2 * Lanes; flag++) begin
      sat_count = sat_count + SatW'(update_clip[flag]) + SatW'(xi_clip[flag]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_inc <= '0;
    end else begin
      sat_inc <= WeightIncW'(sat_count);
    end
  end

`ifndef SYNTHESIS
  ilm_order_sort_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_token
  ));
  ilm_order_sort_sat_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(sat_count) <= order_step_sat_flags(
      2 * Lanes
  ));
  ilm_order_sort_row_read_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(load_active && copy_read));
  ilm_order_sort_stage_write_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(stepping && tick == tick_t'(2) && copy_valid));
`endif

endmodule
