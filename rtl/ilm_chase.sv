module ilm_chase
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter type LayerVecT,
    parameter type WsRspT,
    parameter type CandT,
    parameter type DetVecT,
    parameter type DetRecT,
    parameter type GroupRecT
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
    input  WsRspT       ws_rsp,

    input logic     in_valid,
    input LayerVecT in_vec,

    output logic                   out_valid,
    output logic   [          1:0] out_pair,
    output DetVecT                 out_vec,
    output CandT   [CandLanes-1:0] out_cand,
    output logic   [     IncW-1:0] sat_inc
);

  localparam int unsigned Layers = Cfg.layers;
  localparam int unsigned LayerW = layer_w(Cfg);
  localparam int unsigned LayerCntW = layer_cnt_w(Cfg);
  localparam int unsigned Lanes = CandLanes;
  localparam int unsigned XW = 2 * LevelW;
  localparam int unsigned ZW = 2 * ZPartW;
  localparam int unsigned TagBits = $bits(ilm_vec_tag_t);
  localparam int unsigned Stages = Layers;
  localparam int unsigned RowWords = ws_row_words(Cfg);
  localparam int unsigned FeedbackWords = ws_feedback_words(Cfg);
  localparam int unsigned RecordWords = ws_record_words(Cfg);
  localparam int unsigned GroupWord = ws_group_record_word(Cfg);
  localparam int unsigned WordIndexW = 7;
  localparam int unsigned RecW = 2 * CoefW;
  localparam int unsigned ListLatency = 10;
  localparam int unsigned StageLatency = 4;
  localparam int unsigned TailLag = 10;
  localparam int unsigned OutFront = ListLatency + StageLatency * (Stages - 1);

  // A slot's terms are last read TailLag cycles after the last stage, when the record joins the
  // vector at the output. With a group change every PrbCycles and a fill of at most FillCycles,
  // this many slots let every fill start in time (3 at 4 and 8 layers, 4 at 16).
  localparam int unsigned SlotHold = OutFront + TailLag;
  localparam int unsigned PrbCycles = ScPerPrb * VectorPeriod;
  localparam int unsigned FillCycles = 40;
  localparam int unsigned SlotLate = SlotHold + FillCycles - VectorPeriod;
  localparam int unsigned Slots = 1 + (SlotLate + PrbCycles - 1) / PrbCycles;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned HoldW = Layers * ZW + TagBits + SlotW;

  if (Layers < 2 || Layers > 16) begin : g_bad_layers
    $error("ilm_chase: 2 to 16 layers");
  end

  // record of one layer, empty for a detection order entry past the layers
  function automatic ilm_layer_rec_t layer_of(ilm_layer_rec_t [Layers-1:0] layer,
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

  // fill and slots

  logic                             arrive_entry;
  logic [           1:0]            hold;
  logic                             start;
  logic                             start_entry;
  logic                             word_valid;
  logic                             word_entry;
  logic                             word_record;
  logic [WordIndexW-1:0]            word_index;
  logic [     WordW-1:0]            word_data;
  logic [     SlotW-1:0]            arrive_slot;
  logic [           1:0][SlotW-1:0] entry_slot;
  logic [     SlotW-1:0]            word_slot;
  logic                             arrive_open;
  logic                             arrived;
  logic [    GroupW-1:0]            arrived_group;

  // the fill sees only the first vector of each group, as an entry can move on to the group
  // after next while the last vectors of the group before are still on their way here
  assign arrive_open = !arrived || in_vec.tag.group != arrived_group;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrived <= 1'b0;
      arrived_group <= '0;
    end else if (swap) begin
      arrived <= 1'b0;
    end else if (in_valid) begin
      arrived <= 1'b1;
      arrived_group <= in_vec.tag.group;
    end
  end

  ilm_chase_fill #(
      .FeedbackWords(FeedbackWords),
      .RecordWords  (RecordWords),
      .WsRspT       (WsRspT)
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
      .arrive           (in_valid && arrive_open),
      .arrive_group     (in_vec.tag.group),
      .arrive_next_valid(in_vec.tag.next_valid),
      .arrive_next_group(in_vec.tag.next_group),
      .arrive_entry     (arrive_entry),
      .hold             (hold),
      .start            (start),
      .start_entry      (start_entry),
      .word_valid       (word_valid),
      .word_entry       (word_entry),
      .word_record      (word_record),
      .word_index       (word_index),
      .word_data        (word_data)
  );

  ilm_chase_slots #(
      .Slots   (Slots),
      .SlotHold(SlotHold)
  ) u_slots (
      .clk         (clk),
      .rst_n       (rst_n),
      .swap        (swap),
      .start       (start),
      .start_entry (start_entry),
      .arrive      (in_valid),
      .arrive_open (arrive_open),
      .arrive_entry(arrive_entry),
      .word_valid  (word_valid),
      .word_entry  (word_entry),
      .hold        (hold),
      .arrive_slot (arrive_slot),
      .entry_slot  (entry_slot)
  );

  assign word_slot = entry_slot[word_entry];

  // group records of each slot

  logic                            feedback_write;
  logic                            record_write;
  // a record keeps only the fields that the stages and ilm_llr read
  /* verilator lint_off UNUSEDSIGNAL */
  GroupRecT                        group_word;
  /* verilator lint_on UNUSEDSIGNAL */
  DetRecT                          rec_store           [Slots];
  logic        [              3:0] list_size_store     [Slots];
  logic signed [         ExpW-1:0] feedback_shift_store[Slots];
  logic        [EnergyWeightW-1:0] list_energy_store   [Slots];

  assign feedback_write = word_valid && !word_record;
  assign record_write = word_valid && word_record;
  assign group_word = GroupRecT'(word_data);

  always_ff @(posedge clk) begin
    for (int p = 0; p < RowWords; p++) begin
      if (record_write && word_index == WordIndexW'(p)) begin
        for (int j = 0; j < WordEntries; j++) begin
          if (p * WordEntries + j < Layers) begin
            rec_store[word_slot].layer[p*WordEntries+j] <= word_data[j*RecW+:RecW];
          end
        end
      end
    end
    if (record_write && word_index == WordIndexW'(GroupWord)) begin
      rec_store[word_slot].mode <= group_word.mode;
      rec_store[word_slot].layers <=
          (32'(group_word.layers) > Layers) ? LayerCntW'(Layers) : group_word.layers;
      rec_store[word_slot].perm <= group_word.perm;
      list_size_store[word_slot] <= group_word.list_size;
      feedback_shift_store[word_slot] <= group_word.feedback_shift;
    end
    // each stage's energy weight sits in its own field of its feedback row
    if (feedback_write && word_index == '0) begin
      list_energy_store[word_slot] <= word_data[EnergyWeightW-1:0];
    end
  end

  // stage 0: the list

  logic           [Stages-1:0]                                front_valid;
  logic           [Stages-1:0][      1:0]                     front_pair;
  // the last stage's slot goes unused, as the vector holder carries it to the output
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [Stages-1:0][SlotW-1:0]                     front_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [Stages-1:0][Lanes-1:0]                     front_active;
  logic           [Stages-1:0][Lanes-1:0][Layers-1:0][XW-1:0] front_x;
  logic           [Stages-1:0][Lanes-1:0][ CostW-1:0]         tail_cost;
  logic           [Stages-1:0][Lanes-1:0]                     tail_sat;
  logic           [Stages-1:0][Lanes-1:0][Layers-1:0][ZW-1:0] tail_u;
  logic           [Stages-1:0][HoldW-1:0]                     hold_line;

  logic           [ HoldW-1:0]                                in_hold;
  logic           [ SlotW-1:0]                                list_slot;
  // the list reads only the list layer's record
  /* verilator lint_off UNUSEDSIGNAL */
  DetRecT                                                     list_rec;
  ilm_layer_rec_t                                             list_layer_rec;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    in_hold = '0;
    for (int n = 0; n < Layers; n++) begin
      in_hold[n*ZW+:ZW] = in_vec.z[n];
    end
    in_hold[Layers*ZW+:TagBits] = in_vec.tag;
    in_hold[HoldW-1-:SlotW] = arrive_slot;
  end

  assign list_rec = rec_store[list_slot];
  assign list_layer_rec = layer_of(list_rec.layer, list_rec.perm[0]);

  ilm_chase_list #(
      .Cfg  (Cfg),
      .HoldW(HoldW),
      .SlotW(SlotW)
  ) u_list (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_slot     (arrive_slot),
      .in_erased   (in_vec.tag.erased),
      .in_hold     (in_hold),
      .terms_slot  (list_slot),
      .terms_mode  (list_rec.mode),
      .terms_layers(list_rec.layers),
      .terms_layer (list_rec.perm[0]),
      .terms_size  (list_size_store[list_slot]),
      .terms_code  (list_layer_rec.mod_code),
      .terms_mant  (list_layer_rec.weight_mant),
      .terms_shift (list_layer_rec.weight_shift),
      .terms_energy(list_energy_store[list_slot]),
      .out_valid   (front_valid[0]),
      .out_pair    (front_pair[0]),
      .out_slot    (front_slot[0]),
      .out_active  (front_active[0]),
      .out_x       (front_x[0]),
      .tail_cost   (tail_cost[0]),
      .tail_sat    (tail_sat[0]),
      .tail_u      (tail_u[0]),
      .hold_out    (hold_line[0])
  );

  // stages 1 and up: cancel, slice and weigh

  for (genvar s = 1; s < Stages; s++) begin : g_stage
    logic           [RowWords-1:0] row_write;
    // a stage reads only its own layer's record
    /* verilator lint_off UNUSEDSIGNAL */
    DetRecT                        rec;
    ilm_layer_rec_t                layer;
    /* verilator lint_on UNUSEDSIGNAL */
    logic           [  LayerW-1:0] select;
    logic                          live;

    for (genvar p = 0; p < RowWords; p++) begin : g_part
      assign row_write[p] = feedback_write && word_index == WordIndexW'(s * RowWords + p);
    end

    assign rec = rec_store[front_slot[s-1]];
    assign select = rec.perm[s];
    assign layer = layer_of(rec.layer, select);
    assign live = (rec.mode == ILM_MODE_DF || rec.mode == ILM_MODE_CHASE) &&
        32'(rec.layers) > s && 32'(select) < Layers;

    ilm_chase_stage #(
        .Cfg  (Cfg),
        .Stage(s),
        .Slots(Slots),
        .HoldW(HoldW)
    ) u_stage (
        .clk              (clk),
        .rst_n            (rst_n),
        .row_write        (row_write),
        .row_slot         (word_slot),
        .row_data         (word_data),
        .in_valid         (front_valid[s-1]),
        .in_pair          (front_pair[s-1]),
        .in_slot          (front_slot[s-1]),
        .in_active        (front_active[s-1]),
        .in_x             (front_x[s-1]),
        .in_code          (layer.mod_code),
        .in_mant          (layer.weight_mant),
        .in_shift         (layer.weight_shift),
        .in_select        (select),
        .in_feedback_shift(feedback_shift_store[front_slot[s-1]]),
        .in_live          (live),
        .out_valid        (front_valid[s]),
        .out_pair         (front_pair[s]),
        .out_slot         (front_slot[s]),
        .out_active       (front_active[s]),
        .out_x            (front_x[s]),
        .tail_cost_in     (tail_cost[s-1]),
        .tail_sat_in      (tail_sat[s-1]),
        .tail_u_in        (tail_u[s-1]),
        .tail_cost_out    (tail_cost[s]),
        .tail_sat_out     (tail_sat[s]),
        .tail_u_out       (tail_u[s]),
        .hold_in          (hold_line[s-1]),
        .hold_out         (hold_line[s])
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
      hold_x <= hold_line[Last];
    end
    if (first_line[4]) begin
      hold_y <= hold_x;
    end
  end

  always_ff @(posedge clk) begin
    if (first_line[8]) begin
      out_vec.tag <= hold_y[Layers*ZW+:TagBits];
      for (int n = 0; n < Layers; n++) begin
        out_vec.z[n] <= hold_y[n*ZW+:ZW];
      end
      out_vec.rec <= rec_store[hold_y[HoldW-1-:SlotW]];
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
  ilm_chase_record_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_valid |-> word_index < WordIndexW'(word_record ? RecordWords : FeedbackWords));
`endif

endmodule
