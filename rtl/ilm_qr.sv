module ilm_qr
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter type CeBeatT,
    parameter type QrWordT,
    parameter type RsqrtReqT = ilm_rsqrt_req_t,
    parameter type RsqrtRspT = ilm_rsqrt_rsp_t
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic   ce_valid,
    output logic   ce_ready,
    input  CeBeatT ce_beat,

    output logic     rsqrt_req_valid,
    input  logic     rsqrt_req_ready,
    output RsqrtReqT rsqrt_req,
    input  logic     rsqrt_rsp_valid,
    input  RsqrtRspT rsqrt_rsp,

    output logic   result_valid,
    input  logic   result_ready,
    output QrWordT result,

    output logic [IncW-1:0] sat_inc
);

  localparam int unsigned Ports = Cfg.ports;
  localparam int unsigned Layers = Cfg.layers;
  localparam int unsigned Rows = Ports + Layers;
  localparam int unsigned RowW = $clog2(Rows);
  localparam int unsigned ColumnW = (Layers > 1) ? $clog2(Layers) : 1;
  localparam int unsigned LayerCntW = layer_cnt_w(Cfg);
  localparam int unsigned Banks = Cfg.qr_lane_macs;
  // one write port serves both an estimate beat and a slot of the row banks
  localparam int unsigned WriteW = max2(ports_per_beat(Cfg), Banks);
  // a column norm is exact in 2 QrW - 1 + log2(rows) bits
  localparam int unsigned NormW = max2(53, 2 * QrW - 1 + $clog2(Rows));
  localparam int unsigned JobW = $bits(ce_beat.job);

  if (Rows % Banks != 0) begin : g_banks_check
    $error("ilm_qr: qr_lane_macs must divide the ports and layers of the extended matrix");
  end

  typedef enum logic [2:0] {
    BUF_FREE,
    BUF_LOAD,
    BUF_READY,
    BUF_CORE,
    BUF_DONE
  } buffer_state_e;

  typedef logic [Rows-1:0][Layers-1:0][2*QrW-1:0] matrix_t;

  buffer_state_e [1:0] state;
  logic load_buffer;
  logic core_buffer;
  matrix_t [1:0] entries;

  // load path

  logic load_start;
  logic load_write_valid;
  logic [ColumnW-1:0] load_write_column;
  logic [RowW-1:0] load_write_row;
  logic [WriteW-1:0] load_write_mask;
  logic [WriteW-1:0][2*QrW-1:0] load_write_data;
  logic load_done;
  logic [JobW-1:0] load_job;
  logic [LayerCntW-1:0] load_layers;
  logic signed [ExpW-1:0] load_exponent;
  logic [QrW-1:0] load_sigma;
  logic [ColumnW-1:0] load_pivot;
  logic [NormW-1:0] load_norm;

  ilm_qr_load #(
      .Cfg    (Cfg),
      .CeBeatT(CeBeatT),
      .JobW   (JobW),
      .WriteW (WriteW),
      .NormW  (NormW)
  ) u_load (
      .clk          (clk),
      .rst_n        (rst_n),
      .ce_valid     (ce_valid),
      .ce_ready     (ce_ready),
      .ce_beat      (ce_beat),
      .buffer_free  (state[load_buffer] == BUF_FREE),
      .start        (load_start),
      .entries      (entries[load_buffer]),
      .write_valid  (load_write_valid),
      .write_column (load_write_column),
      .write_row    (load_write_row),
      .write_mask   (load_write_mask),
      .write_data   (load_write_data),
      .done         (load_done),
      .done_job     (load_job),
      .done_layers  (load_layers),
      .done_exponent(load_exponent),
      .done_sigma   (load_sigma),
      .done_pivot   (load_pivot),
      .done_norm    (load_norm)
  );

  // per-buffer job data from the load path

  logic [1:0][JobW-1:0] job;
  logic [1:0][LayerCntW-1:0] layers;
  logic [1:0][ExpW-1:0] exponent;
  logic [1:0][QrW-1:0] sigma;
  logic [1:0][ColumnW-1:0] first_pivot;
  logic [1:0][NormW-1:0] first_norm;

  always_ff @(posedge clk) begin
    if (load_done) begin
      job[load_buffer] <= load_job;
      layers[load_buffer] <= load_layers;
      exponent[load_buffer] <= load_exponent;
      sigma[load_buffer] <= load_sigma;
      first_pivot[load_buffer] <= load_pivot;
      first_norm[load_buffer] <= load_norm;
    end
  end

  // core

  logic core_start_ready;
  logic core_start;
  logic core_write_valid;
  logic core_write_buffer;
  logic [ColumnW-1:0] core_write_column;
  logic [RowW-1:0] core_write_row;
  logic [WriteW-1:0] core_write_mask;
  logic [WriteW-1:0][2*QrW-1:0] core_write_data;
  logic [1:0] core_done;
  logic [1:0][Layers-1:0][ColumnW-1:0] perm;
  logic [1:0][Layers-1:0][QrW-1:0] inv_mant;
  logic [1:0][Layers-1:0][ExpW-1:0] inv_exp;
  logic [1:0][Layers-1:0][Layers-1:0][2*QrW-1:0] r_entries;
  logic [1:0] saturated;

  assign core_start = (state[core_buffer] == BUF_READY) && core_start_ready;

  ilm_qr_core #(
      .Cfg      (Cfg),
      .RsqrtReqT(RsqrtReqT),
      .RsqrtRspT(RsqrtRspT),
      .WriteW   (WriteW),
      .NormW    (NormW)
  ) u_core (
      .clk            (clk),
      .rst_n          (rst_n),
      .start_valid    (state[core_buffer] == BUF_READY),
      .start_ready    (core_start_ready),
      .start_buffer   (core_buffer),
      .start_layers   (layers[core_buffer]),
      .start_pivot    (first_pivot[core_buffer]),
      .start_norm     (first_norm[core_buffer]),
      .entries        (entries),
      .write_valid    (core_write_valid),
      .write_buffer   (core_write_buffer),
      .write_column   (core_write_column),
      .write_row      (core_write_row),
      .write_mask     (core_write_mask),
      .write_data     (core_write_data),
      .rsqrt_req_valid(rsqrt_req_valid),
      .rsqrt_req_ready(rsqrt_req_ready),
      .rsqrt_req      (rsqrt_req),
      .rsqrt_rsp_valid(rsqrt_rsp_valid),
      .rsqrt_rsp      (rsqrt_rsp),
      .done           (core_done),
      .perm           (perm),
      .inv_mant       (inv_mant),
      .inv_exp        (inv_exp),
      .r_entries      (r_entries),
      .saturated      (saturated),
      .sat_inc        (sat_inc)
  );

  // result

  logic [1:0] out_ready;
  logic [1:0] out_release;

  assign out_ready = {state[1] == BUF_DONE, state[0] == BUF_DONE};

  ilm_qr_out #(
      .Cfg    (Cfg),
      .QrWordT(QrWordT),
      .JobW   (JobW)
  ) u_out (
      .clk           (clk),
      .rst_n         (rst_n),
      .ready         (out_ready),
      .release_buffer(out_release),
      .job           (job),
      .layers        (layers),
      .exponent      (exponent),
      .sigma         (sigma),
      .perm          (perm),
      .inv_mant      (inv_mant),
      .inv_exp       (inv_exp),
      .r_entries     (r_entries),
      .saturated     (saturated),
      .entries       (entries),
      .result_valid  (result_valid),
      .result_ready  (result_ready),
      .result        (result)
  );

  // matrix buffers, written by whichever stage owns them

  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_buffer
    logic from_load;
    logic from_core;

    assign from_load = (state[buffer] == BUF_LOAD) && (load_buffer == 1'(buffer));
    assign from_core = (state[buffer] == BUF_CORE) && (core_write_buffer == 1'(buffer));

    ilm_qr_matrix #(
        .Rows   (Rows),
        .Columns(Layers),
        .WriteW (WriteW)
    ) u_matrix (
        .clk         (clk),
        .write_valid (from_load ? load_write_valid : (from_core && core_write_valid)),
        .write_column(from_load ? load_write_column : core_write_column),
        .write_row   (from_load ? load_write_row : core_write_row),
        .write_mask  (from_load ? load_write_mask : core_write_mask),
        .write_data  (from_load ? load_write_data : core_write_data),
        .entries     (entries[buffer])
    );
  end

  // buffer ownership: load, core and result take the buffers in turn

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= {BUF_FREE, BUF_FREE};
      load_buffer <= 1'b0;
      core_buffer <= 1'b0;
    end else begin
      if (load_start) state[load_buffer] <= BUF_LOAD;
      if (load_done) begin
        state[load_buffer] <= BUF_READY;
        load_buffer <= !load_buffer;
      end
      if (core_start) begin
        state[core_buffer] <= BUF_CORE;
        core_buffer <= !core_buffer;
      end
      for (int buffer = 0; buffer < 2; buffer++) begin
        if (core_done[buffer]) state[buffer] <= BUF_DONE;
        if (out_release[buffer]) state[buffer] <= BUF_FREE;
      end
    end
  end

`ifndef SYNTHESIS
  ilm_qr_load_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_write_valid |-> state[load_buffer] == BUF_LOAD);
  ilm_qr_core_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_write_valid |-> state[core_write_buffer] == BUF_CORE);
  ilm_qr_done_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      (core_done[0] |-> state[0] == BUF_CORE) and (core_done[1] |-> state[1] == BUF_CORE));
  ilm_qr_release_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_release[0] |-> state[0] == BUF_DONE) and (out_release[1] |-> state[1] == BUF_DONE));
  ilm_qr_result_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid && !result_ready |=> result_valid && $stable(
      result
  ));

  // jobs of this lane, oldest first
  localparam int unsigned OrderDepth = 4;
  localparam int unsigned OrderCountW = $clog2(OrderDepth + 1);

  logic                   job_taken;
  logic                   job_returned;
  logic [       JobW-1:0] taken_job    [OrderDepth];
  logic [OrderCountW-1:0] taken_count;

  assign job_taken = ce_valid && ce_ready && ce_beat.header;
  assign job_returned = result_valid && result_ready && result.kind == ILM_QRW_HEADER;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_count <= '0;
    end else begin
      taken_count <= taken_count + OrderCountW'(job_taken) - OrderCountW'(job_returned);
    end
  end

  always_ff @(posedge clk) begin
    int unsigned tail;
    tail = 32'(taken_count);
    if (job_returned) begin
      for (int entry = 0; entry < OrderDepth - 1; entry++) begin
        taken_job[entry] <= taken_job[entry+1];
      end
      tail = tail - 1;
    end
    if (job_taken && tail < OrderDepth) begin
      taken_job[tail] <= JobW'(ce_beat.job);
    end
  end

  ilm_qr_lane_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_returned |-> taken_count != '0 && JobW'(result.header.job) == taken_job[0]);
  ilm_qr_lane_order_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_taken && !job_returned |-> 32'(taken_count) < OrderDepth);
`endif

endmodule
