module ilm_prec_mult #(
    parameter  int unsigned AW  = 32,
    parameter  int unsigned BW  = 25,
    localparam int unsigned LoW = AW / 2,
    localparam int unsigned HiW = AW - LoW,
    localparam int unsigned PW  = AW + BW
) (
    input  logic                 clk,
    input  logic signed [AW-1:0] a,
    input  logic signed [BW-1:0] b,
    output logic signed [PW-1:0] p
);

  // a is split in halves so each stage holds one half-width product
  logic signed [  LoW+BW:0] part_lo;
  logic signed [HiW+BW-1:0] part_hi;

  always_ff @(posedge clk) begin
    part_lo <= $signed({1'b0, a[LoW-1:0]}) * b;
    part_hi <= $signed(a[AW-1:LoW]) * b;
  end

  always_ff @(posedge clk) begin
    p <= (PW'(part_hi) <<< LoW) + PW'(part_lo);
  end

endmodule
