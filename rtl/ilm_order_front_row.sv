module ilm_order_front_row
  import ilm_pkg::*;
#(
    parameter  int unsigned Layers = 8,
    parameter  int unsigned Lanes  = 8,
    localparam int unsigned EntryW = 2 * QrW,
    localparam int unsigned TW     = 32,
    localparam int unsigned Chunks = (Layers + Lanes - 1) / Lanes,
    localparam int unsigned RowW   = $clog2(Layers),
    localparam int unsigned ChunkW = (Chunks > 1) ? $clog2(Chunks) : 1,
    localparam int unsigned HrW    = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                        start,
    input logic [    RowW:0]           layers,
    input logic [Layers-1:0][ QrW-1:0] inv_r_mant,
    input logic [Layers-1:0][ExpW-1:0] inv_r_exp,
    input logic [Layers-1:0]           row_complete,
    input logic [Layers-1:0][ HrW-1:0] headroom,

    // t entry reads, granted when the inverse leaves the bank free
    output logic            rd_valid,
    output logic [RowW-1:0] rd_bank,
    output logic [RowW-1:0] rd_addr,
    input  logic            rd_grant,
    input  logic [2*TW-1:0] rd_data,

    output logic                          tau_we,
    output logic [  RowW-1:0]             tau_row,
    output logic [ChunkW-1:0]             tau_chunk,
    output logic [ Lanes-1:0][EntryW-1:0] tau_data,
    output logic [Layers-1:0]             tau_ready,

    output logic                      h_valid,
    output logic        [   RowW-1:0] h_row,
    output logic signed [OrderHW-1:0] h_value,

    output logic [1:0] sat_count
);

  localparam int unsigned LaneW = (Lanes > 1) ? $clog2(Lanes) : 1;
  localparam int unsigned HW = 9;

  typedef enum logic [1:0] {
    RW_IDLE,
    RW_WAIT,
    RW_SETUP,
    RW_ENTRY
  } row_state_e;


  function automatic logic [HrW-1:0] headroom_of(logic signed [TW-1:0] value);
    logic [HrW-1:0] room;
    logic signed [TW-1:0] top;
    room = '0;
    for (int n = 1; n <= 12; n++) begin
      top = value >>> (TW - 1 - n);
      if (top == '0 || top == '1) begin
        room = HrW'(n);
      end
    end
    return room;
  endfunction

  function automatic logic [QrW-1:0] sat_part(logic signed [63:0] value, output logic clipped);
    logic signed [63:0] high;
    logic signed [63:0] low;
    high = 64'((1 << (QrW - 1)) - 1);
    low = -64'(1 << (QrW - 1));
    clipped = value > high || value < low;
    if (value > high) begin
      return QrW'(high);
    end
    if (value < low) begin
      return QrW'(low);
    end
    return QrW'(value);
  endfunction

  // callers pass the low bits of a column; with one lane every column is lane 0
  function automatic logic [LaneW-1:0] lane_of(logic [LaneW-1:0] low);
    return low & LaneW'(Lanes - 1);
  endfunction

  function automatic logic lane_end(logic [RowW-1:0] col, logic [RowW:0] count);
    return Lanes == 1 || lane_of(LaneW'(col)) == LaneW'(Lanes - 1) ||
        (RowW + 1)'(col) + 1'b1 == count;
  endfunction

  function automatic logic [ChunkW-1:0] chunk_of(logic [RowW-1:0] col);
    return ChunkW'({1'b0, col} >> $clog2(Lanes));
  endfunction

  // row sequence: last row first, as rows of the inverse finish in that order

  row_state_e            state;
  logic       [RowW-1:0] row;
  logic       [RowW-1:0] col;
  logic       [ HrW-1:0] shift_n;
  logic       [    19:0] diag_value;
  logic       [  RowW:0] count;
  logic                  proceed;
  logic                  diag_entry;

  assign diag_entry = col == row;
  assign rd_valid = state == RW_ENTRY && !diag_entry;
  assign rd_bank = col;
  assign rd_addr = row;
  assign proceed = state == RW_ENTRY && (diag_entry || rd_grant);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= RW_IDLE;
      row   <= '0;
      col   <= '0;
      count <= '0;
    end else begin
      case (state)
        RW_IDLE: begin
          if (start) begin
            count <= layers;
            row   <= RowW'(layers - 1'b1);
            state <= RW_WAIT;
          end
        end
        RW_WAIT: begin
          if (row_complete[row]) begin
            state <= RW_SETUP;
          end
        end
        RW_SETUP: begin
          col   <= row;
          state <= RW_ENTRY;
        end
        default: begin
          if (proceed) begin
            if ((RowW + 1)'(col) + 1'b1 == count) begin
              if (row == '0) begin
                state <= RW_IDLE;
              end else begin
                row   <= row - 1'b1;
                state <= RW_WAIT;
              end
            end else begin
              col <= col + 1'b1;
            end
          end
        end
      endcase
    end
  end

  // scale of the row: n from the headroom of every entry and the diagonal, h = f - 10 - n

  always_ff @(posedge clk) begin
    if (state == RW_SETUP) begin
      logic        [QrW-1:0] mant;
      logic        [   19:0] diag;
      logic        [HrW-1:0] room;
      logic signed [ HW-1:0] h;
      mant = inv_r_mant[row];
      diag = 20'((25'(mant) + 25'd16) >> 5);
      room = headroom_of($signed(TW'(diag)));
      if (headroom[row] < room) begin
        room = headroom[row];
      end
      h = HW'($signed(inv_r_exp[row])) - HW'(10) - HW'(room);
      diag_value <= diag;
      shift_n    <= room;
      h_value    <= OrderHW'(h);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_valid <= 1'b0;
    end else begin
      h_valid <= state == RW_SETUP;
    end
  end

  assign h_row = row;

  // stage 1: tau = sat_24(rnd(t * 2^n, 8))

  logic            s1_valid;
  logic [RowW-1:0] s1_row;
  logic [RowW-1:0] s1_col;
  logic [ HrW-1:0] s1_n;
  logic            s1_diag;
  logic [    19:0] s1_diag_value;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= proceed;
    end
  end

  always_ff @(posedge clk) begin
    if (proceed) begin
      s1_row        <= row;
      s1_col        <= col;
      s1_n          <= shift_n;
      s1_diag       <= diag_entry;
      s1_diag_value <= diag_value;
    end
  end

  logic [2*TW-1:0] s1_t;
  logic [ QrW-1:0] tau_re;
  logic [ QrW-1:0] tau_im;
  logic            tau_sat_re;
  logic            tau_sat_im;

  assign s1_t = s1_diag ? {TW'(0), TW'(s1_diag_value)} : rd_data;

  function automatic logic [QrW-1:0] normalize(logic signed [TW-1:0] value, logic [HrW-1:0] n,
                                               output logic clipped);
    logic signed [63:0] shifted;
    shifted = 64'(value) <<< n;
    return sat_part((shifted + 64'sd128) >>> 8, clipped);
  endfunction

  always_comb begin
    tau_re = normalize($signed(s1_t[TW-1:0]), s1_n, tau_sat_re);
    tau_im = normalize($signed(s1_t[2*TW-1:TW]), s1_n, tau_sat_im);
  end

  // tau chunks are written when the chunk or the row ends, and a row is ready with its last

  logic tau_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tau_we    <= 1'b0;
      tau_last  <= 1'b0;
      tau_data  <= '0;
      tau_ready <= '0;
    end else begin
      tau_we   <= s1_valid && lane_end(s1_col, count);
      tau_last <= s1_valid && (RowW + 1)'(s1_col) + 1'b1 == count;
      if (start || (tau_we && !s1_valid)) begin
        tau_data <= '0;
      end else if (s1_valid) begin
        if (tau_we) begin
          tau_data <= '0;
        end
        tau_data[lane_of(LaneW'(s1_col))] <= {tau_im, tau_re};
      end
      if (start) begin
        tau_ready <= '0;
      end else if (tau_last) begin
        tau_ready[tau_row] <= 1'b1;
      end
    end
  end

  logic [RowW-1:0] tau_col;

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      tau_row <= s1_row;
      tau_col <= s1_col;
    end
  end

  assign tau_chunk = chunk_of(tau_col);
  assign sat_count = {s1_valid && tau_sat_im, s1_valid && tau_sat_re};

`ifndef SYNTHESIS
  // assertions

  ilm_order_front_row_read :
  assert property (@(posedge clk) disable iff (!rst_n) rd_grant |-> rd_valid);

  ilm_order_front_row_start :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == RW_IDLE);
`endif

endmodule
