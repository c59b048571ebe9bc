module ilm_chase_stage
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter int unsigned Stage = 1,
    parameter int unsigned Slots = 3,
    parameter int unsigned HoldW = Cfg.layers * 2 * ZPartW,
    localparam int unsigned Layers = Cfg.layers,
    localparam int unsigned LayerW = layer_w(Cfg),
    localparam int unsigned RowWords = ws_row_words(Cfg),
    localparam int unsigned SlotW = $clog2(Slots),
    localparam int unsigned Lanes = CandLanes,
    localparam int unsigned XW = 2 * LevelW,
    localparam int unsigned ZW = 2 * ZPartW
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // words of this stage's feedback row, written into the slot of their group
    input logic [RowWords-1:0] row_write,
    input logic [   SlotW-1:0] row_slot,
    // a stage keeps the terms before its own layer and its energy weight
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [   WordW-1:0] row_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // decisions, one pair of candidates per cycle, with the group terms of their slot
    input  logic                                               in_valid,
    input  logic        [             1:0]                     in_pair,
    input  logic        [       SlotW-1:0]                     in_slot,
    input  logic        [       Lanes-1:0]                     in_active,
    input  logic        [       Lanes-1:0][Layers-1:0][XW-1:0] in_x,
    input  logic        [             3:0]                     in_code,
    input  logic        [ WeightMantW-1:0]                     in_mant,
    input  logic        [WeightShiftW-1:0]                     in_shift,
    input  logic        [      LayerW-1:0]                     in_select,
    input  logic signed [        ExpW-1:0]                     in_feedback_shift,
    input  logic                                               in_live,
    output logic                                               out_valid,
    output logic        [             1:0]                     out_pair,
    output logic        [       SlotW-1:0]                     out_slot,
    output logic        [       Lanes-1:0]                     out_active,
    output logic        [       Lanes-1:0][Layers-1:0][XW-1:0] out_x,

    // costs, ten cycles behind the decisions
    input  logic [Lanes-1:0][ CostW-1:0]         tail_cost_in,
    input  logic [Lanes-1:0]                     tail_sat_in,
    input  logic [Lanes-1:0][Layers-1:0][ZW-1:0] tail_u_in,
    output logic [Lanes-1:0][ CostW-1:0]         tail_cost_out,
    output logic [Lanes-1:0]                     tail_sat_out,
    output logic [Lanes-1:0][Layers-1:0][ZW-1:0] tail_u_out,

    // combiner outputs of the vector, held for its four pairs
    input  logic [HoldW-1:0] hold_in,
    output logic [HoldW-1:0] hold_out
);

  localparam int unsigned ProdW = CoefW + LevelW;
  localparam int unsigned TermW = ProdW + 1;
  localparam int unsigned SumW = TermW + $clog2(Layers) + 1;
  localparam int unsigned RightMax = SumW - 1;
  localparam int unsigned LeftMax = ZPartW + 1;
  localparam int unsigned CancelW = ZPartW + 3;
  localparam int unsigned AmountW = 6;
  localparam int unsigned FeedbackFracW = 16;
  localparam int unsigned ErrW = ZPartW + 1;
  localparam int unsigned SquareW = 2 * ZPartW;
  localparam int unsigned DistW = SquareW + 1;
  localparam int unsigned MetricW = DistW + WeightMantW - (2 * ZFracW - CostFracW) + 1;
  localparam int unsigned TotalW = MetricW + 2;
  localparam int unsigned TailDelay = 3;
  localparam int unsigned UDelay = 6;
  localparam int unsigned LiveDelay = 7;
  localparam int unsigned Terms = (Stage == 0) ? 1 : Stage;
  // partial sums of at most four products each, and never fewer than two
  localparam int unsigned Parts = (Terms > 8) ? (Terms + 3) / 4 : 2;
  localparam int unsigned RecW = 2 * CoefW;
  localparam logic signed [TotalW-1:0] CostHigh = TotalW'(2 ** (CostW - 1) - 1);
  localparam logic signed [TotalW-1:0] CostLow = -TotalW'(2 ** (CostW - 1));

  if (Stage == 0 || Stage >= Layers) begin : g_bad_stage
    $error("ilm_chase_stage: stage must be 1 to Layers - 1");
  end

  function automatic logic [LevelW-1:0] top_level(logic [3:0] code);
    case (code)
      ILM_MOD_QAM16: return LevelW'(3);
      ILM_MOD_QAM64: return LevelW'(7);
      ILM_MOD_QAM256: return LevelW'(15);
      default: return LevelW'(1);
    endcase
  endfunction

  // nearest level, ties to the lower one, clamped to the constellation
  function automatic logic signed [LevelW-1:0] slice(logic signed [ZPartW-1:0] value,
                                                     logic [LevelW-1:0] top);
    logic signed [ZPartW+1:0] up;
    logic signed [ZPartW+1:0] level;
    up = (($signed((ZPartW + 2)'(value)) + (ZPartW + 2)'(2 ** (ZFracW + 1) - 1)) >>> (ZFracW + 1));
    level = 2 * up - 1;
    if (level > $signed((ZPartW + 2)'(top))) begin
      return top;
    end else if (level < -$signed((ZPartW + 2)'(top))) begin
      return -top;
    end
    return LevelW'(level);
  endfunction

  // feedback terms and energy weight of each slot

  logic [Terms-1:0][RecW-1:0] feedback[Slots];
  logic [EnergyWeightW-1:0] energy[Slots];

  always_ff @(posedge clk) begin
    for (int t = 0; t < Terms; t++) begin
      if (row_write[t/WordEntries]) begin
        feedback[row_slot][t] <= row_data[(t%WordEntries)*RecW+:RecW];
      end
    end
    if (row_write[Stage/WordEntries]) begin
      energy[row_slot] <= row_data[(Stage%WordEntries)*RecW+:EnergyWeightW];
    end
  end

  logic [Terms-1:0][RecW-1:0] use_feedback;
  logic [EnergyWeightW-1:0] use_energy;

  assign use_feedback = feedback[in_slot];
  assign use_energy   = energy[in_slot];

  // products of the feedback terms and the earlier decisions

  logic                                               valid_1;
  logic        [             1:0]                     pair_1;
  logic        [       SlotW-1:0]                     slot_1;
  logic        [       Lanes-1:0]                     active_1;
  logic        [       Lanes-1:0][Layers-1:0][XW-1:0] x_1;
  logic signed [       TermW-1:0]                     prod_re        [Lanes][Terms];
  logic signed [       TermW-1:0]                     prod_im        [Lanes][Terms];
  logic signed [        SumW-1:0]                     half_1;
  logic        [     AmountW-1:0]                     right_1;
  logic        [     AmountW-1:0]                     left_1;
  logic        [      LayerW-1:0]                     select_1;
  logic        [      LevelW-1:0]                     top_1;
  logic        [ WeightMantW-1:0]                     mant_1;
  logic        [ WeightMantW-1:0]                     energy_mant_1;
  logic        [WeightShiftW-1:0]                     energy_shift_1;
  logic        [WeightShiftW-1:0]                     shift_1;
  logic                                               live_1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_1 <= 1'b0;
    end else begin
      valid_1 <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    logic signed [ExpW:0] amount;
    pair_1   <= in_pair;
    slot_1   <= in_slot;
    active_1 <= in_active;
    x_1      <= in_x;
    for (int m = 0; m < Lanes; m++) begin
      for (int t = 0; t < Terms; t++) begin
        logic signed [TermW-1:0] fb_re;
        logic signed [TermW-1:0] fb_im;
        logic signed [TermW-1:0] x_re;
        logic signed [TermW-1:0] x_im;
        fb_re = TermW'($signed(use_feedback[t][CoefW-1:0]));
        fb_im = TermW'($signed(use_feedback[t][2*CoefW-1:CoefW]));
        x_re  = TermW'($signed(in_x[m][t][LevelW-1:0]));
        x_im  = TermW'($signed(in_x[m][t][XW-1:LevelW]));
        prod_re[m][t] <= fb_re * x_re - fb_im * x_im;
        prod_im[m][t] <= fb_re * x_im + fb_im * x_re;
      end
    end

    // the cancellation is rnd(P, 4 - s_B), a left shift when that is negative
    amount = (ExpW + 1)'(FeedbackFracW - ZFracW) - (ExpW + 1)'(in_feedback_shift);
    half_1  <= '0;
    right_1 <= '0;
    left_1  <= '0;
    if (amount > 0) begin
      // past RightMax every sum rounds to zero, as it does at RightMax
      if (amount >= (ExpW + 1)'(RightMax)) begin
        right_1 <= AmountW'(RightMax);
        half_1  <= SumW'(1) << (RightMax - 1);
      end else begin
        right_1 <= AmountW'(amount);
        half_1  <= SumW'(1) << (amount - 1);
      end
    end else begin
      left_1 <= (-amount > (ExpW + 1)'(LeftMax)) ? AmountW'(LeftMax) : AmountW'(-amount);
    end
    select_1 <= in_select;
    top_1    <= top_level(in_code);
    mant_1   <= in_mant;
    energy_mant_1 <= use_energy[WeightMantW-1:0];
    energy_shift_1 <= use_energy[EnergyWeightW-1:WeightMantW];
    shift_1  <= in_shift;
    live_1   <= in_live;
  end

  // partial sums, the first with the rounding half

  logic                                               valid_2;
  logic        [             1:0]                     pair_2;
  logic        [       SlotW-1:0]                     slot_2;
  logic        [       Lanes-1:0]                     active_2;
  logic        [       Lanes-1:0][Layers-1:0][XW-1:0] x_2;
  logic signed [        SumW-1:0]                     part_re_2      [Lanes][Parts];
  logic signed [        SumW-1:0]                     part_im_2      [Lanes][Parts];
  logic        [     AmountW-1:0]                     right_2;
  logic        [     AmountW-1:0]                     left_2;
  logic        [      LayerW-1:0]                     select_2;
  logic        [      LevelW-1:0]                     top_2;
  logic        [ WeightMantW-1:0]                     mant_2;
  logic        [ WeightMantW-1:0]                     energy_mant_2;
  logic        [WeightShiftW-1:0]                     energy_shift_2;
  logic        [WeightShiftW-1:0]                     shift_2;
  logic                                               live_2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_2 <= 1'b0;
    end else begin
      valid_2 <= valid_1;
    end
  end

  always_ff @(posedge clk) begin
    pair_2   <= pair_1;
    slot_2   <= slot_1;
    active_2 <= active_1;
    x_2      <= x_1;
    for (int m = 0; m < Lanes; m++) begin
      for (int h = 0; h < Parts; h++) begin
        logic signed [SumW-1:0] acc_re;
        logic signed [SumW-1:0] acc_im;
        acc_re = (h == 0) ? half_1 : '0;
        acc_im = (h == 0) ? half_1 : '0;
        for (int t = h; t < Terms; t += Parts) begin
          acc_re = acc_re + SumW'(prod_re[m][t]);
          acc_im = acc_im + SumW'(prod_im[m][t]);
        end
        part_re_2[m][h] <= acc_re;
        part_im_2[m][h] <= acc_im;
      end
    end
    right_2  <= right_1;
    left_2   <= left_1;
    select_2 <= select_1;
    top_2    <= top_1;
    mant_2   <= mant_1;
    energy_mant_2 <= energy_mant_1;
    energy_shift_2 <= energy_shift_1;
    shift_2  <= shift_1;
    live_2   <= live_1;
  end

  // vector holder, loaded as the first pair reaches the cancellation

  always_ff @(posedge clk) begin
    if (valid_1 && pair_1 == 2'd0) begin
      hold_out <= hold_in;
    end
  end

  // cancellation term, aligned to z and saturated to CancelW, which is wide enough that a
  // saturated term still saturates u the same way

  function automatic logic signed [CancelW-1:0] align(
      logic signed [SumW-1:0] sum, logic [AmountW-1:0] right, logic [AmountW-1:0] left);
    logic signed [SumW+LeftMax-1:0] wide;
    logic signed [SumW+LeftMax-1:0] limit;
    wide  = $signed((SumW + LeftMax)'(sum >>> right)) <<< left;
    limit = (SumW + LeftMax)'(1) <<< (CancelW - 1);
    if (wide >= limit) begin
      return {1'b0, {(CancelW - 1) {1'b1}}};
    end else if (wide < -limit) begin
      return {1'b1, {(CancelW - 1) {1'b0}}};
    end
    return CancelW'(wide);
  endfunction

  function automatic logic [ZPartW:0] subtract(logic signed [ZPartW-1:0] z,
                                               logic signed [CancelW-1:0] cancel);
    logic signed [CancelW:0] diff;
    diff = $signed((CancelW + 1)'(z)) - $signed((CancelW + 1)'(cancel));
    if (diff > $signed((CancelW + 1)'(2 ** (ZPartW - 1) - 1))) begin
      return {1'b1, 1'b0, {(ZPartW - 1) {1'b1}}};
    end else if (diff < -$signed((CancelW + 1)'(2 ** (ZPartW - 1)))) begin
      return {1'b1, 1'b1, {(ZPartW - 1) {1'b0}}};
    end
    return {1'b0, diff[ZPartW-1:0]};
  endfunction

  logic                                               valid_3;
  logic        [             1:0]                     pair_3;
  logic        [       SlotW-1:0]                     slot_3;
  logic        [       Lanes-1:0]                     active_3;
  logic        [       Lanes-1:0][Layers-1:0][XW-1:0] x_3;
  logic signed [     CancelW-1:0]                     cancel_re_3    [Lanes];
  logic signed [     CancelW-1:0]                     cancel_im_3    [Lanes];
  logic        [          ZW-1:0]                     z_3;
  logic        [      LevelW-1:0]                     top_3;
  logic        [ WeightMantW-1:0]                     mant_3;
  logic        [ WeightMantW-1:0]                     energy_mant_3;
  logic        [WeightShiftW-1:0]                     energy_shift_3;
  logic        [WeightShiftW-1:0]                     shift_3;
  logic                                               live_3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_3 <= 1'b0;
    end else begin
      valid_3 <= valid_2;
    end
  end

  always_ff @(posedge clk) begin
    pair_3   <= pair_2;
    slot_3   <= slot_2;
    active_3 <= active_2;
    x_3      <= x_2;
    for (int m = 0; m < Lanes; m++) begin
      logic signed [SumW-1:0] sum_re;
      logic signed [SumW-1:0] sum_im;
      sum_re = '0;
      sum_im = '0;
      for (int h = 0; h < Parts; h++) begin
        sum_re = sum_re + part_re_2[m][h];
        sum_im = sum_im + part_im_2[m][h];
      end
      cancel_re_3[m] <= align(sum_re, right_2, left_2);
      cancel_im_3[m] <= align(sum_im, right_2, left_2);
    end
    z_3 <= (32'(select_2) < Layers) ? hold_out[select_2*ZW+:ZW] : '0;
    top_3 <= top_2;
    mant_3 <= mant_2;
    energy_mant_3 <= energy_mant_2;
    energy_shift_3 <= energy_shift_2;
    shift_3 <= shift_2;
    live_3 <= live_2;
  end

  // u and slicing

  logic signed [LevelW-1:0] x_re_4  [Lanes];
  logic signed [LevelW-1:0] x_im_4  [Lanes];
  logic signed [ZPartW-1:0] u_re_4  [Lanes];
  logic signed [ZPartW-1:0] u_im_4  [Lanes];
  logic        [ Lanes-1:0] u_sat_4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_3;
    end
  end

  always_ff @(posedge clk) begin
    out_pair   <= pair_3;
    out_slot   <= slot_3;
    out_active <= active_3;
    for (int m = 0; m < Lanes; m++) begin
      logic [ZPartW:0] u_re;
      logic [ZPartW:0] u_im;
      logic signed [LevelW-1:0] re;
      logic signed [LevelW-1:0] im;
      u_re = subtract(z_3[ZPartW-1:0], cancel_re_3[m]);
      u_im = subtract(z_3[ZW-1:ZPartW], cancel_im_3[m]);
      re   = live_3 ? slice(u_re[ZPartW-1:0], top_3) : '0;
      im   = live_3 ? slice(u_im[ZPartW-1:0], top_3) : '0;
      u_re_4[m]  <= u_re[ZPartW-1:0];
      u_im_4[m]  <= u_im[ZPartW-1:0];
      u_sat_4[m] <= u_re[ZPartW] || u_im[ZPartW];
      x_re_4[m]  <= re;
      x_im_4[m]  <= im;
      for (int t = 0; t < Layers; t++) begin
        out_x[m][t] <= (t == Stage) ? {im, re} : x_3[m][t];
      end
    end
  end

  // stage metric

  function automatic logic [SquareW-1:0] square(logic signed [ErrW-1:0] value);
    logic signed [SquareW:0] wide;
    wide = (SquareW + 1)'(value);
    return SquareW'(wide * wide);
  endfunction

  logic signed [        ErrW-1:0] err_re_5      [Lanes];
  logic signed [        ErrW-1:0] err_im_5      [Lanes];
  logic signed [        ErrW-1:0] own_re_5      [Lanes];
  logic signed [        ErrW-1:0] own_im_5      [Lanes];
  logic        [     SquareW-1:0] square_re_6   [Lanes];
  logic        [     SquareW-1:0] square_im_6   [Lanes];
  logic        [     SquareW-1:0] energy_re_6   [Lanes];
  logic        [     SquareW-1:0] energy_im_6   [Lanes];
  logic        [       DistW-1:0] dist_7        [Lanes];
  logic        [       DistW-1:0] energy_7      [Lanes];
  logic        [ WeightMantW-1:0] mant_d        [    4];
  logic        [WeightShiftW-1:0] shift_d       [    4];
  logic        [ WeightMantW-1:0] energy_mant_d [    4];
  logic        [WeightShiftW-1:0] energy_shift_d[    4];

  always_ff @(posedge clk) begin
    for (int m = 0; m < Lanes; m++) begin
      err_re_5[m] <= ErrW'(u_re_4[m]) - (ErrW'(x_re_4[m]) <<< ZFracW);
      err_im_5[m] <= ErrW'(u_im_4[m]) - (ErrW'(x_im_4[m]) <<< ZFracW);
      own_re_5[m] <= ErrW'(u_re_4[m]);
      own_im_5[m] <= ErrW'(u_im_4[m]);
      square_re_6[m] <= square(err_re_5[m]);
      square_im_6[m] <= square(err_im_5[m]);
      energy_re_6[m] <= square(own_re_5[m]);
      energy_im_6[m] <= square(own_im_5[m]);
      dist_7[m] <= DistW'(square_re_6[m]) + DistW'(square_im_6[m]);
      energy_7[m] <= DistW'(energy_re_6[m]) + DistW'(energy_im_6[m]);
    end
    mant_d[0] <= mant_3;
    shift_d[0] <= shift_3;
    energy_mant_d[0] <= energy_mant_3;
    energy_shift_d[0] <= energy_shift_3;
    for (int j = 1; j < 4; j++) begin
      mant_d[j] <= mant_d[j-1];
      shift_d[j] <= shift_d[j-1];
      energy_mant_d[j] <= energy_mant_d[j-1];
      energy_shift_d[j] <= energy_shift_d[j-1];
    end
  end

  logic [MetricW-1:0] metric[Lanes];
  logic [MetricW-1:0] energy_metric[Lanes];

  for (genvar m = 0; m < Lanes; m++) begin : g_metric
    ilm_chase_metric u_metric (
        .clk         (clk),
        .distance    (dist_7[m]),
        .weight_mant (mant_d[3]),
        .weight_shift(shift_d[3]),
        .metric      (metric[m])
    );

    ilm_chase_metric u_energy (
        .clk         (clk),
        .distance    (energy_7[m]),
        .weight_mant (energy_mant_d[3]),
        .weight_shift(energy_shift_d[3]),
        .metric      (energy_metric[m])
    );
  end

  // live flag and u in step with the metric

  logic [LiveDelay-1:0]                    live_u;
  logic [   UDelay-1:0][Lanes-1:0][ZW-1:0] u_delay;
  logic [   UDelay-1:0][Lanes-1:0]         sat_delay;

  always_ff @(posedge clk) begin
    live_u[0] <= live_3;
    for (int j = 1; j < LiveDelay; j++) begin
      live_u[j] <= live_u[j-1];
    end
    for (int m = 0; m < Lanes; m++) begin
      u_delay[0][m]   <= {u_im_4[m], u_re_4[m]};
      sat_delay[0][m] <= u_sat_4[m];
    end
    for (int j = 1; j < UDelay; j++) begin
      u_delay[j]   <= u_delay[j-1];
      sat_delay[j] <= sat_delay[j-1];
    end
  end

  // cost, clamped at both ends

  logic [TailDelay:0][Lanes-1:0][ CostW-1:0]         cost_q;
  logic [TailDelay:0][Lanes-1:0]                     sat_q;
  logic [TailDelay:0][Lanes-1:0][Layers-1:0][ZW-1:0] u_q;

  always_ff @(posedge clk) begin
    for (int m = 0; m < Lanes; m++) begin
      logic signed [TotalW-1:0] total;
      logic live;
      logic out_of_range;
      live  = live_u[LiveDelay-1];
      total = TotalW'($signed(tail_cost_in[m]));
      if (live) begin
        total = total + $signed(TotalW'(metric[m])) - $signed(TotalW'(energy_metric[m]));
      end
      out_of_range = total > CostHigh || total < CostLow;
      cost_q[0][m] <= (total > CostHigh) ? CostW'(CostHigh) :
          (total < CostLow) ? CostW'(CostLow) : CostW'(total);
      sat_q[0][m] <= tail_sat_in[m] || (live && (sat_delay[UDelay-1][m] || out_of_range));
      for (int t = 0; t < Layers; t++) begin
        u_q[0][m][t] <= (t == Stage) ? (live ? u_delay[UDelay-1][m] : '0) : tail_u_in[m][t];
      end
    end
    for (int j = 1; j <= TailDelay; j++) begin
      cost_q[j] <= cost_q[j-1];
      sat_q[j]  <= sat_q[j-1];
      u_q[j]    <= u_q[j-1];
    end
  end

  assign tail_cost_out = cost_q[TailDelay];
  assign tail_sat_out  = sat_q[TailDelay];
  assign tail_u_out    = u_q[TailDelay];

`ifndef SYNTHESIS
  logic [1:0] pair_expect;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_expect <= '0;
    end else if (in_valid) begin
      pair_expect <= in_pair + 1'b1;
    end
  end

  ilm_chase_stage_pair_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_pair != 2'd0 |-> in_pair == pair_expect && $past(
      in_valid
  ));
  ilm_chase_stage_pair_whole :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_pair != 2'd3 |=> in_valid);
  ilm_chase_stage_slot_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_pair != 2'd0 |-> in_slot == $past(
      in_slot
  ));
`endif

endmodule
