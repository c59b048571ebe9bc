module ilm_order_filter_phi
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    localparam int unsigned Layers = Cfg.layers,
    localparam int unsigned LayerCntW = layer_cnt_w(Cfg),
    localparam int unsigned Ports = Cfg.ports,
    localparam int unsigned Lanes = Cfg.order_filter_lanes,
    localparam int unsigned Cols = (Lanes < Layers) ? Lanes : Layers,
    localparam int unsigned Rows = Lanes / Cols,
    localparam int unsigned Passes = (Layers + Rows - 1) / Rows,
    localparam int unsigned Group = (Lanes < ws_entries(Cfg)) ? Lanes : ws_entries(Cfg),
    localparam int unsigned PortGroups = Ports / Group,
    localparam int unsigned SlotWords = Passes * PortGroups,
    localparam int unsigned PhiAddrW = $clog2(2 * SlotWords),
    localparam int unsigned PhiW = 33,
    localparam int unsigned PhiWordW = Group * 2 * PhiW,
    localparam int unsigned MsbW = 6,
    localparam int unsigned TopW = 12,
    localparam int unsigned StageAddrW = $clog2(OrderStageSlots * Layers),
    localparam int unsigned QAddrW = $clog2(OrderQSlots * Ports),
    localparam int unsigned QWordW = Layers * 2 * QrW,
    localparam int unsigned LendAW = 33,
    localparam int unsigned LendRoundedW = LendAW + OrderGainW + 1 - 24
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic                                    start,
    input logic [ LayerCntW-1:0]                   layers,
    input logic [    Layers-1:0]                   row_live,
    input logic [    Layers-1:0][  OrderGainW-1:0] row_gain,
    input logic [    Layers-1:0][OrderRowExpW-1:0] row_exp,
    input logic [StageAddrW-1:0]                   stage_base,
    input logic [    QAddrW-1:0]                   q_base,
    input logic                                    slot,

    output logic                  stage_re,
    output logic [StageAddrW-1:0] stage_raddr,
    input  logic [    QWordW-1:0] stage_rdata,
    output logic                  q_re,
    output logic [    QAddrW-1:0] q_raddr,
    input  logic [    QWordW-1:0] q_rdata,

    output logic [    Rows-1:0]               phi_we,
    output logic [PhiAddrW-1:0]               phi_waddr,
    output logic [    Rows-1:0][PhiWordW-1:0] phi_wdata,

    output logic                   top_any,
    output logic signed [TopW-1:0] top_exp,
    output logic                   done,

    // eta's products through the gain multiplier, which only a configuration with one uses
    output logic                           lend_free,
    // verilator lint_off UNUSEDSIGNAL
    input  logic                           borrow,
    input  logic signed [      LendAW-1:0] borrow_a,
    input  logic        [  OrderGainW-1:0] borrow_b,
    // verilator lint_on UNUSEDSIGNAL
    output logic signed [LendRoundedW-1:0] borrow_p
);

  localparam int unsigned RowBits = $clog2(Rows);
  localparam int unsigned IndexW = $clog2(Layers);
  localparam int unsigned ColBits = $clog2(Cols);
  localparam int unsigned GroupBits = $clog2(Group);
  localparam int unsigned Chunks = Layers / Cols;
  localparam int unsigned PassW = (Passes > 1) ? $clog2(Passes) : 1;
  localparam int unsigned LoadW = $clog2(Rows + 1);
  localparam int unsigned PortW = $clog2(Ports);
  localparam int unsigned ChunkW = (Chunks > 1) ? $clog2(Chunks) : 1;
  localparam int unsigned TreeLevels = ColBits;
  localparam int unsigned SumW = QrW + 1;
  localparam int unsigned ProdW = QrW + SumW;
  localparam int unsigned AccW = 2 * QrW + 1 + $clog2(Layers);
  localparam int unsigned VW = AccW - 23;
  localparam int unsigned GainOpW = OrderGainW + 1;
  localparam int unsigned ScaledW = VW + GainOpW;
  localparam int unsigned PhiDropW = 20;
  localparam int unsigned RoundedW = ScaledW - PhiDropW;
  localparam int unsigned GainSliceW = (OrderGainW + 1) / 2;
  // positions in the item delay line, counted from the cycle after the q read
  localparam int unsigned AtMult = 1;
  localparam int unsigned AtTree = AtMult + 3;
  localparam int unsigned AtSum = AtTree + TreeLevels;
  localparam int unsigned AtAcc = AtSum + 1;
  localparam int unsigned AtV = AtAcc + 1;
  // With fewer columns than layers a port takes at least two cycles, so one gain multiplier per
  // row takes the real part and then the imaginary part.
  localparam bit GainShared = Cols < Layers;
  localparam int unsigned GainMults = GainShared ? 1 : 2;
  localparam int unsigned AtScaled = AtV + 2;
  localparam int unsigned AtPhi = AtScaled + 1 + (GainShared ? 1 : 0);
  localparam int unsigned AtMsb = AtPhi + 1;
  localparam int unsigned AtTop = AtMsb + 1;
  localparam int unsigned Depth = AtTop + 1;
  // With one gain multiplier eta borrows it in the cycles phi leaves free. An eta item issued in
  // cycle t presents its operands in cycles t + 2 and t + 5 and writes its word in cycle t + 8,
  // to the RAM that holds the phi words.
  localparam bit Lend = GainShared;
  localparam int unsigned BorrowFirst = 2;
  localparam int unsigned BorrowSecond = 5;
  localparam int unsigned BorrowStore = 8;
  localparam int unsigned LendPW = LendAW + OrderGainW + 1;
  localparam int unsigned LendDropW = LendPW - LendRoundedW;

  typedef logic signed [QrW-1:0] part_t;

  typedef struct packed {
    logic              valid;
    logic [PassW-1:0]  pass;
    logic [PortW-1:0]  port;
    logic [ChunkW-1:0] chunk;
    logic              first;
    logic              last;
    logic              final_item;
  } item_t;

  // program of the job

  logic                 running;
  logic [    PassW-1:0] pass;
  logic [    LoadW-1:0] load;
  logic [    PortW-1:0] port;
  logic [   ChunkW-1:0] chunk;
  logic [    PassW-1:0] last_pass;
  logic [   ChunkW-1:0] last_chunk;
  logic [LayerCntW-1:0] live_layers;
  logic                 read_row;
  logic                 read_q;
  logic                 pass_end;
  logic                 job_end;

  assign read_row = running && 32'(load) < Rows;
  assign read_q   = running && 32'(load) + 1 >= Rows;
  assign pass_end = read_q && chunk == last_chunk && port == PortW'(Ports - 1);
  assign job_end  = pass_end && pass == last_pass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      pass <= '0;
      load <= '0;
      port <= '0;
      chunk <= '0;
      last_pass <= '0;
      last_chunk <= '0;
      live_layers <= '0;
    end else begin
      if (start) begin
        running <= layers != '0;
        pass <= '0;
        load <= '0;
        port <= '0;
        chunk <= '0;
        last_pass <= PassW'((32'(layers) + Rows - 1) >> RowBits) - 1'b1;
        last_chunk <= ChunkW'((32'(layers) + Cols - 1) >> ColBits) - 1'b1;
        if (GainShared && 32'(layers) <= Cols) begin
          last_chunk <= ChunkW'(1);
        end
        live_layers <= layers;
      end else if (running) begin
        if (read_row) begin
          load <= load + 1'b1;
        end
        if (read_q) begin
          chunk <= chunk + 1'b1;
          if (chunk == last_chunk) begin
            chunk <= '0;
            port  <= port + 1'b1;
          end
          if (pass_end) begin
            port <= '0;
            pass <= pass + 1'b1;
            load <= '0;
          end
          if (job_end) begin
            running <= 1'b0;
          end
        end
      end
    end
  end

  assign stage_re = read_row;
  assign stage_raddr = stage_base + StageAddrW'(32'(pass) * Rows + 32'(load));
  assign q_re = read_q;
  assign q_raddr = q_base + QAddrW'(port);

  // item delay line

  item_t item[Depth];
  item_t issued;

  always_comb begin
    issued = '0;
    issued.valid = read_q;
    issued.pass = pass;
    issued.port = port;
    issued.chunk = chunk;
    issued.first = chunk == '0;
    issued.last = chunk == last_chunk;
    issued.final_item = job_end;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < Depth; stage++) begin
        item[stage] <= '0;
      end
    end else begin
      item[0] <= issued;
      for (int stage = 1; stage < Depth; stage++) begin
        item[stage] <= item[stage-1];
      end
    end
  end

  // filter rows of the pass

  typedef logic signed [SumW-1:0] sum_t;

  logic              load_valid;
  logic  [LoadW-1:0] load_index;
  part_t             row_part   [Rows][Layers] [2];
  sum_t              row_sum    [Rows][Layers];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid <= 1'b0;
    end else begin
      load_valid <= read_row;
    end
  end

  always_ff @(posedge clk) begin
    load_index <= load;
    if (load_valid) begin
      for (int row = 0; row < Rows; row++) begin
        if (32'(load_index) == row) begin
          for (int col = 0; col < Layers; col++) begin
            row_part[row][col][0] <= stage_rdata[col*2*QrW+:QrW];
            row_part[row][col][1] <= stage_rdata[col*2*QrW+QrW+:QrW];
            row_sum[row][col] <= SumW'($signed(
                stage_rdata[col*2*QrW+:QrW]
            )) + SumW'($signed(
                stage_rdata[col*2*QrW+QrW+:QrW]
            ));
          end
        end
      end
    end
  end

  // Q1 entries of the chunk, zero at or above L, with the two sums the lanes take

  part_t k_part[Cols];
  sum_t  q_diff[Cols];
  sum_t  q_sum [Cols];

  always_ff @(posedge clk) begin
    for (int col = 0; col < Cols; col++) begin
      int column;
      part_t k_re;
      part_t k_im;
      column = 32'(item[0].chunk) * Cols + col;
      k_re   = '0;
      k_im   = '0;
      if (column < 32'(live_layers)) begin
        k_re = q_rdata[column*2*QrW+:QrW];
        k_im = q_rdata[column*2*QrW+QrW+:QrW];
      end
      k_part[col] <= k_re;
      q_diff[col] <= SumW'(k_re) - SumW'(k_im);
      q_sum[col]  <= SumW'(k_re) + SumW'(k_im);
    end
  end

  // Lanes: a conj(k) from three products, with k1 = k_re (a_re + a_im), k2 = a_re (k_re + k_im)
  // and k3 = a_im (k_re - k_im), so that Re = k1 - k3 and Im = k1 - k2. Each sum takes 25 bits,
  // which -(k_re + k_im) would not.

  logic signed [ProdW-1:0] prod_sum[Rows][Cols];
  logic signed [ProdW-1:0] prod_re [Rows][Cols];
  logic signed [ProdW-1:0] prod_im [Rows][Cols];

  for (genvar row = 0; row < Rows; row++) begin : g_row
    for (genvar col = 0; col < Cols; col++) begin : g_col
      part_t a_re;
      part_t a_im;
      sum_t  a_sum;

      assign a_re  = row_part[row][32'(item[AtMult].chunk)*Cols+col][0];
      assign a_im  = row_part[row][32'(item[AtMult].chunk)*Cols+col][1];
      assign a_sum = row_sum[row][32'(item[AtMult].chunk)*Cols+col];

      ilm_order_mult #(
          .AW     (SumW),
          .BW     (QrW),
          .ASigned(1'b1),
          .BSigned(1'b1)
      ) u_sum (
          .clk   (clk),
          .a     (a_sum),
          .b     (k_part[col]),
          .addend('0),
          .p     (prod_sum[row][col])
      );

      ilm_order_mult #(
          .AW     (SumW),
          .BW     (QrW),
          .ASigned(1'b1),
          .BSigned(1'b1)
      ) u_re (
          .clk   (clk),
          .a     (q_sum[col]),
          .b     (a_re),
          .addend('0),
          .p     (prod_re[row][col])
      );

      ilm_order_mult #(
          .AW     (SumW),
          .BW     (QrW),
          .ASigned(1'b1),
          .BSigned(1'b1)
      ) u_im (
          .clk   (clk),
          .a     (q_diff[col]),
          .b     (a_im),
          .addend('0),
          .p     (prod_im[row][col])
      );
    end
  end

  // sum over the columns of the chunk, one adder level a cycle

  logic signed [AccW-1:0] tree[Rows][TreeLevels+1][Cols][2];

  always_ff @(posedge clk) begin
    for (int row = 0; row < Rows; row++) begin
      for (int col = 0; col < Cols; col++) begin
        tree[row][0][col][0] <= AccW'(prod_sum[row][col]) - AccW'(prod_im[row][col]);
        tree[row][0][col][1] <= AccW'(prod_sum[row][col]) - AccW'(prod_re[row][col]);
      end
      for (int level = 1; level <= TreeLevels; level++) begin
        for (int node = 0; node < (Cols >> level); node++) begin
          for (int part = 0; part < 2; part++) begin
            tree[row][level][node][part] <= tree[row][level-1][2*node][part]
                + tree[row][level-1][2*node+1][part];
          end
        end
      end
    end
  end

  // sum over the chunks, then v = rnd(acc, 23)

  logic signed [AccW-1:0] acc[Rows][2];
  logic signed [VW-1:0] v[Rows][2];
  logic [OrderGainW-1:0] gain[Rows];

  always_ff @(posedge clk) begin
    if (item[AtSum].valid) begin
      for (int row = 0; row < Rows; row++) begin
        for (int part = 0; part < 2; part++) begin
          acc[row][part] <= (item[AtSum].first ? '0 : acc[row][part]) + tree[row][TreeLevels][0][part];
        end
      end
    end
    if (item[AtAcc].valid && item[AtAcc].last) begin
      for (int row = 0; row < Rows; row++) begin
        for (int part = 0; part < 2; part++) begin
          v[row][part] <= VW'((acc[row][part] + AccW'(1 << 22)) >>> 23);
        end
        gain[row] <= row_gain[32'(item[AtAcc].pass)*Rows+row];
      end
    end
  end

  // phi = rnd(v g, 20), with the rounding constant as the multiplier's addend

  logic signed [RoundedW-1:0] rounded[Rows][GainMults];
  logic signed [PhiW-1:0] phi[Rows][2];

  for (genvar row = 0; row < Rows; row++) begin : g_gain
    for (genvar mult = 0; mult < GainMults; mult++) begin : g_mult
      logic signed [VW-1:0] operand;

      if (GainShared) begin : g_shared
        assign operand = (item[AtV].valid && item[AtV].last) ? v[row][0] : v[row][1];
      end else begin : g_own
        assign operand = v[row][mult];
      end

      if (Lend && row == 0 && mult == 0) begin : g_lend
        logic signed [         LendAW-1:0] lend_a;
        logic        [     OrderGainW-1:0] lend_b;
        logic        [         LendPW-1:0] lend_addend;
        logic signed [LendPW-PhiDropW-1:0] lend_p;
        logic                              gain_use    [BorrowSecond+1];

        // phi's own use of the multiplier, now and in the cycles ahead
        for (genvar ahead = 0; ahead <= BorrowSecond; ahead++) begin : g_plan
          assign gain_use[ahead] = item[AtV-ahead].valid && item[AtV-ahead].last
              || item[AtV+1-ahead].valid && item[AtV+1-ahead].last;
        end

        // eta rounds by 24 bits, phi by 20, and the last four come off the shared result
        assign lend_a = borrow ? borrow_a : LendAW'(operand);
        assign lend_b = borrow ? borrow_b : gain[row];
        assign lend_addend = LendPW'(1) << (borrow ? LendDropW - 1 : PhiDropW - 1);

        ilm_order_mult #(
            .AW     (LendAW),
            .BW     (OrderGainW),
            .ASigned(1'b1),
            .BSigned(1'b0),
            .PW     (LendPW),
            .DropW  (PhiDropW),
            .SliceW (GainSliceW)
        ) u_gain (
            .clk   (clk),
            .a     (lend_a),
            .b     (lend_b),
            .addend(lend_addend),
            .p     (lend_p)
        );

        assign rounded[row][mult] = RoundedW'(lend_p);
        assign borrow_p = LendRoundedW'(lend_p >>> (LendDropW - PhiDropW));
        assign lend_free = !gain_use[BorrowFirst] && !gain_use[BorrowSecond]
            && !(item[AtPhi-BorrowStore].valid && item[AtPhi-BorrowStore].last);

`ifndef SYNTHESIS
        ilm_order_filter_phi_lend_free :
        assert property (@(posedge clk) disable iff (!rst_n) !(borrow && gain_use[0]));
`endif
      end else begin : g_own_mult
        ilm_order_mult #(
            .AW     (VW),
            .BW     (OrderGainW),
            .ASigned(1'b1),
            .BSigned(1'b0),
            .PW     (ScaledW),
            .DropW  (PhiDropW),
            .SliceW (GainSliceW)
        ) u_gain (
            .clk   (clk),
            .a     (operand),
            .b     (gain[row]),
            .addend(ScaledW'(1 << (PhiDropW - 1))),
            .p     (rounded[row][mult])
        );
      end
    end
  end

  if (!Lend) begin : g_no_lend
    assign lend_free = 1'b1;
    assign borrow_p  = '0;
  end

  always_ff @(posedge clk) begin
    for (int row = 0; row < Rows; row++) begin
      if (GainShared) begin
        if (item[AtScaled].valid && item[AtScaled].last) begin
          phi[row][0] <= PhiW'(rounded[row][0]);
        end
        if (item[AtScaled+1].valid && item[AtScaled+1].last) begin
          phi[row][1] <= PhiW'(rounded[row][0]);
        end
      end else begin
        for (int part = 0; part < 2; part++) begin
          phi[row][part] <= PhiW'(rounded[row][part]);
        end
      end
    end
  end

  // phi words, Group ports of one row each

  logic [PortW-1:0] phi_port;
  logic [31:0] phi_place;
  logic [PhiAddrW-1:0] slot_base;

  assign phi_port  = item[AtPhi].port;
  assign phi_place = 32'(phi_port) & (Group - 1);
  assign slot_base = slot ? PhiAddrW'(SlotWords) : '0;

  always_comb begin
    for (int row = 0; row < Rows; row++) begin
      phi_we[row] = item[AtPhi].valid && item[AtPhi].last && phi_place == Group - 1;
    end
    phi_waddr = slot_base + PhiAddrW'(32'(item[AtPhi].pass) * PortGroups
        + (32'(phi_port) >> GroupBits));
  end

  if (Group > 1) begin : g_staging
    logic [Group-2:0][2*PhiW-1:0] staging[Rows];

    always_ff @(posedge clk) begin
      if (item[AtPhi].valid && item[AtPhi].last) begin
        for (int row = 0; row < Rows; row++) begin
          for (int index = 0; index < Group - 1; index++) begin
            if (phi_place == index) begin
              staging[row][index] <= {phi[row][1], phi[row][0]};
            end
          end
        end
      end
    end

    always_comb begin
      for (int row = 0; row < Rows; row++) begin
        phi_wdata[row] = {phi[row][1], phi[row][0], staging[row]};
      end
    end
  end else begin : g_direct
    always_comb begin
      for (int row = 0; row < Rows; row++) begin
        phi_wdata[row] = {phi[row][1], phi[row][0]};
      end
    end
  end

  // filter shift: the largest floor(log2 m_r) + c_r over live rows, where the highest bit of the
  // OR of a row's magnitudes is that of its largest part

  logic [PhiW-1:0] row_or[Rows];
  logic [PhiW-1:0] row_magnitudes[Rows];
  logic [MsbW-1:0] row_msb[Rows];
  logic [Rows-1:0] candidate_ok;
  logic signed [TopW-1:0] candidate[Rows];

  for (genvar row = 0; row < Rows; row++) begin : g_msb
    ilm_order_filter_msb #(
        .W   (PhiW),
        .MsbW(MsbW)
    ) u_msb (
        .first     (phi[row][0]),
        .second    (phi[row][1]),
        .magnitudes(row_magnitudes[row]),
        .value     (row_or[row]),
        .index     (row_msb[row])
    );
  end

  always_ff @(posedge clk) begin
    if (item[AtPhi].valid && item[AtPhi].last) begin
      for (int row = 0; row < Rows; row++) begin
        row_or[row] <= (phi_port == '0 ? '0 : row_or[row]) | row_magnitudes[row];
      end
    end
    for (int row = 0; row < Rows; row++) begin
      candidate[row] <= TopW'(row_msb[row]) +
          TopW'($signed(row_exp[IndexW'(32'(item[AtMsb].pass)*Rows+row)]));
    end
  end

  // largest candidate exponent so far
  logic                   best_any;
  logic signed [TopW-1:0] best_exp;

  always_comb begin
    best_any = top_any;
    best_exp = top_exp;
    for (int row = 0; row < Rows; row++) begin
      if (candidate_ok[row] && (!best_any || candidate[row] > best_exp)) begin
        best_any = 1'b1;
        best_exp = candidate[row];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_ok <= '0;
      top_any <= 1'b0;
      top_exp <= '0;
      done <= 1'b0;
    end else begin
      for (int row = 0; row < Rows; row++) begin
        candidate_ok[row] <= item[AtMsb].valid && item[AtMsb].last
            && item[AtMsb].port == PortW'(Ports - 1)
            && 32'(item[AtMsb].pass) * Rows + row < 32'(live_layers)
            && row_live[IndexW'(32'(item[AtMsb].pass)*Rows+row)] && row_or[row] != '0;
      end
      if (start) begin
        top_any <= 1'b0;
        top_exp <= '0;
      end else begin
        top_any <= best_any;
        top_exp <= best_exp;
      end
      done <= (start && layers == '0) || (item[AtTop].valid && item[AtTop].final_item);
    end
  end

  // assertions

`ifndef SYNTHESIS
  ilm_order_filter_phi_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !running);

  for (genvar row = 0; row < Rows; row++) begin : g_check
    for (genvar mult = 0; mult < GainMults; mult++) begin : g_check_mult
      ilm_order_filter_phi_fits :
      assert property (@(posedge clk) disable iff (!rst_n)
          item[AtScaled].valid && item[AtScaled].last
          || GainShared && item[AtScaled+1].valid && item[AtScaled+1].last |->
          rounded[row][mult] == RoundedW'(PhiW'(rounded[row][mult])));
    end
  end

  if (GainShared) begin : g_check_shared
    ilm_order_filter_phi_gain_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(item[AtV].valid && item[AtV].last && item[AtV+1].valid && item[AtV+1].last));
  end
`endif

endmodule
