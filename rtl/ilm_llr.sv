module ilm_llr
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    localparam int unsigned ScaleW = 12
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

    input logic [ScaleW-1:0] llr_scale,

    input logic           in_valid,
    input ilm_layer_vec_t in_vec,

    output logic                    out_valid,
    output ilm_llr_vec_t            out,
    output logic         [IncW-1:0] clip_inc
);

  localparam int unsigned Layers = Cfg.layers;
  localparam int unsigned Lanes = (Layers + VectorPeriod - 1) / VectorPeriod;
  localparam int unsigned Entries = 2;
  localparam int unsigned WordIndexW = 7;
  localparam int unsigned PhaseW = $clog2(VectorPeriod);
  localparam int unsigned LayerIndexW = $clog2(MaxLayers + 1);
  localparam int unsigned Folds = MaxBitsPerSymbol / 2;
  localparam int unsigned DimBitsW = $clog2(Folds + 1);
  localparam int unsigned MantW = 16;
  localparam int unsigned WeightW = MantW + ScaleW;
  localparam int unsigned AmountW = 6;
  localparam int unsigned RecordShift = 14;
  localparam int unsigned AmountMax = 47;
  localparam int unsigned Delay = 6;
  localparam int unsigned InfoDepth = 4;
  localparam int unsigned InfoCountW = $clog2(InfoDepth + 1);

  if (Layers == 0 || Layers > MaxLayers) begin : g_bad_layers
    $error("ilm_llr: 1 to 8 layers");
  end

  function automatic logic [DimBitsW-1:0] dim_bits(logic [3:0] code);
    return DimBitsW'(mod_bits(code) / 2);
  endfunction

  // coefficient cache

  logic                  arrive_entry;
  logic [   Entries-1:0] busy;
  logic                  write_valid;
  logic                  write_entry;
  logic                  write_record;
  logic [WordIndexW-1:0] write_word;
  logic [     WordW-1:0] write_data;

  ilm_coef_cache #(
      .FilterWords(0)
  ) u_cache (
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
      .busy             (busy),
      .write_valid      (write_valid),
      .write_entry      (write_entry),
      .write_record     (write_record),
      .write_word       (write_word),
      .write_data       (write_data)
  );

  ilm_layer_rec_t [MaxLayers-1:0] entry_rec   [Entries];
  logic           [LayerCntW-1:0] entry_layers[Entries];
  // the layer count is the only field of the group record used here
  /* verilator lint_off UNUSEDSIGNAL */
  ilm_group_rec_t                 write_group;
  /* verilator lint_on UNUSEDSIGNAL */

  assign write_group = ilm_group_rec_t'(write_data);

  always_ff @(posedge clk) begin
    if (write_valid && write_record && write_word == WordIndexW'(0)) begin
      entry_rec[write_entry] <= write_data;
    end
    if (write_valid && write_record && write_word == WordIndexW'(1)) begin
      entry_layers[write_entry] <= write_group.layers;
    end
  end

  // input vector, held for the four phases

  logic                                held_valid;
  logic [MaxLayers-1:0][2*SampleW-1:0] held_z;
  logic                                held_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
      held_entry <= 1'b0;
    end else begin
      held_valid <= in_valid;
      if (in_valid) begin
        held_entry <= arrive_entry;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      held_z <= in_vec.z;
    end
  end

  // phase sequence, Lanes layers per phase

  logic              issue_active;
  logic [PhaseW-1:0] issue_next;
  logic              issue_entry_q;
  logic              issue_valid;
  logic [PhaseW-1:0] issue_phase;
  logic              issue_entry;

  assign issue_valid = held_valid || issue_active;
  assign issue_phase = held_valid ? '0 : issue_next;
  assign issue_entry = held_valid ? held_entry : issue_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_active <= 1'b0;
      issue_next <= '0;
      issue_entry_q <= 1'b0;
    end else begin
      if (held_valid) begin
        issue_active <= 1'b1;
        issue_next <= PhaseW'(1);
        issue_entry_q <= held_entry;
      end else if (issue_active) begin
        issue_next <= issue_next + 1'b1;
        if (issue_next == PhaseW'(VectorPeriod - 1)) begin
          issue_active <= 1'b0;
        end
      end
    end
  end

  logic [Delay-1:0]             ctl_valid;
  logic [Delay-1:0][PhaseW-1:0] ctl_phase;
  logic [Delay-1:0]             ctl_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_valid <= '0;
      ctl_phase <= '0;
      ctl_entry <= '0;
    end else begin
      ctl_valid <= {ctl_valid[Delay-2:0], issue_valid};
      ctl_phase <= {ctl_phase[Delay-2:0], issue_phase};
      ctl_entry <= {ctl_entry[Delay-2:0], issue_entry};
    end
  end

  always_comb begin
    busy = '0;
    busy[issue_entry] = issue_valid;
    for (int j = 0; j < Delay; j++) begin
      if (ctl_valid[j]) begin
        busy[ctl_entry[j]] = 1'b1;
      end
    end
  end

  // vector information, from the input to the output

  logic                          info_push_ready;
  logic                          info_valid;
  ilm_vec_tag_t                  info;
  logic                          info_pop;
  logic         [InfoCountW-1:0] info_count;

  ilm_fifo #(
      .T    (ilm_vec_tag_t),
      .Depth(InfoDepth)
  ) u_info (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(in_valid),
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
  logic              write_entry_marker;

  assign write_phase = ctl_valid[Delay-1];
  assign write_phase_index = ctl_phase[Delay-1];
  assign write_entry_marker = ctl_entry[Delay-1];

  logic signed [LlrW-1:0] lane_llr [Lanes][MaxBitsPerSymbol];
  logic                   lane_clip[Lanes][MaxBitsPerSymbol];

  for (genvar m = 0; m < Lanes; m++) begin : g_lane
    logic [LayerIndexW-1:0]                         layer;
    logic [      MantW-1:0]                         mant;
    logic [    AmountW-1:0]                         shift;
    logic [  2*SampleW-1:0]                         z;
    logic [   DimBitsW-1:0]                         bits;
    logic [    WeightW-1:0]                         weight_1;
    logic [    WeightW-1:0]                         weight_2;
    logic [    AmountW-1:0]                         amount_1;
    logic [    AmountW-1:0]                         amount_2;

    logic [            1:0][Folds-1:0][  Folds-1:0] mag;
    logic [            1:0][Folds-1:0][SampleW-1:0] distance;
    logic [            1:0][Folds-1:0]              negative;
    logic [            1:0]                         fold_valid;

    assign layer = LayerIndexW'(issue_phase) * LayerIndexW'(Lanes) + LayerIndexW'(m);

    always_comb begin
      mant = '0;
      shift = '0;
      z = '0;
      bits = '0;
      if (32'(layer) < Layers) begin
        mant = entry_rec[issue_entry][layer[LayerW-1:0]].weight_mant;
        shift = entry_rec[issue_entry][layer[LayerW-1:0]].weight_shift;
        z = held_z[layer[LayerW-1:0]];
        bits = dim_bits(entry_rec[issue_entry][layer[LayerW-1:0]].mod_code);
      end
    end

    always_ff @(posedge clk) begin
      weight_1 <= WeightW'(mant) * WeightW'(llr_scale);
      amount_1 <= (32'(shift) + RecordShift > AmountMax) ? AmountW'(AmountMax) :
          shift + AmountW'(RecordShift);
      weight_2 <= weight_1;
      amount_2 <= amount_1;
    end

    for (genvar d = 0; d < 2; d++) begin : g_dim
      ilm_llr_pam u_pam (
          .clk      (clk),
          .rst_n    (rst_n),
          .valid_in (issue_valid),
          .value    (z[d*SampleW+:SampleW]),
          .dim_bits (bits),
          .mag      (mag[d]),
          .distance (distance[d]),
          .negative (negative[d]),
          .valid_out(fold_valid[d])
      );

      for (genvar i = 0; i < Folds; i++) begin : g_fold
        ilm_llr_scale u_scale (
            .clk     (clk),
            .rst_n   (rst_n),
            .valid_in(fold_valid[d]),
            .mag     (mag[d][i]),
            .distance(distance[d][i]),
            .negative(negative[d][i]),
            .weight  (weight_2),
            .amount  (amount_2),
            .llr     (lane_llr[m][2*i+d]),
            .clip    (lane_clip[m][2*i+d])
        );
      end
    end
  end

  // output assembly, one phase per cycle

  logic signed  [ LlrW-1:0]                       llr_q        [Layers] [MaxBitsPerSymbol];
  logic         [      3:0]                       bits_q       [Layers];
  logic         [  UeW-1:0]                       ue_q         [Layers];
  ilm_vec_tag_t                                   tag_q;
  logic         [Lanes-1:0][MaxBitsPerSymbol-1:0] clip_flags;
  logic         [Lanes-1:0][MaxBitsPerSymbol-1:0] clip_q;

  logic         [Lanes-1:0][     LayerIndexW-1:0] write_layer;
  logic         [Lanes-1:0]                       write_active;
  logic         [Lanes-1:0][                 3:0] write_bits;
  logic         [Lanes-1:0][             UeW-1:0] write_ue;
  logic         [Lanes-1:0][MaxBitsPerSymbol-1:0] write_keep;

  always_comb begin
    clip_flags = '0;
    for (int m = 0; m < Lanes; m++) begin
      write_layer[m] = LayerIndexW'(write_phase_index) * LayerIndexW'(Lanes) + LayerIndexW'(m);
      write_active[m] = 32'(write_layer[m]) < Layers &&
          LayerCntW'(write_layer[m]) < entry_layers[write_entry_marker];
      write_bits[m] = '0;
      write_ue[m] = '0;
      if (write_active[m]) begin
        write_bits[m] =
            4'(mod_bits(entry_rec[write_entry_marker][write_layer[m][LayerW-1:0]].mod_code));
        write_ue[m] = entry_rec[write_entry_marker][write_layer[m][LayerW-1:0]].ue;
      end
      for (int j = 0; j < MaxBitsPerSymbol; j++) begin
        write_keep[m][j] = !info.erased && 4'(j) < write_bits[m];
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
  logic [PhaseW-1:0] arrival_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_gap <= PhaseW'(VectorPeriod - 1);
    end else if (in_valid) begin
      arrival_gap <= '0;
    end else if (arrival_gap != PhaseW'(VectorPeriod - 1)) begin
      arrival_gap <= arrival_gap + 1'b1;
    end
  end

  ilm_llr_vector_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> arrival_gap == PhaseW'(VectorPeriod - 1));
  ilm_llr_group_cached :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> (cache_state.valid[0] && cache_state.group[0] == in_vec.tag.group) ||
      (cache_state.valid[1] && cache_state.group[1] == in_vec.tag.group));
  ilm_llr_uplink :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_vec.tag.dir == ILM_DIR_UL);
  ilm_llr_info_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> info_push_ready);
  ilm_llr_info_present :
  assert property (@(posedge clk) disable iff (!rst_n) write_phase |-> info_valid);
  ilm_llr_info_depth :
  assert property (@(posedge clk) disable iff (!rst_n) info_count < InfoCountW'(InfoDepth));
  ilm_llr_issue_whole :
  assert property (@(posedge clk) disable iff (!rst_n) held_valid |-> !issue_active);
  ilm_llr_clip_bound :
  assert property (@(posedge clk) disable iff (!rst_n) clip_inc <= IncW'(Lanes * MaxBitsPerSymbol));
`endif

endmodule
