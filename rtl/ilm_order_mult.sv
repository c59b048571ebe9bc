module ilm_order_mult #(
    parameter int unsigned AW = 24,
    parameter int unsigned BW = 24,
    parameter bit ASigned = 1'b1,
    parameter bit BSigned = 1'b1,
    localparam int unsigned LoW = AW / 2,
    localparam int unsigned HiW = AW - LoW,
    localparam int unsigned PW = AW + BW
) (
    input  logic          clk,
    input  logic [AW-1:0] a,
    input  logic [BW-1:0] b,
    output logic [PW-1:0] p
);

  // operands are split so each stage holds one half-width product
  logic signed [  BW:0] b_ext;
  logic signed [   LoW:0] a_lo;
  logic signed [   HiW:0] a_hi;
  logic signed [LoW+BW+1:0] part_lo;
  logic signed [HiW+BW+1:0] part_hi;

  assign b_ext = BSigned ? $signed({b[BW-1], b}) : $signed({1'b0, b});
  assign a_lo  = $signed({1'b0, a[LoW-1:0]});
  assign a_hi  = ASigned ? $signed({a[AW-1], a[AW-1:LoW]}) : $signed({1'b0, a[AW-1:LoW]});

  always_ff @(posedge clk) begin
    part_lo <= a_lo * b_ext;
    part_hi <= a_hi * b_ext;
  end

  always_ff @(posedge clk) begin
    p <= PW'((PW + 2)'(part_hi) <<< LoW) + PW'(part_lo);
  end

endmodule
