module ilm_order_sort_weight
  import ilm_pkg::*;
#(
    parameter  ilm_cfg_t    Cfg    = IlmCfgRef,
    localparam int unsigned Layers = Cfg.layers,
    localparam int unsigned RowW   = (Layers > 1) ? $clog2(Layers) : 1
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic             square_valid,
    input  logic [  QrW-1:0] square_value,
    output logic [2*QrW-1:0] square,

    input logic                       ctx_we,
    input logic        [    RowW-1:0] ctx_row,
    input logic        [OrderMuW-1:0] ctx_d,
    input logic        [         3:0] ctx_code,
    input logic signed [ OrderHW-1:0] ctx_h,

    input logic                   start,
    input logic        [RowW-1:0] start_row,
    input logic                   detect,
    input logic signed [ExpW-1:0] exponent,

    input logic        [ QrW-1:0] p1,
    input logic signed [ExpW-1:0] p1_exp,
    input logic        [ QrW-1:0] g1,
    input logic signed [ExpW-1:0] g1_exp,
    input logic        [ QrW-1:0] noise_mant,
    input logic signed [ExpW-1:0] noise_exp,

    output logic                    v_valid,
    output logic [        RowW-1:0] v_row,
    output logic [ WeightMantW-1:0] v_mant,
    output logic [WeightShiftW-1:0] v_shift,

    output logic                    w_valid,
    output logic [        RowW-1:0] w_row,
    output logic [ WeightMantW-1:0] w_mant,
    output logic [WeightShiftW-1:0] w_shift,
    output logic                    w_clamp,

    output logic                           g_valid,
    output logic        [        RowW-1:0] g_row,
    output logic        [  OrderGainW-1:0] g,
    output logic signed [        ExpW-1:0] g_exp,
    output logic signed [OrderRowExpW-1:0] row_exp,

    output logic                  big_g_valid,
    output logic [      RowW-1:0] big_g_row,
    output logic [OrderGainW-1:0] big_g
);

  // the rows follow one schedule from the alpha request, one multiplier op per offset
  localparam int unsigned Span = 20;
  localparam int unsigned AtP2 = 13;
  localparam int unsigned AtEnergy = 14;
  localparam int unsigned AtP3 = 15;
  localparam int unsigned AtG = 16;
  localparam int unsigned AtBigG = 18;
  localparam int unsigned MultLat = 2;
  localparam int unsigned AW = OrderMuW;
  localparam int unsigned BW = QrW;
  localparam int unsigned PW = AW + BW;
  localparam int unsigned BitsW = $clog2(PW + 1);
  localparam int unsigned ExpCalcW = 11;
  localparam int unsigned MantW = WeightMantW;
  localparam int unsigned ShiftTop = 2 ** WeightShiftW - 1;
  localparam logic [PW-1:0] Half = PW'(1) << (QrW - 1);

  typedef logic signed [ExpCalcW-1:0] exp_t;

  function automatic logic [QrW-1:0] inv_energy(logic [3:0] code);
    case (code)
      ILM_MOD_QPSK: return QrW'(8388608);
      ILM_MOD_QAM16: return QrW'(13421773);
      ILM_MOD_QAM64: return QrW'(12782641);
      default: return QrW'(12632257);
    endcase
  endfunction

  function automatic exp_t inv_energy_exp(logic [3:0] code);
    case (code)
      ILM_MOD_QPSK: return exp_t'(24);
      ILM_MOD_QAM16: return exp_t'(27);
      ILM_MOD_QAM64: return exp_t'(29);
      default: return exp_t'(31);
    endcase
  endfunction

  function automatic logic [QrW-1:0] root(logic [3:0] code);
    case (code)
      ILM_MOD_QPSK: return QrW'(11863283);
      ILM_MOD_QAM16: return QrW'(13263554);
      ILM_MOD_QAM64: return QrW'(13591098);
      default: return QrW'(13671758);
    endcase
  endfunction

  function automatic exp_t root_exp(logic [3:0] code);
    case (code)
      ILM_MOD_QPSK: return exp_t'(23);
      ILM_MOD_QAM16: return exp_t'(22);
      ILM_MOD_QAM64: return exp_t'(21);
      default: return exp_t'(20);
    endcase
  endfunction

  function automatic logic [BitsW-1:0] bit_length(logic [PW-1:0] value);
    logic [BitsW-1:0] bits;
    bits = '0;
    for (int position = 0; position < PW; position++) begin
      if (value[position]) bits = BitsW'(position + 1);
    end
    return bits;
  endfunction

  // rnd(x, r) for r > 0 and x * 2^-r otherwise, cut to 17 bits
  function automatic logic [MantW:0] scale(logic [PW-1:0] x, exp_t r);
    logic [PW:0] halves;
    if (r > 0) begin
      halves = (PW + 1)'(x >> (r - 1)) + 1'b1;
      return (MantW + 1)'(halves >> 1);
    end
    return (MantW + 1)'(x << (-r));
  endfunction

  // row context

  logic [OrderMuW-1:0] ctx_d_q   [Layers];
  logic [         3:0] ctx_code_q[Layers];
  logic [ OrderHW-1:0] ctx_h_q   [Layers];

  always_ff @(posedge clk) begin
    if (ctx_we) begin
      ctx_d_q[ctx_row]    <= ctx_d;
      ctx_code_q[ctx_row] <= ctx_code;
      ctx_h_q[ctx_row]    <= ctx_h;
    end
  end

  // schedule

  logic [  Span:1] at;
  logic [RowW-1:0] at_row[1:Span];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at <= '0;
    end else begin
      at <= {at[Span-1:1], start};
    end
  end

  always_ff @(posedge clk) begin
    at_row[1] <= start_row;
    for (int offset = 2; offset <= Span; offset++) begin
      at_row[offset] <= at_row[offset-1];
    end
  end

  // shared multiplier

  logic [AW-1:0] mult_a;
  logic [BW-1:0] mult_b;
  logic [PW-1:0] mult_addend;
  logic [PW-1:0] mult_p;

  always_comb begin
    mult_a = AW'(square_value);
    mult_b = square_value;
    mult_addend = '0;
    if (at[AtP2]) begin
      mult_a = AW'(p1);
      mult_b = inv_energy(ctx_code_q[at_row[AtP2]]);
      mult_addend = Half;
    end else if (at[AtEnergy]) begin
      mult_a = ctx_d_q[at_row[AtEnergy]];
      mult_b = inv_energy(ctx_code_q[at_row[AtEnergy]]);
    end else if (at[AtP3]) begin
      mult_a = ctx_d_q[at_row[AtP3]];
      mult_b = mult_p[2*QrW-1:QrW];
    end else if (at[AtG]) begin
      mult_a = AW'(g1);
      mult_b = root(ctx_code_q[at_row[AtG]]);
      mult_addend = Half;
    end else if (at[AtBigG]) begin
      mult_a = AW'(mult_p[2*QrW:QrW]);
      mult_b = noise_mant;
      mult_addend = Half;
    end
  end

  ilm_order_sort_mult #(
      .AW(AW),
      .BW(BW),
      .PW(PW)
  ) u_weight_mult (
      .clk   (clk),
      .a     (mult_a),
      .b     (mult_b),
      .addend(mult_addend),
      .p     (mult_p)
  );

  assign square = mult_p[2*QrW-1:0];

  // exponents taken with the squared reciprocals

  exp_t weight_x;
  logic signed [ExpW-1:0] gain_exp;

  always_ff @(posedge clk) begin
    if (at[AtP2]) begin
      weight_x <= (exp_t'(p1_exp) <<< 1) + exp_t'(2) - inv_energy_exp(ctx_code_q[at_row[AtP2]]);
    end
    if (at[AtG]) begin
      gain_exp <= g1_exp;
      if (detect) begin
        row_exp <= OrderRowExpW'((exp_t'(g1_exp) <<< 1) + exp_t'(56) - root_exp(
                                 ctx_code_q[at_row[AtG]]) - exp_t'(exponent) + exp_t'(noise_exp));
      end else begin
        row_exp <=
            OrderRowExpW'((exp_t'(g1_exp) <<< 1) + exp_t'(54) - root_exp(ctx_code_q[at_row[AtG]]) -
                          exp_t'(exponent) + exp_t'($signed(ctx_h_q[at_row[AtG]])));
      end
    end
  end

  // energy weight: e = d V_M, v_sh the largest h with rnd(e, 32 + v_M - h) below 2^16

  localparam int unsigned AtV1 = AtEnergy + MultLat;

  logic [   PW-1:0] energy_1;
  logic [BitsW-1:0] energy_bits_1;
  exp_t             energy_top_1;
  exp_t             energy_exp_1;

  always_ff @(posedge clk) begin
    logic [BitsW-1:0] bits;
    bits = bit_length(mult_p);
    energy_1 <= mult_p;
    energy_bits_1 <= bits;
    energy_exp_1 <= inv_energy_exp(ctx_code_q[at_row[AtV1]]);
    energy_top_1 <= exp_t'(48) + inv_energy_exp(ctx_code_q[at_row[AtV1]]) - exp_t'({1'b0, bits});
  end

  always_ff @(posedge clk) begin
    logic [MantW:0] mant;
    if (energy_top_1 > exp_t'(ShiftTop)) begin
      v_shift <= WeightShiftW'(ShiftTop);
      v_mant  <= MantW'(scale(energy_1, energy_exp_1 - exp_t'(ShiftTop - 32)));
    end else begin
      mant = scale(energy_1, exp_t'({1'b0, energy_bits_1}) - exp_t'(MantW));
      if (mant[MantW]) begin
        v_shift <= WeightShiftW'(energy_top_1 - 1'b1);
        v_mant  <= MantW'(1) << (MantW - 1);
      end else begin
        v_shift <= WeightShiftW'(energy_top_1);
        v_mant  <= MantW'(mant);
      end
    end
  end

  assign v_valid = at[AtV1+2];
  assign v_row   = at_row[AtV1+2];

  // LLR weight: w_s the largest s with rnd(p3, -(X + s)) below 2^16, clamped when even s = 0 is not

  localparam int unsigned AtW1 = AtP3 + MultLat;

  logic [   PW-1:0] weight_1;
  logic [BitsW-1:0] weight_bits_1;
  exp_t             weight_top_1;
  exp_t             weight_x_1;

  always_ff @(posedge clk) begin
    logic [BitsW-1:0] bits;
    bits = bit_length(mult_p);
    weight_1 <= mult_p;
    weight_bits_1 <= bits;
    weight_x_1 <= weight_x;
    weight_top_1 <= exp_t'(MantW) - exp_t'({1'b0, bits}) - weight_x;
  end

  always_ff @(posedge clk) begin
    logic [MantW:0] mant;
    w_clamp <= 1'b0;
    w_mant  <= '1;
    w_shift <= '0;
    mant = scale(weight_1, exp_t'({1'b0, weight_bits_1}) - exp_t'(MantW));
    if (weight_top_1 < 0) begin
      w_clamp <= 1'b1;
    end else if (weight_top_1 > exp_t'(ShiftTop)) begin
      w_shift <= WeightShiftW'(ShiftTop);
      w_mant  <= MantW'(scale(weight_1, -(weight_x_1 + exp_t'(ShiftTop))));
    end else if (!mant[MantW]) begin
      w_shift <= WeightShiftW'(weight_top_1);
      w_mant  <= MantW'(mant);
    end else if (weight_top_1 == '0) begin
      w_clamp <= 1'b1;
    end else begin
      w_shift <= WeightShiftW'(weight_top_1 - 1'b1);
      w_mant  <= MantW'(1) << (MantW - 1);
    end
  end

  assign w_valid     = at[AtW1+2];
  assign w_row       = at_row[AtW1+2];

  // row gains: g = rnd(g1 K_M, 24), then G = rnd(g beta_sigma, 24)

  assign g_valid     = at[AtG+MultLat];
  assign g_row       = at_row[AtG+MultLat];
  assign g           = mult_p[2*QrW:QrW];
  assign g_exp       = gain_exp;

  assign big_g_valid = at[AtBigG+MultLat];
  assign big_g_row   = at_row[AtBigG+MultLat];
  assign big_g       = mult_p[2*QrW:QrW];

`ifndef SYNTHESIS
  ilm_order_sort_weight_one_op :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {square_valid, at[AtP2], at[AtEnergy], at[AtP3], at[AtG], at[AtBigG]}
  ));
`endif

endmodule
