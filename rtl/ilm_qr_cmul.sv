module ilm_qr_cmul
  import ilm_pkg::*;
#(
    localparam int unsigned AW = QrW,
    localparam int unsigned BW = QrW + 1,
    localparam int unsigned PW = AW + BW + 1
) (
    input  logic                 clk,
    input  logic signed [AW-1:0] a_re,
    input  logic signed [AW-1:0] a_im,
    input  logic                 conj_a,
    input  logic signed [BW-1:0] b_re,
    input  logic signed [BW-1:0] b_im,
    output logic signed [PW-1:0] p_re,
    output logic signed [PW-1:0] p_im
);

  localparam int unsigned LowW = 9;
  localparam int unsigned MidW = 8;
  localparam int unsigned MidShift = LowW;
  localparam int unsigned HighShift = LowW + MidW;
  localparam int unsigned PartW = AW + LowW + 1;

  typedef logic signed [PartW-1:0] part_t;
  typedef struct packed {
    part_t low;
    part_t mid;
    part_t high;
  } parts_t;

  // three partial products on slices of b keep the first stage within the clock
  function automatic parts_t times(logic signed [AW-1:0] a, logic signed [BW-1:0] b);
    parts_t out;
    out.low  = PartW'(a) * PartW'($signed({1'b0, b[LowW-1:0]}));
    out.mid  = PartW'(a) * PartW'($signed({1'b0, b[HighShift-1:MidShift]}));
    out.high = PartW'(a) * PartW'($signed(b[BW-1:HighShift]));
    return out;
  endfunction

  function automatic logic signed [PW-1:0] combine(parts_t parts);
    return (PW'(parts.high) <<< HighShift) + (PW'(parts.mid) <<< MidShift) + PW'(parts.low);
  endfunction

  parts_t rr_parts;
  parts_t ii_parts;
  parts_t ri_parts;
  parts_t ir_parts;
  logic   conj_1;

  always_ff @(posedge clk) begin
    rr_parts <= times(a_re, b_re);
    ii_parts <= times(a_im, b_im);
    ri_parts <= times(a_re, b_im);
    ir_parts <= times(a_im, b_re);
    conj_1   <= conj_a;
  end

  // combine: conj(a) b = (ar br + ai bi) + j (ar bi - ai br)
  logic signed [PW-1:0] rr;
  logic signed [PW-1:0] ii;
  logic signed [PW-1:0] ri;
  logic signed [PW-1:0] ir;

  assign rr = combine(rr_parts);
  assign ii = combine(ii_parts);
  assign ri = combine(ri_parts);
  assign ir = combine(ir_parts);

  always_ff @(posedge clk) begin
    p_re <= conj_1 ? rr + ii : rr - ii;
    p_im <= conj_1 ? ri - ir : ri + ir;
  end

endmodule
