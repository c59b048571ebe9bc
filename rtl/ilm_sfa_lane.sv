module ilm_sfa_lane
  import ilm_pkg::*;
#(
    parameter  int unsigned Width    = 8,
    localparam int unsigned ProductW = SampleW + CoefW,
    localparam int unsigned TermW    = ProductW + 1,
    localparam int unsigned Levels   = $clog2(Width),
    localparam int unsigned SumW     = TermW + Levels
) (
    input logic clk,

    input logic [Width-1:0][2*SampleW-1:0] data,
    input logic [Width-1:0][  2*CoefW-1:0] coef,

    output logic signed [SumW-1:0] sum_re,
    output logic signed [SumW-1:0] sum_im,

    output logic signed [TermW-1:0] term_re[Width],
    output logic signed [TermW-1:0] term_im[Width]
);

  if (Width < 2 || (Width & (Width - 1)) != 0) begin : g_bad_width
    $error("ilm_sfa_lane: the width must be a power of two");
  end

  logic signed [ProductW-1:0] product_rr[Width];
  logic signed [ProductW-1:0] product_ii[Width];
  logic signed [ProductW-1:0] product_ri[Width];
  logic signed [ProductW-1:0] product_ir[Width];

  // products

  always_ff @(posedge clk) begin
    for (int p = 0; p < Width; p++) begin
      product_rr[p] <= $signed(data[p][SampleW-1:0]) * $signed(coef[p][CoefW-1:0]);
      product_ii[p] <= $signed(data[p][2*SampleW-1:SampleW]) * $signed(coef[p][2*CoefW-1:CoefW]);
      product_ri[p] <= $signed(data[p][SampleW-1:0]) * $signed(coef[p][2*CoefW-1:CoefW]);
      product_ir[p] <= $signed(data[p][2*SampleW-1:SampleW]) * $signed(coef[p][CoefW-1:0]);
    end
  end

  // complex terms, also the downlink products

  always_ff @(posedge clk) begin
    for (int p = 0; p < Width; p++) begin
      term_re[p] <= TermW'(product_rr[p]) - TermW'(product_ii[p]);
      term_im[p] <= TermW'(product_ri[p]) + TermW'(product_ir[p]);
    end
  end

  // adder tree over the ports, one level per stage, each level one bit wider

  // the upper nodes of each level are tied off and never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [SumW-1:0] node_re[Levels+1][Width];
  logic signed [SumW-1:0] node_im[Levels+1][Width];
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar p = 0; p < Width; p++) begin : g_term
    assign node_re[0][p] = SumW'(term_re[p]);
    assign node_im[0][p] = SumW'(term_im[p]);
  end

  for (genvar k = 1; k <= Levels; k++) begin : g_level
    localparam int unsigned Nodes = Width >> k;
    localparam int unsigned NodeW = TermW + k;

    logic signed [NodeW-1:0] level_re[Nodes];
    logic signed [NodeW-1:0] level_im[Nodes];

    always_ff @(posedge clk) begin
      for (int i = 0; i < Nodes; i++) begin
        level_re[i] <= NodeW'(node_re[k-1][2*i]) + NodeW'(node_re[k-1][2*i+1]);
        level_im[i] <= NodeW'(node_im[k-1][2*i]) + NodeW'(node_im[k-1][2*i+1]);
      end
    end

    for (genvar i = 0; i < Width; i++) begin : g_node
      if (i < Nodes) begin : g_used
        assign node_re[k][i] = SumW'(level_re[i]);
        assign node_im[k][i] = SumW'(level_im[i]);
      end else begin : g_unused
        assign node_re[k][i] = '0;
        assign node_im[k][i] = '0;
      end
    end
  end

  assign sum_re = node_re[Levels][0];
  assign sum_im = node_im[Levels][0];

endmodule
