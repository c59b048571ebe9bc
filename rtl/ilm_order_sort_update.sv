module ilm_order_sort_update
  import ilm_pkg::*;
#(
    parameter  int unsigned Layers = 8,
    parameter  int unsigned Lanes  = 8,
    parameter  int unsigned BeatW  = 1,
    parameter  int unsigned LanePW = 57,
    parameter  int unsigned ShiftW = 6,
    localparam int unsigned RowW   = (Layers > 1) ? $clog2(Layers) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic                                     update_2,
    input logic                                     xi_2,
    input logic        [ BeatW-1:0]                 beat_2,
    input logic        [  RowW-1:0]                 stage_2,
    input logic        [  RowW-1:0]                 row_2,
    input logic                                     first_beat_2,
    input logic                                     last_beat_2,
    input logic                                     first_row_2,
    input logic                                     last_row_2,
    input logic        [ShiftW-1:0]                 shift_2,
    input logic signed [LanePW-1:0]                 lane_re     [Lanes],
    input logic signed [LanePW-1:0]                 lane_im     [Lanes],
    input logic        [Layers-1:0][     2*QrW-1:0] omega_row,
    input logic        [Layers-1:0][2*OrderXiW-1:0] xi_row,
    input logic        [Layers-1:0][      RowW-1:0] pivots,

    output logic                               update_c_valid,
    output logic                               update_c_first,
    output logic                               update_c_last,
    output logic [  BeatW-1:0]                 update_c_index,
    output logic                               update_c_first_row,
    output logic                               update_c_last_row,
    output logic [   RowW-1:0]                 update_c_row,
    output logic [  Lanes-1:0][     2*QrW-1:0] update_c_beat,
    output logic [  Lanes-1:0]                 xi_c_write,
    output logic [  Lanes-1:0][      RowW-1:0] xi_c_column,
    output logic [  Lanes-1:0][2*OrderXiW-1:0] xi_c_value,
    output logic [   RowW-1:0]                 xi_c_row,
    output logic [2*Lanes-1:0]                 update_clip,
    output logic [2*Lanes-1:0]                 xi_clip
);

  typedef struct packed {
    logic signed [QrW-1:0] im;
    logic signed [QrW-1:0] re;
  } entry_t;

  typedef struct packed {
    logic signed [OrderXiW-1:0] im;
    logic signed [OrderXiW-1:0] re;
  } xi_entry_t;

  entry_t [Layers-1:0] omega_entry;
  xi_entry_t [Layers-1:0] xi_entry;

  assign omega_entry = omega_row;
  assign xi_entry = xi_row;

  // A step of one more bit than the value has a difference of two more bits. A wider step
  // always saturates, toward the sign opposite to its own, so the subtraction stays narrow.
  function automatic logic signed [QrW-1:0] sat_omega(
      logic signed [QrW-1:0] value, logic signed [LanePW-1:0] step, output logic clipped);
    logic signed [QrW+1:0] diff;
    if (!(&step[LanePW-1:QrW] || ~|step[LanePW-1:QrW])) begin
      clipped = 1'b1;
      return {!step[LanePW-1], {(QrW - 1) {step[LanePW-1]}}};
    end
    diff = (QrW + 2)'(value) - (QrW + 2)'($signed(step[QrW:0]));
    clipped = !(&diff[QrW+1:QrW-1] || ~|diff[QrW+1:QrW-1]);
    if (clipped) return {diff[QrW+1], {(QrW - 1) {!diff[QrW+1]}}};
    return QrW'(diff);
  endfunction

  function automatic logic signed [OrderXiW-1:0] sat_xi(
      logic signed [OrderXiW-1:0] value, logic signed [LanePW-1:0] step, output logic clipped);
    logic signed [OrderXiW+1:0] diff;
    if (!(&step[LanePW-1:OrderXiW] || ~|step[LanePW-1:OrderXiW])) begin
      clipped = 1'b1;
      return {!step[LanePW-1], {(OrderXiW - 1) {step[LanePW-1]}}};
    end
    diff = (OrderXiW + 2)'(value) - (OrderXiW + 2)'($signed(step[OrderXiW:0]));
    clipped = !(&diff[OrderXiW+1:OrderXiW-1] || ~|diff[OrderXiW+1:OrderXiW-1]);
    if (clipped) return {diff[OrderXiW+1], {(OrderXiW - 1) {!diff[OrderXiW+1]}}};
    return OrderXiW'(diff);
  endfunction

  logic signed [LanePW-1:0] step_re[Lanes];
  logic signed [LanePW-1:0] step_im[Lanes];

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_step
    assign step_re[lane] = lane_re[lane] >>> shift_2;
    assign step_im[lane] = lane_im[lane] >>> shift_2;
  end

  entry_t    [  Lanes-1:0]           omega_beat;
  xi_entry_t [  Lanes-1:0]           xi_beat_value;
  logic      [  Lanes-1:0]           xi_beat_write;
  logic      [  Lanes-1:0][RowW-1:0] xi_beat_column;
  logic      [2*Lanes-1:0]           update_flags;
  logic      [2*Lanes-1:0]           xi_flags;


  always_comb begin
    int index;
    entry_t updated;
    xi_entry_t xi_old;
    xi_entry_t xi_updated;
    logic clip_re;
    logic clip_im;
    index = 0;
    updated = '0;
    xi_old = '0;
    xi_updated = '0;
    clip_re = 1'b0;
    clip_im = 1'b0;
    update_flags = '0;
    xi_flags = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      index = int'(beat_2) * Lanes + lane;
      omega_beat[lane] = '0;
      if (index < Layers) begin
        updated.re = sat_omega(omega_entry[index].re, step_re[lane], clip_re);
        updated.im = sat_omega(omega_entry[index].im, step_im[lane], clip_im);
        omega_beat[lane] = updated;
        if (update_2) begin
          update_flags[2*lane+:2] = {clip_im, clip_re};
        end
      end
      xi_old = '0;
      if (index < int'(stage_2)) begin
        xi_old = xi_entry[pivots[index]];
      end
      xi_updated.re = sat_xi(xi_old.re, step_re[lane], clip_re);
      xi_updated.im = sat_xi(xi_old.im, step_im[lane], clip_im);
      xi_beat_value[lane] = xi_updated;
      xi_beat_write[lane] = 1'b0;
      xi_beat_column[lane] = '0;
      if (index < Layers) begin
        xi_beat_column[lane] = pivots[index];
      end
      if (xi_2 && index <= int'(stage_2)) begin
        xi_beat_write[lane] = 1'b1;
        xi_flags[2*lane+:2] = {clip_im, clip_re};
      end
    end
  end


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_c_valid <= 1'b0;
      xi_c_write     <= '0;
      update_clip    <= '0;
      xi_clip        <= '0;
    end else begin
      update_c_valid <= update_2;
      xi_c_write     <= xi_beat_write;
      update_clip    <= update_flags;
      xi_clip        <= xi_flags;
    end
  end

  always_ff @(posedge clk) begin
    update_c_beat <= omega_beat;
    update_c_first <= first_beat_2;
    update_c_last <= last_beat_2;
    update_c_index <= beat_2;
    update_c_first_row <= first_row_2;
    update_c_last_row <= last_row_2;
    update_c_row <= row_2;
    xi_c_column <= xi_beat_column;
    xi_c_value <= xi_beat_value;
    xi_c_row <= row_2;
  end

endmodule
