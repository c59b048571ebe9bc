`ifdef SYNTHESIS
`ifndef ILM_RAM_MACROS
`define ILM_RAM_MACROS
`endif
`endif

module ilm_ram_sp #(
    parameter  int unsigned Words = 64,
    parameter  int unsigned Width = 32,
    localparam int unsigned AddrW = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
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
    typedef enum int unsigned {
      Ram64x256,
      Ram256x256,
      Ram256x32,
      Ram2048x39
    } macro_e;

    localparam macro_e Macro = (Width >= 128) ? ((Words <= 64) ? Ram64x256 : Ram256x256) :
        (Words > 1024) ? Ram2048x39 : Ram256x32;
    localparam int unsigned MacroWords = (Macro == Ram64x256) ? 64 : (Macro == Ram2048x39) ? 2048 : 256;
    localparam int unsigned MacroWidth = (Macro == Ram2048x39) ? 39 : (Macro == Ram256x32) ? 32 : 256;
    localparam int unsigned MacroAddrW = $clog2(MacroWords);
    localparam int unsigned Rows = (Words + MacroWords - 1) / MacroWords;
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadW = Columns * MacroWidth;

    logic [MacroAddrW-1:0] macro_addr;
    logic [RowW-1:0] row;
    logic [RowW-1:0] read_row;
    logic [PadW-1:0] wide_wdata;
    logic [PadW-1:0] wide_rdata[Rows];

    if (Rows > 1) begin : g_rows
      assign row = addr[AddrW-1:MacroAddrW];
    end else begin : g_one_row
      assign row = '0;
    end
    assign macro_addr = MacroAddrW'(addr);
    assign wide_wdata = PadW'(wdata);

    // a macro holds rd_out while it is not read, so the row of the last read selects rdata
    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_row <= row;
      end
    end
    assign rdata = wide_rdata[read_row][Width-1:0];

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic select;
      assign select = en && (row == RowW'(r));

      for (genvar c = 0; c < Columns; c++) begin : g_column
        if (Macro == Ram64x256) begin : g_64x256
          fakeram7_64x256 u_ram (
              .clk   (clk),
              .ce_in (select),
              .we_in (we),
              .addr_in(macro_addr),
              .wd_in (wide_wdata[c*MacroWidth+:MacroWidth]),
              .rd_out(wide_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Macro == Ram256x256) begin : g_256x256
          fakeram7_256x256 u_ram (
              .clk   (clk),
              .ce_in (select),
              .we_in (we),
              .addr_in(macro_addr),
              .wd_in (wide_wdata[c*MacroWidth+:MacroWidth]),
              .rd_out(wide_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Macro == Ram2048x39) begin : g_2048x39
          fakeram7_2048x39 u_ram (
              .clk   (clk),
              .ce_in (select),
              .we_in (we),
              .addr_in(macro_addr),
              .wd_in (wide_wdata[c*MacroWidth+:MacroWidth]),
              .rd_out(wide_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else begin : g_256x32
          fakeram7_256x32 u_ram (
              .clk   (clk),
              .ce_in (select),
              .we_in (we),
              .addr_in(macro_addr),
              .wd_in (wide_wdata[c*MacroWidth+:MacroWidth]),
              .rd_out(wide_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end
      end
    end
`endif
  end else begin : g_flops
    logic [Width-1:0] mem[Words];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end
  end

`ifndef SYNTHESIS
  ilm_ram_sp_addr_range :
  assert property (@(posedge clk) en |-> 32'(addr) < Words);
`endif

endmodule
