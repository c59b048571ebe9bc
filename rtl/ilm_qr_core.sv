module ilm_qr_core
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter type RsqrtReqT = ilm_rsqrt_req_t,
    parameter type RsqrtRspT = ilm_rsqrt_rsp_t,
    parameter int unsigned WriteW = 8,
    parameter int unsigned NormW = 53,
    localparam int unsigned Ports = Cfg.ports,
    localparam int unsigned Layers = Cfg.layers,
    localparam int unsigned Rows = Ports + Layers,
    localparam int unsigned RowW = $clog2(Rows),
    localparam int unsigned ColumnW = (Layers > 1) ? $clog2(Layers) : 1,
    localparam int unsigned LayerCntW = layer_cnt_w(Cfg)
) (
    input logic clk,
    input logic rst_n,

    input  logic                 start_valid,
    output logic                 start_ready,
    input  logic                 start_buffer,
    input  logic [LayerCntW-1:0] start_layers,
    input  logic [  ColumnW-1:0] start_pivot,
    input  logic [    NormW-1:0] start_norm,

    input logic [1:0][Rows-1:0][Layers-1:0][2*QrW-1:0] entries,

    output logic                          write_valid,
    output logic                          write_buffer,
    output logic [ColumnW-1:0]            write_column,
    output logic [   RowW-1:0]            write_row,
    output logic [ WriteW-1:0]            write_mask,
    output logic [ WriteW-1:0][2*QrW-1:0] write_data,

    output logic     rsqrt_req_valid,
    input  logic     rsqrt_req_ready,
    output RsqrtReqT rsqrt_req,
    input  logic     rsqrt_rsp_valid,
    input  RsqrtRspT rsqrt_rsp,

    output logic [     1:0]                                     done,
    output logic [     1:0][Layers-1:0][ColumnW-1:0]            perm,
    output logic [     1:0][Layers-1:0][    QrW-1:0]            inv_mant,
    output logic [     1:0][Layers-1:0][   ExpW-1:0]            inv_exp,
    output logic [     1:0][Layers-1:0][ Layers-1:0][2*QrW-1:0] r_entries,
    output logic [     1:0]                                     saturated,
    output logic [IncW-1:0]                                     sat_inc
);

  localparam int unsigned Banks = Cfg.qr_lane_macs;
  localparam int unsigned Slots = Rows / Banks;
  localparam int unsigned PortSlots = (Ports + Banks - 1) / Banks;
  localparam int unsigned SlotW = (Slots > 1) ? $clog2(Slots) : 1;
  localparam int unsigned StepW = ColumnW;
  localparam int unsigned CountW = $clog2(Layers + 1);
  // a dot product of two columns is exact in 2 QrW + log2(rows) bits
  localparam int unsigned DotW = max2(54, 2 * QrW + $clog2(Rows));
  localparam int unsigned OperandW = QrW + 1;
  localparam int unsigned ShiftW = 6;
  localparam logic signed [ExpW-1:0] ZeroPivotExp = 8'sd127;

  typedef enum logic [1:0] {
    OP_DOT,
    OP_UPDATE,
    OP_NORMALIZE
  } op_kind_e;

  typedef enum logic [1:0] {
    SEQ_WAIT,
    SEQ_DOT,
    SEQ_UPDATE
  } seq_phase_e;

  typedef struct packed {
    op_kind_e                   kind;
    logic                       buffer;
    logic [SlotW-1:0]           slot;
    logic [ColumnW-1:0]         pivot;
    logic [ColumnW-1:0]         column;
    logic [StepW-1:0]           step;
    logic                       first_column;
    logic                       last_of_step;
    logic signed [OperandW-1:0] coef_re;
    logic signed [OperandW-1:0] coef_im;
    logic [ShiftW-1:0]          shift;
    logic                       zero;
  } op_t;

  function automatic logic [ColumnW-1:0] lowest(logic [Layers-1:0] mask);
    lowest = '0;
    for (int column = Layers - 1; column >= 0; column--) begin
      if (mask[column]) lowest = ColumnW'(column);
    end
  endfunction

  // per-buffer job state

  logic [1:0] active;
  logic [1:0][LayerCntW-1:0] layers;
  logic [1:0][Layers-1:0] remaining;
  logic [1:0][CountW-1:0] chosen;
  logic [1:0][CountW-1:0] normalized;
  logic [1:0][CountW-1:0] allowed;
  logic [1:0][Layers-1:0] inv_valid;
  logic [1:0][QrW-1:0] scale_mant;
  logic [1:0][ExpW-1:0] scale_exp;
  logic [1:0][QrW-1:0] scale_mu;
  logic [1:0] scale_mant_valid;
  logic [1:0] scale_mu_valid;
  logic [1:0] scaler_busy;
  logic newest;
  logic [1:0][Layers-1:0][ExpW-1:0] raw_exp;

  // pivot choice, from a job start or from the norms of a finished step

  logic choice_valid;
  logic choice_buffer;
  logic [ColumnW-1:0] choice_pivot;
  logic [NormW-1:0] choice_norm;
  logic norm_choice_valid;
  logic norm_choice_buffer;
  logic [ColumnW-1:0] norm_choice_pivot;
  logic [NormW-1:0] norm_choice_norm;
  logic start;

  assign start = start_valid && start_ready;
  assign choice_valid = start || norm_choice_valid;
  assign choice_buffer = start ? start_buffer : norm_choice_buffer;
  assign choice_pivot = start ? start_pivot : norm_choice_pivot;
  assign choice_norm = start ? start_norm : norm_choice_norm;

  logic [StepW-1:0] choice_step;
  logic choice_last;
  logic [LayerCntW-1:0] choice_layers;

  assign choice_step   = start ? '0 : StepW'(chosen[choice_buffer]);
  assign choice_layers = start ? start_layers : layers[choice_buffer];
  assign choice_last   = (LayerCntW'(choice_step) == choice_layers - 1'b1);

  // current job: dot products and updates, step by step

  logic seq_valid;
  logic seq_buffer;
  seq_phase_e seq_phase;
  logic [StepW-1:0] seq_step;
  logic [Layers-1:0] seq_todo;
  logic [SlotW-1:0] seq_slot;
  logic [ColumnW-1:0] seq_column;
  logic [ColumnW-1:0] seq_pivot;
  logic seq_last_slot;
  logic seq_last_column;
  logic seq_can_issue;
  logic seq_issue;

  logic [Layers-1:0] coef_valid;
  logic [Layers-1:0][2*QrW-1:0] coef_value;
  logic [Layers-1:0][ShiftW-1:0] coef_shift;
  logic coef_write_valid;
  logic [ColumnW-1:0] coef_write_column;
  logic [2*QrW-1:0] coef_write_value;
  logic [ShiftW-1:0] coef_write_shift;
  logic coef_write_buffer;

  assign start_ready = !seq_valid && !norm_choice_valid && !active[start_buffer];
  assign seq_column = lowest(seq_todo);
  assign seq_pivot = perm[seq_buffer][seq_step];
  assign seq_last_slot = (seq_slot == SlotW'(Slots - 1));
  assign seq_last_column = (seq_todo == (Layers'(1) << seq_column));
  assign seq_can_issue = seq_valid && ((seq_phase == SEQ_DOT)
      || (seq_phase == SEQ_UPDATE && coef_valid[seq_column]));

  // normalization of finished pivots, ahead of everything else

  logic norm_busy;
  logic norm_buffer;
  logic [SlotW-1:0] norm_slot;
  logic [1:0] norm_eligible;
  logic norm_pick;
  logic norm_issue;
  logic norm_sel;
  logic [StepW-1:0] norm_step;
  logic signed [ExpW-1:0] norm_exponent;

  always_comb begin
    for (int buffer = 0; buffer < 2; buffer++) begin
      norm_eligible[buffer] = active[buffer] && (normalized[buffer] < allowed[buffer])
          && inv_valid[buffer][StepW'(normalized[buffer])];
    end
    norm_pick  = norm_eligible[!newest] ? !newest : newest;
    norm_sel   = norm_busy ? norm_buffer : norm_pick;
    norm_issue = norm_busy || (|norm_eligible);
    norm_step  = StepW'(normalized[norm_sel]);
  end

  assign seq_issue = seq_can_issue && !norm_issue;
  assign norm_exponent = raw_exp[norm_sel][norm_step];

  // issue

  op_t  issue;
  logic issue_valid;

  assign issue_valid = norm_issue || seq_issue;

  always_comb begin
    issue = '0;
    if (norm_issue) begin
      issue.kind = OP_NORMALIZE;
      issue.buffer = norm_sel;
      issue.slot = norm_busy ? norm_slot : '0;
      issue.pivot = perm[norm_sel][norm_step];
      issue.column = perm[norm_sel][norm_step];
      issue.step = norm_step;
      issue.coef_re = OperandW'({1'b0, inv_mant[norm_sel][norm_step]});
      issue.coef_im = '0;
      issue.zero = (norm_exponent == ZeroPivotExp);
      issue.shift = issue.zero ? '0 : ShiftW'(-norm_exponent);
    end else if (seq_issue) begin
      issue.kind = (seq_phase == SEQ_DOT) ? OP_DOT : OP_UPDATE;
      issue.buffer = seq_buffer;
      issue.slot = seq_slot;
      issue.pivot = seq_pivot;
      issue.column = seq_column;
      issue.step = seq_step;
      issue.first_column = (seq_column == lowest(remaining[seq_buffer]));
      issue.last_of_step = seq_last_column && seq_last_slot;
      issue.coef_re = OperandW'($signed(coef_value[seq_column][QrW-1:0]));
      issue.coef_im = OperandW'($signed(coef_value[seq_column][2*QrW-1:QrW]));
      issue.shift = coef_shift[seq_column];
    end
  end

  // sequencer

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_valid  <= 1'b0;
      seq_buffer <= 1'b0;
      seq_phase  <= SEQ_WAIT;
      seq_step   <= '0;
      seq_todo   <= '0;
      seq_slot   <= '0;
      coef_valid <= '0;
    end else begin
      if (start) begin
        seq_valid  <= (start_layers > LayerCntW'(1));
        seq_buffer <= start_buffer;
        seq_phase  <= SEQ_WAIT;
        seq_step   <= '0;
        seq_slot   <= '0;
      end else if (seq_valid) begin
        unique case (seq_phase)
          SEQ_WAIT: begin
            if (chosen[seq_buffer] > CountW'(seq_step)) begin
              seq_phase  <= SEQ_DOT;
              seq_todo   <= remaining[seq_buffer];
              seq_slot   <= '0;
              coef_valid <= '0;
            end
          end
          SEQ_DOT, SEQ_UPDATE: begin
            if (seq_issue) begin
              seq_slot <= seq_last_slot ? '0 : seq_slot + 1'b1;
              if (seq_last_slot) begin
                seq_todo <= seq_todo & ~(Layers'(1) << seq_column);
                if (seq_last_column) begin
                  if (seq_phase == SEQ_DOT) begin
                    seq_phase <= SEQ_UPDATE;
                    seq_todo  <= remaining[seq_buffer];
                  end else begin
                    seq_phase <= SEQ_WAIT;
                    seq_step  <= seq_step + 1'b1;
                    if (LayerCntW'(seq_step) + LayerCntW'(2) == layers[seq_buffer]) begin
                      seq_valid <= 1'b0;
                    end
                  end
                end
              end
            end
          end
          default: seq_phase <= SEQ_WAIT;
        endcase
      end
      if (coef_write_valid) begin
        coef_valid[coef_write_column] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (coef_write_valid) begin
      coef_value[coef_write_column] <= coef_write_value;
      coef_shift[coef_write_column] <= coef_write_shift;
    end
  end

  logic seq_step_done;
  assign seq_step_done = seq_issue && seq_phase == SEQ_UPDATE && seq_last_slot && seq_last_column;

  // normalization sequencer

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_busy   <= 1'b0;
      norm_buffer <= 1'b0;
      norm_slot   <= '0;
    end else if (norm_issue) begin
      if ((norm_busy ? norm_slot : '0) == SlotW'(PortSlots - 1)) begin
        norm_busy <= 1'b0;
        norm_slot <= '0;
      end else begin
        norm_busy   <= 1'b1;
        norm_buffer <= norm_sel;
        norm_slot   <= (norm_busy ? norm_slot : '0) + 1'b1;
      end
    end
  end

  logic norm_step_done;
  assign norm_step_done = norm_issue && ((norm_busy ? norm_slot : '0) == SlotW'(PortSlots - 1));

  // per-buffer bookkeeping

  logic rsp_buffer;
  logic [StepW-1:0] rsp_step;
  logic rsp_exp_clip;
  logic [ExpW-1:0] rsp_exp_header;

  assign rsp_buffer = rsqrt_rsp.tag[RsqrtTagW-1];
  // At 16 layers the step no longer fits the tag. It is then taken from the step count, because
  // a buffer has one request outstanding until its updates, which wait for the response.
  if (StepW < RsqrtTagW) begin : g_step_tag
    assign rsp_step = StepW'(rsqrt_rsp.tag[StepW-1:0]);
  end else begin : g_step_count
    assign rsp_step = StepW'(chosen[rsp_buffer] - 1'b1);
  end
  assign rsp_exp_clip   = (rsqrt_rsp.exponent == ZeroPivotExp);
  assign rsp_exp_header = rsp_exp_clip ? ExpW'(127) : ExpW'(rsqrt_rsp.exponent + 8'sd21);

  logic [1:0] finish;
  logic mu_buffer;
  logic [1:0] mu_pipe_valid;
  logic [QrW-1:0] mu_mant;
  logic [2*QrW-1:0] mu_low;
  logic [2*QrW-1:0] mu_high;

  logic [Layers-1:0] remaining_before;

  assign remaining_before = start ? Layers'((1 << start_layers) - 1) : remaining[choice_buffer];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= '0;
      layers <= '0;
      remaining <= '0;
      chosen <= '0;
      normalized <= '0;
      allowed <= '0;
      inv_valid <= '0;
      scale_mant_valid <= '0;
      scale_mu_valid <= '0;
      newest <= 1'b0;
    end else begin
      if (start) begin
        active[start_buffer] <= 1'b1;
        layers[start_buffer] <= start_layers;
        normalized[start_buffer] <= '0;
        inv_valid[start_buffer] <= '0;
        newest <= start_buffer;
      end
      if (choice_valid) begin
        remaining[choice_buffer] <= remaining_before & ~(Layers'(1) << choice_pivot);
        chosen[choice_buffer] <= CountW'(choice_step) + 1'b1;
        scale_mant_valid[choice_buffer] <= 1'b0;
        scale_mu_valid[choice_buffer] <= 1'b0;
      end
      if (start) begin
        allowed[start_buffer] <= CountW'(choice_last);
      end else begin
        for (int buffer = 0; buffer < 2; buffer++) begin
          allowed[buffer] <= allowed[buffer]
              + CountW'(seq_step_done && seq_buffer == 1'(buffer))
              + CountW'(norm_choice_valid && choice_last && norm_choice_buffer == 1'(buffer));
        end
      end
      if (norm_step_done) begin
        normalized[norm_sel] <= normalized[norm_sel] + 1'b1;
      end
      if (rsqrt_rsp_valid) begin
        inv_valid[rsp_buffer][rsp_step] <= 1'b1;
        scale_mant_valid[rsp_buffer] <= 1'b1;
      end
      if (mu_pipe_valid[1]) begin
        scale_mu_valid[mu_buffer] <= 1'b1;
      end
      for (int buffer = 0; buffer < 2; buffer++) begin
        if (finish[buffer]) active[buffer] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (choice_valid) begin
      perm[choice_buffer][choice_step] <= choice_pivot;
    end
    if (rsqrt_rsp_valid) begin
      inv_mant[rsp_buffer][rsp_step] <= rsqrt_rsp.mant;
      inv_exp[rsp_buffer][rsp_step] <= rsp_exp_header;
      raw_exp[rsp_buffer][rsp_step] <= rsqrt_rsp.exponent;
      scale_mant[rsp_buffer] <= rsqrt_rsp.mant;
      scale_exp[rsp_buffer] <= rsqrt_rsp.exponent;
    end
    if (mu_pipe_valid[1]) begin
      scale_mu[mu_buffer] <= QrW'(((mu_high << (QrW / 2)) + mu_low + (2 * QrW)'(1 << 23)) >> 24);
    end
  end

  // mu = rnd(m * m, 24)

  // The mantissa is registered before the square, because the response comes from the shared
  // unit with 70 % of the period left. The rounded sum is written straight into scale_mu, with
  // no register of its own, so the extra stage costs no cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mu_pipe_valid <= '0;
    end else begin
      mu_pipe_valid <= {mu_pipe_valid[0], rsqrt_rsp_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (rsqrt_rsp_valid) begin
      mu_mant <= rsqrt_rsp.mant;
    end
    mu_low  <= (2 * QrW)'(mu_mant) * (2 * QrW)'(mu_mant[QrW/2-1:0]);
    mu_high <= (2 * QrW)'(mu_mant) * (2 * QrW)'(mu_mant[QrW-1:QrW/2]);
  end

  logic mu_buffer_0;
  always_ff @(posedge clk) begin
    mu_buffer_0 <= rsp_buffer;
    mu_buffer   <= mu_buffer_0;
  end

  // reciprocal square root requests

  RsqrtReqT rsqrt_push;
  logic rsqrt_push_ready;

  assign rsqrt_push.value = RsqrtInW'(choice_norm);
  assign rsqrt_push.tag   = RsqrtTagW'({choice_buffer, (RsqrtTagW - 1)'(choice_step)});

  // the occupancy output is not needed here
  /* verilator lint_off PINCONNECTEMPTY */
  ilm_fifo #(
      .T    (RsqrtReqT),
      .Depth(2)
  ) u_rsqrt_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(choice_valid),
      .push_ready(rsqrt_push_ready),
      .push_data (rsqrt_push),
      .pop_valid (rsqrt_req_valid),
      .pop_ready (rsqrt_req_ready),
      .pop_data  (rsqrt_req),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // MAC array, write-back, dot products and column norms

  logic [Banks-1:0][1:0] clipped;
  logic clip_buffer;
  logic [1:0] normalize_in_flight;
  logic dot_valid;
  logic dot_buffer;
  logic [StepW-1:0] dot_step;
  logic [ColumnW-1:0] dot_column;
  logic signed [DotW-1:0] dot_re;
  logic signed [DotW-1:0] dot_im;

  ilm_qr_array #(
      .Cfg   (Cfg),
      .WriteW(WriteW),
      .NormW (NormW),
      .DotW  (DotW)
  ) u_array (
      .clk                (clk),
      .rst_n              (rst_n),
      .issue_valid        (issue_valid),
      .issue_dot          (issue.kind == OP_DOT),
      .issue_update       (issue.kind == OP_UPDATE),
      .issue_buffer       (issue.buffer),
      .issue_slot         (issue.slot),
      .issue_pivot        (issue.pivot),
      .issue_column       (issue.column),
      .issue_step         (issue.step),
      .issue_first_column (issue.first_column),
      .issue_last_of_step (issue.last_of_step),
      .issue_coef_re      (issue.coef_re),
      .issue_coef_im      (issue.coef_im),
      .issue_shift        (issue.shift),
      .issue_zero         (issue.zero),
      .entries            (entries),
      .write_valid        (write_valid),
      .write_buffer       (write_buffer),
      .write_column       (write_column),
      .write_row          (write_row),
      .write_mask         (write_mask),
      .write_data         (write_data),
      .dot_valid          (dot_valid),
      .dot_buffer         (dot_buffer),
      .dot_step           (dot_step),
      .dot_column         (dot_column),
      .dot_re             (dot_re),
      .dot_im             (dot_im),
      .choice_valid       (norm_choice_valid),
      .choice_buffer      (norm_choice_buffer),
      .choice_pivot       (norm_choice_pivot),
      .choice_norm        (norm_choice_norm),
      .normalize_in_flight(normalize_in_flight),
      .clipped            (clipped),
      .clip_buffer        (clip_buffer)
  );

  // r entries and projection coefficients

  logic r_valid;
  logic r_buffer;
  logic [StepW-1:0] r_step;
  logic [ColumnW-1:0] r_column;
  logic [2*QrW-1:0] r_value;
  logic [1:0] r_saturations;
  logic c_saturation;

  ilm_qr_scale #(
      .Cfg  (Cfg),
      .NormW(NormW),
      .DotW (DotW)
  ) u_scale (
      .clk             (clk),
      .rst_n           (rst_n),
      .diag_valid      (choice_valid),
      .diag_buffer     (choice_buffer),
      .diag_step       (choice_step),
      .diag_column     (choice_pivot),
      .diag_norm       (choice_norm),
      .dot_valid       (dot_valid),
      .dot_buffer      (dot_buffer),
      .dot_step        (dot_step),
      .dot_column      (dot_column),
      .dot_re          (dot_re),
      .dot_im          (dot_im),
      .scale_mant      (scale_mant),
      .scale_exp       (scale_exp),
      .scale_mu        (scale_mu),
      .scale_mant_valid(scale_mant_valid),
      .scale_mu_valid  (scale_mu_valid),
      .r_valid         (r_valid),
      .r_buffer        (r_buffer),
      .r_step          (r_step),
      .r_column        (r_column),
      .r_value         (r_value),
      .c_valid         (coef_write_valid),
      .c_buffer        (coef_write_buffer),
      .c_column        (coef_write_column),
      .c_value         (coef_write_value),
      .c_shift         (coef_write_shift),
      .busy            (scaler_busy),
      .r_saturations   (r_saturations),
      .c_saturation    (c_saturation)
  );

  always_ff @(posedge clk) begin
    if (start) begin
      for (int step = 0; step < Layers; step++) r_entries[start_buffer][step] <= '0;
    end
    if (r_valid) begin
      r_entries[r_buffer][r_step][r_column] <= r_value;
    end
  end

  // completion

  always_comb begin
    for (int buffer = 0; buffer < 2; buffer++) begin
      finish[buffer] = active[buffer] && (normalized[buffer] == CountW'(layers[buffer]))
          && !normalize_in_flight[buffer] && !scaler_busy[buffer]
          && !(norm_busy && norm_buffer == 1'(buffer));
    end
  end

  assign done = finish;

  // saturations

  ilm_qr_sat #(
      .Banks(Banks)
  ) u_sat (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .start_buffer (start_buffer),
      .clipped      (clipped),
      .clip_buffer  (clip_buffer),
      .r_saturations(r_saturations),
      .r_buffer     (r_buffer),
      .c_saturation (c_saturation),
      .c_buffer     (coef_write_buffer),
      .rsp_clip     (rsqrt_rsp_valid && rsp_exp_clip),
      .rsp_buffer   (rsp_buffer),
      .saturated    (saturated),
      .sat_inc      (sat_inc)
  );

`ifndef SYNTHESIS
  logic [1:0] rsqrt_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsqrt_open <= '0;
    end else begin
      for (int buffer = 0; buffer < 2; buffer++) begin
        if (choice_valid && choice_buffer == 1'(buffer)) rsqrt_open[buffer] <= 1'b1;
        else if (rsqrt_rsp_valid && rsp_buffer == 1'(buffer)) rsqrt_open[buffer] <= 1'b0;
      end
    end
  end

  ilm_qr_core_rsqrt_single :
  assert property (@(posedge clk) disable iff (!rst_n) choice_valid |-> !rsqrt_open[choice_buffer]);
  ilm_qr_core_rsqrt_room :
  assert property (@(posedge clk) disable iff (!rst_n) choice_valid |-> rsqrt_push_ready);
  ilm_qr_core_choice_idle_scaler :
  assert property (@(posedge clk) disable iff (!rst_n)
      norm_choice_valid |-> !scaler_busy[norm_choice_buffer]);
  ilm_qr_core_choice_remaining :
  assert property (@(posedge clk) disable iff (!rst_n)
      norm_choice_valid |-> remaining[norm_choice_buffer][norm_choice_pivot]);
  ilm_qr_core_coef_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      coef_write_valid |-> seq_valid && coef_write_buffer == seq_buffer);
  ilm_qr_core_rsp_active :
  assert property (@(posedge clk) disable iff (!rst_n) rsqrt_rsp_valid |-> active[rsp_buffer]);
  ilm_qr_core_start_layers :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> start_layers >= 1 && int'(start_layers) <= Layers);
  ilm_qr_core_update_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue.kind == OP_UPDATE |-> coef_valid[issue.column]);
`endif

endmodule
