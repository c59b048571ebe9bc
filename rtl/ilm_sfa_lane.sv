module ilm_sfa_lane
  import ilm_pkg::*;
#(
    localparam int unsigned ProductW = SampleW + CoefW,
    localparam int unsigned TermW = ProductW + 1,
    localparam int unsigned SumW = TermW + $clog2(PortsPerBeat)
) (
    input logic clk,

    input logic [PortsPerBeat-1:0][2*SampleW-1:0] data,
    input logic [PortsPerBeat-1:0][  2*CoefW-1:0] coef,

    output logic signed [SumW-1:0] sum_re,
    output logic signed [SumW-1:0] sum_im,

    output logic signed [TermW-1:0] term_re[PortsPerBeat],
    output logic signed [TermW-1:0] term_im[PortsPerBeat]
);

  localparam int unsigned Pairs = PortsPerBeat / 2;
  localparam int unsigned Quads = PortsPerBeat / 4;

  logic signed [ProductW-1:0] product_rr[PortsPerBeat];
  logic signed [ProductW-1:0] product_ii[PortsPerBeat];
  logic signed [ProductW-1:0] product_ri[PortsPerBeat];
  logic signed [ProductW-1:0] product_ir[PortsPerBeat];
  logic signed [     TermW:0] pair_re   [       Pairs];
  logic signed [     TermW:0] pair_im   [       Pairs];
  logic signed [   TermW+1:0] quad_re   [       Quads];
  logic signed [   TermW+1:0] quad_im   [       Quads];

  // products

  always_ff @(posedge clk) begin
    for (int p = 0; p < PortsPerBeat; p++) begin
      product_rr[p] <= $signed(data[p][SampleW-1:0]) * $signed(coef[p][CoefW-1:0]);
      product_ii[p] <= $signed(data[p][2*SampleW-1:SampleW]) * $signed(coef[p][2*CoefW-1:CoefW]);
      product_ri[p] <= $signed(data[p][SampleW-1:0]) * $signed(coef[p][2*CoefW-1:CoefW]);
      product_ir[p] <= $signed(data[p][2*SampleW-1:SampleW]) * $signed(coef[p][CoefW-1:0]);
    end
  end

  // complex terms, also the downlink products

  always_ff @(posedge clk) begin
    for (int p = 0; p < PortsPerBeat; p++) begin
      term_re[p] <= TermW'(product_rr[p]) - TermW'(product_ii[p]);
      term_im[p] <= TermW'(product_ri[p]) + TermW'(product_ir[p]);
    end
  end

  // adder tree over the ports, one level per stage

  always_ff @(posedge clk) begin
    for (int i = 0; i < Pairs; i++) begin
      pair_re[i] <= (TermW + 1)'(term_re[2*i]) + (TermW + 1)'(term_re[2*i+1]);
      pair_im[i] <= (TermW + 1)'(term_im[2*i]) + (TermW + 1)'(term_im[2*i+1]);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < Quads; i++) begin
      quad_re[i] <= (TermW + 2)'(pair_re[2*i]) + (TermW + 2)'(pair_re[2*i+1]);
      quad_im[i] <= (TermW + 2)'(pair_im[2*i]) + (TermW + 2)'(pair_im[2*i+1]);
    end
  end

  always_ff @(posedge clk) begin
    sum_re <= SumW'(quad_re[0]) + SumW'(quad_re[1]);
    sum_im <= SumW'(quad_im[0]) + SumW'(quad_im[1]);
  end

endmodule
