module ilm_llr_lane
  import ilm_pkg::*;
#(
    parameter int unsigned Delay = 6,
    localparam int unsigned Cands = MaxCands,
    localparam int unsigned Bits = MaxBitsPerSymbol,
    localparam int unsigned Folds = MaxBitsPerSymbol / 2,
    localparam int unsigned DimBitsW = $clog2(Folds + 1),
    localparam int unsigned WeightW = WeightMantW + LlrScaleW,
    localparam int unsigned TermW = CostW
) (
    input logic clk,
    input logic rst_n,

    input logic [LlrScaleW-1:0] llr_scale,

    // one layer per cycle, with the ranked list of its vector
    input logic                                     issue_valid,
    input logic                                     issue_list,
    input logic           [         1:0]            issue_mode,
    input logic           [         1:0][TermW-1:0] issue_offset,
    input logic           [   Cands-1:0]            issue_active,
    input logic           [   Cands-1:0][CostW-1:0] issue_cost,
    input logic                                     present,
    input logic                                     carry,
    input logic                                     first_stage,
    // the reserved bits of the layer record go unused
    /* verilator lint_off UNUSEDSIGNAL */
    input ilm_layer_rec_t                           rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [2*ZPartW-1:0]            value,
    input logic           [   Cands-1:0][ Bits-1:0] cand_bits,

    output logic signed [LlrW-1:0] llr     [Bits],
    output logic                   clip    [Bits],
    output logic        [     3:0] out_bits,
    output logic        [ UeW-1:0] out_ue
);

  localparam int unsigned AmountW = 6;
  localparam int unsigned RecordShift = ZFracW + 5;
  localparam int unsigned AmountMax = 63;
  localparam int unsigned CostShift = 17;

  function automatic logic [DimBitsW-1:0] dim_bits(logic [3:0] code);
    return DimBitsW'(mod_bits(code) >> 1);
  endfunction

  logic [WeightMantW-1:0]                        mant;
  logic [    AmountW-1:0]                        shift;
  logic [   2*ZPartW-1:0]                        z;
  logic [   DimBitsW-1:0]                        part_bits;
  logic [    WeightW-1:0]                        weight_1;
  logic [    WeightW-1:0]                        weight_2;
  logic [    AmountW-1:0]                        amount_1;
  logic [    AmountW-1:0]                        amount_2;

  logic [            1:0][Folds-1:0][ Folds-1:0] mag;
  logic [            1:0][Folds-1:0][ZPartW-1:0] distance;
  logic [            1:0][Folds-1:0]             negative;
  logic [            1:0]                        fold_valid;

  always_comb begin
    mant = '0;
    shift = '0;
    z = '0;
    part_bits = '0;
    if (present) begin
      mant = rec.weight_mant;
      shift = rec.weight_shift;
      z = value;
      part_bits = dim_bits(rec.mod_code);
    end
  end

  // counter-hypothesis of each bit: the first candidate in rank order whose bit differs

  logic [Bits-1:0]                       counter_found;
  logic [Bits-1:0][TermW-1:0]            counter_term;
  logic [Bits-1:0]                       best_bit;
  logic [     1:0][ Bits-1:0]            direct_d;
  logic [     1:0][ Bits-1:0][TermW-1:0] term_d;
  logic [     1:0][ Bits-1:0]            sign_d;
  logic [     1:0][ Bits-1:0]            list_d;
  logic [     1:0][      1:0][TermW-1:0] offset_d;

  always_comb begin
    for (int i = 0; i < Bits; i++) begin
      best_bit[i] = cand_bits[0][i];
      counter_found[i] = 1'b0;
      counter_term[i] = '0;
      for (int r = Cands - 1; r >= 1; r--) begin
        if (issue_active[r] && cand_bits[r][i] != best_bit[i]) begin
          counter_found[i] = 1'b1;
          counter_term[i]  = issue_cost[r] - issue_cost[0];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    weight_1 <= WeightW'(mant) * WeightW'(llr_scale);
    amount_1 <= (32'(shift) + RecordShift > AmountMax) ? AmountW'(AmountMax) :
        shift + AmountW'(RecordShift);
    weight_2 <= weight_1;
    amount_2 <= amount_1;
    direct_d[0] <= issue_list ? counter_found : '0;
    term_d[0] <= counter_term;
    sign_d[0] <= best_bit;
    for (int i = 0; i < Bits; i++) begin
      list_d[0][i] <= present && carry && issue_active[0] && first_stage &&
          issue_mode == ILM_MODE_CHASE && !counter_found[i] && i / 2 < 32'(part_bits);
    end
    offset_d[0] <= issue_offset;
    direct_d[1] <= direct_d[0];
    term_d[1]   <= term_d[0];
    sign_d[1]   <= sign_d[0];
    list_d[1]   <= list_d[0];
    offset_d[1] <= offset_d[0];
  end

  // issue_list is steady over the four phases of a vector
  logic list_2;
  logic list_3;

  always_ff @(posedge clk) begin
    list_2 <= issue_list;
    list_3 <= list_2;
  end

  // folds and scaling of each dimension

  for (genvar d = 0; d < 2; d++) begin : g_dim
    ilm_llr_pam u_pam (
        .clk      (clk),
        .rst_n    (rst_n),
        .valid_in (issue_valid),
        .value    (z[d*ZPartW+:ZPartW]),
        .dim_bits (part_bits),
        .mag      (mag[d]),
        .distance (distance[d]),
        .negative (negative[d]),
        .valid_out(fold_valid[d])
    );

    for (genvar i = 0; i < Folds; i++) begin : g_fold
      localparam int unsigned Bit = 2 * i + d;

      logic direct;
      logic sign;

      assign direct = direct_d[1][Bit];
      assign sign   = list_3 ? sign_d[1][Bit] : negative[d][i];

      ilm_llr_scale u_scale (
          .clk        (clk),
          .rst_n      (rst_n),
          .valid_in   (fold_valid[d]),
          .mag        (mag[d][i]),
          .distance   (distance[d][i]),
          .offset     (list_d[1][Bit] ? offset_d[1][d] : '0),
          .direct     (direct),
          .direct_term(term_d[1][Bit]),
          .negative   (sign),
          .weight     (direct ? WeightW'(llr_scale) : weight_2),
          .amount     (direct ? AmountW'(CostShift) : amount_2),
          .llr        (llr[Bit]),
          .clip       (clip[Bit])
      );
    end
  end

  // bit count and UE of the layer, in step with the results

  logic [Delay-1:0][3:0] bits_d;
  logic [Delay-1:0][UeW-1:0] ue_d;

  always_ff @(posedge clk) begin
    bits_d[0] <= (present && carry) ? 4'(mod_bits(rec.mod_code)) : '0;
    ue_d[0]   <= (present && carry) ? rec.ue : '0;
    for (int j = 1; j < Delay; j++) begin
      bits_d[j] <= bits_d[j-1];
      ue_d[j]   <= ue_d[j-1];
    end
  end

  assign out_bits = bits_d[Delay-1];
  assign out_ue   = ue_d[Delay-1];

endmodule
