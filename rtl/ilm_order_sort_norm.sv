module ilm_order_sort_norm
  import ilm_pkg::*;
#(
    parameter int unsigned Lanes = 1,
    parameter int unsigned NormW = 2 * QrW,
    parameter int unsigned SideW = 1
) (
    input logic clk,
    input logic rst_n,

    input logic                        in_valid,
    input logic                        in_first,
    input logic                        in_last,
    input logic [SideW-1:0]            in_side,
    input logic [Lanes-1:0][2*QrW-1:0] in_entry,

    output logic             out_valid,
    output logic [SideW-1:0] out_side,
    output logic [NormW-1:0] out_norm
);

  localparam int unsigned Parts = 2 * Lanes;
  localparam int unsigned LowW = QrW / 2;
  localparam int unsigned HighW = QrW - LowW;
  localparam int unsigned CrossW = HighW + LowW + 1;

  // squares from the halves x = h 2^12 + l as h^2, h l and l^2. As h^2 >= 0 and l^2 < 2^24,
  // h^2 2^24 + l^2 is their concatenation.
  logic signed [  HighW-1:0] high    [Parts];
  logic        [   LowW-1:0] low     [Parts];
  logic signed [2*HighW-1:0] high_1  [Parts];
  logic signed [ CrossW-1:0] cross_1 [Parts];
  logic        [ 2*LowW-1:0] low_1   [Parts];
  logic                      valid_1;
  logic                      first_1;
  logic                      last_1;
  logic        [  SideW-1:0] side_1;

  for (genvar part = 0; part < Parts; part++) begin : g_part
    assign high[part] = $signed(in_entry[part/2][(part%2)*QrW+LowW+:HighW]);
    assign low[part]  = in_entry[part/2][(part%2)*QrW+:LowW];
  end

  always_ff @(posedge clk) begin
    for (int part = 0; part < Parts; part++) begin
      high_1[part]  <= (2 * HighW)'(high[part]) * (2 * HighW)'(high[part]);
      cross_1[part] <= CrossW'(high[part]) * CrossW'($signed({1'b0, low[part]}));
      low_1[part]   <= (2 * LowW)'(low[part]) * (2 * LowW)'(low[part]);
    end
    first_1 <= in_first;
    last_1  <= in_last;
    side_1  <= in_side;
  end

  // sum of the squares, accumulated over the beats of a row

  logic [NormW-1:0] sum;

  always_comb begin
    sum = first_1 ? '0 : out_norm;
    for (int part = 0; part < Parts; part++) begin
      sum = sum + NormW'({high_1[part], low_1[part]}) + (NormW'(cross_1[part]) << (LowW + 1));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_1) begin
      out_norm <= sum;
      out_side <= side_1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_1   <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      valid_1   <= in_valid;
      out_valid <= valid_1 && last_1;
    end
  end

endmodule
