module ilm_order_front_lane #(
    parameter  int unsigned AW = 32,
    parameter  int unsigned BW = 24,
    localparam int unsigned PW = AW + BW + 1
) (
    input logic clk,

    // the sums a_re + a_im and b_re + b_im come with the operands
    input logic signed [AW-1:0] a_re,
    input logic signed [AW-1:0] a_im,
    input logic signed [  AW:0] a_sum,
    input logic signed [BW-1:0] b_re,
    input logic signed [BW-1:0] b_im,
    input logic signed [  BW:0] b_sum,

    output logic signed [PW-1:0] p_re,
    output logic signed [PW-1:0] p_im
);

  // three products, re = rr - ii and im = ss - rr - ii; each operand a is cut in two slices so
  // that the first stage holds half-width products only
  localparam int unsigned LowW = AW / 2;
  localparam int unsigned PartW = AW - LowW + BW + 2;
  localparam int unsigned SumW = AW + BW + 3;

  typedef logic signed [PartW-1:0] part_t;

  function automatic part_t low_part(logic [LowW-1:0] low, logic signed [BW:0] b);
    return PartW'($signed({1'b0, low})) * PartW'(b);
  endfunction

  part_t rr_low;
  part_t rr_high;
  part_t ii_low;
  part_t ii_high;
  part_t ss_low;
  part_t ss_high;

  always_ff @(posedge clk) begin
    rr_low  <= low_part(a_re[LowW-1:0], (BW + 1)'(b_re));
    rr_high <= PartW'($signed(a_re[AW-1:LowW])) * PartW'(b_re);
    ii_low  <= low_part(a_im[LowW-1:0], (BW + 1)'(b_im));
    ii_high <= PartW'($signed(a_im[AW-1:LowW])) * PartW'(b_im);
    ss_low  <= low_part(a_sum[LowW-1:0], b_sum);
    ss_high <= PartW'($signed(a_sum[AW:LowW])) * PartW'(b_sum);
  end

  always_ff @(posedge clk) begin
    logic signed [SumW-1:0] rr;
    logic signed [SumW-1:0] ii;
    logic signed [SumW-1:0] ss;
    rr = (SumW'(rr_high) <<< LowW) + SumW'(rr_low);
    ii = (SumW'(ii_high) <<< LowW) + SumW'(ii_low);
    ss = (SumW'(ss_high) <<< LowW) + SumW'(ss_low);
    p_re <= PW'(rr - ii);
    p_im <= PW'(ss - rr - ii);
  end

endmodule
