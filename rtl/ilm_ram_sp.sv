module ilm_ram_sp #(
    parameter int unsigned Words = 64,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrW = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);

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

`ifndef SYNTHESIS
  ilm_ram_sp_addr_range :
  assert property (@(posedge clk) en |-> addr < AddrW'(Words));
`endif

endmodule
