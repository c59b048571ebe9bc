module ilm_qr_sat
  import ilm_pkg::*;
#(
    parameter int unsigned Banks = 8
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic start_buffer,

    input logic [Banks-1:0][1:0] clipped,
    input logic                  clip_buffer,
    input logic [      1:0]      r_saturations,
    input logic                  r_buffer,
    input logic                  c_saturation,
    input logic                  c_buffer,
    input logic                  rsp_clip,
    input logic                  rsp_buffer,

    output logic [     1:0] saturated,
    output logic [IncW-1:0] sat_inc
);

  logic [1:0] saturation_seen;
  logic [Banks-1:0][1:0] clipped_q;
  logic [1:0] r_saturations_q;
  logic c_saturation_q;
  logic rsp_clip_q;
  logic [IncW-1:0] sat_total;

  always_comb begin
    saturation_seen = '0;
    if (clipped != '0) saturation_seen[clip_buffer] = 1'b1;
    if (r_saturations != '0) saturation_seen[r_buffer] = 1'b1;
    if (c_saturation) saturation_seen[c_buffer] = 1'b1;
    if (rsp_clip) saturation_seen[rsp_buffer] = 1'b1;
  end

  // the count is summed a cycle after the clip flags, which sit at the end of the write path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clipped_q <= '0;
      r_saturations_q <= '0;
      c_saturation_q <= 1'b0;
      rsp_clip_q <= 1'b0;
    end else begin
      clipped_q <= clipped;
      r_saturations_q <= r_saturations;
      c_saturation_q <= c_saturation;
      rsp_clip_q <= rsp_clip;
    end
  end

  always_comb begin
    int unsigned total;
    total = int'(r_saturations_q) + int'(c_saturation_q) + int'(rsp_clip_q);
    for (int bank = 0; bank < Banks; bank++) begin
      total += int'(clipped_q[bank][0]) + int'(clipped_q[bank][1]);
    end
    sat_total = IncW'(total);
  end

  // registered so the count leaves the unit from a flop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_inc <= '0;
    end else begin
      sat_inc <= sat_total;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saturated <= '0;
    end else begin
      for (int buffer = 0; buffer < 2; buffer++) begin
        if (start && start_buffer == 1'(buffer)) saturated[buffer] <= 1'b0;
        else if (saturation_seen[buffer]) saturated[buffer] <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  ilm_qr_sat_flags :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(sat_total) <= 2 * Banks + 4);
`endif

endmodule
