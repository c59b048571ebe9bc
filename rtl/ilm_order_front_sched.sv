module ilm_order_front_sched #(
    parameter  int unsigned Layers = 8,
    parameter  int unsigned Lanes  = 8,
    localparam int unsigned Chunks = (Layers + Lanes - 1) / Lanes,
    localparam int unsigned RowW   = $clog2(Layers),
    localparam int unsigned ChunkW = (Chunks > 1) ? $clog2(Chunks) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic          start,
    input logic [RowW:0] layers,
    input logic          enable,

    // an entry of t leaves the pipeline this cycle
    input logic            fin_valid,
    input logic [RowW-1:0] fin_row,
    input logic [RowW-1:0] fin_pos,

    output logic              issue_valid,
    output logic [  RowW-1:0] issue_row,
    output logic [  RowW-1:0] issue_col,
    output logic [ChunkW-1:0] issue_chunk,
    output logic              issue_first,
    output logic              issue_fin,
    output logic [  RowW-1:0] issue_pos,
    output logic              issue_bypass,

    output logic              done,
    output logic [Layers-1:0] row_complete
);

  localparam int unsigned LaneShift = $clog2(Lanes);
  localparam bit Atomic = Lanes == 1;

  // per row: the chunk of positions being accumulated, the step m within it, and the last
  // position whose t entry is final
  logic [ChunkW-1:0] chunk      [Layers];
  logic [  RowW-1:0] col        [Layers];
  logic [  RowW-1:0] final_pos  [Layers];
  logic [Layers-1:0] active;
  logic [Layers-1:0] ready;
  logic [Layers-1:0] row_fin;
  logic [    RowW:0] row_last   [Layers];
  logic [    RowW:0] count;
  logic              locked;
  logic [  RowW-1:0] locked_row;
  logic              fin_before;

  function automatic logic final_at(logic [RowW-1:0] row, logic [RowW-1:0] last,
                                    logic [RowW:0] pos);
    return pos <= (RowW + 1)'(last) || (fin_valid && fin_row == row && (RowW + 1)'(fin_pos) == pos);
  endfunction

  // a step finishes an entry of t when the position after it lies in its chunk; the last step of
  // a chunk is the one before its last position
  always_comb begin
    for (int row = 0; row < Layers; row++) begin
      logic [RowW:0] next;
      logic [RowW:0] chunk_end;
      next = (RowW + 1)'(col[row]) + 1'b1;
      chunk_end = ((RowW + 1)'(chunk[row]) << LaneShift) + (RowW + 1)'(Lanes - 1);
      row_fin[row] = (next >> LaneShift) == (RowW + 1)'(chunk[row]) && next < count;
      row_last[row] = ((chunk_end < count - 1'b1) ? chunk_end : count - 1'b1) - 1'b1;
    end
  end

  // With one lane a chunk starts only once all its entries of t are final and then issues
  // without a break, so that its sum stays in the lane register. The scale then has a single
  // multiplier that takes two cycles for an entry, so steps that finish one are never issued
  // back to back.
  always_comb begin
    for (int row = 0; row < Layers; row++) begin
      logic scalars;
      if (Atomic) begin
        scalars = locked ? locked_row == RowW'(row) :
            col[row] == RowW'(row) && final_at(RowW'(row), final_pos[row], row_last[row]);
      end else begin
        scalars = final_at(RowW'(row), final_pos[row], (RowW + 1)'(col[row]));
      end
      ready[row] = active[row] && scalars && !(Atomic && row_fin[row] && fin_before);
    end
  end

  always_comb begin
    issue_valid = 1'b0;
    issue_row   = '0;
    for (int row = Layers - 1; row >= 0; row--) begin
      if (ready[row]) begin
        issue_valid = 1'b1;
        issue_row   = RowW'(row);
      end
    end
  end

  logic [RowW:0] last_step;

  assign issue_col    = col[issue_row];
  assign issue_chunk  = chunk[issue_row];
  assign issue_first  = issue_col == issue_row;
  assign issue_pos    = issue_col + 1'b1;
  assign issue_fin    = row_fin[issue_row];
  assign issue_bypass = fin_valid && fin_row == issue_row && fin_pos == issue_col;
  assign last_step    = row_last[issue_row];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active     <= '0;
      count      <= '0;
      locked     <= 1'b0;
      locked_row <= '0;
      fin_before <= 1'b0;
      for (int row = 0; row < Layers; row++) begin
        chunk[row]     <= '0;
        col[row]       <= '0;
        final_pos[row] <= '0;
      end
    end else if (start) begin
      count      <= layers;
      locked     <= 1'b0;
      fin_before <= 1'b0;
      for (int row = 0; row < Layers; row++) begin
        active[row]    <= (RowW + 1)'(row + 1) < layers;
        chunk[row]     <= ChunkW'((row + 1) >> LaneShift);
        col[row]       <= RowW'(row);
        final_pos[row] <= RowW'(row);
      end
    end else begin
      fin_before <= enable && issue_valid && issue_fin;
      if (enable && issue_valid) begin
        locked     <= Atomic && (RowW + 1)'(issue_col) != last_step;
        locked_row <= issue_row;
        if ((RowW + 1)'(issue_col) == last_step) begin
          if (((count - 1'b1) >> LaneShift) == (RowW + 1)'(issue_chunk)) begin
            active[issue_row] <= 1'b0;
          end else begin
            chunk[issue_row] <= issue_chunk + 1'b1;
            col[issue_row]   <= issue_row;
          end
        end else begin
          col[issue_row] <= issue_col + 1'b1;
        end
      end
      if (fin_valid) begin
        final_pos[fin_row] <= fin_pos;
      end
    end
  end

  assign done = active == '0;

  always_comb begin
    for (int row = 0; row < Layers; row++) begin
      row_complete[row] = (RowW + 1)'(final_pos[row]) + 1'b1 >= count;
    end
  end

`ifndef SYNTHESIS
  // assertions

  ilm_order_front_sched_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable && locked |-> issue_valid && issue_row == locked_row);

  ilm_order_front_sched_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      fin_valid |-> (RowW + 1)'(fin_pos) == (RowW + 1)'(final_pos[fin_row]) + 1'b1);
`endif

endmodule
