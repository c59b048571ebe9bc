module ilm_llr_pam
  import ilm_pkg::*;
#(
    localparam int unsigned Folds = MaxBitsPerSymbol / 2,
    localparam int unsigned DimBitsW = $clog2(Folds + 1),
    localparam int unsigned MagW = Folds,
    localparam int unsigned DistW = ZPartW
) (
    input logic clk,
    input logic rst_n,

    input logic                       valid_in,
    input logic signed [  ZPartW-1:0] value,
    input logic        [DimBitsW-1:0] dim_bits,

    output logic [Folds-1:0][ MagW-1:0] mag,
    output logic [Folds-1:0][DistW-1:0] distance,
    output logic [Folds-1:0]            negative,
    output logic                        valid_out
);

  localparam int unsigned FoldW = ZPartW + 1;
  localparam int unsigned FracW = ZFracW;
  localparam int unsigned SpanW = FoldW - FracW - 1;
  localparam int unsigned WorkW = FoldW + 1;

  // one PAM level is 2^FracW in value units, so a level pair spans 2^(FracW+1)

  typedef struct packed {
    logic [MagW-1:0]  mag;
    logic [DistW-1:0] distance;
    logic             negative;
  } fold_t;

  function automatic logic [FoldW-1:0] fold(logic [FoldW-1:0] u, logic [DimBitsW-1:0] half_log);
    logic signed [WorkW-1:0] diff;
    diff = $signed(WorkW'(u)) - $signed(WorkW'(1) << (FracW + 32'(half_log)));
    return diff < 0 ? FoldW'(-diff) : FoldW'(diff);
  endfunction

  // distances are worked modulo 2^DistW, which is exact because none exceeds 2^(DistW-1)

  // sign bit, with levels 1 to 2^bits - 1 on the side of u
  function automatic fold_t sign_bit(logic [FoldW-1:0] u, logic sign, logic [DimBitsW-1:0] bits);
    logic [SpanW-1:0] span;
    logic [SpanW-1:0] half;
    logic [SpanW-1:0] top;
    fold_t result;
    span = u[FoldW-1:FracW+1];
    top = SpanW'(1) << (bits - 1'b1);
    half = (span + 1'b1 > top) ? top : span + 1'b1;
    result.mag = MagW'(half);
    result.distance = DistW'(u) - (DistW'(half - 1'b1) << FracW);
    result.negative = sign;
    return result;
  endfunction

  // amplitude bit with its boundary at level a = 2^a_log, inner levels carry bit value 0
  function automatic fold_t level_bit(logic [FoldW-1:0] u, logic [DimBitsW-1:0] a_log);
    logic [SpanW-1:0] span;
    logic [SpanW-1:0] a;
    logic [SpanW-1:0] clamped;
    fold_t result;
    span = u[FoldW-1:FracW+1];
    a = SpanW'(1) << a_log;
    if (u[FoldW-1:FracW] < (FoldW - FracW)'(a)) begin
      result.mag = MagW'((a >> 1) - span);
      result.distance = (DistW'(a) << (FracW - 1)) + (DistW'(span + 1'b1) << FracW) - DistW'(u);
      result.negative = 1'b0;
    end else begin
      clamped = (span > a - 1'b1) ? a - 1'b1 : span;
      result.mag = MagW'(clamped + 1'b1 - (a >> 1));
      result.distance = DistW'(u) - (DistW'(clamped) << FracW) - (DistW'(a) << (FracW - 1));
      result.negative = 1'b1;
    end
    return result;
  endfunction

  // stage 1: first two folds

  logic [   FoldW-1:0] u1;
  logic                sign_q;
  logic [   FoldW-1:0] u1_q;
  logic [   FoldW-1:0] u2_q;
  logic [DimBitsW-1:0] bits_q;

  assign u1 = value < 0 ? FoldW'(-32'(value)) : FoldW'(value);

  always_ff @(posedge clk) begin
    sign_q <= value < 0;
    u1_q   <= u1;
    u2_q   <= dim_bits >= DimBitsW'(2) ? fold(u1, dim_bits - 1'b1) : '0;
    bits_q <= dim_bits;
  end

  // stage 2: nearest levels on both sides of each boundary

  logic  [FoldW-1:0] u3;
  fold_t [Folds-1:0] result;

  assign u3 = bits_q >= DimBitsW'(3) ? fold(u2_q, bits_q - 2'd2) : '0;

  always_comb begin
    result = '0;
    if (bits_q >= DimBitsW'(1)) begin
      result[0] = sign_bit(u1_q, sign_q, bits_q);
    end
    if (bits_q >= DimBitsW'(2)) begin
      result[1] = level_bit(u1_q, bits_q - 1'b1);
    end
    if (bits_q >= DimBitsW'(3)) begin
      result[2] = level_bit(u2_q, bits_q - 2'd2);
    end
    if (bits_q >= DimBitsW'(4)) begin
      result[3] = level_bit(u3, bits_q - 2'd3);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < Folds; i++) begin
      mag[i] <= result[i].mag;
      distance[i] <= result[i].distance;
      negative[i] <= result[i].negative;
    end
  end

  // valid only qualifies the checks below
  logic valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q   <= 1'b0;
      valid_out <= 1'b0;
    end else begin
      valid_q   <= valid_in;
      valid_out <= valid_q;
    end
  end

`ifndef SYNTHESIS
  for (genvar i = 0; i < Folds; i++) begin : g_check
    ilm_llr_pam_range :
    assert property (@(posedge clk) disable iff (!rst_n) valid_q && 32'(bits_q) > i |->
        result[i].mag != '0 && 32'(result[i].mag) <= 2 ** (Folds - 1) &&
        32'(result[i].distance) <= 2 ** (ZPartW - 1));
  end
`endif

endmodule
