`include "ilm_typedef.svh"

package ilm_ws_merge_miter_pkg;
  `ILM_TYPEDEF_ALL(ilm_pkg::IlmCfgImpl)
endpackage

module ilm_ws_merge_miter
  import ilm_pkg::*;
  import ilm_ws_merge_miter_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     slot_start,
    input logic          [     1:0] in_valid,
    input ilm_ws_write_t [     1:0] in_data,
    input logic                     out_ready,
    input logic          [SeqW-1:0] split_next,
    input logic                     low_next
);

  logic [1:0] gold_ready;
  logic [1:0] gate_ready;
  logic gold_valid;
  logic gate_valid;
  ilm_ws_write_t gold_data;
  ilm_ws_write_t gate_data;

  ilm_ws_merge_gold #(
      .Inputs  (2),
      .WsWriteT(ilm_ws_write_t)
  ) u_gold (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot_start(slot_start),
      .in_valid  (in_valid),
      .in_ready  (gold_ready),
      .in_data   (in_data),
      .out_valid (gold_valid),
      .out_ready (out_ready),
      .out_data  (gold_data)
  );

  ilm_ws_merge_gate #(
      .Inputs  (2),
      .WsWriteT(ilm_ws_write_t)
  ) u_gate (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot_start(slot_start),
      .in_valid  (in_valid),
      .in_ready  (gate_ready),
      .in_data   (in_data),
      .out_valid (gate_valid),
      .out_ready (out_ready),
      .out_data  (gate_data)
  );

  logic init = 1'b1;
  always_ff @(posedge clk) init <= 1'b0;

  // one input holds the slot's lower sequence numbers, the other the rest
  logic [SeqW-1:0] split;
  logic low;

  always_ff @(posedge clk) begin
    if (!rst_n || slot_start) begin
      split <= split_next;
      low   <= low_next;
    end
  end

  // open jobs and words inside the merge
  logic [1:0] take;
  logic [1:0] open_job;
  logic [1:0][SeqW-1:0] open_seq;
  logic [2:0] held;

  assign take = in_valid & gold_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_job <= '0;
      open_seq <= '0;
      held     <= '0;
    end else begin
      held <= held + 3'(take != '0) - 3'(gold_valid && out_ready);
      for (int i = 0; i < 2; i++) begin
        if (take[i]) begin
          open_job[i] <= !in_data[i].last;
          open_seq[i] <= in_data[i].seq;
        end
      end
    end
  end

  // sources
  always_comb begin
    if (init) assume (!rst_n);
    if (rst_n && !init) begin
      if (in_valid[low]) assume (in_data[low].seq < split);
      if (in_valid[!low]) assume (in_data[!low].seq >= split);
      for (int i = 0; i < 2; i++) begin
        if (in_valid[i] && open_job[i]) assume (in_data[i].seq == open_seq[i]);
      end
      if (slot_start) assume (in_valid == '0 && open_job == '0 && held == '0);
    end
  end

  // same transfers on every port
  always_comb begin
    if (rst_n && !init) begin
      assert (gold_valid == gate_valid);
      if (gold_valid) assert (gold_data == gate_data);
      assert ((in_valid & gold_ready) == (in_valid & gate_ready));
    end
  end

  // reachable traffic
  logic [1:0] used;
  logic second_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used        <= '0;
      second_slot <= 1'b0;
    end else if (slot_start) begin
      used        <= '0;
      second_slot <= 1'b1;
    end else begin
      used <= used | take;
    end
  end

  always_comb begin
    if (rst_n && !init) begin
      cover (second_slot && used == 2'b11 && gold_valid && out_ready && gold_data.last);
      for (int i = 0; i < 2; i++) begin
        cover (open_job[i] && !in_valid[i] && in_valid[!i]);
      end
    end
  end

endmodule
