module ilm_formal_section
  import ilm_pkg::*;
#(
    // assumed where the section is cut away, asserted where it is proved
    parameter bit Assume  = 1'b0,
    // the job's R rows are released before it leaves
    parameter bit Release = 1'b0
) (
    input  logic            clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input  logic            rst_n,
    // verilator lint_on SYNCASYNCNET
    input  logic            in_take,
    input  logic            in_ready,
    input  logic [SeqW-1:0] in_seq,
    input  logic            out_valid,
    input  logic            out_take,
    input  logic [SeqW-1:0] out_seq,
    // the inverse frees the R rows once per job, the other sections tie this low
    input  logic            release_rows,
    output logic            held,
    output logic [SeqW-1:0] held_seq,
    output logic            released
);

  // the job the section holds, from the port handshakes alone

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= 1'b0;
      released <= 1'b0;
    end else begin
      if (in_take) begin
        held <= 1'b1;
        released <= 1'b0;
      end else if (out_take) begin
        held <= 1'b0;
      end
      if (release_rows) begin
        released <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_take) begin
      held_seq <= in_seq;
    end
  end

  // contract

  logic ready_ok;
  logic valid_ok;
  // checked only where Release is set
  // verilator lint_off UNUSEDSIGNAL
  logic release_ok;
  // verilator lint_on UNUSEDSIGNAL

  assign ready_ok   = !in_ready || !held;
  assign valid_ok   = !out_valid || (held && out_seq == held_seq && (!Release || released));
  assign release_ok = !release_rows || (held && !released);

`ifdef FORMAL
  if (Assume) begin : g_assume
    ilm_formal_section_ready :
    assume property (@(posedge clk) !rst_n || ready_ok);
    ilm_formal_section_valid :
    assume property (@(posedge clk) !rst_n || valid_ok);
    if (Release) begin : g_release
      ilm_formal_section_release :
      assume property (@(posedge clk) !rst_n || release_ok);
    end
  end else begin : g_assert
    ilm_formal_section_ready :
    assert property (@(posedge clk) !rst_n || ready_ok);
    ilm_formal_section_valid :
    assert property (@(posedge clk) !rst_n || valid_ok);
    if (Release) begin : g_release
      ilm_formal_section_release :
      assert property (@(posedge clk) !rst_n || release_ok);
    end
  end
`else
  ilm_formal_section_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ready_ok);
  ilm_formal_section_valid :
  assert property (@(posedge clk) disable iff (!rst_n) valid_ok);
  if (Release) begin : g_release
    ilm_formal_section_release :
    assert property (@(posedge clk) disable iff (!rst_n) release_ok);
  end
`endif

endmodule
