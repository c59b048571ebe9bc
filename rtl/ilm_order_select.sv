module ilm_order_select
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    localparam int unsigned Layers = Cfg.layers,
    localparam int unsigned RowW = (Layers > 1) ? $clog2(Layers) : 1,
    localparam int unsigned GainW = 25,
    localparam int unsigned RowExpW = 12,
    localparam int unsigned Slots = Cfg.order_detect_macs / Layers,
    localparam int unsigned PoolLanes = Slots * Layers,
    localparam int unsigned PoolAW = 32,
    localparam int unsigned PoolBW = 26,
    localparam int unsigned PoolPW = PoolAW + PoolBW + 1,
    localparam int unsigned PoolTagW = 24
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic                                                    in_valid,
    output logic                                                    in_ready,
    input  ilm_qr_header_t                                          in_header,
    input  logic           [Layers-1:0][     Layers-1:0][2*QrW-1:0] in_rows,
    input  logic           [Layers-1:0][      GainW-1:0]            in_gain,
    input  logic           [Layers-1:0][    RowExpW-1:0]            in_row_exp,
    input  logic           [Layers-1:0]                             in_live,
    input  logic           [Layers-1:0][WeightMantW-1:0]            in_weight_mant,
    input  logic           [Layers-1:0][            5:0]            in_weight_shift,

    output logic                             pool_req_valid,
    input  logic                             pool_req_ready,
    output logic [PoolLanes-1:0][PoolAW-1:0] pool_a_re,
    output logic [PoolLanes-1:0][PoolAW-1:0] pool_a_im,
    output logic [PoolLanes-1:0][PoolBW-1:0] pool_b_re,
    output logic [PoolLanes-1:0][PoolBW-1:0] pool_b_im,
    output logic                             pool_conj,
    output logic [ PoolTagW-1:0]             pool_tag,
    input  logic                             pool_rsp_valid,
    input  logic [ PoolTagW-1:0]             pool_rsp_tag,
    input  logic [PoolLanes-1:0][PoolPW-1:0] pool_rsp_re,
    input  logic [PoolLanes-1:0][PoolPW-1:0] pool_rsp_im,

    output logic           rsqrt_req_valid,
    input  logic           rsqrt_req_ready,
    output ilm_rsqrt_req_t rsqrt_req,
    input  logic           rsqrt_rsp_valid,
    input  ilm_rsqrt_rsp_t rsqrt_rsp,

    output logic                                                    out_valid,
    input  logic                                                    out_ready,
    output ilm_qr_header_t                                          out_header,
    output logic           [Layers-1:0][     Layers-1:0][2*QrW-1:0] out_rows,
    output logic                                                    out_select_valid,
    output logic           [  RowW-1:0]                             out_select,
    output logic           [Layers-1:0][      GainW-1:0]            out_gain,
    output logic           [Layers-1:0][    RowExpW-1:0]            out_row_exp,
    output logic           [Layers-1:0]                             out_live,
    output logic           [Layers-1:0][WeightMantW-1:0]            out_weight_mant,
    output logic           [Layers-1:0][            5:0]            out_weight_shift,

    output logic [IncW-1:0] sat_inc
);

  localparam int unsigned PsiW = 32;
  localparam int unsigned DotW = 2 * QrW + 2 + RowW + 1;
  localparam int unsigned IotaW = QrW + 1;
  localparam int unsigned MantW = 24;
  localparam int unsigned ShiftW = 7;
  localparam int unsigned Pairs = Layers * (Layers + 1) / 2;
  localparam int unsigned PairW = $clog2(Pairs + 1);
  localparam int unsigned SatW = $clog2(2 * Layers * Layers + 1);
  localparam int unsigned GainExpW = 3;

  typedef enum logic [2:0] {
    SEL_IDLE,
    SEL_PSI,
    SEL_PIVOT,
    SEL_RSQRT,
    SEL_IOTA,
    SEL_COEF,
    SEL_UPDATE,
    SEL_DONE
  } sel_state_e;

  typedef enum logic [1:0] {
    OP_PSI    = 2'd0,
    OP_IOTA   = 2'd1,
    OP_COEF   = 2'd2,
    OP_UPDATE = 2'd3
  } sel_op_e;

  typedef logic signed [PsiW-1:0] psi_t;

  function automatic logic [RowW-1:0] lowest(logic [Layers-1:0] mask);
    logic [RowW-1:0] index;
    index = '0;
    for (int row = Layers - 1; row >= 0; row--) begin
      if (mask[row]) begin
        index = RowW'(row);
      end
    end
    return index;
  endfunction

  function automatic logic [6:0] bit_length(logic [PoolPW-1:0] value);
    logic [6:0] length;
    length = '0;
    for (int pos = 0; pos < PoolPW; pos++) begin
      if (value[pos]) begin
        length = 7'(pos + 1);
      end
    end
    return length;
  endfunction

  // row and column of upper-triangle entry e, row by row
  function automatic logic [RowW-1:0] pair_row(int entry);
    int index;
    index = 0;
    for (int row = 0; row < Layers; row++) begin
      for (int col = row; col < Layers; col++) begin
        if (index == entry) begin
          return RowW'(row);
        end
        index++;
      end
    end
    return '0;
  endfunction

  function automatic logic [RowW-1:0] pair_col(int entry);
    int index;
    index = 0;
    for (int row = 0; row < Layers; row++) begin
      for (int col = row; col < Layers; col++) begin
        if (index == entry) begin
          return RowW'(col);
        end
        index++;
      end
    end
    return '0;
  endfunction

  // list gain exponent g, or 7 for an unbounded gain
  function automatic logic [GainExpW-1:0] gain_exp(logic [3:0] code, logic [3:0] list_size);
    logic [3:0] size;
    size = (list_size > 4'd8) ? 4'd8 : list_size;
    if (size <= 4'd1) begin
      return 3'd0;
    end
    if (size == 4'd2) begin
      return 3'd1;
    end
    if (code == ILM_MOD_QPSK) begin
      return (size == 4'd3) ? 3'd2 : 3'd7;
    end
    if (code >= ILM_MOD_QAM16 && code <= ILM_MOD_QAM256) begin
      return (size == 4'd8) ? 3'd3 : 3'd2;
    end
    return 3'd0;
  endfunction

  function automatic psi_t sat_psi(logic signed [PoolPW:0] value, output logic sat);
    sat = !(&value[PoolPW:PsiW-1] || ~|value[PoolPW:PsiW-1]);
    if (sat) begin
      return {value[PoolPW], {(PsiW - 1) {!value[PoolPW]}}};
    end
    return PsiW'(value);
  endfunction

  sel_state_e state;

  // job registers

  ilm_qr_header_t hdr;
  logic [Layers-1:0][Layers-1:0][2*QrW-1:0] rows;
  logic [Layers-1:0][GainW-1:0] pass_gain;
  logic [Layers-1:0][RowExpW-1:0] pass_row_exp;
  logic [Layers-1:0] pass_live;
  logic [Layers-1:0][WeightMantW-1:0] pass_weight_mant;
  logic [Layers-1:0][5:0] pass_weight_shift;
  logic active;

  // candidate k works on its own copy work[k] of the MSE matrix
  psi_t work_re[Layers][Layers][Layers];
  psi_t work_im[Layers][Layers][Layers];
  logic [Layers-1:0] left[Layers];
  logic [RowW-1:0] pivot[Layers];
  logic [PsiW-1:0] metric[Layers];
  logic [QrW-1:0] rsqrt_mant[Layers];
  logic signed [ExpW-1:0] rsqrt_exp[Layers];
  logic [IotaW-1:0] iota[Layers];
  logic signed [MantW-1:0] coef_re[Layers][Layers];
  logic signed [MantW-1:0] coef_im[Layers][Layers];
  logic [ShiftW-1:0] coef_shift[Layers][Layers];
  logic [Layers-1:0] candidates;
  logic [RowW-1:0] step;
  logic [PairW-1:0] pair;
  logic [RowW-1:0] cand;
  logic [Layers-1:0] todo;
  logic [RowW-1:0] request;
  logic requests_done;
  logic [Layers-1:0] answered;
  logic [5:0] outstanding;

  function automatic logic [Layers-1:0] job_rows(logic [LayerCntW-1:0] layers);
    logic [Layers-1:0] mask;
    for (int row = 0; row < Layers; row++) begin
      mask[row] = LayerCntW'(row) < layers;
    end
    return mask;
  endfunction

  function automatic logic selects(logic [1:0] mode, logic [3:0] list_size,
                                   logic [LayerCntW-1:0] layers, logic [QrW-1:0] sigma,
                                   logic [MaxLayers-1:0][ExpW-1:0] inv_r_exp);
    logic singular;
    singular = sigma == '0;
    for (int row = 0; row < Layers; row++) begin
      if (LayerCntW'(row) < layers && $signed(inv_r_exp[row]) >= 24) begin
        singular = 1'b1;
      end
    end
    return mode == ILM_MODE_CHASE && list_size >= 4'd2 && layers >= LayerCntW'(2) && !singular;
  endfunction

  assign in_ready = state == SEL_IDLE;

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      hdr <= in_header;
      rows <= in_rows;
      pass_gain <= in_gain;
      pass_row_exp <= in_row_exp;
      pass_live <= in_live;
      pass_weight_mant <= in_weight_mant;
      pass_weight_shift <= in_weight_shift;
    end
  end

  // pool requests

  logic [RowW-1:0] slot_row[Slots];
  logic [Slots-1:0] slot_used;
  logic [Layers-1:0] slot_rest;
  logic issue_ok;
  logic issue;
  sel_op_e issue_op;

  always_comb begin
    logic [Layers-1:0] rest;
    rest = todo;
    for (int slot = 0; slot < Slots; slot++) begin
      slot_row[slot]  = lowest(rest);
      slot_used[slot] = rest != '0;
      if (slot_used[slot]) begin
        rest = rest & ~(Layers'(1) << slot_row[slot]);
      end
    end
    slot_rest = rest;
  end

  logic [Slots*RowW-1:0] slot_rows;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      slot_rows[slot*RowW+:RowW] = slot_row[slot];
    end
  end

  always_comb begin
    issue_ok = 1'b0;
    issue_op = OP_PSI;
    case (state)
      SEL_PSI: begin
        issue_ok = 32'(pair) < Pairs;
        issue_op = OP_PSI;
      end
      SEL_IOTA: begin
        issue_ok = !requests_done;
        issue_op = OP_IOTA;
      end
      SEL_COEF: begin
        issue_ok = !requests_done;
        issue_op = OP_COEF;
      end
      SEL_UPDATE: begin
        issue_ok = !requests_done && todo != '0;
        issue_op = OP_UPDATE;
      end
      default: ;
    endcase
  end

  assign pool_req_valid = issue_ok;
  assign issue = pool_req_valid && pool_req_ready;
  assign pool_conj = issue_op == OP_PSI;

  // tag: operation, slots used, candidate, then the rows of an update or the first pair of an
  // MSE request
  logic [Slots*RowW-1:0] tag_low;

  always_comb begin
    case (issue_op)
      OP_PSI: tag_low = (Slots * RowW)'(pair);
      OP_UPDATE: tag_low = slot_rows;
      default: tag_low = '0;
    endcase
  end

  assign pool_tag = PoolTagW'({issue_op, slot_used, cand, tag_low});

  always_comb begin
    for (int lane = 0; lane < PoolLanes; lane++) begin
      pool_a_re[lane] = '0;
      pool_a_im[lane] = '0;
      pool_b_re[lane] = '0;
      pool_b_im[lane] = '0;
    end
    case (issue_op)
      OP_PSI: begin
        for (int slot = 0; slot < Slots; slot++) begin
          for (int col = 0; col < Layers; col++) begin
            logic [RowW-1:0] a_row;
            logic [RowW-1:0] b_row;
            a_row = pair_row(int'(pair) + slot);
            b_row = pair_col(int'(pair) + slot);
            if (32'(pair) + 32'(slot) < Pairs) begin
              pool_a_re[slot*Layers+col] = PoolAW'($signed(rows[a_row][col][QrW-1:0]));
              pool_a_im[slot*Layers+col] = PoolAW'($signed(rows[a_row][col][2*QrW-1:QrW]));
              pool_b_re[slot*Layers+col] = PoolBW'($signed(rows[b_row][col][QrW-1:0]));
              pool_b_im[slot*Layers+col] = PoolBW'($signed(rows[b_row][col][2*QrW-1:QrW]));
            end
          end
        end
      end
      OP_IOTA: begin
        for (int k = 0; k < Layers; k++) begin
          pool_a_re[k] = PoolAW'(rsqrt_mant[k]);
          pool_b_re[k] = PoolBW'(rsqrt_mant[k]);
        end
      end
      OP_COEF: begin
        for (int slot = 0; slot < Slots; slot++) begin
          for (int col = 0; col < Layers; col++) begin
            logic [RowW-1:0] k;
            k = cand + RowW'(slot);
            pool_a_re[slot*Layers+col] = PoolAW'(work_re[k][pivot[k]][col]);
            pool_a_im[slot*Layers+col] = PoolAW'(work_im[k][pivot[k]][col]);
            pool_b_re[slot*Layers+col] = PoolBW'(iota[k]);
          end
        end
      end
      default: begin
        for (int slot = 0; slot < Slots; slot++) begin
          for (int col = 0; col < Layers; col++) begin
            logic [RowW-1:0] i;
            i = slot_row[slot];
            pool_a_re[slot*Layers+col] = PoolAW'(work_re[cand][i][pivot[cand]]);
            pool_a_im[slot*Layers+col] = PoolAW'(work_im[cand][i][pivot[cand]]);
            pool_b_re[slot*Layers+col] = PoolBW'(coef_re[cand][col]);
            pool_b_im[slot*Layers+col] = PoolBW'(coef_im[cand][col]);
          end
        end
      end
    endcase
  end

  // responses

  localparam int unsigned CandLsb = Slots * RowW;
  localparam int unsigned UsedLsb = CandLsb + RowW;
  localparam int unsigned OpLsb = UsedLsb + Slots;

  sel_op_e rsp_op;
  logic [PairW-1:0] rsp_pair;
  logic [RowW-1:0] rsp_cand;
  logic [Slots-1:0] rsp_used;
  logic [RowW-1:0] rsp_row[Slots];

  assign rsp_op   = sel_op_e'(pool_rsp_tag[OpLsb+:2]);
  assign rsp_pair = pool_rsp_tag[PairW-1:0];
  assign rsp_cand = pool_rsp_tag[CandLsb+:RowW];
  assign rsp_used = pool_rsp_tag[UsedLsb+:Slots];

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      rsp_row[slot] = pool_rsp_tag[slot*RowW+:RowW];
    end
  end

  // first response stage: sums for the MSE matrix, rounding for coefficients and updates

  logic r1_valid;
  sel_op_e r1_op;
  logic [PairW-1:0] r1_pair;
  logic [RowW-1:0] r1_cand;
  logic [Slots-1:0] r1_used;
  logic [RowW-1:0] r1_row[Slots];
  logic signed [DotW-1:0] r1_sum_re[Slots];
  logic signed [DotW-1:0] r1_sum_im[Slots];
  logic signed [PoolPW-1:0] r1_re[PoolLanes];
  logic signed [PoolPW-1:0] r1_im[PoolLanes];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
    end else begin
      r1_valid <= pool_rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    r1_op   <= rsp_op;
    r1_pair <= rsp_pair;
    r1_cand <= rsp_cand;
    r1_used <= rsp_used;
    for (int slot = 0; slot < Slots; slot++) begin
      logic signed [DotW-1:0] acc_re;
      logic signed [DotW-1:0] acc_im;
      acc_re = '0;
      acc_im = '0;
      for (int col = 0; col < Layers; col++) begin
        acc_re += DotW'($signed(pool_rsp_re[slot*Layers+col]));
        acc_im += DotW'($signed(pool_rsp_im[slot*Layers+col]));
      end
      r1_sum_re[slot] <= acc_re;
      r1_sum_im[slot] <= acc_im;
      r1_row[slot] <= rsp_row[slot];
    end
    for (int lane = 0; lane < PoolLanes; lane++) begin
      logic [ShiftW-1:0] amount;
      logic signed [PoolPW:0] half;
      amount = coef_shift[rsp_cand][lane%Layers];
      if (amount > ShiftW'(PoolPW)) begin
        amount = ShiftW'(PoolPW);
      end
      half = (amount == '0) ? '0 : (PoolPW + 1)'(1) <<< (amount - 1'b1);
      if (rsp_op == OP_UPDATE) begin
        r1_re[lane] <= PoolPW'(((PoolPW + 1)'($signed(pool_rsp_re[lane])) + half) >>> amount);
        r1_im[lane] <= PoolPW'(((PoolPW + 1)'($signed(pool_rsp_im[lane])) + half) >>> amount);
      end else begin
        r1_re[lane] <= $signed(pool_rsp_re[lane]);
        r1_im[lane] <= $signed(pool_rsp_im[lane]);
      end
    end
  end

  // second response stage: write back

  // The candidate matrices are written entry by entry with constant indices, so that each entry
  // has one small select in front of it instead of a decoder per write.

  psi_t               psi_re    [Slots];
  psi_t               psi_im    [Slots];
  logic [   RowW-1:0] psi_row   [Slots];
  logic [   RowW-1:0] psi_col   [Slots];
  logic [  Slots-1:0] psi_valid;
  logic [2*Slots-1:0] psi_sat;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      logic signed [DotW:0] rounded_re;
      logic signed [DotW:0] rounded_im;
      logic sat_re;
      logic sat_im;
      psi_row[slot] = pair_row(int'(r1_pair) + slot);
      psi_col[slot] = pair_col(int'(r1_pair) + slot);
      rounded_re = ((DotW + 1)'(r1_sum_re[slot]) + (DotW + 1)'(1 << 13)) >>> 14;
      rounded_im = ((DotW + 1)'(r1_sum_im[slot]) + (DotW + 1)'(1 << 13)) >>> 14;
      psi_re[slot] = sat_psi((PoolPW + 1)'(rounded_re), sat_re);
      psi_im[slot] = sat_psi((PoolPW + 1)'(rounded_im), sat_im);
      if (psi_row[slot] == psi_col[slot]) begin
        psi_im[slot] = '0;
        sat_im = 1'b0;
      end
      psi_valid[slot] = 32'(r1_pair) + 32'(slot) < Pairs;
      psi_sat[2*slot+:2] = (psi_valid[slot] && LayerCntW'(psi_col[slot]) < hdr.job.layers)
          ? {sat_im, sat_re} : 2'b00;
    end
  end

  // updated entries of every slot's row, against the candidate's current values
  psi_t       slot_next_re[Slots][Layers];
  psi_t       slot_next_im[Slots][Layers];
  logic [1:0] slot_sat    [Slots][Layers];

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      for (int col = 0; col < Layers; col++) begin
        slot_next_re[slot][col] = sat_psi(
          (PoolPW + 1)'(work_re[r1_cand][r1_row[slot]][col])
            - (PoolPW + 1)'(r1_re[slot*Layers+col]),
          slot_sat[slot][col][0]
        );
        slot_next_im[slot][col] = sat_psi(
          (PoolPW + 1)'(work_im[r1_cand][r1_row[slot]][col])
            - (PoolPW + 1)'(r1_im[slot*Layers+col]),
          slot_sat[slot][col][1]
        );
      end
    end
  end

  // entry (i, j) of a request comes from the slot that carries row min(i, j), conjugated below
  // the diagonal
  logic [Layers-1:0] entry_hit[Layers];
  psi_t              entry_re [Layers] [Layers];
  psi_t              entry_im [Layers] [Layers];
  logic [       1:0] entry_sat[Layers] [Layers];

  always_comb begin
    for (int row = 0; row < Layers; row++) begin
      for (int col = 0; col < Layers; col++) begin
        entry_hit[row][col] = 1'b0;
        entry_re[row][col]  = '0;
        entry_im[row][col]  = '0;
        entry_sat[row][col] = '0;
        for (int slot = 0; slot < Slots; slot++) begin
          if (r1_op == OP_PSI && psi_valid[slot]
              && int'(psi_row[slot]) == ((row < col) ? row : col)
              && int'(psi_col[slot]) == ((row < col) ? col : row)) begin
            entry_hit[row][col] = 1'b1;
            entry_re[row][col]  = psi_re[slot];
            entry_im[row][col]  = (row <= col) ? psi_im[slot] : -psi_im[slot];
          end
          if (r1_op == OP_UPDATE && r1_used[slot]
              && int'(r1_row[slot]) == ((row < col) ? row : col)) begin
            entry_hit[row][col] = left[r1_cand][(row<col)?col : row] && candidates[r1_cand];
            entry_re[row][col] = slot_next_re[slot][(row<col)?col : row];
            entry_im[row][col] = (row == col) ? '0 : ((row < col) ?
                slot_next_im[slot][col] : -slot_next_im[slot][row]);
            if (row == col) begin
              entry_sat[row][col] = {1'b0, slot_sat[slot][col][0]};
            end else if (row < col) begin
              entry_sat[row][col] = slot_sat[slot][col];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < Layers; k++) begin
      for (int row = 0; row < Layers; row++) begin
        for (int col = 0; col < Layers; col++) begin
          if (r1_valid && entry_hit[row][col]
              && (r1_op == OP_PSI || (r1_op == OP_UPDATE && r1_cand == RowW'(k)))) begin
            work_re[k][row][col] <= entry_re[row][col];
            work_im[k][row][col] <= entry_im[row][col];
          end
        end
      end
    end
  end

  logic [2*Layers*Layers-1:0] write_sat;

  always_ff @(posedge clk) begin
    write_sat <= '0;
    if (r1_valid && r1_op == OP_PSI) begin
      write_sat[2*Slots-1:0] <= psi_sat;
    end
    if (r1_valid && r1_op == OP_UPDATE) begin
      for (int row = 0; row < Layers; row++) begin
        for (int col = 0; col < Layers; col++) begin
          if (entry_hit[row][col]) begin
            write_sat[2*(row*Layers+col)+:2] <= entry_sat[row][col];
          end
        end
      end
    end
    if (r1_valid && r1_op == OP_IOTA) begin
      for (int k = 0; k < Layers; k++) begin
        iota[k] <= IotaW'(($unsigned(r1_re[k]) + PoolPW'(1 << 23)) >> 24);
      end
    end
    if (r1_valid && r1_op == OP_COEF) begin
      for (int slot = 0; slot < Slots; slot++) begin
        for (int col = 0; col < Layers; col++) begin
          logic [RowW-1:0] k;
          logic [PoolPW-1:0] mag_re;
          logic [PoolPW-1:0] mag_im;
          logic [6:0] length;
          logic [6:0] drop;
          logic signed [9:0] shift;
          logic signed [PoolPW:0] round_half;
          k = r1_cand + RowW'(slot);
          mag_re = r1_re[slot*Layers+col] < 0 ? PoolPW'(-r1_re[slot*Layers+col])
              : PoolPW'(r1_re[slot*Layers+col]);
          mag_im = r1_im[slot*Layers+col] < 0 ? PoolPW'(-r1_im[slot*Layers+col])
              : PoolPW'(r1_im[slot*Layers+col]);
          length = bit_length((mag_re > mag_im) ? mag_re : mag_im);
          drop = (length > 7'd22) ? length - 7'd22 : '0;
          round_half = (drop == '0) ? '0 : (PoolPW + 1)'(1) <<< (drop - 1'b1);
          shift = 10'sd22 - 10'(2 * rsqrt_exp[k]) - 10'(drop);
          coef_re[k][col] <= MantW'(((PoolPW + 1)'(r1_re[slot*Layers+col]) + round_half) >>> drop);
          coef_im[k][col] <= MantW'(((PoolPW + 1)'(r1_im[slot*Layers+col]) + round_half) >>> drop);
          coef_shift[k][col] <= (shift < 0) ? '0 : ShiftW'(shift);
        end
      end
    end
  end

  // pivots of every candidate, and the metric so far

  logic [RowW-1:0] least_row[Layers];
  logic [PsiW-1:0] pivot_value[Layers];
  logic [GainExpW-1:0] cand_gain[Layers];

  always_comb begin
    for (int k = 0; k < Layers; k++) begin
      logic found;
      logic [RowW-1:0] best;
      logic [RowW-1:0] chosen;
      found = 1'b0;
      best  = '0;
      for (int row = 0; row < Layers; row++) begin
        if (left[k][row] && (!found || $signed(
                work_re[k][row][row]
            ) < $signed(
                work_re[k][best][best]
            ))) begin
          found = 1'b1;
          best  = RowW'(row);
        end
      end
      least_row[k] = best;
      chosen = (step == '0) ? RowW'(k) : best;
      pivot_value[k] = ($signed(work_re[k][chosen][chosen]) < 1) ? PsiW'(1) :
          PsiW'(work_re[k][chosen][chosen]);
      cand_gain[k] = gain_exp(hdr.job.layer_code[hdr.perm[k]], hdr.job.list_size);
    end
  end

  // pivot and metric of each candidate at a step: the metric takes the first pivot over the list
  // gain and every later pivot as it is

  logic [RowW-1:0] chosen_pivot[Layers];
  logic [PsiW-1:0] pivot_term  [Layers];
  logic [PsiW-1:0] metric_pivot[Layers];

  always_comb begin
    for (int k = 0; k < Layers; k++) begin
      chosen_pivot[k] = (step == '0) ? RowW'(k) : least_row[k];
      pivot_term[k]   = pivot_value[k];
      if (step == '0) begin
        pivot_term[k] = (cand_gain[k] == 3'd7) ? '0 : pivot_value[k] >> cand_gain[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == SEL_PIVOT) begin
      for (int k = 0; k < Layers; k++) begin
        pivot[k] <= chosen_pivot[k];
        metric_pivot[k] <= pivot_value[k];
        if (step == '0 || pivot_term[k] > metric[k]) begin
          metric[k] <= pivot_term[k];
        end
      end
    end
  end

  // reciprocal square roots of the pivots, one candidate per request

  assign rsqrt_req_valid = state == SEL_RSQRT && !requests_done;
  assign rsqrt_req.value = RsqrtInW'(metric_pivot[request]);
  assign rsqrt_req.tag   = RsqrtTagW'(request);

  always_ff @(posedge clk) begin
    if (rsqrt_rsp_valid) begin
      rsqrt_mant[RowW'(rsqrt_rsp.tag)] <= rsqrt_rsp.mant;
      rsqrt_exp[RowW'(rsqrt_rsp.tag)]  <= rsqrt_rsp.exponent;
    end
  end

  // control

  logic more_steps;

  always_comb begin
    more_steps = 1'b0;
    for (int k = 0; k < Layers; k++) begin
      logic [Layers-1:0] next_left;
      next_left = left[k] & ~(Layers'(1) << ((step == '0) ? RowW'(k) : least_row[k]));
      if (candidates[k] && next_left != '0) begin
        more_steps = 1'b1;
      end
    end
  end


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= SEL_IDLE;
      active <= 1'b0;
      step <= '0;
      pair <= '0;
      cand <= '0;
      todo <= '0;
      request <= '0;
      requests_done <= 1'b0;
      answered <= '0;
      outstanding <= '0;
      candidates <= '0;
      for (int k = 0; k < Layers; k++) begin
        left[k] <= '0;
      end
    end else begin
      outstanding <= outstanding + 6'(issue) - 6'(r1_valid);
      if (rsqrt_rsp_valid) begin
        answered[RowW'(rsqrt_rsp.tag)] <= 1'b1;
      end
      case (state)
        SEL_IDLE: begin
          if (in_valid) begin
            active <= selects(
                in_header.job.mode,
                in_header.job.list_size,
                in_header.job.layers,
                in_header.sigma,
                in_header.inv_r_exp
            );
            candidates <= job_rows(in_header.job.layers);
            for (int k = 0; k < Layers; k++) begin
              left[k] <= job_rows(in_header.job.layers);
            end
            pair <= '0;
            step <= '0;
            state <= selects(
                in_header.job.mode,
                in_header.job.list_size,
                in_header.job.layers,
                in_header.sigma,
                in_header.inv_r_exp
            ) ? SEL_PSI : SEL_DONE;
          end
        end
        SEL_PSI: begin
          if (issue) begin
            pair <= pair + PairW'(Slots);
          end
          if (32'(pair) >= Pairs && outstanding == '0 && !r1_valid) begin
            state <= SEL_PIVOT;
          end
        end
        SEL_PIVOT: begin
          for (int k = 0; k < Layers; k++) begin
            left[k] <= left[k] & ~(Layers'(1) << chosen_pivot[k]);
          end
          request <= '0;
          requests_done <= 1'b0;
          answered <= '0;
          state <= more_steps ? SEL_RSQRT : SEL_DONE;
        end
        SEL_RSQRT: begin
          if (rsqrt_req_valid && rsqrt_req_ready) begin
            request <= request + 1'b1;
            if (request == RowW'(Layers - 1)) begin
              requests_done <= 1'b1;
            end
          end
          if (requests_done && &answered) begin
            state <= SEL_IOTA;
            requests_done <= 1'b0;
          end
        end
        SEL_IOTA: begin
          if (issue) begin
            requests_done <= 1'b1;
          end
          if (requests_done && outstanding == '0 && !r1_valid) begin
            state <= SEL_COEF;
            cand <= '0;
            requests_done <= 1'b0;
          end
        end
        SEL_COEF: begin
          if (issue) begin
            cand <= cand + RowW'(Slots);
            if (32'(cand) + Slots >= Layers) begin
              requests_done <= 1'b1;
            end
          end
          if (requests_done && outstanding == '0 && !r1_valid) begin
            state <= SEL_UPDATE;
            cand <= '0;
            todo <= candidates[0] ? left[0] : '0;
            requests_done <= 1'b0;
          end
        end
        SEL_UPDATE: begin
          if (issue || todo == '0) begin
            todo <= slot_rest;
            if (slot_rest == '0) begin
              if (cand == RowW'(Layers - 1)) begin
                requests_done <= 1'b1;
              end else begin
                cand <= cand + 1'b1;
                todo <= candidates[cand+1'b1] ? left[cand+1'b1] : '0;
              end
            end
          end
          if (requests_done && outstanding == '0 && !r1_valid) begin
            state <= SEL_PIVOT;
            step <= step + 1'b1;
            requests_done <= 1'b0;
          end
        end
        SEL_DONE: begin
          if (out_ready) begin
            state <= SEL_IDLE;
          end
        end
        default: state <= SEL_IDLE;
      endcase
    end
  end

  // selected row: least metric over the job's candidates, lowest on a tie

  logic [RowW-1:0] chosen_row;

  always_comb begin
    logic found;
    found = 1'b0;
    chosen_row = '0;
    for (int k = 0; k < Layers; k++) begin
      if (candidates[k] && (!found || metric[k] < metric[chosen_row])) begin
        found = 1'b1;
        chosen_row = RowW'(k);
      end
    end
  end

  // saturation count

  logic [SatW-1:0] sat_count;

  always_comb begin
    sat_count = '0;
    for (int index = 0; index < 2 * Layers * Layers; index++) begin
      sat_count += SatW'(write_sat[index]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_inc <= '0;
    end else begin
      sat_inc <= IncW'(sat_count);
    end
  end

  // results

  assign out_valid = state == SEL_DONE;
  assign out_header = hdr;
  assign out_rows = rows;
  assign out_select_valid = active;
  assign out_select = chosen_row;
  assign out_gain = pass_gain;
  assign out_row_exp = pass_row_exp;
  assign out_live = pass_live;
  assign out_weight_mant = pass_weight_mant;
  assign out_weight_shift = pass_weight_shift;

`ifndef SYNTHESIS
  ilm_order_select_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_select
  ));
  ilm_order_select_pool_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pool_req_valid && !pool_req_ready |=> pool_req_valid);
`endif

endmodule
