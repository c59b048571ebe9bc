module ilm_order_gram
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter int unsigned Lanes = 16,
    parameter int unsigned PoolAW = 32,
    parameter int unsigned PoolBW = 26,
    localparam int unsigned Layers = Cfg.layers,
    localparam int unsigned PoolPW = PoolAW + PoolBW + 1,
    localparam int unsigned Ports = Cfg.ports,
    localparam int unsigned Entries = Layers * (Layers + 1) / 2,
    localparam int unsigned GramW = 2 * QrW + 1 + $clog2(Ports)
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic                            in_valid,
    output logic                            in_ready,
    input  logic                            in_first,
    input  logic                            in_last,
    input  logic [LayerCntW-1:0]            in_layers,
    input  logic [MaxLayers-1:0][2*QrW-1:0] in_row,

    output logic                         pool_req_valid,
    input  logic                         pool_req_ready,
    output logic [Lanes-1:0][PoolAW-1:0] pool_a_re,
    output logic [Lanes-1:0][PoolAW-1:0] pool_a_im,
    output logic [Lanes-1:0][PoolBW-1:0] pool_b_re,
    output logic [Lanes-1:0][PoolBW-1:0] pool_b_im,
    input  logic [Lanes-1:0][PoolPW-1:0] pool_rsp_re,
    input  logic [Lanes-1:0][PoolPW-1:0] pool_rsp_im,

    output logic                            out_valid,
    input  logic                            out_ready,
    output logic [Entries-1:0][2*GramW-1:0] out_gram
);

  localparam int unsigned Phases = (Entries + Lanes - 1) / Lanes;
  localparam int unsigned PhaseW = (Phases > 1) ? $clog2(Phases) : 1;
  localparam int unsigned ProdW = 2 * QrW;
  localparam int unsigned SumW = ProdW + 1;

  typedef logic signed [QrW-1:0] qword_t;

  // upper-triangle entry e is (row, col) with row <= col, row-major

  function automatic int entry_row(int entry);
    int remaining;
    remaining = entry;
    for (int row = 0; row < Layers; row++) begin
      if (remaining < Layers - row) begin
        return row;
      end
      remaining -= Layers - row;
    end
    return 0;
  endfunction

  function automatic int entry_col(int entry);
    int remaining;
    remaining = entry;
    for (int row = 0; row < Layers; row++) begin
      if (remaining < Layers - row) begin
        return row + remaining;
      end
      remaining -= Layers - row;
    end
    return 0;
  endfunction

  // row registers

  // A row waits in the next register while the one before it takes its grants, so the input
  // ready does not depend on the pool grant of the same cycle.
  qword_t              next_re    [Layers];
  qword_t              next_im    [Layers];
  logic                next_first;
  logic                next_last;
  logic                next_full;
  logic                move;
  qword_t              kappa_re   [Layers];
  qword_t              kappa_im   [Layers];
  logic                busy;
  logic   [PhaseW-1:0] phase;
  logic                row_first;
  logic                row_last;
  logic                done;
  logic                closing;
  logic                take;
  logic                last_phase;
  logic                grant;

  assign last_phase = phase == PhaseW'(Phases - 1);
  assign pool_req_valid = busy;
  assign grant = busy && pool_req_ready;

  // a job's first row waits until the previous job's sums have been handed on
  assign in_ready = !next_full && !(in_first && (done || closing || (busy && row_last)));
  assign take = in_valid && in_ready;
  assign move = next_full && (!busy || (last_phase && grant));

  always_ff @(posedge clk) begin
    if (take) begin
      for (int col = 0; col < Layers; col++) begin
        if (LayerCntW'(col) < in_layers) begin
          next_re[col] <= in_row[col][QrW-1:0];
          next_im[col] <= in_row[col][2*QrW-1:QrW];
        end else begin
          next_re[col] <= '0;
          next_im[col] <= '0;
        end
      end
      next_first <= in_first;
      next_last  <= in_last;
    end
    if (move) begin
      kappa_re  <= next_re;
      kappa_im  <= next_im;
      row_first <= next_first;
      row_last  <= next_last;
    end
  end

  // conj(kappa_row) * kappa_col, one phase of the entries per grant

  logic [       3:0] tag_valid;
  logic [       3:0] tag_first;
  logic [       3:0] tag_last;
  logic [PhaseW-1:0] tag_phase [4];

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      pool_a_re[lane] = '0;
      pool_a_im[lane] = '0;
      pool_b_re[lane] = '0;
      pool_b_im[lane] = '0;
      for (int step = 0; step < Phases; step++) begin
        if (phase == PhaseW'(step) && step * Lanes + lane < Entries) begin
          pool_a_re[lane] = PoolAW'(kappa_re[entry_col(step*Lanes+lane)]);
          pool_a_im[lane] = PoolAW'(kappa_im[entry_col(step*Lanes+lane)]);
          pool_b_re[lane] = PoolBW'(kappa_re[entry_row(step*Lanes+lane)]);
          pool_b_im[lane] = PoolBW'(kappa_im[entry_row(step*Lanes+lane)]);
        end
      end
    end
  end

  logic signed [SumW-1:0] sum_re[Lanes];
  logic signed [SumW-1:0] sum_im[Lanes];

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      sum_re[lane] = SumW'($signed(pool_rsp_re[lane]));
      sum_im[lane] = SumW'($signed(pool_rsp_im[lane]));
    end
  end

  // accumulators

  logic signed [GramW-1:0] gram_re[Entries];
  logic signed [GramW-1:0] gram_im[Entries];

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < Entries; entry++) begin
      if (tag_valid[3] && tag_phase[3] == PhaseW'(entry / Lanes)) begin
        gram_re[entry] <= (tag_first[3] ? '0 : gram_re[entry]) + GramW'(sum_re[entry%Lanes]);
        gram_im[entry] <= (tag_first[3] ? '0 : gram_im[entry]) + GramW'(sum_im[entry%Lanes]);
      end
    end
  end

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      out_gram[entry] = {gram_im[entry], gram_re[entry]};
    end
  end

  // control

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_full <= 1'b0;
      busy <= 1'b0;
      phase <= '0;
      done <= 1'b0;
      closing <= 1'b0;
      tag_valid <= '0;
    end else begin
      tag_valid <= {tag_valid[2:0], grant};
      if (take) begin
        next_full <= 1'b1;
      end else if (move) begin
        next_full <= 1'b0;
      end
      if (move) begin
        busy  <= 1'b1;
        phase <= '0;
      end else if (grant) begin
        if (last_phase) begin
          busy <= 1'b0;
        end else begin
          phase <= phase + 1'b1;
        end
      end
      if (grant && last_phase && row_last) begin
        closing <= 1'b1;
      end
      if (tag_valid[3] && tag_last[3]) begin
        closing <= 1'b0;
        done <= 1'b1;
      end else if (out_valid && out_ready) begin
        done <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    tag_first[0] <= row_first;
    tag_last[0]  <= row_last && last_phase;
    tag_phase[0] <= phase;
    for (int stage = 1; stage < 4; stage++) begin
      tag_first[stage] <= tag_first[stage-1];
      tag_last[stage]  <= tag_last[stage-1];
      tag_phase[stage] <= tag_phase[stage-1];
    end
  end

  assign out_valid = done;

`ifndef SYNTHESIS
  ilm_order_gram_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_gram
  ));
  ilm_order_gram_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n) tag_valid[3] |-> !done);
  ilm_order_gram_next_order :
  assert property (@(posedge clk) disable iff (!rst_n) !(take && move));
  ilm_order_gram_first_alone :
  assert property (@(posedge clk) disable iff (!rst_n) take && in_first |-> !done && !closing);
`endif

endmodule
