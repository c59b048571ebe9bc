module ilm_order_stage
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    localparam int unsigned Layers = Cfg.layers,
    localparam int unsigned RowW = (Layers > 1) ? $clog2(Layers) : 1,
    localparam int unsigned GainW = 25,
    localparam int unsigned RowExpW = 12,
    localparam int unsigned MseW = 33,
    localparam int unsigned ModConstW = 24,
    localparam int unsigned XiW = 32,
    localparam int unsigned PoolLanes = (Cfg.order_detect_macs / Layers) * Layers,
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
    input  logic                                                    in_detect,
    input  logic                                                    in_singular,
    input  logic           [Layers-1:0][     Layers-1:0][2*QrW-1:0] in_rows,
    input  logic           [Layers-1:0][     Layers-1:0][2*XiW-1:0] in_xi,
    input  logic           [Layers-1:0][       MseW-1:0]            in_mse,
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

    output logic           [1:0] rsqrt_req_valid,
    input  logic           [1:0] rsqrt_req_ready,
    output ilm_rsqrt_req_t [1:0] rsqrt_req,
    input  logic           [1:0] rsqrt_rsp_valid,
    input  ilm_rsqrt_rsp_t       rsqrt_rsp,

    output logic                                                      out_valid,
    input  logic                                                      out_ready,
    output ilm_qr_header_t                                            out_header,
    output logic           [Layers-1:0][     Layers-1:0][  2*QrW-1:0] out_rows,
    output logic           [Layers-1:0][      GainW-1:0]              out_gain,
    output logic           [Layers-1:0][    RowExpW-1:0]              out_row_exp,
    output logic           [Layers-1:0]                               out_live,
    output logic           [Layers-1:0][WeightMantW-1:0]              out_weight_mant,
    output logic           [Layers-1:0][            5:0]              out_weight_shift,
    output logic           [Layers-1:0][     Layers-1:0][2*CoefW-1:0] out_feedback,
    output logic signed    [  ExpW-1:0]                               out_feedback_shift,

    output logic [IncW-1:0] sat_inc
);

  localparam int unsigned EtaW = 32;
  localparam int unsigned MseFracW = MseW - 1;
  localparam logic [MseW-1:0] MseOne = {1'b1, MseFracW'(0)};
  localparam int unsigned BitW = 6;
  localparam int unsigned MaxRight = EtaW + 1;
  localparam int unsigned MaxLeft = CoefW + 1;
  localparam logic signed [RowExpW-1:0] RightLimit = RowExpW'(MaxRight);
  localparam logic signed [RowExpW-1:0] LeftLimit = -RowExpW'(MaxLeft);
  localparam int unsigned FbSatW = $clog2(2 * Layers + 2);

  typedef enum logic [2:0] {
    STG_IDLE,
    STG_FEED,
    STG_WAIT,
    STG_GAIN,
    STG_SCALE,
    STG_TERM,
    STG_ROUND,
    STG_DONE
  } stg_state_e;

  typedef logic signed [EtaW-1:0] eta_t;

  // 1/sqrt(c_M) as J_M * 2^-j_M

  function automatic logic [ModConstW-1:0] inv_const(logic [3:0] code);
    case (code)
      ILM_MOD_QPSK: return ModConstW'(11863283);
      ILM_MOD_QAM16: return ModConstW'(10610843);
      ILM_MOD_QAM64: return ModConstW'(10355123);
      default: return ModConstW'(10294030);
    endcase
  endfunction

  function automatic logic [4:0] inv_exp(logic [3:0] code);
    case (code)
      ILM_MOD_QPSK: return 5'd24;
      ILM_MOD_QAM16: return 5'd25;
      ILM_MOD_QAM64: return 5'd26;
      default: return 5'd27;
    endcase
  endfunction

  // 1/c_M as V_M * 2^-v_M
  function automatic logic [ModConstW-1:0] recip_const(logic [3:0] code);
    case (code)
      ILM_MOD_QPSK: return ModConstW'(8388608);
      ILM_MOD_QAM16: return ModConstW'(13421773);
      ILM_MOD_QAM64: return ModConstW'(12782641);
      default: return ModConstW'(12632257);
    endcase
  endfunction

  function automatic logic [4:0] recip_exp(logic [3:0] code);
    case (code)
      ILM_MOD_QPSK: return 5'd24;
      ILM_MOD_QAM16: return 5'd27;
      ILM_MOD_QAM64: return 5'd29;
      default: return 5'd31;
    endcase
  endfunction

  function automatic logic [BitW-1:0] msb_index(logic [EtaW-1:0] value);
    logic [BitW-1:0] index;
    index = '0;
    for (int pos = 0; pos < EtaW; pos++) begin
      if (value[pos]) begin
        index = BitW'(pos);
      end
    end
    return index;
  endfunction

  function automatic eta_t round_24(logic [PoolPW-1:0] value);
    logic signed [PoolPW:0] wide;
    wide = (PoolPW + 1)'($signed(value)) + (PoolPW + 1)'(1 << 23);
    return EtaW'(wide >>> 24);
  endfunction

  stg_state_e                                              state;

  // job registers

  ilm_qr_header_t                                          hdr;
  logic                                                    detect;
  logic                                                    singular;
  logic           [Layers-1:0][     Layers-1:0][2*QrW-1:0] rows;
  logic           [Layers-1:0][     Layers-1:0][2*XiW-1:0] xi;
  logic           [Layers-1:0][       MseW-1:0]            mse;
  logic           [Layers-1:0][      GainW-1:0]            pass_gain;
  logic           [Layers-1:0][    RowExpW-1:0]            pass_row_exp;
  logic           [Layers-1:0]                             pass_live;
  logic           [Layers-1:0][WeightMantW-1:0]            pass_weight_mant;
  logic           [Layers-1:0][            5:0]            pass_weight_shift;

  assign in_ready = state == STG_IDLE;

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      hdr <= in_header;
      detect <= in_detect;
      singular <= in_singular;
      rows <= in_rows;
      xi <= in_xi;
      mse <= in_mse;
      pass_gain <= in_gain;
      pass_row_exp <= in_row_exp;
      pass_live <= in_live;
      pass_weight_mant <= in_weight_mant;
      pass_weight_shift <= in_weight_shift;
    end
  end

  logic work;
  assign work = detect && !singular;

  // stage weights and gains from the stage MSE

  logic                               weight_start;
  logic                               feed_valid;
  logic [  RowW-1:0]                  feed_row;
  logic                               weights_done;
  logic [Layers-1:0][      GainW-1:0] stage_gain;
  logic [Layers-1:0][    RowExpW-1:0] stage_row_exp;
  logic [Layers-1:0][WeightMantW-1:0] stage_weight_mant;
  logic [Layers-1:0][            5:0] stage_weight_shift;
  logic [Layers-1:0]                  stage_dead;
  logic                               weight_clamp;

  assign weight_start = state == STG_IDLE && in_valid && in_detect && !in_singular;
  assign feed_valid   = state == STG_FEED;

  ilm_order_weight #(
      .Cfg(Cfg)
  ) u_weight (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (weight_start),
      .header          (hdr),
      .singular        (singular),
      .direct          (1'b1),
      .direct_mse      (LayerCntW'(feed_row) < hdr.job.layers ? mse[feed_row] : MseOne),
      .norm_valid      (feed_valid),
      .norm_row        (feed_row),
      .norm_value      ('0),
      .norm_shift      ('0),
      .request_enable  (state == STG_FEED || state == STG_WAIT),
      .rsqrt_req_valid (rsqrt_req_valid[0]),
      .rsqrt_req_ready (rsqrt_req_ready[0]),
      .rsqrt_req       (rsqrt_req[0]),
      .rsqrt_rsp_valid (rsqrt_rsp_valid[0]),
      .rsqrt_rsp       (rsqrt_rsp),
      .done            (weights_done),
      .out_gain        (stage_gain),
      .out_row_exp     (stage_row_exp),
      .out_weight_mant (stage_weight_mant),
      .out_weight_shift(stage_weight_shift),
      .out_dead        (stage_dead),
      .clamp           (weight_clamp)
  );

  // reciprocal noise level

  logic                   sigma_sent;
  logic                   sigma_ready;
  logic        [ QrW-1:0] sigma_mant;
  logic signed [ExpW-1:0] sigma_exp;

  assign rsqrt_req_valid[1] = state == STG_FEED && !sigma_sent;
  assign rsqrt_req[1].value = RsqrtInW'(hdr.sigma) * RsqrtInW'(hdr.sigma);
  assign rsqrt_req[1].tag   = '0;

  always_ff @(posedge clk) begin
    if (rsqrt_rsp_valid[1]) begin
      sigma_mant <= rsqrt_rsp.mant;
      sigma_exp  <= rsqrt_rsp.exponent;
    end
  end

  // energy weights v = (1 - MSE) / c_M of the stages, formed while the stage weights are fed

  localparam int unsigned EnergyW = MseW + ModConstW;

  logic [            2:0] energy_valid;
  logic [       RowW-1:0] energy_row   [     3];
  logic [       MseW-1:0] energy_a;
  logic [  ModConstW-1:0] energy_b;
  logic [    EnergyW-1:0] energy_prod;
  logic [WeightMantW-1:0] energy_mant  [Layers];
  logic [            5:0] energy_shift [Layers];

  always_ff @(posedge clk) begin
    energy_a <= (LayerCntW'(feed_row) < hdr.job.layers) ? MseOne - mse[feed_row] : '0;
    energy_b <= recip_const(hdr.job.layer_code[hdr.perm[feed_row]]);
    energy_row[0] <= feed_row;
    energy_row[1] <= energy_row[0];
    energy_row[2] <= energy_row[1];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_valid <= '0;
    end else begin
      energy_valid <= {energy_valid[1:0], feed_valid};
    end
  end

  ilm_order_mult #(
      .AW     (MseW),
      .BW     (ModConstW),
      .ASigned(1'b0),
      .BSigned(1'b0)
  ) u_energy (
      .clk(clk),
      .a  (energy_a),
      .b  (energy_b),
      .p  (energy_prod)
  );

  // the mantissa takes the top 16 bits, rounded, and one bit less if rounding carries out
  always_ff @(posedge clk) begin
    logic [6:0] length;
    logic [6:0] amount;
    logic [WeightMantW:0] rounded;
    logic [6:0] shift;
    length = '0;
    for (int pos = 0; pos < EnergyW; pos++) begin
      if (energy_prod[pos]) begin
        length = 7'(pos + 1);
      end
    end
    amount = (length > 7'(WeightMantW)) ? length - 7'(WeightMantW) : '0;
    rounded = (WeightMantW + 1)'(((EnergyW + 1)'(energy_prod)
        + ((amount == '0) ? '0 : (EnergyW + 1)'(1) << (amount - 1'b1))) >> amount);
    shift = 7'd48 + 7'(recip_exp(hdr.job.layer_code[hdr.perm[energy_row[2]]])) - length;
    if (energy_valid[2]) begin
      if (rounded[WeightMantW]) begin
        energy_mant[energy_row[2]]  <= {1'b1, (WeightMantW - 1)'(0)};
        energy_shift[energy_row[2]] <= 6'(shift - 1'b1);
      end else begin
        energy_mant[energy_row[2]]  <= WeightMantW'(rounded);
        energy_shift[energy_row[2]] <= 6'(shift);
      end
    end
  end

  // pool requests: the filter gains, then the feedback terms one stage per request in two passes

  logic [RowW-1:0] issue_stage;
  logic issue_hold;
  logic issue_ok;
  logic issue;

  assign issue_ok = state == STG_GAIN || state == STG_SCALE || state == STG_TERM;
  assign pool_req_valid = issue_ok && !issue_hold;
  assign issue = pool_req_valid && pool_req_ready;
  assign pool_conj = 1'b0;
  assign pool_tag = PoolTagW'({state == STG_TERM, issue_stage});

  logic signed [EtaW-1:0] scaled_re[Layers][Layers];
  logic signed [EtaW-1:0] scaled_im[Layers][Layers];

  always_comb begin
    for (int lane = 0; lane < PoolLanes; lane++) begin
      pool_a_re[lane] = '0;
      pool_a_im[lane] = '0;
      pool_b_re[lane] = '0;
      pool_b_im[lane] = '0;
    end
    for (int col = 0; col < Layers; col++) begin
      case (state)
        STG_GAIN: begin
          pool_a_re[col] = PoolAW'(stage_gain[col]);
          pool_b_re[col] = PoolBW'(sigma_mant);
        end
        STG_SCALE: begin
          if (col < int'(issue_stage)) begin
            pool_a_re[col] = PoolAW'($signed(xi[issue_stage][col][XiW-1:0]));
            pool_a_im[col] = PoolAW'($signed(xi[issue_stage][col][2*XiW-1:XiW]));
          end
          pool_b_re[col] = PoolBW'(stage_gain[issue_stage]);
        end
        default: begin
          pool_a_re[col] = PoolAW'(scaled_re[issue_stage][col]);
          pool_a_im[col] = PoolAW'(scaled_im[issue_stage][col]);
          pool_b_re[col] = PoolBW'(inv_const(hdr.job.layer_code[hdr.perm[col]]));
        end
      endcase
    end
  end

  // products back

  logic [GainW-1:0] filter_gain[Layers];
  eta_t eta_re[Layers][Layers];
  eta_t eta_im[Layers][Layers];
  logic rsp_term;
  logic [RowW-1:0] rsp_stage;

  assign rsp_term  = pool_rsp_tag[RowW];
  assign rsp_stage = pool_rsp_tag[RowW-1:0];

  always_ff @(posedge clk) begin
    if (pool_rsp_valid) begin
      for (int col = 0; col < Layers; col++) begin
        if (state == STG_GAIN) begin
          filter_gain[col] <= GainW'(($unsigned(pool_rsp_re[col]) + PoolPW'(1 << 23)) >> 24);
        end else if (!rsp_term) begin
          scaled_re[rsp_stage][col] <= round_24(pool_rsp_re[col]);
          scaled_im[rsp_stage][col] <= round_24(pool_rsp_im[col]);
        end else begin
          eta_re[rsp_stage][col] <= round_24(pool_rsp_re[col]);
          eta_im[rsp_stage][col] <= round_24(pool_rsp_im[col]);
        end
      end
    end
  end

  // term exponents and the feedback shift

  logic [Layers-1:0] stage_live;
  logic signed [RowExpW-1:0] term_exp[Layers][Layers];

  always_comb begin
    for (int stage = 0; stage < Layers; stage++) begin
      stage_live[stage] = work && !stage_dead[stage];
      for (int col = 0; col < Layers; col++) begin
        term_exp[stage][col] = $signed(stage_row_exp[stage]) + RowExpW'($signed(hdr.exponent)) +
            RowExpW'(12) - RowExpW'(inv_exp(hdr.job.layer_code[hdr.perm[col]]));
      end
    end
  end

  logic top_any;
  logic signed [RowExpW-1:0] top_exp;
  logic [RowW-1:0] round_stage;
  logic round_pass;

  always_ff @(posedge clk) begin
    if (state == STG_WAIT) begin
      top_any <= 1'b0;
      top_exp <= '0;
    end else if (state == STG_ROUND && round_pass == 1'b0) begin
      logic any;
      logic signed [RowExpW-1:0] best;
      any  = top_any;
      best = top_exp;
      for (int col = 0; col < Layers; col++) begin
        logic [EtaW-1:0] mag_re;
        logic [EtaW-1:0] mag_im;
        logic [EtaW-1:0] mag;
        logic signed [RowExpW-1:0] candidate;
        mag_re = eta_re[round_stage][col] < 0 ? EtaW'(-eta_re[round_stage][col])
            : EtaW'(eta_re[round_stage][col]);
        mag_im = eta_im[round_stage][col] < 0 ? EtaW'(-eta_im[round_stage][col])
            : EtaW'(eta_im[round_stage][col]);
        mag = (mag_re > mag_im) ? mag_re : mag_im;
        candidate = RowExpW'(msb_index(mag)) + term_exp[round_stage][col];
        if (col < int'(round_stage) && stage_live[round_stage] && stage_live[col] && mag != '0
            && (!any || candidate > best)) begin
          any  = 1'b1;
          best = candidate;
        end
      end
      top_any <= any;
      top_exp <= best;
    end
  end

  logic signed [ExpW-1:0] feedback_shift;
  logic shift_clamp;

  always_comb begin
    shift_clamp = 1'b0;
    feedback_shift = ExpW'(top_exp);
    if (!top_any) begin
      feedback_shift = '0;
    end else if (top_exp > RowExpW'(127)) begin
      feedback_shift = ExpW'(127);
      shift_clamp = 1'b1;
    end else if (top_exp < -RowExpW'(128)) begin
      feedback_shift = ExpW'(-128);
      shift_clamp = 1'b1;
    end
  end

  // feedback terms, one stage per cycle once the shift is known

  function automatic logic [CoefW-1:0] round_term(eta_t value, logic signed [RowExpW-1:0] amount,
                                                  output logic sat);
    logic signed [EtaW+MaxLeft:0] wide;
    logic signed [EtaW+MaxLeft:0] half;
    half = '0;
    if (amount > RightLimit) begin
      wide = '0;
    end else if (amount > 0) begin
      half = (EtaW + MaxLeft + 1)'(1) <<< (amount - 1);
      wide = ((EtaW + MaxLeft + 1)'(value) + half) >>> amount;
    end else if (amount < LeftLimit) begin
      wide = (value == '0) ? '0 : (value < 0 ? -(EtaW + MaxLeft + 1)'(1) <<< (EtaW + MaxLeft - 1)
          : (EtaW + MaxLeft + 1)'(1) <<< (EtaW + MaxLeft - 1));
    end else begin
      wide = (EtaW + MaxLeft + 1)'(value) <<< (-amount);
    end
    sat = !(&wide[EtaW+MaxLeft:CoefW-1] || ~|wide[EtaW+MaxLeft:CoefW-1]);
    if (sat) begin
      return {wide[EtaW+MaxLeft], {(CoefW - 1) {!wide[EtaW+MaxLeft]}}};
    end
    return CoefW'(wide);
  endfunction

  logic [Layers-1:0][Layers-1:0][2*CoefW-1:0] feedback;
  logic [2*Layers-1:0] term_sat;

  always_ff @(posedge clk) begin
    term_sat <= '0;
    if (state == STG_IDLE && in_valid) begin
      feedback <= '0;
    end
    if (state == STG_ROUND && round_pass) begin
      for (int col = 0; col < Layers; col++) begin
        logic sat_re;
        logic sat_im;
        logic [CoefW-1:0] term_re;
        logic [CoefW-1:0] term_im;
        logic signed [RowExpW-1:0] amount;
        amount  = RowExpW'(feedback_shift) - RowExpW'(16) - term_exp[round_stage][col];
        term_re = round_term(eta_re[round_stage][col], amount, sat_re);
        term_im = round_term(eta_im[round_stage][col], amount, sat_im);
        if (col < int'(round_stage) && stage_live[round_stage] && stage_live[col]) begin
          feedback[round_stage][col] <= {term_im, term_re};
          term_sat[2*col+:2] <= {sat_im, sat_re};
        end else if (col == int'(round_stage) && stage_live[round_stage]) begin
          feedback[round_stage][col] <= (2 * CoefW)'({energy_shift[col], energy_mant[col]});
        end else begin
          feedback[round_stage][col] <= '0;
        end
      end
    end
  end

  // control

  logic [3:0] outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= STG_IDLE;
      feed_row <= '0;
      issue_stage <= '0;
      issue_hold <= 1'b0;
      round_stage <= '0;
      round_pass <= 1'b0;
      outstanding <= '0;
      sigma_sent <= 1'b0;
      sigma_ready <= 1'b0;
    end else begin
      outstanding <= outstanding + 4'(issue) - 4'(pool_rsp_valid);
      if (rsqrt_req_valid[1] && rsqrt_req_ready[1]) begin
        sigma_sent <= 1'b1;
      end
      if (rsqrt_rsp_valid[1]) begin
        sigma_ready <= 1'b1;
      end
      case (state)
        STG_IDLE: begin
          if (in_valid) begin
            feed_row <= '0;
            sigma_sent <= 1'b0;
            sigma_ready <= 1'b0;
            state <= (in_detect && !in_singular) ? STG_FEED : STG_DONE;
          end
        end
        STG_FEED: begin
          feed_row <= feed_row + 1'b1;
          if (feed_row == RowW'(Layers - 1)) begin
            state <= STG_WAIT;
          end
        end
        STG_WAIT: begin
          if (weights_done && sigma_ready && sigma_sent) begin
            state <= STG_GAIN;
            issue_hold <= 1'b0;
          end
        end
        STG_GAIN: begin
          if (issue) begin
            issue_hold <= 1'b1;
          end
          if (issue_hold && outstanding == '0) begin
            state <= STG_SCALE;
            issue_stage <= '0;
            issue_hold <= 1'b0;
          end
        end
        STG_SCALE, STG_TERM: begin
          if (issue) begin
            issue_stage <= issue_stage + 1'b1;
            if (issue_stage == RowW'(Layers - 1)) begin
              issue_hold <= 1'b1;
            end
          end
          if (issue_hold && outstanding == '0) begin
            issue_stage <= '0;
            issue_hold  <= 1'b0;
            if (state == STG_SCALE) begin
              state <= STG_TERM;
            end else begin
              state <= STG_ROUND;
              round_stage <= '0;
              round_pass <= 1'b0;
            end
          end
        end
        STG_ROUND: begin
          round_stage <= round_stage + 1'b1;
          if (round_stage == RowW'(Layers - 1)) begin
            round_stage <= '0;
            round_pass  <= 1'b1;
            if (round_pass) begin
              state <= STG_DONE;
            end
          end
        end
        STG_DONE: begin
          if (out_ready) begin
            state <= STG_IDLE;
          end
        end
        default: state <= STG_IDLE;
      endcase
    end
  end

  // saturation count

  logic [FbSatW-1:0] sat_count;

  always_comb begin
    sat_count = FbSatW'(weight_clamp);
    if (state == STG_ROUND && round_pass && round_stage == '0) begin
      sat_count += FbSatW'(shift_clamp);
    end
    for (int index = 0; index < 2 * Layers; index++) begin
      sat_count += FbSatW'(term_sat[index]);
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

  assign out_valid = state == STG_DONE;
  assign out_header = hdr;
  assign out_rows = rows;
  assign out_feedback = feedback;
  assign out_feedback_shift = work ? feedback_shift : '0;

  always_comb begin
    for (int stage = 0; stage < Layers; stage++) begin
      if (!detect) begin
        out_gain[stage] = pass_gain[stage];
        out_row_exp[stage] = pass_row_exp[stage];
        out_live[stage] = pass_live[stage];
        out_weight_mant[stage] = pass_weight_mant[stage];
        out_weight_shift[stage] = pass_weight_shift[stage];
      end else begin
        out_gain[stage] = filter_gain[stage];
        out_row_exp[stage] = stage_row_exp[stage] + RowExpW'(2) + RowExpW'(sigma_exp);
        out_live[stage] = stage_live[stage];
        out_weight_mant[stage] = stage_live[stage] ? stage_weight_mant[stage] : '0;
        out_weight_shift[stage] = stage_live[stage] ? stage_weight_shift[stage] : '0;
      end
    end
  end

`ifndef SYNTHESIS
  ilm_order_stage_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_feedback
  ));
  ilm_order_stage_pool_order :
  assert property (@(posedge clk) disable iff (!rst_n) pool_rsp_valid |-> outstanding != '0);
`endif

endmodule
