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
  localparam int unsigned PartW = QrW + LowW + 1;

  // squares as two narrow partial products each, x * x_low and x * x_high
  logic signed [  QrW-1:0] value   [Parts];
  logic signed [PartW-1:0] low_1   [Parts];
  logic signed [PartW-1:0] high_1  [Parts];
  logic                    valid_1;
  logic                    first_1;
  logic                    last_1;
  logic        [SideW-1:0] side_1;

  for (genvar part = 0; part < Parts; part++) begin : g_part
    assign value[part] = $signed(in_entry[part/2][(part%2)*QrW+:QrW]);
  end

  always_ff @(posedge clk) begin
    for (int part = 0; part < Parts; part++) begin
      low_1[part]  <= PartW'(value[part]) * PartW'($signed({1'b0, value[part][LowW-1:0]}));
      high_1[part] <= PartW'(value[part]) * PartW'($signed(value[part][QrW-1:LowW]));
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
      sum = sum + (NormW'(high_1[part]) << LowW) + NormW'(low_1[part]);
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
