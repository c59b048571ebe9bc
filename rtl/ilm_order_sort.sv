module ilm_order_sort
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    localparam int unsigned Layers = Cfg.layers,
    localparam int unsigned RowW = (Layers > 1) ? $clog2(Layers) : 1,
    localparam int unsigned GainW = 25,
    localparam int unsigned RowExpW = 12,
    localparam int unsigned MseW = 33,
    localparam int unsigned XiW = 32,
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
    input  logic                                                    in_select_valid,
    input  logic           [  RowW-1:0]                             in_select,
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
    // verilator lint_off UNUSEDSIGNAL
    // one request is in flight at a time, so the tag is not needed
    input  ilm_rsqrt_rsp_t rsqrt_rsp,
    // verilator lint_on UNUSEDSIGNAL

    output logic                                                    out_valid,
    input  logic                                                    out_ready,
    output ilm_qr_header_t                                          out_header,
    output logic                                                    out_detect,
    output logic                                                    out_singular,
    output logic           [Layers-1:0][     Layers-1:0][2*QrW-1:0] out_rows,
    output logic           [Layers-1:0][     Layers-1:0][2*XiW-1:0] out_xi,
    output logic           [Layers-1:0][       MseW-1:0]            out_mse,
    output logic           [Layers-1:0][      GainW-1:0]            out_gain,
    output logic           [Layers-1:0][    RowExpW-1:0]            out_row_exp,
    output logic           [Layers-1:0]                             out_live,
    output logic           [Layers-1:0][WeightMantW-1:0]            out_weight_mant,
    output logic           [Layers-1:0][            5:0]            out_weight_shift,

    output logic [IncW-1:0] sat_inc
);

  localparam int unsigned NormW = 2 * QrW + 1 + RowW + 1;
  localparam int unsigned DotW = 2 * QrW + 2 + RowW + 1;
  localparam int unsigned IotaW = QrW + 2;
  localparam int unsigned XW = DotW + IotaW;
  localparam int unsigned MantW = 24;
  localparam int unsigned ShiftW = 7;
  localparam int unsigned UpdateRows = Slots / 2;
  localparam int unsigned SatW = $clog2(4 * UpdateRows * Layers + 2);

  typedef enum logic [2:0] {
    SRT_IDLE,
    SRT_NORM,
    SRT_PICK,
    SRT_DOT,
    SRT_COEF,
    SRT_UPDATE,
    SRT_DONE
  } srt_state_e;

  typedef enum logic [1:0] {
    OP_NORM   = 2'd0,
    OP_DOT    = 2'd1,
    OP_UPDATE = 2'd2
  } srt_op_e;

  typedef logic signed [QrW-1:0] qword_t;
  typedef logic signed [XiW-1:0] xword_t;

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

  function automatic logic [6:0] bit_length(logic [XW-1:0] value);
    logic [6:0] length;
    length = '0;
    for (int pos = 0; pos < XW; pos++) begin
      if (value[pos]) begin
        length = 7'(pos + 1);
      end
    end
    return length;
  endfunction

  srt_state_e                                   state;

  // job registers

  ilm_qr_header_t                               hdr;
  logic                                         detect;
  logic                                         singular;
  logic                                         select_valid;
  logic           [  RowW-1:0]                  select_row;
  logic           [Layers-1:0][      GainW-1:0] gain;
  logic           [Layers-1:0][    RowExpW-1:0] row_exp;
  logic           [Layers-1:0]                  live;
  logic           [Layers-1:0][WeightMantW-1:0] weight_mant;
  logic           [Layers-1:0][            5:0] weight_shift;
  qword_t                                       om_re        [Layers] [Layers];
  qword_t                                       om_im        [Layers] [Layers];
  xword_t                                       xi_re        [Layers] [Layers];
  xword_t                                       xi_im        [Layers] [Layers];
  logic           [ NormW-1:0]                  norm         [Layers];
  logic signed    [  DotW-1:0]                  dot_re       [Layers];
  logic signed    [  DotW-1:0]                  dot_im       [Layers];
  logic signed    [ MantW-1:0]                  coef_re      [Layers];
  logic signed    [ MantW-1:0]                  coef_im      [Layers];
  logic           [ShiftW-1:0]                  coef_shift   [Layers];
  logic           [  RowW-1:0]                  pivot        [Layers];
  logic           [  MseW-1:0]                  mse          [Layers];
  logic           [Layers-1:0]                  remaining;
  logic           [Layers-1:0]                  todo;
  logic           [  RowW-1:0]                  step;
  logic           [  RowW-1:0]                  current;
  logic           [ IotaW-1:0]                  iota;
  logic signed    [  ExpW-1:0]                  iota_exp;
  logic                                         iota_ready;
  logic                                         rsqrt_wait;
  logic           [       5:0]                  outstanding;

  function automatic logic job_singular(logic [QrW-1:0] sigma, logic [LayerCntW-1:0] layers,
                                        logic [MaxLayers-1:0][ExpW-1:0] inv_r_exp);
    logic found;
    found = sigma == '0;
    for (int row = 0; row < Layers; row++) begin
      if (LayerCntW'(row) < layers && $signed(inv_r_exp[row]) >= 24) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  function automatic logic [Layers-1:0] job_rows(logic [LayerCntW-1:0] layers);
    logic [Layers-1:0] mask;
    for (int row = 0; row < Layers; row++) begin
      mask[row] = LayerCntW'(row) < layers;
    end
    return mask;
  endfunction

  assign in_ready = state == SRT_IDLE;

  // pivot: least norm among the remaining rows, lowest row on a tie

  logic [RowW-1:0] least_row;

  always_comb begin
    logic found;
    found = 1'b0;
    least_row = '0;
    for (int row = 0; row < Layers; row++) begin
      if (remaining[row] && (!found || norm[row] < norm[least_row])) begin
        found = 1'b1;
        least_row = RowW'(row);
      end
    end
  end

  logic [  RowW-1:0] pick_row;
  logic [ NormW-1:0] pick_norm;
  logic [Layers-1:0] after_pick;

  assign pick_row   = (step == '0 && select_valid) ? select_row : least_row;
  assign pick_norm  = norm[pick_row];
  assign after_pick = remaining & ~(Layers'(1) << pick_row);

  logic [NormW-1:0] pick_rounded;
  assign pick_rounded = (pick_norm + NormW'(1 << 11)) >> 12;

  // pool requests: norms and dots take one row per slot, an update takes two slots per row,
  // the row and its feedback row

  logic    [ RowW-1:0] slot_row  [Slots];
  logic    [Slots-1:0] slot_used;
  logic                issue_ok;
  srt_op_e             issue_op;

  always_comb begin
    issue_op = OP_NORM;
    issue_ok = 1'b0;
    case (state)
      SRT_NORM: begin
        issue_op = OP_NORM;
        issue_ok = todo != '0;
      end
      SRT_DOT: begin
        issue_op = OP_DOT;
        issue_ok = todo != '0;
      end
      SRT_UPDATE: begin
        issue_op = OP_UPDATE;
        issue_ok = todo != '0;
      end
      default: ;
    endcase
  end

  always_comb begin
    logic [Layers-1:0] rest;
    int unsigned per_request;
    rest = todo;
    per_request = (issue_op == OP_UPDATE) ? UpdateRows : Slots;
    for (int slot = 0; slot < Slots; slot++) begin
      slot_row[slot]  = lowest(rest);
      slot_used[slot] = 32'(slot) < per_request && rest != '0;
      if (slot_used[slot]) begin
        rest = rest & ~(Layers'(1) << slot_row[slot]);
      end
    end
  end

  logic [Slots*RowW-1:0] slot_rows;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      slot_rows[slot*RowW+:RowW] = slot_row[slot];
    end
  end

  assign pool_req_valid = issue_ok;
  assign pool_conj = issue_op != OP_UPDATE;
  assign pool_tag = PoolTagW'({issue_op, slot_used, slot_rows});

  always_comb begin
    for (int lane = 0; lane < PoolLanes; lane++) begin
      pool_a_re[lane] = '0;
      pool_a_im[lane] = '0;
      pool_b_re[lane] = '0;
      pool_b_im[lane] = '0;
    end
    for (int slot = 0; slot < Slots; slot++) begin
      for (int col = 0; col < Layers; col++) begin
        case (issue_op)
          OP_UPDATE: begin
            if (slot % 2 == 0) begin
              pool_a_re[slot*Layers+col] = PoolAW'(om_re[current][col]);
              pool_a_im[slot*Layers+col] = PoolAW'(om_im[current][col]);
            end else begin
              pool_a_re[slot*Layers+col] = PoolAW'(xi_re[current][col]);
              pool_a_im[slot*Layers+col] = PoolAW'(xi_im[current][col]);
            end
            pool_b_re[slot*Layers+col] = PoolBW'(coef_re[slot_row[slot/2]]);
            pool_b_im[slot*Layers+col] = PoolBW'(coef_im[slot_row[slot/2]]);
          end
          OP_DOT: begin
            pool_a_re[slot*Layers+col] = PoolAW'(om_re[slot_row[slot]][col]);
            pool_a_im[slot*Layers+col] = PoolAW'(om_im[slot_row[slot]][col]);
            pool_b_re[slot*Layers+col] = PoolBW'(om_re[current][col]);
            pool_b_im[slot*Layers+col] = PoolBW'(om_im[current][col]);
          end
          default: begin
            pool_a_re[slot*Layers+col] = PoolAW'(om_re[slot_row[slot]][col]);
            pool_a_im[slot*Layers+col] = PoolAW'(om_im[slot_row[slot]][col]);
            pool_b_re[slot*Layers+col] = PoolBW'(om_re[slot_row[slot]][col]);
            pool_b_im[slot*Layers+col] = PoolBW'(om_im[slot_row[slot]][col]);
          end
        endcase
      end
    end
  end

  logic issue;
  logic [Layers-1:0] issued_rows;

  assign issue = pool_req_valid && pool_req_ready;

  always_comb begin
    issued_rows = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (slot_used[slot]) begin
        issued_rows = issued_rows | (Layers'(1) << slot_row[slot]);
      end
    end
  end

  // responses: sums for norms and dots, rounding for updates

  srt_op_e rsp_op;
  logic [Slots-1:0] rsp_used;
  logic [RowW-1:0] rsp_row[Slots];

  assign rsp_op   = srt_op_e'(pool_rsp_tag[Slots*RowW+Slots+:2]);
  assign rsp_used = pool_rsp_tag[Slots*RowW+:Slots];

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      rsp_row[slot] = pool_rsp_tag[slot*RowW+:RowW];
    end
  end

  logic sum_valid;
  srt_op_e sum_op;
  logic [Slots-1:0] sum_used;
  logic [RowW-1:0] sum_row[Slots];
  logic signed [DotW-1:0] sum_re[Slots];
  logic signed [DotW-1:0] sum_im[Slots];

  always_ff @(posedge clk) begin
    sum_op   <= rsp_op;
    sum_used <= rsp_used;
    for (int slot = 0; slot < Slots; slot++) begin
      logic signed [DotW-1:0] acc_re;
      logic signed [DotW-1:0] acc_im;
      acc_re = '0;
      acc_im = '0;
      for (int col = 0; col < Layers; col++) begin
        acc_re += DotW'($signed(pool_rsp_re[slot*Layers+col]));
        acc_im += DotW'($signed(pool_rsp_im[slot*Layers+col]));
      end
      sum_re[slot]  <= acc_re;
      sum_im[slot]  <= acc_im;
      sum_row[slot] <= rsp_row[slot];
    end
  end

  // update rounding, first stage: add half and shift

  logic upd_valid;
  logic [UpdateRows-1:0] upd_used;
  logic [RowW-1:0] upd_row[UpdateRows];
  logic signed [PoolPW-1:0] upd_re[PoolLanes];
  logic signed [PoolPW-1:0] upd_im[PoolLanes];

  always_ff @(posedge clk) begin
    for (int row = 0; row < UpdateRows; row++) begin
      logic [ShiftW-1:0] amount;
      logic signed [PoolPW:0] half;
      upd_row[row]  <= rsp_row[row];
      upd_used[row] <= rsp_used[row];
      amount = coef_shift[rsp_row[row]];
      if (amount > ShiftW'(PoolPW)) begin
        amount = ShiftW'(PoolPW);
      end
      half = (amount == '0) ? '0 : (PoolPW + 1)'(1) <<< (amount - 1'b1);
      for (int lane = 2 * row * Layers; lane < 2 * (row + 1) * Layers; lane++) begin
        upd_re[lane] <= PoolPW'(((PoolPW + 1)'($signed(pool_rsp_re[lane])) + half) >>> amount);
        upd_im[lane] <= PoolPW'(((PoolPW + 1)'($signed(pool_rsp_im[lane])) + half) >>> amount);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
      upd_valid <= 1'b0;
    end else begin
      sum_valid <= pool_rsp_valid && rsp_op != OP_UPDATE;
      upd_valid <= pool_rsp_valid && rsp_op == OP_UPDATE;
    end
  end

  // update write-back, second stage: subtract and saturate

  function automatic qword_t sat_q(logic signed [PoolPW:0] value, output logic sat);
    sat = !(&value[PoolPW:QrW-1] || ~|value[PoolPW:QrW-1]);
    if (sat) begin
      return {value[PoolPW], {(QrW - 1) {!value[PoolPW]}}};
    end
    return QrW'(value);
  endfunction

  function automatic xword_t sat_x(logic signed [PoolPW:0] value, output logic sat);
    sat = !(&value[PoolPW:XiW-1] || ~|value[PoolPW:XiW-1]);
    if (sat) begin
      return {value[PoolPW], {(XiW - 1) {!value[PoolPW]}}};
    end
    return XiW'(value);
  endfunction

  logic [UpdateRows*4*Layers-1:0] upd_sat;

  always_ff @(posedge clk) begin
    upd_sat <= '0;
    for (int row = 0; row < UpdateRows; row++) begin
      if (upd_valid && upd_used[row]) begin
        for (int col = 0; col < Layers; col++) begin
          logic [3:0] sat;
          om_re[upd_row[row]][col] <= sat_q(
              (PoolPW + 1)'(om_re[upd_row[row]][col]) - (PoolPW + 1)'(upd_re[2*row*Layers+col]),
              sat[0]
          );
          om_im[upd_row[row]][col] <= sat_q(
              (PoolPW + 1)'(om_im[upd_row[row]][col]) - (PoolPW + 1)'(upd_im[2*row*Layers+col]),
              sat[1]
          );
          xi_re[upd_row[row]][col] <= sat_x(
              (PoolPW + 1)'(xi_re[upd_row[row]][col]) - (PoolPW + 1)'(upd_re[(2*row+1)*Layers+col]),
              sat[2]
          );
          xi_im[upd_row[row]][col] <= sat_x(
              (PoolPW + 1)'(xi_im[upd_row[row]][col]) - (PoolPW + 1)'(upd_im[(2*row+1)*Layers+col]),
              sat[3]
          );
          upd_sat[(row*Layers+col)*4+:4] <= sat;
        end
      end
    end
    if (state == SRT_IDLE && in_valid) begin
      for (int row = 0; row < Layers; row++) begin
        for (int col = 0; col < Layers; col++) begin
          om_re[row][col] <= in_rows[row][col][QrW-1:0];
          om_im[row][col] <= in_rows[row][col][2*QrW-1:QrW];
          xi_re[row][col] <= (row == col) ? XiW'(1 << 16) : '0;
          xi_im[row][col] <= '0;
        end
      end
    end
  end

  // norms and dot products

  always_ff @(posedge clk) begin
    if (sum_valid) begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (sum_used[slot]) begin
          if (sum_op == OP_NORM) begin
            norm[sum_row[slot]] <= NormW'(sum_re[slot]);
          end else begin
            dot_re[sum_row[slot]] <= sum_re[slot];
            dot_im[sum_row[slot]] <= sum_im[slot];
          end
        end
      end
    end
  end

  // projection coefficients: iota = rnd(m^2, 24) first, then x = d * iota for each row

  logic coef_issue;
  logic iota_issue;
  logic [RowW-1:0] coef_row;
  logic [2:0] coef_pipe_valid;
  logic [2:0] coef_pipe_iota;
  logic [RowW-1:0] coef_pipe_row[3];
  logic signed [DotW-1:0] mult_a_re;
  logic signed [DotW-1:0] mult_a_im;
  logic [IotaW-1:0] mult_b;
  logic [DotW+IotaW-1:0] mult_re;
  logic [DotW+IotaW-1:0] mult_im;
  logic [QrW-1:0] rsqrt_mant;
  logic rsqrt_mant_valid;

  assign coef_row   = lowest(todo);
  assign coef_issue = state == SRT_COEF && todo != '0;
  assign iota_issue = rsqrt_mant_valid;

  always_ff @(posedge clk) begin
    if (iota_issue) begin
      mult_a_re <= DotW'(rsqrt_mant);
      mult_a_im <= '0;
      mult_b <= IotaW'(rsqrt_mant);
    end else begin
      mult_a_re <= dot_re[coef_row];
      mult_a_im <= dot_im[coef_row];
      mult_b <= iota;
    end
    coef_pipe_row[0] <= coef_row;
    coef_pipe_row[1] <= coef_pipe_row[0];
    coef_pipe_row[2] <= coef_pipe_row[1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_pipe_valid <= '0;
      coef_pipe_iota  <= '0;
    end else begin
      coef_pipe_valid <= {coef_pipe_valid[1:0], coef_issue || iota_issue};
      coef_pipe_iota  <= {coef_pipe_iota[1:0], iota_issue};
    end
  end

  ilm_order_mult #(
      .AW(DotW),
      .BW(IotaW),
      .BSigned(1'b0)
  ) u_coef_re (
      .clk(clk),
      .a  (mult_a_re),
      .b  (mult_b),
      .p  (mult_re)
  );

  ilm_order_mult #(
      .AW(DotW),
      .BW(IotaW),
      .BSigned(1'b0)
  ) u_coef_im (
      .clk(clk),
      .a  (mult_a_im),
      .b  (mult_b),
      .p  (mult_im)
  );

  // mantissa and shift of each coefficient

  logic coef_sat;

  always_ff @(posedge clk) begin
    logic signed [XW-1:0] x_re;
    logic signed [XW-1:0] x_im;
    logic [XW-1:0] mag_re;
    logic [XW-1:0] mag_im;
    logic [6:0] length;
    logic [6:0] drop;
    logic signed [9:0] shift;
    logic signed [XW:0] half;
    x_re   = $signed(mult_re);
    x_im   = $signed(mult_im);
    mag_re = x_re < 0 ? XW'(-x_re) : XW'(x_re);
    mag_im = x_im < 0 ? XW'(-x_im) : XW'(x_im);
    length = bit_length((mag_re > mag_im) ? mag_re : mag_im);
    drop   = (length > 7'd22) ? length - 7'd22 : '0;
    half   = (drop == '0) ? '0 : (XW + 1)'(1) <<< (drop - 1'b1);
    shift  = 10'sd22 - 10'(2 * iota_exp) - 10'(drop);
    coef_sat <= 1'b0;
    if (coef_pipe_valid[2] && coef_pipe_iota[2]) begin
      iota <= IotaW'(($unsigned(mult_re) + (DotW + IotaW)'(1 << 23)) >> 24);
    end
    if (coef_pipe_valid[2] && !coef_pipe_iota[2]) begin
      coef_re[coef_pipe_row[2]] <= MantW'(((XW + 1)'(x_re) + half) >>> drop);
      coef_im[coef_pipe_row[2]] <= MantW'(((XW + 1)'(x_im) + half) >>> drop);
      if (shift < 0) begin
        coef_shift[coef_pipe_row[2]] <= '0;
        coef_sat <= 1'b1;
      end else begin
        coef_shift[coef_pipe_row[2]] <= ShiftW'(shift);
      end
    end
  end

  // reciprocal square root of the pivot norm

  logic rsqrt_sent;

  assign rsqrt_req_valid = rsqrt_wait && !rsqrt_sent;
  assign rsqrt_req.value = RsqrtInW'(norm[current]);
  assign rsqrt_req.tag   = '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsqrt_mant_valid <= 1'b0;
    end else begin
      rsqrt_mant_valid <= rsqrt_rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rsqrt_rsp_valid) begin
      rsqrt_mant <= rsqrt_rsp.mant;
      iota_exp   <= rsqrt_rsp.exponent;
    end
  end

  // control

  logic [5:0] issue_count;
  logic [5:0] retire_count;
  logic update_retire;

  assign issue_count = issue ? 6'd1 : 6'd0;
  assign update_retire = upd_valid;
  assign retire_count = 6'(sum_valid) + 6'(update_retire) + 6'(coef_pipe_valid[2] && !coef_pipe_iota[2]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= SRT_IDLE;
      todo <= '0;
      remaining <= '0;
      step <= '0;
      current <= '0;
      outstanding <= '0;
      rsqrt_wait <= 1'b0;
      rsqrt_sent <= 1'b0;
      iota_ready <= 1'b0;
    end else begin
      outstanding <= outstanding + issue_count + 6'(coef_issue) - retire_count;
      if (issue) begin
        todo <= todo & ~issued_rows;
      end
      if (coef_issue) begin
        todo <= todo & ~(Layers'(1) << coef_row);
      end
      if (rsqrt_req_valid && rsqrt_req_ready) begin
        rsqrt_sent <= 1'b1;
      end
      if (coef_pipe_valid[2] && coef_pipe_iota[2]) begin
        iota_ready <= 1'b1;
      end
      case (state)
        SRT_IDLE: begin
          if (in_valid) begin
            step <= '0;
            remaining <= job_rows(in_header.job.layers);
            todo <= job_rows(in_header.job.layers);
            if (in_header.job.mode != ILM_MODE_DF && in_header.job.mode != ILM_MODE_CHASE
                || job_singular(
                    in_header.sigma, in_header.job.layers, in_header.inv_r_exp
                )) begin
              state <= SRT_DONE;
            end else begin
              state <= SRT_NORM;
            end
          end
        end
        SRT_NORM: begin
          if (todo == '0 && outstanding == '0 && !issue) begin
            state <= SRT_PICK;
          end
        end
        SRT_PICK: begin
          pivot[step] <= pick_row;
          mse[step] <= (pick_rounded > NormW'(64'h1_0000_0000)) ? MseW'(64'h1_0000_0000)
              : MseW'(pick_rounded);
          remaining <= after_pick;
          current <= pick_row;
          step <= step + 1'b1;
          if (after_pick == '0) begin
            state <= SRT_DONE;
          end else if (pick_norm != '0) begin
            state <= SRT_DOT;
            todo <= after_pick;
            rsqrt_wait <= 1'b1;
            rsqrt_sent <= 1'b0;
            iota_ready <= 1'b0;
          end
        end
        SRT_DOT: begin
          if (todo == '0 && outstanding == '0 && !issue && iota_ready) begin
            state <= SRT_COEF;
            todo <= remaining;
            rsqrt_wait <= 1'b0;
          end
        end
        SRT_COEF: begin
          if (todo == '0 && outstanding == '0 && !coef_issue) begin
            state <= SRT_UPDATE;
            todo  <= remaining;
          end
        end
        SRT_UPDATE: begin
          if (todo == '0 && outstanding == '0 && !issue) begin
            state <= SRT_NORM;
            todo  <= remaining;
          end
        end
        SRT_DONE: begin
          if (out_ready) begin
            state <= SRT_IDLE;
          end
        end
        default: state <= SRT_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == SRT_IDLE && in_valid) begin
      hdr <= in_header;
      detect <= in_header.job.mode == ILM_MODE_DF || in_header.job.mode == ILM_MODE_CHASE;
      singular <= job_singular(in_header.sigma, in_header.job.layers, in_header.inv_r_exp);
      select_valid <= in_select_valid && in_header.job.mode == ILM_MODE_CHASE;
      select_row <= in_select;
      gain <= in_gain;
      row_exp <= in_row_exp;
      live <= in_live;
      weight_mant <= in_weight_mant;
      weight_shift <= in_weight_shift;
    end
  end

  // saturation count

  logic [SatW-1:0] sat_count;

  always_comb begin
    sat_count = SatW'(coef_sat);
    for (int index = 0; index < 4 * UpdateRows * Layers; index++) begin
      sat_count += SatW'(upd_sat[index]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_inc <= '0;
    end else begin
      sat_inc <= IncW'(sat_count);
    end
  end

  // results in stage order

  logic detect_out;

  assign detect_out = detect && !singular;
  assign out_valid = state == SRT_DONE;
  assign out_detect = detect;
  assign out_singular = singular;
  assign out_gain = gain;
  assign out_row_exp = row_exp;
  assign out_live = live;
  assign out_weight_mant = weight_mant;
  assign out_weight_shift = weight_shift;

  always_comb begin
    out_header = hdr;
    if (detect_out) begin
      out_header.perm = '0;
    end
    for (int stage = 0; stage < Layers; stage++) begin
      logic [RowW-1:0] row;
      row = detect_out ? pivot[stage] : RowW'(stage);
      if (detect_out && LayerCntW'(stage) < hdr.job.layers) begin
        out_header.perm[stage] = hdr.perm[row];
      end
      out_mse[stage] = mse[stage];
      for (int col = 0; col < Layers; col++) begin
        out_rows[stage][col] = {om_im[row][col], om_re[row][col]};
        out_xi[stage][col]   = '0;
        if (col < stage) begin
          out_xi[stage][col] = {xi_im[row][pivot[col]], xi_re[row][pivot[col]]};
        end
      end
    end
  end

`ifndef SYNTHESIS
  ilm_order_sort_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_rows
  ));
  ilm_order_sort_pool_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pool_req_valid && !pool_req_ready |=> pool_req_valid);
  ilm_order_sort_rsqrt_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rsqrt_rsp_valid |-> rsqrt_wait);
`endif

endmodule
