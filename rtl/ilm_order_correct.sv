module ilm_order_correct
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter int unsigned PoolAW = 32,
    parameter int unsigned PoolBW = 26,
    localparam int unsigned Layers = Cfg.layers,
    localparam int unsigned PoolPW = PoolAW + PoolBW + 1,
    localparam int unsigned Ports = Cfg.ports,
    localparam int unsigned Entries = Layers * (Layers + 1) / 2,
    localparam int unsigned GramW = 2 * QrW + 1 + $clog2(Ports),
    localparam int unsigned GainW = 25,
    localparam int unsigned RowExpW = 12
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic                                                    in_valid,
    output logic                                                    in_ready,
    input  ilm_qr_header_t                                          in_header,
    input  logic           [Layers-1:0][     Layers-1:0][2*QrW-1:0] in_tau,
    input  logic           [Layers-1:0][    RowExpW-1:0]            in_tau_exp,
    input  logic           [Layers-1:0][      GainW-1:0]            in_gain,
    input  logic           [Layers-1:0][    RowExpW-1:0]            in_row_exp,
    input  logic           [Layers-1:0]                             in_live,
    input  logic           [Layers-1:0][WeightMantW-1:0]            in_weight_mant,
    input  logic           [Layers-1:0][            5:0]            in_weight_shift,

    output logic                          pool_req_valid,
    input  logic                          pool_req_ready,
    output logic [Layers-1:0][PoolAW-1:0] pool_a_re,
    output logic [Layers-1:0][PoolAW-1:0] pool_a_im,
    output logic [Layers-1:0][PoolBW-1:0] pool_b_re,
    output logic [Layers-1:0][PoolBW-1:0] pool_b_im,
    input  logic [Layers-1:0][PoolPW-1:0] pool_rsp_re,
    input  logic [Layers-1:0][PoolPW-1:0] pool_rsp_im,

    input  logic                            gram_valid,
    output logic                            gram_ready,
    input  logic [Entries-1:0][2*GramW-1:0] gram,

    output logic                                                    out_valid,
    input  logic                                                    out_ready,
    output ilm_qr_header_t                                          out_header,
    output logic           [Layers-1:0][     Layers-1:0][2*QrW-1:0] out_tau,
    output logic           [Layers-1:0][      GainW-1:0]            out_gain,
    output logic           [Layers-1:0][    RowExpW-1:0]            out_row_exp,
    output logic           [Layers-1:0]                             out_live,
    output logic           [Layers-1:0][WeightMantW-1:0]            out_weight_mant,
    output logic           [Layers-1:0][            5:0]            out_weight_shift,

    output logic [IncW-1:0] sat_inc
);

  localparam int unsigned IndexW = (Layers > 1) ? $clog2(Layers) : 1;
  localparam int unsigned ScalarW = QrW + 1;
  localparam int unsigned ProdW = ScalarW + QrW;
  localparam int unsigned AccW = ProdW + 1 + $clog2(Layers);
  localparam int unsigned WideW = ((GramW > AccW + 2) ? GramW : AccW + 2) + 2;
  localparam int unsigned MaxRight = AccW + 1;
  localparam int unsigned MaxLeft = QrW + 1;
  localparam int unsigned ShiftedW = WideW + MaxLeft;
  localparam int unsigned NextW = WideW - 23;
  localparam int unsigned SatCountW = $clog2(2 * Layers + 1);
  localparam int unsigned Stages = 6;
  localparam logic signed [QrW-1:0] DMax = QrW'((1 << (QrW - 1)) - 1);

  typedef enum logic [2:0] {
    COR_IDLE,
    COR_ZETA,
    COR_ZETA_WAIT,
    COR_HERM,
    COR_HERM_WAIT,
    COR_TAU,
    COR_TAU_WAIT,
    COR_DONE
  } cor_state_e;

  typedef enum logic [1:0] {
    PASS_ZETA,
    PASS_HERM,
    PASS_TAU
  } cor_pass_e;

  typedef logic signed [QrW-1:0] qword_t;
  typedef logic signed [ScalarW-1:0] scalar_t;
  typedef logic signed [AccW-1:0] acc_t;
  typedef logic signed [WideW-1:0] wide_t;

  cor_state_e state;

  function automatic int entry_index(int row, int col);
    return row * Layers - (row * (row - 1)) / 2 + (col - row);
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

  function automatic qword_t sat_q(logic signed [ShiftedW-1:0] value, output logic sat);
    sat = !(&value[ShiftedW-1:QrW-1] || ~|value[ShiftedW-1:QrW-1]);
    if (sat) begin
      return {value[ShiftedW-1], {(QrW - 1) {!value[ShiftedW-1]}}};
    end
    return QrW'(value);
  endfunction

  function automatic qword_t sat_next(logic signed [NextW-1:0] value, output logic sat);
    sat = !(&value[NextW-1:QrW-1] || ~|value[NextW-1:QrW-1]);
    if (sat) begin
      return {value[NextW-1], {(QrW - 1) {!value[NextW-1]}}};
    end
    return QrW'(value);
  endfunction

  function automatic qword_t clamp_d(wide_t value, output logic sat);
    if (value > wide_t'(DMax)) begin
      sat = 1'b1;
      return DMax;
    end
    if (value < -wide_t'(DMax)) begin
      sat = 1'b1;
      return -DMax;
    end
    sat = 1'b0;
    return QrW'(value);
  endfunction

  // job registers

  ilm_qr_header_t                                hdr;
  logic                                          singular;
  qword_t                                        tau_re       [ Layers] [Layers];
  qword_t                                        tau_im       [ Layers] [Layers];
  logic signed    [RowExpW-1:0]                  tau_exp      [ Layers];
  logic           [ Layers-1:0][      GainW-1:0] gain;
  logic           [ Layers-1:0][    RowExpW-1:0] row_exp;
  logic           [ Layers-1:0]                  live;
  logic           [ Layers-1:0][WeightMantW-1:0] weight_mant;
  logic           [ Layers-1:0][            5:0] weight_shift;
  logic signed    [  GramW-1:0]                  gram_re      [Entries];
  logic signed    [  GramW-1:0]                  gram_im      [Entries];
  logic                                          gram_full;

  // the work matrix holds zeta until the Hermitian pass, then the corrected rows
  qword_t                                        work_re      [ Layers] [Layers];
  qword_t                                        work_im      [ Layers] [Layers];
  qword_t                                        dmat_re      [ Layers] [Layers];
  qword_t                                        dmat_im      [ Layers] [Layers];

  // the detection modes correct the rows of zeta in place of those of tau
  logic                                          detect;
  logic                                          quiet;

  assign detect = hdr.job.mode == ILM_MODE_DF || hdr.job.mode == ILM_MODE_CHASE;
  assign quiet = detect && hdr.sigma == '0;

  assign in_ready = state == COR_IDLE;
  assign gram_ready = !gram_full;

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      hdr <= in_header;
      singular <= singular_job(in_header.job.layers, in_header.inv_r_exp);
      gain <= in_gain;
      row_exp <= in_row_exp;
      live <= in_live;
      weight_mant <= in_weight_mant;
      weight_shift <= in_weight_shift;
      for (int row = 0; row < Layers; row++) begin
        tau_exp[row] <= in_tau_exp[row];
        for (int col = 0; col < Layers; col++) begin
          tau_re[row][col] <= in_tau[row][col][QrW-1:0];
          tau_im[row][col] <= in_tau[row][col][2*QrW-1:QrW];
        end
      end
    end
    if (gram_valid && gram_ready) begin
      for (int entry = 0; entry < Entries; entry++) begin
        gram_re[entry] <= gram[entry][GramW-1:0];
        gram_im[entry] <= gram[entry][2*GramW-1:GramW];
      end
    end
  end

  // issue

  logic                   issue;
  logic                   issue_first;
  logic                   issue_last;
  logic                   pass_end;
  cor_pass_e              issue_pass;
  logic      [IndexW-1:0] row;
  logic      [IndexW-1:0] term;

  assign pool_req_valid = state == COR_ZETA || state == COR_HERM || state == COR_TAU;
  assign issue = pool_req_valid && pool_req_ready;

  always_comb begin
    issue_pass  = PASS_ZETA;
    issue_first = 1'b1;
    issue_last  = 1'b1;
    pass_end    = row == IndexW'(Layers - 1);
    case (state)
      COR_HERM: begin
        issue_pass  = PASS_HERM;
        issue_first = term == '0;
        issue_last  = term == row;
        pass_end    = row == IndexW'(Layers - 1) && term == row;
      end
      COR_TAU: begin
        issue_pass  = PASS_TAU;
        issue_first = term == row;
        issue_last  = term == IndexW'(Layers - 1);
        pass_end    = row == IndexW'(Layers - 1);
      end
      default: ;
    endcase
  end

  // operands, one scalar times one row

  always_comb begin
    for (int col = 0; col < Layers; col++) begin
      case (state)
        COR_HERM: begin
          pool_a_re[col] = PoolAW'(work_re[term][row]);
          pool_a_im[col] = PoolAW'(-ScalarW'(work_im[term][row]));
          pool_b_re[col] = PoolBW'(work_re[term][col]);
          pool_b_im[col] = PoolBW'(work_im[term][col]);
        end
        COR_TAU: begin
          pool_a_re[col] = PoolAW'(detect ? work_re[row][term] : tau_re[row][term]);
          pool_a_im[col] = PoolAW'(detect ? work_im[row][term] : tau_im[row][term]);
          pool_b_re[col] = PoolBW'(dmat_re[term][col]);
          pool_b_im[col] = PoolBW'(dmat_im[term][col]);
        end
        default: begin
          pool_a_re[col] = PoolAW'($signed({1'b0, hdr.sigma}));
          pool_a_im[col] = '0;
          pool_b_re[col] = PoolBW'(tau_re[row][col]);
          pool_b_im[col] = PoolBW'(tau_im[row][col]);
        end
      endcase
    end
  end

  // tags follow the data through the fixed-latency pipe

  logic      [Stages-1:0] tag_valid;
  logic      [Stages-1:0] tag_first;
  logic      [Stages-1:0] tag_last;
  cor_pass_e              tag_pass  [Stages];
  logic      [IndexW-1:0] tag_row   [Stages];

  always_ff @(posedge clk) begin
    tag_first[0] <= issue_first;
    tag_last[0]  <= issue_last;
    tag_pass[0]  <= issue_pass;
    tag_row[0]   <= row;
    for (int stage = 1; stage < Stages; stage++) begin
      tag_first[stage] <= tag_first[stage-1];
      tag_last[stage]  <= tag_last[stage-1];
      tag_pass[stage]  <= tag_pass[stage-1];
      tag_row[stage]   <= tag_row[stage-1];
    end
  end

  // combine, then accumulate over the terms of a row

  acc_t                    comb_re         [Layers];
  acc_t                    comb_im         [Layers];
  acc_t                    acc_re          [Layers];
  acc_t                    acc_im          [Layers];
  logic signed [GramW-1:0] gram_sel_re     [Layers];
  logic signed [GramW-1:0] gram_sel_im     [Layers];
  logic                    row_left;
  logic        [      5:0] row_left_shift;
  logic        [      5:0] row_right_shift;

  always_comb begin
    for (int col = 0; col < Layers; col++) begin
      comb_re[col] = AccW'($signed(pool_rsp_re[col]));
      comb_im[col] = AccW'($signed(pool_rsp_im[col]));
    end
  end

  always_ff @(posedge clk) begin
    for (int col = 0; col < Layers; col++) begin
      if (tag_valid[3]) begin
        acc_re[col] <= (tag_first[3] ? '0 : acc_re[col]) + comb_re[col];
        acc_im[col] <= (tag_first[3] ? '0 : acc_im[col]) + comb_im[col];
      end
      gram_sel_re[col] <= '0;
      gram_sel_im[col] <= '0;
      for (int line = 0; line < Layers; line++) begin
        if (tag_row[3] == IndexW'(line) && col >= line) begin
          gram_sel_re[col] <= gram_re[entry_index(line, col)];
          gram_sel_im[col] <= gram_im[entry_index(line, col)];
        end
      end
    end
  end

  // zeta = rnd(sigma * tau, 1 - h), a left shift when h > 1

  always_ff @(posedge clk) begin
    logic signed [RowExpW:0] amount;
    amount = (RowExpW + 1)'(1) - (RowExpW + 1)'(tau_exp[tag_row[3]]);
    row_left <= amount < 0;
    row_left_shift <= '0;
    row_right_shift <= '0;
    if (amount < -$signed((RowExpW + 1)'(MaxLeft))) begin
      row_left_shift <= 6'(MaxLeft);
    end else if (amount < 0) begin
      row_left_shift <= 6'(-amount);
    end else if (amount > $signed((RowExpW + 1)'(MaxRight))) begin
      row_right_shift <= 6'(MaxRight);
    end else begin
      row_right_shift <= 6'(amount);
    end
  end

  // first result stage: rounding offsets

  wide_t       wide_re    [Layers];
  wide_t       wide_im    [Layers];
  logic        zeta_left;
  logic  [5:0] zeta_shift;

  always_ff @(posedge clk) begin
    wide_t half;
    half = (row_right_shift == 0) ? '0 : wide_t'(1) <<< (row_right_shift - 1'b1);
    if (tag_valid[4] && tag_last[4]) begin
      zeta_left  <= row_left;
      zeta_shift <= row_left ? row_left_shift : row_right_shift;
      for (int col = 0; col < Layers; col++) begin
        case (tag_pass[4])
          PASS_ZETA: begin
            wide_re[col] <= WideW'(acc_re[col]) + half;
            wide_im[col] <= WideW'(acc_im[col]) + half;
          end
          PASS_HERM: begin
            wide_re[col] <= WideW'(gram_sel_re[col]) + (WideW'(acc_re[col]) <<< 2)
                - ((tag_row[4] == IndexW'(col)) ? wide_t'(1) <<< 46 : '0) + wide_t'(1 << 21);
            wide_im[col] <= WideW'(gram_sel_im[col]) + (WideW'(acc_im[col]) <<< 2)
                + wide_t'(1 << 21);
          end
          default: begin
            wide_re[col] <= WideW'(acc_re[col]) + wide_t'(1 << 23);
            wide_im[col] <= WideW'(acc_im[col]) + wide_t'(1 << 23);
          end
        endcase
      end
    end
  end

  // second result stage: shift, saturate and write back

  logic                      write;
  cor_pass_e                 write_pass;
  logic      [   IndexW-1:0] write_row;
  logic                      row_in_job;
  qword_t                    zeta_re    [Layers];
  qword_t                    zeta_im    [Layers];
  qword_t                    d_re       [Layers];
  qword_t                    d_im       [Layers];
  qword_t                    next_re    [Layers];
  qword_t                    next_im    [Layers];
  logic      [ 2*Layers-1:0] sat_bits;
  logic      [ 2*Layers-1:0] sat_bits_q;
  logic      [SatCountW-1:0] sat_count;

  assign write = tag_valid[5] && tag_last[5];
  assign write_pass = tag_pass[5];
  assign write_row = tag_row[5];
  assign row_in_job = LayerCntW'(write_row) < hdr.job.layers;

  always_comb begin
    logic sat_re;
    logic sat_im;
    logic signed [ShiftedW-1:0] shifted_re;
    logic signed [ShiftedW-1:0] shifted_im;
    sat_bits = '0;
    for (int col = 0; col < Layers; col++) begin
      if (zeta_left) begin
        shifted_re = ShiftedW'(wide_re[col]) <<< zeta_shift;
        shifted_im = ShiftedW'(wide_im[col]) <<< zeta_shift;
      end else begin
        shifted_re = ShiftedW'(wide_re[col] >>> zeta_shift);
        shifted_im = ShiftedW'(wide_im[col] >>> zeta_shift);
      end
      zeta_re[col] = sat_q(shifted_re, sat_re);
      zeta_im[col] = sat_q(shifted_im, sat_im);
      if (write_pass == PASS_ZETA) begin
        sat_bits[2*col+:2] = {sat_im, sat_re};
      end

      d_re[col] = clamp_d(wide_re[col] >>> 22, sat_re);
      d_im[col] = clamp_d(wide_im[col] >>> 22, sat_im);
      if (write_pass == PASS_HERM && row_in_job && col >= int'(write_row)
          && LayerCntW'(col) < hdr.job.layers) begin
        sat_bits[2*col+:2] = {sat_im, sat_re};
      end

      next_re[col] = sat_next(
        NextW'(detect ? work_re[write_row][col] : tau_re[write_row][col])
          - NextW'(wide_re[col] >>> 24),
        sat_re
      );
      next_im[col] = sat_next(
        NextW'(detect ? work_im[write_row][col] : tau_im[write_row][col])
          - NextW'(wide_im[col] >>> 24),
        sat_im
      );
      if (write_pass == PASS_TAU) begin
        sat_bits[2*col+:2] = {sat_im, sat_re};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      for (int col = 0; col < Layers; col++) begin
        case (write_pass)
          PASS_ZETA: begin
            work_re[write_row][col] <= zeta_re[col];
            work_im[write_row][col] <= zeta_im[col];
          end
          PASS_HERM: begin
            if (col >= int'(write_row)) begin
              if (row_in_job && LayerCntW'(col) < hdr.job.layers) begin
                dmat_re[write_row][col] <= d_re[col];
                dmat_im[write_row][col] <= d_im[col];
                if (col > int'(write_row)) begin
                  dmat_re[col][write_row] <= d_re[col];
                  dmat_im[col][write_row] <= -d_im[col];
                end
              end else begin
                dmat_re[write_row][col] <= '0;
                dmat_im[write_row][col] <= '0;
                dmat_re[col][write_row] <= '0;
                dmat_im[col][write_row] <= '0;
              end
            end
          end
          default: begin
            work_re[write_row][col] <= next_re[col];
            work_im[write_row][col] <= next_im[col];
          end
        endcase
      end
    end
  end

  // control

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= COR_IDLE;
      row <= '0;
      term <= '0;
      tag_valid <= '0;
      gram_full <= 1'b0;
    end else begin
      tag_valid <= {tag_valid[Stages-2:0], issue};
      if (gram_valid && gram_ready) begin
        gram_full <= 1'b1;
      end
      case (state)
        COR_IDLE: begin
          if (in_valid) begin
            state <= COR_ZETA;
            row   <= '0;
            term  <= '0;
          end
        end
        COR_ZETA: begin
          if (issue && pass_end) begin
            state <= COR_ZETA_WAIT;
          end else if (issue) begin
            row <= row + 1'b1;
          end
        end
        COR_ZETA_WAIT: begin
          if (tag_valid == '0 && gram_full) begin
            state <= COR_HERM;
            row   <= '0;
            term  <= '0;
          end
        end
        COR_HERM: begin
          if (issue) begin
            if (pass_end) begin
              state <= COR_HERM_WAIT;
            end else if (term == row) begin
              row  <= row + 1'b1;
              term <= '0;
            end else begin
              term <= term + 1'b1;
            end
          end
        end
        COR_HERM_WAIT: begin
          if (tag_valid == '0) begin
            state <= COR_TAU;
            gram_full <= 1'b0;
            row <= '0;
            term <= '0;
          end
        end
        COR_TAU: begin
          if (issue) begin
            if (pass_end && issue_last) begin
              state <= COR_TAU_WAIT;
            end else if (issue_last) begin
              row  <= row + 1'b1;
              term <= row + 1'b1;
            end else begin
              term <= term + 1'b1;
            end
          end
        end
        COR_TAU_WAIT: begin
          if (tag_valid == '0) begin
            state <= COR_DONE;
          end
        end
        COR_DONE: begin
          if (out_ready) begin
            state <= COR_IDLE;
          end
        end
        default: state <= COR_IDLE;
      endcase
    end
  end

  always_comb begin
    sat_count = '0;
    for (int bit_index = 0; bit_index < 2 * Layers; bit_index++) begin
      sat_count += SatCountW'(sat_bits_q[bit_index]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_bits_q <= '0;
      sat_inc <= '0;
    end else begin
      sat_bits_q <= (write && !singular && !quiet) ? sat_bits : '0;
      sat_inc <= IncW'(sat_count);
    end
  end

  // results

  assign out_valid = state == COR_DONE;
  assign out_header = hdr;
  assign out_gain = gain;
  assign out_row_exp = row_exp;
  assign out_live = live;
  assign out_weight_mant = weight_mant;
  assign out_weight_shift = weight_shift;

  always_comb begin
    for (int line = 0; line < Layers; line++) begin
      for (int col = 0; col < Layers; col++) begin
        out_tau[line][col] = {work_im[line][col], work_re[line][col]};
      end
    end
  end

`ifndef SYNTHESIS
  ilm_order_correct_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_tau
  ));
  ilm_order_correct_gram_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      gram_valid && !gram_ready |=> gram_valid && $stable(
      gram
  ));
  ilm_order_correct_gram_present :
  assert property (@(posedge clk) disable iff (!rst_n) state == COR_HERM |-> gram_full);
  ilm_order_correct_sat_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(sat_count) <= 2 * Layers);
`endif

endmodule
