module ilm_io_tx
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter type VecBeatT,
    parameter int unsigned Depth = 12,
    localparam int unsigned AxisW = axis_w(Cfg),
    localparam int unsigned CreditW = $clog2(Depth + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic dl_begin,

    input  logic               admit_valid,
    output logic [CreditW-1:0] credit_free,

    // the tag fields that frame the port are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic    tx_valid,
    input VecBeatT tx_beat,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic               m_axis_tx_tvalid,
    input  logic               m_axis_tx_tready,
    output logic [  AxisW-1:0] m_axis_tx_tdata,
    output logic [TxUserW-1:0] m_axis_tx_tuser,
    output logic               m_axis_tx_tlast,

    output logic last_written
);

  localparam int unsigned Beats = beats_per_vector(Cfg);
  localparam int unsigned AddrW = $clog2(Depth);

  typedef struct packed {
    logic [AxisW-1:0]   data;
    logic [TxUserW-1:0] user;
    logic               last;
  } entry_t;

  localparam int unsigned EntryW = $bits(entry_t);

  // framing of the written beat

  logic   sos_pending;
  entry_t write_entry;

  always_comb begin
    write_entry.data = AxisW'(tx_beat.data);
    write_entry.user = TxUserW'({sos_pending, tx_beat.tag.symbol});
    write_entry.last = tx_beat.last_beat && tx_beat.tag.last_of_symbol;
  end

  assign last_written = tx_valid && tx_beat.last_beat && tx_beat.tag.last_of_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sos_pending <= 1'b0;
    end else if (dl_begin) begin
      sos_pending <= 1'b1;
    end else if (tx_valid) begin
      sos_pending <= 1'b0;
    end
  end

  // fifo, a ram with a two-beat head

  logic   [ AddrW-1:0] ram_wr;
  logic   [ AddrW-1:0] ram_rd;
  logic   [   AddrW:0] ram_count;
  logic                ram_read;
  logic                ram_read_q;
  logic   [EntryW-1:0] ram_rdata;
  logic                out_push_ready;
  logic                out_valid;
  logic                out_pop;
  logic   [       1:0] out_count;
  entry_t              out_entry;

  assign out_pop  = out_valid && m_axis_tx_tready;
  assign ram_read = ram_count != '0 && 2'(out_count) + 2'(ram_read_q) <= 2'(1) + 2'(out_pop);

  ilm_ram_1r1w #(
      .Words(Depth),
      .Width(EntryW)
  ) u_ram (
      .clk  (clk),
      .we   (tx_valid),
      .waddr(ram_wr),
      .wdata(write_entry),
      .re   (ram_read),
      .raddr(ram_rd),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_wr <= '0;
      ram_rd <= '0;
      ram_count <= '0;
      ram_read_q <= 1'b0;
    end else begin
      if (tx_valid) begin
        ram_wr <= (ram_wr == AddrW'(Depth - 1)) ? '0 : ram_wr + 1'b1;
      end
      if (ram_read) begin
        ram_rd <= (ram_rd == AddrW'(Depth - 1)) ? '0 : ram_rd + 1'b1;
      end
      ram_count  <= ram_count + (AddrW + 1)'(tx_valid) - (AddrW + 1)'(ram_read);
      ram_read_q <= ram_read;
    end
  end

  ilm_fifo #(
      .T    (entry_t),
      .Depth(2)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ram_read_q),
      .push_ready(out_push_ready),
      .push_data (ram_rdata),
      .pop_valid (out_valid),
      .pop_ready (m_axis_tx_tready),
      .pop_data  (out_entry),
      .count     (out_count)
  );

  assign m_axis_tx_tvalid = out_valid;
  assign m_axis_tx_tdata  = out_entry.data;
  assign m_axis_tx_tuser  = out_entry.user;
  assign m_axis_tx_tlast  = out_entry.last;

  // credits, a vector's beats taken at admission and returned as they leave

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_free <= CreditW'(Depth);
    end else begin
      credit_free <= credit_free + CreditW'(out_pop) - (admit_valid ? CreditW'(Beats) : '0);
    end
  end

`ifndef SYNTHESIS
  logic [CreditW+1:0] held_beats;

  assign held_beats = (CreditW + 2)'(ram_count) + (CreditW + 2)'(ram_read_q) + (CreditW + 2)'(out_count);

  ilm_io_tx_axis_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tx_tvalid && !m_axis_tx_tready |=> m_axis_tx_tvalid
      && $stable(
      {m_axis_tx_tdata, m_axis_tx_tuser, m_axis_tx_tlast}
  ));
  ilm_io_tx_ram_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_count <= (AddrW + 1)'(Depth) && !(tx_valid && !ram_read && ram_count == (AddrW + 1)'(Depth)));
  ilm_io_tx_out_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read_q |-> out_push_ready);
  ilm_io_tx_admit_credit :
  assert property (@(posedge clk) disable iff (!rst_n) admit_valid |-> credit_free >= CreditW'(Beats));
  // beats held never exceed the credits taken out
  ilm_io_tx_credit_invariant :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_free <= CreditW'(Depth) && 32'(held_beats) <= Depth - 32'(credit_free));
  ilm_io_tx_downlink_only :
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid |-> tx_beat.tag.dir == ILM_DIR_DL);
`endif

endmodule
