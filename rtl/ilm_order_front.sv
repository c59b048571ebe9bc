module ilm_order_front
  import ilm_pkg::*;
  import ilm_order_codes_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter type OrderTokenT,
    localparam int unsigned WeightIncW = weight_inc_w(Cfg)
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic       in_valid,
    output logic       in_ready,
    input  OrderTokenT in_token,

    output logic                                      r_re,
    output logic [$clog2(OrderRSlots*Cfg.layers)-1:0] r_raddr,
    input  logic [           order_q_word_w(Cfg)-1:0] r_rdata,
    output logic                                      gram_re,
    output logic [$clog2(OrderRSlots*Cfg.layers)-1:0] gram_raddr,
    input  logic [        order_gram_word_w(Cfg)-1:0] gram_rdata,

    output logic                                        row_we,
    output logic [$clog2(OrderRowSlots*Cfg.layers)-1:0] row_waddr,
    output logic [             order_q_word_w(Cfg)-1:0] row_wdata,
    output logic                                        psi_we,
    output logic [$clog2(OrderPsiSlots*Cfg.layers)-1:0] psi_waddr,
    output logic [           order_psi_word_w(Cfg)-1:0] psi_wdata,

    output logic       out_valid,
    input  logic       out_ready,
    output OrderTokenT out_token,

    output logic [WeightIncW-1:0] sat_inc
);

  localparam int unsigned Layers = Cfg.layers;
  localparam int unsigned Lanes = (Cfg.order_front_lanes < Layers) ? Cfg.order_front_lanes : Layers;
  localparam int unsigned Chunks = (Layers + Lanes - 1) / Lanes;
  localparam int unsigned RowW = $clog2(Layers);
  localparam int unsigned LayerCntW = layer_cnt_w(Cfg);
  localparam int unsigned ChunkW = (Chunks > 1) ? $clog2(Chunks) : 1;
  localparam int unsigned LaneShift = $clog2(Lanes);
  localparam int unsigned EntryW = 2 * QrW;
  localparam int unsigned TW = 32;
  localparam int unsigned GramW = order_gram_w(Cfg);
  localparam int unsigned RAddrW = $clog2(OrderRSlots * Layers);
  localparam int unsigned RowAddrW = $clog2(OrderRowSlots * Layers);
  localparam int unsigned PsiAddrW = $clog2(OrderPsiSlots * Layers);
  localparam int unsigned HrW = 4;

  // tau, zeta and the H sums are kept for the chunks at and right of the diagonal only
  function automatic int unsigned upper_base(int unsigned row);
    int unsigned base;
    base = 0;
    for (int unsigned r = 0; r < row; r++) begin
      base += Chunks - (r >> $clog2(Lanes));
    end
    return base;
  endfunction

  localparam int unsigned UpperWords = upper_base(Layers);
  localparam int unsigned UpperAddrW = $clog2(UpperWords);
  localparam int unsigned OmegaWords = Layers * Chunks;
  localparam int unsigned OmegaAddrW = $clog2(OmegaWords);
  // inverse rows (address k, more than one lane only) then H of rows a > 0
  localparam bit InvStored = Lanes > 1;
  localparam int unsigned AccBase = InvStored ? Layers : 0;
  localparam int unsigned AccWords = AccBase + UpperWords - Chunks;
  localparam int unsigned AccAddrW = (AccWords > 1) ? $clog2(AccWords) : 1;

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

  function automatic logic [RowW:0] position(logic [ChunkW-1:0] chunk, logic [RowW:0] lane);
    return (RowW + 1)'(chunk) * (RowW + 1)'(Lanes) + lane;
  endfunction

  function automatic logic [ChunkW-1:0] chunk_of(logic [RowW-1:0] col);
    return ChunkW'({1'b0, col} >> LaneShift);
  endfunction

  function automatic logic [UpperAddrW-1:0] upper_addr(logic [RowW-1:0] row,
                                                       logic [ChunkW-1:0] chunk);
    logic [UpperAddrW-1:0] base;
    base = '0;
    for (int r = 0; r < Layers; r++) begin
      if (RowW'(r) == row) begin
        base = UpperAddrW'(upper_base(r));
      end
    end
    return base + UpperAddrW'(chunk) - UpperAddrW'(chunk_of(row));
  endfunction

  function automatic logic [OmegaAddrW-1:0] omega_addr(logic [RowW-1:0] row,
                                                       logic [ChunkW-1:0] chunk);
    return OmegaAddrW'(row) * OmegaAddrW'(Chunks) + OmegaAddrW'(chunk);
  endfunction

  // job

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_RUN,
    ST_OUT
  } state_e;

  state_e                                 state;
  OrderTokenT                             job;
  logic       [                   RowW:0] count;
  logic                                   lmmse;
  logic                                   with_psi;
  logic                                   start;
  logic                                   done;
  logic       [                      4:0] lambda;
  logic       [                  QrW-1:0] sigma_norm;
  logic       [  $clog2(OrderRSlots)-1:0] r_slot;
  logic       [$clog2(OrderRowSlots)-1:0] row_slot;
  logic       [$clog2(OrderPsiSlots)-1:0] psi_slot;
  logic                                   skip;
  logic       [            LayerCntW-1:0] in_layers;
  logic       [                      4:0] sigma_lead;

  assign in_ready = state == ST_IDLE;
  assign out_valid = state == ST_OUT;
  assign out_token = job;
  assign in_layers = (in_token.job.layers > LayerCntW'(Layers)) ? LayerCntW'(Layers)
                                                                 : in_token.job.layers;
  assign skip = in_token.singular || in_layers == '0;

  // leading zeros of sigma-hat, 0 when it is 0
  always_comb begin
    sigma_lead = '0;
    for (int bit_index = 0; bit_index < QrW; bit_index++) begin
      if (in_token.sigma[bit_index]) begin
        sigma_lead = 5'(QrW - 1 - bit_index);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state    <= ST_IDLE;
      start    <= 1'b0;
      r_slot   <= '0;
      row_slot <= '0;
      psi_slot <= '0;
    end else begin
      start <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (in_valid) begin
            state <= skip ? ST_OUT : ST_RUN;
            start <= !skip;
          end
        end
        ST_RUN: begin
          if (done) begin
            state <= ST_OUT;
          end
        end
        default: begin
          if (out_ready) begin
            state    <= ST_IDLE;
            r_slot   <= (32'(r_slot) == OrderRSlots - 1) ? '0 : r_slot + 1'b1;
            row_slot <= (32'(row_slot) == OrderRowSlots - 1) ? '0 : row_slot + 1'b1;
            psi_slot <= (32'(psi_slot) == OrderPsiSlots - 1) ? '0 : psi_slot + 1'b1;
          end
        end
      endcase
    end
  end

  // the token, with row_h and row_mu filled in as the job runs

  logic                       h_valid;
  logic        [    RowW-1:0] h_row;
  logic signed [ OrderHW-1:0] h_value;
  logic                       mu_valid;
  logic        [    RowW-1:0] mu_row;
  logic        [OrderMuW-1:0] mu_value;
  logic                       mu_closing;

  always_ff @(posedge clk) begin
    if (state == ST_IDLE && in_valid) begin
      job        <= in_token;
      job.row_h  <= '0;
      job.row_mu <= '0;
      count      <= (RowW + 1)'(in_layers);
      lmmse      <= in_token.job.mode != 2'd1 && in_token.job.mode != 2'd2;
      with_psi   <= in_token.job.mode == 2'd2 && in_token.job.list_size >= 4'd2;
      lambda     <= sigma_lead;
      sigma_norm <= in_token.sigma << sigma_lead;
    end else if (state == ST_RUN) begin
      if (h_valid) begin
        job.row_h[h_row] <= h_value;
      end
      if (mu_valid) begin
        job.row_mu[mu_row] <= mu_value;
      end
    end
  end

  // inverse steps, then the loops of the noise, deviation, correction, norm and Psi passes

  logic              sched_valid;
  logic [  RowW-1:0] sched_row;
  logic [  RowW-1:0] sched_col;
  logic [ChunkW-1:0] sched_chunk;
  logic              sched_first;
  logic              sched_fin;
  logic [  RowW-1:0] sched_pos;
  logic              sched_bypass;
  logic              sched_done;
  logic [Layers-1:0] row_complete;
  logic              inv_enable;
  logic              fin_valid;
  logic [  RowW-1:0] fin_row;
  logic [  RowW-1:0] fin_pos;

  ilm_order_front_sched #(
      .Layers(Layers),
      .Lanes (Lanes)
  ) u_sched (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .layers      (count),
      .enable      (inv_enable),
      .fin_valid   (fin_valid),
      .fin_row     (fin_row),
      .fin_pos     (fin_pos),
      .issue_valid (sched_valid),
      .issue_row   (sched_row),
      .issue_col   (sched_col),
      .issue_chunk (sched_chunk),
      .issue_first (sched_first),
      .issue_fin   (sched_fin),
      .issue_pos   (sched_pos),
      .issue_bypass(sched_bypass),
      .done        (sched_done),
      .row_complete(row_complete)
  );

  logic              loop_zeta;
  logic              loop_noise;
  logic              loop_dev;
  logic              loop_correct;
  logic              loop_norm;
  logic              loop_psi;
  logic [  RowW-1:0] loop_row;
  logic [  RowW-1:0] loop_col;
  logic [ChunkW-1:0] loop_chunk;
  logic              loop_first;
  logic              loop_last;
  logic              loop_closing;
  logic              loop_scalar_new;
  logic              q_request;
  logic [Layers-1:0] tau_ready;
  logic [Layers-1:0] zeta_ready;
  logic [Layers-1:0] omega_ready;
  logic              dev_done;

  ilm_order_front_issue #(
      .Layers(Layers),
      .Lanes (Lanes)
  ) u_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .layers     (count),
      .lmmse      (lmmse),
      .with_psi   (with_psi),
      .sched_valid(sched_valid),
      .sched_done (sched_done),
      .tau_ready  (tau_ready),
      .zeta_ready (zeta_ready),
      .omega_ready(omega_ready),
      .dev_done   (dev_done),
      .inv_enable (inv_enable),
      .zeta       (loop_zeta),
      .noise      (loop_noise),
      .dev        (loop_dev),
      .correct    (loop_correct),
      .norm       (loop_norm),
      .psi        (loop_psi),
      .row        (loop_row),
      .col        (loop_col),
      .chunk      (loop_chunk),
      .first      (loop_first),
      .last       (loop_last),
      .closing    (loop_closing),
      .scalar_new (loop_scalar_new),
      .q_request  (q_request)
  );

  // stage 0: the operation of this cycle and its reads

  logic s0_valid;
  ctl_t s0;
  logic inv_issue;

  assign inv_issue = inv_enable && sched_valid;
  assign s0_valid = inv_issue || loop_zeta || loop_noise || loop_dev || loop_correct || loop_norm
      || loop_psi;

  always_comb begin
    s0 = '0;
    if (inv_issue) begin
      s0.op        = OP_INV;
      s0.row       = sched_row;
      s0.col       = sched_col;
      s0.chunk     = sched_chunk;
      s0.first     = sched_first;
      s0.fin       = sched_fin;
      s0.pos       = sched_pos;
      s0.bypass    = sched_bypass;
      s0.rmw       = InvStored;
      s0.acc_write = InvStored;
      s0.acc_addr  = AccAddrW'(sched_row);
    end else begin
      s0.op         = loop_zeta ? OP_ZETA : loop_noise ? OP_NOISE : loop_dev ? OP_DEV
                    : loop_correct ? OP_CORRECT : loop_norm ? OP_NORM : OP_PSI;
      s0.row = loop_row;
      s0.col = loop_col;
      s0.chunk = loop_chunk;
      s0.first = loop_first;
      s0.last = loop_last;
      s0.closing = loop_closing;
      s0.scalar_new = loop_scalar_new;
      s0.rmw = loop_noise || loop_dev;
      s0.acc_write = loop_noise;
      s0.acc_addr = AccAddrW'(AccBase) + AccAddrW'(upper_addr(loop_row, loop_chunk)) -
          AccAddrW'(Chunks);
    end
  end

  // working matrices: t in one bank per column j > 0 (rows k < j), zeta by row and chunk, D in
  // its store. tau, which only LMMSE reads, and the corrected rows, which only Psi reads, share
  // one RAM.

  logic [      2*TW-1:0]             t_value;
  logic [      2*TW-1:0]             t_rdata;

  logic                              tau_we;
  logic [      RowW-1:0]             tau_wrow;
  logic [    ChunkW-1:0]             tau_wchunk;
  logic [     Lanes-1:0][EntryW-1:0] tau_wdata;
  logic                              vec_re;
  logic [OmegaAddrW-1:0]             vec_raddr;
  logic [     Lanes-1:0][EntryW-1:0] vec_rdata;

  logic                              zeta_we;
  logic [      RowW-1:0]             zeta_wrow;
  logic [    ChunkW-1:0]             zeta_wchunk;
  logic [     Lanes-1:0][EntryW-1:0] zeta_wdata;
  logic                              zeta_re;
  logic [UpperAddrW-1:0]             zeta_raddr;
  logic [     Lanes-1:0][EntryW-1:0] zeta_rdata;

  logic                              omega_we;
  logic [      RowW-1:0]             omega_wrow;
  logic [    ChunkW-1:0]             omega_wchunk;
  logic [     Lanes-1:0][EntryW-1:0] omega_wdata;

  logic                              dev_we;
  logic [      RowW-1:0]             dev_wrow;
  logic [    ChunkW-1:0]             dev_wchunk;
  logic [     Lanes-1:0][EntryW-1:0] dev_wdata;
  logic [     Lanes-1:0]             dev_wlower;
  logic [     Lanes-1:0][EntryW-1:0] dev_rdata;

  ilm_ram_1r1w #(
      .Words(OmegaWords),
      .Width(Lanes * EntryW)
  ) u_vec (
      .clk  (clk),
      .we   (tau_we || (omega_we && with_psi)),
      .waddr(tau_we ? omega_addr(tau_wrow, tau_wchunk) : omega_addr(omega_wrow, omega_wchunk)),
      .wdata(tau_we ? tau_wdata : omega_wdata),
      .re   (vec_re),
      .raddr(vec_raddr),
      .rdata(vec_rdata)
  );

  ilm_ram_1r1w #(
      .Words(UpperWords),
      .Width(Lanes * EntryW)
  ) u_zeta (
      .clk  (clk),
      .we   (zeta_we),
      .waddr(upper_addr(zeta_wrow, zeta_wchunk)),
      .wdata(zeta_wdata),
      .re   (zeta_re),
      .raddr(zeta_raddr),
      .rdata(zeta_rdata)
  );

  ilm_order_front_dstore #(
      .Layers(Layers),
      .Lanes (Lanes),
      .PartW (QrW)
  ) u_dev (
      .clk   (clk),
      .we    (dev_we),
      .wrow  (dev_wrow),
      .wchunk(dev_wchunk),
      .wdata (dev_wdata),
      .wlower(dev_wlower),
      .re    (s0_valid && s0.op == OP_CORRECT),
      .rrow  (s0.col),
      .rchunk(s0.chunk),
      .rdata (dev_rdata)
  );

  // tau and zeta, one entry a cycle beside the inverse; a t read of the inverse has the bank

  logic                       trow_rd_valid;
  logic [  RowW-1:0]          trow_rd_bank;
  logic [  RowW-1:0]          trow_rd_addr;
  logic                       trow_rd_grant;
  logic [  2*TW-1:0]          trow_rd_data;
  logic [Layers-1:0][HrW-1:0] headroom;
  logic [       1:0]          row_sat;

  ilm_order_front_tbank #(
      .Layers(Layers)
  ) u_tbank (
      .clk      (clk),
      .we       (fin_valid),
      .wrow     (fin_row),
      .wpos     (fin_pos),
      .wdata    (t_value),
      .inv_re   (inv_issue && !s0.first && !s0.bypass),
      .inv_bank (s0.col),
      .inv_addr (s0.row),
      .inv_rdata(t_rdata),
      .row_re   (trow_rd_valid),
      .row_bank (trow_rd_bank),
      .row_addr (trow_rd_addr),
      .row_grant(trow_rd_grant),
      .row_rdata(trow_rd_data)
  );

  ilm_order_front_row #(
      .Layers(Layers),
      .Lanes (Lanes)
  ) u_row (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .layers      (count),
      .inv_r_mant  (job.inv_r_mant),
      .inv_r_exp   (job.inv_r_exp),
      .row_complete(row_complete),
      .headroom    (headroom),
      .rd_valid    (trow_rd_valid),
      .rd_bank     (trow_rd_bank),
      .rd_addr     (trow_rd_addr),
      .rd_grant    (trow_rd_grant),
      .rd_data     (trow_rd_data),
      .tau_we      (tau_we),
      .tau_row     (tau_wrow),
      .tau_chunk   (tau_wchunk),
      .tau_data    (tau_wdata),
      .tau_ready   (tau_ready),
      .h_valid     (h_valid),
      .h_row       (h_row),
      .h_value     (h_value),
      .sat_count   (row_sat)
  );

  logic correct_tau;
  logic correct_zeta;

  assign correct_tau = loop_correct && lmmse;
  assign correct_zeta = loop_correct && !lmmse;

  assign r_re = inv_issue;
  assign r_raddr = RAddrW'(r_slot) * RAddrW'(Layers) + RAddrW'(s0.col);
  assign vec_re = loop_zeta || correct_tau || loop_norm || loop_psi;
  always_comb begin
    if (correct_tau) begin
      vec_raddr = omega_addr(s0.row, chunk_of(s0.col));
    end else if (loop_zeta || loop_norm) begin
      vec_raddr = omega_addr(s0.row, s0.chunk);
    end else begin
      vec_raddr = omega_addr(s0.col, s0.chunk);
    end
  end
  assign zeta_re = correct_zeta || loop_noise || loop_dev;
  assign zeta_raddr = correct_zeta ? upper_addr(
      s0.row, chunk_of(s0.col)
  ) : upper_addr(
      s0.col, s0.chunk
  );

  // stages 1 on: operands, lane products, scaling and results

  logic                              gram_read;
  logic [      RowW-1:0]             gram_row;
  logic [           1:0]             t_sat;
  logic                              row_ready;
  logic [    Layers-1:0][EntryW-1:0] row_data;
  logic                              psi_ready;
  logic [      RowW-1:0]             psi_row;
  logic [WeightIncW-1:0]             result_sat;
  logic                              result_done;

  ilm_order_front_stages #(
      .Layers  (Layers),
      .Lanes   (Lanes),
      .GramW   (GramW),
      .AccWords(AccWords),
      .SatW    (WeightIncW),
      .CtlW    ($bits(ctl_t))
  ) u_stages (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .layers      (count),
      .lmmse       (lmmse),
      .lambda      (lambda),
      .sigma       (job.sigma),
      .sigma_norm  (sigma_norm),
      .inv_r_mant  (job.inv_r_mant),
      .inv_r_exp   (job.inv_r_exp),
      .row_h       (job.row_h),
      .q_request   (q_request),
      .s0_valid    (s0_valid),
      .s0_bits     (s0),
      .r_rdata     (r_rdata),
      .t_rdata     (t_rdata),
      .vec_rdata   (vec_rdata),
      .zeta_rdata  (zeta_rdata),
      .dev_rdata   (dev_rdata),
      .gram_rdata  (gram_rdata),
      .gram_re     (gram_read),
      .gram_row    (gram_row),
      .fin_valid   (fin_valid),
      .fin_row     (fin_row),
      .fin_pos     (fin_pos),
      .t_value     (t_value),
      .t_sat       (t_sat),
      .headroom    (headroom),
      .mu_valid    (mu_valid),
      .mu_row      (mu_row),
      .mu_value    (mu_value),
      .mu_closing  (mu_closing),
      .zeta_we     (zeta_we),
      .zeta_wrow   (zeta_wrow),
      .zeta_wchunk (zeta_wchunk),
      .zeta_wdata  (zeta_wdata),
      .zeta_ready  (zeta_ready),
      .dev_we      (dev_we),
      .dev_wrow    (dev_wrow),
      .dev_wchunk  (dev_wchunk),
      .dev_wdata   (dev_wdata),
      .dev_wlower  (dev_wlower),
      .dev_done    (dev_done),
      .omega_we    (omega_we),
      .omega_wrow  (omega_wrow),
      .omega_wchunk(omega_wchunk),
      .omega_wdata (omega_wdata),
      .omega_ready (omega_ready),
      .row_ready   (row_ready),
      .row_data    (row_data),
      .psi_ready   (psi_ready),
      .psi_row     (psi_row),
      .psi_wdata   (psi_wdata),
      .result_sat  (result_sat),
      .result_done (result_done)
  );

  assign gram_re    = gram_read;
  assign gram_raddr = RAddrW'(r_slot) * RAddrW'(Layers) + RAddrW'(gram_row);

  assign row_we    = row_ready;
  assign row_waddr = RowAddrW'(row_slot) * RowAddrW'(Layers) + RowAddrW'(omega_wrow);
  assign row_wdata = row_data;
  assign psi_we    = psi_ready;
  assign psi_waddr = PsiAddrW'(psi_slot) * PsiAddrW'(Layers) + PsiAddrW'(psi_row);

  assign done = result_done || mu_closing;

  // saturations of this cycle

  logic [WeightIncW-1:0] sat_sum;

  assign sat_sum = WeightIncW'(t_sat[0]) + WeightIncW'(t_sat[1]) + WeightIncW'(row_sat[0])
      + WeightIncW'(row_sat[1]) + result_sat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_inc <= '0;
    end else begin
      sat_inc <= sat_sum;
    end
  end

`ifndef SYNTHESIS
  // assertions

  ilm_order_front_lanes :
  assert property (@(posedge clk) (Lanes & (Lanes - 1)) == 0 && Layers > 1);

  ilm_order_front_in_taken :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_ready |=> !in_ready);

  ilm_order_front_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_token
  ));

  ilm_order_front_sat_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(sat_sum) <= order_step_sat_flags(Lanes));

  ilm_order_front_done_running :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> state == ST_RUN);

  ilm_order_front_quiet_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      state != ST_RUN |-> !s0_valid && !row_we && !psi_we);
`endif

endmodule
