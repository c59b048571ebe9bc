module ilm_order_front_result
  import ilm_pkg::*;
#(
    parameter  int unsigned Layers = 8,
    parameter  int unsigned Lanes  = 8,
    parameter  int unsigned AccW   = 60,
    parameter  int unsigned GramW  = 54,
    parameter  int unsigned ShiftW = 10,
    parameter  int unsigned SatW   = 8,
    localparam int unsigned Chunks = (Layers + Lanes - 1) / Lanes,
    localparam int unsigned RowW   = $clog2(Layers),
    localparam int unsigned ChunkW = (Chunks > 1) ? $clog2(Chunks) : 1,
    localparam int unsigned EntryW = 2 * QrW,
    localparam int unsigned PsiW   = OrderPsiW
) (
    input logic clk,
    input logic rst_n,

    input logic          start,
    input logic [RowW:0] layers,

    input logic signed [ Lanes-1:0][   AccW-1:0] acc_re,
    input logic signed [ Lanes-1:0][   AccW-1:0] acc_im,
    input logic        [ Lanes-1:0][ EntryW-1:0] own,
    input logic        [Layers-1:0][2*GramW-1:0] gram,

    input logic                     s5_valid,
    input logic                     s5_zeta,
    input logic signed [ShiftW-1:0] s5_shift,
    input logic                     s5_dev,
    input logic                     s5_correct,
    input logic                     s5_norm,
    input logic                     s5_psi,
    input logic        [  RowW-1:0] s5_row,
    input logic        [  RowW-1:0] s5_col,
    input logic        [ChunkW-1:0] s5_chunk,
    input logic                     s5_last,
    input logic                     s5_closing,

    output logic                          zeta_we,
    output logic [  RowW-1:0]             zeta_row,
    output logic [ChunkW-1:0]             zeta_chunk,
    output logic [ Lanes-1:0][EntryW-1:0] zeta_data,
    output logic [Layers-1:0]             zeta_ready,

    output logic                          dev_we,
    output logic [  RowW-1:0]             dev_row,
    output logic [ChunkW-1:0]             dev_chunk,
    output logic [ Lanes-1:0][EntryW-1:0] dev_data,
    output logic [ Lanes-1:0]             dev_lower,
    output logic                          dev_done,

    output logic                          omega_we,
    output logic [  RowW-1:0]             omega_row,
    output logic [ChunkW-1:0]             omega_chunk,
    output logic [ Lanes-1:0][EntryW-1:0] omega_data,
    output logic                          row_we,
    output logic [Layers-1:0][EntryW-1:0] row_data,
    output logic [Layers-1:0]             omega_ready,

    output logic                          psi_we,
    output logic [  RowW-1:0]             psi_row,
    output logic [Layers-1:0][2*PsiW-1:0] psi_data,

    output logic            norm_valid,
    output logic [RowW-1:0] norm_row,
    output logic [AccW-1:0] norm_sum,
    output logic            norm_closing,

    output logic [SatW-1:0] sat_count,
    output logic            done
);

  // H, the corrected-row sums, zeta, the norms and Psi hold at most L products of 24-bit parts
  // and a rounding half, so their sums fit SumW bits
  localparam int unsigned SumW = 2 * QrW + 2 + $clog2(Layers);
  localparam int unsigned DevW = ((GramW > SumW + 2) ? GramW : SumW + 2) + 1;
  localparam int unsigned TreeStages = $clog2(Lanes);

  typedef logic signed [AccW-1:0] acc_t;

  function automatic logic [RowW:0] position(logic [ChunkW-1:0] chunk, logic [RowW:0] lane);
    return (RowW + 1)'(chunk) * (RowW + 1)'(Lanes) + lane;
  endfunction

  function automatic logic [QrW-1:0] clamp_dev(logic signed [DevW-1:0] value, output logic clipped);
    logic signed [DevW-1:0] rounded;
    logic signed [DevW-1:0] limit;
    rounded = value >>> 22;
    limit   = DevW'((1 << (QrW - 1)) - 1);
    clipped = rounded > limit || rounded < -limit;
    if (rounded > limit) begin
      return QrW'(limit);
    end
    if (rounded < -limit) begin
      return QrW'(-limit);
    end
    return QrW'(rounded);
  endfunction

  function automatic logic [QrW-1:0] sat_row(logic [QrW-1:0] own_part, acc_t sum,
                                             output logic clipped);
    logic signed [31:0] value;
    logic signed [31:0] high;
    value = 32'($signed(own_part)) - 32'(sum >>> 24);
    high = 32'((1 << (QrW - 1)) - 1);
    clipped = value > high || value < -high - 1;
    if (value > high) begin
      return QrW'(high);
    end
    if (value < -high - 1) begin
      return QrW'(-high - 1);
    end
    return QrW'(value);
  endfunction

  function automatic logic [PsiW-1:0] sat_psi(logic signed [SumW-1:0] value, output logic clipped);
    logic signed [SumW-15:0] rounded;
    logic signed [SumW-15:0] high;
    rounded = (SumW - 14)'(value >>> 14);
    high = (SumW - 14)'(32'h7fff_ffff);
    clipped = rounded > high || rounded < -high - 1;
    if (rounded > high) begin
      return PsiW'(high);
    end
    if (rounded < -high - 1) begin
      return PsiW'(-high - 1);
    end
    return PsiW'(rounded);
  endfunction

  // zeta = sat_24(rnd(sigma-hat tau, 1 - h)); the sum carries the half of the rounding

  localparam int ZetaMaxShift = 49;
  localparam int unsigned ZetaW = 2 * QrW + 2;
  localparam int ZetaMaxLeft = 12;
  localparam int unsigned ZetaLeftW = ZetaW + ZetaMaxLeft;

  // A right shift drops the product below 24 bits, and a left one of up to 12 bits widens it.
  // The product is moved up by 12 bits first, so that one right shift serves both.
  function automatic logic [QrW-1:0] scale_zeta(
      logic signed [ZetaW-1:0] product, logic signed [ShiftW-1:0] shift, output logic clipped);
    logic signed [ZetaLeftW-1:0] scaled;
    logic signed [ZetaLeftW-1:0] high;
    logic        [          5:0] amount;
    if (shift >= ShiftW'(ZetaMaxShift)) begin
      amount = 6'(ZetaMaxShift + ZetaMaxLeft);
    end else begin
      amount = 6'(shift + ShiftW'(ZetaMaxLeft));
    end
    scaled = (ZetaLeftW'(product) <<< ZetaMaxLeft) >>> amount;
    high = ZetaLeftW'((1 << (QrW - 1)) - 1);
    clipped = scaled > high || scaled < -high - 1;
    if (scaled > high) begin
      return QrW'(high);
    end
    if (scaled < -high - 1) begin
      return QrW'(-high - 1);
    end
    return QrW'(scaled);
  endfunction

  logic [  Lanes-1:0][EntryW-1:0] zeta_value;
  logic [2*Lanes-1:0]             zeta_sat;
  logic                           zeta_last;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic in_row;
      logic clip_re;
      logic clip_im;
      logic [QrW-1:0] value_re;
      logic [QrW-1:0] value_im;
      in_row = position(s5_chunk, (RowW + 1)'(lane)) < layers;
      value_re = scale_zeta(ZetaW'($signed(acc_re[lane])), s5_shift, clip_re);
      value_im = scale_zeta(ZetaW'($signed(acc_im[lane])), s5_shift, clip_im);
      zeta_value[lane] = in_row ? {value_im, value_re} : '0;
      zeta_sat[2*lane] = s5_valid && s5_zeta && in_row && clip_re;
      zeta_sat[2*lane+1] = s5_valid && s5_zeta && in_row && clip_im;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zeta_we    <= 1'b0;
      zeta_last  <= 1'b0;
      zeta_ready <= '0;
    end else begin
      zeta_we <= s5_valid && s5_zeta;
      zeta_last <= s5_valid && s5_zeta && (RowW + 1)'(s5_chunk) == ((layers - 1'b1) >> $clog2(
          Lanes
      ));
      if (start) begin
        zeta_ready <= '0;
      end else if (zeta_last) begin
        zeta_ready[zeta_row] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    zeta_row   <= s5_row;
    zeta_chunk <= s5_chunk;
    zeta_data  <= zeta_value;
  end

  // deviation: e = G + 4 H, then D = rnd(e, 22) clamped to +-(2^23 - 1)

  logic signed [   DevW-1:0] dev_e_re    [Lanes];
  logic signed [   DevW-1:0] dev_e_im    [Lanes];
  logic                      dev_6;
  logic        [   RowW-1:0] dev_row_6;
  logic        [ ChunkW-1:0] dev_chunk_6;
  logic        [2*Lanes-1:0] dev_sat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dev_6  <= 1'b0;
      dev_we <= 1'b0;
    end else begin
      dev_6  <= s5_valid && s5_dev;
      dev_we <= dev_6;
    end
  end

  always_ff @(posedge clk) begin
    dev_row_6   <= s5_row;
    dev_chunk_6 <= s5_chunk;
    dev_row     <= dev_row_6;
    dev_chunk   <= dev_chunk_6;
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [RowW:0] column;
      logic signed [GramW-1:0] g_re;
      logic signed [GramW-1:0] g_im;
      column = position(s5_chunk, (RowW + 1)'(lane));
      g_re   = '0;
      g_im   = '0;
      if (column < (RowW + 1)'(Layers)) begin
        g_re = $signed(gram[RowW'(column)][GramW-1:0]);
        g_im = $signed(gram[RowW'(column)][2*GramW-1:GramW]);
      end
      dev_e_re[lane] <= DevW'(g_re) + (DevW'(SumW'($signed(acc_re[lane]))) <<< 2);
      dev_e_im[lane] <= DevW'(g_im) + (DevW'(SumW'($signed(acc_im[lane]))) <<< 2);
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [RowW:0] column;
      logic on;
      logic clip_re;
      logic clip_im;
      logic [QrW-1:0] value_re;
      logic [QrW-1:0] value_im;
      column = position(dev_chunk_6, (RowW + 1)'(lane));
      on = column >= (RowW + 1)'(dev_row_6) && column < layers;
      value_re = clamp_dev(dev_e_re[lane], clip_re);
      value_im = clamp_dev(dev_e_im[lane], clip_im);
      dev_data[lane] <= on ? {value_im, value_re} : '0;
      dev_lower[lane] <= on && column > (RowW + 1)'(dev_row_6);
      dev_sat[2*lane] <= dev_6 && on && clip_re;
      dev_sat[2*lane+1] <= dev_6 && on && clip_im;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dev_done <= 1'b0;
    end else if (start) begin
      dev_done <= 1'b0;
    end else if (dev_we && (RowW + 1)'(dev_row) + 1'b1 == layers
                 && (RowW + 1)'(dev_chunk) == ((layers - 1'b1) >> $clog2(
            Lanes
        ))) begin
      dev_done <= 1'b1;
    end
  end

  // corrected rows: v - rnd(x, 24), saturated to 24 bits

  logic [     2*Lanes-1:0]             omega_sat;
  logic [       Lanes-1:0][EntryW-1:0] omega_value;
  logic                                omega_6;
  logic                                omega_closing;
  logic [Chunks*Lanes-1:0][EntryW-1:0] row_word;
  logic [Chunks*Lanes-1:0][EntryW-1:0] row_next;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic in_row;
      logic on;
      logic clip_re;
      logic clip_im;
      logic [QrW-1:0] value_re;
      logic [QrW-1:0] value_im;
      in_row = position(s5_chunk, (RowW + 1)'(lane)) < layers;
      on = s5_valid && s5_correct && s5_last && in_row;
      value_re = sat_row(own[lane][QrW-1:0], acc_re[lane], clip_re);
      value_im = sat_row(own[lane][EntryW-1:QrW], acc_im[lane], clip_im);
      omega_value[lane] = in_row ? {value_im, value_re} : '0;
      omega_sat[2*lane] = on && clip_re;
      omega_sat[2*lane+1] = on && clip_im;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      omega_6       <= 1'b0;
      omega_closing <= 1'b0;
    end else begin
      omega_6       <= s5_valid && s5_correct && s5_last;
      omega_closing <= s5_valid && s5_correct && s5_last && s5_closing;
    end
  end

  always_ff @(posedge clk) begin
    omega_row   <= s5_row;
    omega_chunk <= s5_chunk;
    omega_data  <= omega_value;
    if (omega_6) begin
      row_word <= row_next;
    end
  end

  // the row RAM takes a whole row, so chunks are gathered until the last one
  always_comb begin
    row_next = (omega_chunk == '0) ? '0 : row_word;
    row_next[omega_chunk*Lanes+:Lanes] = omega_data;
  end

  assign omega_we = omega_6;
  assign row_we   = omega_6 && (RowW + 1)'(omega_chunk) == ((layers - 1'b1) >> $clog2(Lanes));
  assign row_data = row_next[Layers-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      omega_ready <= '0;
    end else if (start) begin
      omega_ready <= '0;
    end else if (row_we) begin
      omega_ready[omega_row] <= 1'b1;
    end
  end

  // lane sums of the norms and of Psi

  logic signed [SumW-1:0] tree_re[TreeStages+1][Lanes];
  logic signed [SumW-1:0] tree_im[TreeStages+1][Lanes];
  logic tree_valid[TreeStages+1];
  logic tree_psi[TreeStages+1];
  logic tree_closing[TreeStages+1];
  logic [RowW-1:0] tree_row[TreeStages+1];
  logic [RowW-1:0] tree_col[TreeStages+1];

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      tree_re[0][lane] = SumW'($signed(acc_re[lane]));
      tree_im[0][lane] = SumW'($signed(acc_im[lane]));
    end
    tree_valid[0]   = s5_valid && (s5_norm || s5_psi) && s5_last;
    tree_psi[0]     = s5_psi;
    tree_closing[0] = s5_closing;
    tree_row[0]     = s5_row;
    tree_col[0]     = s5_col;
  end

  for (genvar level = 1; level <= TreeStages; level++) begin : g_tree
    always_ff @(posedge clk) begin
      for (int node = 0; node < Lanes; node++) begin
        if (2 * node + 1 < (Lanes >> (level - 1))) begin
          tree_re[level][node] <= tree_re[level-1][2*node] + tree_re[level-1][2*node+1];
          tree_im[level][node] <= tree_im[level-1][2*node] + tree_im[level-1][2*node+1];
        end else begin
          tree_re[level][node] <= '0;
          tree_im[level][node] <= '0;
        end
      end
      tree_psi[level]     <= tree_psi[level-1];
      tree_closing[level] <= tree_closing[level-1];
      tree_row[level]     <= tree_row[level-1];
      tree_col[level]     <= tree_col[level-1];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tree_valid[level] <= 1'b0;
      end else begin
        tree_valid[level] <= tree_valid[level-1];
      end
    end
  end

  assign norm_valid   = tree_valid[TreeStages] && !tree_psi[TreeStages];
  assign norm_row     = tree_row[TreeStages];
  assign norm_sum     = AccW'(tree_re[TreeStages][0]);
  assign norm_closing = tree_closing[TreeStages];

  // Psi = sat_32(rnd(sum, 14)), gathered into its row of the upper triangle

  logic            psi_on;
  logic [PsiW-1:0] psi_re;
  logic [PsiW-1:0] psi_im;
  logic            psi_clip_re;
  logic            psi_clip_im;
  logic            psi_closing;

  assign psi_on = tree_valid[TreeStages] && tree_psi[TreeStages];

  always_comb begin
    psi_re = sat_psi(tree_re[TreeStages][0], psi_clip_re);
    psi_im = sat_psi(tree_im[TreeStages][0], psi_clip_im);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      psi_we      <= 1'b0;
      psi_closing <= 1'b0;
    end else begin
      psi_we      <= psi_on && (RowW + 1)'(tree_col[TreeStages]) + 1'b1 == layers;
      psi_closing <= psi_on && tree_closing[TreeStages];
    end
  end

  always_ff @(posedge clk) begin
    if (psi_on) begin
      if (tree_col[TreeStages] == tree_row[TreeStages]) begin
        psi_data <= '0;
      end
      psi_data[tree_col[TreeStages]] <= {psi_im, psi_re};
      psi_row <= tree_row[TreeStages];
    end
  end

  // saturations of this cycle, and the end of the job

  always_comb begin
    sat_count = SatW'(psi_on && psi_clip_re) + SatW'(psi_on && psi_clip_im);
    for (int flag = 0; flag < 2 * Lanes; flag++) begin
      sat_count = sat_count + SatW'(zeta_sat[flag]) + SatW'(dev_sat[flag]) + SatW'(omega_sat[flag]);
    end
  end

  assign done = omega_closing || psi_closing;

`ifndef SYNTHESIS
  // assertions

  // h is at most 13 for a job that is not singular
  ilm_order_front_result_zeta_left :
  assert property (@(posedge clk) disable iff (!rst_n)
      s5_valid && s5_zeta |-> s5_shift >= -ShiftW'(ZetaMaxLeft));
`endif

endmodule
