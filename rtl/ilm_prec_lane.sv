module ilm_prec_lane
  import ilm_pkg::*;
#(
    parameter int unsigned Contexts = 4,
    parameter int unsigned ColW = 3,
    parameter int unsigned SlotW = 1,
    localparam int unsigned ContextW = (Contexts > 1) ? $clog2(Contexts) : 1,
    localparam int unsigned XW = 32,
    localparam int unsigned YW = QrW + 1,
    localparam int unsigned ProdW = XW + YW,
    localparam int unsigned CombW = ProdW + 1,
    localparam int unsigned AccW = 60,
    localparam int unsigned ShiftW = 8
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET


    input logic                       issue_valid,
    input logic                       issue_diag,
    input logic                       issue_first,
    input logic                       issue_last,
    input logic                       issue_newest,
    input logic        [   SlotW-1:0] issue_slot,
    input logic        [         4:0] issue_kappa_shift,
    input logic        [ContextW-1:0] issue_context,
    input logic        [    ColW-1:0] issue_column,
    input logic signed [      XW-1:0] issue_x_re,
    input logic signed [      XW-1:0] issue_x_im,
    input logic signed [      YW-1:0] issue_y_re,
    input logic signed [      YW-1:0] issue_y_im,
    input logic signed [     QrW-1:0] issue_kappa_re,
    input logic signed [     QrW-1:0] issue_kappa_im,
    input logic signed [  ShiftW-1:0] issue_shift,

    output logic                       omega_valid,
    output logic        [   SlotW-1:0] omega_slot,
    output logic        [ContextW-1:0] omega_context,
    output logic        [    ColW-1:0] omega_column,
    output logic signed [      XW-1:0] omega_re,
    output logic signed [      XW-1:0] omega_im,
    output logic        [         2:0] sat_count
);

  typedef logic signed [AccW-1:0] acc_t;

  // operand stage

  logic                       valid_0;
  logic                       diag_0;
  logic                       first_0;
  logic                       last_0;
  logic        [ContextW-1:0] context_0;
  logic        [    ColW-1:0] column_0;
  logic        [   SlotW-1:0] slot_0;
  logic        [         4:0] kappa_shift_0;
  logic signed [      XW-1:0] x_re_0;
  logic signed [      XW-1:0] x_im_0;
  logic signed [      YW-1:0] y_re_0;
  logic signed [      YW-1:0] y_im_0;
  logic signed [     QrW-1:0] kappa_re_0;
  logic signed [     QrW-1:0] kappa_im_0;
  logic signed [  ShiftW-1:0] shift_0;

  logic signed [      XW-1:0] a_re          [Contexts];
  logic signed [      XW-1:0] a_im          [Contexts];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_0 <= 1'b0;
    end else begin
      valid_0 <= issue_valid;
    end
  end

  always_ff @(posedge clk) begin
    diag_0 <= issue_diag;
    first_0 <= issue_first;
    last_0 <= issue_last;
    context_0 <= issue_context;
    column_0 <= issue_column;
    slot_0 <= issue_slot;
    kappa_shift_0 <= issue_kappa_shift;
    y_re_0 <= issue_y_re;
    y_im_0 <= issue_y_im;
    kappa_re_0 <= issue_kappa_re;
    kappa_im_0 <= issue_kappa_im;
    shift_0 <= issue_shift;
  end

  // partial products, two stages

  logic signed [ProdW-1:0] p_rr;
  logic signed [ProdW-1:0] p_ii;
  logic signed [ProdW-1:0] p_ri;
  logic signed [ProdW-1:0] p_ir;

  ilm_prec_mult #(
      .AW(XW),
      .BW(YW)
  ) u_rr (
      .clk(clk),
      .a  (x_re_0),
      .b  (y_re_0),
      .p  (p_rr)
  );

  ilm_prec_mult #(
      .AW(XW),
      .BW(YW)
  ) u_ii (
      .clk(clk),
      .a  (x_im_0),
      .b  (y_im_0),
      .p  (p_ii)
  );

  ilm_prec_mult #(
      .AW(XW),
      .BW(YW)
  ) u_ri (
      .clk(clk),
      .a  (x_re_0),
      .b  (y_im_0),
      .p  (p_ri)
  );

  ilm_prec_mult #(
      .AW(XW),
      .BW(YW)
  ) u_ir (
      .clk(clk),
      .a  (x_im_0),
      .b  (y_re_0),
      .p  (p_ir)
  );

  logic        [         2:1] valid_d;
  logic        [         2:1] diag_d;
  logic        [         2:1] first_d;
  logic        [         2:1] last_d;
  logic        [ContextW-1:0] context_d [3];
  logic        [    ColW-1:0] column_d  [3];
  logic        [   SlotW-1:0] slot_d    [3];
  logic signed [    AccW-1:0] kappa_re_d[3];
  logic signed [    AccW-1:0] kappa_im_d[3];
  logic signed [  ShiftW-1:0] shift_d   [3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d <= '0;
    end else begin
      valid_d <= {valid_d[1], valid_0};
    end
  end

  // kappa * 2^(27 - lambda) is formed off the multiplier path
  always_ff @(posedge clk) begin
    diag_d <= {diag_d[1], diag_0};
    first_d <= {first_d[1], first_0};
    last_d <= {last_d[1], last_0};
    context_d[1] <= context_0;
    context_d[2] <= context_d[1];
    column_d[1] <= column_0;
    slot_d[1] <= slot_0;
    slot_d[2] <= slot_d[1];
    column_d[2] <= column_d[1];
    kappa_re_d[1] <= AccW'(kappa_re_0) <<< kappa_shift_0;
    kappa_im_d[1] <= AccW'(kappa_im_0) <<< kappa_shift_0;
    kappa_re_d[2] <= kappa_re_d[1];
    kappa_im_d[2] <= kappa_im_d[1];
    shift_d[1] <= shift_0;
    shift_d[2] <= shift_d[1];
  end

  // x conj(y)

  logic                       valid_3;
  logic                       diag_3;
  logic                       first_3;
  logic                       last_3;
  logic        [ContextW-1:0] context_3;
  logic        [    ColW-1:0] column_3;
  logic        [   SlotW-1:0] slot_3;
  logic signed [    AccW-1:0] kappa_re_3;
  logic signed [    AccW-1:0] kappa_im_3;
  logic signed [  ShiftW-1:0] shift_3;
  logic signed [   CombW-1:0] prod_re_3;
  logic signed [   CombW-1:0] prod_im_3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_3 <= 1'b0;
    end else begin
      valid_3 <= valid_d[2];
    end
  end

  always_ff @(posedge clk) begin
    diag_3 <= diag_d[2];
    first_3 <= first_d[2];
    last_3 <= last_d[2];
    context_3 <= context_d[2];
    column_3 <= column_d[2];
    slot_3 <= slot_d[2];
    kappa_re_3 <= kappa_re_d[2];
    kappa_im_3 <= kappa_im_d[2];
    shift_3 <= shift_d[2];
    prod_re_3 <= CombW'(p_rr) + CombW'(p_ii);
    prod_im_3 <= CombW'(p_ir) - CombW'(p_ri);
  end

  // accumulate, or round the diagonal product

  acc_t acc_re [Contexts];
  acc_t acc_im [Contexts];
  acc_t sum_re;
  acc_t sum_im;

  assign sum_re = (first_3 ? kappa_re_3 : acc_re[context_3]) - AccW'(prod_re_3);
  assign sum_im = (first_3 ? kappa_im_3 : acc_im[context_3]) - AccW'(prod_im_3);

  always_ff @(posedge clk) begin
    if (valid_3 && !diag_3) begin
      acc_re[context_3] <= sum_re;
      acc_im[context_3] <= sum_im;
    end
  end

  logic signed [XW-1:0] round_re;
  logic signed [XW-1:0] round_im;

  assign round_re = XW'((prod_re_3 + CombW'(1 << 23)) >>> 24);
  assign round_im = XW'((prod_im_3 + CombW'(1 << 23)) >>> 24);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      omega_valid <= 1'b0;
    end else begin
      omega_valid <= valid_3 && diag_3;
    end
  end

  always_ff @(posedge clk) begin
    omega_context <= context_3;
    omega_column <= column_3;
    omega_slot <= slot_3;
    // |a| <= 2^31 and u < 2^24, so the rounded product always fits
    omega_re <= round_re;
    omega_im <= round_im;
  end

  // a = sat_32(shr(A, 18 - f)), in two stages

  logic                       shift_valid_4;
  logic        [ContextW-1:0] shift_context_4;
  logic signed [  ShiftW-1:0] shift_4;
  acc_t                       value_re_4;
  acc_t                       value_im_4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_valid_4 <= 1'b0;
    end else begin
      shift_valid_4 <= valid_3 && !diag_3 && last_3;
    end
  end

  always_ff @(posedge clk) begin
    shift_context_4 <= context_3;
    shift_4 <= shift_3;
    value_re_4 <= sum_re;
    value_im_4 <= sum_im;
  end

  localparam int unsigned RoundW = AccW + 1;
  localparam int unsigned WideW = AccW + 9;

  logic                       shift_valid_5;
  logic        [ContextW-1:0] shift_context_5;
  logic signed [  ShiftW-1:0] shift_5;
  logic signed [  RoundW-1:0] biased_re_5;
  logic signed [  RoundW-1:0] biased_im_5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_valid_5 <= 1'b0;
    end else begin
      shift_valid_5 <= shift_valid_4;
    end
  end

  always_ff @(posedge clk) begin
    logic signed [RoundW-1:0] half;
    half = (shift_4 >= 1) ? RoundW'(1) <<< (shift_4 - 1) : '0;
    shift_context_5 <= shift_context_4;
    shift_5 <= shift_4;
    biased_re_5 <= RoundW'(value_re_4) + half;
    biased_im_5 <= RoundW'(value_im_4) + half;
  end

  function automatic logic signed [WideW-1:0] shifted(logic signed [RoundW-1:0] value,
                                                      logic signed [ShiftW-1:0] amount);
    if (amount >= 0) return WideW'(value) >>> amount;
    return WideW'(value) <<< (-amount);
  endfunction

  function automatic logic fits_wide(logic signed [WideW-1:0] value);
    return value <= WideW'(2 ** (XW - 1) - 1) && value >= -WideW'(2 ** (XW - 1));
  endfunction

  function automatic logic signed [XW-1:0] sat_wide(logic signed [WideW-1:0] value);
    if (value > WideW'(2 ** (XW - 1) - 1)) return {1'b0, {(XW - 1) {1'b1}}};
    if (value < -WideW'(2 ** (XW - 1))) return {1'b1, {(XW - 1) {1'b0}}};
    return XW'(value);
  endfunction

  logic signed [WideW-1:0] a_next_re;
  logic signed [WideW-1:0] a_next_im;
  logic        [      1:0] a_sat;

  assign a_next_re = shifted(biased_re_5, shift_5);
  assign a_next_im = shifted(biased_im_5, shift_5);

  always_ff @(posedge clk) begin
    if (shift_valid_5) begin
      a_re[shift_context_5] <= sat_wide(a_next_re);
      a_im[shift_context_5] <= sat_wide(a_next_im);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_sat <= '0;
    end else begin
      a_sat <= shift_valid_5 ? 2'(!fits_wide(a_next_re)) + 2'(!fits_wide(a_next_im)) : '0;
    end
  end

  assign sat_count = 3'(a_sat);

  // operands bypass the a registers and the job buffer while their writes are still under way
  always_ff @(posedge clk) begin
    if (issue_diag && shift_valid_5 && shift_context_5 == issue_context) begin
      x_re_0 <= sat_wide(a_next_re);
      x_im_0 <= sat_wide(a_next_im);
    end else if (issue_diag) begin
      x_re_0 <= a_re[issue_context];
      x_im_0 <= a_im[issue_context];
    end else if (issue_newest && omega_valid && omega_context == issue_context) begin
      x_re_0 <= omega_re;
      x_im_0 <= omega_im;
    end else begin
      x_re_0 <= issue_x_re;
      x_im_0 <= issue_x_im;
    end
  end

`ifndef SYNTHESIS
  // the shift amount is clamped by the issuer to what the wide format holds
  ilm_prec_lane_shift_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid |-> issue_shift >= -ShiftW'(8) && issue_shift <= ShiftW'(63));
`endif

endmodule
