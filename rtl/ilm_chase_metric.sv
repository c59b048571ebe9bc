module ilm_chase_metric
  import ilm_pkg::*;
#(
    localparam int unsigned DistW     = 2 * ZPartW + 1,
    localparam int unsigned MantW     = WeightMantW,
    localparam int unsigned ShiftW    = WeightShiftW,
    localparam int unsigned FracShift = 2 * ZFracW - CostFracW,
    localparam int unsigned MetricW   = DistW + MantW - FracShift + 1
) (
    input logic clk,

    input logic [ DistW-1:0] distance,
    input logic [ MantW-1:0] weight_mant,
    input logic [ShiftW-1:0] weight_shift,

    output logic [MetricW-1:0] metric
);

  localparam int unsigned LowW = (DistW + 1) / 2;
  localparam int unsigned HighW = DistW - LowW;
  localparam int unsigned PartW = LowW + MantW;
  localparam int unsigned ProductW = DistW + MantW;
  localparam int unsigned AmountW = 7;

  // distance in two parts to keep each multiply near 16 x 16

  logic [  PartW-1:0] part_low;
  logic [  PartW-1:0] part_high;
  logic [AmountW-1:0] amount_1;

  always_ff @(posedge clk) begin
    part_low  <= PartW'(distance[LowW-1:0]) * PartW'(weight_mant);
    part_high <= PartW'(distance[DistW-1:LowW]) * PartW'(weight_mant);
    amount_1  <= AmountW'(weight_shift) + AmountW'(FracShift);
  end

  logic [ProductW-1:0] product;
  logic [ AmountW-1:0] amount_2;

  always_ff @(posedge clk) begin
    product  <= (ProductW'(part_high) << LowW) + ProductW'(part_low);
    amount_2 <= amount_1;
  end

  // round half up; the shift is at least FracShift, so the quotient fits MetricW

  logic [ ProductW:0] half;
  logic [ ProductW:0] rounded;
  logic [MetricW-1:0] quotient;

  always_comb begin
    half = '0;
    if (amount_2 != '0 && 32'(amount_2) <= ProductW + 1) begin
      half = (ProductW + 1)'(1) << (amount_2 - 1'b1);
    end
    rounded  = (ProductW + 1)'(product) + half;
    quotient = (32'(amount_2) > ProductW) ? '0 : MetricW'(rounded >> amount_2);
  end

  always_ff @(posedge clk) begin
    metric <= quotient;
  end

  if (HighW > LowW) begin : g_bad_split
    $error("ilm_chase_metric: the high part must not be wider than the low part");
  end

endmodule
