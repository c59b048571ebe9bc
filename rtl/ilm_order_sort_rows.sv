module ilm_order_sort_rows
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    localparam int unsigned Layers = Cfg.layers,
    localparam int unsigned Lanes = Cfg.order_sort_lanes,
    localparam int unsigned Beats = (Layers + Lanes - 1) / Lanes,
    localparam int unsigned BeatW = $clog2(Beats + 1),
    localparam bit Split = Lanes == 1,
    localparam int unsigned LaneBeats = Split ? 2 * Beats : Beats,
    localparam int unsigned LaneBeatW = $clog2(LaneBeats + 1),
    localparam int unsigned RowW = (Layers > 1) ? $clog2(Layers) : 1,
    localparam int unsigned NormW = 2 * QrW - 1 + $clog2(2 * Layers),
    localparam int unsigned QWordW = order_q_word_w(Cfg),
    localparam int unsigned XiWordW = order_xi_word_w(Cfg)
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic              load_valid,
    input logic [  RowW-1:0] load_row,
    input logic [ BeatW-1:0] load_beat,
    input logic              load_first_beat,
    input logic              load_last_beat,
    input logic              load_first_row,
    input logic              load_last_row,
    input logic [QWordW-1:0] load_rdata,

    input  logic               pivot_read,
    input  logic               pivot_take,
    input  logic               xi_read,
    input  logic               xi_take,
    input  logic [   RowW-1:0] pivot_row,
    output logic [ QWordW-1:0] omega_rdata,
    output logic [XiWordW-1:0] xi_rdata,

    input logic                 dot_valid,
    input logic [     RowW-1:0] dot_row,
    input logic [LaneBeatW-1:0] dot_beat,
    input logic                 dot_last_beat,

    input logic                   coef_valid,
    input logic        [RowW-1:0] coef_row,
    input logic        [ QrW-1:0] iota,
    input logic signed [ExpW-1:0] iota_exp,
    input logic                   skip,

    input logic                 update_valid,
    input logic [     RowW-1:0] update_row,
    input logic [LaneBeatW-1:0] update_beat,
    input logic                 update_last_beat,
    input logic                 update_first_row,
    input logic                 update_last_row,

    input logic                           xi_valid,
    input logic [     RowW-1:0]           xi_row,
    input logic [LaneBeatW-1:0]           xi_beat,
    input logic                           xi_last_beat,
    input logic [     RowW-1:0]           xi_stage,
    input logic [   Layers-1:0][RowW-1:0] pivots,

    output logic             norm_valid,
    output logic [ RowW-1:0] norm_row,
    output logic             norm_first_row,
    output logic             norm_last_row,
    output logic [NormW-1:0] norm,

    output logic [2*Lanes-1:0] update_clip,
    output logic [2*Lanes-1:0] xi_clip,
    output logic               coef_clip
);

  localparam int unsigned DotW = NormW + 1;
  localparam bit CoefSerial = Lanes == 1;
  localparam int unsigned LaneAW = OrderXiW;
  localparam int unsigned LanePW = LaneAW + QrW + 1;
  localparam int unsigned ShiftMax = LanePW - 1;
  localparam int unsigned ShiftW = $clog2(ShiftMax + 1);
  localparam logic signed [OrderXiW-1:0] XiOne = OrderXiW'(1) << 16;

  typedef struct packed {
    logic signed [QrW-1:0] im;
    logic signed [QrW-1:0] re;
  } entry_t;

  typedef struct packed {
    logic signed [OrderXiW-1:0] im;
    logic signed [OrderXiW-1:0] re;
  } xi_entry_t;

  typedef entry_t [Layers-1:0] row_t;
  typedef xi_entry_t [Layers-1:0] xi_row_t;

  typedef enum logic [1:0] {
    OP_DOT,
    OP_UPDATE,
    OP_XI
  } op_e;

  typedef struct packed {
    logic              valid;
    op_e               op;
    logic [RowW-1:0]   row;
    logic [BeatW-1:0]  beat;
    logic              first_beat;
    logic              last_beat;
    logic              first_row;
    logic              last_row;
    logic [ShiftW-1:0] shift;
    logic [RowW-1:0]   stage;
  } lane_tag_t;

  typedef struct packed {
    logic            first_row;
    logic            last_row;
    logic [RowW-1:0] row;
  } norm_tag_t;

  // a split lane takes two walk beats an entry, and its result is complete after the second
  function automatic logic [BeatW-1:0] entry_of(logic [LaneBeatW-1:0] beat);
    return Split ? BeatW'(beat >> 1) : BeatW'(beat);
  endfunction

  function automatic logic second_half(logic beat_low);
    return Split && beat_low;
  endfunction

  function automatic logic beat_done(logic beat_low);
    return !Split || beat_low;
  endfunction

  // working rows: omega by sorted row, xi by sorted row with entry b for sorted row b. Each
  // entry has a RAM of its own, read together as one row, so that an update writes its entries
  // as they are formed and never holds a whole row.

  logic    [Layers-1:0] omega_we;
  logic    [  RowW-1:0] omega_waddr;
  row_t                 omega_wdata;
  logic                 omega_re;
  logic    [  RowW-1:0] omega_raddr;
  row_t                 omega_row;
  logic    [Layers-1:0] xi_we;
  logic    [  RowW-1:0] xi_waddr;
  xi_row_t              xi_wdata;
  logic                 xi_re;
  logic    [  RowW-1:0] xi_raddr;
  xi_row_t              xi_row_data;

  for (genvar column = 0; column < Layers; column++) begin : g_ram
    ilm_ram_1r1w #(
        .Words(Layers),
        .Width($bits(entry_t))
    ) u_omega_ram (
        .clk  (clk),
        .we   (omega_we[column]),
        .waddr(omega_waddr),
        .wdata(omega_wdata[column]),
        .re   (omega_re),
        .raddr(omega_raddr),
        .rdata(omega_row[column])
    );

    ilm_ram_1r1w #(
        .Words(Layers),
        .Width($bits(xi_entry_t))
    ) u_xi_ram (
        .clk  (clk),
        .we   (xi_we[column]),
        .waddr(xi_waddr),
        .wdata(xi_wdata[column]),
        .re   (xi_re),
        .raddr(xi_raddr),
        .rdata(xi_row_data[column])
    );
  end

  assign omega_rdata = omega_row;
  assign xi_rdata = xi_row_data;

  // pivot rows as taken

  row_t    pivot_omega;
  xi_row_t pivot_xi;

  always_ff @(posedge clk) begin
    if (pivot_take) begin
      pivot_omega <= omega_row;
    end
    if (xi_take) begin
      pivot_xi <= xi_row_data;
    end
  end

  // per-row dot products and projection coefficients

  logic signed [     DotW-1:0] coef_dot_re;
  logic signed [     DotW-1:0] coef_dot_im;
  logic signed [      QrW-1:0] coef_re     [Layers];
  logic signed [      QrW-1:0] coef_im     [Layers];
  logic        [   ShiftW-1:0] coef_shift  [Layers];

  // lanes: a dot product takes the row on the cycle after its read, updates come from the walks

  logic                        dot_read_1;
  logic        [     RowW-1:0] dot_row_1;
  logic        [LaneBeatW-1:0] dot_beat_1;
  logic                        dot_last_1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dot_read_1 <= 1'b0;
    end else begin
      dot_read_1 <= dot_valid;
    end
  end

  always_ff @(posedge clk) begin
    dot_row_1  <= dot_row;
    dot_beat_1 <= dot_beat;
    dot_last_1 <= dot_last_beat;
  end

  logic signed [LaneAW-1:0] lane_a_re  [Lanes];
  logic signed [LaneAW-1:0] lane_a_im  [Lanes];
  logic signed [   QrW-1:0] lane_b_re  [Lanes];
  logic signed [   QrW-1:0] lane_b_im  [Lanes];
  logic                     lane_conj;
  logic                     lane_half;
  logic        [ShiftW-1:0] lane_shift;
  logic        [  RowW-1:0] coef_pick;
  logic signed [LanePW-1:0] lane_re    [Lanes];
  logic signed [LanePW-1:0] lane_im    [Lanes];
  lane_tag_t                lane_tag;
  lane_tag_t                lane_tag_1;
  lane_tag_t                lane_tag_2;

  // updates and xi updates read the coefficients of their row through one port
  assign coef_pick = update_valid ? update_row : xi_row;

  always_comb begin
    int index;
    lane_tag = '0;
    lane_conj = 1'b0;
    lane_half = 1'b0;
    lane_shift = '0;
    index = 0;
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_a_re[lane] = '0;
      lane_a_im[lane] = '0;
      lane_b_re[lane] = '0;
      lane_b_im[lane] = '0;
    end
    if (dot_read_1) begin
      lane_tag.valid = beat_done(dot_beat_1[0]);
      lane_tag.op = OP_DOT;
      lane_tag.row = dot_row_1;
      lane_tag.beat = entry_of(dot_beat_1);
      lane_tag.first_beat = entry_of(dot_beat_1) == '0;
      lane_tag.last_beat = dot_last_1;
      lane_conj = 1'b1;
      lane_half = second_half(dot_beat_1[0]);
      for (int lane = 0; lane < Lanes; lane++) begin
        index = int'(entry_of(dot_beat_1)) * Lanes + lane;
        if (index < Layers) begin
          lane_a_re[lane] = LaneAW'(omega_row[index].re);
          lane_a_im[lane] = LaneAW'(omega_row[index].im);
          lane_b_re[lane] = pivot_omega[index].re;
          lane_b_im[lane] = pivot_omega[index].im;
        end
      end
    end else if (update_valid) begin
      lane_tag.valid = beat_done(update_beat[0]);
      lane_tag.op = OP_UPDATE;
      lane_tag.row = update_row;
      lane_tag.beat = entry_of(update_beat);
      lane_tag.first_beat = entry_of(update_beat) == '0;
      lane_tag.last_beat = update_last_beat;
      lane_tag.first_row = update_first_row;
      lane_tag.last_row = update_last_row;
      lane_tag.shift = coef_shift[coef_pick];
      lane_shift = coef_shift[coef_pick];
      lane_half = second_half(update_beat[0]);
      for (int lane = 0; lane < Lanes; lane++) begin
        index = int'(entry_of(update_beat)) * Lanes + lane;
        lane_b_re[lane] = coef_re[coef_pick];
        lane_b_im[lane] = coef_im[coef_pick];
        if (index < Layers) begin
          lane_a_re[lane] = LaneAW'(pivot_omega[index].re);
          lane_a_im[lane] = LaneAW'(pivot_omega[index].im);
        end
      end
    end else if (xi_valid) begin
      // term t of a step's xi update is column p_t, and the pivot's own column holds 2^16
      lane_tag.valid = beat_done(xi_beat[0]);
      lane_tag.op = OP_XI;
      lane_tag.row = xi_row;
      lane_tag.beat = entry_of(xi_beat);
      lane_tag.first_beat = entry_of(xi_beat) == '0;
      lane_tag.last_beat = xi_last_beat;
      lane_tag.shift = coef_shift[coef_pick];
      lane_tag.stage = xi_stage;
      lane_shift = coef_shift[coef_pick];
      lane_half = second_half(xi_beat[0]);
      for (int lane = 0; lane < Lanes; lane++) begin
        index = int'(entry_of(xi_beat)) * Lanes + lane;
        lane_b_re[lane] = coef_re[coef_pick];
        lane_b_im[lane] = coef_im[coef_pick];
        if (index == int'(xi_stage)) begin
          lane_a_re[lane] = XiOne;
        end else if (index < int'(xi_stage)) begin
          lane_a_re[lane] = pivot_xi[pivots[index]].re;
          lane_a_im[lane] = pivot_xi[pivots[index]].im;
        end
      end
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    ilm_order_sort_lane #(
        .AW    (LaneAW),
        .BW    (QrW),
        .PW    (LanePW),
        .ShiftW(ShiftW),
        .Split (Split)
    ) u_lane (
        .clk   (clk),
        .a_re  (lane_a_re[lane]),
        .a_im  (lane_a_im[lane]),
        .b_re  (lane_b_re[lane]),
        .b_im  (lane_b_im[lane]),
        .conj_b(lane_conj),
        .half  (lane_half),
        .shift (lane_shift),
        .p_re  (lane_re[lane]),
        .p_im  (lane_im[lane])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_tag_1 <= '0;
      lane_tag_2 <= '0;
    end else begin
      lane_tag_1 <= lane_tag;
      lane_tag_2 <= lane_tag_1;
    end
  end

  // dot products: lane sum, then the sum over the beats of the row

  logic                   dot_sum_valid;
  logic                   dot_sum_first;
  logic                   dot_sum_last;
  logic        [RowW-1:0] dot_sum_row;
  logic signed [DotW-1:0] dot_sum_re;
  logic signed [DotW-1:0] dot_sum_im;
  logic signed [DotW-1:0] dot_acc_re;
  logic signed [DotW-1:0] dot_acc_im;
  logic signed [DotW-1:0] lane_sum_re;
  logic signed [DotW-1:0] lane_sum_im;

  always_comb begin
    lane_sum_re = '0;
    lane_sum_im = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_sum_re = lane_sum_re + DotW'(lane_re[lane]);
      lane_sum_im = lane_sum_im + DotW'(lane_im[lane]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dot_sum_valid <= 1'b0;
    end else begin
      dot_sum_valid <= lane_tag_2.valid && lane_tag_2.op == OP_DOT;
    end
  end

  always_ff @(posedge clk) begin
    dot_sum_re <= lane_sum_re;
    dot_sum_im <= lane_sum_im;
    dot_sum_first <= lane_tag_2.first_beat;
    dot_sum_last <= lane_tag_2.last_beat;
    dot_sum_row <= lane_tag_2.row;
  end

  logic signed [DotW-1:0] dot_next_re;
  logic signed [DotW-1:0] dot_next_im;

  assign dot_next_re = dot_sum_first ? dot_sum_re : dot_acc_re + dot_sum_re;
  assign dot_next_im = dot_sum_first ? dot_sum_im : dot_acc_im + dot_sum_im;

  always_ff @(posedge clk) begin
    if (dot_sum_valid) begin
      dot_acc_re <= dot_next_re;
      dot_acc_im <= dot_next_im;
    end
  end

  if (Split) begin : g_dot_one
    // a split lane spends 2L cycles on a row's dot product, longer than its coefficient waits
    // for it, so one register holds the last one
    logic signed [DotW-1:0] dot_re;
    logic signed [DotW-1:0] dot_im;

    always_ff @(posedge clk) begin
      if (dot_sum_valid && dot_sum_last) begin
        dot_re <= dot_next_re;
        dot_im <= dot_next_im;
      end
    end

    assign coef_dot_re = dot_re;
    assign coef_dot_im = dot_im;
  end else begin : g_dot_rows
    logic signed [DotW-1:0] dot_re[Layers];
    logic signed [DotW-1:0] dot_im[Layers];

    always_ff @(posedge clk) begin
      if (dot_sum_valid && dot_sum_last) begin
        dot_re[dot_sum_row] <= dot_next_re;
        dot_im[dot_sum_row] <= dot_next_im;
      end
    end

    assign coef_dot_re = dot_re[coef_row];
    assign coef_dot_im = dot_im[coef_row];
  end

  // projection coefficients c_j, s_j from d_j and iota

  logic                     coef_out_valid;
  logic        [  RowW-1:0] coef_out_row;
  logic signed [   QrW-1:0] coef_out_re;
  logic signed [   QrW-1:0] coef_out_im;
  logic        [ShiftW-1:0] coef_out_shift;
  logic                     coef_out_clamp;

  ilm_order_sort_coef #(
      .DotW    (DotW),
      .SideW   (RowW),
      .ShiftMax(ShiftMax),
      .Serial  (CoefSerial)
  ) u_coef (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (coef_valid),
      .in_side  (coef_row),
      .in_dot_re(coef_dot_re),
      .in_dot_im(coef_dot_im),
      .iota     (iota),
      .exponent (iota_exp),
      .skip     (skip),
      .out_valid(coef_out_valid),
      .out_side (coef_out_row),
      .out_re   (coef_out_re),
      .out_im   (coef_out_im),
      .out_shift(coef_out_shift),
      .out_clamp(coef_out_clamp)
  );

  always_ff @(posedge clk) begin
    if (coef_out_valid) begin
      coef_re[coef_out_row]    <= coef_out_re;
      coef_im[coef_out_row]    <= coef_out_im;
      coef_shift[coef_out_row] <= coef_out_shift;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_clip <= 1'b0;
    end else begin
      coef_clip <= coef_out_valid && coef_out_clamp;
    end
  end

  // updates: omega_jb - rnd(omega_pb c_j, s_j) and xi_jb - rnd(xi_pb c_j, s_j), saturated

  logic                            update_c_valid;
  logic                            update_c_first;
  logic                            update_c_last;
  logic      [BeatW-1:0]           update_c_index;
  logic                            update_c_first_row;
  logic                            update_c_last_row;
  logic      [ RowW-1:0]           update_c_row;
  norm_tag_t                       update_c_tag;
  entry_t    [Lanes-1:0]           update_c_beat;
  logic      [Lanes-1:0]           xi_c_write;
  logic      [Lanes-1:0][RowW-1:0] xi_c_column;
  xi_entry_t [Lanes-1:0]           xi_c_value;
  logic      [ RowW-1:0]           xi_c_row;

  ilm_order_sort_update #(
      .Layers(Layers),
      .Lanes (Lanes),
      .BeatW (BeatW),
      .LanePW(LanePW),
      .ShiftW(ShiftW)
  ) u_update (
      .clk               (clk),
      .rst_n             (rst_n),
      .update_2          (lane_tag_2.valid && lane_tag_2.op == OP_UPDATE),
      .xi_2              (lane_tag_2.valid && lane_tag_2.op == OP_XI),
      .beat_2            (lane_tag_2.beat),
      .stage_2           (lane_tag_2.stage),
      .row_2             (lane_tag_2.row),
      .first_beat_2      (lane_tag_2.first_beat),
      .last_beat_2       (lane_tag_2.last_beat),
      .first_row_2       (lane_tag_2.first_row),
      .last_row_2        (lane_tag_2.last_row),
      .shift_2           (lane_tag_2.shift),
      .lane_re           (lane_re),
      .lane_im           (lane_im),
      .omega_row         (omega_row),
      .xi_row            (xi_row_data),
      .pivots            (pivots),
      .update_c_valid    (update_c_valid),
      .update_c_first    (update_c_first),
      .update_c_last     (update_c_last),
      .update_c_index    (update_c_index),
      .update_c_first_row(update_c_first_row),
      .update_c_last_row (update_c_last_row),
      .update_c_row      (update_c_row),
      .update_c_beat     (update_c_beat),
      .xi_c_write        (xi_c_write),
      .xi_c_column       (xi_c_column),
      .xi_c_value        (xi_c_value),
      .xi_c_row          (xi_c_row),
      .update_clip       (update_clip),
      .xi_clip           (xi_clip)
  );

  assign update_c_tag = '{
          first_row: update_c_first_row,
          last_row: update_c_last_row,
          row: update_c_row
      };

  // working RAM ports

  always_comb begin
    omega_re = pivot_read || dot_valid || (lane_tag_1.valid && lane_tag_1.op == OP_UPDATE);
    omega_raddr = pivot_row;
    if (dot_valid) begin
      omega_raddr = dot_row;
    end
    if (lane_tag_1.valid && lane_tag_1.op == OP_UPDATE) begin
      omega_raddr = lane_tag_1.row;
    end

    omega_we = '0;
    omega_waddr = update_c_tag.row;
    omega_wdata = load_rdata;
    for (int column = 0; column < Layers; column++) begin
      if (!load_valid) begin
        omega_wdata[column] = update_c_beat[column%Lanes];
      end
    end
    if (load_valid) begin
      omega_waddr = load_row;
      omega_we = (load_first_beat) ? '1 : '0;
    end else if (update_c_valid) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (int'(update_c_index) * Lanes + lane < Layers) begin
          omega_we[int'(update_c_index)*Lanes+lane] = 1'b1;
        end
      end
    end

    xi_re = xi_read || (lane_tag_1.valid && lane_tag_1.op == OP_XI);
    xi_raddr = (lane_tag_1.valid && lane_tag_1.op == OP_XI) ? lane_tag_1.row : pivot_row;

    // the pivots are distinct, so at most one lane writes a column
    xi_we = '0;
    xi_waddr = xi_c_row;
    for (int column = 0; column < Layers; column++) begin
      xi_wdata[column] = xi_c_value[0];
      for (int lane = 0; lane < Lanes; lane++) begin
        if (xi_c_write[lane] && int'(xi_c_column[lane]) == column) begin
          xi_we[column] = 1'b1;
          xi_wdata[column] = xi_c_value[lane];
        end
      end
    end
  end

  // norms of the loaded rows and of every updated row

  logic                             norm_in_valid;
  logic                             norm_in_first;
  logic                             norm_in_last;
  norm_tag_t                        norm_in_tag;
  logic      [Lanes-1:0][2*QrW-1:0] norm_in_entry;
  norm_tag_t                        norm_tag;
  row_t                             load_row_data;

  assign load_row_data = load_rdata;

  always_comb begin
    int index;
    norm_in_valid = load_valid || update_c_valid;
    norm_in_first = load_valid ? load_first_beat : update_c_first;
    norm_in_last = load_valid ? load_last_beat : update_c_last;
    norm_in_tag = load_valid ?
    '{first_row: load_first_row, last_row: load_last_row, row: load_row}
    : update_c_tag;
    norm_in_entry = update_c_beat;
    index = 0;
    if (load_valid) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        index = int'(load_beat) * Lanes + lane;
        norm_in_entry[lane] = (index < Layers) ? load_row_data[index] : '0;
      end
    end
  end

  ilm_order_sort_norm #(
      .Lanes(Lanes),
      .NormW(NormW),
      .SideW($bits(norm_tag_t))
  ) u_norm (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (norm_in_valid),
      .in_first (norm_in_first),
      .in_last  (norm_in_last),
      .in_side  (norm_in_tag),
      .in_entry (norm_in_entry),
      .out_valid(norm_valid),
      .out_side (norm_tag),
      .out_norm (norm)
  );

  assign norm_row = norm_tag.row;
  assign norm_first_row = norm_tag.first_row;
  assign norm_last_row = norm_tag.last_row;

`ifndef SYNTHESIS
  ilm_order_sort_rows_lane_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {dot_read_1, update_valid, xi_valid}
  ));
  ilm_order_sort_rows_omega_read_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {pivot_read, dot_valid, lane_tag_1.valid && lane_tag_1.op == OP_UPDATE}
  ));
  ilm_order_sort_rows_omega_write_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(update_c_valid && load_valid));
  ilm_order_sort_rows_xi_read_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(xi_read && lane_tag_1.valid && lane_tag_1.op == OP_XI));
  if (Split) begin : g_split_check
    logic            issue;
    logic            dot_pending;
    logic [RowW-1:0] dot_pending_row;

    assign issue = dot_read_1 || update_valid || xi_valid;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dot_pending <= 1'b0;
      end else if (dot_sum_valid && dot_sum_last) begin
        dot_pending <= 1'b1;
      end else if (coef_valid) begin
        dot_pending <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (dot_sum_valid && dot_sum_last) begin
        dot_pending_row <= dot_sum_row;
      end
    end

    ilm_order_sort_rows_dot_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        dot_sum_valid && dot_sum_last |-> !dot_pending || coef_valid);
    ilm_order_sort_rows_dot_row :
    assert property (@(posedge clk) disable iff (!rst_n)
        coef_valid |-> dot_pending && dot_pending_row == coef_row);

    ilm_order_sort_rows_split_pair :
    assert property (@(posedge clk) disable iff (!rst_n) issue && lane_half |-> $past(
        issue && !lane_half
    ) && $past(
        lane_tag.op
    ) == lane_tag.op && $past(
        lane_tag.row
    ) == lane_tag.row);
  end
  ilm_order_sort_rows_norm_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(load_valid && update_c_valid));
`endif

endmodule
