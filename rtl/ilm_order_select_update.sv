module ilm_order_select_update
  import ilm_pkg::*;
  import ilm_order_codes_pkg::*;
#(
    parameter  int unsigned Layers = 8,
    parameter  int unsigned Slots  = 1,
    parameter  int unsigned Lanes  = 1,
    parameter  int unsigned BeatW  = 1,
    parameter  int unsigned ShiftW = 6,
    parameter  int unsigned SumW   = 58,
    localparam int unsigned RowW   = (Layers > 1) ? $clog2(Layers) : 1,
    localparam int unsigned SlotW  = (Slots > 1) ? $clog2(Slots) : 1,
    localparam int unsigned PartW  = OrderPsiW,
    localparam int unsigned EntryW = 2 * PartW,
    localparam int unsigned StoreW = ((Layers > 1) ? Layers - 1 : 1) * EntryW,
    localparam int unsigned SatW   = $clog2(2 * Lanes + 1)
) (
    input logic clk,

    input logic                                              s2_valid,
    input ilm_order_select_op_e                              s2_op,
    input logic                 [SlotW-1:0]                  s2_slot,
    input logic                 [BeatW-1:0]                  s2_beat,
    input logic                                              s2_first,
    input logic                 [Lanes-1:0][1:0][  RowW-1:0] s2_column,
    input logic                 [Lanes-1:0][1:0]             s2_column_valid,
    input logic                 [Lanes-1:0][1:0][ShiftW-1:0] s2_shift,
    input logic                 [Lanes-1:0][1:0][  SumW-1:0] lane_pair,

    input logic        [StoreW-1:0] ram_rdata[Slots],
    input logic signed [ PartW-1:0] diag     [Slots][Layers],
    input logic        [Layers-1:0] open_rows[Slots],

    output logic signed [ PartW-1:0] update   [Lanes][2],
    output logic        [StoreW-1:0] row_acc,
    output logic        [  SatW-1:0] sat_count
);

  localparam int unsigned Halves = 2 * Lanes;
  localparam int unsigned DiffW = SumW + 1;


  typedef logic signed [PartW-1:0] part_t;

  typedef struct packed {
    logic signed [PartW-1:0] im;
    logic signed [PartW-1:0] re;
  } entry_t;

  typedef logic [RowW-1:0] row_t;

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

  function automatic part_t sat_part(logic signed [DiffW-1:0] value, output logic clamped);
    clamped = !(&value[DiffW-1:PartW-1] || ~|value[DiffW-1:PartW-1]);
    if (clamped) begin
      return {value[DiffW-1], {(PartW - 1) {!value[DiffW-1]}}};
    end
    return PartW'(value);
  endfunction

  logic [StoreW-1:0] row_old;
  part_t diag_old[Lanes][2];
  logic [Lanes-1:0][1:0] update_clamped;
  logic [Lanes-1:0][1:0] update_counts;
  logic [StoreW-1:0] row_merged;



  // a D beat's old diagonal entries, by slot and beat as each half has its own columns
  always_comb begin
    row_old = ram_rdata[0];
    for (int slot = 1; slot < Slots; slot++) begin
      if (s2_slot == SlotW'(slot)) begin
        row_old = ram_rdata[slot];
      end
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int u = 0; u < 2; u++) begin
        diag_old[lane][u] = '0;
        for (int slot = 0; slot < Slots; slot++) begin
          for (int column = 2 * lane + u; column < Layers; column += Halves) begin
            if (s2_slot == SlotW'(slot) && 32'(s2_beat) == column / Halves) begin
              diag_old[lane][u] = diag[slot][column];
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int u = 0; u < 2; u++) begin
        entry_t entry;
        part_t old;
        logic signed [SumW-1:0] step;
        entry = stored_entry(row_old, s2_column[lane][0]);
        old   = diag_old[lane][u];
        if (s2_op == OP_U) begin
          old = (u == 0) ? entry.re : entry.im;
        end
        step = $signed(lane_pair[lane][u]) >>> s2_shift[lane][u];
        update[lane][u] = sat_part(DiffW'(old) - DiffW'(step), update_clamped[lane][u]);
        update_counts[lane][u] = s2_valid && update_clamped[lane][u] && s2_column_valid[lane][u]
            && (s2_op == OP_U || (s2_op == OP_D && open_rows[s2_slot][s2_column[lane][u]]));
      end
    end
  end

  always_comb begin
    row_merged = s2_first ? row_old : row_acc;
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int column = 1; column < Layers; column++) begin
        if (s2_column_valid[lane][0] && s2_column[lane][0] == row_t'(column)) begin
          row_merged[(column-1)*EntryW+:EntryW] = {update[lane][1], update[lane][0]};
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid && s2_op == OP_U) begin
      row_acc <= row_merged;
    end
  end

  always_comb begin
    sat_count = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      sat_count = sat_count + SatW'(update_counts[lane][0]) + SatW'(update_counts[lane][1]);
    end
  end

endmodule
