module ilm_sfa_dl
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter int unsigned AmountW = 7,
    localparam int unsigned Width = ports_per_beat(Cfg),
    localparam int unsigned Lanes = sfa_macs(Cfg) / Width,
    localparam int unsigned PhaseW = $clog2(VectorPeriod),
    localparam int unsigned TermW = SampleW + CoefW + 1,
    localparam int unsigned ScaleW = DlScaleW
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic [ScaleW-1:0] dl_scale,

    input logic                     term_valid,
    input logic        [PhaseW-1:0] term_phase,
    input logic signed [ TermW-1:0] term_re   [Lanes][Width],
    input logic signed [ TermW-1:0] term_im   [Lanes][Width],

    input  logic                       info_valid,
    input  ilm_vec_tag_t               info_tag,
    input  logic         [AmountW-1:0] info_right,
    input  logic         [AmountW-1:0] info_left,
    output logic                       info_pop,

    output logic                                    tx_valid,
    output ilm_vec_tag_t                            tx_tag,
    output logic         [        1:0]              tx_index,
    output logic         [2*Width-1:0][SampleW-1:0] tx_data,
    output logic         [   IncW-1:0]              clip_inc
);

  localparam int unsigned Beats = beats_per_vector(Cfg);
  localparam int unsigned Layers = Cfg.layers;
  localparam int unsigned Levels = $clog2(Lanes);
  localparam int unsigned BeatCycles = Layers / Lanes;
  localparam int unsigned StepW = (BeatCycles > 1) ? $clog2(BeatCycles) : 1;
  localparam int unsigned Parts = 2 * Width;
  localparam int unsigned StepParts = Parts / BeatCycles;
  // the sum over the layers keeps the width of eight layers at the smaller configurations
  localparam int unsigned AccW = TermW + max2(3, $clog2(Layers));
  localparam int unsigned LowW = 19;
  localparam int unsigned HighW = AccW - LowW;
  localparam int unsigned LowProductW = LowW + ScaleW;
  localparam int unsigned HighProductW = HighW + ScaleW + 1;
  localparam int unsigned ProductW = AccW + ScaleW + 1;
  localparam int unsigned RoundW = ProductW + 1;
  localparam int unsigned LeftMax = SampleW;
  localparam int unsigned WideW = RoundW + LeftMax;

  if (Lanes == 0 || (Lanes & (Lanes - 1)) != 0 || Layers % Lanes != 0) begin : g_bad_lanes
    $error("ilm_sfa_dl: ports x layers / 32 must be a power of two that divides the layer count");
  end
  if (BeatCycles * Beats != VectorPeriod) begin : g_bad_beats
    $error("ilm_sfa_dl: one vector must fill the 4-cycle vector period");
  end

  // sum across the lanes, one level per stage

  logic signed [AccW-1:0]             node_re    [Levels+1][Lanes][Width];
  logic signed [AccW-1:0]             node_im    [Levels+1][Lanes][Width];
  logic        [Levels:0]             node_valid;
  logic        [Levels:0][PhaseW-1:0] node_phase;

  always_comb begin
    for (int m = 0; m < Lanes; m++) begin
      for (int p = 0; p < Width; p++) begin
        node_re[0][m][p] = AccW'(term_re[m][p]);
        node_im[0][m][p] = AccW'(term_im[m][p]);
      end
    end
  end

  assign node_valid[0] = term_valid;
  assign node_phase[0] = term_phase;

  for (genvar k = 1; k <= Levels; k++) begin : g_level
    localparam int unsigned Nodes = Lanes >> k;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        node_valid[k] <= 1'b0;
        node_phase[k] <= '0;
      end else begin
        node_valid[k] <= node_valid[k-1];
        node_phase[k] <= node_phase[k-1];
      end
    end

    always_ff @(posedge clk) begin
      for (int i = 0; i < Nodes; i++) begin
        for (int p = 0; p < Width; p++) begin
          node_re[k][i][p] <= node_re[k-1][2*i][p] + node_re[k-1][2*i+1][p];
          node_im[k][i][p] <= node_im[k-1][2*i][p] + node_im[k-1][2*i+1][p];
        end
      end
    end

    // upper nodes of a level are never read
    always_comb begin
      for (int i = Nodes; i < Lanes; i++) begin
        for (int p = 0; p < Width; p++) begin
          node_re[k][i][p] = '0;
          node_im[k][i][p] = '0;
        end
      end
    end
  end

  // accumulation over the cycles of one output beat

  logic                     sum_valid;
  logic        [PhaseW-1:0] sum_step;
  logic                     sum_first;
  logic                     sum_last;
  logic                     beat_done;
  logic signed [  AccW-1:0] acc_re    [Width];
  logic signed [  AccW-1:0] acc_im    [Width];

  // The beat cycles divide the vector period, so they are a power of two and the low phase bits
  // count them.
  assign sum_step  = node_phase[Levels] & PhaseW'(BeatCycles - 1);
  assign sum_valid = node_valid[Levels];
  assign sum_first = sum_step == '0;
  assign sum_last  = sum_step == PhaseW'(BeatCycles - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_done <= 1'b0;
    end else begin
      beat_done <= sum_valid && sum_last;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_valid) begin
      for (int p = 0; p < Width; p++) begin
        acc_re[p] <= (sum_first ? '0 : acc_re[p]) + node_re[Levels][0][p];
        acc_im[p] <= (sum_first ? '0 : acc_im[p]) + node_im[Levels][0][p];
      end
    end
  end

  // completed beats, taken apart over the beat's cycles

  typedef struct packed {
    ilm_vec_tag_t       tag;
    logic [1:0]         beat;
    logic [AmountW-1:0] right;
    logic [AmountW-1:0] left;
    logic [StepW-1:0]   step;
  } step_info_t;

  logic signed [ AccW-1:0] held        [Parts];
  step_info_t              held_info;
  logic        [      1:0] beat_count;
  logic                    step_active;
  logic        [StepW-1:0] step;
  logic                    step_valid;
  step_info_t              step_info;

  assign info_pop = beat_done && beat_count == 2'(Beats - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count  <= '0;
      step_active <= 1'b0;
      step        <= '0;
    end else begin
      if (beat_done) begin
        beat_count <= (beat_count == 2'(Beats - 1)) ? '0 : beat_count + 1'b1;
      end
      if (beat_done) begin
        step_active <= 1'b1;
        step        <= '0;
      end else if (step_active) begin
        step_active <= 32'(step) != BeatCycles - 1;
        step        <= step + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_done) begin
      for (int p = 0; p < Width; p++) begin
        held[2*p]   <= acc_re[p];
        held[2*p+1] <= acc_im[p];
      end
      held_info.tag   <= info_tag;
      held_info.beat  <= beat_count;
      held_info.right <= info_right;
      held_info.left  <= info_left;
      held_info.step  <= '0;
    end
  end

  assign step_valid = step_active;

  always_comb begin
    step_info = held_info;
    step_info.step = step;
  end

  // scale by DL_SCALE, with the wide operand split in two

  // the scale changes only at a bank swap, long before the slot's first beat gets here, so it is
  // registered to keep the input off the multiplier path
  logic [ScaleW-1:0] scale;

  always_ff @(posedge clk) begin
    scale <= dl_scale;
  end

  logic                           scale_valid;
  step_info_t                     scale_info;
  logic        [ LowProductW-1:0] low_product   [StepParts];
  logic signed [HighProductW-1:0] high_product  [StepParts];
  logic                           product_valid;
  step_info_t                     product_info;
  logic signed [    ProductW-1:0] product       [StepParts];
  logic                           round_valid;
  step_info_t                     round_info;
  logic signed [      RoundW-1:0] rounded       [StepParts];
  logic        [      RoundW-1:0] half;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_valid   <= 1'b0;
      product_valid <= 1'b0;
      round_valid   <= 1'b0;
    end else begin
      scale_valid   <= step_valid;
      product_valid <= scale_valid;
      round_valid   <= product_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (step_valid) begin
      scale_info <= step_info;
      for (int j = 0; j < StepParts; j++) begin
        logic signed [AccW-1:0] operand;
        operand = held[32'(step)*StepParts+j];
        low_product[j] <= LowProductW'(operand[LowW-1:0]) * LowProductW'(scale);
        high_product[j] <= HighProductW'($signed(
            operand[AccW-1:LowW]
        )) * $signed(
            HighProductW'({1'b0, scale})
        );
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scale_valid) begin
      product_info <= scale_info;
      for (int j = 0; j < StepParts; j++) begin
        product[j] <= (ProductW'(high_product[j]) <<< LowW) + ProductW'({1'b0, low_product[j]});
      end
    end
  end

  assign half = (RoundW'(1) << product_info.right) >> 1;

  always_ff @(posedge clk) begin
    if (product_valid) begin
      round_info <= product_info;
      for (int j = 0; j < StepParts; j++) begin
        rounded[j] <= RoundW'(product[j]) + $signed(half);
      end
    end
  end

  // shift, saturate and assemble the beat

  function automatic logic signed [SampleW:0] shift_part(logic signed [RoundW-1:0] value,
                                                         logic [AmountW-1:0] amount);
    logic signed [WideW-1:0] wide;
    logic sat_high;
    logic sat_low;
    wide = $signed({value, {LeftMax{1'b0}}}) >>> amount;
    sat_high = !wide[WideW-1] && wide[WideW-2:SampleW-1] != '0;
    sat_low = wide[WideW-1] && wide[WideW-2:SampleW-1] != '1;
    if (sat_high) begin
      return {1'b1, 1'b0, {(SampleW - 1) {1'b1}}};
    end else if (sat_low) begin
      return {1'b1, 1'b1, {(SampleW - 1) {1'b0}}};
    end
    return {1'b0, wide[SampleW-1:0]};
  endfunction

  logic        [  AmountW-1:0] amount;
  logic signed [  SampleW-1:0] shifted     [StepParts];
  logic        [StepParts-1:0] shifted_sat;

  assign amount = AmountW'(LeftMax) + round_info.right - round_info.left;

  always_comb begin
    for (int j = 0; j < StepParts; j++) begin
      {shifted_sat[j], shifted[j]} = shift_part(rounded[j], amount);
      if (round_info.tag.erased) begin
        shifted_sat[j] = 1'b0;
        shifted[j] = '0;
      end
    end
  end

  logic         [Parts-1:0][SampleW-1:0] assembly;
  ilm_vec_tag_t                          out_tag;
  logic         [      1:0]              out_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_valid <= 1'b0;
      clip_inc <= '0;
    end else begin
      tx_valid <= round_valid && 32'(round_info.step) == BeatCycles - 1;
      clip_inc <= round_valid ? IncW'($countones(shifted_sat)) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (round_valid) begin
      for (int j = 0; j < StepParts; j++) begin
        assembly[32'(round_info.step)*StepParts+j] <= shifted[j];
      end
      out_tag   <= round_info.tag;
      out_index <= round_info.beat;
    end
  end

  assign tx_tag   = out_tag;
  assign tx_index = out_index;
  assign tx_data  = assembly;

`ifndef SYNTHESIS
  ilm_sfa_dl_info_present :
  assert property (@(posedge clk) disable iff (!rst_n) beat_done |-> info_valid);
  ilm_sfa_dl_info_direction :
  assert property (@(posedge clk) disable iff (!rst_n) beat_done |-> info_tag.dir == ILM_DIR_DL);
  // a beat is taken apart before the next one completes
  ilm_sfa_dl_step_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_done |-> !step_active || 32'(step) == BeatCycles - 1);
  ilm_sfa_dl_beat_phases :
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_valid && !sum_last |=> sum_valid && !sum_first);
  ilm_sfa_dl_clip_bound :
  assert property (@(posedge clk) disable iff (!rst_n) clip_inc <= IncW'(StepParts));
`endif

endmodule
