module ilm_order_front_operand
  import ilm_pkg::*;
#(
    parameter  int unsigned Layers = 8,
    parameter  int unsigned Lanes  = 8,
    localparam int unsigned Chunks = (Layers + Lanes - 1) / Lanes,
    localparam int unsigned RowW   = $clog2(Layers),
    localparam int unsigned ChunkW = (Chunks > 1) ? $clog2(Chunks) : 1,
    localparam int unsigned EntryW = 2 * QrW,
    localparam int unsigned AW     = 32,
    localparam int unsigned BW     = QrW
) (
    input logic clk,

    input logic [    RowW:0]          layers,
    input logic                       lmmse,
    input logic [Layers-1:0][QrW-1:0] inv_r_mant,
    input logic [   QrW-1:0]          sigma,

    input logic              valid,
    input logic              inv,
    input logic              zeta,
    input logic              noise,
    input logic              correct,
    input logic              norm,
    input logic [  RowW-1:0] row,
    input logic [  RowW-1:0] col,
    input logic [ChunkW-1:0] chunk,
    input logic              first,
    input logic              bypass,
    input logic              scalar_new,

    input logic [Layers-1:0][EntryW-1:0] r_rdata,
    input logic [  2*AW-1:0]             t_rdata,
    input logic [  2*AW-1:0]             t_last,
    input logic [ Lanes-1:0][EntryW-1:0] tau_rdata,
    input logic [ Lanes-1:0][EntryW-1:0] zeta_rdata,
    input logic [ Lanes-1:0][EntryW-1:0] dev_rdata,
    input logic [ Lanes-1:0][EntryW-1:0] omega_rdata,

    // per lane {a_re + a_im, a_im, a_re} and {b_re + b_im, b_im, b_re}
    output logic [ Lanes-1:0][3*AW:0] opa,
    output logic [ Lanes-1:0][3*BW:0] opb,
    output logic [EntryW-1:0]         scalar
);

  localparam int unsigned LaneW = (Lanes > 1) ? $clog2(Lanes) : 1;

  function automatic logic [RowW:0] position(logic [ChunkW-1:0] at, logic [RowW:0] lane);
    return (RowW + 1)'(at) * (RowW + 1)'(Lanes) + lane;
  endfunction

  // callers pass the low bits of a column; with one lane every column is lane 0
  function automatic logic [LaneW-1:0] lane_of(logic [LaneW-1:0] low);
    return low & LaneW'(Lanes - 1);
  endfunction

  // an operand a as {a_re + a_im, a_im, a_re}, conjugated on request; the conjugate is folded
  // into the sum so that one adder follows the selection
  function automatic logic [3*AW:0] operand_a(logic signed [AW-1:0] re, logic signed [AW-1:0] im,
                                              logic conjugate);
    logic signed [AW-1:0] flipped;
    logic signed [  AW:0] sum;
    flipped = conjugate ? ~im : im;
    sum = (AW + 1)'(re) + (AW + 1)'(flipped) + (AW + 1)'(conjugate);
    return {sum, conjugate ? -im : im, re};
  endfunction

  function automatic logic [2*AW-1:0] widen(logic [EntryW-1:0] value);
    return {AW'($signed(value[EntryW-1:QrW])), AW'($signed(value[QrW-1:0]))};
  endfunction

  function automatic logic [3*BW:0] operand_b(logic [EntryW-1:0] value, logic on);
    logic signed [BW-1:0] re;
    logic signed [BW-1:0] im;
    re = on ? $signed(value[QrW-1:0]) : '0;
    im = on ? $signed(value[EntryW-1:QrW]) : '0;
    return {(BW + 1)'(re) + (BW + 1)'(im), im, re};
  endfunction

  // the scalar of each operation: t_km of an inverse step, sigma-hat for a row of zeta,
  // conj(zeta_ja) of a noise pass, held from its first chunk on, or the entry v_kj of a
  // correction
  logic [      EntryW-1:0]             noise_entry;
  logic [Chunks*Lanes-1:0][EntryW-1:0] psi_row;
  logic [        2*AW-1:0]             broadcast;
  logic                                broadcast_conj;
  logic [      EntryW-1:0]             entry_v;
  logic [      EntryW-1:0]             entry_noise;
  logic                                own_row;
  logic [       Lanes-1:0][    3*AW:0] opa_next;
  logic [       Lanes-1:0][    3*BW:0] opb_next;

  // pair (i, i) of Psi reads row i and keeps it for the pairs (i, j > i) that follow
  assign own_row = col == row;

  always_comb begin
    logic [QrW-1:0] mant;
    logic [2*AW-1:0] t_word;
    logic [Lanes-1:0][EntryW-1:0] v_word;
    mant   = inv_r_mant[row];
    t_word = t_rdata;
    if (first) begin
      t_word = {AW'(0), AW'((AW'(mant) + AW'(16)) >> 5)};
    end else if (bypass) begin
      t_word = t_last;
    end
    v_word = lmmse ? tau_rdata : zeta_rdata;
    entry_v = v_word[lane_of(LaneW'(col))];
    entry_noise = scalar_new ? zeta_rdata[lane_of(LaneW'(row))] : noise_entry;
    broadcast_conj = 1'b0;
    if (inv) begin
      broadcast = t_word;
    end else if (zeta) begin
      broadcast = {AW'(0), AW'(sigma)};
    end else if (noise) begin
      broadcast = widen(entry_noise);
      broadcast_conj = 1'b1;
    end else begin
      broadcast = widen(entry_v);
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [    RowW:0] column;
      logic              on;
      logic [EntryW-1:0] entry;
      logic [  2*AW-1:0] source;
      logic              conjugate;
      column = position(chunk, (RowW + 1)'(lane));
      on = column < layers;
      source = broadcast;
      conjugate = broadcast_conj;
      if (inv) begin
        on = on && column > (RowW + 1)'(col);
        entry = (column < (RowW + 1)'(Layers)) ? r_rdata[RowW'(column)] : '0;
      end else if (zeta) begin
        entry = tau_rdata[lane];
      end else if (noise) begin
        on = on && column >= (RowW + 1)'(row);
        entry = zeta_rdata[lane];
      end else if (correct) begin
        entry = dev_rdata[lane];
      end else if (norm) begin
        entry = tau_rdata[lane];
        source = widen(entry);
        conjugate = 1'b1;
      end else begin
        entry = own_row ? omega_rdata[lane] : psi_row[chunk*Lanes+lane];
        source = widen(omega_rdata[lane]);
        conjugate = 1'b1;
      end
      opa_next[lane] = operand_a($signed(source[AW-1:0]), $signed(source[2*AW-1:AW]), conjugate);
      opb_next[lane] = operand_b(entry, on);
    end
  end

  always_ff @(posedge clk) begin
    if (valid) begin
      opa    <= opa_next;
      opb    <= opb_next;
      scalar <= entry_v;
      if (noise && scalar_new) begin
        noise_entry <= entry_noise;
      end
      if (!inv && !zeta && !noise && !correct && !norm && own_row) begin
        psi_row[chunk*Lanes+:Lanes] <= omega_rdata;
      end
    end
  end

endmodule
