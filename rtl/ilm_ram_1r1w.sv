`ifdef SYNTHESIS
`ifndef ILM_RAM_MACROS
`define ILM_RAM_MACROS
`endif
`endif

module ilm_ram_1r1w #(
    parameter  int unsigned Words = 64,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic             clk,
    input  logic             we,
    input  logic [AddrW-1:0] waddr,
    input  logic [Width-1:0] wdata,
    input  logic             re,
    input  logic [AddrW-1:0] raddr,
    output logic [Width-1:0] rdata
);

  // the flow refuses flop arrays above this size
  localparam int unsigned MaxFlopBits = 4096;
`ifdef ILM_RAM_MACROS
  localparam bit Macros = 1'b1;
`else
  localparam bit Macros = 1'b0;
`endif

  if (Macros && Words * Width > MaxFlopBits) begin : g_macro
`ifdef ILM_RAM_MACROS
    localparam int unsigned MacroWords = 128;
    localparam int unsigned MacroWidth = 64;
    localparam int unsigned MacroAddrW = 7;
    localparam int unsigned Rows = (Words + MacroWords - 1) / MacroWords;
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadW = Columns * MacroWidth;

    logic [RowW-1:0] write_row;
    logic [RowW-1:0] read_row;
    logic [RowW-1:0] last_read_row;
    logic [PadW-1:0] wide_wdata;
    logic [PadW-1:0] wide_rdata[Rows];

    if (Rows > 1) begin : g_rows
      assign write_row = waddr[AddrW-1:MacroAddrW];
      assign read_row  = raddr[AddrW-1:MacroAddrW];
    end else begin : g_one_row
      assign write_row = '0;
      assign read_row  = '0;
    end
    assign wide_wdata = PadW'(wdata);

    always_ff @(posedge clk) begin
      if (re) begin
        last_read_row <= read_row;
      end
    end
    assign rdata = wide_rdata[last_read_row][Width-1:0];

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Columns; c++) begin : g_column
        fakeregfile_128x64 u_ram (
            .wclk     (clk),
            .wen_in   (we && (write_row == RowW'(r))),
            .waddr_in (MacroAddrW'(waddr)),
            .wdata_in (wide_wdata[c*MacroWidth+:MacroWidth]),
            .wmask_in ('1),
            .rclk     (clk),
            .ren_in   (re && (read_row == RowW'(r))),
            .raddr_in (MacroAddrW'(raddr)),
            .rdata_out(wide_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end
    end
`endif
  end else begin : g_flops
    logic [Width-1:0] mem[Words];

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
    end

    // read-during-write to one address returns the old word
    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= mem[raddr];
      end
    end
  end

`ifndef SYNTHESIS
  ilm_ram_1r1w_waddr_range :
  assert property (@(posedge clk) we |-> 32'(waddr) < Words);
  ilm_ram_1r1w_raddr_range :
  assert property (@(posedge clk) re |-> 32'(raddr) < Words);
`endif

endmodule
