module ilm_qr_out
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter type QrWordT,
    parameter int unsigned JobW = 1,
    localparam int unsigned Ports = Cfg.ports,
    localparam int unsigned Layers = Cfg.layers,
    localparam int unsigned Rows = Ports + Layers,
    localparam int unsigned ColumnW = (Layers > 1) ? $clog2(Layers) : 1,
    localparam int unsigned LayerCntW = layer_cnt_w(Cfg)
) (
    input logic clk,
    input logic rst_n,

    input  logic [1:0] ready,
    output logic [1:0] release_buffer,

    input logic [1:0][     JobW-1:0]                         job,
    input logic [1:0][LayerCntW-1:0]                         layers,
    input logic [1:0][     ExpW-1:0]                         exponent,
    input logic [1:0][      QrW-1:0]                         sigma,
    input logic [1:0][   Layers-1:0][ColumnW-1:0]            perm,
    input logic [1:0][   Layers-1:0][    QrW-1:0]            inv_mant,
    input logic [1:0][   Layers-1:0][   ExpW-1:0]            inv_exp,
    input logic [1:0][   Layers-1:0][ Layers-1:0][2*QrW-1:0] r_entries,
    input logic [1:0]                                        saturated,
    input logic [1:0][     Rows-1:0][ Layers-1:0][2*QrW-1:0] entries,

    output logic   result_valid,
    input  logic   result_ready,
    output QrWordT result
);

  localparam int unsigned IndexW = $clog2(Rows + 2);
  localparam int unsigned LayerW = layer_w(Cfg);
  localparam int unsigned RowFieldW = qr_row_w(Cfg);

  logic buffer;
  logic [IndexW-1:0] index;
  logic [LayerCntW-1:0] count;
  logic push;
  logic push_ready;
  logic last_word;
  QrWordT word;

  assign count = layers[buffer];
  assign last_word = (index == IndexW'(int'(count) + Ports));
  assign push = ready[buffer] && push_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer <= 1'b0;
      index  <= '0;
    end else if (push) begin
      if (last_word) begin
        index  <= '0;
        buffer <= !buffer;
      end else begin
        index <= index + 1'b1;
      end
    end
  end

  always_comb begin
    release_buffer = '0;
    release_buffer[buffer] = push && last_word;
  end

  // word assembly, in sorted column order

  always_comb begin
    int unsigned row;
    row = 0;
    word = '0;
    word.last = last_word;
    if (index == '0) begin
      word.kind = ILM_QRW_HEADER;
      word.header.job = job[buffer];
      word.header.exponent = exponent[buffer];
      word.header.sigma = sigma[buffer];
      word.header.saturated = saturated[buffer];
      for (int position = 0; position < Layers; position++) begin
        if (position < int'(count)) begin
          word.header.perm[position] = LayerW'(perm[buffer][position]);
          word.header.inv_r_mant[position] = inv_mant[buffer][position];
          word.header.inv_r_exp[position] = inv_exp[buffer][position];
        end
      end
    end else if (int'(index) <= int'(count)) begin
      row = int'(index) - 1;
      word.kind = ILM_QRW_R;
      word.row = RowFieldW'(row);
      for (int position = 0; position < Layers; position++) begin
        if (position >= int'(row) && position < int'(count)) begin
          word.data[position] = r_entries[buffer][row][perm[buffer][position]];
        end
      end
    end else begin
      row = int'(index) - int'(count) - 1;
      word.kind = ILM_QRW_Q;
      word.row = RowFieldW'(row);
      for (int position = 0; position < Layers; position++) begin
        if (position < int'(count)) begin
          word.data[position] = entries[buffer][row][perm[buffer][position]];
        end
      end
    end
  end

  // the occupancy output is not needed here
  /* verilator lint_off PINCONNECTEMPTY */
  ilm_fifo #(
      .T    (QrWordT),
      .Depth(2)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push),
      .push_ready(push_ready),
      .push_data (word),
      .pop_valid (result_valid),
      .pop_ready (result_ready),
      .pop_data  (result),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

`ifndef SYNTHESIS
  ilm_qr_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && !result_ready |=> result_valid && $stable(
      result
  ));
`endif

endmodule
