module ilm_order_select_operand
  import ilm_pkg::*;
  import ilm_order_codes_pkg::*;
#(
    parameter  int unsigned Layers       = 8,
    parameter  int unsigned Engine       = 0,
    parameter  int unsigned Engines      = 1,
    parameter  int unsigned Slots        = 1,
    parameter  int unsigned Lanes        = 1,
    parameter  int unsigned XPerLane     = 2,
    parameter  bit          OperandStage = 1'b0,
    parameter  int unsigned BeatW        = 1,
    parameter  int unsigned CoefPartW    = 24,
    parameter  int unsigned ShiftW       = 6,
    parameter  int unsigned MulBW        = 25,
    localparam int unsigned RowW         = (Layers > 1) ? $clog2(Layers) : 1,
    localparam int unsigned SlotW        = (Slots > 1) ? $clog2(Slots) : 1,
    localparam int unsigned PartW        = OrderPsiW,
    localparam int unsigned EntryW       = 2 * PartW,
    localparam int unsigned MulAW        = PartW,
    localparam int unsigned IotaW        = QrW + 1,
    localparam int unsigned StoreW       = ((Layers > 1) ? Layers - 1 : 1) * EntryW,
    localparam int unsigned PsiWordW     = Layers * EntryW,
    localparam int unsigned XEntries     = XPerLane * Lanes
) (
    input logic clk,
    // only the operand stage has a reset
    // verilator lint_off UNUSEDSIGNAL
    input logic rst_n,
    // verilator lint_on UNUSEDSIGNAL

    input logic                                       issue_valid,
    input ilm_order_select_op_e                       issue_op,
    input logic                 [SlotW-1:0]           issue_slot,
    input logic                 [BeatW-1:0]           issue_beat,
    input logic                                       issue_last,
    input logic                 [ RowW-1:0]           pass_row,
    input logic                 [Lanes-1:0][RowW-1:0] pass_pick,
    input logic                 [Lanes-1:0]           pass_pick_valid,
    input logic                                       pass_first,
    input logic                                       pass_last_row,
    input logic                                       pass_last,

    input logic [ IotaW-1:0] iota      [Slots],
    input logic [  RowW-1:0] pivot     [Slots],
    input logic [  RowW-1:0] next_pivot[Slots],
    input logic [Layers-1:0] open_rows [Slots],
    input logic [ Slots-1:0] active,

    input logic                row_valid,
    input logic [    RowW-1:0] row_index,
    input logic [PsiWordW-1:0] row_data,

    input logic                             s2_valid,
    input ilm_order_select_op_e             s2_op,
    input logic                 [SlotW-1:0] s2_slot,
    input logic                 [BeatW-1:0] s2_beat,
    input logic signed          [PartW-1:0] update  [Lanes][2],

    input logic                                               s3_valid,
    input ilm_order_select_op_e                               s3_op,
    input logic                 [   SlotW-1:0]                s3_slot,
    input logic                 [   BeatW-1:0]                s3_beat,
    input logic                 [    RowW-1:0]                s3_row,
    input logic                                               s3_last_row,
    input logic                 [  StoreW-1:0]                row_acc,
    input logic                 [  Layers-1:0]                coef_written,
    input logic                 [XEntries-1:0][CoefPartW-1:0] coef_next_re,
    input logic                 [XEntries-1:0][CoefPartW-1:0] coef_next_im,
    input logic                 [XEntries-1:0][   ShiftW-1:0] coef_next_shift,

    output logic        [ Slots-1:0] ram_we,
    output logic        [  RowW-1:0] ram_waddr[Slots],
    output logic        [StoreW-1:0] ram_wdata[Slots],
    output logic signed [ PartW-1:0] diag     [Slots][Layers],

    output logic                                              s0_valid,
    output ilm_order_select_op_e                              s0_op,
    output logic                 [SlotW-1:0]                  s0_slot,
    output logic                 [BeatW-1:0]                  s0_beat,
    output logic                                              s0_last,
    output logic                 [ RowW-1:0]                  s0_row,
    output logic                                              s0_first,
    output logic                                              s0_last_row,
    output logic                                              s0_pass_last,
    output logic                 [Lanes-1:0][1:0][  RowW-1:0] s0_column,
    output logic                 [Lanes-1:0][1:0]             s0_column_valid,
    output logic                 [Lanes-1:0][3:0][ MulAW-1:0] s0_a,
    output logic                 [Lanes-1:0][3:0][ MulBW-1:0] s0_b,
    output logic                 [Lanes-1:0][1:0]             s0_negate,
    output logic                 [Lanes-1:0][1:0][ShiftW-1:0] s0_shift
);

  localparam int unsigned Halves = 2 * Lanes;


  typedef struct packed {
    logic signed [PartW-1:0] im;
    logic signed [PartW-1:0] re;
  } entry_t;

  typedef logic signed [PartW-1:0] part_t;
  typedef logic [RowW-1:0] row_t;

  function automatic entry_t psi_entry(logic [PsiWordW-1:0] word, int index);
    return word[index*EntryW+:EntryW];
  endfunction

  function automatic part_t psi_real(logic [PsiWordW-1:0] word, int index);
    return word[index*EntryW+:PartW];
  endfunction

  function automatic entry_t stored_entry(logic [StoreW-1:0] word, row_t index);
    entry_t entry;
    entry = '0;
    for (int column = 1; column < Layers; column++) begin
      if (index == row_t'(column)) begin
        entry = word[(column-1)*EntryW+:EntryW];
      end
    end
    return entry;
  endfunction


  // candidate state, one set per slot

  entry_t pivot_row[Slots][Layers];
  logic signed [CoefPartW-1:0] coef_re[Slots][Layers];
  logic signed [CoefPartW-1:0] coef_im[Slots][Layers];
  logic [ShiftW-1:0] coef_shift[Slots][Layers];

  entry_t issue_pivot_row[Layers];
  logic signed [CoefPartW-1:0] issue_coef_re[Layers];
  logic signed [CoefPartW-1:0] issue_coef_im[Layers];
  logic [ShiftW-1:0] issue_coef_shift[Layers];
  logic [IotaW-1:0] issue_iota;
  row_t issue_pivot;
  logic [Lanes-1:0][3:0][MulAW-1:0] lane_a;
  logic [Lanes-1:0][3:0][MulBW-1:0] lane_b;
  logic [Lanes-1:0][1:0] lane_negate;
  logic [Lanes-1:0][1:0][ShiftW-1:0] lane_shift;
  logic [Lanes-1:0][1:0][RowW-1:0] lane_column;
  logic [Lanes-1:0][1:0] lane_column_valid;
  logic [Lanes-1:0][1:0] issue_column_valid;

  // the issuing slot's rows, from which each lane then picks its entries
  always_comb begin
    issue_iota  = iota[0];
    issue_pivot = pivot[0];
    for (int slot = 1; slot < Slots; slot++) begin
      if (issue_slot == SlotW'(slot)) begin
        issue_iota  = iota[slot];
        issue_pivot = pivot[slot];
      end
    end
    for (int column = 0; column < Layers; column++) begin
      issue_pivot_row[column] = pivot_row[0][column];
      issue_coef_re[column] = coef_re[0][column];
      issue_coef_im[column] = coef_im[0][column];
      issue_coef_shift[column] = coef_shift[0][column];
      for (int slot = 1; slot < Slots; slot++) begin
        if (issue_slot == SlotW'(slot)) begin
          issue_pivot_row[column] = pivot_row[slot][column];
          issue_coef_re[column] = coef_re[slot][column];
          issue_coef_im[column] = coef_im[slot][column];
          issue_coef_shift[column] = coef_shift[slot][column];
        end
      end
    end
  end

  // Row i of a pass takes conj(W_pi) c_j, and W_pi is the stored entry conjugated for i < p. An
  // X or D beat takes W_pj, the stored entry conjugated for j < p.
  always_comb begin
    entry_t entry;
    entry_t second;
    logic conjugate;
    int column;
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_a[lane] = '0;
      lane_b[lane] = '0;
      lane_negate[lane] = '0;
      lane_shift[lane] = '0;
      for (int h = 0; h < 2; h++) begin
        if (issue_op == OP_U) begin
          column = int'(pass_pick[lane]);
        end else if (issue_op == OP_X && XPerLane == 1) begin
          column = int'(issue_beat) * XEntries + lane;
        end else begin
          column = int'(issue_beat) * Halves + 2 * lane + h;
        end
        lane_column[lane][h] = row_t'(column);
        lane_column_valid[lane][h] = column < Layers;
      end
      // a U beat takes the pass row's entry, other beats the entries of their columns
      entry = issue_pivot_row[(issue_op==OP_U)?pass_row : lane_column[lane][0]];
      second = issue_pivot_row[lane_column[lane][1]];
      conjugate = pass_row > issue_pivot;
      if (issue_op == OP_U) begin
        lane_a[lane][0] = entry.re;
        lane_a[lane][1] = entry.im;
        lane_a[lane][2] = entry.re;
        lane_a[lane][3] = entry.im;
        lane_b[lane][0] = MulBW'(issue_coef_re[lane_column[lane][0]]);
        lane_b[lane][1] = MulBW'(issue_coef_im[lane_column[lane][0]]);
        lane_b[lane][2] = MulBW'(issue_coef_im[lane_column[lane][0]]);
        lane_b[lane][3] = MulBW'(issue_coef_re[lane_column[lane][0]]);
        lane_negate[lane][0] = !conjugate;
        lane_negate[lane][1] = conjugate;
        lane_shift[lane][0] = issue_coef_shift[lane_column[lane][0]];
        lane_shift[lane][1] = issue_coef_shift[lane_column[lane][0]];
      end else if (issue_op == OP_X && XPerLane == 1) begin
        // x_j through the pair sums: W_pj.re * iota, then +-W_pj.im * iota
        lane_a[lane][0] = entry.re;
        lane_a[lane][3] = entry.im;
        lane_b[lane][0] = MulBW'(issue_iota);
        lane_b[lane][3] = MulBW'(issue_iota);
        lane_negate[lane][1] = lane_column[lane][0] < issue_pivot;
      end else begin
        lane_a[lane][0] = entry.re;
        lane_a[lane][1] = entry.im;
        lane_a[lane][2] = second.re;
        lane_a[lane][3] = second.im;
        for (int h = 0; h < 2; h++) begin
          lane_negate[lane][h] = lane_column[lane][h] < issue_pivot;
          if (issue_op == OP_X) begin
            lane_b[lane][2*h]   = MulBW'(issue_iota);
            lane_b[lane][2*h+1] = MulBW'(issue_iota);
          end else begin
            lane_b[lane][2*h]   = MulBW'(issue_coef_re[lane_column[lane][h]]);
            lane_b[lane][2*h+1] = MulBW'(issue_coef_im[lane_column[lane][h]]);
            lane_shift[lane][h] = issue_coef_shift[lane_column[lane][h]];
          end
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      issue_column_valid[lane] = (issue_op == OP_U) ? {2{pass_pick_valid[lane]}}
          : lane_column_valid[lane];
    end
  end

  if (OperandStage) begin : g_operand_stage
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        s0_valid <= 1'b0;
      end else begin
        s0_valid <= issue_valid;
      end
    end

    always_ff @(posedge clk) begin
      s0_op <= issue_op;
      s0_slot <= issue_slot;
      s0_beat <= issue_beat;
      s0_last <= issue_last;
      s0_row <= pass_row;
      s0_first <= pass_first;
      s0_last_row <= pass_last_row;
      s0_pass_last <= pass_last;
      s0_column <= lane_column;
      s0_column_valid <= issue_column_valid;
      s0_a <= lane_a;
      s0_b <= lane_b;
      s0_negate <= lane_negate;
      s0_shift <= lane_shift;
    end
  end else begin : g_operand_direct
    assign s0_valid = issue_valid;
    assign s0_op = issue_op;
    assign s0_slot = issue_slot;
    assign s0_beat = issue_beat;
    assign s0_last = issue_last;
    assign s0_row = pass_row;
    assign s0_first = pass_first;
    assign s0_last_row = pass_last_row;
    assign s0_pass_last = pass_last;
    assign s0_column = lane_column;
    assign s0_column_valid = issue_column_valid;
    assign s0_a = lane_a;
    assign s0_b = lane_b;
    assign s0_negate = lane_negate;
    assign s0_shift = lane_shift;
  end

  // RAM writes: Psi rows at load, then each row of a pass

  logic pass_write;
  row_t write_row;
  logic [StoreW-1:0] write_word;

  assign pass_write = s3_valid && s3_op == OP_U && s3_last_row;
  assign write_row  = pass_write ? s3_row : row_index;
  assign write_word = pass_write ? row_acc : row_data[PsiWordW-1-:StoreW];

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      ram_we[slot] = (row_valid && active[slot]) || (pass_write && s3_slot == SlotW'(slot));
      ram_waddr[slot] = write_row;
      ram_wdata[slot] = write_word;
    end
  end

  // coefficients

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < Slots; slot++) begin
      if (s3_slot == SlotW'(slot)) begin
        for (int entry = 0; entry < XEntries; entry++) begin
          for (int column = 0; column < Layers; column++) begin
            if (coef_written[column] && int'(s3_beat) * XEntries + entry == column) begin
              coef_re[slot][column] <= coef_next_re[entry];
              coef_im[slot][column] <= coef_next_im[entry];
              coef_shift[slot][column] <= coef_next_shift[entry];
            end
          end
        end
      end
    end
  end

  // diagonal: Psi at load, then the D beats of the open rows

  // a D beat puts column j on lane (j mod Halves) / 2, half j mod 2, so each entry has one source
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < Slots; slot++) begin
      for (int column = 0; column < Layers; column++) begin
        if (row_valid && active[slot] && row_index == row_t'(column)) begin
          diag[slot][column] <= psi_real(row_data, column);
        end
        if (s2_valid && s2_op == OP_D && s2_slot == SlotW'(slot)
            && 32'(s2_beat) == column / Halves && open_rows[slot][column]) begin
          diag[slot][column] <= update[(column%Halves)/2][column%2];
        end
      end
    end
  end

  // pivot row: column k and row k of Psi at load, then column p' and row p' of each row written
  // by the pass

  entry_t capture_entry;

  always_comb begin
    row_t capture_pivot;
    capture_pivot = next_pivot[0];
    for (int slot = 1; slot < Slots; slot++) begin
      if (s3_slot == SlotW'(slot)) begin
        capture_pivot = next_pivot[slot];
      end
    end
    capture_entry = stored_entry(row_acc, capture_pivot);
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < Slots; slot++) begin
      row_t   target;
      entry_t column_entry;
      logic   writes;
      writes = (row_valid && active[slot]) || (pass_write && s3_slot == SlotW'(slot));
      target = pass_write ? next_pivot[slot] : row_t'(slot * Engines + Engine);
      column_entry = pass_write ? capture_entry : psi_entry(row_data, slot * Engines + Engine);
      for (int column = 0; column < Layers; column++) begin
        if (writes && write_row == row_t'(column) && write_row < target) begin
          pivot_row[slot][column] <= column_entry;
        end
        if (writes && write_row == target && row_t'(column) > write_row) begin
          pivot_row[slot][column] <= stored_entry(write_word, row_t'(column));
        end
      end
    end
  end

endmodule
