module ilm_order_weight
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    localparam int unsigned Layers = Cfg.layers,
    localparam int unsigned RowW = $clog2(Layers),
    localparam int unsigned GainW = 25,
    localparam int unsigned RowExpW = 12,
    localparam int unsigned MseW = 33,
    localparam int unsigned NormW = 32
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic                             start,
    // verilator lint_off UNUSEDSIGNAL
    // only the noise level, exponents, layer count, codes and order are read here
    input ilm_qr_header_t                   header,
    // verilator lint_on UNUSEDSIGNAL
    input logic                             singular,
    input logic                             direct,
    input logic           [  MseW-1:0]      direct_mse,
    input logic                             norm_valid,
    input logic           [  RowW-1:0]      norm_row,
    input logic           [ NormW-1:0]      norm_value,
    input logic           [Layers-1:0][3:0] norm_shift,
    input logic                             request_enable,

    output logic           rsqrt_req_valid,
    input  logic           rsqrt_req_ready,
    output ilm_rsqrt_req_t rsqrt_req,
    input  logic           rsqrt_rsp_valid,
    input  ilm_rsqrt_rsp_t rsqrt_rsp,

    output logic                               done,
    output logic [Layers-1:0][      GainW-1:0] out_gain,
    output logic [Layers-1:0][    RowExpW-1:0] out_row_exp,
    output logic [Layers-1:0][WeightMantW-1:0] out_weight_mant,
    output logic [Layers-1:0][            5:0] out_weight_shift,
    output logic [Layers-1:0]                  out_dead,
    output logic                               clamp
);

  localparam int unsigned MseProdW = NormW + QrW;
  localparam int unsigned MseFracW = MseW - 1;
  localparam int unsigned MseShiftW = 12;
  localparam int unsigned ModConstW = 24;
  localparam logic [MseW-1:0] MseOne = {1'b1, MseFracW'(0)};

  // modulation constants

  function automatic logic [ModConstW-1:0] gain_const(logic [3:0] code);
    case (code)
      ILM_MOD_QPSK: return ModConstW'(11863283);
      ILM_MOD_QAM16: return ModConstW'(13263554);
      ILM_MOD_QAM64: return ModConstW'(13591098);
      default: return ModConstW'(13671758);
    endcase
  endfunction

  function automatic logic [4:0] gain_exp(logic [3:0] code);
    case (code)
      ILM_MOD_QPSK: return 5'd23;
      ILM_MOD_QAM16: return 5'd22;
      ILM_MOD_QAM64: return 5'd21;
      default: return 5'd20;
    endcase
  endfunction

  function automatic logic [ModConstW-1:0] weight_const(logic [3:0] code);
    case (code)
      ILM_MOD_QPSK: return ModConstW'(8388608);
      ILM_MOD_QAM16: return ModConstW'(13421773);
      ILM_MOD_QAM64: return ModConstW'(12782641);
      default: return ModConstW'(12632257);
    endcase
  endfunction

  function automatic logic [4:0] weight_exp(logic [3:0] code);
    case (code)
      ILM_MOD_QPSK: return 5'd24;
      ILM_MOD_QAM16: return 5'd27;
      ILM_MOD_QAM64: return 5'd29;
      default: return 5'd31;
    endcase
  endfunction

  function automatic logic [4:0] leading_zeros(logic [QrW-1:0] value);
    logic [4:0] count;
    count = 5'(QrW);
    for (int pos = 0; pos < QrW; pos++) begin
      if (value[pos]) begin
        count = 5'(QrW - 1 - pos);
      end
    end
    return count;
  endfunction

  function automatic logic [5:0] msb_index(logic [MseW+QrW:0] value);
    logic [5:0] index;
    index = '0;
    for (int pos = 0; pos <= MseW + QrW; pos++) begin
      if (value[pos]) begin
        index = 6'(pos);
      end
    end
    return index;
  endfunction

  // job fields

  logic [Layers-1:0]      row_valid;
  logic [Layers-1:0]      code_valid;
  logic [Layers-1:0][3:0] row_code;
  logic [       4:0]      sigma_lz;
  logic [   QrW-1:0]      sigma_sq;
  logic                   sq_start;

  always_comb begin
    for (int row = 0; row < Layers; row++) begin
      row_valid[row]  = LayerCntW'(row) < header.job.layers;
      row_code[row]   = header.job.layer_code[header.perm[row]];
      code_valid[row] = row_code[row] >= ILM_MOD_QPSK && row_code[row] <= ILM_MOD_QAM256;
    end
  end

  // MSE

  logic                m0_valid;
  logic                m0_sigma;
  logic [    RowW-1:0] m0_row;
  logic [   NormW-1:0] m0_a;
  logic [     QrW-1:0] m0_b;
  logic [MseProdW-1:0] mse_prod;
  logic [         1:0] m_valid;
  logic [         1:0] m_sigma;
  logic [    RowW-1:0] m_row    [3];

  always_ff @(posedge clk) begin
    if (sq_start) begin
      m0_a <= NormW'(header.sigma << leading_zeros(header.sigma));
      m0_b <= header.sigma << leading_zeros(header.sigma);
      sigma_lz <= leading_zeros(header.sigma);
    end else begin
      m0_a <= norm_value;
      m0_b <= sigma_sq;
    end
    m0_row <= norm_row;
  end

  ilm_order_mult #(
      .AW(NormW),
      .BW(QrW),
      .ASigned(1'b0),
      .BSigned(1'b0)
  ) u_mse (
      .clk(clk),
      .a  (m0_a),
      .b  (m0_b),
      .p  (mse_prod)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m0_valid <= 1'b0;
      m0_sigma <= 1'b0;
      m_valid  <= '0;
      m_sigma  <= '0;
    end else begin
      m0_valid <= norm_valid || sq_start;
      m0_sigma <= sq_start;
      m_valid  <= {m_valid[0], m0_valid};
      m_sigma  <= {m_sigma[0], m0_sigma};
    end
  end

  always_ff @(posedge clk) begin
    m_row[0] <= m0_row;
    m_row[1] <= m_row[0];
  end

  logic signed [MseShiftW-1:0] mse_shift;
  logic [MseW-1:0]    mse_value;

  always_comb begin
    logic signed [MseShiftW-1:0] h;
    logic [MseProdW+33:0] wide;
    h = MseShiftW'($signed(header.inv_r_exp[m_row[1]])) - MseShiftW'(10) -
        MseShiftW'(norm_shift[m_row[1]]);
    mse_shift = MseShiftW'(2 * sigma_lz) - 2 * h - MseShiftW'(29);
    if (header.sigma == '0) begin
      wide = '0;
    end else if (mse_shift <= 0) begin
      wide = (MseProdW + 34)'(mse_prod) << ((mse_shift < -MseShiftW'(33)) ? 6'd33 : 6'(-mse_shift));
    end else if (mse_shift > MseShiftW'(60)) begin
      wide = '0;
    end else begin
      wide = ((MseProdW + 34)'(mse_prod) + ((MseProdW + 34)'(1) << (mse_shift - 1))) >> mse_shift;
    end
    mse_value = (wide > (MseProdW + 34)'(MseOne)) ? MseOne : MseW'(wide);
  end

  logic [MseW-1:0] mse[Layers];
  logic [MseW-1:0] one_minus[Layers];
  logic [Layers-1:0] mse_ready;
  logic [Layers-1:0] dead;

  always_ff @(posedge clk) begin
    if (m_valid[1] && m_sigma[1]) begin
      sigma_sq <= QrW'((mse_prod + MseProdW'(1 << 23)) >> 24);
    end
    if (m_valid[1] && !m_sigma[1] && !direct) begin
      mse[m_row[1]] <= mse_value;
      one_minus[m_row[1]] <= MseOne - mse_value;
    end
    if (direct && norm_valid) begin
      mse[norm_row] <= direct_mse;
      one_minus[norm_row] <= MseOne - direct_mse;
    end
  end

  // tag bit 0 selects 1 - MSE, the upper bits give the row

  logic [RsqrtTagW-1:0] req_tag;
  logic [     RowW-1:0] req_row;
  logic                 req_done;

  assign req_row = RowW'(req_tag >> 1);
  assign rsqrt_req_valid = request_enable && !req_done && mse_ready[req_row];
  assign rsqrt_req.tag = req_tag;
  assign rsqrt_req.value = RsqrtInW'(req_tag[0] ? one_minus[req_row] : mse[req_row]);

  // reciprocal chain

  logic        [RsqrtTagW-1:0] c_tag        [10];
  logic        [          9:0] c_valid;
  logic        [      QrW-1:0] c0_mant;
  logic signed [     ExpW-1:0] c_exp        [10];
  logic        [    2*QrW-1:0] c_square;
  logic        [        QrW:0] c3_first;
  logic        [      QrW-1:0] c3_const;
  logic        [      2*QrW:0] c_scaled;
  logic        [        QrW:0] c6_second;
  logic        [     MseW-1:0] c6_one_minus;
  logic        [   MseW+QrW:0] c_product;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid <= '0;
    end else begin
      c_valid <= {c_valid[8:0], rsqrt_rsp_valid};
    end
  end

  always_ff @(posedge clk) begin
    c0_mant  <= rsqrt_rsp.mant;
    c_tag[0] <= rsqrt_rsp.tag;
    c_exp[0] <= rsqrt_rsp.exponent;
    for (int stage = 1; stage < 10; stage++) begin
      c_tag[stage] <= c_tag[stage-1];
      c_exp[stage] <= c_exp[stage-1];
    end
  end

  ilm_order_mult #(
      .AW(QrW),
      .BW(QrW),
      .ASigned(1'b0),
      .BSigned(1'b0)
  ) u_square (
      .clk(clk),
      .a  (c0_mant),
      .b  (c0_mant),
      .p  (c_square)
  );

  always_ff @(posedge clk) begin
    logic [RowW-1:0] row;
    row = RowW'(c_tag[2] >> 1);
    c3_first <= (QrW + 1)'((c_square + (2 * QrW)'(1 << 23)) >> 24);
    c3_const <= c_tag[2][0] ? gain_const(row_code[row]) : weight_const(row_code[row]);
  end

  ilm_order_mult #(
      .AW(QrW + 1),
      .BW(QrW),
      .ASigned(1'b0),
      .BSigned(1'b0)
  ) u_const (
      .clk(clk),
      .a  (c3_first),
      .b  (c3_const),
      .p  (c_scaled)
  );

  always_ff @(posedge clk) begin
    c6_second <= (QrW + 1)'((c_scaled + (2 * QrW + 1)'(1 << 23)) >> 24);
    c6_one_minus <= one_minus[RowW'(c_tag[5]>>1)];
  end

  ilm_order_mult #(
      .AW(MseW),
      .BW(QrW + 1),
      .ASigned(1'b0),
      .BSigned(1'b0)
  ) u_weight (
      .clk(clk),
      .a  (c6_one_minus),
      .b  (c6_second),
      .p  (c_product)
  );

  // gain and row exponent, stage 6

  logic [GainW-1:0] gain[Layers];
  logic signed [RowExpW-1:0] row_exp[Layers];

  always_ff @(posedge clk) begin
    logic [RowW-1:0] row;
    row = RowW'(c_tag[6] >> 1);
    if (c_valid[6] && c_tag[6][0]) begin
      gain[row] <= c6_second;
      row_exp[row] <= RowExpW'(2 * c_exp[6]) + RowExpW'(54) - RowExpW'(gain_exp(
          row_code[row]
      )) - RowExpW'($signed(
          header.exponent
      )) + (direct ? '0 : RowExpW'($signed(
          header.inv_r_exp[row]
      )) - RowExpW'(10) - RowExpW'(norm_shift[row]));
    end
  end

  // weight normalization, stages 9 and 10

  logic [5:0] c9_msb;
  logic [MseW+QrW:0] c9_product;
  logic signed [RowExpW-1:0] c9_x;

  always_ff @(posedge clk) begin
    logic [RowW-1:0] row;
    row = RowW'(c_tag[8] >> 1);
    c9_product <= c_product;
    c9_x <= RowExpW'(2 * c_exp[8]) + RowExpW'(2) - RowExpW'(weight_exp(row_code[row]));
    c9_msb <= msb_index(c_product);
  end

  logic [WeightMantW-1:0] weight_mant       [Layers];
  logic [            5:0] weight_shift      [Layers];
  logic                   weight_write;
  logic [WeightMantW-1:0] weight_mant_next;
  logic [            5:0] weight_shift_next;
  logic                   weight_clamp;
  logic [       RowW-1:0] weight_row;

  assign weight_write = c_valid[9] && !c_tag[9][0];
  assign weight_row   = RowW'(c_tag[9] >> 1);

  always_comb begin
    logic signed [RowExpW-1:0] first_shift;
    logic signed [RowExpW-1:0] right;
    logic [MseW+QrW+1:0] rounded;
    logic [6:0] amount;
    first_shift = RowExpW'(15) - RowExpW'(c9_msb) - c9_x;
    right = '0;
    amount = '0;
    rounded = '0;
    weight_clamp = 1'b0;
    weight_mant_next = '1;
    weight_shift_next = '0;
    if (first_shift < 0) begin
      weight_clamp = 1'b1;
    end else begin
      if (first_shift > 63) begin
        first_shift = 63;
      end
      right = -(c9_x + first_shift);
      if (right < 1) begin
        amount = 7'd1;
      end else if (right > RowExpW'(MseW + QrW + 2)) begin
        amount = 7'(MseW + QrW + 2);
      end else begin
        amount = 7'(right);
      end
      rounded = ((MseW + QrW + 2)'(c9_product) + ((MseW + QrW + 2)'(1) << (amount - 1'b1))) >> amount;
      if (rounded < (MseW + QrW + 2)'(1) << WeightMantW) begin
        weight_mant_next  = WeightMantW'(rounded);
        weight_shift_next = 6'(first_shift);
      end else if (first_shift == 0) begin
        weight_clamp = 1'b1;
      end else begin
        weight_mant_next  = {1'b1, (WeightMantW - 1)'(0)};
        weight_shift_next = 6'(first_shift - 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (weight_write) begin
      weight_mant[weight_row]  <= weight_mant_next;
      weight_shift[weight_row] <= weight_shift_next;
    end
  end

  // control

  logic [Layers-1:0] gain_seen;
  logic [Layers-1:0] weight_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_start <= 1'b0;
      mse_ready <= '0;
      req_tag <= '0;
      req_done <= 1'b0;
      gain_seen <= '0;
      weight_seen <= '0;
    end else begin
      sq_start <= start;
      if (m_valid[1] && !m_sigma[1] && !direct) begin
        mse_ready[m_row[1]] <= 1'b1;
      end
      if (direct && norm_valid) begin
        mse_ready[norm_row] <= 1'b1;
      end
      if (rsqrt_req_valid && rsqrt_req_ready) begin
        req_tag  <= req_tag + 1'b1;
        req_done <= req_tag == RsqrtTagW'(2 * Layers - 1);
      end
      if (c_valid[6] && c_tag[6][0]) begin
        gain_seen[RowW'(c_tag[6]>>1)] <= 1'b1;
      end
      if (c_valid[9] && !c_tag[9][0]) begin
        weight_seen[RowW'(c_tag[9]>>1)] <= 1'b1;
      end
      if (start) begin
        mse_ready <= '0;
        req_tag <= '0;
        req_done <= 1'b0;
        gain_seen <= '0;
        weight_seen <= '0;
      end
    end
  end

  always_comb begin
    for (int row = 0; row < Layers; row++) begin
      dead[row] = !row_valid[row] || !code_valid[row] || one_minus[row] < MseW'(1 << 24);
    end
  end

  // results

  assign done  = &gain_seen && &weight_seen;
  assign clamp = weight_write && weight_clamp && !dead[weight_row] && !singular;

  always_comb begin
    for (int row = 0; row < Layers; row++) begin
      out_gain[row] = gain[row];
      out_row_exp[row] = row_exp[row];
      out_weight_mant[row] = weight_mant[row];
      out_weight_shift[row] = weight_shift[row];
      out_dead[row] = dead[row];
    end
  end

`ifndef SYNTHESIS
  ilm_order_weight_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rsqrt_rsp_valid |-> request_enable);
  ilm_order_weight_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsqrt_req_valid && !rsqrt_req_ready |=> rsqrt_req_valid && $stable(
      rsqrt_req
  ));
`endif

endmodule
