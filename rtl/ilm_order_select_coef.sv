module ilm_order_select_coef
  import ilm_pkg::*;
#(
    parameter int unsigned Entries   = 2,
    parameter int unsigned XW        = 59,
    parameter int unsigned CoefPartW = 24,
    parameter int unsigned ShiftW    = 6
) (
    input logic clk,

    input logic        [Entries-1:0][XW-1:0] x_re,
    input logic        [Entries-1:0][XW-1:0] x_im,
    input logic signed [   ExpW-1:0]         exponent,

    output logic [Entries-1:0][CoefPartW-1:0] coef_re,
    output logic [Entries-1:0][CoefPartW-1:0] coef_im,
    output logic [Entries-1:0][   ShiftW-1:0] coef_shift,
    output logic                              fits
);

  localparam int unsigned BitW = $clog2(XW + 1);
  localparam int unsigned CoefBits = 22;
  localparam int unsigned MaxShift = 56;
  // a coefficient part lies in [-2^22, 2^22], so one bit above it tells a value that does not fit
  localparam int unsigned WindowW = CoefPartW + 1;

  // bit length of |x| from x itself: of x for x >= 0, and for x < 0 of ~x, one more when x is a
  // negative power of two, as then -x has a bit more than ~x
  function automatic logic [BitW-1:0] magnitude_length(logic signed [XW-1:0] value);
    logic [  XW-1:0] bits;
    logic [BitW-1:0] length;
    logic [BitW-1:0] trailing;
    bits   = value[XW-1] ? ~value : value;
    length = '0;
    for (int position = 0; position < XW; position++) begin
      if (bits[position]) begin
        length = BitW'(position + 1);
      end
    end
    trailing = BitW'(XW);
    for (int position = XW - 1; position >= 0; position--) begin
      if (value[position]) begin
        trailing = BitW'(position);
      end
    end
    return (value[XW-1] && trailing == length) ? length + 1'b1 : length;
  endfunction

  // x values and drop = max(0, bitlen - 22) of the larger part

  logic signed [    XW-1:0] x_re_1[Entries];
  logic signed [    XW-1:0] x_im_1[Entries];
  logic        [ShiftW-1:0] drop  [Entries];

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < Entries; entry++) begin
      logic [BitW-1:0] length_re;
      logic [BitW-1:0] length_im;
      logic [BitW-1:0] length;
      length_re = magnitude_length($signed(x_re[entry]));
      length_im = magnitude_length($signed(x_im[entry]));
      length = (length_re > length_im) ? length_re : length_im;
      x_re_1[entry] <= $signed(x_re[entry]);
      x_im_1[entry] <= $signed(x_im[entry]);
      drop[entry]   <= (length > BitW'(CoefBits)) ? ShiftW'(length - BitW'(CoefBits)) : '0;
    end
  end

  // c_j = rnd(x_j, drop): the window of x from bit drop - 1 up, plus one, halved, which is
  // floor((x + 2^(drop-1)) / 2^drop) for drop >= 1

  function automatic logic signed [WindowW-1:0] rounded(
      logic signed [XW-1:0] value, logic [ShiftW-1:0] amount, output logic fit);
    logic signed [XW:0] window;
    logic signed [XW:0] sum;
    if (amount == '0) begin
      window = {value, 1'b0};
    end else begin
      window = (XW + 1)'(value) >>> (amount - 1'b1);
    end
    sum = (window + (XW + 1)'(1)) >>> 1;
    fit = sum == (XW + 1)'($signed(sum[WindowW-1:0]));
    return sum[WindowW-1:0];
  endfunction

  always_comb begin
    fits = 1'b1;
    for (int entry = 0; entry < Entries; entry++) begin
      logic signed [WindowW-1:0] part_re;
      logic signed [WindowW-1:0] part_im;
      logic fit_re;
      logic fit_im;
      int shift;
      part_re = rounded(x_re_1[entry], drop[entry], fit_re);
      part_im = rounded(x_im_1[entry], drop[entry], fit_im);
      coef_re[entry] = CoefPartW'(part_re);
      coef_im[entry] = CoefPartW'(part_im);
      fits = fits && fit_re && fit_im && part_re == WindowW'($signed(coef_re[entry])) &&
          part_im == WindowW'($signed(coef_im[entry]));
      shift = int'(CoefBits) - 2 * int'(exponent) - int'(drop[entry]);
      coef_shift[entry] = (shift < 0) ? '0 : (shift > int'(MaxShift)) ? ShiftW'(MaxShift)
          : ShiftW'(shift);
    end
  end

endmodule
