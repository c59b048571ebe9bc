module ilm_order_front_stages
  import ilm_pkg::*;
  import ilm_order_codes_pkg::*;
#(
    parameter  int unsigned Layers    = 8,
    parameter  int unsigned Lanes     = 8,
    parameter  int unsigned GramW     = 54,
    parameter  int unsigned AccWords  = 8,
    parameter  int unsigned SatW      = 8,
    parameter  int unsigned CtlW      = 64,
    localparam int unsigned RowW      = $clog2(Layers),
    localparam int unsigned Chunks    = (Layers + Lanes - 1) / Lanes,
    localparam int unsigned ChunkW    = (Chunks > 1) ? $clog2(Chunks) : 1,
    localparam int unsigned LaneW     = (Lanes > 1) ? $clog2(Lanes) : 1,
    localparam int unsigned EntryW    = 2 * QrW,
    localparam int unsigned TW        = 32,
    localparam int unsigned AW        = TW,
    localparam int unsigned BW        = QrW,
    localparam int unsigned AccW      = AW + BW + 1 + $clog2(Layers),
    localparam int unsigned ExpShiftW = 10,
    localparam int unsigned HrW       = 4,
    localparam int unsigned PsiW      = OrderPsiW
) (
    input logic clk,
    input logic rst_n,

    input logic                           start,
    input logic [    RowW:0]              layers,
    input logic                           lmmse,
    input logic [       4:0]              lambda,
    input logic [   QrW-1:0]              sigma,
    input logic [   QrW-1:0]              sigma_norm,
    input logic [Layers-1:0][    QrW-1:0] inv_r_mant,
    input logic [Layers-1:0][   ExpW-1:0] inv_r_exp,
    input logic [Layers-1:0][OrderHW-1:0] row_h,
    input logic                           q_request,
    input logic                           s0_valid,
    input logic [  CtlW-1:0]              s0_bits,
    input logic [Layers-1:0][ EntryW-1:0] r_rdata,
    input logic [  2*TW-1:0]              t_rdata,
    input logic [ Lanes-1:0][ EntryW-1:0] vec_rdata,
    input logic [ Lanes-1:0][ EntryW-1:0] zeta_rdata,
    input logic [ Lanes-1:0][ EntryW-1:0] dev_rdata,
    input logic [Layers-1:0][2*GramW-1:0] gram_rdata,

    output logic            gram_re,
    output logic [RowW-1:0] gram_row,

    output logic                         fin_valid,
    output logic [    RowW-1:0]          fin_row,
    output logic [    RowW-1:0]          fin_pos,
    output logic [    2*TW-1:0]          t_value,
    output logic [         1:0]          t_sat,
    output logic [  Layers-1:0][HrW-1:0] headroom,
    output logic                         mu_valid,
    output logic [    RowW-1:0]          mu_row,
    output logic [OrderMuW-1:0]          mu_value,
    output logic                         mu_closing,

    output logic                          zeta_we,
    output logic [  RowW-1:0]             zeta_wrow,
    output logic [ChunkW-1:0]             zeta_wchunk,
    output logic [ Lanes-1:0][EntryW-1:0] zeta_wdata,
    output logic [Layers-1:0]             zeta_ready,
    output logic                          dev_we,
    output logic [  RowW-1:0]             dev_wrow,
    output logic [ChunkW-1:0]             dev_wchunk,
    output logic [ Lanes-1:0][EntryW-1:0] dev_wdata,
    output logic [ Lanes-1:0]             dev_wlower,
    output logic                          dev_done,
    output logic                          omega_we,
    output logic [  RowW-1:0]             omega_wrow,
    output logic [ChunkW-1:0]             omega_wchunk,
    output logic [ Lanes-1:0][EntryW-1:0] omega_wdata,
    output logic [Layers-1:0]             omega_ready,
    output logic                          row_ready,
    output logic [Layers-1:0][EntryW-1:0] row_data,
    output logic                          psi_ready,
    output logic [  RowW-1:0]             psi_row,
    output logic [Layers-1:0][2*PsiW-1:0] psi_wdata,
    output logic [  SatW-1:0]             result_sat,
    output logic                          result_done
);

  localparam bit InvStored = Lanes > 1;
  localparam int unsigned AccAddrW = (AccWords > 1) ? $clog2(AccWords) : 1;

  // This repeats the stage control struct of ilm_order_front, which sends it packed. The width
  // check below catches an edit made to one copy only in most cases.
  typedef struct packed {
    ilm_order_front_op_e op;
    logic [RowW-1:0]     row;
    logic [RowW-1:0]     col;
    logic [ChunkW-1:0]   chunk;
    logic                first;
    logic                last;
    logic                closing;
    logic                fin;
    logic [RowW-1:0]     pos;
    logic                bypass;
    logic                scalar_new;
    logic                rmw;
    logic                acc_write;
    logic [AccAddrW-1:0] acc_addr;
  } ctl_t;

  if ($bits(ctl_t) != CtlW) begin : g_ctl_width
    $error("control word of %0d bits, %0d expected", $bits(ctl_t), CtlW);
  end

  ctl_t s0;

  assign s0 = s0_bits;

  logic [2*TW-1:0] t_last;

  // callers pass the low bits of a column; with one lane every column is lane 0
  function automatic logic [LaneW-1:0] lane_of(logic [LaneW-1:0] low);
    return low & LaneW'(Lanes - 1);
  endfunction

  // stage 1: operands

  logic                      s1_valid;
  logic                      s2_valid;
  logic                      s3_valid;
  logic                      s4_valid;
  logic                      s5_valid;
  ctl_t                      s1;
  ctl_t                      s2;
  ctl_t                      s3;
  ctl_t                      s4;
  // verilator lint_off UNUSEDSIGNAL
  // stage 5 reads no accumulator field, and synthesis drops their flops
  ctl_t                      s5;
  // verilator lint_on UNUSEDSIGNAL
  logic [ Lanes-1:0][3*AW:0] opa;
  logic [ Lanes-1:0][3*BW:0] opb;
  logic [EntryW-1:0]         s2_v;
  logic [EntryW-1:0]         s3_v;
  logic [EntryW-1:0]         s4_v;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
      s5_valid <= 1'b0;
    end else begin
      s1_valid <= s0_valid;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
      s4_valid <= s3_valid;
      s5_valid <= s4_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1 <= s0;
    s2 <= s1;
    s3 <= s2;
    s4 <= s3;
    s5 <= s4;
  end

  ilm_order_front_operand #(
      .Layers(Layers),
      .Lanes (Lanes)
  ) u_operand (
      .clk        (clk),
      .layers     (layers),
      .lmmse      (lmmse),
      .inv_r_mant (inv_r_mant),
      .valid      (s1_valid),
      .sigma      (sigma),
      .inv        (s1.op == OP_INV),
      .zeta       (s1.op == OP_ZETA),
      .noise      (s1.op == OP_NOISE || s1.op == OP_DEV),
      .correct    (s1.op == OP_CORRECT),
      .norm       (s1.op == OP_NORM),
      .row        (s1.row),
      .col        (s1.col),
      .chunk      (s1.chunk),
      .first      (s1.first),
      .bypass     (s1.bypass),
      .scalar_new (s1.scalar_new),
      .r_rdata    (r_rdata),
      .t_rdata    (t_rdata),
      .t_last     (t_last),
      .tau_rdata  (vec_rdata),
      .zeta_rdata (zeta_rdata),
      .dev_rdata  (dev_rdata),
      .omega_rdata(vec_rdata),
      .opa        (opa),
      .opb        (opb),
      .scalar     (s2_v)
  );

  always_ff @(posedge clk) begin
    s3_v <= s2_v;
    s4_v <= s3_v;
  end

  // zeta = sat_24(rnd(sigma-hat tau, 1 - h)): the half of the rounding starts the sum, and the
  // shift saturates where the result is 0
  localparam int ZetaMaxShift = 49;

  function automatic logic signed [ExpShiftW-1:0] zeta_shift(logic [RowW-1:0] row);
    return ExpShiftW'(1) - ExpShiftW'($signed(row_h[row]));
  endfunction

  logic signed [ExpShiftW-1:0] s3_shift;
  logic        [     AccW-1:0] zeta_half;

  always_comb begin
    s3_shift  = zeta_shift(s3.row);
    zeta_half = '0;
    if (s3_shift >= ExpShiftW'(ZetaMaxShift)) begin
      zeta_half = AccW'(1) << (ZetaMaxShift - 1);
    end else if (s3_shift > 0) begin
      zeta_half = AccW'(1) << (s3_shift - 1);
    end
  end

  // stages 2 to 4: lane products and sums

  logic signed [Lanes-1:0][  AccW-1:0] acc_re;
  logic signed [Lanes-1:0][  AccW-1:0] acc_im;
  logic        [Lanes-1:0][EntryW-1:0] own;

  ilm_order_front_accum #(
      .Layers  (Layers),
      .Lanes   (Lanes),
      .AW      (AW),
      .BW      (BW),
      .AccW    (AccW),
      .AccWords(AccWords),
      .StoreW  (InvStored ? AccW : 2 * QrW + 2 + $clog2(Layers)),
      .EntryW  (EntryW)
  ) u_accum (
      .clk       (clk),
      .rst_n     (rst_n),
      .opa       (opa),
      .opb       (opb),
      .s3_valid  (s3_valid),
      .s3_read   (s3_valid && s3.rmw && !s3.first),
      .s3_addr   (s3.acc_addr),
      .s3_inv    (s3.op == OP_INV),
      .s3_zeta   (s3.op == OP_ZETA),
      .s3_half   (zeta_half),
      .s3_noise  (s3.op == OP_NOISE || s3.op == OP_DEV),
      .s3_correct(s3.op == OP_CORRECT),
      .s3_norm   (s3.op == OP_NORM),
      .s3_row    (s3.row),
      .s3_chunk  (s3.chunk),
      .s3_first  (s3.first),
      .s3_rmw    (s3.rmw),
      .s4_valid  (s4_valid),
      .s4_correct(s4.op == OP_CORRECT),
      .s4_col    (s4.col),
      .s4_chunk  (s4.chunk),
      .s4_first  (s4.first),
      .s4_write  (s4.acc_write),
      .s4_addr   (s4.acc_addr),
      .s4_scalar (s4_v),
      .acc_re    (acc_re),
      .acc_im    (acc_im),
      .own       (own)
  );

  // stage 5 on: t entries, q and mu on the scale multipliers

  logic                        norm_valid;
  logic        [     RowW-1:0] norm_row;
  logic        [     AccW-1:0] norm_sum;
  logic                        norm_closing;
  logic signed [ExpShiftW-1:0] mu_shift;

  // mu = min(2^32, rnd(q n, 2 lambda - 2 h - 29))
  assign mu_shift = $signed(
      ExpShiftW'({lambda, 1'b0})
  ) - $signed(
      ExpShiftW'($signed(row_h[norm_row]) <<< 1)
  ) - ExpShiftW'(29);

  ilm_order_front_scale #(
      .Layers   (Layers),
      .Paired   (Lanes > 1),
      .AccW     (AccW),
      .ExpShiftW(ExpShiftW)
  ) u_scale (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .inv_r_mant    (inv_r_mant),
      .inv_r_exp     (inv_r_exp),
      .fin_req       (s5_valid && s5.op == OP_INV && s5.fin),
      .fin_req_row   (s5.row),
      .fin_req_pos   (s5.pos),
      .fin_req_re    (acc_re[lane_of(LaneW'(s5.pos))]),
      .fin_req_im    (acc_im[lane_of(LaneW'(s5.pos))]),
      .q_req         (q_request),
      .sigma_norm    (sigma_norm),
      .mu_req        (norm_valid),
      .mu_req_row    (norm_row),
      .mu_req_norm   ((AccW - 19)'(norm_sum >> 19)),
      .mu_req_shift  (mu_shift),
      .mu_req_closing(norm_closing),
      .fin_valid     (fin_valid),
      .fin_row       (fin_row),
      .fin_pos       (fin_pos),
      .t_value       (t_value),
      .t_last        (t_last),
      .t_sat         (t_sat),
      .headroom      (headroom),
      .mu_valid      (mu_valid),
      .mu_row        (mu_row),
      .mu_value      (mu_value),
      .mu_closing    (mu_closing)
  );

  // stage 5 on: D, corrected rows, norms and Psi


  assign gram_re  = s4_valid && s4.op == OP_DEV;
  assign gram_row = s4.row;

  ilm_order_front_result #(
      .Layers(Layers),
      .Lanes (Lanes),
      .AccW  (AccW),
      .GramW (GramW),
      .SatW  (SatW)
  ) u_result (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .layers      (layers),
      .acc_re      (acc_re),
      .acc_im      (acc_im),
      .own         (own),
      .gram        (gram_rdata),
      .s5_valid    (s5_valid),
      .s5_zeta     (s5.op == OP_ZETA),
      .s5_shift    (zeta_shift(s5.row)),
      .s5_dev      (s5.op == OP_DEV),
      .s5_correct  (s5.op == OP_CORRECT),
      .s5_norm     (s5.op == OP_NORM),
      .s5_psi      (s5.op == OP_PSI),
      .s5_row      (s5.row),
      .s5_col      (s5.col),
      .s5_chunk    (s5.chunk),
      .s5_last     (s5.last),
      .s5_closing  (s5.closing),
      .zeta_we     (zeta_we),
      .zeta_row    (zeta_wrow),
      .zeta_chunk  (zeta_wchunk),
      .zeta_data   (zeta_wdata),
      .zeta_ready  (zeta_ready),
      .dev_we      (dev_we),
      .dev_row     (dev_wrow),
      .dev_chunk   (dev_wchunk),
      .dev_data    (dev_wdata),
      .dev_lower   (dev_wlower),
      .dev_done    (dev_done),
      .omega_we    (omega_we),
      .omega_row   (omega_wrow),
      .omega_chunk (omega_wchunk),
      .omega_data  (omega_wdata),
      .row_we      (row_ready),
      .row_data    (row_data),
      .omega_ready (omega_ready),
      .psi_we      (psi_ready),
      .psi_row     (psi_row),
      .psi_data    (psi_wdata),
      .norm_valid  (norm_valid),
      .norm_row    (norm_row),
      .norm_sum    (norm_sum),
      .norm_closing(norm_closing),
      .sat_count   (result_sat),
      .done        (result_done)
  );

endmodule
