module ilm_qr_scale
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter int unsigned NormW = 53,
    parameter int unsigned DotW = 54,
    localparam int unsigned Layers = Cfg.layers,
    localparam int unsigned ColumnW = (Layers > 1) ? $clog2(Layers) : 1,
    localparam int unsigned StepW = ColumnW,
    localparam int unsigned ShiftW = 6
) (
    input logic clk,
    input logic rst_n,

    input logic               diag_valid,
    input logic               diag_buffer,
    input logic [  StepW-1:0] diag_step,
    input logic [ColumnW-1:0] diag_column,
    input logic [  NormW-1:0] diag_norm,

    input logic                      dot_valid,
    input logic                      dot_buffer,
    input logic        [  StepW-1:0] dot_step,
    input logic        [ColumnW-1:0] dot_column,
    input logic signed [   DotW-1:0] dot_re,
    input logic signed [   DotW-1:0] dot_im,

    input logic [1:0][ QrW-1:0] scale_mant,
    input logic [1:0][ExpW-1:0] scale_exp,
    input logic [1:0][ QrW-1:0] scale_mu,
    input logic [1:0]           scale_mant_valid,
    input logic [1:0]           scale_mu_valid,

    output logic               r_valid,
    output logic               r_buffer,
    output logic [  StepW-1:0] r_step,
    output logic [ColumnW-1:0] r_column,
    output logic [  2*QrW-1:0] r_value,

    output logic               c_valid,
    output logic               c_buffer,
    output logic [ColumnW-1:0] c_column,
    output logic [  2*QrW-1:0] c_value,
    output logic [ ShiftW-1:0] c_shift,

    output logic [1:0] busy,
    output logic [1:0] r_saturations,
    output logic       c_saturation
);

  localparam int unsigned WideW = DotW + QrW;
  localparam int unsigned HalfW = QrW / 2;
  localparam int unsigned PartW = DotW + HalfW + 1;
  localparam int unsigned BitW = $clog2(WideW + 1);
  // a step queues at most one diagonal and a dot product per remaining column
  localparam int unsigned CountW = max2(4, $clog2(2 * Layers));
  localparam int unsigned FifoDepth = max2(8, Layers);
  localparam logic signed [ExpW-1:0] ZeroPivotExp = 8'sd127;
  localparam int unsigned RShift = 25;
  localparam int unsigned CBits = 22;
  localparam int unsigned MaxShift = 48;

  typedef logic signed [WideW-1:0] wide_t;
  typedef logic signed [QrW-1:0] part_t;

  typedef struct packed {
    logic                   buffer;
    logic [StepW-1:0]       step;
    logic [ColumnW-1:0]     column;
    logic signed [DotW-1:0] re;
    logic signed [DotW-1:0] im;
  } entry_t;

  // The rounding bit is cast through $unsigned, because slang types a bit of a signed typedef
  // variable as signed and synthesis would then add -1 where simulation adds 1.
  function automatic wide_t round_wide(wide_t value, logic [6:0] shift);
    if (shift == '0) return value;
    return (value >>> shift) + wide_t'($unsigned(value[shift-1'b1]));
  endfunction

  function automatic part_t saturate(wide_t value, output logic clipped);
    clipped = 1'b0;
    if (value > wide_t'((1 << (QrW - 1)) - 1)) begin
      clipped = 1'b1;
      return part_t'((1 << (QrW - 1)) - 1);
    end
    if (value < -wide_t'(1 << (QrW - 1))) begin
      clipped = 1'b1;
      return part_t'(-(1 << (QrW - 1)));
    end
    return part_t'(value);
  endfunction

  // entry queues, one for diagonals and one for dot products

  entry_t diag_in;
  entry_t dot_in;
  entry_t diag_head;
  entry_t dot_head;
  logic   diag_head_valid;
  logic   dot_head_valid;
  logic   diag_pop;
  logic   dot_pop;
  logic   diag_push_ready;
  logic   dot_push_ready;

  assign diag_in = '{
          buffer: diag_buffer,
          step: diag_step,
          column: diag_column,
          re: DotW'(diag_norm),
          im: '0
      };
  assign dot_in = '{
          buffer: dot_buffer,
          step: dot_step,
          column: dot_column,
          re: dot_re,
          im: dot_im
      };

  // the occupancy outputs are not needed here
  /* verilator lint_off PINCONNECTEMPTY */
  ilm_fifo #(
      .T    (entry_t),
      .Depth(FifoDepth)
  ) u_diag_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(diag_valid),
      .push_ready(diag_push_ready),
      .push_data (diag_in),
      .pop_valid (diag_head_valid),
      .pop_ready (diag_pop),
      .pop_data  (diag_head),
      .count     ()
  );

  ilm_fifo #(
      .T    (entry_t),
      .Depth(FifoDepth)
  ) u_dot_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(dot_valid),
      .push_ready(dot_push_ready),
      .push_data (dot_in),
      .pop_valid (dot_head_valid),
      .pop_ready (dot_pop),
      .pop_data  (dot_head),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // a head leaves once its buffer's scale of the current step is known
  assign diag_pop = diag_head_valid && scale_mant_valid[diag_head.buffer];
  assign dot_pop  = !diag_pop && dot_head_valid && scale_mu_valid[dot_head.buffer];

  entry_t selected;
  assign selected = diag_pop ? diag_head : dot_head;

  // stage s: the popped entry and its scale, registered ahead of the wide products

  logic s_valid;
  logic s_diag;
  entry_t s_entry;
  logic [QrW-1:0] s_m;
  logic [QrW-1:0] s_mu;
  logic signed [ExpW-1:0] s_exp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_valid <= 1'b0;
    end else begin
      s_valid <= diag_pop || dot_pop;
    end
  end

  always_ff @(posedge clk) begin
    s_diag <= diag_pop;
    s_entry <= selected;
    s_m <= scale_mant[selected.buffer];
    s_mu <= scale_mu[selected.buffer];
    s_exp <= scale_exp[selected.buffer];
  end

  // stage a: partial products on 12-bit halves of m and mu

  logic a_valid;
  logic a_diag;
  logic a_buffer;
  logic [StepW-1:0] a_step;
  logic [ColumnW-1:0] a_column;
  logic a_zero;
  logic signed [ExpW-1:0] a_exp;
  logic [1:0][1:0][PartW-1:0] a_m_part;
  logic [1:0][1:0][PartW-1:0] a_mu_part;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
    end else begin
      a_valid <= s_valid;
    end
  end

  always_ff @(posedge clk) begin
    logic signed [DotW-1:0] value;
    a_diag <= s_diag;
    a_buffer <= s_entry.buffer;
    a_step <= s_entry.step;
    a_column <= s_entry.column;
    a_exp <= s_exp;
    a_zero <= (s_exp == ZeroPivotExp);
    for (int part = 0; part < 2; part++) begin
      value = (part == 0) ? s_entry.re : s_entry.im;
      a_m_part[part][0]  <= PartW'(value) * PartW'($signed({1'b0, s_m[HalfW-1:0]}));
      a_m_part[part][1]  <= PartW'(value) * PartW'($signed({1'b0, s_m[QrW-1:HalfW]}));
      a_mu_part[part][0] <= PartW'(value) * PartW'($signed({1'b0, s_mu[HalfW-1:0]}));
      a_mu_part[part][1] <= PartW'(value) * PartW'($signed({1'b0, s_mu[QrW-1:HalfW]}));
    end
  end

  // stage b: full products

  logic b_valid;
  logic b_diag;
  logic b_buffer;
  logic [StepW-1:0] b_step;
  logic [ColumnW-1:0] b_column;
  logic b_zero;
  logic signed [ExpW-1:0] b_exp;
  wide_t [1:0] b_m_product;
  wide_t [1:0] b_mu_product;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else begin
      b_valid <= a_valid;
    end
  end

  always_ff @(posedge clk) begin
    b_diag <= a_diag;
    b_buffer <= a_buffer;
    b_step <= a_step;
    b_column <= a_column;
    b_zero <= a_zero;
    b_exp <= a_exp;
    for (int part = 0; part < 2; part++) begin
      b_m_product[part] <= (wide_t'($signed(
          a_m_part[part][1]
      )) <<< HalfW) + wide_t'($signed(
          a_m_part[part][0]
      ));
      b_mu_product[part] <= (wide_t'($signed(
          a_mu_part[part][1]
      )) <<< HalfW) + wide_t'($signed(
          a_mu_part[part][0]
      ));
    end
  end

  // stage c: r entry, and the size of the projection coefficient

  logic  [1:0] r_clipped;
  part_t [1:0] r_part;
  logic  [6:0] r_round;

  assign r_round = 7'(RShift) - 7'(b_exp);

  always_comb begin
    for (int part = 0; part < 2; part++) begin
      r_part[part] = saturate(round_wide(b_m_product[part], r_round), r_clipped[part]);
      if (b_zero) begin
        r_part[part] = '0;
        r_clipped[part] = 1'b0;
      end
    end
  end

  logic [WideW-1:0] x_magnitude;

  always_comb begin
    x_magnitude = '0;
    for (int part = 0; part < 2; part++) begin
      x_magnitude |= b_mu_product[part][WideW-1] ? WideW'(-b_mu_product[part]) :
                                                   WideW'(b_mu_product[part]);
    end
  end

  assign r_valid  = b_valid;
  assign r_buffer = b_buffer;
  assign r_step   = b_step;
  assign r_column = b_column;
  assign r_value  = {r_part[1], r_part[0]};

  // the magnitude and its bit length take one stage each to meet the clock

  logic m_valid;
  logic m_zero;
  logic m_buffer;
  logic [ColumnW-1:0] m_column;
  logic signed [ExpW-1:0] m_exp;
  logic [WideW-1:0] m_magnitude;
  wide_t [1:0] m_product;
  logic [BitW-1:0] x_bits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_valid <= 1'b0;
    end else begin
      m_valid <= b_valid && !b_diag;
    end
  end

  always_ff @(posedge clk) begin
    m_buffer <= b_buffer;
    m_column <= b_column;
    m_zero <= b_zero;
    m_exp <= b_exp;
    m_magnitude <= x_magnitude;
    m_product <= b_mu_product;
  end

  always_comb begin
    x_bits = '0;
    for (int position = 0; position < WideW; position++) begin
      if (m_magnitude[position]) x_bits = BitW'(position + 1);
    end
  end

  logic c_stage_valid;
  logic c_stage_zero;
  logic c_stage_buffer;
  logic [ColumnW-1:0] c_stage_column;
  logic signed [ExpW-1:0] c_exp;
  logic [BitW-1:0] c_bits;
  wide_t [1:0] c_product;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_stage_valid <= 1'b0;
    end else begin
      c_stage_valid <= m_valid;
    end
  end

  always_ff @(posedge clk) begin
    c_stage_buffer <= m_buffer;
    c_stage_column <= m_column;
    c_stage_zero <= m_zero;
    c_exp <= m_exp;
    c_bits <= x_bits;
    c_product <= m_product;
  end

  // stage d: coefficient mantissa and its shift

  logic [6:0] c_round;
  logic signed [8:0] c_shift_raw;
  logic c_clamped;

  assign c_round = (c_bits > BitW'(CBits)) ? 7'(c_bits - BitW'(CBits)) : '0;
  assign c_shift_raw = 9'(CBits) - 9'(2 * c_exp) - 9'(c_round);
  assign c_clamped = c_stage_valid && !c_stage_zero && (c_shift_raw < 0);

  assign c_valid = c_stage_valid;
  assign c_buffer = c_stage_buffer;
  assign c_column = c_stage_column;

  always_comb begin
    for (int part = 0; part < 2; part++) begin
      c_value[part*QrW+:QrW] = part_t'(round_wide(c_product[part], c_round));
    end
    if (c_stage_zero || c_shift_raw < 0) begin
      c_shift = '0;
    end else if (c_shift_raw > 9'(MaxShift)) begin
      c_shift = ShiftW'(MaxShift);
    end else begin
      c_shift = ShiftW'(c_shift_raw);
    end
  end

  // bookkeeping

  logic [1:0][CountW-1:0] pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      for (int buffer = 0; buffer < 2; buffer++) begin
        pending[buffer] <= pending[buffer]
            + CountW'(diag_valid && diag_buffer == 1'(buffer))
            + CountW'(dot_valid && dot_buffer == 1'(buffer))
            - CountW'(c_stage_valid && c_stage_buffer == 1'(buffer))
            - CountW'(b_valid && b_diag && b_buffer == 1'(buffer));
      end
    end
  end

  assign busy = {pending[1] != '0, pending[0] != '0};

  assign r_saturations = r_valid ? 2'(r_clipped[0]) + 2'(r_clipped[1]) : 2'd0;
  assign c_saturation = c_clamped;

`ifndef SYNTHESIS
  ilm_qr_scale_diag_room :
  assert property (@(posedge clk) disable iff (!rst_n) diag_valid |-> diag_push_ready);
  ilm_qr_scale_dot_room :
  assert property (@(posedge clk) disable iff (!rst_n) dot_valid |-> dot_push_ready);
  ilm_qr_scale_c_range :
  assert property (@(posedge clk) disable iff (!rst_n) c_stage_valid |->
      c_value[QrW-1:0] != QrW'(1 << (QrW - 1)) && c_value[2*QrW-1:QrW] != QrW'(1 << (QrW - 1)));
`endif

endmodule
