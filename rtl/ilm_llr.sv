module ilm_llr
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter type CandT,
    parameter type DetVecT,
    parameter type DetRecT,
    parameter type LlrVecT,
    localparam int unsigned ScaleW = LlrScaleW
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic [ScaleW-1:0] llr_scale,

    input logic                   in_valid,
    input logic   [          1:0] in_pair,
    input DetVecT                 in_vec,
    input CandT   [CandLanes-1:0] in_cand,

    output logic              out_valid,
    output LlrVecT            out,
    output logic   [IncW-1:0] clip_inc
);

  localparam int unsigned Layers = Cfg.layers;
  localparam int unsigned Lanes = (Layers + VectorPeriod - 1) / VectorPeriod;
  localparam int unsigned Cands = MaxCands;
  localparam int unsigned PhaseW = $clog2(VectorPeriod);
  localparam int unsigned LayerW = layer_w(Cfg);
  localparam int unsigned LayerCntW = layer_cnt_w(Cfg);
  localparam int unsigned LayerIndexW = $clog2(Layers + 1);
  localparam int unsigned LaneIndexW = $clog2(Layers);
  localparam int unsigned RankW = $clog2(Cands);
  localparam int unsigned Folds = MaxBitsPerSymbol / 2;
  localparam int unsigned DimBitsW = $clog2(Folds + 1);
  localparam int unsigned TermW = CostW;
  localparam int unsigned XW = 2 * LevelW;
  localparam int unsigned ZW = 2 * ZPartW;
  localparam int unsigned Delay = 6;
  localparam int unsigned InfoDepth = 6;
  localparam int unsigned InfoCountW = $clog2(InfoDepth + 1);

  if (Layers == 0 || Layers > 16) begin : g_bad_layers
    $error("ilm_llr: 1 to 16 layers");
  end

  function automatic logic [DimBitsW-1:0] dim_bits(logic [3:0] code);
    return DimBitsW'(mod_bits(code) >> 1);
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

  // record of the layer detected at stage s, empty for a stage past the layers
  function automatic ilm_layer_rec_t stage_layer(ilm_layer_rec_t [Layers-1:0] layer,
                                                 logic [LayerW-1:0] select);
    ilm_layer_rec_t result;
    result = '0;
    for (int n = 0; n < Layers; n++) begin
      if (select == LayerW'(n)) begin
        result = layer[n];
      end
    end
    return result;
  endfunction

  // bit values of one dimension's level, bit j at position j
  function automatic logic [Folds-1:0] level_bits(logic signed [LevelW-1:0] level,
                                                  logic [DimBitsW-1:0] bits);
    logic [LevelW-1:0] folded;
    logic [LevelW-1:0] boundary;
    logic [ Folds-1:0] result;
    result = '0;
    result[0] = level < 0;
    folded = (level < 0) ? LevelW'(-level) : LevelW'(level);
    for (int j = 1; j < Folds; j++) begin
      if (32'(bits) > j) begin
        boundary = LevelW'(1) << (bits - DimBitsW'(j));
        result[j] = folded > boundary;
        folded = (folded > boundary) ? folded - boundary : boundary - folded;
      end
    end
    return result;
  endfunction

  function automatic logic [MaxBitsPerSymbol-1:0] symbol_bits(logic [XW-1:0] x, logic [3:0] code);
    logic [Folds-1:0] re;
    logic [Folds-1:0] im;
    logic [MaxBitsPerSymbol-1:0] result;
    re = level_bits(x[LevelW-1:0], dim_bits(code));
    im = level_bits(x[XW-1:LevelW], dim_bits(code));
    for (int j = 0; j < Folds; j++) begin
      result[2*j]   = re[j];
      result[2*j+1] = im[j];
    end
    return result;
  endfunction

  // gather the four pairs, keeping the u of the best candidate so far

  DetVecT                                  gather_vec;
  logic   [ Cands-1:0][ CostW-1:0]         gather_cost;
  logic   [ Cands-1:0]                     gather_active;
  logic   [ Cands-1:0][Layers-1:0][XW-1:0] gather_x;
  logic                                    best_found;
  logic   [ CostW-1:0]                     best_cost;
  logic   [Layers-1:0][    ZW-1:0]         best_u;
  logic   [    XW-1:0]                     best_x0;

  DetVecT                                  pair_vec;
  logic                                    pair_found    [CandLanes+1];
  logic   [ CostW-1:0]                     pair_cost     [CandLanes+1];
  logic   [Layers-1:0][    ZW-1:0]         pair_u        [CandLanes+1];
  logic   [    XW-1:0]                     pair_x0       [CandLanes+1];

  always_comb begin
    pair_vec = (in_pair == 2'd0) ? in_vec : gather_vec;
    pair_found[0] = (in_pair == 2'd0) ? 1'b0 : best_found;
    pair_cost[0] = best_cost;
    pair_u[0] = best_u;
    pair_x0[0] = best_x0;
    for (int m = 0; m < CandLanes; m++) begin
      logic better;
      better = in_cand[m].active &&
          (!pair_found[m] || $signed(in_cand[m].cost) < $signed(pair_cost[m]));
      pair_found[m+1] = pair_found[m] || in_cand[m].active;
      pair_cost[m+1] = better ? in_cand[m].cost : pair_cost[m];
      pair_x0[m+1] = better ? in_cand[m].x[0] : pair_x0[m];
      for (int s = 0; s < Layers; s++) begin
        pair_u[m+1][s] = better ? in_cand[m].u[s] : pair_u[m][s];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_found <= 1'b0;
    end else if (in_valid) begin
      best_found <= pair_found[CandLanes];
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      gather_vec <= pair_vec;
      best_cost  <= pair_cost[CandLanes];
      best_u     <= pair_u[CandLanes];
      best_x0    <= pair_x0[CandLanes];
      for (int m = 0; m < CandLanes; m++) begin
        gather_cost[{in_pair, 1'(m)}]   <= in_cand[m].cost;
        gather_active[{in_pair, 1'(m)}] <= in_cand[m].active;
        for (int s = 0; s < Layers; s++) begin
          gather_x[{in_pair, 1'(m)}][s] <= in_cand[m].x[s];
        end
      end
    end
  end

  // the whole list, one cycle after its last pair

  logic                                    held_valid;
  DetRecT                                  held_rec;
  logic   [Layers-1:0][    ZW-1:0]         held_z;
  logic   [ Cands-1:0][ CostW-1:0]         held_cost;
  logic   [ Cands-1:0]                     held_active;
  logic   [ Cands-1:0][Layers-1:0][XW-1:0] held_x;
  logic   [Layers-1:0][    ZW-1:0]         held_u;
  logic   [    XW-1:0]                     held_x0;
  logic                                    complete;

  assign complete = in_valid && in_pair == 2'd3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else begin
      held_valid <= complete;
    end
  end

  always_ff @(posedge clk) begin
    if (complete) begin
      held_rec <= pair_vec.rec;
      for (int n = 0; n < Layers; n++) begin
        held_z[n] <= pair_vec.z[n];
      end
      held_cost   <= gather_cost;
      held_active <= gather_active;
      held_x      <= gather_x;
      held_u      <= pair_u[CandLanes];
      held_x0     <= pair_x0[CandLanes];
      for (int m = 0; m < CandLanes; m++) begin
        held_cost[6+m]   <= in_cand[m].cost;
        held_active[6+m] <= in_cand[m].active;
        for (int t = 0; t < Layers; t++) begin
          held_x[6+m][t] <= in_cand[m].x[t];
        end
      end
    end
  end

  // order by cost, ties to the earlier candidate, inactive ones last; bit values; list-layer term

  logic                                                  ranked_valid;
  DetRecT                                                ranked_rec;
  logic   [Layers-1:0][    ZW-1:0]                       ranked_z;
  logic   [ Cands-1:0][ Cands-1:0]                       ranked_before;
  logic   [ Cands-1:0][ CostW-1:0]                       ranked_cost;
  logic   [ Cands-1:0]                                   ranked_active;
  logic   [ Cands-1:0][Layers-1:0][MaxBitsPerSymbol-1:0] ranked_bits;
  logic   [Layers-1:0][    ZW-1:0]                       ranked_u;
  logic   [       1:0][ TermW-1:0]                       ranked_offset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ranked_valid <= 1'b0;
    end else begin
      ranked_valid <= held_valid;
    end
  end

  always_ff @(posedge clk) begin
    ranked_rec <= held_rec;
    for (int n = 0; n < Layers; n++) begin
      ranked_z[n] <= held_z[n];
    end
    ranked_cost <= held_cost;
    ranked_active <= held_active;
    ranked_u <= held_u;
    for (int k = 0; k < Cands; k++) begin
      for (int j = 0; j < Cands; j++) begin
        logic earlier;
        earlier = j < k;
        if (j == k) begin
          ranked_before[k][j] <= 1'b0;
        end else if (held_active[j] && held_active[k]) begin
          ranked_before[k][j] <= $signed(held_cost[j]) < $signed(held_cost[k]) ||
              (held_cost[j] == held_cost[k] && earlier);
        end else begin
          ranked_before[k][j] <= held_active[j] || (!held_active[k] && earlier);
        end
      end
      for (int s = 0; s < Layers; s++) begin
        ranked_bits[k][s] <=
            symbol_bits(held_x[k][s], stage_layer(held_rec.layer, held_rec.perm[s]).mod_code);
      end
    end

    // the best candidate's list level may not be the nearest one, which the fallback corrects by
    // ((n - a) / 2) (v - 2048 (n + a)), with n the nearest level, a the decision and v the value
    for (int d = 0; d < 2; d++) begin
      logic signed [ZPartW-1:0] value;
      logic signed [LevelW-1:0] nearest;
      logic signed [LevelW-1:0] decision;
      logic signed [  LevelW:0] half_gap;
      logic signed [ZPartW+1:0] middle;
      logic signed [ TermW-1:0] product;
      value = held_u[0][d*ZPartW+:ZPartW];
      decision = held_x0[d*LevelW+:LevelW];
      nearest = slice(value, top_level(stage_layer(held_rec.layer, held_rec.perm[0]).mod_code));
      half_gap = ((LevelW + 1)'(nearest) - (LevelW + 1)'(decision)) >>> 1;
      middle = (ZPartW + 2)'(value) - (((ZPartW + 2)'(nearest) + (ZPartW + 2)'(decision)) <<< (ZFracW - 1));
      product = TermW'(half_gap) * TermW'(middle);
      ranked_offset[d] <= (held_rec.mode == ILM_MODE_CHASE) ? TermW'(product) : '0;
    end
  end

  // candidates in rank order, and the terms of each natural layer

  logic                                                          issue_load;
  ilm_layer_rec_t [Layers-1:0]                                   issue_layer;
  logic           [       1:0]                                   issue_mode;
  logic           [ Cands-1:0][ CostW-1:0]                       issue_cost;
  logic           [ Cands-1:0]                                   issue_active;
  logic           [ Cands-1:0][Layers-1:0][MaxBitsPerSymbol-1:0] issue_bits;
  logic           [Layers-1:0][    ZW-1:0]                       issue_value;
  logic           [Layers-1:0][LayerW-1:0]                       issue_stage;
  logic           [Layers-1:0]                                   issue_carry;
  logic           [       1:0][ TermW-1:0]                       issue_offset;
  logic                                                          issue_list;

  assign issue_load = ranked_valid;

  always_ff @(posedge clk) begin
    if (issue_load) begin
      logic [LayerCntW-1:0] count;
      logic listed;
      count  = ranked_rec.layers;
      listed = ranked_rec.mode == ILM_MODE_DF || ranked_rec.mode == ILM_MODE_CHASE;
      issue_layer  <= ranked_rec.layer;
      issue_mode   <= ranked_rec.mode;
      issue_offset <= ranked_offset;
      issue_list   <= listed;
      for (int k = 0; k < Cands; k++) begin
        logic [RankW:0] rank;
        rank = '0;
        for (int j = 0; j < Cands; j++) begin
          rank = rank + (RankW + 1)'(ranked_before[k][j]);
        end
        for (int r = 0; r < Cands; r++) begin
          if (rank == (RankW + 1)'(r)) begin
            issue_cost[r]   <= ranked_cost[k];
            issue_active[r] <= ranked_active[k];
            issue_bits[r]   <= ranked_bits[k];
          end
        end
      end
      issue_carry <= '0;
      for (int n = 0; n < Layers; n++) begin
        logic found;
        logic [LayerW-1:0] stage;
        found = 1'b0;
        stage = '0;
        for (int s = Layers - 1; s >= 0; s--) begin
          if (LayerCntW'(s) < count && 32'(ranked_rec.perm[s]) == n) begin
            found = 1'b1;
            stage = LayerW'(s);
          end
        end
        issue_stage[n] <= stage;
        issue_carry[n] <= (found || !listed) && LayerCntW'(n) < count;
        issue_value[n] <= listed ? ranked_u[stage] : ranked_z[n];
      end
    end
  end

  // phase sequence, Lanes layers per phase

  logic              issue_active_q;
  logic [PhaseW-1:0] issue_next;
  logic              issue_valid;
  logic [PhaseW-1:0] issue_phase;
  logic              issue_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_start <= 1'b0;
    end else begin
      issue_start <= issue_load;
    end
  end

  assign issue_valid = issue_start || issue_active_q;
  assign issue_phase = issue_start ? '0 : issue_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_active_q <= 1'b0;
      issue_next <= '0;
    end else begin
      if (issue_start) begin
        issue_active_q <= 1'b1;
        issue_next <= PhaseW'(1);
      end else if (issue_active_q) begin
        issue_next <= issue_next + 1'b1;
        if (issue_next == PhaseW'(VectorPeriod - 1)) begin
          issue_active_q <= 1'b0;
        end
      end
    end
  end

  logic [Delay-1:0]             ctl_valid;
  logic [Delay-1:0][PhaseW-1:0] ctl_phase;
  logic [Delay-1:0]             ctl_silent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_valid  <= '0;
      ctl_phase  <= '0;
      ctl_silent <= '0;
    end else begin
      ctl_valid  <= {ctl_valid[Delay-2:0], issue_valid};
      ctl_phase  <= {ctl_phase[Delay-2:0], issue_phase};
      // a list vector without a live candidate gives zero LLRs, like an erased one
      ctl_silent <= {ctl_silent[Delay-2:0], issue_valid && issue_list && !issue_active[0]};
    end
  end

  // vector information, from the input to the output

  logic                          info_push;
  logic                          info_push_ready;
  logic                          info_valid;
  ilm_vec_tag_t                  info;
  logic                          info_pop;
  logic         [InfoCountW-1:0] info_count;

  assign info_push = in_valid && in_pair == 2'd0;

  ilm_fifo #(
      .T    (ilm_vec_tag_t),
      .Depth(InfoDepth)
  ) u_info (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(info_push),
      .push_ready(info_push_ready),
      .push_data (in_vec.tag),
      .pop_valid (info_valid),
      .pop_ready (info_pop),
      .pop_data  (info),
      .count     (info_count)
  );

  // lanes

  logic              write_phase;
  logic [PhaseW-1:0] write_phase_index;

  assign write_phase = ctl_valid[Delay-1];
  assign write_phase_index = ctl_phase[Delay-1];

  logic signed [ LlrW-1:0]          lane_llr  [Lanes][MaxBitsPerSymbol];
  logic                             lane_clip [Lanes][MaxBitsPerSymbol];
  logic        [Lanes-1:0][    3:0] lane_bits;
  logic        [Lanes-1:0][UeW-1:0] lane_ue;

  for (genvar m = 0; m < Lanes; m++) begin : g_lane
    logic [LayerIndexW-1:0] layer;
    logic [LaneIndexW-1:0] index;
    logic [Cands-1:0][MaxBitsPerSymbol-1:0] cand_bits;

    assign layer = LayerIndexW'(issue_phase) * LayerIndexW'(Lanes) + LayerIndexW'(m);
    assign index = layer[LaneIndexW-1:0];

    always_comb begin
      for (int r = 0; r < Cands; r++) begin
        cand_bits[r] = issue_bits[r][issue_stage[index]];
      end
    end

    ilm_llr_lane #(
        .Delay(Delay)
    ) u_lane (
        .clk         (clk),
        .rst_n       (rst_n),
        .llr_scale   (llr_scale),
        .issue_valid (issue_valid),
        .issue_list  (issue_list),
        .issue_mode  (issue_mode),
        .issue_offset(issue_offset),
        .issue_active(issue_active),
        .issue_cost  (issue_cost),
        .present     (32'(layer) < Layers),
        .carry       (issue_carry[index]),
        .first_stage (issue_stage[index] == '0),
        .rec         (issue_layer[index]),
        .value       (issue_value[index]),
        .cand_bits   (cand_bits),
        .llr         (lane_llr[m]),
        .clip        (lane_clip[m]),
        .out_bits    (lane_bits[m]),
        .out_ue      (lane_ue[m])
    );
  end

  // output assembly, one phase per cycle

  logic signed  [ LlrW-1:0]                       llr_q       [Layers] [MaxBitsPerSymbol];
  logic         [      3:0]                       bits_q      [Layers];
  logic         [  UeW-1:0]                       ue_q        [Layers];
  ilm_vec_tag_t                                   tag_q;
  logic         [Lanes-1:0][MaxBitsPerSymbol-1:0] clip_flags;
  logic         [Lanes-1:0][MaxBitsPerSymbol-1:0] clip_q;

  logic         [Lanes-1:0][     LayerIndexW-1:0] write_layer;
  logic         [Lanes-1:0][                 3:0] write_bits;
  logic         [Lanes-1:0][             UeW-1:0] write_ue;
  logic         [Lanes-1:0][MaxBitsPerSymbol-1:0] write_keep;

  always_comb begin
    clip_flags = '0;
    for (int m = 0; m < Lanes; m++) begin
      write_layer[m] = LayerIndexW'(write_phase_index) * LayerIndexW'(Lanes) + LayerIndexW'(m);
      write_bits[m] = lane_bits[m];
      write_ue[m] = lane_ue[m];
      for (int j = 0; j < MaxBitsPerSymbol; j++) begin
        write_keep[m][j] = !info.erased && !ctl_silent[Delay-1] && 4'(j) < write_bits[m];
        clip_flags[m][j] = write_phase && write_keep[m][j] && lane_clip[m][j];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_phase) begin
      for (int m = 0; m < Lanes; m++) begin
        for (int k = 0; k < Layers; k++) begin
          if (write_layer[m] == LayerIndexW'(k)) begin
            bits_q[k] <= write_bits[m];
            ue_q[k]   <= write_ue[m];
            for (int j = 0; j < MaxBitsPerSymbol; j++) begin
              llr_q[k][j] <= write_keep[m][j] ? lane_llr[m][j] : '0;
            end
          end
        end
      end
    end
    if (info_pop) begin
      tag_q <= info;
    end
  end

  assign info_pop = write_phase && write_phase_index == PhaseW'(VectorPeriod - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      clip_q    <= '0;
      clip_inc  <= '0;
    end else begin
      out_valid <= info_pop;
      clip_q    <= clip_flags;
      clip_inc  <= IncW'($countones(clip_q));
    end
  end

  always_comb begin
    out = '0;
    out.tag = tag_q;
    for (int k = 0; k < Layers; k++) begin
      out.bits[k] = bits_q[k];
      out.ue[k]   = ue_q[k];
      for (int j = 0; j < MaxBitsPerSymbol; j++) begin
        out.llr[k][j] = llr_q[k][j];
      end
    end
  end

`ifndef SYNTHESIS
  logic [1:0] pair_expect;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_expect <= '0;
    end else if (in_valid) begin
      pair_expect <= in_pair + 1'b1;
    end
  end

  ilm_llr_pair_order :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_pair == pair_expect);
  ilm_llr_pair_whole :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_pair != 2'd3 |=> in_valid);
  ilm_llr_uplink :
  assert property (@(posedge clk) disable iff (!rst_n) info_push |-> in_vec.tag.dir == ILM_DIR_UL);
  ilm_llr_info_room :
  assert property (@(posedge clk) disable iff (!rst_n) info_push |-> info_push_ready);
  ilm_llr_info_present :
  assert property (@(posedge clk) disable iff (!rst_n) write_phase |-> info_valid);
  ilm_llr_info_depth :
  assert property (@(posedge clk) disable iff (!rst_n) info_count < InfoCountW'(InfoDepth));
  ilm_llr_issue_whole :
  assert property (@(posedge clk) disable iff (!rst_n) issue_start |-> !issue_active_q);
  ilm_llr_clip_bound :
  assert property (@(posedge clk) disable iff (!rst_n) clip_inc <= IncW'(Lanes * MaxBitsPerSymbol));
`endif

endmodule
