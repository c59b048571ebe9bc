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

    input logic                           start,
    input logic [       RowW:0]           layers,
    input logic [      QrW-1:0]           sigma,
    input logic [MaxLayers-1:0][ QrW-1:0] inv_r_mant,
    input logic [MaxLayers-1:0][ExpW-1:0] inv_r_exp,
    input logic [   Layers-1:0]           row_complete,
    input logic [   Layers-1:0][ HrW-1:0] headroom,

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
    output logic                          zeta_we,
    output logic [  RowW-1:0]             zeta_row,
    output logic [ChunkW-1:0]             zeta_chunk,
    output logic [ Lanes-1:0][EntryW-1:0] zeta_data,
    output logic [Layers-1:0]             zeta_ready,

    output logic                      h_valid,
    output logic        [   RowW-1:0] h_row,
    output logic signed [OrderHW-1:0] h_value,

    output logic [2:0] sat_count
);

  localparam int unsigned LaneW = (Lanes > 1) ? $clog2(Lanes) : 1;
  localparam int unsigned ShiftW = 9;
  localparam int ZetaMaxShift = 49;
  localparam int unsigned KW = ZetaMaxShift + 1;
  localparam int unsigned ProdW = ((2 * QrW + 1 > KW) ? 2 * QrW + 1 : KW) + 1;

  typedef enum logic [1:0] {
    RW_IDLE,
    RW_WAIT,
    RW_SETUP,
    RW_ENTRY
  } row_state_e;

  typedef struct packed {
    logic [RowW-1:0]          row;
    logic [RowW-1:0]          col;
    logic                     last;
    logic signed [ShiftW-1:0] shift;
  } entry_t;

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

  row_state_e               state;
  logic        [  RowW-1:0] row;
  logic        [  RowW-1:0] col;
  logic        [   HrW-1:0] shift_n;
  logic signed [ShiftW-1:0] shift_zeta;
  logic        [      19:0] diag_value;
  logic        [    RowW:0] count;
  logic                     proceed;
  logic                     diag_entry;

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
      logic        [   QrW-1:0] mant;
      logic        [      19:0] diag;
      logic        [   HrW-1:0] room;
      logic signed [ShiftW-1:0] h;
      mant = inv_r_mant[row];
      diag = 20'((25'(mant) + 25'd16) >> 5);
      room = headroom_of($signed(TW'(diag)));
      if (headroom[row] < room) begin
        room = headroom[row];
      end
      h = ShiftW'($signed(inv_r_exp[row])) - ShiftW'(10) - ShiftW'(room);
      diag_value <= diag;
      shift_n    <= room;
      shift_zeta <= ShiftW'(1) - h;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_valid <= 1'b0;
    end else begin
      h_valid <= state == RW_SETUP;
    end
  end

  assign h_row   = row;
  assign h_value = OrderHW'(ShiftW'(1) - shift_zeta);

  // stage 1: tau = sat_24(rnd(t * 2^n, 8))

  logic             s1_valid;
  entry_t           s1;
  logic   [HrW-1:0] s1_n;
  logic             s1_diag;
  logic   [   19:0] s1_diag_value;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= proceed;
    end
  end

  always_ff @(posedge clk) begin
    if (proceed) begin
      s1.row        <= row;
      s1.col        <= col;
      s1.last       <= (RowW + 1)'(col) + 1'b1 == count;
      s1.shift      <= shift_zeta;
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

  // tau chunks are written when the chunk or the row ends

  logic             s2_valid;
  entry_t           s2;
  logic   [QrW-1:0] s2_tau_re;
  logic   [QrW-1:0] s2_tau_im;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      tau_we   <= 1'b0;
      tau_data <= '0;
    end else begin
      s2_valid <= s1_valid;
      tau_we   <= s1_valid && lane_end(s1.col, count);
      if (start || (tau_we && !s1_valid)) begin
        tau_data <= '0;
      end else if (s1_valid) begin
        if (tau_we) begin
          tau_data <= '0;
        end
        tau_data[lane_of(LaneW'(s1.col))] <= {tau_im, tau_re};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2        <= s1;
      s2_tau_re <= tau_re;
      s2_tau_im <= tau_im;
    end
  end

  assign tau_row   = s2.row;
  assign tau_chunk = chunk_of(s2.col);

  // stages 2 and 3: sigma * tau, with the rounding half of the zeta shift added

  logic signed [KW-1:0] half;
  logic signed [ProdW-1:0] prod_re;
  logic signed [ProdW-1:0] prod_im;

  always_comb begin
    half = '0;
    if (s2.shift >= ShiftW'(ZetaMaxShift)) begin
      half = KW'(1) <<< (ZetaMaxShift - 1);
    end else if (s2.shift > 0) begin
      half = KW'(1) <<< (s2.shift - 1);
    end
  end

  ilm_order_front_mult #(
      .AW    (QrW),
      .BW    (QrW + 1),
      .KW    (KW),
      .SliceW(QrW / 2)
  ) u_sigma_re (
      .clk(clk),
      .a  ($signed(s2_tau_re)),
      .b  ($signed({1'b0, sigma})),
      .k  (half),
      .p  (prod_re)
  );

  ilm_order_front_mult #(
      .AW    (QrW),
      .BW    (QrW + 1),
      .KW    (KW),
      .SliceW(QrW / 2)
  ) u_sigma_im (
      .clk(clk),
      .a  ($signed(s2_tau_im)),
      .b  ($signed({1'b0, sigma})),
      .k  (half),
      .p  (prod_im)
  );

  logic   s3_valid;
  logic   s4_valid;
  entry_t s3;
  entry_t s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    s3 <= s2;
    s4 <= s3;
  end

  // stage 4: zeta = sat_24(rnd(sigma * tau, 1 - h))

  logic [QrW-1:0] zeta_re;
  logic [QrW-1:0] zeta_im;
  logic           zeta_sat_re;
  logic           zeta_sat_im;

  function automatic logic signed [63:0] zeta_scale(logic signed [ProdW-1:0] value,
                                                    logic signed [ShiftW-1:0] shift);
    if (shift <= 0) begin
      return 64'(value) <<< (-shift);
    end
    if (shift >= ShiftW'(ZetaMaxShift)) begin
      return 64'(value) >>> ZetaMaxShift;
    end
    return 64'(value) >>> shift;
  endfunction

  always_comb begin
    zeta_re = sat_part(zeta_scale(prod_re, s4.shift), zeta_sat_re);
    zeta_im = sat_part(zeta_scale(prod_im, s4.shift), zeta_sat_im);
  end

  logic zeta_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zeta_we    <= 1'b0;
      zeta_data  <= '0;
      zeta_ready <= '0;
      zeta_last  <= 1'b0;
    end else begin
      zeta_we   <= s4_valid && lane_end(s4.col, count);
      zeta_last <= s4_valid && s4.last;
      if (start || (zeta_we && !s4_valid)) begin
        zeta_data <= '0;
      end else if (s4_valid) begin
        if (zeta_we) begin
          zeta_data <= '0;
        end
        zeta_data[lane_of(LaneW'(s4.col))] <= {zeta_im, zeta_re};
      end
      if (start) begin
        zeta_ready <= '0;
      end else if (zeta_last) begin
        zeta_ready[zeta_row] <= 1'b1;
      end
    end
  end

  logic [RowW-1:0] zeta_col;

  always_ff @(posedge clk) begin
    zeta_row <= s4.row;
    zeta_col <= s4.col;
  end

  assign zeta_chunk = chunk_of(zeta_col);

  assign sat_count = 3'(s1_valid && tau_sat_re) + 3'(s1_valid && tau_sat_im)
      + 3'(s4_valid && zeta_sat_re) + 3'(s4_valid && zeta_sat_im);

  // assertions

  ilm_order_front_row_read :
  assert property (@(posedge clk) disable iff (!rst_n) rd_grant |-> rd_valid);

  ilm_order_front_row_start :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == RW_IDLE);

endmodule
