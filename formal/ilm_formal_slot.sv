module ilm_formal_slot #(
    // checked where the step is proved, only counted where it is cut away
    parameter bit Check = 1'b1,
    parameter int unsigned Slots = 2,
    parameter int unsigned Rows = 4,
    parameter int unsigned AddrW = 3,
    localparam int unsigned SlotW = $clog2(Slots)
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic             in_take,
    input logic             held,
    input logic             access,
    input logic [AddrW-1:0] addr,

    output logic [SlotW-1:0] taken
);

  // jobs taken by the step, modulo the slots of the RAM

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken <= '0;
    end else if (in_take) begin
      taken <= (32'(taken) == Slots - 1) ? '0 : taken + 1'b1;
    end
  end

  // the newest job of the step owns slot taken - 1, and a job being taken owns slot taken, which
  // a step may read in the cycle it accepts the job

  logic [SlotW-1:0] slot;
  logic [     31:0] base;
  logic [     31:0] next_base;
  logic             access_ok;

  assign slot = (taken == '0) ? SlotW'(Slots - 1) : taken - 1'b1;
  assign base = 32'(slot) * Rows;
  assign next_base = 32'(taken) * Rows;
  assign access_ok = !access || (held && 32'(addr) >= base && 32'(addr) < base + Rows)
      || (in_take && 32'(addr) >= next_base && 32'(addr) < next_base + Rows);

  if (Check) begin : g_check
`ifdef FORMAL
    ilm_formal_slot_access :
    assert property (@(posedge clk) !rst_n || access_ok);
`else
    ilm_formal_slot_access :
    assert property (@(posedge clk) disable iff (!rst_n) access_ok);
`endif
  end

endmodule
