module ilm_order_front_tbank #(
    parameter  int unsigned Layers = 8,
    localparam int unsigned RowW   = $clog2(Layers),
    localparam int unsigned TW     = 32
) (
    input logic clk,

    input logic            we,
    input logic [RowW-1:0] wrow,
    input logic [RowW-1:0] wpos,
    input logic [2*TW-1:0] wdata,

    // the inverse reads t_km for its next step, m > k
    input  logic            inv_re,
    input  logic [RowW-1:0] inv_bank,
    input  logic [RowW-1:0] inv_addr,
    output logic [2*TW-1:0] inv_rdata,

    // the tau and zeta rows read whatever bank the inverse leaves free
    input  logic            row_re,
    input  logic [RowW-1:0] row_bank,
    input  logic [RowW-1:0] row_addr,
    output logic            row_grant,
    output logic [2*TW-1:0] row_rdata
);

  // bank j holds t_kj of the rows k < j; t_k0 does not exist
  logic [Layers-1:1] bank_re;
  logic [RowW-1:0] bank_raddr[1:Layers-1];
  logic [2*TW-1:0] bank_rdata[Layers];
  logic [RowW-1:0] inv_bank_q;
  logic [RowW-1:0] row_bank_q;

  assign row_grant     = row_re && !(inv_re && inv_bank == row_bank);
  assign bank_rdata[0] = '0;

  always_comb begin
    for (int bank = 1; bank < Layers; bank++) begin
      bank_re[bank]    = 1'b0;
      bank_raddr[bank] = row_addr;
      if (inv_re && inv_bank == RowW'(bank)) begin
        bank_re[bank]    = 1'b1;
        bank_raddr[bank] = inv_addr;
      end else if (row_grant && row_bank == RowW'(bank)) begin
        bank_re[bank] = 1'b1;
      end
    end
  end

  for (genvar bank = 1; bank < Layers; bank++) begin : g_bank
    localparam int unsigned BankAddrW = (bank > 1) ? $clog2(bank) : 1;

    ilm_ram_1r1w #(
        .Words(bank),
        .Width(2 * TW)
    ) u_t (
        .clk  (clk),
        .we   (we && wpos == RowW'(bank)),
        .waddr(BankAddrW'(wrow)),
        .wdata(wdata),
        .re   (bank_re[bank]),
        .raddr(BankAddrW'(bank_raddr[bank])),
        .rdata(bank_rdata[bank])
    );
  end

  always_ff @(posedge clk) begin
    if (inv_re) begin
      inv_bank_q <= inv_bank;
    end
    if (row_grant) begin
      row_bank_q <= row_bank;
    end
  end

  assign inv_rdata = bank_rdata[inv_bank_q];
  assign row_rdata = bank_rdata[row_bank_q];

`ifndef SYNTHESIS
  // assertions

  ilm_order_front_tbank_upper :
  assert property (@(posedge clk) (we |-> wpos > wrow) and (inv_re |-> inv_bank > inv_addr)
      and (row_grant |-> row_bank > row_addr));
`endif

endmodule
