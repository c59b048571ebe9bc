module ilm_formal_step
  import ilm_pkg::*;
#(
    // assumed where the step is cut away, asserted where it is proved
    parameter bit Assume = 1'b0,
    // jobs the step can hold at once
    parameter int unsigned Depth = 1,
    // the output is a run of words per job that ends with last, not a token
    parameter bit Words = 1'b0,
    // token bits the step passes unchanged
    parameter int unsigned KeepW = 1,
    // output bits held while a stalled output waits
    parameter int unsigned OutW = 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic             in_take,
    input logic             in_ready,
    input logic [ SeqW-1:0] in_seq,
    input logic [KeepW-1:0] in_keep,

    input logic             out_valid,
    input logic             out_ready,
    input logic [ SeqW-1:0] out_seq,
    input logic [KeepW-1:0] out_keep,
    input logic             out_last,
    input logic [ OutW-1:0] out_bits,

    output logic [CountW-1:0]            count,
    output logic [ Depth-1:0][ SeqW-1:0] held_seq,
    output logic [ Depth-1:0][KeepW-1:0] held_keep
);

  // the jobs the step holds, oldest first, from the port handshakes alone

  logic out_take;
  logic retire;

  assign out_take = out_valid && out_ready;
  assign retire   = out_take && (!Words || out_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= count + CountW'(in_take) - CountW'(retire);
    end
  end

  always_ff @(posedge clk) begin
    if (retire) begin
      for (int index = 0; index + 1 < Depth; index++) begin
        held_seq[index]  <= held_seq[index+1];
        held_keep[index] <= held_keep[index+1];
      end
    end
    for (int index = 0; index < Depth; index++) begin
      if (in_take && 32'(count) - 32'(retire) == index) begin
        held_seq[index]  <= in_seq;
        held_keep[index] <= in_keep;
      end
    end
  end

  // the output as it was in a stalled cycle

  logic            stalled;
  logic [OutW-1:0] stalled_bits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled <= 1'b0;
    end else begin
      stalled <= out_valid && !out_ready;
    end
  end

  always_ff @(posedge clk) begin
    stalled_bits <= out_bits;
  end

  // contract

  logic ready_ok;
  logic valid_ok;
  logic stable_ok;

  assign ready_ok = !in_ready || 32'(count) - 32'(retire) < Depth;
  assign valid_ok = !out_valid || (count != '0 && out_seq == held_seq[0]
      && (Words || out_keep == held_keep[0]));
  assign stable_ok = !stalled || (out_valid && out_bits == stalled_bits);

`ifdef FORMAL
  if (Assume) begin : g_assume
    ilm_formal_step_ready :
    assume property (@(posedge clk) !rst_n || ready_ok);
    ilm_formal_step_valid :
    assume property (@(posedge clk) !rst_n || valid_ok);
    ilm_formal_step_stable :
    assume property (@(posedge clk) !rst_n || stable_ok);
  end else begin : g_assert
    ilm_formal_step_ready :
    assert property (@(posedge clk) !rst_n || ready_ok);
    ilm_formal_step_valid :
    assert property (@(posedge clk) !rst_n || valid_ok);
    ilm_formal_step_stable :
    assert property (@(posedge clk) !rst_n || stable_ok);
  end
`else
  ilm_formal_step_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ready_ok);
  ilm_formal_step_valid :
  assert property (@(posedge clk) disable iff (!rst_n) valid_ok);
  ilm_formal_step_stable :
  assert property (@(posedge clk) disable iff (!rst_n) stable_ok);
`endif

endmodule
