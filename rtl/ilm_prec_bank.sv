module ilm_prec_bank
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter int unsigned Slots = 2,
    localparam int unsigned Ports = Cfg.ports,
    localparam int unsigned Layers = Cfg.layers,
    localparam int unsigned ColW = (Layers > 1) ? $clog2(Layers) : 1,
    localparam int unsigned Lanes = Cfg.prec_macs,
    localparam int unsigned Entries = ws_entries(Cfg),
    localparam int unsigned Blocks = Ports / Entries,
    localparam int unsigned PortW = $clog2(Ports),
    localparam int unsigned BlockW = (Blocks > 1) ? $clog2(Blocks) : 1,
    localparam int unsigned SlotW = (Slots > 1) ? $clog2(Slots) : 1,
    localparam int unsigned EntryW = 64
) (
    input logic clk,

    input logic                          row_write,
    input logic [ SlotW-1:0]             row_bank,
    input logic [ PortW-1:0]             row_port,
    input logic [Layers-1:0][EntryW-1:0] row_data,

    input logic                         lane_write,
    input logic [SlotW-1:0]             lane_bank,
    input logic [Lanes-1:0][ PortW-1:0] lane_port,
    input logic [ ColW-1:0]             lane_column,
    input logic [Lanes-1:0][EntryW-1:0] lane_data,

    input  logic [SlotW-1:0]             solve_bank,
    input  logic [Lanes-1:0][ PortW-1:0] solve_port,
    input  logic [ ColW-1:0]             solve_x_column,
    input  logic [ ColW-1:0]             solve_kappa_column,
    output logic [Lanes-1:0][EntryW-1:0] solve_x,
    output logic [Lanes-1:0][EntryW-1:0] solve_kappa,

    input  logic [  SlotW-1:0]             scale_bank,
    input  logic [   ColW-1:0]             scale_column,
    input  logic [ BlockW-1:0]             scale_block,
    output logic [Entries-1:0][EntryW-1:0] scale_data
);

  // job buffers in flops, entry [port][sorted column], real part in the low half
  logic [EntryW-1:0] entries[Slots][Ports][Layers];

  always_ff @(posedge clk) begin
    if (row_write) begin
      for (int column = 0; column < Layers; column++) begin
        entries[row_bank][row_port][column] <= row_data[column];
      end
    end
    if (lane_write) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        entries[lane_bank][lane_port[lane]][lane_column] <= lane_data[lane];
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      solve_x[lane] = entries[solve_bank][solve_port[lane]][solve_x_column];
      solve_kappa[lane] = entries[solve_bank][solve_port[lane]][solve_kappa_column];
    end
    for (int port = 0; port < Entries; port++) begin
      scale_data[port] = entries[scale_bank][PortW'(32'(scale_block)*Entries+port)][scale_column];
    end
  end

endmodule
