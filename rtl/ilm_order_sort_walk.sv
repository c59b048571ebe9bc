module ilm_order_sort_walk #(
    parameter  int unsigned Layers    = 8,
    parameter  int unsigned BeatW     = 1,
    parameter  bit          Immediate = 1'b0,
    localparam int unsigned RowW      = (Layers > 1) ? $clog2(Layers) : 1
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic              start,
    input logic [Layers-1:0] rows,
    input logic [ BeatW-1:0] beats,

    output logic             active,
    output logic [ RowW-1:0] row,
    output logic [BeatW-1:0] beat,
    output logic             first_row,
    output logic             first_beat,
    output logic             last_beat,
    output logic             last_row
);

  logic [Layers-1:0] pending;
  logic [ BeatW-1:0] beat_count;
  logic [ BeatW-1:0] beat_total;
  logic              started;

  // an immediate walk gives its first row in the cycle of its start, a registered one a cycle later
  logic [Layers-1:0] pending_now;
  logic [ BeatW-1:0] count_now;
  logic [ BeatW-1:0] total_now;
  logic              started_now;
  logic [Layers-1:0] others;

  assign pending_now = (Immediate && start) ? rows : pending;
  assign count_now   = (Immediate && start) ? '0 : beat_count;
  assign total_now   = (Immediate && start) ? beats : beat_total;
  assign started_now = (Immediate && start) || started;

  // rows in increasing order, each for the given number of beats
  always_comb begin
    row = '0;
    for (int index = Layers - 1; index >= 0; index--) begin
      if (pending_now[index]) row = RowW'(index);
    end
    others = pending_now & ~(Layers'(1) << row);
  end

  assign active     = pending_now != '0;
  assign beat       = count_now;
  assign first_row  = started_now;
  assign first_beat = count_now == '0;
  assign last_beat  = count_now == total_now - 1'b1;
  assign last_row   = others == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending    <= '0;
      beat_count <= '0;
      beat_total <= '0;
      started    <= 1'b0;
    end else if (start && !Immediate) begin
      pending    <= rows;
      beat_count <= '0;
      beat_total <= beats;
      started    <= 1'b1;
    end else if (active) begin
      beat_total <= total_now;
      if (last_beat) begin
        pending    <= others;
        beat_count <= '0;
        started    <= 1'b0;
      end else begin
        pending    <= pending_now;
        beat_count <= count_now + 1'b1;
        started    <= started_now;
      end
    end
  end

`ifndef SYNTHESIS
  ilm_order_sort_walk_idle_start :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> pending == '0);
  ilm_order_sort_walk_beats :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> beats != '0);
`endif

endmodule
