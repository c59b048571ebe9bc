module ilm_order_select_pick #(
    parameter  int unsigned Layers = 8,
    parameter  int unsigned PartW  = 32,
    parameter  int unsigned SlotW  = 1,
    localparam int unsigned RowW   = (Layers > 1) ? $clog2(Layers) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic                         valid,
    input logic [ SlotW-1:0]            slot,
    input logic [Layers-1:0][PartW-1:0] diag,
    input logic [Layers-1:0]            open_rows,

    output logic             picked,
    output logic [SlotW-1:0] picked_slot,
    output logic [ RowW-1:0] chosen
);

  // comparisons of the updated diagonal, row against every lower row

  logic [Layers-1:0][Layers-1:0] less;
  logic [Layers-1:0] rows;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      picked <= 1'b0;
    end else begin
      picked <= valid;
    end
  end

  always_ff @(posedge clk) begin
    picked_slot <= slot;
    rows <= open_rows;
    for (int row = 0; row < Layers; row++) begin
      for (int other = 0; other < Layers; other++) begin
        less[row][other] <= (row > other) && ($signed(diag[row]) < $signed(diag[other]));
      end
    end
  end

  // the least open row, the lowest on a tie: below every lower open row, at most every higher one

  always_comb begin
    chosen = '0;
    for (int row = Layers - 1; row >= 0; row--) begin
      logic wins;
      wins = rows[row];
      for (int other = 0; other < Layers; other++) begin
        if (other < row && rows[other] && !less[row][other]) begin
          wins = 1'b0;
        end
        if (other > row && rows[other] && less[other][row]) begin
          wins = 1'b0;
        end
      end
      if (wins) begin
        chosen = RowW'(row);
      end
    end
  end

endmodule
