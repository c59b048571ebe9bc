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
  localparam int unsigned Span = 19;
  localparam int unsigned AtP2 = 13;
  localparam int unsigned AtEnergy = 14;
  localparam int unsigned AtG = 15;
  localparam int unsigned AtP3 = 16;
  localparam int unsigned AtBigG = 17;
  localparam int unsigned MultLat = 2;
  localparam int unsigned AW = OrderMuW;
  localparam int unsigned BW = QrW;
  localparam int unsigned PW = AW + BW;
  localparam int unsigned BitsW = $clog2(PW + 1);
  localparam int unsigned ExpCalcW = 11;
  localparam int unsigned MantW = WeightMantW;
  // for a live row (d >= 2^24) both p3 and e lie in [2^45, 2^56), so their bit length is
  // one of eleven values and their mantissas come from one window of the product
  localparam int unsigned LengthLow = 46;
  localparam int unsigned LengthHigh = 56;
  localparam int unsigned WindowW = MantW + 2;
  localparam logic [OrderMuW-1:0] LiveFloor = OrderMuW'(1) << QrW;
  localparam logic [PW-1:0] Floor = PW'(1) << (LengthLow - 1);
  localparam logic [PW-1:0] Ceiling = PW'(1) << LengthHigh;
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

  typedef struct packed {
    logic [BitsW-1:0] length;
    logic [MantW:0]   mant;
  } scaled_t;

  // bit length k of x and rnd(x, k - 16), which lies in [2^15, 2^16]
  function automatic scaled_t top_bits(logic [PW-1:0] x);
    scaled_t out;
    logic [WindowW-1:0] window;
    out.length = BitsW'(LengthLow);
    window = x[LengthLow-MantW-1+:WindowW];
    for (int length = LengthLow; length <= LengthHigh; length++) begin
      if (x[length-1]) begin
        out.length = BitsW'(length);
        window = x[length-MantW-1+:WindowW];
      end
    end
    out.mant = (MantW + 1)'((WindowW'(window) + 1'b1) >> 1);
    return out;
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

  logic [QrW-1:0] p2;

  logic [ AW-1:0] mult_a;
  logic [ BW-1:0] mult_b;
  logic [ PW-1:0] mult_addend;
  logic [ PW-1:0] mult_p;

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
    end else if (at[AtG]) begin
      mult_a = AW'(g1);
      mult_b = root(ctx_code_q[at_row[AtG]]);
      mult_addend = Half;
    end else if (at[AtP3]) begin
      mult_a = ctx_d_q[at_row[AtP3]];
      mult_b = p2;
    end else if (at[AtBigG]) begin
      mult_a = AW'(mult_p[2*QrW:QrW]);
      mult_b = noise_mant;
      mult_addend = Half;
    end
  end

  ilm_order_mult #(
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

  always_ff @(posedge clk) begin
    if (at[AtP2+MultLat]) begin
      p2 <= mult_p[2*QrW-1:QrW];
    end
  end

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

  localparam int unsigned AtV = AtEnergy + MultLat;

  scaled_t energy;
  exp_t    energy_top;

  assign energy = top_bits(mult_p);
  assign energy_top = exp_t'(48) + inv_energy_exp(
      ctx_code_q[at_row[AtV]]
  ) - exp_t'({1'b0, energy.length});

  always_ff @(posedge clk) begin
    if (energy.mant[MantW]) begin
      v_shift <= WeightShiftW'(energy_top - 1'b1);
      v_mant  <= MantW'(1) << (MantW - 1);
    end else begin
      v_shift <= WeightShiftW'(energy_top);
      v_mant  <= MantW'(energy.mant);
    end
  end

  assign v_valid = at[AtV+1];
  assign v_row   = at_row[AtV+1];

  // LLR weight: w_s the largest s with rnd(p3, -(X + s)) below 2^16, clamped when even s = 0 is not

  localparam int unsigned AtW = AtP3 + MultLat;

  scaled_t weight;
  exp_t    weight_top;

  assign weight = top_bits(mult_p);
  assign weight_top = exp_t'(MantW) - exp_t'({1'b0, weight.length}) - weight_x;

  always_ff @(posedge clk) begin
    w_clamp <= 1'b0;
    w_mant  <= '1;
    w_shift <= '0;
    if (weight_top < 0 || (weight.mant[MantW] && weight_top == '0)) begin
      w_clamp <= 1'b1;
    end else if (weight.mant[MantW]) begin
      w_shift <= WeightShiftW'(weight_top - 1'b1);
      w_mant  <= MantW'(1) << (MantW - 1);
    end else begin
      w_shift <= WeightShiftW'(weight_top);
      w_mant  <= MantW'(weight.mant);
    end
  end

  assign w_valid     = at[AtW+1];
  assign w_row       = at_row[AtW+1];

  // row gains: g = rnd(g1 K_M, 24), then G = rnd(g beta_sigma, 24)

  assign g_valid     = at[AtG+MultLat];
  assign g_row       = at_row[AtG+MultLat];
  assign g           = mult_p[2*QrW:QrW];
  assign g_exp       = gain_exp;

  assign big_g_valid = at[AtBigG+MultLat];
  assign big_g_row   = at_row[AtBigG+MultLat];
  assign big_g       = mult_p[2*QrW:QrW];

`ifndef SYNTHESIS
  ilm_order_sort_weight_energy_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      at[AtV] && ctx_d_q[at_row[AtV]] >= LiveFloor |-> mult_p >= Floor && mult_p < Ceiling);
  ilm_order_sort_weight_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      at[AtW] && ctx_d_q[at_row[AtW]] >= LiveFloor |-> mult_p >= Floor && mult_p < Ceiling);
  ilm_order_sort_weight_one_op :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {square_valid, at[AtP2], at[AtEnergy], at[AtP3], at[AtG], at[AtBigG]}
  ));
`endif

endmodule
