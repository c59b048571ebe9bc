module ilm_order_front_scale
  import ilm_pkg::*;
#(
    parameter  int unsigned Layers    = 8,
    // a multiplier for each part of t, or one that takes both in turn
    parameter  bit          Paired    = 1'b1,
    parameter  int unsigned AccW      = 60,
    parameter  int unsigned ExpShiftW = 10,
    localparam int unsigned RowW      = $clog2(Layers),
    localparam int unsigned TW        = 32,
    localparam int unsigned HrW       = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                        start,
    input logic [Layers-1:0][ QrW-1:0] inv_r_mant,
    input logic [Layers-1:0][ExpW-1:0] inv_r_exp,

    // a finished sum A of the inverse
    input logic                   fin_req,
    input logic        [RowW-1:0] fin_req_row,
    input logic        [RowW-1:0] fin_req_pos,
    input logic signed [AccW-1:0] fin_req_re,
    input logic signed [AccW-1:0] fin_req_im,

    input logic           q_req,
    input logic [QrW-1:0] sigma_norm,

    input logic                        mu_req,
    input logic        [     RowW-1:0] mu_req_row,
    input logic        [  AccW-19-1:0] mu_req_norm,
    input logic signed [ExpShiftW-1:0] mu_req_shift,
    input logic                        mu_req_closing,

    output logic                       fin_valid,
    output logic [  RowW-1:0]          fin_row,
    output logic [  RowW-1:0]          fin_pos,
    output logic [  2*TW-1:0]          t_value,
    output logic [  2*TW-1:0]          t_last,
    output logic [       1:0]          t_sat,
    output logic [Layers-1:0][HrW-1:0] headroom,

    output logic                mu_valid,
    output logic [    RowW-1:0] mu_row,
    output logic [OrderMuW-1:0] mu_value,
    output logic                mu_closing
);

  // t = sat_32(rnd(-(a u), s)) with a = rnd(A, 19) and s = 23 - f is taken as
  // ~((a u - h - 1) >> s), h = 2^(s-1), which needs no negation. s saturates where t is 0.
  localparam int unsigned UAW = AccW - 19;
  localparam int UMaxShift = UAW + QrW;
  localparam int unsigned UKW = UMaxShift + 1;
  localparam int unsigned UPW = ((UAW + QrW + 1 > UKW) ? UAW + QrW + 1 : UKW) + 1;
  localparam int MuMaxShift = 58;
  // the mu product with its half is below 2^58, and a left shift of 33 takes any nonzero one past
  // the clamp
  localparam int unsigned MuW = 58;

  typedef enum logic [2:0] {
    UM_NONE,
    UM_INV_RE,
    UM_INV_IM,
    UM_Q,
    UM_MU
  } use_e;

  function automatic logic [TW-1:0] sat_t(logic signed [UPW-1:0] value, output logic clipped);
    logic signed [UPW-1:0] high;
    high = UPW'(32'h7fff_ffff);
    clipped = value > high || value < -high - 1;
    if (value > high) begin
      return TW'(high);
    end
    if (value < -high - 1) begin
      return TW'(-high - 1);
    end
    return TW'(value);
  endfunction

  function automatic logic [HrW-1:0] headroom_of(logic signed [TW-1:0] value);
    logic [HrW-1:0] room;
    logic signed [TW-1:0] top;
    room = '0;
    for (int n = 1; n <= 12; n++) begin
      top = value >>> (TW - 1 - n);
      if (top == '0 || top == '1) begin
        room = HrW'(n);
      end
    end
    return room;
  endfunction

  // the multipliers scale the entries of the inverse while it runs, then give q and the mu of
  // LMMSE rows

  use_e                        use_1;
  logic                        second;
  logic signed [      UAW-1:0] a;
  logic        [      QrW-1:0] u;
  logic signed [      UKW-1:0] k;
  logic signed [ExpShiftW-1:0] shift;
  logic signed [      UPW-1:0] p;
  logic        [      QrW-1:0] q_value;
  logic signed [      UAW-1:0] held_a;
  logic        [      QrW-1:0] held_u;
  logic        [     RowW-1:0] row_1;
  logic        [     RowW-1:0] pos_1;
  use_e                        use_2;
  use_e                        use_3;
  logic        [     RowW-1:0] row_2;
  logic        [     RowW-1:0] row_3;
  logic        [     RowW-1:0] pos_2;
  logic        [     RowW-1:0] pos_3;
  logic signed [ExpShiftW-1:0] shift_2;
  logic signed [ExpShiftW-1:0] shift_3;
  logic                        closing_2;
  logic                        closing_3;

  always_comb begin
    logic signed [ExpShiftW-1:0] amount;
    logic        [      UKW-1:0] half;
    use_1  = UM_NONE;
    a      = '0;
    u      = '0;
    amount = '0;
    row_1  = fin_req_row;
    pos_1  = fin_req_pos;
    if (second) begin
      use_1  = UM_INV_IM;
      a      = held_a;
      u      = held_u;
      amount = shift_2;
      row_1  = row_2;
      pos_1  = pos_2;
    end else if (fin_req) begin
      use_1  = UM_INV_RE;
      a      = UAW'(fin_req_re >>> 19);
      u      = inv_r_mant[fin_req_pos];
      amount = ExpShiftW'(23) - ExpShiftW'($signed(inv_r_exp[fin_req_pos]));
      if (amount > ExpShiftW'(UMaxShift)) begin
        amount = ExpShiftW'(UMaxShift);
      end
    end else if (q_req) begin
      use_1 = UM_Q;
      a     = UAW'(sigma_norm);
      u     = sigma_norm;
    end else if (mu_req) begin
      use_1  = UM_MU;
      a      = UAW'(mu_req_norm);
      u      = q_value;
      amount = mu_req_shift;
      row_1  = mu_req_row;
      if (amount > ExpShiftW'(MuMaxShift)) begin
        amount = ExpShiftW'(MuMaxShift);
      end
    end
    // the half of the rounding; -half - 1 of t is its complement
    half = (amount > 0) ? UKW'(1) << (amount - 1) : '0;
    unique case (use_1)
      UM_INV_RE, UM_INV_IM: k = ~half;
      UM_Q: k = UKW'(1 << 23);
      UM_MU: k = half;
      default: k = '0;
    endcase
    shift = amount;
  end

  ilm_order_mult #(
      .AW     (QrW),
      .BW     (UAW),
      .ASigned(1'b0),
      .BSigned(1'b1),
      .PW     (UPW),
      .SliceW ((UAW + 2) / 3)
  ) u_mult (
      .clk   (clk),
      .a     (u),
      .b     (a),
      .addend(UPW'(k)),
      .p     (p)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second <= 1'b0;
      use_2  <= UM_NONE;
      use_3  <= UM_NONE;
    end else begin
      second <= !Paired && use_1 == UM_INV_RE;
      use_2  <= use_1;
      use_3  <= use_2;
    end
  end

  always_ff @(posedge clk) begin
    held_a    <= UAW'(fin_req_im >>> 19);
    held_u    <= u;
    row_2     <= row_1;
    pos_2     <= pos_1;
    shift_2   <= shift;
    closing_2 <= mu_req_closing;
    row_3     <= row_2;
    pos_3     <= pos_2;
    shift_3   <= shift_2;
    closing_3 <= closing_2;
  end

  // t is written to its bank once both parts are out, and kept a cycle for the step that needs
  // it next. A single multiplier gives the real part a cycle before the imaginary one.

  logic        [ TW-1:0] t_part;
  logic                  clip;
  logic        [ TW-1:0] t_other;
  logic                  clip_other;

  logic signed [UPW-1:0] shifted;

  // mu takes the shifter of t for its right shifts
  always_comb begin
    shifted = ((use_3 == UM_MU) ? $signed(UPW'(p[MuW-1:0])) : p) >>> shift_3;
    t_part  = sat_t(~shifted, clip);
  end

  if (Paired) begin : g_pair
    logic signed [UPW-1:0] p_im;

    ilm_order_mult #(
        .AW     (QrW),
        .BW     (UAW),
        .ASigned(1'b0),
        .BSigned(1'b1),
        .PW     (UPW),
        .SliceW ((UAW + 2) / 3)
    ) u_mult_im (
        .clk   (clk),
        .a     (u),
        .b     (UAW'(fin_req_im >>> 19)),
        .addend(UPW'(k)),
        .p     (p_im)
    );

    always_comb begin
      t_other = sat_t(~(p_im >>> shift_3), clip_other);
    end

    assign fin_valid = use_3 == UM_INV_RE;
    assign t_value   = {t_other, t_part};
    assign t_sat     = fin_valid ? {clip_other, clip} : 2'b00;
  end else begin : g_single
    always_ff @(posedge clk) begin
      if (use_3 == UM_INV_RE) begin
        t_other    <= t_part;
        clip_other <= clip;
      end
    end

    assign fin_valid = use_3 == UM_INV_IM;
    assign t_value   = {t_part, t_other};
    assign t_sat     = fin_valid ? {clip, clip_other} : 2'b00;
  end

  assign fin_row = row_3;
  assign fin_pos = pos_3;

  logic            last_valid;
  logic [RowW-1:0] last_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
    end else begin
      last_valid <= fin_valid;
    end
  end

  always_ff @(posedge clk) begin
    t_last   <= t_value;
    last_row <= row_3;
  end

  // headroom of each row, the largest n up to 12 that keeps every t * 2^n in 32 bits
  always_ff @(posedge clk) begin
    if (start) begin
      headroom <= {Layers{HrW'(12)}};
    end else if (last_valid) begin
      logic [HrW-1:0] room_re;
      logic [HrW-1:0] room_im;
      room_re = headroom_of($signed(t_last[TW-1:0]));
      room_im = headroom_of($signed(t_last[2*TW-1:TW]));
      if (room_im < room_re) begin
        room_re = room_im;
      end
      if (room_re < headroom[last_row]) begin
        headroom[last_row] <= room_re;
      end
    end
  end

  // q = rnd((sigma-hat 2^lambda)^2, 24); mu = min(2^32, rnd(q n, s))

  always_ff @(posedge clk) begin
    if (use_3 == UM_Q) begin
      q_value <= QrW'(p >>> 24);
    end
  end

  // a left shift passes the clamp exactly when the product exceeds 2^32 shifted right as far,
  // so only 33 bits are shifted
  always_comb begin
    logic [     MuW-1:0] product;
    logic [OrderMuW-1:0] value;
    logic [         5:0] left;
    logic                over;
    product = MuW'(p);
    left    = '0;
    if (shift_3 > 0) begin
      value = OrderMuW'(shifted);
      over  = MuW'(shifted) > MuW'(64'd1 << 32);
    end else begin
      left  = (shift_3 < -ExpShiftW'(33)) ? 6'd33 : 6'(-shift_3);
      value = OrderMuW'(product) << left;
      over  = product > MuW'((64'd1 << 32) >> left);
    end
    mu_valid   = use_3 == UM_MU;
    mu_row     = row_3;
    mu_closing = mu_valid && closing_3;
    mu_value   = over ? OrderMuW'(64'd1 << 32) : value;
  end

`ifndef SYNTHESIS
  // assertions

  ilm_order_front_scale_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({fin_req, q_req, mu_req, second}));

  ilm_order_front_scale_mu_positive :
  assert property (@(posedge clk) disable iff (!rst_n) mu_valid |-> p >= 0);
`endif

endmodule
