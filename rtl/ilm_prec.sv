module ilm_prec
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter type QrWordT,
    parameter type WsWriteT,
    parameter type PrecJobT,
    parameter type DlRecT,
    localparam int unsigned SatIncW = prec_inc_w(Cfg)
) (
    input logic clk,
    input logic rst_n,

    input  logic   qr_valid,
    output logic   qr_ready,
    input  QrWordT qr_word,

    input logic [PowerLimitW-1:0] power_limit,

    output logic    ws_write_valid,
    input  logic    ws_write_ready,
    output WsWriteT ws_write,

    output logic [SatIncW-1:0] sat_inc
);

  localparam int unsigned Ports = Cfg.ports;
  localparam int unsigned Layers = Cfg.layers;
  localparam int unsigned ColW = (Layers > 1) ? $clog2(Layers) : 1;
  localparam int unsigned Lanes = Cfg.prec_macs;
  localparam int unsigned Entries = ws_entries(Cfg);
  localparam int unsigned Blocks = Ports / Entries;
  localparam int unsigned PortW = $clog2(Ports);
  localparam int unsigned BlockW = (Blocks > 1) ? $clog2(Blocks) : 1;
  localparam int unsigned EntryW = 64;
  // A lone group of solver lanes runs two jobs at once, and the scaling section holds a third.
  localparam int unsigned Ways = (Ports / Lanes > 1) ? 1 : 2;
  localparam int unsigned Slots = Ways + 1;
  localparam int unsigned SlotW = (Slots > 1) ? $clog2(Slots) : 1;

  if (Ports % Lanes != 0 || Ports % Entries != 0) begin : g_size_check
    $error("ilm_prec: prec_macs and the store word entries must divide the port count");
  end

  logic                              row_write;
  logic    [  SlotW-1:0]             row_bank;
  logic    [  PortW-1:0]             row_port;
  logic    [ Layers-1:0][EntryW-1:0] row_data;
  logic                              lane_write;
  logic    [  SlotW-1:0]             lane_bank;
  logic    [  Lanes-1:0][ PortW-1:0] lane_port;
  logic    [   ColW-1:0]             lane_column;
  logic    [  Lanes-1:0][EntryW-1:0] lane_data;
  logic    [  SlotW-1:0]             solve_bank;
  logic    [  Lanes-1:0][ PortW-1:0] solve_port;
  logic    [   ColW-1:0]             solve_x_column;
  logic    [   ColW-1:0]             solve_kappa_column;
  logic    [  Lanes-1:0][EntryW-1:0] solve_x;
  logic    [  Lanes-1:0][EntryW-1:0] solve_kappa;
  logic    [  SlotW-1:0]             scale_bank;
  logic    [   ColW-1:0]             scale_column;
  logic    [ BlockW-1:0]             scale_block;
  logic    [Entries-1:0][EntryW-1:0] scale_data;

  logic                              solved_valid;
  logic                              solved_ready;
  PrecJobT                           solved_job;
  logic    [  SlotW-1:0]             solved_slot;
  logic    [SatIncW-1:0]             solve_sat_inc;
  logic    [SatIncW-1:0]             scale_sat_inc;

  ilm_prec_solve #(
      .Cfg     (Cfg),
      .QrWordT (QrWordT),
      .PrecJobT(PrecJobT),
      .Ways    (Ways),
      .Slots   (Slots),
      .SatIncW (SatIncW)
  ) u_solve (
      .clk              (clk),
      .rst_n            (rst_n),
      .qr_valid         (qr_valid),
      .qr_ready         (qr_ready),
      .qr_word          (qr_word),
      .row_write        (row_write),
      .row_bank         (row_bank),
      .row_port         (row_port),
      .row_data         (row_data),
      .lane_write       (lane_write),
      .lane_bank        (lane_bank),
      .lane_port        (lane_port),
      .lane_column      (lane_column),
      .lane_data        (lane_data),
      .read_bank        (solve_bank),
      .read_port        (solve_port),
      .read_x_column    (solve_x_column),
      .read_kappa_column(solve_kappa_column),
      .read_x           (solve_x),
      .read_kappa       (solve_kappa),
      .done_valid       (solved_valid),
      .done_ready       (solved_ready),
      .done_job         (solved_job),
      .done_slot        (solved_slot),
      .sat_inc          (solve_sat_inc)
  );

  ilm_prec_bank #(
      .Cfg  (Cfg),
      .Slots(Slots)
  ) u_bank (
      .clk               (clk),
      .row_write         (row_write),
      .row_bank          (row_bank),
      .row_port          (row_port),
      .row_data          (row_data),
      .lane_write        (lane_write),
      .lane_bank         (lane_bank),
      .lane_port         (lane_port),
      .lane_column       (lane_column),
      .lane_data         (lane_data),
      .solve_bank        (solve_bank),
      .solve_port        (solve_port),
      .solve_x_column    (solve_x_column),
      .solve_kappa_column(solve_kappa_column),
      .solve_x           (solve_x),
      .solve_kappa       (solve_kappa),
      .scale_bank        (scale_bank),
      .scale_column      (scale_column),
      .scale_block       (scale_block),
      .scale_data        (scale_data)
  );

  logic           rsqrt_req_valid;
  logic           rsqrt_req_ready;
  ilm_rsqrt_req_t rsqrt_req;
  logic           rsqrt_rsp_valid;
  ilm_rsqrt_rsp_t rsqrt_rsp;

  ilm_prec_scale #(
      .Cfg     (Cfg),
      .WsWriteT(WsWriteT),
      .PrecJobT(PrecJobT),
      .DlRecT  (DlRecT),
      .Slots   (Slots),
      .SatIncW (SatIncW)
  ) u_scale (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_valid      (solved_valid),
      .job_ready      (solved_ready),
      .job_in         (solved_job),
      .job_slot       (solved_slot),
      .power_limit    (power_limit),
      .read_bank      (scale_bank),
      .read_column    (scale_column),
      .read_block     (scale_block),
      .read_data      (scale_data),
      .rsqrt_req_valid(rsqrt_req_valid),
      .rsqrt_req_ready(rsqrt_req_ready),
      .rsqrt_req      (rsqrt_req),
      .rsqrt_rsp_valid(rsqrt_rsp_valid),
      .rsqrt_rsp      (rsqrt_rsp),
      .ws_write_valid (ws_write_valid),
      .ws_write_ready (ws_write_ready),
      .ws_write       (ws_write),
      .sat_inc        (scale_sat_inc)
  );

  // own instance: one request per scaled job, kept off the QR lanes' arbiter
  ilm_rsqrt #(
      .Requesters(1)
  ) u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(rsqrt_req_valid),
      .req_ready(rsqrt_req_ready),
      .req      (rsqrt_req),
      .rsp_valid(rsqrt_rsp_valid),
      .rsp      (rsqrt_rsp)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_inc <= '0;
    end else begin
      sat_inc <= solve_sat_inc + scale_sat_inc;
    end
  end

`ifndef SYNTHESIS
  // the solver never writes the buffer that the scaling section reads
  ilm_prec_row_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      !solved_ready && row_write |-> row_bank != scale_bank);
  ilm_prec_lane_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      !solved_ready && lane_write |-> lane_bank != scale_bank);
  ilm_prec_write_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ws_write_valid && !ws_write_ready |=> ws_write_valid && $stable(
      ws_write
  ));
`endif

endmodule
