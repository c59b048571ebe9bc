module ilm_order_sort_rsqrt
  import ilm_pkg::*;
(
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic                pivot_valid,
    input logic [RsqrtInW-1:0] pivot_value,
    input logic                alpha_valid,
    input logic [RsqrtInW-1:0] alpha_value,
    input logic                beta_valid,
    input logic [RsqrtInW-1:0] beta_value,
    input logic                noise_valid,
    input logic [RsqrtInW-1:0] noise_value,

    output logic           req_valid,
    input  logic           req_ready,
    output ilm_rsqrt_req_t req,
    input  logic           rsp_valid,
    input  ilm_rsqrt_rsp_t rsp,

    output logic        [ QrW-1:0] iota,
    output logic signed [ExpW-1:0] iota_exp,
    output logic        [ QrW-1:0] p1,
    output logic signed [ExpW-1:0] p1_exp,
    output logic        [ QrW-1:0] g1,
    output logic signed [ExpW-1:0] g1_exp,
    output logic        [ QrW-1:0] noise_mant,
    output logic signed [ExpW-1:0] noise_exp
);

  localparam logic [RsqrtTagW-1:0] TagPivot = RsqrtTagW'(0);
  localparam logic [RsqrtTagW-1:0] TagAlpha = RsqrtTagW'(1);
  localparam logic [RsqrtTagW-1:0] TagBeta = RsqrtTagW'(2);
  localparam logic [RsqrtTagW-1:0] TagNoise = RsqrtTagW'(3);

  // one new request a cycle, held while the arbiter serves the other requester

  logic           new_valid;
  ilm_rsqrt_req_t new_req;
  logic           hold_valid;
  ilm_rsqrt_req_t hold_req;

  always_comb begin
    new_valid = pivot_valid || alpha_valid || beta_valid || noise_valid;
    new_req.value = pivot_value;
    new_req.tag = TagPivot;
    if (alpha_valid) begin
      new_req.value = alpha_value;
      new_req.tag   = TagAlpha;
    end
    if (beta_valid) begin
      new_req.value = beta_value;
      new_req.tag   = TagBeta;
    end
    if (noise_valid) begin
      new_req.value = noise_value;
      new_req.tag   = TagNoise;
    end
  end

  assign req_valid = new_valid || hold_valid;
  assign req = hold_valid ? hold_req : new_req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
    end else begin
      hold_valid <= req_valid && !req_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (!hold_valid) begin
      hold_req <= new_req;
    end
  end

  // every answer is squared, rnd(m^2, 24), and kept by its tag until the next one of that tag

  logic        [      QrW-1:0] square;
  logic        [          1:0] square_valid;
  logic        [RsqrtTagW-1:0] square_tag      [2];
  logic signed [     ExpW-1:0] square_exp      [2];
  logic        [      QrW-1:0] iota_hold;
  logic signed [     ExpW-1:0] iota_exp_hold;
  logic        [      QrW-1:0] p1_hold;
  logic signed [     ExpW-1:0] p1_exp_hold;
  logic        [      QrW-1:0] g1_hold;
  logic signed [     ExpW-1:0] g1_exp_hold;
  logic        [      QrW-1:0] noise_mant_hold;
  logic signed [     ExpW-1:0] noise_exp_hold;

  // m^2 from the halves m = h 2^12 + l as h^2, h l and l^2, three narrow products where a
  // general multiplier would take two of twice the width. h^2 2^24 + l^2 is a concatenation.
  localparam int unsigned LowW = QrW / 2;
  localparam int unsigned HighW = QrW - LowW;

  logic [HighW-1:0] mant_high;
  logic [LowW-1:0] mant_low;
  logic [2*HighW-1:0] high_high;
  logic [QrW-1:0] high_low;
  logic [2*LowW-1:0] low_low;
  // the low half of the sum only carries into the rounded square
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2*QrW-1:0] square_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mant_high = rsp.mant[QrW-1:LowW];
  assign mant_low  = rsp.mant[LowW-1:0];

  always_ff @(posedge clk) begin
    high_high <= (2 * HighW)'(mant_high) * (2 * HighW)'(mant_high);
    high_low  <= QrW'(mant_high) * QrW'(mant_low);
    low_low   <= (2 * LowW)'(mant_low) * (2 * LowW)'(mant_low);
  end

  assign square_sum = {high_high, low_low} + ((2 * QrW)'(high_low) << (LowW + 1))
      + ((2 * QrW)'(1) << (QrW - 1));

  always_ff @(posedge clk) begin
    square <= square_sum[2*QrW-1:QrW];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_valid <= '0;
    end else begin
      square_valid <= {square_valid[0], rsp_valid};
    end
  end

  always_ff @(posedge clk) begin
    square_tag[0] <= rsp.tag;
    square_exp[0] <= rsp.exponent;
    square_tag[1] <= square_tag[0];
    square_exp[1] <= square_exp[0];
    if (rsp_valid && rsp.tag == TagNoise) begin
      noise_mant_hold <= rsp.mant;
      noise_exp_hold  <= rsp.exponent;
    end
    if (square_valid[1]) begin
      case (square_tag[1])
        TagPivot: begin
          iota_hold <= square;
          iota_exp_hold <= square_exp[1];
        end
        TagAlpha: begin
          p1_hold <= square;
          p1_exp_hold <= square_exp[1];
        end
        TagBeta: begin
          g1_hold <= square;
          g1_exp_hold <= square_exp[1];
        end
        default: ;
      endcase
    end
  end

  // a late grant delivers the square in the cycle it is used, so it bypasses its hold register
  logic square_pivot;
  logic square_alpha;
  logic square_beta;

  assign square_pivot = square_valid[1] && square_tag[1] == TagPivot;
  assign square_alpha = square_valid[1] && square_tag[1] == TagAlpha;
  assign square_beta = square_valid[1] && square_tag[1] == TagBeta;
  assign iota = square_pivot ? square : iota_hold;
  assign iota_exp = square_pivot ? square_exp[1] : iota_exp_hold;
  assign p1 = square_alpha ? square : p1_hold;
  assign p1_exp = square_alpha ? square_exp[1] : p1_exp_hold;
  assign g1 = square_beta ? square : g1_hold;
  assign noise_mant = (rsp_valid && rsp.tag == TagNoise) ? rsp.mant : noise_mant_hold;
  assign noise_exp = (rsp_valid && rsp.tag == TagNoise) ? rsp.exponent : noise_exp_hold;
  assign g1_exp = square_beta ? square_exp[1] : g1_exp_hold;

`ifndef SYNTHESIS
  // the program leaves one cycle for the arbiter to serve the other requester first
  ilm_order_sort_rsqrt_granted :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid |-> req_ready);
  ilm_order_sort_rsqrt_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {pivot_valid, alpha_valid, beta_valid, noise_valid, hold_valid}
  ));
`endif

endmodule
