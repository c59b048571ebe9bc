module ilm_order_fill
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter type QrWordT,
    parameter type OrderTokenT,
    localparam int unsigned Ports = Cfg.ports,
    localparam int unsigned Layers = Cfg.layers,
    localparam int unsigned QAddrW = $clog2(OrderQSlots * Ports),
    localparam int unsigned RAddrW = $clog2(OrderRSlots * Layers),
    localparam int unsigned QWordW = order_q_word_w(Cfg),
    localparam int unsigned GramWordW = order_gram_word_w(Cfg)
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic   qr_valid,
    output logic   qr_ready,
    input  QrWordT qr_word,

    output logic              q_we,
    output logic [QAddrW-1:0] q_waddr,
    output logic [QWordW-1:0] q_wdata,

    output logic              r_we,
    output logic [RAddrW-1:0] r_waddr,
    output logic [QWordW-1:0] r_wdata,

    output logic                 gram_we,
    output logic [   RAddrW-1:0] gram_waddr,
    output logic [GramWordW-1:0] gram_wdata,

    output logic       out_valid,
    input  logic       out_ready,
    output OrderTokenT out_token
);

  localparam int unsigned Lanes = Cfg.order_fill_lanes;
  localparam int unsigned LayerCntW = layer_cnt_w(Cfg);
  localparam int unsigned GramW = order_gram_w(Cfg);
  localparam int unsigned Entries = Layers * (Layers + 1) / 2;
  localparam int unsigned Phases = (Entries + Lanes - 1) / Lanes;
  localparam int unsigned PhaseW = (Phases > 1) ? $clog2(Phases) : 1;
  localparam int unsigned PortW = (Ports > 1) ? $clog2(Ports) : 1;
  localparam int unsigned RowW = (Layers > 1) ? $clog2(Layers) : 1;
  localparam int unsigned SumPartW = QrW + 1;
  localparam int unsigned QBaseLast = (OrderQSlots - 1) * Ports;
  localparam int unsigned RBaseLast = (OrderRSlots - 1) * Layers;
  localparam logic signed [ExpW-1:0] SingularExp = ExpW'(24);

  typedef logic signed [QrW-1:0] part_t;
  typedef logic signed [SumPartW-1:0] pair_t;
  typedef logic signed [GramW-1:0] sum_t;

  typedef enum logic [2:0] {
    FILL_HEADER,
    FILL_R,
    FILL_Q,
    FILL_DRAIN,
    FILL_WRITE,
    FILL_DONE
  } fill_state_e;

  // Gram entry e holds G_ab with e = b (b + 1) / 2 + a, so the entries of a job with L layers are
  // the first L (L + 1) / 2 and a smaller job runs fewer phases per Q word.
  function automatic int entry_of(int row, int col);
    return col * (col + 1) / 2 + row;
  endfunction

  function automatic int entry_col(int entry);
    for (int col = 0; col < Layers; col++) begin
      if (entry < (col + 1) * (col + 2) / 2) begin
        return col;
      end
    end
    return 0;
  endfunction

  function automatic int entry_row(int entry);
    return entry - entry_of(0, entry_col(entry));
  endfunction

  // last phase of a Q word by layer count
  function automatic logic [(1<<LayerCntW)-1:0][PhaseW-1:0] last_phases();
    logic [(1<<LayerCntW)-1:0][PhaseW-1:0] table_out;
    for (int count = 0; count < (1 << LayerCntW); count++) begin
      int entries;
      entries = (count > 0 && count <= Layers) ? count * (count + 1) / 2 : Entries;
      table_out[count] = PhaseW'((entries + Lanes - 1) / Lanes - 1);
    end
    return table_out;
  endfunction

  localparam logic [(1<<LayerCntW)-1:0][PhaseW-1:0] LastPhase = last_phases();

  // job registers

  fill_state_e                 state;
  logic        [LayerCntW-1:0] layers;
  logic        [   PhaseW-1:0] last_phase;
  logic        [     RowW-1:0] r_row;
  logic        [    PortW-1:0] port;
  logic        [     RowW-1:0] gram_row;
  logic        [   QAddrW-1:0] q_base;
  logic        [   RAddrW-1:0] r_base;
  logic        [   Layers-1:0] live_column;
  logic                        take;
  logic                        take_header;
  logic                        take_r;
  logic                        take_q;
  logic                        last_r;
  logic                        last_port;
  logic                        last_gram_row;
  logic                        hand_off;
  logic                        singular;
  logic        [   Layers-1:0] header_live;

  // lane state
  logic                        busy;
  logic        [   PhaseW-1:0] phase;
  logic                        word_first;
  logic                        phase_done;
  logic        [          1:0] tag_valid;
  logic        [          1:0] tag_first;
  logic        [   PhaseW-1:0] tag_phase     [2];

  always_comb begin
    unique case (state)
      FILL_HEADER: qr_ready = 1'b1;
      FILL_R: qr_ready = 1'b1;
      FILL_Q: qr_ready = !busy || phase_done;
      default: qr_ready = 1'b0;
    endcase
  end

  assign take = qr_valid && qr_ready;
  assign take_header = take && state == FILL_HEADER;
  assign take_r = take && state == FILL_R;
  assign take_q = take && state == FILL_Q;
  assign last_r = LayerCntW'(r_row) == layers - 1'b1;
  assign last_port = port == PortW'(Ports - 1);
  assign last_gram_row = LayerCntW'(gram_row) == layers - 1'b1;
  assign phase_done = phase == last_phase;
  assign hand_off = out_valid && out_ready;

  always_comb begin
    for (int col = 0; col < Layers; col++) begin
      live_column[col] = LayerCntW'(col) < layers;
    end
    for (int k = 0; k < Layers; k++) begin
      header_live[k] = LayerCntW'(k) < qr_word.header.job.layers;
    end
  end

  // singular: some f_k of the job at or above 24, or no noise level in a detection mode
  always_comb begin
    singular = qr_word.header.job.mode inside {2'd1, 2'd2} && qr_word.header.sigma == '0;
    for (int k = 0; k < Layers; k++) begin
      if (header_live[k] && $signed(qr_word.header.inv_r_exp[k]) >= SingularExp) begin
        singular = 1'b1;
      end
    end
  end

  // control

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= FILL_HEADER;
      layers <= '0;
      last_phase <= '0;
      r_row <= '0;
      port <= '0;
      gram_row <= '0;
      q_base <= '0;
      r_base <= '0;
      out_valid <= 1'b0;
    end else begin
      unique case (state)
        FILL_HEADER: begin
          if (take_header) begin
            state <= FILL_R;
            layers <= qr_word.header.job.layers;
            last_phase <= LastPhase[qr_word.header.job.layers];
            r_row <= '0;
            port <= '0;
          end
        end
        FILL_R: begin
          if (take_r) begin
            r_row <= r_row + 1'b1;
            if (last_r) begin
              state <= FILL_Q;
            end
          end
        end
        FILL_Q: begin
          if (take_q) begin
            port <= port + 1'b1;
            if (last_port) begin
              state <= FILL_DRAIN;
            end
          end
        end
        FILL_DRAIN: begin
          // the last products reach the accumulators two cycles after their phase
          if (!busy && !tag_valid[0]) begin
            state <= FILL_WRITE;
            gram_row <= '0;
          end
        end
        FILL_WRITE: begin
          gram_row <= gram_row + 1'b1;
          if (last_gram_row) begin
            state <= FILL_DONE;
            out_valid <= 1'b1;
          end
        end
        default: begin
          if (hand_off) begin
            state <= FILL_HEADER;
            out_valid <= 1'b0;
            q_base <= (q_base == QAddrW'(QBaseLast)) ? '0 : q_base + QAddrW'(Ports);
            r_base <= (r_base == RAddrW'(RBaseLast)) ? '0 : r_base + RAddrW'(Layers);
          end
        end
      endcase
    end
  end

  // token

  always_ff @(posedge clk) begin
    if (take_header) begin
      out_token <= '0;
      out_token.job <= qr_word.header.job;
      out_token.exponent <= qr_word.header.exponent;
      out_token.sigma <= qr_word.header.sigma;
      out_token.singular <= singular;
      // perm stays whole, because an LMMSE group record carries it as received
      out_token.perm <= qr_word.header.perm;
      for (int k = 0; k < Layers; k++) begin
        if (header_live[k]) begin
          out_token.inv_r_mant[k] <= qr_word.header.inv_r_mant[k];
          out_token.inv_r_exp[k]  <= qr_word.header.inv_r_exp[k];
        end
      end
    end
  end

  // R and Q rows, entries at or above L cleared

  logic [QWordW-1:0] live_word;

  always_comb begin
    for (int col = 0; col < Layers; col++) begin
      live_word[col*2*QrW+:2*QrW] = live_column[col] ? qr_word.data[col] : '0;
    end
  end

  assign r_we = take_r;
  assign r_waddr = r_base + RAddrW'(r_row);
  assign r_wdata = live_word;
  assign q_we = take_q;
  assign q_waddr = q_base + QAddrW'(port);
  assign q_wdata = live_word;

  // kappa row of the Q word in the lanes

  part_t kappa_re   [Layers];
  part_t kappa_im   [Layers];
  pair_t kappa_plus [Layers];
  pair_t kappa_minus[Layers];

  // the sums of the three-product form are taken here, so that no adder sits before a multiplier
  always_ff @(posedge clk) begin
    if (take_q) begin
      for (int col = 0; col < Layers; col++) begin
        part_t value_re;
        part_t value_im;
        value_re = live_column[col] ? qr_word.data[col][QrW-1:0] : '0;
        value_im = live_column[col] ? qr_word.data[col][2*QrW-1:QrW] : '0;
        kappa_re[col]    <= value_re;
        kappa_im[col]    <= value_im;
        kappa_plus[col]  <= SumPartW'(value_re) + SumPartW'(value_im);
        kappa_minus[col] <= SumPartW'(value_re) - SumPartW'(value_im);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      phase <= '0;
      word_first <= 1'b0;
      tag_valid <= '0;
    end else begin
      if (take_q) begin
        busy <= 1'b1;
        phase <= '0;
        word_first <= port == '0;
      end else if (busy) begin
        if (phase_done) begin
          busy <= 1'b0;
        end else begin
          phase <= phase + 1'b1;
        end
      end
      tag_valid <= {tag_valid[0], busy};
    end
  end

  always_ff @(posedge clk) begin
    tag_phase[0] <= phase;
    tag_phase[1] <= tag_phase[0];
    tag_first <= {tag_first[0], word_first};
  end

  // Gram lanes, conj(kappa_a) kappa_b for the entries of one phase, from three real products:
  // re = ar br + ai bi and im = (ar - ai) (br + bi) - ar br + ai bi

  sum_t gram_re[Entries];
  sum_t gram_im[Entries];

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    part_t                  col_re     [Phases];
    part_t                  col_im     [Phases];
    pair_t                  col_plus   [Phases];
    part_t                  row_re     [Phases];
    part_t                  row_im     [Phases];
    pair_t                  row_minus  [Phases];
    sum_t                   held_re    [Phases];
    sum_t                   held_im    [Phases];
    logic  [     2*QrW-1:0] real_part;
    logic  [     2*QrW-1:0] imag_part;
    logic  [2*SumPartW-1:0] cross_part;
    sum_t                   sum_re;
    sum_t                   sum_im;

    for (genvar step = 0; step < Phases; step++) begin : g_step
      localparam int Entry = step * Lanes + lane;
      if (Entry < Entries) begin : g_entry
        assign row_re[step]    = kappa_re[entry_row(Entry)];
        assign row_im[step]    = kappa_im[entry_row(Entry)];
        assign row_minus[step] = kappa_minus[entry_row(Entry)];
        assign col_re[step]    = kappa_re[entry_col(Entry)];
        assign col_im[step]    = kappa_im[entry_col(Entry)];
        assign col_plus[step]  = kappa_plus[entry_col(Entry)];
        assign held_re[step]   = gram_re[Entry];
        assign held_im[step]   = gram_im[Entry];
      end else begin : g_spare
        assign row_re[step]    = '0;
        assign row_im[step]    = '0;
        assign row_minus[step] = '0;
        assign col_re[step]    = '0;
        assign col_im[step]    = '0;
        assign col_plus[step]  = '0;
        assign held_re[step]   = '0;
        assign held_im[step]   = '0;
      end
    end

    ilm_order_mult #(
        .AW     (QrW),
        .BW     (QrW),
        .ASigned(1'b1),
        .BSigned(1'b1),
        .SliceW (QrW / 2)
    ) u_real (
        .clk   (clk),
        .a     (row_re[phase]),
        .b     (col_re[phase]),
        .addend('0),
        .p     (real_part)
    );

    ilm_order_mult #(
        .AW     (QrW),
        .BW     (QrW),
        .ASigned(1'b1),
        .BSigned(1'b1),
        .SliceW (QrW / 2)
    ) u_imag (
        .clk   (clk),
        .a     (row_im[phase]),
        .b     (col_im[phase]),
        .addend('0),
        .p     (imag_part)
    );

    ilm_order_mult #(
        .AW     (SumPartW),
        .BW     (SumPartW),
        .ASigned(1'b1),
        .BSigned(1'b1),
        .SliceW ((SumPartW + 1) / 2)
    ) u_cross (
        .clk   (clk),
        .a     (row_minus[phase]),
        .b     (col_plus[phase]),
        .addend('0),
        .p     (cross_part)
    );

    // the first Q word of a job starts every sum afresh
    assign sum_re = (tag_first[1] ? '0 : held_re[tag_phase[1]]) + GramW'($signed(
        real_part
    )) + GramW'($signed(
        imag_part
    ));
    assign sum_im = (tag_first[1] ? '0 : held_im[tag_phase[1]]) + GramW'($signed(
        cross_part
    )) - GramW'($signed(
        real_part
    )) + GramW'($signed(
        imag_part
    ));

    for (genvar step = 0; step < Phases; step++) begin : g_accumulate
      localparam int Entry = step * Lanes + lane;
      if (Entry < Entries) begin : g_entry
        always_ff @(posedge clk) begin
          if (tag_valid[1] && tag_phase[1] == PhaseW'(step)) begin
            gram_re[Entry] <= sum_re;
            gram_im[Entry] <= sum_im;
          end
        end
      end
    end
  end

  // Gram rows, zero left of the diagonal and at or above L

  assign gram_we = state == FILL_WRITE;
  assign gram_waddr = r_base + RAddrW'(gram_row);

  always_comb begin
    gram_wdata = '0;
    for (int col = 0; col < Layers; col++) begin
      for (int row = 0; row <= col; row++) begin
        if (gram_row == RowW'(row) && live_column[col]) begin
          gram_wdata[col*2*GramW+:2*GramW] = {
            gram_im[entry_of(row, col)], gram_re[entry_of(row, col)]
          };
        end
      end
    end
  end

`ifndef SYNTHESIS
  ilm_order_fill_header_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_header |-> qr_word.kind == ILM_QRW_HEADER);

  ilm_order_fill_layers :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_header |-> qr_word.header.job.layers != '0
      && 32'(qr_word.header.job.layers) <= Layers);

  ilm_order_fill_r_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_r |-> qr_word.kind == ILM_QRW_R && 32'(qr_word.row) == 32'(r_row) && !qr_word.last);

  ilm_order_fill_q_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_q |-> qr_word.kind == ILM_QRW_Q && 32'(qr_word.row) == 32'(port)
      && qr_word.last == last_port);

  ilm_order_fill_lanes_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      state != FILL_Q && state != FILL_DRAIN |-> !busy && tag_valid == '0);

  ilm_order_fill_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_token
  ));
`endif

endmodule
