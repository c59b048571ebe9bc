module ilm_qr_core
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    localparam int unsigned Ports = Cfg.ports,
    localparam int unsigned Layers = Cfg.layers,
    localparam int unsigned Rows = Ports + Layers,
    localparam int unsigned RowW = $clog2(Rows),
    localparam int unsigned ColumnW = (Layers > 1) ? $clog2(Layers) : 1,
    localparam int unsigned NormW = 53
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

    output logic                               write_valid,
    output logic                               write_buffer,
    output logic [     ColumnW-1:0]            write_column,
    output logic [        RowW-1:0]            write_row,
    output logic [PortsPerBeat-1:0]            write_mask,
    output logic [PortsPerBeat-1:0][2*QrW-1:0] write_data,

    output logic           rsqrt_req_valid,
    input  logic           rsqrt_req_ready,
    output ilm_rsqrt_req_t rsqrt_req,
    input  logic           rsqrt_rsp_valid,
    input  ilm_rsqrt_rsp_t rsqrt_rsp,

    output logic [     1:0]                                     done,
    output logic [     1:0][Layers-1:0][ColumnW-1:0]            perm,
    output logic [     1:0][Layers-1:0][    QrW-1:0]            inv_mant,
    output logic [     1:0][Layers-1:0][   ExpW-1:0]            inv_exp,
    output logic [     1:0][Layers-1:0][ Layers-1:0][2*QrW-1:0] r_entries,
    output logic [     1:0]                                     saturated,
    output logic [IncW-1:0]                                     sat_inc
);

  localparam int unsigned Slots = Rows / Layers;
  localparam int unsigned PortSlots = Ports / Layers;
  localparam int unsigned SlotW = (Slots > 1) ? $clog2(Slots) : 1;
  localparam int unsigned StepW = ColumnW;
  localparam int unsigned CountW = $clog2(Layers + 1);
  localparam int unsigned DotW = 54;
  localparam int unsigned OperandW = QrW + 1;
  localparam int unsigned ProductW = 2 * QrW + 2;
  localparam int unsigned ShiftW = 6;
  localparam int unsigned TreeW = ProductW + 3;
  localparam int unsigned SumW = 2 * QrW + 3;
  localparam logic signed [ExpW-1:0] ZeroPivotExp = 8'sd127;

  typedef logic signed [QrW-1:0] part_t;
  typedef logic signed [ProductW-1:0] product_t;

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

  function automatic part_t saturate(product_t value, output logic clipped);
    clipped = 1'b0;
    if (value > product_t'((1 << (QrW - 1)) - 1)) begin
      clipped = 1'b1;
      return part_t'((1 << (QrW - 1)) - 1);
    end
    if (value < -product_t'(1 << (QrW - 1))) begin
      clipped = 1'b1;
      return part_t'(-(1 << (QrW - 1)));
    end
    return part_t'(value);
  endfunction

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
  assign rsp_step = StepW'(rsqrt_rsp.tag[StepW-1:0]);
  assign rsp_exp_clip = (rsqrt_rsp.exponent == ZeroPivotExp);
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

  ilm_rsqrt_req_t rsqrt_push;
  logic rsqrt_push_ready;

  assign rsqrt_push.value = RsqrtInW'(choice_norm);
  assign rsqrt_push.tag   = RsqrtTagW'({choice_buffer, (RsqrtTagW - 1)'(choice_step)});

  // the occupancy output is not needed here
  /* verilator lint_off PINCONNECTEMPTY */
  ilm_fifo #(
      .T    (ilm_rsqrt_req_t),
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

  // operand read

  op_t  op_1;
  op_t  op_2;
  // later stages carry the whole op, and synthesis drops the fields they do not read
  /* verilator lint_off UNUSEDSIGNAL */
  op_t  op_3;
  /* verilator lint_on UNUSEDSIGNAL */
  logic op_1_valid;
  logic op_2_valid;
  logic op_3_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_1_valid <= 1'b0;
      op_2_valid <= 1'b0;
      op_3_valid <= 1'b0;
    end else begin
      op_1_valid <= issue_valid;
      op_2_valid <= op_1_valid;
      op_3_valid <= op_2_valid;
    end
  end

  always_ff @(posedge clk) begin
    op_1 <= issue;
    op_2 <= op_1;
    op_3 <= op_2;
  end

  // one complex MAC per row bank

  logic [Layers-1:0][ProductW-1:0] product_re;
  logic [Layers-1:0][ProductW-1:0] product_im;
  logic [Layers-1:0][2*QrW-1:0] base_3;

  for (genvar bank = 0; bank < Layers; bank++) begin : g_bank
    logic [2*QrW-1:0] x_entry;
    logic [2*QrW-1:0] y_entry;
    logic signed [OperandW-1:0] b_re;
    logic signed [OperandW-1:0] b_im;

    assign x_entry = entries[op_1.buffer][int'(op_1.slot)*Layers+bank][op_1.pivot];
    assign y_entry = entries[op_1.buffer][int'(op_1.slot)*Layers+bank][op_1.column];
    assign b_re = (op_1.kind == OP_DOT) ? OperandW'($signed(y_entry[QrW-1:0])) : op_1.coef_re;
    assign b_im = (op_1.kind == OP_DOT) ? OperandW'($signed(y_entry[2*QrW-1:QrW])) : op_1.coef_im;

    ilm_qr_cmul u_cmul (
        .clk   (clk),
        .a_re  (x_entry[QrW-1:0]),
        .a_im  (x_entry[2*QrW-1:QrW]),
        .conj_a(op_1.kind == OP_DOT),
        .b_re  (b_re),
        .b_im  (b_im),
        .p_re  (product_re[bank]),
        .p_im  (product_im[bank])
    );

    // updated entries are read two cycles late, when no write to them is pending
    always_ff @(posedge clk) begin
      base_3[bank] <= entries[op_2.buffer][int'(op_2.slot)*Layers+bank][op_2.column];
    end
  end

  // write back updates and normalized pivots

  logic [Layers-1:0][2*QrW-1:0] result;
  logic [Layers-1:0][1:0] clipped;

  always_comb begin
    for (int bank = 0; bank < Layers; bank++) begin
      for (int part = 0; part < 2; part++) begin
        product_t value;
        product_t shifted;
        logic round_bit;
        value = (part == 0) ? product_t'($signed(product_re[bank])) :
            product_t'($signed(product_im[bank]));
        shifted = value >>> op_3.shift;
        round_bit = (op_3.shift != '0) && value[op_3.shift-1'b1];

        // base - (shifted + round_bit) as one adder, the rounding bit folded into its carry
        if (op_3.kind == OP_UPDATE) begin
          result[bank][part*QrW+:QrW] = saturate(
            product_t'($signed(
                base_3[bank][part*QrW+:QrW]
            )) + ~shifted + product_t'(!round_bit),
            clipped[bank][part]
          );
        end else begin
          result[bank][part*QrW+:QrW] =
              saturate(shifted + product_t'(round_bit), clipped[bank][part]);
          if (op_3.zero) begin
            result[bank][part*QrW+:QrW] = '0;
            clipped[bank][part] = 1'b0;
          end
        end
        if (!op_3_valid || op_3.kind == OP_DOT) clipped[bank][part] = 1'b0;
      end
    end
  end

  assign write_valid = op_3_valid && (op_3.kind != OP_DOT);
  assign write_buffer = op_3.buffer;
  assign write_column = op_3.column;
  assign write_row = RowW'(int'(op_3.slot) * Layers);

  always_comb begin
    write_mask = '0;
    write_data = '0;
    for (int bank = 0; bank < Layers; bank++) begin
      write_mask[bank] = 1'b1;
      write_data[bank] = result[bank];
    end
  end

  // dot products: sum the banks, then the slots

  logic dot_1_valid;
  logic dot_1_last;
  logic dot_1_first;
  logic dot_1_buffer;
  logic [StepW-1:0] dot_1_step;
  logic [ColumnW-1:0] dot_1_column;
  logic signed [TreeW-1:0] tree_re;
  logic signed [TreeW-1:0] tree_im;
  logic signed [DotW-1:0] dot_re;
  logic signed [DotW-1:0] dot_im;
  logic dot_valid;
  logic dot_buffer;
  logic [StepW-1:0] dot_step;
  logic [ColumnW-1:0] dot_column;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dot_1_valid <= 1'b0;
      dot_valid   <= 1'b0;
    end else begin
      dot_1_valid <= op_3_valid && op_3.kind == OP_DOT;
      dot_valid   <= dot_1_valid && dot_1_last;
    end
  end

  always_ff @(posedge clk) begin
    logic signed [TreeW-1:0] sum_re;
    logic signed [TreeW-1:0] sum_im;
    sum_re = '0;
    sum_im = '0;
    for (int bank = 0; bank < Layers; bank++) begin
      sum_re += TreeW'($signed(product_re[bank]));
      sum_im += TreeW'($signed(product_im[bank]));
    end
    tree_re <= sum_re;
    tree_im <= sum_im;
    dot_1_first <= (op_3.slot == '0);
    dot_1_last <= (op_3.slot == SlotW'(Slots - 1));
    dot_1_buffer <= op_3.buffer;
    dot_1_step <= op_3.step;
    dot_1_column <= op_3.column;
    if (dot_1_valid) begin
      dot_re <= (dot_1_first ? '0 : dot_re) + DotW'(tree_re);
      dot_im <= (dot_1_first ? '0 : dot_im) + DotW'(tree_im);
      dot_buffer <= dot_1_buffer;
      dot_step <= dot_1_step;
      dot_column <= dot_1_column;
    end
  end

  // r entries and projection coefficients

  logic r_valid;
  logic r_buffer;
  logic [StepW-1:0] r_step;
  logic [ColumnW-1:0] r_column;
  logic [2*QrW-1:0] r_value;
  logic [1:0] r_saturations;
  logic c_saturation;

  ilm_qr_scale #(
      .Cfg(Cfg)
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
      r_entries[start_buffer] <= '0;
    end
    if (r_valid) begin
      r_entries[r_buffer][r_step][r_column] <= r_value;
    end
  end

  // fresh column norms of updated entries

  logic [Layers-1:0][2*QrW-1:0] written;
  logic [4:0] sq_valid;
  logic [3:0] sq_first_slot;
  logic [4:0] sq_last_slot;
  logic [4:0] sq_first_column;
  logic [4:0] sq_last_of_step;
  logic [4:0] sq_buffer;
  logic [4:0][ColumnW-1:0] sq_column;
  logic [Layers-1:0][2*QrW-1:0] bank_norm;

  always_ff @(posedge clk) begin
    written <= result;
  end

  for (genvar bank = 0; bank < Layers; bank++) begin : g_square
    ilm_qr_norm2 u_norm2 (
        .clk  (clk),
        .value(written[bank]),
        .norm (bank_norm[bank])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_valid <= '0;
    end else begin
      sq_valid <= {sq_valid[3:0], op_3_valid && op_3.kind == OP_UPDATE};
    end
  end

  always_ff @(posedge clk) begin
    sq_first_slot <= {sq_first_slot[2:0], op_3.slot == '0};
    sq_last_slot <= {sq_last_slot[3:0], op_3.slot == SlotW'(Slots - 1)};
    sq_first_column <= {sq_first_column[3:0], op_3.first_column};
    sq_last_of_step <= {sq_last_of_step[3:0], op_3.last_of_step};
    sq_buffer <= {sq_buffer[3:0], op_3.buffer};
    sq_column <= {sq_column[3:0], op_3.column};
  end

  logic [SumW-1:0] slot_sum;
  logic [NormW-1:0] column_norm;
  logic [NormW-1:0] best_norm;
  logic [ColumnW-1:0] best_column;
  logic column_done;
  logic column_better;

  // stage 2 sums the banks, stage 3 the slots
  always_ff @(posedge clk) begin
    logic [SumW-1:0] total;
    total = '0;
    for (int bank = 0; bank < Layers; bank++) total += SumW'(bank_norm[bank]);
    slot_sum <= total;
    if (sq_valid[3]) begin
      column_norm <= (sq_first_slot[3] ? '0 : column_norm) + NormW'(slot_sum);
    end
  end

  // columns of a step arrive in ascending order, so a tie keeps the lower one
  assign column_done   = sq_valid[4] && sq_last_slot[4];
  assign column_better = sq_first_column[4] || (column_norm < best_norm);

  always_ff @(posedge clk) begin
    if (column_done && column_better) begin
      best_norm   <= column_norm;
      best_column <= sq_column[4];
    end
  end

  assign norm_choice_valid  = column_done && sq_last_of_step[4];
  assign norm_choice_buffer = sq_buffer[4];
  assign norm_choice_pivot  = column_better ? sq_column[4] : best_column;
  assign norm_choice_norm   = column_better ? column_norm : best_norm;

  // completion

  logic [1:0] normalize_in_flight;

  always_comb begin
    normalize_in_flight = '0;
    if (op_1_valid && op_1.kind == OP_NORMALIZE) normalize_in_flight[op_1.buffer] = 1'b1;
    if (op_2_valid && op_2.kind == OP_NORMALIZE) normalize_in_flight[op_2.buffer] = 1'b1;
    if (op_3_valid && op_3.kind == OP_NORMALIZE) normalize_in_flight[op_3.buffer] = 1'b1;
    for (int buffer = 0; buffer < 2; buffer++) begin
      finish[buffer] = active[buffer] && (normalized[buffer] == CountW'(layers[buffer]))
          && !normalize_in_flight[buffer] && !scaler_busy[buffer]
          && !(norm_busy && norm_buffer == 1'(buffer));
    end
  end

  assign done = finish;

  // saturations

  logic [1:0] saturation_seen;
  logic [Layers-1:0][1:0] clipped_q;
  logic [1:0] r_saturations_q;
  logic c_saturation_q;
  logic rsp_clip_q;
  logic [IncW-1:0] sat_total;

  always_comb begin
    saturation_seen = '0;
    if (clipped != '0) saturation_seen[op_3.buffer] = 1'b1;
    if (r_saturations != '0) saturation_seen[r_buffer] = 1'b1;
    if (c_saturation) saturation_seen[coef_write_buffer] = 1'b1;
    if (rsqrt_rsp_valid && rsp_exp_clip) saturation_seen[rsp_buffer] = 1'b1;
  end

  // the count is summed a cycle after the clip flags, which sit at the end of the write path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clipped_q <= '0;
      r_saturations_q <= '0;
      c_saturation_q <= 1'b0;
      rsp_clip_q <= 1'b0;
    end else begin
      clipped_q <= clipped;
      r_saturations_q <= r_saturations;
      c_saturation_q <= c_saturation;
      rsp_clip_q <= rsqrt_rsp_valid && rsp_exp_clip;
    end
  end

  always_comb begin
    int unsigned total;
    total = int'(r_saturations_q) + int'(c_saturation_q) + int'(rsp_clip_q);
    for (int bank = 0; bank < Layers; bank++) begin
      total += int'(clipped_q[bank][0]) + int'(clipped_q[bank][1]);
    end
    sat_total = IncW'(total);
  end

  // registered so the count leaves the unit from a flop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_inc <= '0;
    end else begin
      sat_inc <= sat_total;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saturated <= '0;
    end else begin
      for (int buffer = 0; buffer < 2; buffer++) begin
        if (start && start_buffer == 1'(buffer)) saturated[buffer] <= 1'b0;
        else if (saturation_seen[buffer]) saturated[buffer] <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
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
