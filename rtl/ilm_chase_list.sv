module ilm_chase_list
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter int unsigned HoldW = Cfg.layers * 2 * ZPartW,
    parameter int unsigned SlotW = 2,
    localparam int unsigned Layers = Cfg.layers,
    localparam int unsigned LayerW = layer_w(Cfg),
    localparam int unsigned LayerCntW = layer_cnt_w(Cfg),
    localparam int unsigned Lanes = CandLanes,
    localparam int unsigned XW = 2 * LevelW,
    localparam int unsigned ZW = 2 * ZPartW
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic             in_valid,
    input logic [SlotW-1:0] in_slot,
    input logic             in_erased,
    input logic [HoldW-1:0] in_hold,

    // group terms of the slot in terms_slot, one cycle after arrival
    output logic [        SlotW-1:0] terms_slot,
    input  logic [              1:0] terms_mode,
    input  logic [    LayerCntW-1:0] terms_layers,
    input  logic [       LayerW-1:0] terms_layer,
    input  logic [              3:0] terms_size,
    input  logic [              3:0] terms_code,
    input  logic [  WeightMantW-1:0] terms_mant,
    input  logic [ WeightShiftW-1:0] terms_shift,
    input  logic [EnergyWeightW-1:0] terms_energy,

    output logic                                 out_valid,
    output logic [      1:0]                     out_pair,
    output logic [SlotW-1:0]                     out_slot,
    output logic [Lanes-1:0]                     out_active,
    output logic [Lanes-1:0][Layers-1:0][XW-1:0] out_x,

    output logic [Lanes-1:0][ CostW-1:0]         tail_cost,
    output logic [Lanes-1:0]                     tail_sat,
    output logic [Lanes-1:0][Layers-1:0][ZW-1:0] tail_u,

    output logic [HoldW-1:0] hold_out
);

  localparam int unsigned Ranks = MaxCands;
  localparam int unsigned Points = 20;
  localparam int unsigned IndexW = $clog2(Points);
  localparam int unsigned RankW = $clog2(Points);
  localparam int unsigned DiffW = ZPartW + 1;
  localparam int unsigned SquareW = 2 * ZPartW;
  localparam int unsigned DistW = SquareW + 1;
  localparam int unsigned KeyW = 1 + DistW + 2 * LevelW + IndexW;
  localparam int unsigned MetricW = DistW + WeightMantW - (2 * ZFracW - CostFracW) + 1;
  localparam int unsigned TotalW = MetricW + 2;
  localparam int unsigned TailDelay = 5;
  localparam int unsigned CountW = 5;
  localparam logic signed [TotalW-1:0] CostHigh = TotalW'(2 ** (CostW - 1) - 1);
  localparam logic signed [TotalW-1:0] CostLow = -TotalW'(2 ** (CostW - 1));

  // rank pairs (i, j) with (i + 1)(j + 1) <= 8 cover the eight nearest points
  typedef struct packed {
    logic [2:0] re;
    logic [2:0] im;
  } point_t;

  function automatic point_t point_ranks(int unsigned index);
    int unsigned count;
    point_t result;
    count  = 0;
    result = '0;
    for (int j = 0; j < Ranks; j++) begin
      for (int i = 0; i < Ranks; i++) begin
        if ((i + 1) * (j + 1) <= Ranks) begin
          if (count == index) begin
            result.re = 3'(i);
            result.im = 3'(j);
          end
          count++;
        end
      end
    end
    return result;
  endfunction

  function automatic logic [LevelW-1:0] top_level(logic [3:0] code);
    case (code)
      ILM_MOD_QAM16: return LevelW'(3);
      ILM_MOD_QAM64: return LevelW'(7);
      ILM_MOD_QAM256: return LevelW'(15);
      default: return LevelW'(1);
    endcase
  endfunction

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

  typedef struct packed {
    logic [Ranks-1:0]             valid;
    logic [Ranks-1:0][LevelW-1:0] level;
  } ranked_t;

  // levels of one dimension by distance, ties to the lower level: after the nearest, the sides
  // alternate starting with the side of the value, and the longer side continues alone
  function automatic ranked_t rank_levels(logic signed [ZPartW-1:0] value, logic [LevelW-1:0] top);
    logic signed [LevelW-1:0] nearest;
    logic signed [ZPartW+1:0] offset;
    logic up_first;
    logic [CountW-1:0] below;
    logic [CountW-1:0] above;
    logic [CountW-1:0] first_count;
    logic [CountW-1:0] second_count;
    logic [CountW-1:0] both;
    logic rest_up;
    logic [CountW-1:0] rest_count;
    ranked_t result;
    nearest = slice(value, top);
    offset = $signed((ZPartW + 2)'(value)) - ($signed((ZPartW + 2)'(nearest)) <<< ZFracW);
    up_first = offset > 0;
    below = CountW'(($signed(7'(nearest)) + $signed(7'(top))) >>> 1);
    above = CountW'(($signed(7'(top)) - $signed(7'(nearest))) >>> 1);
    first_count = up_first ? above : below;
    second_count = up_first ? below : above;
    both = (first_count < second_count) ? first_count : second_count;
    rest_up = (first_count > second_count) ? up_first : !up_first;
    rest_count = (first_count > second_count) ? first_count : second_count;
    result = '0;
    result.valid[0] = 1'b1;
    result.level[0] = nearest;
    for (int i = 1; i < Ranks; i++) begin
      logic [CountW-1:0] step;
      logic go_up;
      if (CountW'(i) <= 2 * both) begin
        step = CountW'((i + 1) / 2);
        go_up = (i % 2 == 1) ? up_first : !up_first;
        result.valid[i] = 1'b1;
      end else begin
        step = CountW'(i) - both;
        go_up = rest_up;
        result.valid[i] = step <= rest_count;
      end
      result.level[i] = go_up ? nearest + LevelW'(2 * step) : nearest - LevelW'(2 * step);
    end
    return result;
  endfunction

  // arrival

  logic [8:0] arrive_d;
  logic [SlotW-1:0] slot_1;
  logic [HoldW-1:0] hold_a;
  logic [HoldW-1:0] hold_b;
  logic erased_1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_d <= '0;
      slot_1   <= '0;
    end else begin
      arrive_d <= {arrive_d[7:0], in_valid};
      slot_1   <= in_slot;
    end
  end

  // vector holders, each valid for four cycles
  always_ff @(posedge clk) begin
    if (in_valid) begin
      hold_a   <= in_hold;
      erased_1 <= in_erased;
    end
    if (arrive_d[3]) begin
      hold_b <= hold_a;
    end
    if (arrive_d[7]) begin
      hold_out <= hold_b;
    end
  end

  assign terms_slot = slot_1;

  // list layer terms

  logic [LayerW-1:0] list_layer_1;
  logic [LayerCntW-1:0] layers_1;
  logic live_1;
  logic [3:0] size_1;
  logic [3:0] code_1;

  assign list_layer_1 = terms_layer;
  assign layers_1 = terms_layers;
  assign live_1 = (terms_mode == ILM_MODE_DF || terms_mode == ILM_MODE_CHASE) &&
      layers_1 != '0 && 32'(list_layer_1) < Layers;
  assign code_1 = terms_code;

  always_comb begin
    size_1 = 4'd1;
    if (terms_mode == ILM_MODE_CHASE) begin
      size_1 = terms_size;
      if (size_1 == '0) begin
        size_1 = 4'd1;
      end else if (size_1 > 4'(MaxCands)) begin
        size_1 = 4'(MaxCands);
      end
      if (top_level(code_1) == LevelW'(1) && size_1 > 4'd4) begin
        size_1 = 4'd4;
      end
    end
  end

  logic signed [      ZPartW-1:0] u_re_2;
  logic signed [      ZPartW-1:0] u_im_2;
  logic        [      LevelW-1:0] top_2;
  logic        [ WeightMantW-1:0] mant_2;
  logic        [ WeightMantW-1:0] energy_mant_2;
  logic        [WeightShiftW-1:0] energy_shift_2;
  logic        [WeightShiftW-1:0] shift_2;
  logic        [             3:0] size_2;
  logic                           live_2;
  logic        [       SlotW-1:0] slot_2;

  always_ff @(posedge clk) begin
    logic [ZW-1:0] z;
    z = (32'(list_layer_1) < Layers) ? hold_a[list_layer_1*ZW+:ZW] : '0;
    u_re_2 <= z[ZPartW-1:0];
    u_im_2 <= z[ZW-1:ZPartW];
    top_2 <= top_level(code_1);
    mant_2 <= terms_mant;
    shift_2 <= terms_shift;
    energy_mant_2 <= terms_energy[WeightMantW-1:0];
    energy_shift_2 <= terms_energy[EnergyWeightW-1:WeightMantW];
    size_2 <= size_1;
    live_2 <= live_1 && !erased_1;
    slot_2 <= slot_1;
  end

  // ranked levels of each dimension

  ranked_t                  ranked_re_3;
  ranked_t                  ranked_im_3;
  logic signed [ZPartW-1:0] u_re_3;
  logic signed [ZPartW-1:0] u_im_3;

  always_ff @(posedge clk) begin
    ranked_re_3 <= rank_levels(u_re_2, top_2);
    ranked_im_3 <= rank_levels(u_im_2, top_2);
    u_re_3 <= u_re_2;
    u_im_3 <= u_im_2;
  end

  // distances per dimension

  logic signed [  DiffW-1:0] diff_re_4   [Ranks];
  logic signed [  DiffW-1:0] diff_im_4   [Ranks];
  ranked_t                   ranked_re_4;
  ranked_t                   ranked_im_4;
  logic        [SquareW-1:0] square_re_5 [Ranks];
  logic        [SquareW-1:0] square_im_5 [Ranks];
  ranked_t                   ranked_re_5;
  ranked_t                   ranked_im_5;

  function automatic logic [SquareW-1:0] square(logic signed [DiffW-1:0] value);
    logic signed [SquareW:0] wide;
    wide = (SquareW + 1)'(value);
    return SquareW'(wide * wide);
  endfunction

  always_ff @(posedge clk) begin
    for (int i = 0; i < Ranks; i++) begin
      diff_re_4[i]   <= DiffW'(u_re_3) - (DiffW'($signed(ranked_re_3.level[i])) <<< ZFracW);
      diff_im_4[i]   <= DiffW'(u_im_3) - (DiffW'($signed(ranked_im_3.level[i])) <<< ZFracW);
      square_re_5[i] <= square(diff_re_4[i]);
      square_im_5[i] <= square(diff_im_4[i]);
    end
    ranked_re_4 <= ranked_re_3;
    ranked_im_4 <= ranked_im_3;
    ranked_re_5 <= ranked_re_4;
    ranked_im_5 <= ranked_im_4;
  end

  // keys of the candidate points: invalid last, then distance, real part, imaginary part

  logic [KeyW-1:0] key_6[Points];

  always_ff @(posedge clk) begin
    for (int p = 0; p < Points; p++) begin
      point_t ranks;
      logic valid;
      logic [LevelW-1:0] x_re;
      logic [LevelW-1:0] x_im;
      ranks = point_ranks(p);
      valid = ranked_re_5.valid[ranks.re] && ranked_im_5.valid[ranks.im];
      x_re  = ranked_re_5.level[ranks.re];
      x_im  = ranked_im_5.level[ranks.im];
      key_6[p] <= '0;
      key_6[p][IndexW-1:0] <= IndexW'(p);
      if (valid) begin
        key_6[p][KeyW-2:IndexW] <= {
          DistW'(square_re_5[ranks.re]) + DistW'(square_im_5[ranks.im]),
          x_re ^ {1'b1, {(LevelW - 1) {1'b0}}},
          x_im ^ {1'b1, {(LevelW - 1) {1'b0}}}
        };
      end else begin
        key_6[p][KeyW-1] <= 1'b1;
      end
    end
  end

  // pairwise order

  logic [Points-1:0][Points-1:0] before_7;
  logic [  KeyW-1:0]             key_7    [Points];

  always_ff @(posedge clk) begin
    for (int p = 0; p < Points; p++) begin
      for (int r = 0; r < Points; r++) begin
        if (r < p) begin
          before_7[p][r] <= key_6[r] < key_6[p];
        end else begin
          before_7[p][r] <= 1'b0;
        end
      end
    end
    key_7 <= key_6;
  end

  // list positions

  logic [Ranks-1:0][Points-1:0] chosen_8;
  logic [ KeyW-1:0]             key_8    [Points];

  always_ff @(posedge clk) begin
    for (int p = 0; p < Points; p++) begin
      logic [RankW-1:0] rank;
      rank = '0;
      for (int r = 0; r < Points; r++) begin
        if (r < p) begin
          rank = rank + RankW'(before_7[p][r]);
        end else if (r > p) begin
          rank = rank + RankW'(!before_7[r][p]);
        end
      end
      for (int k = 0; k < Ranks; k++) begin
        chosen_8[k][p] <= rank == RankW'(k);
      end
    end
    key_8 <= key_7;
  end

  // list, held for the four pairs

  logic [       Ranks-1:0][   XW-1:0] list_x;
  logic [       Ranks-1:0][DistW-1:0] list_dist;
  logic [             3:0]            list_size;
  logic                               list_live;
  logic [       SlotW-1:0]            list_slot;
  logic [ WeightMantW-1:0]            list_mant;
  logic [WeightShiftW-1:0]            list_shift;
  logic [ WeightMantW-1:0]            list_energy_mant;
  logic [WeightShiftW-1:0]            list_energy_shift;
  logic [          ZW-1:0]            list_u;

  logic [             3:0]            size_d            [6];
  logic [             5:0]            live_d;
  logic [       SlotW-1:0]            slot_d            [6];
  logic [ WeightMantW-1:0]            mant_d            [6];
  logic [WeightShiftW-1:0]            shift_d           [6];
  logic [ WeightMantW-1:0]            energy_mant_d     [6];
  logic [WeightShiftW-1:0]            energy_shift_d    [6];
  logic [          ZW-1:0]            u_d               [6];

  always_ff @(posedge clk) begin
    size_d[0]         <= size_2;
    live_d[0]         <= live_2;
    slot_d[0]         <= slot_2;
    mant_d[0]         <= mant_2;
    shift_d[0]        <= shift_2;
    energy_mant_d[0]  <= energy_mant_2;
    energy_shift_d[0] <= energy_shift_2;
    u_d[0]            <= {u_im_2, u_re_2};
    for (int j = 1; j < 6; j++) begin
      size_d[j]         <= size_d[j-1];
      live_d[j]         <= live_d[j-1];
      slot_d[j]         <= slot_d[j-1];
      mant_d[j]         <= mant_d[j-1];
      shift_d[j]        <= shift_d[j-1];
      energy_mant_d[j]  <= energy_mant_d[j-1];
      energy_shift_d[j] <= energy_shift_d[j-1];
      u_d[j]            <= u_d[j-1];
    end
  end

  always_ff @(posedge clk) begin
    if (arrive_d[7]) begin
      for (int k = 0; k < Ranks; k++) begin
        list_x[k] <= '0;
        list_dist[k] <= '0;
        for (int p = 0; p < Points; p++) begin
          if (chosen_8[k][p]) begin
            list_x[k] <= {
              key_8[p][IndexW+LevelW-1:IndexW] ^ {1'b1, {(LevelW - 1) {1'b0}}},
              key_8[p][IndexW+2*LevelW-1:IndexW+LevelW] ^ {1'b1, {(LevelW - 1) {1'b0}}}
            };
            list_dist[k] <= key_8[p][KeyW-2:IndexW+2*LevelW];
          end
        end
      end
      list_size         <= size_d[5];
      list_live         <= live_d[5];
      list_slot         <= slot_d[5];
      list_mant         <= mant_d[5];
      list_shift        <= shift_d[5];
      list_energy_mant  <= energy_mant_d[5];
      list_energy_shift <= energy_shift_d[5];
      list_u            <= u_d[5];
    end
  end

  // pairs, two candidates per cycle

  logic       emit_active;
  logic [1:0] emit_pair;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_active <= 1'b0;
      emit_pair   <= '0;
      out_valid   <= 1'b0;
      out_pair    <= '0;
    end else begin
      if (arrive_d[8]) begin
        emit_active <= 1'b1;
        emit_pair   <= 2'd1;
      end else if (emit_active) begin
        emit_pair <= emit_pair + 1'b1;
        if (emit_pair == 2'd3) begin
          emit_active <= 1'b0;
        end
      end
      out_valid <= arrive_d[8] || emit_active;
      out_pair  <= arrive_d[8] ? 2'd0 : emit_pair;
    end
  end

  logic [1:0] pick;
  logic [Lanes-1:0][DistW-1:0] dist_0;

  assign pick = arrive_d[8] ? 2'd0 : emit_pair;

  logic                           live_e;
  logic signed [          ZW-1:0] u_e;
  logic        [ WeightMantW-1:0] mant_0;
  logic        [WeightShiftW-1:0] shift_0;
  logic        [ WeightMantW-1:0] energy_mant_0;
  logic        [WeightShiftW-1:0] energy_shift_0;

  always_ff @(posedge clk) begin
    out_slot <= list_slot;
    live_e <= list_live;
    u_e <= list_u;
    mant_0 <= list_mant;
    shift_0 <= list_shift;
    energy_mant_0 <= list_energy_mant;
    energy_shift_0 <= list_energy_shift;
    for (int m = 0; m < Lanes; m++) begin
      logic [2:0] k;
      k = {pick, 1'(m)};
      out_active[m] <= list_live && 4'(k) < list_size;
      out_x[m] <= '0;
      out_x[m][0] <= list_live ? list_x[k] : '0;
      dist_0[m] <= list_dist[k];
    end
  end

  // stage-0 metrics, then costs delayed to ten cycles behind the pair

  logic [MetricW-1:0] metric[Lanes];
  logic [MetricW-1:0] energy_metric;
  logic [1:0][Lanes-1:0][MetricW-1:0] metric_d;
  logic [4:0] live_0;
  logic [4:0][ZW-1:0] u_0;
  logic [SquareW-1:0] energy_re_1;
  logic [SquareW-1:0] energy_im_1;
  logic [DistW-1:0] energy_2;
  logic [WeightMantW-1:0] energy_mant_2d;
  logic [WeightShiftW-1:0] energy_shift_2d;
  logic [WeightMantW-1:0] energy_mant_1;
  logic [WeightShiftW-1:0] energy_shift_1;

  always_ff @(posedge clk) begin
    live_0 <= {live_0[3:0], live_e};
    u_0 <= {u_0[3:0], u_e};
    energy_re_1 <= square(DiffW'($signed(u_e[ZPartW-1:0])));
    energy_im_1 <= square(DiffW'($signed(u_e[ZW-1:ZPartW])));
    energy_mant_1 <= energy_mant_0;
    energy_shift_1 <= energy_shift_0;
    energy_2 <= DistW'(energy_re_1) + DistW'(energy_im_1);
    energy_mant_2d <= energy_mant_1;
    energy_shift_2d <= energy_shift_1;
    for (int m = 0; m < Lanes; m++) begin
      metric_d[0][m] <= metric[m];
      metric_d[1][m] <= metric_d[0][m];
    end
  end

  for (genvar m = 0; m < Lanes; m++) begin : g_metric
    ilm_chase_metric u_metric (
        .clk         (clk),
        .distance    (dist_0[m]),
        .weight_mant (mant_0),
        .weight_shift(shift_0),
        .metric      (metric[m])
    );
  end

  // the energy of u_0 is the same for every candidate of the vector
  ilm_chase_metric u_energy (
      .clk         (clk),
      .distance    (energy_2),
      .weight_mant (energy_mant_2d),
      .weight_shift(energy_shift_2d),
      .metric      (energy_metric)
  );

  logic [TailDelay-1:0][Lanes-1:0][CostW-1:0] cost_q;
  logic [TailDelay-1:0][Lanes-1:0]            sat_q;
  logic [TailDelay-1:0][   ZW-1:0]            u_q;

  always_ff @(posedge clk) begin
    for (int m = 0; m < Lanes; m++) begin
      logic signed [TotalW-1:0] total;
      total = $signed(TotalW'(metric_d[1][m])) - $signed(TotalW'(energy_metric));
      cost_q[0][m] <= (!live_0[4]) ? '0 : (total > CostHigh) ? CostW'(CostHigh) :
          (total < CostLow) ? CostW'(CostLow) : CostW'(total);
      sat_q[0][m] <= live_0[4] && (total > CostHigh || total < CostLow);
    end
    u_q[0] <= live_0[4] ? u_0[4] : '0;
    for (int j = 1; j < TailDelay; j++) begin
      cost_q[j] <= cost_q[j-1];
      sat_q[j]  <= sat_q[j-1];
      u_q[j]    <= u_q[j-1];
    end
  end

  always_comb begin
    tail_cost = cost_q[TailDelay-1];
    tail_sat  = sat_q[TailDelay-1];
    tail_u    = '0;
    for (int m = 0; m < Lanes; m++) begin
      tail_u[m][0] = u_q[TailDelay-1];
    end
  end

`ifndef SYNTHESIS
  ilm_chase_list_period :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> arrive_d[2:0] == '0);
  ilm_chase_list_emit_whole :
  assert property (@(posedge clk) disable iff (!rst_n) arrive_d[8] |-> !emit_active);
  ilm_chase_list_one_rank :
  assert property (@(posedge clk) disable iff (!rst_n) arrive_d[7] |-> chosen_8[0] != '0 && $onehot(
      chosen_8[0]
  ));
`endif

endmodule
