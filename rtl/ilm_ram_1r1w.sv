module ilm_ram_1r1w #(
    parameter int unsigned Words = 64,
    parameter int unsigned Width = 32,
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

`ifndef SYNTHESIS
  ilm_ram_1r1w_waddr_range :
  assert property (@(posedge clk) we |-> waddr < AddrW'(Words));
  ilm_ram_1r1w_raddr_range :
  assert property (@(posedge clk) re |-> raddr < AddrW'(Words));
`endif

endmodule
