module ilm_ws_merge
  import ilm_pkg::*;
#(
    parameter  int unsigned Inputs   = 2,
    parameter  type         WsWriteT,
    localparam int unsigned InputW   = (Inputs > 1) ? $clog2(Inputs) : 1
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // sequence numbers restart at zero in every slot
    input logic slot_start,

    input logic [Inputs-1:0] in_valid,
    output logic [Inputs-1:0] in_ready,
    input WsWriteT [Inputs-1:0] in_data,

    output logic out_valid,
    input logic out_ready,
    output WsWriteT out_data
);

  logic [  SeqW-1:0] next_seq;
  logic              locked;
  logic [InputW-1:0] owner;
  logic              select_any;
  logic [InputW-1:0] select;

  // a job starts on the input whose head carries the next sequence number, and keeps the port
  // until its last word
  always_comb begin
    select_any = locked;
    select = owner;
    if (!locked) begin
      for (int index = Inputs - 1; index >= 0; index--) begin
        if (in_valid[index] && in_data[index].seq == next_seq) begin
          select_any = 1'b1;
          select = InputW'(index);
        end
      end
    end
  end

  assign out_valid = select_any && in_valid[select];
  assign out_data  = in_data[select];

  always_comb begin
    in_ready = '0;
    in_ready[select] = select_any && out_ready;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_seq <= '0;
      locked <= 1'b0;
      owner <= '0;
    end else if (slot_start) begin
      next_seq <= '0;
      locked   <= 1'b0;
    end else if (out_valid && out_ready) begin
      if (out_data.last) begin
        locked   <= 1'b0;
        next_seq <= next_seq + 1'b1;
      end else begin
        locked <= 1'b1;
        owner  <= select;
      end
    end
  end

`ifndef SYNTHESIS
  ilm_ws_merge_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_data.seq == next_seq);
  ilm_ws_merge_no_interleave :
  assert property (@(posedge clk) disable iff (!rst_n)
      locked |-> (in_ready & ~(Inputs'(1) << owner)) == '0);
  ilm_ws_merge_one_input :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(in_ready));
  ilm_ws_merge_no_slot_start_mid_job :
  assert property (@(posedge clk) disable iff (!rst_n) slot_start |-> !locked);
  ilm_ws_merge_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
  for (genvar index = 0; index < Inputs; index++) begin : g_check
    ilm_ws_merge_in_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_valid[index] && !in_ready[index] |=> in_valid[index] && $stable(
        in_data[index]
    ));
  end
`endif

endmodule
