module ilm_order_sort_lane #(
    parameter int unsigned AW = 32,
    parameter int unsigned BW = 24,
    parameter int unsigned PW = AW + BW + 1
) (
    input  logic                 clk,
    input  logic signed [AW-1:0] a_re,
    input  logic signed [AW-1:0] a_im,
    input  logic signed [BW-1:0] b_re,
    input  logic signed [BW-1:0] b_im,
    input  logic                 conj_b,
    input  logic signed [PW-1:0] addend,
    output logic signed [PW-1:0] p_re,
    output logic signed [PW-1:0] p_im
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

  parts_t rr_parts;
  parts_t ii_parts;
  parts_t ri_parts;
  parts_t ir_parts;
  logic conj_1;
  logic signed [PW-1:0] addend_1;

  always_ff @(posedge clk) begin
    rr_parts <= times(a_re, b_re);
    ii_parts <= times(a_im, b_im);
    ri_parts <= times(a_re, b_im);
    ir_parts <= times(a_im, b_re);
    conj_1   <= conj_b;
    addend_1 <= addend;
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

endmodule
