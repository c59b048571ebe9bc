module ilm_llr_scale
  import ilm_pkg::*;
#(
    localparam int unsigned MagW = MaxBitsPerSymbol / 2,
    localparam int unsigned DistW = ZPartW,
    localparam int unsigned TermW = CostW,
    localparam int unsigned WeightW = WeightMantW + LlrScaleW,
    localparam int unsigned AmountW = 6
) (
    input logic clk,
    input logic rst_n,

    input logic               valid_in,
    input logic [   MagW-1:0] mag,
    input logic [  DistW-1:0] distance,
    input logic [  TermW-1:0] offset,
    input logic               direct,
    input logic [  TermW-1:0] direct_term,
    input logic               negative,
    input logic [WeightW-1:0] weight,
    input logic [AmountW-1:0] amount,

    output logic signed [LlrW-1:0] llr,
    output logic                   clip
);

  localparam int unsigned HalfW = WeightW / 2;
  localparam int unsigned PartW = TermW + HalfW;
  localparam int unsigned ProductW = TermW + WeightW;
  localparam int unsigned KeepW = LlrW + 1;
  localparam int unsigned RoundW = KeepW + 2;
  localparam logic signed [RoundW-1:0] LlrMax = RoundW'(2 ** (LlrW - 1) - 1);
  localparam logic signed [RoundW-1:0] LlrMin = -RoundW'(2 ** (LlrW - 1));
  localparam logic signed [RoundW-1:0] Half = RoundW'(1);

  // magnitude times distance less the offset, or a cost difference taken as it is

  logic [  TermW-1:0] term;
  logic               negative_1;
  logic [WeightW-1:0] weight_1;
  logic [AmountW-1:0] amount_1;

  always_ff @(posedge clk) begin
    term <= direct ? direct_term : TermW'(mag) * TermW'(distance) - offset;
    negative_1 <= negative;
    weight_1 <= weight;
    amount_1 <= amount;
  end

  // weight in two halves to keep each multiply near 16 x 16

  logic [  PartW-1:0] part_low;
  logic [  PartW-1:0] part_high;
  logic               negative_2;
  logic [AmountW-1:0] amount_2;

  always_ff @(posedge clk) begin
    part_low   <= PartW'(term) * PartW'(weight_1[HalfW-1:0]);
    part_high  <= PartW'(term) * PartW'(weight_1[WeightW-1:HalfW]);
    negative_2 <= negative_1;
    amount_2   <= amount_1;
  end

  logic [ProductW-1:0] product;
  logic                negative_3;
  logic [ AmountW-1:0] amount_3;

  always_ff @(posedge clk) begin
    product <= (ProductW'(part_high) << HalfW) + ProductW'(part_low);
    negative_3 <= negative_2;
    amount_3 <= amount_2;
  end

  // shift right by one less than the rounding point and keep the dropped bits as sticky

  logic [ProductW-1:0] quotient;
  logic [ProductW-1:0] dropped_mask;
  logic [   KeepW-1:0] kept;
  logic                sticky;
  logic                big;
  logic                negative_4;

  assign quotient = product >> amount_3;
  assign dropped_mask = ~({ProductW{1'b1}} << amount_3);

  always_ff @(posedge clk) begin
    kept <= quotient[KeepW-1:0];
    big <= quotient[ProductW-1:KeepW] != '0;
    sticky <= |(product & dropped_mask);
    negative_4 <= negative_3;
  end

  // round half up and saturate

  logic signed [RoundW-1:0] floor_value;
  logic signed [RoundW-1:0] rounded;

  assign floor_value = negative_4 ? -$signed(
      RoundW'(kept) + RoundW'(sticky)
  ) : $signed(
      RoundW'(kept)
  );
  assign rounded = (floor_value + Half) >>> 1;

  always_comb begin
    clip = 1'b0;
    llr  = LlrW'(rounded);
    if (big || rounded > LlrMax || rounded < LlrMin) begin
      clip = 1'b1;
      llr  = negative_4 ? {1'b1, {(LlrW - 1) {1'b0}}} : {1'b0, {(LlrW - 1) {1'b1}}};
    end
  end

  // valid only qualifies the check below
  logic valid_1;
  logic valid_2;
  logic valid_3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_1 <= 1'b0;
      valid_2 <= 1'b0;
      valid_3 <= 1'b0;
    end else begin
      valid_1 <= valid_in;
      valid_2 <= valid_1;
      valid_3 <= valid_2;
    end
  end

`ifndef SYNTHESIS
  ilm_llr_scale_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_in && !direct |-> TermW'(mag) * TermW'(distance) >= offset);
  ilm_llr_scale_product_range :
  assert property (@(posedge clk) disable iff (!rst_n) valid_3 |-> !product[ProductW-1]);
`endif

endmodule
