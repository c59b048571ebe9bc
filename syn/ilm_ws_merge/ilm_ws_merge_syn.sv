`include "ilm_typedef.svh"

module ilm_ws_merge_syn
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgImpl,
    parameter int unsigned Inputs = 2
) (
    clk,
    rst_n,
    slot_start,
    in_valid,
    in_ready,
    in_data,
    out_valid,
    out_ready,
    out_data
);

  `ILM_TYPEDEF_ALL(Cfg)

  input logic clk;
  input logic rst_n;
  input logic slot_start;
  input logic [Inputs-1:0] in_valid;
  output logic [Inputs-1:0] in_ready;
  input ilm_ws_write_t [Inputs-1:0] in_data;
  output logic out_valid;
  input logic out_ready;
  output ilm_ws_write_t out_data;

  ilm_ws_merge #(
      .Inputs  (Inputs),
      .WsWriteT(ilm_ws_write_t)
  ) u_ws_merge (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot_start(slot_start),
      .in_valid  (in_valid),
      .in_ready  (in_ready),
      .in_data   (in_data),
      .out_valid (out_valid),
      .out_ready (out_ready),
      .out_data  (out_data)
  );

endmodule
