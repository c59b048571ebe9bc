module ilm_order_select_walk #(
    parameter  int unsigned Layers = 8,
    parameter  int unsigned Slots  = 1,
    parameter  int unsigned Lanes  = 1,
    localparam int unsigned RowW   = (Layers > 1) ? $clog2(Layers) : 1,
    localparam int unsigned SlotW  = (Slots > 1) ? $clog2(Slots) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic [Slots-1:0]             pending,
    input logic [Slots-1:0][Layers-1:0] open_rows,
    input logic                         issue,

    output logic [Slots-1:0]           start,
    output logic                       busy,
    output logic [SlotW-1:0]           slot,
    output logic [ RowW-1:0]           row,
    output logic [Lanes-1:0][RowW-1:0] pick,
    output logic [Lanes-1:0]           pick_valid,
    output logic                       first,
    output logic                       last_row,
    output logic                       last
);

  typedef logic [RowW-1:0] row_t;
  typedef logic [Layers-1:0] mask_t;

  function automatic row_t highest(mask_t mask);
    row_t index;
    index = '0;
    for (int position = 0; position < Layers; position++) begin
      if (mask[position]) begin
        index = row_t'(position);
      end
    end
    return index;
  endfunction

  function automatic row_t lowest(mask_t mask);
    row_t index;
    index = '0;
    for (int position = Layers - 1; position >= 0; position--) begin
      if (mask[position]) begin
        index = row_t'(position);
      end
    end
    return index;
  endfunction

  function automatic mask_t above(row_t index);
    mask_t mask;
    for (int position = 0; position < Layers; position++) begin
      mask[position] = position > int'(index);
    end
    return mask;
  endfunction

  // one pass at a time, the lowest pending slot first

  logic [SlotW-1:0] start_slot;

  always_comb begin
    start = '0;
    start_slot = '0;
    for (int candidate = Slots - 1; candidate >= 0; candidate--) begin
      if (pending[candidate]) begin
        start_slot = SlotW'(candidate);
      end
    end
    if (!busy && pending != '0) begin
      start[start_slot] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      slot <= '0;
    end else if (start != '0) begin
      busy <= 1'b1;
      slot <= start_slot;
    end else if (issue && last) begin
      busy <= 1'b0;
    end
  end

  // The rows go from the top down, each with its open entries further right, and lane l of a beat
  // takes the l-th lowest entry left in the row. The next beat is chosen a cycle ahead.
  mask_t rows;
  mask_t rest;
  mask_t next_rows;
  row_t next_row;
  logic next_first;
  logic [Lanes-1:0][RowW-1:0] next_pick;
  logic [Lanes-1:0] next_pick_valid;
  mask_t next_rest;

  always_comb begin
    mask_t remaining;
    mask_t open;
    remaining = rows;
    open = rest;
    next_first = 1'b0;
    next_row = row;
    if (start != '0) begin
      remaining = open_rows[start_slot];
      remaining[highest(remaining)] = 1'b0;
    end
    if (start != '0 || last_row) begin
      next_row = highest(remaining);
      remaining[next_row] = 1'b0;
      open = open_rows[(start!='0)?start_slot : slot] & above(next_row);
      next_first = 1'b1;
    end
    next_rows = remaining;
    for (int lane = 0; lane < Lanes; lane++) begin
      next_pick[lane] = lowest(open);
      next_pick_valid[lane] = open != '0;
      open[next_pick[lane]] = 1'b0;
    end
    next_rest = open;
  end

  always_ff @(posedge clk) begin
    if (start != '0 || issue) begin
      row <= next_row;
      rows <= next_rows;
      rest <= next_rest;
      pick <= next_pick;
      pick_valid <= next_pick_valid;
      first <= next_first;
      last_row <= next_rest == '0;
      last <= next_rest == '0 && next_rows == '0;
    end
  end

endmodule
