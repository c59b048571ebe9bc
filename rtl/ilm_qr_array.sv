module ilm_qr_array
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter int unsigned WriteW = 8,
    parameter int unsigned NormW = 53,
    parameter int unsigned DotW = 54,
    localparam int unsigned Ports = Cfg.ports,
    localparam int unsigned Layers = Cfg.layers,
    localparam int unsigned Banks = Cfg.qr_lane_macs,
    localparam int unsigned Rows = Ports + Layers,
    localparam int unsigned Slots = Rows / Banks,
    localparam int unsigned RowW = $clog2(Rows),
    localparam int unsigned SlotW = (Slots > 1) ? $clog2(Slots) : 1,
    localparam int unsigned ColumnW = (Layers > 1) ? $clog2(Layers) : 1,
    localparam int unsigned StepW = ColumnW,
    localparam int unsigned OperandW = QrW + 1,
    localparam int unsigned ShiftW = 6
) (
    input logic clk,
    input logic rst_n,

    input logic                       issue_valid,
    input logic                       issue_dot,
    input logic                       issue_update,
    input logic                       issue_buffer,
    input logic        [   SlotW-1:0] issue_slot,
    input logic        [ ColumnW-1:0] issue_pivot,
    input logic        [ ColumnW-1:0] issue_column,
    input logic        [   StepW-1:0] issue_step,
    input logic                       issue_first_column,
    input logic                       issue_last_of_step,
    input logic signed [OperandW-1:0] issue_coef_re,
    input logic signed [OperandW-1:0] issue_coef_im,
    input logic        [  ShiftW-1:0] issue_shift,
    input logic                       issue_zero,

    input logic [1:0][Rows-1:0][Layers-1:0][2*QrW-1:0] entries,

    output logic                          write_valid,
    output logic                          write_buffer,
    output logic [ColumnW-1:0]            write_column,
    output logic [   RowW-1:0]            write_row,
    output logic [ WriteW-1:0]            write_mask,
    output logic [ WriteW-1:0][2*QrW-1:0] write_data,

    output logic                      dot_valid,
    output logic                      dot_buffer,
    output logic        [  StepW-1:0] dot_step,
    output logic        [ColumnW-1:0] dot_column,
    output logic signed [   DotW-1:0] dot_re,
    output logic signed [   DotW-1:0] dot_im,

    output logic               choice_valid,
    output logic               choice_buffer,
    output logic [ColumnW-1:0] choice_pivot,
    output logic [  NormW-1:0] choice_norm,

    output logic [      1:0]      normalize_in_flight,
    output logic [Banks-1:0][1:0] clipped,
    output logic                  clip_buffer
);

  localparam int unsigned ProductW = 2 * QrW + 2;
  // dot products of 24-bit parts stay within 2^47, so the bank sum needs 2 QrW + log2(banks) bits
  localparam int unsigned TreeW = max2(ProductW + 3, 2 * QrW + $clog2(Banks));
  localparam int unsigned SumW = 2 * QrW + max2(3, $clog2(Banks));
  // a normalization pass may end in a slot that also holds rows of the noise block
  localparam bit PartialSlot = (Ports % Banks) != 0;

  typedef logic signed [QrW-1:0] part_t;
  typedef logic signed [ProductW-1:0] product_t;

  typedef struct packed {
    logic                       dot;
    logic                       update;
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

  function automatic part_t saturate(product_t value, output logic over);
    over = 1'b0;
    if (value > product_t'((1 << (QrW - 1)) - 1)) begin
      over = 1'b1;
      return part_t'((1 << (QrW - 1)) - 1);
    end
    if (value < -product_t'(1 << (QrW - 1))) begin
      over = 1'b1;
      return part_t'(-(1 << (QrW - 1)));
    end
    return part_t'(value);
  endfunction

  // operand read

  op_t issue;

  assign issue = '{
          dot: issue_dot,
          update: issue_update,
          buffer: issue_buffer,
          slot: issue_slot,
          pivot: issue_pivot,
          column: issue_column,
          step: issue_step,
          first_column: issue_first_column,
          last_of_step: issue_last_of_step,
          coef_re: issue_coef_re,
          coef_im: issue_coef_im,
          shift: issue_shift,
          zero: issue_zero
      };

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

  logic [Banks-1:0][ProductW-1:0] product_re;
  logic [Banks-1:0][ProductW-1:0] product_im;
  logic [Banks-1:0][2*QrW-1:0] base_3;
  logic [Banks-1:0] row_live;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic [2*QrW-1:0] x_entry;
    logic [2*QrW-1:0] y_entry;
    logic signed [OperandW-1:0] b_re;
    logic signed [OperandW-1:0] b_im;

    assign x_entry = entries[op_1.buffer][int'(op_1.slot)*Banks+bank][op_1.pivot];
    assign y_entry = entries[op_1.buffer][int'(op_1.slot)*Banks+bank][op_1.column];
    assign b_re = op_1.dot ? OperandW'($signed(y_entry[QrW-1:0])) : op_1.coef_re;
    assign b_im = op_1.dot ? OperandW'($signed(y_entry[2*QrW-1:QrW])) : op_1.coef_im;

    ilm_qr_cmul u_cmul (
        .clk   (clk),
        .a_re  (x_entry[QrW-1:0]),
        .a_im  (x_entry[2*QrW-1:QrW]),
        .conj_a(op_1.dot),
        .b_re  (b_re),
        .b_im  (b_im),
        .p_re  (product_re[bank]),
        .p_im  (product_im[bank])
    );

    // updated entries are read two cycles late, when no write to them is pending
    always_ff @(posedge clk) begin
      base_3[bank] <= entries[op_2.buffer][int'(op_2.slot)*Banks+bank][op_2.column];
    end

    // normalization leaves the noise rows alone, as only the port rows of Q are sent
    if (PartialSlot) begin : g_live
      assign row_live[bank] = op_3.dot || op_3.update || (int'(op_3.slot) * Banks + bank < Ports);
    end else begin : g_all
      assign row_live[bank] = 1'b1;
    end
  end

  // write back updates and normalized pivots

  logic [Banks-1:0][2*QrW-1:0] result;

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      for (int part = 0; part < 2; part++) begin
        product_t value;
        product_t shifted;
        logic round_bit;
        value = (part == 0) ? product_t'($signed(product_re[bank])) :
            product_t'($signed(product_im[bank]));
        shifted = value >>> op_3.shift;
        round_bit = (op_3.shift != '0) && value[op_3.shift-1'b1];

        // base - (shifted + round_bit) as one adder, the rounding bit folded into its carry
        if (op_3.update) begin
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
        if (!op_3_valid || op_3.dot || !row_live[bank]) clipped[bank][part] = 1'b0;
      end
    end
  end

  assign write_valid = op_3_valid && !op_3.dot;
  assign write_buffer = op_3.buffer;
  assign write_column = op_3.column;
  assign write_row = RowW'(int'(op_3.slot) * Banks);
  assign clip_buffer = op_3.buffer;

  always_comb begin
    write_mask = '0;
    write_data = '0;
    for (int bank = 0; bank < Banks; bank++) begin
      write_mask[bank] = row_live[bank];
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dot_1_valid <= 1'b0;
      dot_valid   <= 1'b0;
    end else begin
      dot_1_valid <= op_3_valid && op_3.dot;
      dot_valid   <= dot_1_valid && dot_1_last;
    end
  end

  always_ff @(posedge clk) begin
    logic signed [TreeW-1:0] sum_re;
    logic signed [TreeW-1:0] sum_im;
    sum_re = '0;
    sum_im = '0;
    for (int bank = 0; bank < Banks; bank++) begin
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

  // fresh column norms of updated entries

  logic [Banks-1:0][2*QrW-1:0] written;
  logic [4:0] sq_valid;
  logic [3:0] sq_first_slot;
  logic [4:0] sq_last_slot;
  logic [4:0] sq_first_column;
  logic [4:0] sq_last_of_step;
  logic [4:0] sq_buffer;
  logic [4:0][ColumnW-1:0] sq_column;
  logic [Banks-1:0][2*QrW-1:0] bank_norm;

  always_ff @(posedge clk) begin
    written <= result;
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_square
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
      sq_valid <= {sq_valid[3:0], op_3_valid && op_3.update};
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
    for (int bank = 0; bank < Banks; bank++) total += SumW'(bank_norm[bank]);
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

  assign choice_valid  = column_done && sq_last_of_step[4];
  assign choice_buffer = sq_buffer[4];
  assign choice_pivot  = column_better ? sq_column[4] : best_column;
  assign choice_norm   = column_better ? column_norm : best_norm;

  // normalizations still in the pipeline hold their job open

  always_comb begin
    normalize_in_flight = '0;
    if (op_1_valid && !op_1.dot && !op_1.update) normalize_in_flight[op_1.buffer] = 1'b1;
    if (op_2_valid && !op_2.dot && !op_2.update) normalize_in_flight[op_2.buffer] = 1'b1;
    if (op_3_valid && !op_3.dot && !op_3.update) normalize_in_flight[op_3.buffer] = 1'b1;
  end

`ifndef SYNTHESIS
  ilm_qr_array_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> !(issue_dot && issue_update));
  ilm_qr_array_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> int'(issue_slot) < Slots);
`endif

endmodule
