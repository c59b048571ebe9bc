module ilm_order_sort_program
  import ilm_pkg::*;
#(
    parameter  int unsigned Layers    = 8,
    parameter  int unsigned Lanes     = 8,
    parameter  int unsigned TickW     = 8,
    localparam int unsigned Beats     = (Layers + Lanes - 1) / Lanes,
    localparam int unsigned BeatW     = $clog2(Beats + 1),
    localparam int unsigned LaneBeats = (Lanes == 1) ? 2 * Beats : Beats,
    localparam int unsigned LaneBeatW = $clog2(LaneBeats + 1),
    localparam int unsigned RowW      = (Layers > 1) ? $clog2(Layers) : 1,
    localparam int unsigned CountW    = $clog2(Layers + 1),
    localparam int unsigned NormW     = 2 * QrW - 1 + $clog2(2 * Layers)
) (
    input logic clk,
    input logic rst_n,

    input logic                 detecting,
    input logic                 start,
    input logic [   Layers-1:0] start_rows,
    input logic [    TickW-1:0] tick,
    input logic [   CountW-1:0] layers,
    input logic [LaneBeatW-1:0] beats,
    input logic                 first_valid,
    input logic [     RowW-1:0] first,
    input logic                 load_start,
    input logic [    BeatW-1:0] load_beats,
    input logic                 norm_valid,
    input logic [    NormW-1:0] norm,
    input logic [     RowW-1:0] norm_row,
    input logic                 norm_first_row,
    input logic                 norm_last_row,

    output logic                          stepping,
    output logic [  CountW-1:0]           taken_count,
    output logic [    RowW-1:0]           stage,
    output logic [  Layers-1:0]           taken,
    output logic                          pivot_event,
    output logic                          pick_final,
    output logic [    RowW-1:0]           pick_row,
    output logic [   NormW-1:0]           pick_norm,
    output logic [OrderMuW-1:0]           pick_mu,
    output logic [    RowW-1:0]           pivot_row,
    output logic [OrderMuW-1:0]           pivot_mu,
    output logic                          pivot_final,
    output logic                          skip,
    output logic [  Layers-1:0][RowW-1:0] pivots,
    output logic [   TickW-1:0]           xi_read_at,

    output logic                 load_active,
    output logic [     RowW-1:0] load_row,
    output logic                 load_valid,
    output logic [     RowW-1:0] load_row_1,
    output logic [    BeatW-1:0] load_beat_1,
    output logic                 load_first_row_1,
    output logic                 load_first_beat_1,
    output logic                 load_last_beat_1,
    output logic                 load_last_row_1,
    output logic                 dot_active,
    output logic [     RowW-1:0] dot_row,
    output logic [LaneBeatW-1:0] dot_beat,
    output logic                 dot_last_beat,
    output logic                 coef_active,
    output logic [     RowW-1:0] coef_row,
    output logic                 coef_first_beat,
    output logic                 update_active,
    output logic [     RowW-1:0] update_row,
    output logic [LaneBeatW-1:0] update_beat,
    output logic                 update_first_row,
    output logic                 update_last_beat,
    output logic                 update_last_row,
    output logic                 xi_active,
    output logic [     RowW-1:0] xi_row,
    output logic [LaneBeatW-1:0] xi_beat,
    output logic                 xi_last_beat,
    output logic [     RowW-1:0] xi_stage
);

  localparam logic [OrderMuW-1:0] MuOne = OrderMuW'(1) << (OrderMuW - 1);

  // Step program, in cycles from the pivot decision. The pivot request may wait one cycle for
  // the arbiter and is answered ten cycles after its grant, so iota is ready at IotaAt. A dot
  // product is complete DotLat cycles after the read of its last beat, a coefficient CoefLat
  // cycles after its issue, and the lanes are free LaneSpare cycles before a step's xi updates end.
  // With one lane the coefficients come from one multiplier in CoefPasses passes a row, and the
  // lane takes two beats an entry, as it forms a product from one part of the row entry at a time.
  localparam int unsigned IotaAt = 13;
  localparam int unsigned DotLat = 4;
  localparam bit CoefSerial = Lanes == 1;
  localparam int unsigned CoefLat = CoefSerial ? 7 : 3;
  localparam int unsigned CoefPasses = 4;
  localparam int unsigned CoefBeatW = $clog2(
      ((LaneBeats > CoefPasses) ? LaneBeats : CoefPasses) + 1
  );
  localparam int unsigned DotFirst = 2;
  localparam int unsigned LaneSpare = 5;

  typedef logic [TickW-1:0] tick_t;

  function automatic logic [OrderMuW-1:0] mse_of(logic [NormW-1:0] value);
    logic [NormW:0] rounded;
    rounded = ({1'b0, value} + (NormW + 1)'(1 << 11)) >> 12;
    return (rounded > (NormW + 1)'(MuOne)) ? MuOne : OrderMuW'(rounded);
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

  function automatic tick_t tick_max(tick_t a, tick_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic tick_t tick_less(tick_t a, tick_t b);
    return (a > b) ? a - b : '0;
  endfunction

  logic  [   CountW-1:0] step_rows;
  logic  [LaneBeatW-1:0] xi_beats;
  tick_t                 dot_at;
  tick_t                 coef_at;
  logic  [CoefBeatW-1:0] coef_beats;
  tick_t                 update_at;
  tick_t                 xi_at;
  logic                  work;
  logic                  dot_start;
  logic                  coef_start;
  logic                  update_start;
  logic                  xi_start;

  logic  [    BeatW-1:0] load_beat;
  logic                  load_first_row;
  logic                  load_first_beat;
  logic                  load_last_beat;
  logic                  load_last_row;

  logic  [   Layers-1:0] remain;
  tick_t                 xi_span;
  tick_t                 xi_span_prev;

  assign stepping = detecting && taken_count != '0;
  assign work = stepping && step_rows != '0;

  // rows left and taken, and the step index, by pivot

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_count <= '0;
      stage <= '0;
      remain <= '0;
      taken <= '0;
      xi_span_prev <= '0;
    end else if (start) begin
      taken_count <= '0;
      remain <= start_rows;
      taken <= '0;
      xi_span_prev <= '0;
    end else if (pivot_event) begin
      stage <= RowW'(taken_count);
      taken_count <= taken_count + 1'b1;
      remain[pick_row] <= 1'b0;
      taken[pick_row] <= 1'b1;
      xi_span_prev <= xi_span;
    end
  end
  assign dot_start = work && tick == dot_at - 1'b1;
  assign coef_start = work && tick == coef_at - 1'b1;
  assign update_start = work && tick == update_at - 1'b1;
  assign xi_start = work && tick == xi_at - 1'b1;

  ilm_order_sort_walk #(
      .Layers   (Layers),
      .BeatW    (BeatW),
      .Immediate(1'b1)
  ) u_load_walk (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (load_start),
      .rows      (start_rows),
      .beats     (load_beats),
      .active    (load_active),
      .row       (load_row),
      .beat      (load_beat),
      .first_row (load_first_row),
      .first_beat(load_first_beat),
      .last_beat (load_last_beat),
      .last_row  (load_last_row)
  );

  // the load walk addresses the row RAM, whose word arrives a cycle later

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid <= 1'b0;
    end else begin
      load_valid <= load_active;
    end
  end

  always_ff @(posedge clk) begin
    load_row_1 <= load_row;
    load_beat_1 <= load_beat;
    load_first_row_1 <= load_first_row;
    load_first_beat_1 <= load_first_beat;
    load_last_beat_1 <= load_last_beat;
    load_last_row_1 <= load_last_row;
  end

  // verilator lint_off PINCONNECTEMPTY
  // these walks have no use for some of the position outputs

  ilm_order_sort_walk #(
      .Layers(Layers),
      .BeatW (LaneBeatW)
  ) u_dot_walk (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (dot_start),
      .rows      (remain),
      .beats     (beats),
      .active    (dot_active),
      .row       (dot_row),
      .beat      (dot_beat),
      .first_row (),
      .first_beat(),
      .last_beat (dot_last_beat),
      .last_row  ()
  );

  ilm_order_sort_walk #(
      .Layers(Layers),
      .BeatW (CoefBeatW)
  ) u_coef_walk (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (coef_start),
      .rows      (remain),
      .beats     (coef_beats),
      .active    (coef_active),
      .row       (coef_row),
      .beat      (),
      .first_row (),
      .first_beat(coef_first_beat),
      .last_beat (),
      .last_row  ()
  );

  ilm_order_sort_walk #(
      .Layers(Layers),
      .BeatW (LaneBeatW)
  ) u_xi_walk (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (xi_start),
      .rows      (remain),
      .beats     (xi_beats),
      .active    (xi_active),
      .row       (xi_row),
      .beat      (xi_beat),
      .first_row (),
      .first_beat(),
      .last_beat (xi_last_beat),
      .last_row  ()
  );

  ilm_order_sort_walk #(
      .Layers(Layers),
      .BeatW (LaneBeatW)
  ) u_update_walk (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (update_start),
      .rows      (remain),
      .beats     (beats),
      .active    (update_active),
      .row       (update_row),
      .beat      (update_beat),
      .first_row (update_first_row),
      .first_beat(),
      .last_beat (update_last_beat),
      .last_row  (update_last_row)
  );

  // verilator lint_on PINCONNECTEMPTY

  // a step's xi updates may run past the next pivot, so they keep their own step index
  always_ff @(posedge clk) begin
    if (xi_start) begin
      xi_stage <= stage;
    end
  end


  // pivot: least norm of the rows left, lowest row on a tie, or the selected first row. Each
  // norm's MSE is formed as it arrives, beside the compare, so that the last stage's weight request
  // leaves in the pivot cycle.

  logic [    RowW-1:0] best_row;
  logic [   NormW-1:0] best_norm;
  logic [OrderMuW-1:0] best_mu;
  logic [   NormW-1:0] first_norm;
  logic [OrderMuW-1:0] first_mu;
  logic [    RowW-1:0] first_row;
  logic [OrderMuW-1:0] norm_mu;
  logic                better;
  logic                first_now;
  logic [    RowW-1:0] lead_row;
  logic [   NormW-1:0] lead_norm;
  logic [OrderMuW-1:0] lead_mu;
  logic [   NormW-1:0] first_norm_now;
  logic [OrderMuW-1:0] first_mu_now;
  logic                pick_first;

  assign first_row = first;
  assign norm_mu = mse_of(norm);
  assign better = norm_first_row || norm < best_norm;
  assign first_now = norm_row == first_row;
  assign lead_row = better ? norm_row : best_row;
  assign lead_norm = better ? norm : best_norm;
  assign lead_mu = better ? norm_mu : best_mu;
  assign first_norm_now = first_now ? norm : first_norm;
  assign first_mu_now = first_now ? norm_mu : first_mu;
  assign pick_first = taken_count == '0 && first_valid;
  assign pivot_event = detecting && norm_valid && norm_last_row;
  assign pick_row = pick_first ? first_row : lead_row;
  assign pick_norm = pick_first ? first_norm_now : lead_norm;
  assign pick_mu = pick_first ? first_mu_now : lead_mu;
  assign pick_final = taken_count == layers - 1'b1;

  always_ff @(posedge clk) begin
    if (norm_valid) begin
      best_row   <= lead_row;
      best_norm  <= lead_norm;
      best_mu    <= lead_mu;
      first_norm <= first_norm_now;
      first_mu   <= first_mu_now;
    end
    if (pivot_event) begin
      pivot_row                  <= pick_row;
      pivot_mu                   <= pick_mu;
      pivot_final                <= pick_final;
      skip                       <= pick_norm == '0;
      pivots[RowW'(taken_count)] <= pick_row;
    end
  end

  // the step program depends on the step and the layer count only

  logic  [   CountW-1:0] rows_left;
  logic  [LaneBeatW-1:0] xi_beats_next;
  logic  [CoefBeatW-1:0] coef_beats_next;
  tick_t                 step_span;
  tick_t                 dot_next;
  tick_t                 coef_next;
  tick_t                 coef_lag;
  tick_t                 update_next;

  assign rows_left = layers - taken_count - 1'b1;
  assign xi_beats_next = lane_beats_for(CountW'(taken_count + 1'b1));
  assign coef_beats_next = (CoefSerial && CoefBeatW'(beats) < CoefBeatW'(CoefPasses))
      ? CoefBeatW'(CoefPasses) : CoefBeatW'(beats);
  assign step_span = tick_t'(rows_left) * tick_t'(beats);
  assign xi_span = tick_t'(rows_left) * tick_t'(xi_beats_next);
  assign coef_lag = (tick_t'(rows_left) - 1'b1) * (tick_t'(coef_beats_next) - tick_t'(beats));
  assign dot_next = tick_max(tick_t'(DotFirst), tick_less(xi_span_prev, tick_t'(LaneSpare)));
  assign coef_next = tick_max(tick_t'(IotaAt), dot_next + tick_t'(beats) + tick_t'(DotLat));
  assign update_next = tick_max(
      coef_next + tick_t'(CoefLat) + coef_lag, dot_next + step_span + 1'b1
  );

  always_ff @(posedge clk) begin
    if (pivot_event) begin
      step_rows  <= rows_left;
      xi_beats   <= xi_beats_next;
      coef_beats <= coef_beats_next;
      dot_at     <= dot_next;
      coef_at    <= coef_next;
      update_at  <= update_next;
      xi_at      <= update_next + step_span;
      xi_read_at <= tick_max(tick_t'(1), tick_less(xi_span_prev, tick_t'(1)));
    end
  end

endmodule
