module ilm_order_inverse
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter int unsigned PoolAW = 32,
    parameter int unsigned PoolBW = 26,
    localparam int unsigned Layers = Cfg.layers,
    localparam int unsigned PoolPW = PoolAW + PoolBW + 1,
    localparam int unsigned RowW = $clog2(Layers),
    localparam int unsigned GainW = 25,
    localparam int unsigned RowExpW = 12
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic                                               start,
    output logic                                               idle,
    input  ilm_qr_header_t                                     header,
    input  logic           [Layers-1:0][Layers-1:0][2*QrW-1:0] r_matrix,
    output logic                                               r_release,

    output logic           rsqrt_req_valid,
    input  logic           rsqrt_req_ready,
    output ilm_rsqrt_req_t rsqrt_req,
    input  logic           rsqrt_rsp_valid,
    input  ilm_rsqrt_rsp_t rsqrt_rsp,

    output logic                          pool_req_valid,
    input  logic                          pool_req_ready,
    output logic [Layers-1:0][PoolAW-1:0] pool_a_re,
    output logic [Layers-1:0][PoolAW-1:0] pool_a_im,
    output logic [Layers-1:0][PoolBW-1:0] pool_b_re,
    output logic [Layers-1:0][PoolBW-1:0] pool_b_im,
    input  logic [Layers-1:0][PoolPW-1:0] pool_rsp_re,
    input  logic [Layers-1:0][PoolPW-1:0] pool_rsp_im,

    output logic                                                    out_valid,
    input  logic                                                    out_ready,
    output ilm_qr_header_t                                          out_header,
    output logic           [Layers-1:0][     Layers-1:0][2*QrW-1:0] out_tau,
    output logic           [Layers-1:0][    RowExpW-1:0]            out_tau_exp,
    output logic           [Layers-1:0][      GainW-1:0]            out_gain,
    output logic           [Layers-1:0][    RowExpW-1:0]            out_row_exp,
    output logic           [Layers-1:0]                             out_live,
    output logic           [Layers-1:0][WeightMantW-1:0]            out_weight_mant,
    output logic           [Layers-1:0][            5:0]            out_weight_shift,

    output logic [IncW-1:0] sat_inc
);

  localparam int unsigned TW = 32;
  localparam int unsigned ProdW = TW + QrW;
  localparam int unsigned TreeLevels = (Layers > 1) ? $clog2(Layers) : 1;
  localparam int unsigned AccW = ProdW + 1 + TreeLevels;
  localparam int unsigned AW = AccW - 19;
  localparam int unsigned ScaledW = AW + QrW;
  localparam int unsigned MaxShift = ScaledW + 1;
  localparam int unsigned RoundStage = 3 + TreeLevels;
  localparam int unsigned ShiftStage = RoundStage + 3;
  localparam int unsigned Lat = ShiftStage + 1;
  localparam int unsigned RndW = ScaledW + 2;

  typedef enum logic [2:0] {
    INV_IDLE,
    INV_BACKSUB,
    INV_DRAIN,
    INV_NORM,
    INV_SQUARE,
    INV_WEIGHTS,
    INV_DONE
  } inv_state_e;

  typedef logic signed [TW-1:0] tword_t;
  typedef logic signed [QrW-1:0] qword_t;

  inv_state_e state;


  function automatic logic singular_job(logic [LayerCntW-1:0] layers,
                                        logic [MaxLayers-1:0][ExpW-1:0] inv_r_exp);
    logic found;
    found = 1'b0;
    for (int row = 0; row < Layers; row++) begin
      if (LayerCntW'(row) < layers && $signed(inv_r_exp[row]) >= 24) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // job registers

  ilm_qr_header_t              hdr;
  logic           [Layers-1:0] row_valid;
  logic                        singular;

  tword_t                      t_re      [Layers] [Layers];
  tword_t                      t_im      [Layers] [Layers];
  logic           [  RowW-1:0] col_done  [Layers];

  always_comb begin
    for (int row = 0; row < Layers; row++) begin
      row_valid[row] = LayerCntW'(row) < hdr.job.layers;
    end
  end

  // back-substitution issue

  logic [RowW-1:0] issue_row;
  logic [RowW-1:0] issue_col;
  logic            issue_ok;
  logic            issue_last;
  logic            backsub_issue;
  logic [     4:0] inflight;
  logic            retire_step;

  assign issue_ok = issue_row == issue_col - 1'b1 || col_done[issue_row] >= issue_col - 1'b1;
  assign issue_last = issue_col == RowW'(Layers - 1) && issue_row == RowW'(Layers - 2);
  assign backsub_issue = state == INV_BACKSUB && issue_ok && pool_req_ready;

  // normalization issue

  logic   [RowW-1:0] norm_row;
  logic              norm_issue;
  logic              n1_valid;
  logic   [RowW-1:0] n1_row;
  logic   [     3:0] n1_shift;
  logic   [RowW-1:0] square_row;
  logic              square_issue;
  logic   [     3:0] norm_shift   [Layers];

  qword_t            tau_re       [Layers] [Layers];
  qword_t            tau_im       [Layers] [Layers];
  qword_t            tau_next_re  [Layers];
  qword_t            tau_next_im  [Layers];

  assign norm_issue   = state == INV_NORM;
  assign square_issue = state == INV_SQUARE && pool_req_ready;

  function automatic logic [3:0] row_headroom(logic [RowW-1:0] row, tword_t re[Layers][Layers],
                                              tword_t im[Layers][Layers]);
    logic [TW-2:0] bits;
    bits = '0;
    for (int col = 0; col < Layers; col++) begin
      bits |= re[row][col][TW-2:0] ^ {(TW - 1) {re[row][col][TW-1]}};
      bits |= im[row][col][TW-2:0] ^ {(TW - 1) {im[row][col][TW-1]}};
    end
    row_headroom = '0;
    for (int pos = 1; pos <= 12; pos++) begin
      if ((bits >> (TW - 1 - pos)) == '0) begin
        row_headroom = 4'(pos);
      end
    end
  endfunction

  function automatic logic signed [QrW-1:0] tau_round(tword_t value, logic [3:0] shift,
                                                      output logic sat);
    logic signed [TW+12:0] wide;
    logic signed [ TW+4:0] rounded;
    wide = (TW + 13)'(value) <<< shift;
    rounded = (TW + 5)'((wide + (TW + 13)'(128)) >>> 8);
    sat = !(&rounded[TW+4:QrW-1] || ~|rounded[TW+4:QrW-1]);
    if (sat) begin
      return {rounded[TW+4], {(QrW - 1) {!rounded[TW+4]}}};
    end
    return QrW'(rounded);
  endfunction

  // pool requests: a back-substitution step, or the squared norm of one row of tau

  logic            s0_valid;
  logic            s0_norm;
  logic [RowW-1:0] s0_row;
  logic [RowW-1:0] s0_col;

  assign pool_req_valid = (state == INV_BACKSUB && issue_ok) || state == INV_SQUARE;

  always_comb begin
    for (int lane = 0; lane < Layers; lane++) begin
      if (state == INV_SQUARE) begin
        pool_a_re[lane] = PoolAW'(tau_re[square_row][lane]);
        pool_a_im[lane] = -PoolAW'(tau_im[square_row][lane]);
        pool_b_re[lane] = PoolBW'(tau_re[square_row][lane]);
        pool_b_im[lane] = PoolBW'(tau_im[square_row][lane]);
      end else begin
        pool_a_re[lane] = PoolAW'(t_re[issue_row][lane]);
        pool_a_im[lane] = PoolAW'(t_im[issue_row][lane]);
        if (RowW'(lane) < issue_col) begin
          pool_b_re[lane] = PoolBW'($signed(r_matrix[lane][issue_col][QrW-1:0]));
          pool_b_im[lane] = PoolBW'($signed(r_matrix[lane][issue_col][2*QrW-1:QrW]));
        end else begin
          pool_b_re[lane] = '0;
          pool_b_im[lane] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    s0_row  <= square_issue ? square_row : issue_row;
    s0_col  <= issue_col;
    s0_norm <= square_issue;
  end

  // step tags follow the data through the fixed-latency pipe
  logic [Lat-1:0] pipe_valid;
  logic [Lat-1:0] pipe_norm;
  logic [RowW-1:0] pipe_row[Lat];
  logic [RowW-1:0] pipe_col[Lat];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid <= '0;
      s0_valid   <= 1'b0;
    end else begin
      s0_valid   <= backsub_issue || square_issue;
      pipe_valid <= {pipe_valid[Lat-2:0], s0_valid};
    end
  end

  always_ff @(posedge clk) begin
    pipe_norm   <= {pipe_norm[Lat-2:0], s0_norm};
    pipe_row[0] <= s0_row;
    pipe_col[0] <= s0_col;
    for (int stage = 1; stage < Lat; stage++) begin
      pipe_row[stage] <= pipe_row[stage-1];
      pipe_col[stage] <= pipe_col[stage-1];
    end
  end

  // lane sum of the pool products, stages 3 to 3 + TreeLevels

  logic signed [AccW-1:0] tree_re[TreeLevels+1][Layers];
  logic signed [AccW-1:0] tree_im[TreeLevels+1][Layers];

  always_comb begin
    for (int lane = 0; lane < Layers; lane++) begin
      tree_re[0][lane] = AccW'($signed(pool_rsp_re[lane]));
      tree_im[0][lane] = AccW'($signed(pool_rsp_im[lane]));
    end
  end

  always_ff @(posedge clk) begin
    for (int level = 1; level <= TreeLevels; level++) begin
      for (int node = 0; node < Layers; node++) begin
        if (2 * node + 1 < (Layers >> (level - 1))) begin
          tree_re[level][node] <= tree_re[level-1][2*node] + tree_re[level-1][2*node+1];
          tree_im[level][node] <= tree_im[level-1][2*node] + tree_im[level-1][2*node+1];
        end else if (2 * node < (Layers >> (level - 1))) begin
          tree_re[level][node] <= tree_re[level-1][2*node];
          tree_im[level][node] <= tree_im[level-1][2*node];
        end else begin
          tree_re[level][node] <= '0;
          tree_im[level][node] <= '0;
        end
      end
    end
  end

  // a = rnd(A, 19)

  logic signed [ AW-1:0] a_re;
  logic signed [ AW-1:0] a_im;
  logic        [QrW-1:0] u_sel_q;

  always_ff @(posedge clk) begin
    a_re <= AW'((tree_re[TreeLevels][0] + AccW'(1 << 18)) >>> 19);
    a_im <= AW'((tree_im[TreeLevels][0] + AccW'(1 << 18)) >>> 19);
    u_sel_q <= hdr.inv_r_mant[pipe_col[RoundStage-1]];
  end

  // scale by 1/r_jj

  logic [ScaledW-1:0] scaled_re;
  logic [ScaledW-1:0] scaled_im;

  ilm_order_mult #(
      .AW(AW),
      .BW(QrW),
      .BSigned(1'b0)
  ) u_scale_re (
      .clk(clk),
      .a  (a_re),
      .b  (u_sel_q),
      .p  (scaled_re)
  );

  ilm_order_mult #(
      .AW(AW),
      .BW(QrW),
      .BSigned(1'b0)
  ) u_scale_im (
      .clk(clk),
      .a  (a_im),
      .b  (u_sel_q),
      .p  (scaled_im)
  );

  // t = sat_32(rnd(-(a u), 23 - f))

  logic signed [RndW-1:0] neg_re;
  logic signed [RndW-1:0] neg_im;
  logic [6:0] step_shift;
  logic [6:0] shift_q;

  always_comb begin
    logic signed [ExpW:0] amount;
    amount = (ExpW + 1)'(23) - (ExpW + 1)'($signed(hdr.inv_r_exp[pipe_col[ShiftStage-1]]));
    if (amount < 0) begin
      step_shift = '0;
    end else if (amount > (ExpW + 1)'(MaxShift)) begin
      step_shift = 7'(MaxShift);
    end else begin
      step_shift = 7'(amount);
    end
  end

  always_ff @(posedge clk) begin
    logic signed [RndW-1:0] half;
    half = (step_shift == 0) ? '0 : RndW'(1) <<< (step_shift - 1'b1);
    neg_re  <= -RndW'($signed(scaled_re)) + half;
    neg_im  <= -RndW'($signed(scaled_im)) + half;
    shift_q <= step_shift;
  end

  function automatic tword_t sat_t(logic signed [RndW-1:0] value, output logic sat);
    sat = !(&value[RndW-1:TW-1] || ~|value[RndW-1:TW-1]);
    if (sat) begin
      return {value[RndW-1], {(TW - 1) {!value[RndW-1]}}};
    end
    return TW'(value);
  endfunction

  logic   step_done;
  tword_t step_re;
  tword_t step_im;
  logic   step_sat_re;
  logic   step_sat_im;

  assign step_done = pipe_valid[ShiftStage] && !pipe_norm[ShiftStage];

  always_comb begin
    step_re = sat_t(neg_re >>> shift_q, step_sat_re);
    step_im = sat_t(neg_im >>> shift_q, step_sat_im);
  end

  assign retire_step = step_done;


  // MSE, LLR weight and row gain

  logic                               weights_done;
  logic                               weight_clamp;
  logic [Layers-1:0]                  dead;
  logic [Layers-1:0][            3:0] norm_shift_bus;
  logic [Layers-1:0][      GainW-1:0] gain;
  logic [Layers-1:0][    RowExpW-1:0] row_exp;
  logic [Layers-1:0][WeightMantW-1:0] weight_mant;
  logic [Layers-1:0][            5:0] weight_shift;

  always_comb begin
    for (int row = 0; row < Layers; row++) begin
      norm_shift_bus[row] = norm_shift[row];
    end
  end

  ilm_order_weight #(
      .Cfg(Cfg)
  ) u_weight (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (state == INV_IDLE && start),
      .header          (hdr),
      .singular        (singular),
      .direct          (1'b0),
      .direct_mse      ('0),
      .norm_valid      (pipe_valid[RoundStage] && pipe_norm[RoundStage]),
      .norm_row        (pipe_row[RoundStage]),
      .norm_value      (32'(a_re)),
      .norm_shift      (norm_shift_bus),
      .request_enable  (state == INV_WEIGHTS),
      .rsqrt_req_valid (rsqrt_req_valid),
      .rsqrt_req_ready (rsqrt_req_ready),
      .rsqrt_req       (rsqrt_req),
      .rsqrt_rsp_valid (rsqrt_rsp_valid),
      .rsqrt_rsp       (rsqrt_rsp),
      .done            (weights_done),
      .out_gain        (gain),
      .out_row_exp     (row_exp),
      .out_weight_mant (weight_mant),
      .out_weight_shift(weight_shift),
      .out_dead        (dead),
      .clamp           (weight_clamp)
  );

  // control

  logic       step_sat_any;
  logic [4:0] norm_sat_count;
  logic [4:0] norm_sat_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= INV_IDLE;
      issue_row <= '0;
      issue_col <= '0;
      inflight <= '0;
      norm_row <= '0;
      n1_valid <= 1'b0;
      square_row <= '0;
      r_release <= 1'b0;
      singular <= 1'b0;
    end else begin
      r_release <= 1'b0;
      n1_valid  <= norm_issue;
      inflight  <= inflight + 5'(backsub_issue) - 5'(retire_step);


      case (state)
        INV_IDLE: begin
          if (start) begin
            state <= INV_BACKSUB;
            issue_row <= '0;
            issue_col <= RowW'(1);
            singular <= singular_job(header.job.layers, header.inv_r_exp);
          end
        end
        INV_BACKSUB: begin
          if (backsub_issue) begin
            if (issue_last) begin
              state <= INV_DRAIN;
            end else if (issue_row == issue_col - 1'b1) begin
              issue_row <= '0;
              issue_col <= issue_col + 1'b1;
            end else begin
              issue_row <= issue_row + 1'b1;
            end
          end
        end
        INV_DRAIN: begin
          if (inflight == 0 && !retire_step) begin
            state <= INV_NORM;
            norm_row <= '0;
            r_release <= 1'b1;
          end
        end
        INV_NORM: begin
          norm_row <= norm_row + 1'b1;
          if (norm_row == RowW'(Layers - 1)) begin
            state <= INV_SQUARE;
            square_row <= '0;
          end
        end
        INV_SQUARE: begin
          if (square_issue) begin
            square_row <= square_row + 1'b1;
            if (square_row == RowW'(Layers - 1)) begin
              state <= INV_WEIGHTS;
            end
          end
        end
        INV_WEIGHTS: begin
          if (weights_done) begin
            state <= INV_DONE;
          end
        end
        INV_DONE: begin
          if (out_ready) begin
            state <= INV_IDLE;
          end
        end
        default: state <= INV_IDLE;
      endcase
    end
  end

  // matrix registers

  always_ff @(posedge clk) begin
    if (state == INV_IDLE && start) begin
      hdr <= header;
      for (int row = 0; row < Layers; row++) begin
        col_done[row] <= RowW'(row);
        for (int col = 0; col < Layers; col++) begin
          t_re[row][col] <= '0;
          t_im[row][col] <= '0;
        end
        if (LayerCntW'(row) < header.job.layers) begin
          t_re[row][row] <= TW'((TW'(header.inv_r_mant[row]) + TW'(16)) >> 5);
        end
      end
    end
    if (step_done) begin
      t_re[pipe_row[ShiftStage]][pipe_col[ShiftStage]] <= step_re;
      t_im[pipe_row[ShiftStage]][pipe_col[ShiftStage]] <= step_im;
      col_done[pipe_row[ShiftStage]] <= pipe_col[ShiftStage];
    end
    if (norm_issue) begin
      n1_row   <= norm_row;
      n1_shift <= row_headroom(norm_row, t_re, t_im);
    end
    if (n1_valid) begin
      norm_shift[n1_row] <= n1_shift;
      for (int col = 0; col < Layers; col++) begin
        tau_re[n1_row][col] <= tau_next_re[col];
        tau_im[n1_row][col] <= tau_next_im[col];
      end
    end
  end

  always_comb begin
    logic sat_re;
    logic sat_im;
    norm_sat_next = '0;
    for (int col = 0; col < Layers; col++) begin
      tau_next_re[col] = tau_round(t_re[n1_row][col], n1_shift, sat_re);
      tau_next_im[col] = tau_round(t_im[n1_row][col], n1_shift, sat_im);
      norm_sat_next += 5'(sat_re) + 5'(sat_im);
    end
  end

  // results

  assign idle = state == INV_IDLE;
  assign out_valid = state == INV_DONE;
  assign out_header = hdr;

  always_comb begin
    for (int row = 0; row < Layers; row++) begin
      out_live[row] = !dead[row] && !singular;
      out_gain[row] = gain[row];
      out_row_exp[row] = row_exp[row];
      out_weight_mant[row] = out_live[row] ? weight_mant[row] : '0;
      out_weight_shift[row] = out_live[row] ? weight_shift[row] : '0;
      out_tau_exp[row] = RowExpW'($signed(hdr.inv_r_exp[row])) - RowExpW'(10) -
          RowExpW'(norm_shift[row]);
      for (int col = 0; col < Layers; col++) begin
        out_tau[row][col] = {tau_im[row][col], tau_re[row][col]};
      end
    end
  end

  // saturation count

  assign step_sat_any = step_done && !singular && row_valid[pipe_row[ShiftStage]];

  // in the detection modes the LMMSE weights are not used, and a zero noise level makes the job
  // singular, so neither counts there
  logic detect;
  logic quiet;

  assign detect = hdr.job.mode == ILM_MODE_DF || hdr.job.mode == ILM_MODE_CHASE;
  assign quiet  = detect && hdr.sigma == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_sat_count <= '0;
      sat_inc <= '0;
    end else begin
      norm_sat_count <= (n1_valid && !singular && !quiet) ? norm_sat_next : '0;
      sat_inc <= IncW'(norm_sat_count)
          + ((step_sat_any && !quiet) ? IncW'(step_sat_re) + IncW'(step_sat_im) : '0)
          + IncW'(weight_clamp && !detect);
    end
  end

`ifndef SYNTHESIS
  ilm_order_inverse_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == INV_IDLE);
  ilm_order_inverse_inflight_range :
  assert property (@(posedge clk) disable iff (!rst_n) inflight <= 5'(Lat + 2));
  ilm_order_inverse_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_gain
  ) && $stable(
      out_live
  ));
`endif

endmodule
