module ilm_order_sort_lane #(
    parameter int unsigned AW     = 32,
    parameter int unsigned BW     = 24,
    parameter int unsigned PW     = AW + BW + 1,
    parameter int unsigned ShiftW = 6,
    parameter bit          Split  = 1'b0
) (
    input  logic                     clk,
    input  logic signed [    AW-1:0] a_re,
    input  logic signed [    AW-1:0] a_im,
    input  logic signed [    BW-1:0] b_re,
    input  logic signed [    BW-1:0] b_im,
    input  logic                     conj_b,
    // a whole lane takes both parts of a at once and never reads half
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                     half,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [ShiftW-1:0] shift,
    output logic signed [    PW-1:0] p_re,
    output logic signed [    PW-1:0] p_im
);

  localparam int unsigned LowW = BW / 2;
  localparam int unsigned HighW = BW - LowW;
  localparam int unsigned PartW = AW + HighW + 1;

  typedef logic signed [PartW-1:0] part_t;
  typedef struct packed {
    part_t low;
    part_t high;
  } parts_t;

  function automatic parts_t times(logic signed [AW-1:0] a, logic signed [BW-1:0] b);
    parts_t out;
    out.low  = PartW'(a) * PartW'($signed({1'b0, b[LowW-1:0]}));
    out.high = PartW'(a) * PartW'($signed(b[BW-1:LowW]));
    return out;
  endfunction

  function automatic logic signed [PW-1:0] combine(parts_t parts);
    return (PW'(parts.high) <<< LowW) + PW'(parts.low);
  endfunction

  // the product is rounded at the caller by an arithmetic shift of shift bits, so half of its
  // last unit is added here
  logic conj_1;
  logic [ShiftW-1:0] shift_1;
  logic signed [PW-1:0] addend_1;

  always_ff @(posedge clk) begin
    conj_1  <= conj_b;
    shift_1 <= shift;
  end

  assign addend_1 = (shift_1 == '0) ? '0 : PW'(1) << (shift_1 - 1'b1);

  if (Split) begin : g_split
    // a product over two cycles, a_re times b on the first (half low) and a_im times b on the
    // second, so the caller holds the operands for both and takes the result after the second.
    // The first half starts the sums from the addend and the second adds to them, in place.
    parts_t x_parts;
    parts_t y_parts;
    logic half_1;
    logic signed [PW-1:0] x;
    logic signed [PW-1:0] y;
    logic y_plus;
    logic signed [PW-1:0] y_signed;

    always_ff @(posedge clk) begin
      x_parts <= times(half ? a_im : a_re, b_re);
      y_parts <= times(half ? a_im : a_re, b_im);
      half_1  <= half;
    end

    assign x = combine(x_parts);
    assign y = combine(y_parts);

    // a conj(b) = (ar br + ai bi) + j (ai br - ar bi), a b = (ar br - ai bi) + j (ar bi + ai br)
    assign y_plus = half_1 == conj_1;
    assign y_signed = y_plus ? y : -y;

    always_ff @(posedge clk) begin
      p_re <= (half_1 ? p_re : addend_1) + (half_1 ? y_signed : x);
      p_im <= (half_1 ? p_im : addend_1) + (half_1 ? x : y_signed);
    end
  end else begin : g_whole
    parts_t rr_parts;
    parts_t ii_parts;
    parts_t ri_parts;
    parts_t ir_parts;

    always_ff @(posedge clk) begin
      rr_parts <= times(a_re, b_re);
      ii_parts <= times(a_im, b_im);
      ri_parts <= times(a_re, b_im);
      ir_parts <= times(a_im, b_re);
    end

    // a conj(b) = (ar br + ai bi) + j (ai br - ar bi)
    logic signed [PW-1:0] rr;
    logic signed [PW-1:0] ii;
    logic signed [PW-1:0] ri;
    logic signed [PW-1:0] ir;

    assign rr = combine(rr_parts);
    assign ii = combine(ii_parts);
    assign ri = combine(ri_parts);
    assign ir = combine(ir_parts);

    always_ff @(posedge clk) begin
      p_re <= (conj_1 ? rr + ii : rr - ii) + addend_1;
      p_im <= (conj_1 ? ir - ri : ri + ir) + addend_1;
    end
  end

endmodule
