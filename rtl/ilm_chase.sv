module ilm_chase
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic             swap,
    input  ilm_prefetch_t    prefetch,
    output ilm_cache_state_t cache_state,

    output logic        ws_req_valid,
    input  logic        ws_req_ready,
    output ilm_ws_req_t ws_req,
    input  logic        ws_rsp_valid,
    input  ilm_ws_rsp_t ws_rsp,

    input logic           in_valid,
    input ilm_layer_vec_t in_vec,

    output logic                         out_valid,
    output logic         [          1:0] out_pair,
    output ilm_det_vec_t                 out_vec,
    output ilm_cand_t    [CandLanes-1:0] out_cand,
    output logic         [     IncW-1:0] sat_inc
);

  localparam int unsigned Layers = Cfg.layers;
  localparam int unsigned Lanes = CandLanes;
  localparam int unsigned XW = 2 * LevelW;
  localparam int unsigned ZW = 2 * ZPartW;
  localparam int unsigned TagBits = $bits(ilm_vec_tag_t);
  localparam int unsigned HoldW = Layers * ZW + TagBits + 1;
  localparam int unsigned Stages = Layers;
  localparam int unsigned ListLatency = 10;
  localparam int unsigned StageLatency = 4;
  localparam int unsigned TailLag = 10;
  localparam int unsigned OutFront = ListLatency + StageLatency * (Stages - 1);
  localparam int unsigned RecordTap = OutFront + TailLag - 2;
  localparam int unsigned PublishDepth = RecordTap;

  if (Layers == 0 || Layers > MaxLayers) begin : g_bad_layers
    $error("ilm_chase: 1 to 8 layers");
  end

  // group terms

  logic [1:0]                               busy;
  logic [1:0]                               pending;
  logic                                     arrive_entry;
  logic [1:0][       Layers-1:0][WordW-1:0] feedback;
  logic [1:0][WsRecordWords-1:0][WordW-1:0] record;
  logic                                     publish;
  logic                                     publish_entry;

  ilm_chase_fill #(
      .FeedbackWords(Layers)
  ) u_fill (
      .clk              (clk),
      .rst_n            (rst_n),
      .swap             (swap),
      .prefetch         (prefetch),
      .cache_state      (cache_state),
      .ws_req_valid     (ws_req_valid),
      .ws_req_ready     (ws_req_ready),
      .ws_req           (ws_req),
      .ws_rsp_valid     (ws_rsp_valid),
      .ws_rsp           (ws_rsp),
      .arrive           (in_valid),
      .arrive_group     (in_vec.tag.group),
      .arrive_next_valid(in_vec.tag.next_valid),
      .arrive_next_group(in_vec.tag.next_group),
      .arrive_entry     (arrive_entry),
      .hold             (busy | pending),
      .feedback         (feedback),
      .record           (record),
      .publish          (publish),
      .publish_entry    (publish_entry)
  );

  // each stage copies its terms a fixed time after they arrive, which is after the last vector
  // of the group they replace has passed it and before the first vector of their own group;
  // publish_line[k] is the publish pulse k + 1 cycles late

  logic [PublishDepth-1:0] publish_line;
  logic [PublishDepth-1:0] publish_entry_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      publish_line <= '0;
      publish_entry_line <= '0;
    end else begin
      publish_line <= {publish_line[PublishDepth-2:0], publish};
      publish_entry_line <= {publish_entry_line[PublishDepth-2:0], publish_entry};
    end
  end

  always_comb begin
    pending = '0;
    if (publish) begin
      pending[publish_entry] = 1'b1;
    end
    for (int k = 0; k < PublishDepth; k++) begin
      if (publish_line[k]) begin
        pending[publish_entry_line[k]] = 1'b1;
      end
    end
  end

  // stage 0: the list

  logic [Stages-1:0]                                        front_valid;
  logic [Stages-1:0][              1:0]                     front_pair;
  // the last stage's marker goes unused, as the vector holder carries it to the output
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Stages-1:0]                                        front_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Stages-1:0][        Lanes-1:0]                     front_active;
  logic [Stages-1:0][        Lanes-1:0][Layers-1:0][XW-1:0] front_x;
  logic [Stages-1:0][        Lanes-1:0][ CostW-1:0]         tail_cost;
  logic [Stages-1:0][        Lanes-1:0]                     tail_sat;
  logic [Stages-1:0][        Lanes-1:0][Layers-1:0][ZW-1:0] tail_u;
  logic [Stages-1:0][        HoldW-1:0]                     hold;

  logic [ HoldW-1:0]                                        in_hold;
  logic [       1:0][EnergyWeightW-1:0]                     list_energy;

  // each stage's energy weight sits in its own field of its feedback word
  assign list_energy[0] = feedback[0][0][EnergyWeightW-1:0];
  assign list_energy[1] = feedback[1][0][EnergyWeightW-1:0];

  always_comb begin
    in_hold = '0;
    for (int n = 0; n < Layers; n++) begin
      in_hold[n*ZW+:ZW] = in_vec.z[n];
    end
    in_hold[Layers*ZW+:TagBits] = in_vec.tag;
    in_hold[HoldW-1] = arrive_entry;
  end

  ilm_chase_list #(
      .Layers(Layers),
      .HoldW (HoldW)
  ) u_list (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_entry  (arrive_entry),
      .in_erased (in_vec.tag.erased),
      .in_hold   (in_hold),
      .record    (record),
      .energy    (list_energy),
      .busy      (busy),
      .out_valid (front_valid[0]),
      .out_pair  (front_pair[0]),
      .out_entry (front_entry[0]),
      .out_active(front_active[0]),
      .out_x     (front_x[0]),
      .tail_cost (tail_cost[0]),
      .tail_sat  (tail_sat[0]),
      .tail_u    (tail_u[0]),
      .hold_out  (hold[0])
  );

  // stages 1 and up: cancel, slice and weigh

  for (genvar s = 1; s < Stages; s++) begin : g_stage
    localparam int unsigned Tap = ListLatency + StageLatency * (s - 1) - 2;

    logic                           copy_entry;
    // a stage uses only a few fields of the group record
    /* verilator lint_off UNUSEDSIGNAL */
    ilm_group_rec_t                 copy_group;
    /* verilator lint_on UNUSEDSIGNAL */
    ilm_layer_rec_t [MaxLayers-1:0] copy_layers;
    logic           [   LayerW-1:0] copy_select;
    logic           [LayerCntW-1:0] copy_count;
    logic                           copy_live;

    assign copy_entry = publish_entry_line[Tap];
    assign copy_group = ilm_group_rec_t'(record[copy_entry][1]);
    assign copy_layers = record[copy_entry][0];
    assign copy_select = copy_group.perm[s];
    assign copy_count = copy_group.layers;
    assign copy_live = (copy_group.mode == ILM_MODE_DF || copy_group.mode == ILM_MODE_CHASE) &&
        32'(copy_count) > s && 32'(copy_select) < Layers;

    ilm_chase_stage #(
        .Stage (s),
        .Layers(Layers),
        .HoldW (HoldW)
    ) u_stage (
        .clk                (clk),
        .rst_n              (rst_n),
        .copy_valid         (publish_line[Tap]),
        .copy_entry         (copy_entry),
        .copy_feedback      (feedback[copy_entry][s][Layers*2*CoefW-1:0]),
        .copy_code          (copy_layers[copy_select].mod_code),
        .copy_mant          (copy_layers[copy_select].weight_mant),
        .copy_shift         (copy_layers[copy_select].weight_shift),
        .copy_energy_mant   (feedback[copy_entry][s][s*2*CoefW+:WeightMantW]),
        .copy_energy_shift  (feedback[copy_entry][s][s*2*CoefW+WeightMantW+:WeightShiftW]),
        .copy_select        (copy_select),
        .copy_feedback_shift(copy_group.feedback_shift),
        .copy_live          (copy_live),
        .in_valid           (front_valid[s-1]),
        .in_pair            (front_pair[s-1]),
        .in_entry           (front_entry[s-1]),
        .in_active          (front_active[s-1]),
        .in_x               (front_x[s-1]),
        .out_valid          (front_valid[s]),
        .out_pair           (front_pair[s]),
        .out_entry          (front_entry[s]),
        .out_active         (front_active[s]),
        .out_x              (front_x[s]),
        .tail_cost_in       (tail_cost[s-1]),
        .tail_sat_in        (tail_sat[s-1]),
        .tail_u_in          (tail_u[s-1]),
        .tail_cost_out      (tail_cost[s]),
        .tail_sat_out       (tail_sat[s]),
        .tail_u_out         (tail_u[s]),
        .hold_in            (hold[s-1]),
        .hold_out           (hold[s])
    );
  end

  // output: decisions brought into step with the costs

  localparam int unsigned Last = Stages - 1;

  logic [TailLag-1:0]                                lag_valid;
  logic [TailLag-1:0][      1:0]                     lag_pair;
  logic [TailLag-1:0][Lanes-1:0]                     lag_active;
  logic [TailLag-1:0][Lanes-1:0][Layers-1:0][XW-1:0] lag_x;
  logic [TailLag-1:0]                                first_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag_valid  <= '0;
      first_line <= '0;
    end else begin
      lag_valid  <= {lag_valid[TailLag-2:0], front_valid[Last]};
      first_line <= {first_line[TailLag-2:0], front_valid[Last] && front_pair[Last] == 2'd0};
    end
  end

  always_ff @(posedge clk) begin
    lag_pair   <= {lag_pair[TailLag-2:0], front_pair[Last]};
    lag_active <= {lag_active[TailLag-2:0], front_active[Last]};
    lag_x      <= {lag_x[TailLag-2:0], front_x[Last]};
  end

  // vector holders after the last stage

  logic [HoldW-1:0] hold_x;
  logic [HoldW-1:0] hold_y;

  always_ff @(posedge clk) begin
    if (first_line[0]) begin
      hold_x <= hold[Last];
    end
    if (first_line[4]) begin
      hold_y <= hold_x;
    end
  end

  // record terms for ilm_llr

  ilm_det_rec_t rec_buffer[2];

  always_ff @(posedge clk) begin
    if (publish_line[RecordTap-1]) begin
      // ilm_llr takes the mode, layer count and detection order of the group record
      /* verilator lint_off UNUSEDSIGNAL */
      ilm_group_rec_t group;
      /* verilator lint_on UNUSEDSIGNAL */
      group = ilm_group_rec_t'(record[publish_entry_line[RecordTap-1]][1]);
      rec_buffer[publish_entry_line[RecordTap-1]].mode <= group.mode;
      rec_buffer[publish_entry_line[RecordTap-1]].layers <=
          (32'(group.layers) > Layers) ? LayerCntW'(Layers) : group.layers;
      rec_buffer[publish_entry_line[RecordTap-1]].perm <= group.perm;
      rec_buffer[publish_entry_line[RecordTap-1]].layer <= record[publish_entry_line[RecordTap-1]][0];
    end
  end

  always_ff @(posedge clk) begin
    if (first_line[8]) begin
      out_vec.tag <= hold_y[Layers*ZW+:TagBits];
      out_vec.z   <= '0;
      for (int n = 0; n < Layers; n++) begin
        out_vec.z[n] <= hold_y[n*ZW+:ZW];
      end
      out_vec.rec <= rec_buffer[hold_y[HoldW-1]];
    end
  end

  always_comb begin
    out_valid = lag_valid[TailLag-1];
    out_pair  = lag_pair[TailLag-1];
    out_cand  = '0;
    for (int m = 0; m < Lanes; m++) begin
      out_cand[m].active = lag_active[TailLag-1][m];
      out_cand[m].sat    = tail_sat[Last][m];
      out_cand[m].cost   = tail_cost[Last][m];
      for (int s = 0; s < Layers; s++) begin
        out_cand[m].x[s] = lag_x[TailLag-1][m][s];
        out_cand[m].u[s] = tail_u[Last][m][s];
      end
    end
  end

  // saturated candidates

  logic [1:0] sat_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_count <= '0;
      sat_inc   <= '0;
    end else begin
      sat_count <= '0;
      if (out_valid) begin
        sat_count <= 2'(out_cand[0].active && out_cand[0].sat) +
            2'(out_cand[1].active && out_cand[1].sat);
      end
      sat_inc <= IncW'(sat_count);
    end
  end

`ifndef SYNTHESIS
  logic [1:0] arrival_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_gap <= 2'(VectorPeriod - 1);
    end else if (in_valid) begin
      arrival_gap <= '0;
    end else if (arrival_gap != 2'(VectorPeriod - 1)) begin
      arrival_gap <= arrival_gap + 1'b1;
    end
  end

  ilm_chase_vector_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> arrival_gap == 2'(VectorPeriod - 1));
  ilm_chase_uplink :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_vec.tag.dir == ILM_DIR_UL);
  ilm_chase_out_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_pair == 2'd0 |-> first_line[TailLag-1]);
  ilm_chase_sat_bound :
  assert property (@(posedge clk) disable iff (!rst_n) sat_inc <= IncW'(Lanes));
`endif

endmodule
