module ilm_qr_matrix
  import ilm_pkg::*;
#(
    parameter int unsigned Rows = 40,
    parameter int unsigned Columns = 8,
    parameter int unsigned WriteW = 8,
    localparam int unsigned RowW = $clog2(Rows),
    localparam int unsigned ColumnW = (Columns > 1) ? $clog2(Columns) : 1
) (
    input  logic                                       clk,
    input  logic                                       write_valid,
    input  logic [ColumnW-1:0]                         write_column,
    input  logic [   RowW-1:0]                         write_row,
    input  logic [ WriteW-1:0]                         write_mask,
    input  logic [ WriteW-1:0][  2*QrW-1:0]            write_data,
    output logic [   Rows-1:0][Columns-1:0][2*QrW-1:0] entries
);

  // entries are data only, so they are not reset
  always_ff @(posedge clk) begin
    for (int row = 0; row < Rows; row++) begin
      for (int offset = 0; offset < WriteW; offset++) begin
        if (write_valid && write_mask[offset] && (int'(write_row) + offset == row)) begin
          entries[row][write_column] <= write_data[offset];
        end
      end
    end
  end

`ifndef SYNTHESIS
  ilm_qr_matrix_column_range :
  assert property (@(posedge clk) write_valid |-> int'(write_column) < Columns);
  ilm_qr_matrix_row_range :
  assert property (@(posedge clk) write_valid |-> int'(write_row) < Rows);
`endif

endmodule
