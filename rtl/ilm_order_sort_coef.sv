module ilm_order_sort_coef
  import ilm_pkg::*;
#(
    parameter  int unsigned DotW     = 2 * QrW + 5,
    parameter  int unsigned SideW    = 1,
    parameter  int unsigned ShiftMax = 56,
    parameter  bit          Serial   = 1'b0,
    localparam int unsigned ShiftW   = $clog2(ShiftMax + 1),
    localparam int unsigned XW       = DotW + QrW
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic                    in_valid,
    input logic        [SideW-1:0] in_side,
    input logic signed [ DotW-1:0] in_dot_re,
    input logic signed [ DotW-1:0] in_dot_im,
    input logic        [  QrW-1:0] iota,
    input logic signed [ ExpW-1:0] exponent,
    input logic                    skip,

    output logic                     out_valid,
    output logic        [ SideW-1:0] out_side,
    output logic signed [   QrW-1:0] out_re,
    output logic signed [   QrW-1:0] out_im,
    output logic        [ShiftW-1:0] out_shift,
    output logic                     out_clamp
);

  localparam int unsigned BitsW = $clog2(XW + 1);
  localparam int unsigned MantBits = QrW - 2;
  localparam int unsigned SignedShiftW = ExpW + 3;

  // Since iota lies in [2^22, 2^24), the bit length of |x| = |d| iota is either
  // bitlen(d) + bitlen(iota) - 1 or one more, so the two roundings are prepared before x is known
  // and one test of x picks between them. A negative d that is a power of two has its folded
  // length one short, which moves its x to the upper candidate, so the test still decides.
  function automatic logic [BitsW-1:0] folded_bits(logic [DotW-1:0] value);
    logic [ DotW-1:0] folded;
    logic [BitsW-1:0] bits;
    folded = value[DotW-1] ? ~value : value;
    bits   = '0;
    for (int position = 0; position < DotW; position++) begin
      if (folded[position]) bits = BitsW'(position + 1);
    end
    return bits;
  endfunction

  // |x| >= 2^k for an x with |x| < 2^(k+1), where k < XW. any_below[i] is the OR of x[i-1:0].
  function automatic logic reaches(logic [XW-1:0] x, logic [BitsW-1:0] k);
    logic [XW-1:0] any_below;
    any_below[0] = 1'b0;
    for (int position = 1; position < XW; position++) begin
      any_below[position] = any_below[position-1] | x[position-1];
    end
    if (!x[XW-1]) return x[k];
    return !x[k] || !any_below[k];
  endfunction

  function automatic logic signed [QrW-1:0] round_drop(logic [XW-1:0] x, logic [BitsW-1:0] drop);
    logic signed [QrW:0] halves;
    if (drop == '0) begin
      return QrW'(x);
    end
    halves = (QrW + 1)'($signed(x) >>> (drop - 1'b1)) + 1'b1;
    return QrW'(halves >>> 1);
  endfunction

  // x = d * iota, with two multipliers, or with one of half the width in four passes a row

  localparam int unsigned Stages = Serial ? 6 : 2;
  localparam int unsigned LowW = DotW / 2;
  localparam int unsigned HalfW = DotW - LowW;
  localparam int unsigned HalfPW = HalfW + QrW;

  logic [XW-1:0] x_re;
  logic [XW-1:0] x_im;

  if (Serial) begin : g_serial
    // passes: low then high half of the real part, then of the imaginary part
    logic        [       1:0] pass;
    logic                     busy;
    logic signed [  DotW-1:0] held_re;
    logic signed [  DotW-1:0] held_im;
    logic        [   QrW-1:0] held_iota;
    logic        [ HalfW-1:0] half;
    logic        [   QrW-1:0] factor;
    logic        [HalfPW-1:0] product;
    logic        [       1:0] product_pass;
    logic        [HalfPW-1:0] low;
    logic signed [  DotW-1:0] part_in;
    logic                     high_in;
    logic        [    XW-1:0] sum;

    always_comb begin
      part_in = (busy ? pass[1] : 1'b0) ? held_im : (busy ? held_re : in_dot_re);
      high_in = busy ? pass[0] : 1'b0;
      factor  = busy ? held_iota : iota;
      half    = high_in ? HalfW'(part_in >>> LowW) : HalfW'({1'b0, part_in[LowW-1:0]});
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pass <= '0;
        busy <= 1'b0;
        product_pass <= '0;
      end else begin
        if (in_valid && !busy) begin
          busy <= 1'b1;
          pass <= 2'd1;
        end else if (busy) begin
          pass <= pass + 1'b1;
          busy <= pass != 2'd3;
        end
        product_pass <= {product_pass[0], in_valid && !busy};
      end
    end

    always_ff @(posedge clk) begin
      if (in_valid && !busy) begin
        held_re   <= in_dot_re;
        held_im   <= in_dot_im;
        held_iota <= iota;
      end
    end

    ilm_order_mult #(
        .AW     (HalfW),
        .BW     (QrW),
        .ASigned(1'b1),
        .BSigned(1'b0),
        .PW     (HalfPW)
    ) u_x (
        .clk   (clk),
        .a     (half),
        .b     (factor),
        .addend('0),
        .p     (product)
    );

    // the product of a pass arrives two cycles after it
    logic [2:0] arriving;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        arriving <= '0;
      end else begin
        arriving <= {arriving[1:0], product_pass[1]};
      end
    end

    assign sum = (XW'($signed(product)) << LowW) + XW'(low);

    always_ff @(posedge clk) begin
      if (product_pass[1] || arriving[1]) begin
        low <= product;
      end
      if (arriving[0]) begin
        x_re <= sum;
      end
      if (arriving[2]) begin
        x_im <= sum;
      end
    end
  end else begin : g_parallel
    ilm_order_mult #(
        .AW     (DotW),
        .BW     (QrW),
        .ASigned(1'b1),
        .BSigned(1'b0),
        .PW     (XW)
    ) u_x_re (
        .clk   (clk),
        .a     (in_dot_re),
        .b     (iota),
        .addend('0),
        .p     (x_re)
    );

    ilm_order_mult #(
        .AW     (DotW),
        .BW     (QrW),
        .ASigned(1'b1),
        .BSigned(1'b0),
        .PW     (XW)
    ) u_x_im (
        .clk   (clk),
        .a     (in_dot_im),
        .b     (iota),
        .addend('0),
        .p     (x_im)
    );
  end

  // candidate lengths beside the multiply

  typedef struct packed {
    logic                   skip;
    logic [SideW-1:0]       side;
    logic signed [ExpW-1:0] exponent;
    logic                   top_re;
    logic                   top_im;
    logic [BitsW-1:0]       low;
  } side_t;

  side_t side_in;
  side_t side_q[Stages];
  logic [Stages-1:0] valid_q;

  // only a live part whose length is the longer one can move x up a length
  always_comb begin
    logic [BitsW-1:0] iota_bits;
    logic live_re;
    logic live_im;
    logic [BitsW-1:0] low_re;
    logic [BitsW-1:0] low_im;
    iota_bits = iota[QrW-1] ? BitsW'(QrW) : BitsW'(QrW - 1);
    live_re = in_dot_re != '0;
    live_im = in_dot_im != '0;
    low_re = live_re ? folded_bits(in_dot_re) + iota_bits - 1'b1 : '0;
    low_im = live_im ? folded_bits(in_dot_im) + iota_bits - 1'b1 : '0;
    side_in.skip = skip;
    side_in.side = in_side;
    side_in.exponent = exponent;
    side_in.low = (low_re > low_im) ? low_re : low_im;
    side_in.top_re = live_re && low_re == side_in.low;
    side_in.top_im = live_im && low_im == side_in.low;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    side_q[0] <= side_in;
    for (int stage = 1; stage < Stages; stage++) begin
      side_q[stage] <= side_q[stage-1];
    end
  end

  // beta, c = rnd(x, max(0, beta - 22)) and s = 22 - 2e - drop, left unregistered for the row
  // registers of the caller

  side_t side_c;
  logic up;
  logic [BitsW-1:0] drop_low;
  logic [BitsW-1:0] drop_high;
  logic [BitsW-1:0] drop;
  logic signed [SignedShiftW-1:0] shift;

  assign side_c = side_q[Stages-1];
  assign up = (side_c.top_re && reaches(
      x_re, side_c.low
  )) || (side_c.top_im && reaches(
      x_im, side_c.low
  ));
  assign drop_low = (side_c.low > BitsW'(MantBits)) ? side_c.low - BitsW'(MantBits) : '0;
  assign drop_high = (side_c.low >= BitsW'(MantBits)) ? side_c.low + 1'b1 - BitsW'(MantBits) : '0;
  assign drop = up ? drop_high : drop_low;
  assign shift = SignedShiftW'(MantBits) - (SignedShiftW'(side_c.exponent) <<< 1)
      - SignedShiftW'({1'b0, drop});

  assign out_valid = valid_q[Stages-1];
  assign out_side = side_c.side;

  always_comb begin
    out_re    = round_drop(x_re, drop);
    out_im    = round_drop(x_im, drop);
    out_clamp = shift < 0;
    out_shift = ShiftW'(shift);
    if (shift < 0) begin
      out_shift = '0;
    end else if (shift > SignedShiftW'(ShiftMax)) begin
      out_shift = ShiftW'(ShiftMax);
    end
    if (side_c.skip) begin
      out_re    = '0;
      out_im    = '0;
      out_shift = '0;
      out_clamp = 1'b0;
    end
  end

`ifndef SYNTHESIS
  if (Serial) begin : g_serial_check
    ilm_order_sort_coef_spacing :
    assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !g_serial.busy);
  end
`endif

endmodule
