`include "ilm_typedef.svh"

module ilm_wstore_syn
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgImpl
) (
    clk,
    rst_n,
    active_bank,
    write_valid,
    write_ready,
    write,
    retire,
    retire_seq,
    req_valid,
    req_ready,
    req,
    rsp_valid,
    rsp
);

  `ILM_TYPEDEF_ALL(Cfg)

  input logic clk;
  input logic rst_n;
  input logic active_bank;
  input logic write_valid;
  output logic write_ready;
  input ilm_ws_write_t write;
  output logic retire;
  output logic [SeqW-1:0] retire_seq;
  input logic [WsReaders-1:0] req_valid;
  output logic [WsReaders-1:0] req_ready;
  input ilm_ws_req_t [WsReaders-1:0] req;
  output logic [WsReaders-1:0] rsp_valid;
  output ilm_ws_rsp_t [WsReaders-1:0] rsp;

  ilm_wstore #(
      .Cfg     (Cfg),
      .WsWriteT(ilm_ws_write_t),
      .WsRspT  (ilm_ws_rsp_t)
  ) u_wstore (
      .clk        (clk),
      .rst_n      (rst_n),
      .active_bank(active_bank),
      .write_valid(write_valid),
      .write_ready(write_ready),
      .write      (write),
      .retire     (retire),
      .retire_seq (retire_seq),
      .req_valid  (req_valid),
      .req_ready  (req_ready),
      .req        (req),
      .rsp_valid  (rsp_valid),
      .rsp        (rsp)
  );

endmodule
