module ilm_order_inverse
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    localparam int unsigned Layers = Cfg.layers,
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

    output logic                                                out_valid,
    input  logic                                                out_ready,
    output ilm_qr_header_t                                      out_header,
    output logic           [Layers-1:0][ Layers-1:0][2*QrW-1:0] out_tau,
    output logic           [Layers-1:0][  GainW-1:0]            out_gain,
    output logic           [Layers-1:0][RowExpW-1:0]            out_row_exp,
    output logic           [Layers-1:0]                         out_live,
    output logic           [Layers-1:0][       15:0]            out_weight_mant,
    output logic           [Layers-1:0][        5:0]            out_weight_shift,

    output logic [IncW-1:0] sat_inc
);

  localparam int unsigned TW = 32;
  localparam int unsigned ProdW = TW + QrW;
  localparam int unsigned TreeLevels = (Layers > 1) ? $clog2(Layers) : 1;
  localparam int unsigned AccW = ProdW + 1 + TreeLevels;
  localparam int unsigned AW = AccW - 19;
  localparam int unsigned ScaledW = AW + QrW;
  localparam int unsigned MaxShift = ScaledW + 1;
  localparam int unsigned MseProdW = 32 + QrW;
  localparam int unsigned MseW = 33;
  localparam int unsigned RoundStage = 3 + TreeLevels;
  localparam int unsigned ShiftStage = RoundStage + 3;
  localparam int unsigned Lat = ShiftStage + 1;
  localparam int unsigned RndW = ScaledW + 2;

  typedef enum logic [2:0] {
    INV_IDLE,
    INV_BACKSUB,
    INV_DRAIN,
    INV_NORM,
    INV_WEIGHTS,
    INV_DONE
  } inv_state_e;

  typedef logic signed [TW-1:0] tword_t;
  typedef logic signed [QrW-1:0] qword_t;

  inv_state_e state;

  // modulation constants

  function automatic logic [23:0] gain_const(logic [3:0] code);
    case (code)
      ILM_MOD_QPSK: return 24'd11863283;
      ILM_MOD_QAM16: return 24'd13263554;
      ILM_MOD_QAM64: return 24'd13591098;
      default: return 24'd13671758;
    endcase
  endfunction

  function automatic logic [4:0] gain_exp(logic [3:0] code);
    case (code)
      ILM_MOD_QPSK: return 5'd23;
      ILM_MOD_QAM16: return 5'd22;
      ILM_MOD_QAM64: return 5'd21;
      default: return 5'd20;
    endcase
  endfunction

  function automatic logic [23:0] weight_const(logic [3:0] code);
    case (code)
      ILM_MOD_QPSK: return 24'd8388608;
      ILM_MOD_QAM16: return 24'd13421773;
      ILM_MOD_QAM64: return 24'd12782641;
      default: return 24'd12632257;
    endcase
  endfunction

  function automatic logic [4:0] weight_exp(logic [3:0] code);
    case (code)
      ILM_MOD_QPSK: return 5'd24;
      ILM_MOD_QAM16: return 5'd27;
      ILM_MOD_QAM64: return 5'd29;
      default: return 5'd31;
    endcase
  endfunction

  function automatic logic [4:0] leading_zeros(logic [QrW-1:0] value);
    logic [4:0] count;
    count = 5'(QrW);
    for (int pos = 0; pos < QrW; pos++) begin
      if (value[pos]) begin
        count = 5'(QrW - 1 - pos);
      end
    end
    return count;
  endfunction

  function automatic logic [5:0] msb_index(logic [MseW+QrW:0] value);
    logic [5:0] index;
    index = '0;
    for (int pos = 0; pos <= MseW + QrW; pos++) begin
      if (value[pos]) begin
        index = 6'(pos);
      end
    end
    return index;
  endfunction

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

  ilm_qr_header_t                   hdr;
  logic           [Layers-1:0]      row_valid;
  logic           [Layers-1:0]      code_valid;
  logic           [Layers-1:0][3:0] row_code;
  logic                             singular;
  logic           [       4:0]      sigma_lz;
  logic           [   QrW-1:0]      sigma_sq;

  tword_t                           t_re       [Layers] [Layers];
  tword_t                           t_im       [Layers] [Layers];
  logic           [  RowW-1:0]      col_done   [Layers];

  always_comb begin
    for (int row = 0; row < Layers; row++) begin
      row_valid[row]  = LayerCntW'(row) < hdr.job.layers;
      row_code[row]   = hdr.job.layer_code[hdr.perm[row]];
      code_valid[row] = row_code[row] >= ILM_MOD_QPSK && row_code[row] <= ILM_MOD_QAM256;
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
  assign backsub_issue = state == INV_BACKSUB && issue_ok;

  // normalization issue

  logic   [RowW-1:0] norm_row;
  logic              norm_issue;
  logic              n1_valid;
  logic   [RowW-1:0] n1_row;
  logic   [     3:0] n1_shift;
  logic              n2_valid;
  logic   [RowW-1:0] n2_row;
  logic   [     3:0] norm_shift [Layers];

  qword_t            tau_re     [Layers] [Layers];
  qword_t            tau_im     [Layers] [Layers];
  qword_t            tau_next_re[Layers];
  qword_t            tau_next_im[Layers];

  assign norm_issue = state == INV_NORM;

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

  // MAC lanes

  logic              s0_valid;
  logic              s0_norm;
  logic   [RowW-1:0] s0_row;
  logic   [RowW-1:0] s0_col;
  tword_t            s0_a_re  [Layers];
  tword_t            s0_a_im  [Layers];
  qword_t            s0_b_re  [Layers];
  qword_t            s0_b_im  [Layers];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Layers; lane++) begin
      if (n2_valid) begin
        s0_a_re[lane] <= TW'(tau_re[n2_row][lane]);
        s0_a_im[lane] <= -TW'(tau_im[n2_row][lane]);
        s0_b_re[lane] <= tau_re[n2_row][lane];
        s0_b_im[lane] <= tau_im[n2_row][lane];
      end else begin
        s0_a_re[lane] <= t_re[issue_row][lane];
        s0_a_im[lane] <= t_im[issue_row][lane];
        if (RowW'(lane) < issue_col) begin
          s0_b_re[lane] <= QrW'(r_matrix[lane][issue_col][QrW-1:0]);
          s0_b_im[lane] <= QrW'(r_matrix[lane][issue_col][2*QrW-1:QrW]);
        end else begin
          s0_b_re[lane] <= '0;
          s0_b_im[lane] <= '0;
        end
      end
    end
    s0_row  <= n2_valid ? n2_row : issue_row;
    s0_col  <= issue_col;
    s0_norm <= n2_valid;
  end

  logic [ProdW-1:0] prod_rr[Layers];
  logic [ProdW-1:0] prod_ii[Layers];
  logic [ProdW-1:0] prod_ri[Layers];
  logic [ProdW-1:0] prod_ir[Layers];

  for (genvar lane = 0; lane < Layers; lane++) begin : g_lane
    ilm_order_mult #(
        .AW(TW),
        .BW(QrW)
    ) u_rr (
        .clk(clk),
        .a  (s0_a_re[lane]),
        .b  (s0_b_re[lane]),
        .p  (prod_rr[lane])
    );
    ilm_order_mult #(
        .AW(TW),
        .BW(QrW)
    ) u_ii (
        .clk(clk),
        .a  (s0_a_im[lane]),
        .b  (s0_b_im[lane]),
        .p  (prod_ii[lane])
    );
    ilm_order_mult #(
        .AW(TW),
        .BW(QrW)
    ) u_ri (
        .clk(clk),
        .a  (s0_a_re[lane]),
        .b  (s0_b_im[lane]),
        .p  (prod_ri[lane])
    );
    ilm_order_mult #(
        .AW(TW),
        .BW(QrW)
    ) u_ir (
        .clk(clk),
        .a  (s0_a_im[lane]),
        .b  (s0_b_re[lane]),
        .p  (prod_ir[lane])
    );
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
      s0_valid   <= backsub_issue || n2_valid;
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

  // complex combine and lane sum, stages 3 to 3 + TreeLevels

  logic signed [AccW-1:0] tree_re[TreeLevels+1][Layers];
  logic signed [AccW-1:0] tree_im[TreeLevels+1][Layers];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Layers; lane++) begin
      tree_re[0][lane] <= AccW'($signed(prod_rr[lane])) - AccW'($signed(prod_ii[lane]));
      tree_im[0][lane] <= AccW'($signed(prod_ri[lane])) + AccW'($signed(prod_ir[lane]));
    end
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

  // MSE

  logic            mse_in_valid;
  logic [RowW-1:0] mse_in_row;
  logic [    31:0] norm_round;

  assign mse_in_valid = pipe_valid[RoundStage] && pipe_norm[RoundStage];
  assign mse_in_row   = pipe_row[RoundStage];
  assign norm_round   = 32'(a_re);

  logic                sq_start;
  logic                m0_valid;
  logic                m0_sigma;
  logic [    RowW-1:0] m0_row;
  logic [        31:0] m0_a;
  logic [     QrW-1:0] m0_b;
  logic [MseProdW-1:0] mse_prod;
  logic [         1:0] m_valid;
  logic [         1:0] m_sigma;
  logic [    RowW-1:0] m_row    [3];

  always_ff @(posedge clk) begin
    if (sq_start) begin
      m0_a <= 32'(hdr.sigma << sigma_lz);
      m0_b <= hdr.sigma << sigma_lz;
    end else begin
      m0_a <= norm_round;
      m0_b <= sigma_sq;
    end
    m0_row <= mse_in_row;
  end

  ilm_order_mult #(
      .AW(32),
      .BW(QrW),
      .ASigned(1'b0),
      .BSigned(1'b0)
  ) u_mse (
      .clk(clk),
      .a  (m0_a),
      .b  (m0_b),
      .p  (mse_prod)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m0_valid <= 1'b0;
      m0_sigma <= 1'b0;
      m_valid  <= '0;
      m_sigma  <= '0;
    end else begin
      m0_valid <= mse_in_valid || sq_start;
      m0_sigma <= sq_start;
      m_valid  <= {m_valid[0], m0_valid};
      m_sigma  <= {m_sigma[0], m0_sigma};
    end
  end

  always_ff @(posedge clk) begin
    m_row[0] <= m0_row;
    m_row[1] <= m_row[0];
  end

  logic signed [11:0] mse_shift;
  logic [MseW-1:0]    mse_value;

  always_comb begin
    logic signed [11:0] h;
    logic [MseProdW+33:0] wide;
    h = 12'($signed(hdr.inv_r_exp[m_row[1]])) - 12'd10 - 12'(norm_shift[m_row[1]]);
    mse_shift = 12'(2 * sigma_lz) - 2 * h - 12'sd29;
    if (hdr.sigma == '0) begin
      wide = '0;
    end else if (mse_shift <= 0) begin
      wide = (MseProdW + 34)'(mse_prod) << ((mse_shift < -12'sd33) ? 6'd33 : 6'(-mse_shift));
    end else if (mse_shift > 12'sd60) begin
      wide = '0;
    end else begin
      wide = ((MseProdW + 34)'(mse_prod) + ((MseProdW + 34)'(1) << (mse_shift - 1))) >> mse_shift;
    end
    mse_value = (wide > (MseProdW + 34)'(64'h1_0000_0000)) ? MseW'(64'h1_0000_0000) : MseW'(wide);
  end

  logic [MseW-1:0] mse[Layers];
  logic [MseW-1:0] one_minus[Layers];
  logic [Layers-1:0] mse_ready;
  logic [Layers-1:0] dead;

  always_ff @(posedge clk) begin
    if (m_valid[1] && m_sigma[1]) begin
      sigma_sq <= QrW'((mse_prod + MseProdW'(1 << 23)) >> 24);
    end
    if (m_valid[1] && !m_sigma[1]) begin
      mse[m_row[1]] <= mse_value;
      one_minus[m_row[1]] <= MseW'(64'h1_0000_0000) - mse_value;
    end
  end

  // tag bit 0 selects 1 - MSE, the upper bits give the row

  logic [RsqrtTagW-1:0] req_tag;
  logic [     RowW-1:0] req_row;
  logic                 req_done;

  assign req_row = RowW'(req_tag >> 1);
  assign rsqrt_req_valid = state == INV_WEIGHTS && !req_done && mse_ready[req_row];
  assign rsqrt_req.tag = req_tag;
  assign rsqrt_req.value = RsqrtInW'(req_tag[0] ? one_minus[req_row] : mse[req_row]);

  // reciprocal chain

  logic        [RsqrtTagW-1:0] c_tag        [10];
  logic        [          9:0] c_valid;
  logic        [      QrW-1:0] c0_mant;
  logic signed [     ExpW-1:0] c_exp        [10];
  logic        [    2*QrW-1:0] c_square;
  logic        [        QrW:0] c3_first;
  logic        [      QrW-1:0] c3_const;
  logic        [      2*QrW:0] c_scaled;
  logic        [        QrW:0] c6_second;
  logic        [     MseW-1:0] c6_one_minus;
  logic        [   MseW+QrW:0] c_product;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid <= '0;
    end else begin
      c_valid <= {c_valid[8:0], rsqrt_rsp_valid};
    end
  end

  always_ff @(posedge clk) begin
    c0_mant  <= rsqrt_rsp.mant;
    c_tag[0] <= rsqrt_rsp.tag;
    c_exp[0] <= rsqrt_rsp.exponent;
    for (int stage = 1; stage < 10; stage++) begin
      c_tag[stage] <= c_tag[stage-1];
      c_exp[stage] <= c_exp[stage-1];
    end
  end

  ilm_order_mult #(
      .AW(QrW),
      .BW(QrW),
      .ASigned(1'b0),
      .BSigned(1'b0)
  ) u_square (
      .clk(clk),
      .a  (c0_mant),
      .b  (c0_mant),
      .p  (c_square)
  );

  always_ff @(posedge clk) begin
    logic [RowW-1:0] row;
    row = RowW'(c_tag[2] >> 1);
    c3_first <= (QrW + 1)'((c_square + (2 * QrW)'(1 << 23)) >> 24);
    c3_const <= c_tag[2][0] ? gain_const(row_code[row]) : weight_const(row_code[row]);
  end

  ilm_order_mult #(
      .AW(QrW + 1),
      .BW(QrW),
      .ASigned(1'b0),
      .BSigned(1'b0)
  ) u_const (
      .clk(clk),
      .a  (c3_first),
      .b  (c3_const),
      .p  (c_scaled)
  );

  always_ff @(posedge clk) begin
    c6_second <= (QrW + 1)'((c_scaled + (2 * QrW + 1)'(1 << 23)) >> 24);
    c6_one_minus <= one_minus[RowW'(c_tag[5]>>1)];
  end

  ilm_order_mult #(
      .AW(MseW),
      .BW(QrW + 1),
      .ASigned(1'b0),
      .BSigned(1'b0)
  ) u_weight (
      .clk(clk),
      .a  (c6_one_minus),
      .b  (c6_second),
      .p  (c_product)
  );

  // gain and row exponent, stage 6

  logic [GainW-1:0] gain[Layers];
  logic signed [RowExpW-1:0] row_exp[Layers];

  always_ff @(posedge clk) begin
    logic [RowW-1:0] row;
    row = RowW'(c_tag[6] >> 1);
    if (c_valid[6] && c_tag[6][0]) begin
      gain[row] <= c6_second;
      row_exp[row] <= RowExpW'(2 * c_exp[6]) + RowExpW'(54) - RowExpW'(gain_exp(
          row_code[row]
      )) - RowExpW'($signed(
          hdr.exponent
      )) + RowExpW'($signed(
          hdr.inv_r_exp[row]
      )) - RowExpW'(10) - RowExpW'(norm_shift[row]);
    end
  end

  // weight normalization, stages 9 and 10

  logic [5:0] c9_msb;
  logic [MseW+QrW:0] c9_product;
  logic signed [RowExpW-1:0] c9_x;

  always_ff @(posedge clk) begin
    logic [RowW-1:0] row;
    row = RowW'(c_tag[8] >> 1);
    c9_product <= c_product;
    c9_x <= RowExpW'(2 * c_exp[8]) + RowExpW'(2) - RowExpW'(weight_exp(row_code[row]));
    c9_msb <= msb_index(c_product);
  end

  logic [    15:0] weight_mant       [Layers];
  logic [     5:0] weight_shift      [Layers];
  logic            weight_write;
  logic [    15:0] weight_mant_next;
  logic [     5:0] weight_shift_next;
  logic            weight_clamp;
  logic [RowW-1:0] weight_row;

  assign weight_write = c_valid[9] && !c_tag[9][0];
  assign weight_row   = RowW'(c_tag[9] >> 1);

  always_comb begin
    logic signed [RowExpW-1:0] first_shift;
    logic signed [RowExpW-1:0] right;
    logic [MseW+QrW+1:0] rounded;
    logic [6:0] amount;
    first_shift = RowExpW'(15) - RowExpW'(c9_msb) - c9_x;
    right = '0;
    amount = '0;
    rounded = '0;
    weight_clamp = 1'b0;
    weight_mant_next = 16'hffff;
    weight_shift_next = '0;
    if (first_shift < 0) begin
      weight_clamp = 1'b1;
    end else begin
      if (first_shift > 63) begin
        first_shift = 63;
      end
      right = -(c9_x + first_shift);
      if (right < 1) begin
        amount = 7'd1;
      end else if (right > RowExpW'(MseW + QrW + 2)) begin
        amount = 7'(MseW + QrW + 2);
      end else begin
        amount = 7'(right);
      end
      rounded = ((MseW + QrW + 2)'(c9_product) + ((MseW + QrW + 2)'(1) << (amount - 1'b1))) >> amount;
      if (rounded < (MseW + QrW + 2)'(1 << 16)) begin
        weight_mant_next  = 16'(rounded);
        weight_shift_next = 6'(first_shift);
      end else if (first_shift == 0) begin
        weight_clamp = 1'b1;
      end else begin
        weight_mant_next  = 16'h8000;
        weight_shift_next = 6'(first_shift - 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (weight_write) begin
      weight_mant[weight_row]  <= weight_mant_next;
      weight_shift[weight_row] <= weight_shift_next;
    end
  end

  // control

  logic [Layers-1:0] gain_seen;
  logic [Layers-1:0] weight_seen;
  logic              step_sat_any;
  logic [       4:0] norm_sat_count;
  logic [       4:0] norm_sat_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= INV_IDLE;
      issue_row <= '0;
      issue_col <= '0;
      inflight <= '0;
      norm_row <= '0;
      n1_valid <= 1'b0;
      n2_valid <= 1'b0;
      sq_start <= 1'b0;
      mse_ready <= '0;
      req_tag <= '0;
      req_done <= 1'b0;
      gain_seen <= '0;
      weight_seen <= '0;
      r_release <= 1'b0;
      singular <= 1'b0;
      sigma_lz <= '0;
    end else begin
      r_release <= 1'b0;
      sq_start  <= 1'b0;
      n1_valid  <= norm_issue;
      n2_valid  <= n1_valid;
      inflight  <= inflight + 5'(backsub_issue) - 5'(retire_step);

      if (m_valid[1] && !m_sigma[1]) begin
        mse_ready[m_row[1]] <= 1'b1;
      end
      if (rsqrt_req_valid && rsqrt_req_ready) begin
        req_tag  <= req_tag + 1'b1;
        req_done <= req_tag == RsqrtTagW'(2 * Layers - 1);
      end
      if (c_valid[6] && c_tag[6][0]) begin
        gain_seen[RowW'(c_tag[6]>>1)] <= 1'b1;
      end
      if (c_valid[9] && !c_tag[9][0]) begin
        weight_seen[RowW'(c_tag[9]>>1)] <= 1'b1;
      end

      case (state)
        INV_IDLE: begin
          if (start) begin
            state <= INV_BACKSUB;
            issue_row <= '0;
            issue_col <= RowW'(1);
            sq_start <= 1'b1;
            mse_ready <= '0;
            req_tag <= '0;
            req_done <= 1'b0;
            gain_seen <= '0;
            weight_seen <= '0;
            singular <= singular_job(header.job.layers, header.inv_r_exp);
            sigma_lz <= leading_zeros(header.sigma);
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
            state <= INV_WEIGHTS;
          end
        end
        INV_WEIGHTS: begin
          if (&gain_seen && &weight_seen) begin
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
      n2_row <= n1_row;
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

  always_comb begin
    for (int row = 0; row < Layers; row++) begin
      dead[row] = !row_valid[row] || !code_valid[row] || one_minus[row] < MseW'(1 << 24);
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
      for (int col = 0; col < Layers; col++) begin
        out_tau[row][col] = {tau_im[row][col], tau_re[row][col]};
      end
    end
  end

  // saturation count

  assign step_sat_any = step_done && !singular && row_valid[pipe_row[ShiftStage]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_sat_count <= '0;
      sat_inc <= '0;
    end else begin
      norm_sat_count <= (n1_valid && !singular) ? norm_sat_next : '0;
      sat_inc <= IncW'(norm_sat_count)
          + (step_sat_any ? IncW'(step_sat_re) + IncW'(step_sat_im) : '0)
          + ((weight_write && weight_clamp && !dead[weight_row] && !singular) ? IncW'(1) : '0);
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
  ilm_order_inverse_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rsqrt_rsp_valid |-> state == INV_WEIGHTS);
  ilm_order_inverse_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsqrt_req_valid && !rsqrt_req_ready |=> rsqrt_req_valid && $stable(
      rsqrt_req
  ));
`endif

endmodule
