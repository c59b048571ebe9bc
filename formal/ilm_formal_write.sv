// ILM_FORMAL_STEPS with one ILM_FORMAL_STEP_<step> proves that step's contracts on its RTL, with
// the other steps cut away. Without them the proof assumes every contract and proves the write
// order. The simulation asserts everything on the real unit.
`ifndef FORMAL
`define ILM_FORMAL_STEP_FILL
`define ILM_FORMAL_STEP_FRONT
`define ILM_FORMAL_STEP_SELECT
`define ILM_FORMAL_STEP_SORT
`define ILM_FORMAL_STEP_FILTER
`endif

`include "ilm_typedef.svh"

module ilm_formal_write
  import ilm_pkg::*;
  import ilm_formal_pkg::*;
(
    input  logic                                         clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input  logic                                         rst_n,
    // verilator lint_on SYNCASYNCNET
    // the stimulus is padded to whole 32-bit words for the simulation driver
    // verilator lint_off UNUSEDSIGNAL
    input  logic                 [WriteStimWords*32-1:0] stim_bits,
    // verilator lint_on UNUSEDSIGNAL
    output ilm_formal_activity_t                         activity
);

  localparam ilm_cfg_t Cfg = FormalOrderCfg;

  `ILM_TYPEDEF_ALL(Cfg)

  localparam int unsigned LayerW = layer_w(Cfg);
  localparam int unsigned LayerCntW = layer_cnt_w(Cfg);
  localparam int unsigned WeightIncW = weight_inc_w(Cfg);
  localparam int unsigned Layers = Cfg.layers;
  localparam int unsigned Ports = Cfg.ports;
  localparam int unsigned RefDepth = 16;
  localparam int unsigned RefW = $clog2(RefDepth);
  localparam int unsigned PosW = RefW + 1;
  // The filter computes one job while it issues the words of the job before, and its output
  // queue can still hold words of the jobs before that. The contract allows one job per queue
  // entry on top of those two, so that its proof need not count words. QueueDepth
  // repeats the depth of the queue in ilm_order_filter_out, which the filter lemma checks.
  localparam int unsigned FilterGroup = (Cfg.order_filter_lanes < ws_entries(Cfg))
      ? Cfg.order_filter_lanes : ws_entries(Cfg);
  localparam int unsigned FilterSubSteps = ws_entries(Cfg) / FilterGroup;
  localparam int unsigned QueueDepth = (FilterSubSteps >= 4) ? 1
      : (4 + FilterSubSteps - 1) / FilterSubSteps + 1;
  localparam int unsigned FilterJobs = QueueDepth + 2;
  localparam int unsigned TokenW = $bits(ilm_order_token_t);
  localparam int unsigned JobW = $bits(ilm_job_t);
  localparam int unsigned WriteW = $bits(ilm_ws_write_t);

`ifdef FORMAL
  localparam bit Formal = 1'b1;
`else
  localparam bit Formal = 1'b0;
`endif
`ifdef ILM_FORMAL_STEPS
  localparam bit Steps = 1'b1;
`else
  localparam bit Steps = 1'b0;
`endif
`ifdef ILM_FORMAL_NO_SLOTS
  localparam bit CheckSlots = 1'b0;
`else
  localparam bit CheckSlots = 1'b1;
`endif
`ifdef ILM_FORMAL_STEP_FILL
  localparam bit ProveFill = 1'b1;
`else
  localparam bit ProveFill = 1'b0;
`endif
`ifdef ILM_FORMAL_STEP_FRONT
  localparam bit ProveFront = 1'b1;
`else
  localparam bit ProveFront = 1'b0;
`endif
`ifdef ILM_FORMAL_STEP_SELECT
  localparam bit ProveSelect = 1'b1;
`else
  localparam bit ProveSelect = 1'b0;
`endif
`ifdef ILM_FORMAL_STEP_SORT
  localparam bit ProveSort = 1'b1;
`else
  localparam bit ProveSort = 1'b0;
`endif
`ifdef ILM_FORMAL_STEP_FILTER
  localparam bit ProveFilter = 1'b1;
`else
  localparam bit ProveFilter = 1'b0;
`endif

  // verilator lint_off UNUSEDSIGNAL
  ilm_formal_write_stim_t stim;
  // verilator lint_on UNUSEDSIGNAL

  assign stim = stim_bits[WriteStimW-1:0];

  // QR results: whole jobs as ilm_qr_out sends them, the header, one R row per layer, then the
  // Q rows, each word held until taken

  logic                         qr_valid;
  logic                         qr_ready;
  ilm_qr_word_t                 qr_word;
  logic                         job_open;
  logic                         word_held;
  ilm_qr_word_t                 held_word;
  logic         [          5:0] next_row;
  logic         [LayerCntW-1:0] job_layers;
  ilm_qr_word_t                 fresh_word;

  always_comb begin
    fresh_word = stim.word;
    fresh_word.last = 1'b0;
    if (!job_open) begin
      fresh_word.kind = ILM_QRW_HEADER;
      fresh_word.row = '0;
      fresh_word.header.job.layers = LayerCntW'(stim.layers) + 1'b1;
`ifndef FORMAL
      // the simulation folds the header to legal values and a permuted layer order
      fresh_word.header.job.mode = (stim.mode == 2'd3) ? ILM_MODE_CHASE : stim.mode;
      fresh_word.header.job.list_size = 4'(stim.list_size) + 1'b1;
      // small exponents and a nonzero noise level in three jobs of four, so that most jobs run
      // the steps' arithmetic rather than the singular path
      if (stim.perm != 2'd0) begin
        fresh_word.header.sigma[QrW-1] = 1'b1;
        for (int layer = 0; layer < Layers; layer++) begin
          fresh_word.header.inv_r_exp[layer] = ExpW'(fresh_word.header.inv_r_exp[layer][3:0]);
        end
      end
      for (int position = 0; position < Layers; position++) begin
        fresh_word.header.perm[position] = LayerW'(position);
        if (stim.layers == 2'd3 && position < Layers) begin
          fresh_word.header.perm[position] = LayerW'(position) ^ LayerW'(stim.perm);
        end
      end
`endif
    end else if (next_row < 6'(job_layers)) begin
      fresh_word.kind = ILM_QRW_R;
      fresh_word.row  = next_row;
    end else begin
      fresh_word.kind = ILM_QRW_Q;
      fresh_word.row  = next_row - 6'(job_layers);
      fresh_word.last = fresh_word.row == 6'(Ports - 1);
    end
  end

  assign qr_valid = word_held || stim.offer;
  assign qr_word  = word_held ? held_word : fresh_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open   <= 1'b0;
      word_held  <= 1'b0;
      next_row   <= '0;
      job_layers <= '0;
    end else begin
      word_held <= qr_valid && !qr_ready;
      if (qr_valid && qr_ready) begin
        if (qr_word.kind == ILM_QRW_HEADER) begin
          job_open   <= 1'b1;
          next_row   <= '0;
          job_layers <= qr_word.header.job.layers;
        end else begin
          job_open <= !qr_word.last;
          next_row <= next_row + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    held_word <= qr_word;
  end

  // the unit under proof

  logic                           ws_write_valid;
  logic                           ws_write_ready;
  // verilator lint_off UNUSEDSIGNAL
  ilm_ws_write_t                  ws_write;
  logic          [WeightIncW-1:0] sat_inc;
  // verilator lint_on UNUSEDSIGNAL

  assign ws_write_ready = stim.ready != '0;

  ilm_order #(
      .Cfg        (Cfg),
      .QrWordT    (ilm_qr_word_t),
      .WsWriteT   (ilm_ws_write_t),
      .OrderTokenT(ilm_order_token_t),
      .GroupRecT  (ilm_group_rec_t)
  ) u_order (
      .clk           (clk),
      .rst_n         (rst_n),
      .qr_valid      (qr_valid),
      .qr_ready      (qr_ready),
      .qr_word       (qr_word),
      .ws_write_valid(ws_write_valid),
      .ws_write_ready(ws_write_ready),
      .ws_write      (ws_write),
      .sat_inc       (sat_inc)
  );

  // tokens without the fields a step sets

  function automatic ilm_order_token_t front_keep(ilm_order_token_t token);
    ilm_order_token_t kept;
    kept = token;
    kept.row_h = '0;
    kept.row_mu = '0;
    return kept;
  endfunction

  function automatic ilm_order_token_t select_keep(ilm_order_token_t token);
    ilm_order_token_t kept;
    kept = token;
    kept.first_valid = '0;
    kept.first = '0;
    return kept;
  endfunction

  function automatic ilm_order_token_t sort_keep(ilm_order_token_t token);
    ilm_order_token_t kept;
    kept = token;
    kept.pivot = '0;
    kept.row_live = '0;
    kept.row_layer = '0;
    kept.row_gain = '0;
    kept.row_exp = '0;
    kept.w_mant = '0;
    kept.w_shift = '0;
    kept.v_mant = '0;
    kept.v_shift = '0;
    kept.fb_gain = '0;
    kept.fb_exp = '0;
    return kept;
  endfunction

  // step contracts

  // The own fields of the front (row_h, row_mu) and of the post-sort come from datapaths that
  // their proofs cut away, so their stable outputs are checked on the fields they pass only. Each contract is assumed where its step is cut away and asserted where the step is proved.
  // A step proof keeps only its own contract, so that no step is proved from another's.
  logic                                          fill_take;
  logic                                          front_take;
  logic                                          select_take;
  logic                                          sort_take;
  logic                                          filter_take;
  logic                                          fill_held;
  logic                                          front_held;
  logic                                          select_held;
  logic                                          sort_held;
  logic [$clog2(FilterJobs+1)-1:0]               filter_count;
  logic [SeqW-1:0]                               fill_seq;
  logic [SeqW-1:0]                               front_seq;
  logic [SeqW-1:0]                               select_seq;
  logic [SeqW-1:0]                               sort_seq;
  logic [FilterJobs-1:0][SeqW-1:0]               filter_seq;
  // the proofs read the kept tokens of the steps they prove
  // verilator lint_off UNUSEDSIGNAL
  logic [JobW-1:0]                               fill_job;
  logic [TokenW-1:0]                             front_kept;
  logic [TokenW-1:0]                             select_kept;
  logic [TokenW-1:0]                             sort_kept;
  logic [FilterJobs-1:0]                         filter_kept;
  // verilator lint_on UNUSEDSIGNAL

  assign fill_take = qr_valid && qr_ready && qr_word.kind == ILM_QRW_HEADER;
  assign front_take = u_order.fill_valid && u_order.fill_ready;
  assign select_take = u_order.front_valid && u_order.front_ready;
  assign sort_take = u_order.select_valid && u_order.select_ready;
  assign filter_take = u_order.sort_valid && u_order.sort_ready;

  if (!Steps || ProveFill) begin : g_fill_contract
    logic count;

    ilm_formal_step #(
        .Assume(Formal && !ProveFill),
        .KeepW (JobW),
        .OutW  (TokenW)
    ) u_contract (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_take  (fill_take),
        .in_ready (qr_ready && qr_word.kind == ILM_QRW_HEADER),
        .in_seq   (qr_word.header.job.seq),
        .in_keep  (qr_word.header.job),
        .out_valid(u_order.fill_valid),
        .out_ready(u_order.fill_ready),
        .out_seq  (u_order.fill_token.job.seq),
        .out_keep (u_order.fill_token.job),
        .out_last (1'b0),
        .out_bits (u_order.fill_token),
        .count    (count),
        .held_seq (fill_seq),
        .held_keep(fill_job)
    );

    assign fill_held = count;
  end else begin : g_fill_cut
    assign fill_held = 1'b0;
    assign fill_seq  = '0;
    assign fill_job  = '0;
  end

  if (!Steps || ProveFront) begin : g_front_contract
    logic count;

    ilm_formal_step #(
        .Assume(Formal && !ProveFront),
        .KeepW (TokenW),
        .OutW  (TokenW)
    ) u_contract (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_take  (front_take),
        .in_ready (u_order.fill_ready),
        .in_seq   (u_order.fill_token.job.seq),
        .in_keep  (front_keep(u_order.fill_token)),
        .out_valid(u_order.front_valid),
        .out_ready(u_order.front_ready),
        .out_seq  (u_order.front_token.job.seq),
        .out_keep (front_keep(u_order.front_token)),
        .out_last (1'b0),
        .out_bits (front_keep(u_order.front_token)),
        .count    (count),
        .held_seq (front_seq),
        .held_keep(front_kept)
    );

    assign front_held = count;
  end else begin : g_front_cut
    assign front_held = 1'b0;
    assign front_seq  = '0;
    assign front_kept = '0;
  end

  if (!Steps || ProveSelect) begin : g_select_contract
    logic count;

    ilm_formal_step #(
        .Assume(Formal && !ProveSelect),
        .KeepW (TokenW),
        .OutW  (TokenW)
    ) u_contract (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_take  (select_take),
        .in_ready (u_order.front_ready),
        .in_seq   (u_order.front_token.job.seq),
        .in_keep  (select_keep(u_order.front_token)),
        .out_valid(u_order.select_valid),
        .out_ready(u_order.select_ready),
        .out_seq  (u_order.select_token.job.seq),
        .out_keep (select_keep(u_order.select_token)),
        .out_last (1'b0),
        .out_bits (u_order.select_token),
        .count    (count),
        .held_seq (select_seq),
        .held_keep(select_kept)
    );

    assign select_held = count;
  end else begin : g_select_cut
    assign select_held = 1'b0;
    assign select_seq  = '0;
    assign select_kept = '0;
  end

  if (!Steps || ProveSort) begin : g_sort_contract
    logic count;

    ilm_formal_step #(
        .Assume(Formal && !ProveSort),
        .KeepW (TokenW),
        .OutW  (TokenW)
    ) u_contract (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_take  (sort_take),
        .in_ready (u_order.select_ready),
        .in_seq   (u_order.select_token.job.seq),
        .in_keep  (sort_keep(u_order.select_token)),
        .out_valid(u_order.sort_valid),
        .out_ready(u_order.sort_ready),
        .out_seq  (u_order.sort_token.job.seq),
        .out_keep (sort_keep(u_order.sort_token)),
        .out_last (1'b0),
        .out_bits (sort_keep(u_order.sort_token)),
        .count    (count),
        .held_seq (sort_seq),
        .held_keep(sort_kept)
    );

    assign sort_held = count;
  end else begin : g_sort_cut
    assign sort_held = 1'b0;
    assign sort_seq  = '0;
    assign sort_kept = '0;
  end

  if (!Steps || ProveFilter) begin : g_filter_contract
    ilm_formal_step #(
        .Assume(Formal && !ProveFilter),
        .Depth (FilterJobs),
        .Words (1'b1),
        .KeepW (1),
        .OutW  (WriteW)
    ) u_contract (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_take  (filter_take),
        .in_ready (u_order.sort_ready),
        .in_seq   (u_order.sort_token.job.seq),
        .in_keep  (1'b0),
        .out_valid(ws_write_valid),
        .out_ready(ws_write_ready),
        .out_seq  (ws_write.seq),
        .out_keep (1'b0),
        .out_last (ws_write.last),
        .out_bits (ws_write),
        .count    (filter_count),
        .held_seq (filter_seq),
        .held_keep(filter_kept)
    );
  end else begin : g_filter_cut
    assign filter_count = '0;
    assign filter_seq   = '0;
    assign filter_kept  = '0;
  end

  // Every token offered carries 1 to Layers layers. A step proof asserts this of its output and
  // assumes it of its input, which the proof of the step before asserts.

  function automatic logic layers_legal(logic [LayerCntW-1:0] layers);
    return layers != '0 && 32'(layers) <= Layers;
  endfunction

  logic fill_layers_ok;
  logic front_layers_ok;
  logic select_layers_ok;
  logic sort_layers_ok;

  assign fill_layers_ok = !u_order.fill_valid || layers_legal(u_order.fill_token.job.layers);
  assign front_layers_ok = !u_order.front_valid || layers_legal(u_order.front_token.job.layers);
  assign select_layers_ok = !u_order.select_valid
      || layers_legal(u_order.select_token.job.layers);
  assign sort_layers_ok = !u_order.sort_valid || layers_legal(u_order.sort_token.job.layers);

  // RAM slots: each step writes and reads only the slot of its newest job, while it holds one.
  // The write-order proof only counts the jobs here, and each step proof checks its accesses.

  localparam int unsigned QWords = OrderQSlots * Ports;
  localparam int unsigned RWords = OrderRSlots * Layers;
  localparam int unsigned RowWords = OrderRowSlots * Layers;
  localparam int unsigned PsiWords = OrderPsiSlots * Layers;
  localparam int unsigned StageWords = OrderStageSlots * Layers;
  localparam int unsigned QSlotW = $clog2(OrderQSlots);
  localparam int unsigned RSlotW = $clog2(OrderRSlots);
  localparam int unsigned RowSlotW = $clog2(OrderRowSlots);
  localparam int unsigned PsiSlotW = $clog2(OrderPsiSlots);
  localparam int unsigned StageSlotW = $clog2(OrderStageSlots);

  logic [    QSlotW-1:0] q_write_slot;
  logic [    QSlotW-1:0] q_read_slot;
  logic [    RSlotW-1:0] r_write_slot;
  logic [    RSlotW-1:0] r_read_slot;
  logic [    RSlotW-1:0] gram_write_slot;
  logic [    RSlotW-1:0] gram_read_slot;
  logic [  RowSlotW-1:0] row_write_slot;
  logic [  RowSlotW-1:0] row_read_slot;
  logic [  PsiSlotW-1:0] psi_write_slot;
  logic [  PsiSlotW-1:0] psi_read_slot;
  logic [StageSlotW-1:0] stage_write_slot;
  logic [StageSlotW-1:0] stage_read_slot;
  logic [StageSlotW-1:0] xi_write_slot;
  logic [StageSlotW-1:0] xi_read_slot;

  if (!Steps || ProveFill) begin : g_fill_slots
    ilm_formal_slot #(
        .Check (ProveFill && CheckSlots),
        .Slots (OrderQSlots),
        .Rows  (Ports),
        .AddrW ($clog2(QWords))
    ) u_q (
        .clk    (clk),
        .rst_n  (rst_n),
        .in_take(fill_take),
        .held   (fill_held),
        .access (u_order.q_we),
        .addr   (u_order.q_waddr),
        .taken  (q_write_slot)
    );

    ilm_formal_slot #(
        .Check (ProveFill && CheckSlots),
        .Slots (OrderRSlots),
        .Rows  (Layers),
        .AddrW ($clog2(RWords))
    ) u_r (
        .clk    (clk),
        .rst_n  (rst_n),
        .in_take(fill_take),
        .held   (fill_held),
        .access (u_order.r_we),
        .addr   (u_order.r_waddr),
        .taken  (r_write_slot)
    );

    ilm_formal_slot #(
        .Check (ProveFill && CheckSlots),
        .Slots (OrderRSlots),
        .Rows  (Layers),
        .AddrW ($clog2(RWords))
    ) u_gram (
        .clk    (clk),
        .rst_n  (rst_n),
        .in_take(fill_take),
        .held   (fill_held),
        .access (u_order.gram_we),
        .addr   (u_order.gram_waddr),
        .taken  (gram_write_slot)
    );
  end else begin : g_fill_slots_cut
    assign q_write_slot = '0;
    assign r_write_slot = '0;
    assign gram_write_slot = '0;
  end

  if (!Steps || ProveFront) begin : g_front_slots
    ilm_formal_slot #(
        .Check (ProveFront && CheckSlots),
        .Slots (OrderRSlots),
        .Rows  (Layers),
        .AddrW ($clog2(RWords))
    ) u_r (
        .clk    (clk),
        .rst_n  (rst_n),
        .in_take(front_take),
        .held   (front_held),
        .access (u_order.r_re),
        .addr   (u_order.r_raddr),
        .taken  (r_read_slot)
    );

    ilm_formal_slot #(
        .Check (ProveFront && CheckSlots),
        .Slots (OrderRSlots),
        .Rows  (Layers),
        .AddrW ($clog2(RWords))
    ) u_gram (
        .clk    (clk),
        .rst_n  (rst_n),
        .in_take(front_take),
        .held   (front_held),
        .access (u_order.gram_re),
        .addr   (u_order.gram_raddr),
        .taken  (gram_read_slot)
    );

    ilm_formal_slot #(
        .Check (ProveFront && CheckSlots),
        .Slots (OrderRowSlots),
        .Rows  (Layers),
        .AddrW ($clog2(RowWords))
    ) u_row (
        .clk    (clk),
        .rst_n  (rst_n),
        .in_take(front_take),
        .held   (front_held),
        .access (u_order.row_we),
        .addr   (u_order.row_waddr),
        .taken  (row_write_slot)
    );

    ilm_formal_slot #(
        .Check (ProveFront && CheckSlots),
        .Slots (OrderPsiSlots),
        .Rows  (Layers),
        .AddrW ($clog2(PsiWords))
    ) u_psi (
        .clk    (clk),
        .rst_n  (rst_n),
        .in_take(front_take),
        .held   (front_held),
        .access (u_order.psi_we),
        .addr   (u_order.psi_waddr),
        .taken  (psi_write_slot)
    );
  end else begin : g_front_slots_cut
    assign r_read_slot = '0;
    assign gram_read_slot = '0;
    assign row_write_slot = '0;
    assign psi_write_slot = '0;
  end

  if (!Steps || ProveSelect) begin : g_select_slots
    ilm_formal_slot #(
        .Check (ProveSelect && CheckSlots),
        .Slots (OrderPsiSlots),
        .Rows  (Layers),
        .AddrW ($clog2(PsiWords))
    ) u_psi (
        .clk    (clk),
        .rst_n  (rst_n),
        .in_take(select_take),
        .held   (select_held),
        .access (u_order.psi_re),
        .addr   (u_order.psi_raddr),
        .taken  (psi_read_slot)
    );
  end else begin : g_select_slots_cut
    assign psi_read_slot = '0;
  end

  if (!Steps || ProveSort) begin : g_sort_slots
    ilm_formal_slot #(
        .Check (ProveSort && CheckSlots),
        .Slots (OrderRowSlots),
        .Rows  (Layers),
        .AddrW ($clog2(RowWords))
    ) u_row (
        .clk    (clk),
        .rst_n  (rst_n),
        .in_take(sort_take),
        .held   (sort_held),
        .access (u_order.row_re),
        .addr   (u_order.row_raddr),
        .taken  (row_read_slot)
    );

    ilm_formal_slot #(
        .Check (ProveSort && CheckSlots),
        .Slots (OrderStageSlots),
        .Rows  (Layers),
        .AddrW ($clog2(StageWords))
    ) u_stage (
        .clk    (clk),
        .rst_n  (rst_n),
        .in_take(sort_take),
        .held   (sort_held),
        .access (u_order.stage_we),
        .addr   (u_order.stage_waddr),
        .taken  (stage_write_slot)
    );

    ilm_formal_slot #(
        .Check (ProveSort && CheckSlots),
        .Slots (OrderStageSlots),
        .Rows  (Layers),
        .AddrW ($clog2(StageWords))
    ) u_xi (
        .clk    (clk),
        .rst_n  (rst_n),
        .in_take(sort_take),
        .held   (sort_held),
        .access (u_order.xi_we),
        .addr   (u_order.xi_waddr),
        .taken  (xi_write_slot)
    );
  end else begin : g_sort_slots_cut
    assign row_read_slot = '0;
    assign stage_write_slot = '0;
    assign xi_write_slot = '0;
  end

  if (!Steps || ProveFilter) begin : g_filter_slots
    ilm_formal_slot #(
        .Check (ProveFilter && CheckSlots),
        .Slots (OrderStageSlots),
        .Rows  (Layers),
        .AddrW ($clog2(StageWords))
    ) u_stage (
        .clk    (clk),
        .rst_n  (rst_n),
        .in_take(filter_take),
        .held   (filter_count != '0),
        .access (u_order.stage_re),
        .addr   (u_order.stage_raddr),
        .taken  (stage_read_slot)
    );

    ilm_formal_slot #(
        .Check (ProveFilter && CheckSlots),
        .Slots (OrderStageSlots),
        .Rows  (Layers),
        .AddrW ($clog2(StageWords))
    ) u_xi (
        .clk    (clk),
        .rst_n  (rst_n),
        .in_take(filter_take),
        .held   (filter_count != '0),
        .access (u_order.xi_re),
        .addr   (u_order.xi_raddr),
        .taken  (xi_read_slot)
    );

    ilm_formal_slot #(
        .Check (ProveFilter && CheckSlots),
        .Slots (OrderQSlots),
        .Rows  (Ports),
        .AddrW ($clog2(QWords))
    ) u_q (
        .clk    (clk),
        .rst_n  (rst_n),
        .in_take(filter_take),
        .held   (filter_count != '0),
        .access (u_order.q_re),
        .addr   (u_order.q_raddr),
        .taken  (q_read_slot)
    );
  end else begin : g_filter_slots_cut
    assign stage_read_slot = '0;
    assign xi_read_slot = '0;
    assign q_read_slot = '0;
  end

  // write order

  // the sequence numbers of the headers taken and not yet written, oldest first
  logic [SeqW-1:0] ref_seq  [RefDepth];
  logic [RefW-1:0] ref_head;
  logic [PosW-1:0] ref_count;
  logic            write_end;

  assign write_end = ws_write_valid && ws_write_ready && ws_write.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_head  <= '0;
      ref_count <= '0;
    end else begin
      ref_head  <= ref_head + RefW'(write_end);
      ref_count <= ref_count + PosW'(fill_take) - PosW'(write_end);
    end
  end

  always_ff @(posedge clk) begin
    if (fill_take) begin
      ref_seq[RefW'(ref_head+RefW'(ref_count))] <= qr_word.header.job.seq;
    end
  end

  // positions wrap with the reference, which never holds more than RefDepth - 1 jobs
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [SeqW-1:0] ref_at(logic [PosW-1:0] position);
    return ref_seq[ref_head+position[RefW-1:0]];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // each step's jobs sit at their places in the reference, from the filter backwards

  logic [PosW-1:0] sort_position;
  logic [PosW-1:0] select_position;
  logic [PosW-1:0] front_position;
  logic [PosW-1:0] fill_position;
  logic [PosW-1:0] held_total;
  logic            filter_ok;
  logic            steps_ok;
  logic            order_ok;

  assign sort_position = PosW'(filter_count);
  assign select_position = sort_position + PosW'(sort_held);
  assign front_position = select_position + PosW'(select_held);
  assign fill_position = front_position + PosW'(front_held);
  assign held_total = fill_position + PosW'(fill_held);

  always_comb begin
    filter_ok = 32'(filter_count) <= FilterJobs;
    for (int index = 0; index < FilterJobs; index++) begin
      if (index < 32'(filter_count) && filter_seq[index] != ref_at(PosW'(index))) begin
        filter_ok = 1'b0;
      end
    end
  end

  assign steps_ok = filter_ok && ref_count == held_total
      && (!sort_held || sort_seq == ref_at(sort_position))
      && (!select_held || select_seq == ref_at(select_position))
      && (!front_held || front_seq == ref_at(front_position))
      && (!fill_held || fill_seq == ref_at(fill_position));

  // each word carries the sequence number of the oldest job taken and not yet written
  assign order_ok = !ws_write_valid || (ref_count != '0 && ws_write.seq == ref_at('0));

  // RAM slots: the writer's slot counter runs ahead of the reader's by the jobs between them,
  // and no job between them, nor the reader's newest, shares the slot the writer writes

  function automatic logic slots_match(int unsigned slots, int unsigned writer, int unsigned reader,
                                       int unsigned ahead);
    return writer < slots && reader < slots && writer == (reader + ahead) % slots;
  endfunction

  logic [31:0] q_ahead;
  logic [31:0] r_ahead;
  logic [31:0] row_ahead;
  logic [31:0] psi_ahead;
  logic [31:0] stage_ahead;
  logic        filter_newest;
  logic        slots_ok;
  logic        rams_ok;

  assign q_ahead = 32'(fill_held) + 32'(front_held) + 32'(select_held) + 32'(sort_held);
  assign r_ahead = 32'(fill_held);
  assign row_ahead = 32'(front_held) + 32'(select_held);
  assign psi_ahead = 32'(front_held);
  assign stage_ahead = 32'(sort_held);
  assign filter_newest = filter_count != '0;

  assign slots_ok = slots_match(
      OrderQSlots, 32'(q_write_slot), 32'(q_read_slot), q_ahead
  ) && slots_match(
      OrderRSlots, 32'(r_write_slot), 32'(r_read_slot), r_ahead
  ) && slots_match(
      OrderRSlots, 32'(gram_write_slot), 32'(gram_read_slot), r_ahead
  ) && slots_match(
      OrderRowSlots, 32'(row_write_slot), 32'(row_read_slot), row_ahead
  ) && slots_match(
      OrderPsiSlots, 32'(psi_write_slot), 32'(psi_read_slot), psi_ahead
  ) && slots_match(
      OrderStageSlots, 32'(stage_write_slot), 32'(stage_read_slot), stage_ahead
  ) && slots_match(
      OrderStageSlots, 32'(xi_write_slot), 32'(xi_read_slot), stage_ahead
  );

  assign rams_ok = (!u_order.q_we || q_ahead + 32'(filter_newest) <= OrderQSlots)
      && (!u_order.r_we || r_ahead + 32'(front_held) <= OrderRSlots)
      && (!u_order.gram_we || r_ahead + 32'(front_held) <= OrderRSlots)
      && (!u_order.row_we || row_ahead + 32'(sort_held) <= OrderRowSlots)
      && (!u_order.psi_we || psi_ahead + 32'(select_held) <= OrderPsiSlots)
      && (!u_order.stage_we || stage_ahead + 32'(filter_newest) <= OrderStageSlots)
      && (!u_order.xi_we || stage_ahead + 32'(filter_newest) <= OrderStageSlots);

  // step lemmas, which tie each step's state to its contract

  // the first row of the slot a step is on: its newest job's while it holds one, else the next
  function automatic int unsigned slot_base(int unsigned taken, logic held, int unsigned slots,
                                            int unsigned rows);
    int unsigned slot;
    slot = (!held) ? taken : (taken == 0) ? slots - 1 : taken - 1;
    return slot * rows;
  endfunction

  logic        fill_state_ok;
  logic        fill_progress_ok;
  logic [31:0] fill_wait;
  logic        filter_state_ok;

`ifdef ILM_FORMAL_STEP_FILL
  // the fill holds a job from its header to the hand-off, and the source is in step with it
  localparam int unsigned FillHeader = 0;
  localparam int unsigned FillR = 1;
  localparam int unsigned FillQ = 2;
  localparam int unsigned FillWrite = 4;
  localparam int unsigned FillDrainState = 3;
  localparam int unsigned FillDone = 5;

  logic [31:0] fill_state;
  // typed view of the held job, of which the lemma reads the sequence number and layer count
  // verilator lint_off UNUSEDSIGNAL
  ilm_job_t    fill_held_job;
  // verilator lint_on UNUSEDSIGNAL
  logic [ 5:0] fill_row;
  logic        fill_source_ok;
  logic        fill_word_ok;

  assign fill_state = 32'(u_order.u_fill.state);
  assign fill_held_job = fill_job;
  assign fill_row = (fill_state == FillR) ? 6'(u_order.u_fill.r_row)
      : 6'(u_order.u_fill.layers) + 6'(u_order.u_fill.port);
  assign fill_source_ok = job_open == (fill_state == FillR || fill_state == FillQ)
      && (!job_open || (next_row == fill_row && job_layers == u_order.u_fill.layers));
  assign fill_word_ok = !word_held || (held_word.kind == fresh_word.kind
      && held_word.row == fresh_word.row && held_word.last == fresh_word.last
      && (job_open || (held_word.header.job.layers != '0
          && 32'(held_word.header.job.layers) <= Layers)));
  assign fill_state_ok = fill_state <= FillDone && fill_held == (fill_state != FillHeader)
      && u_order.fill_valid == (fill_state == FillDone)
      && (!fill_held || (u_order.fill_token.job == fill_job && fill_held_job.seq == fill_seq
          && layers_legal(fill_held_job.layers)
          && u_order.u_fill.layers != '0 && 32'(u_order.u_fill.layers) <= Layers
          && (fill_state != FillR || (32'(u_order.u_fill.r_row) < 32'(u_order.u_fill.layers)
              && u_order.u_fill.port == '0))))
      && (fill_state != FillWrite || 32'(u_order.u_fill.gram_row) < 32'(u_order.u_fill.layers))
      && 32'(u_order.u_fill.q_base) == slot_base(
          32'(q_write_slot), fill_held, OrderQSlots, Ports)
      && 32'(u_order.u_fill.r_base) == slot_base(
          32'(r_write_slot), fill_held, OrderRSlots, Layers)
      && 32'(q_write_slot) < OrderQSlots && r_write_slot == gram_write_slot
      && fill_source_ok && fill_word_ok;

  // progress: the token is offered at most FillPhases + Layers + 3 cycles after the last Q word
  // is taken, fill_wait counting the drain and write cycles between
  localparam int unsigned FillPhases = (Layers * (Layers + 1) / 2 + Cfg.order_fill_lanes - 1)
      / Cfg.order_fill_lanes;

  logic [31:0] fill_last_phase;
  logic [31:0] fill_phases_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_wait <= '0;
    end else if (fill_state == FillDrainState || fill_state == FillWrite) begin
      fill_wait <= fill_wait + 1'b1;
    end else begin
      fill_wait <= '0;
    end
  end

  assign fill_last_phase = 32'(u_order.u_fill.last_phase);
  assign fill_phases_left = u_order.u_fill.busy
      ? fill_last_phase - 32'(u_order.u_fill.phase) + 1 : 0;
  assign fill_progress_ok = fill_last_phase < FillPhases
      && (fill_state == FillQ || fill_state == FillDrainState
          || (!u_order.u_fill.busy && u_order.u_fill.tag_valid == '0))
      && (!u_order.u_fill.busy || 32'(u_order.u_fill.phase) <= fill_last_phase)
      && (fill_state != FillDrainState || fill_wait + fill_phases_left
          + 32'(u_order.u_fill.tag_valid[0]) <= fill_last_phase + 2)
      && (fill_state != FillWrite
          || fill_wait <= fill_last_phase + 3 + 32'(u_order.u_fill.gram_row))
      && fill_wait <= FillPhases + Layers + 2;
`else
  assign fill_state_ok = 1'b1;
  assign fill_progress_ok = 1'b1;
  assign fill_wait = '0;
`endif

  logic front_state_ok;
  logic select_state_ok;

`ifdef ILM_FORMAL_STEP_FRONT
  // the front holds a job from its take until its token is taken
  localparam int unsigned FrontOut = 2;

  // verilator lint_off UNUSEDSIGNAL
  ilm_order_token_t front_held_token;
  // verilator lint_on UNUSEDSIGNAL
  logic [31:0]      front_state;

  assign front_held_token = front_kept;
  assign front_state = 32'(u_order.u_front.state);
  assign front_state_ok = front_state <= FrontOut && front_held == (front_state != 0)
      && u_order.front_valid == (front_state == FrontOut)
      && (!front_held || (front_keep(u_order.u_front.job) == front_kept
          && front_held_token.job.seq == front_seq
          && layers_legal(front_held_token.job.layers)));
`else
  assign front_state_ok = 1'b1;
`endif

`ifdef ILM_FORMAL_STEP_SELECT
  // the selection holds a job from its take until its token is taken, and loads the Psi rows of
  // the job's slot
  localparam int unsigned SelectLoad = 1;
  localparam int unsigned SelectDone = 4;

  // verilator lint_off UNUSEDSIGNAL
  ilm_order_token_t select_held_token;
  // verilator lint_on UNUSEDSIGNAL
  logic [31:0]      select_state;

  assign select_held_token = select_kept;
  assign select_state = 32'(u_order.u_select.state);
  assign select_state_ok = select_state <= SelectDone && select_held == (select_state != 0)
      && u_order.select_valid == (select_state == SelectDone)
      && (!select_held || (select_keep(u_order.u_select.token) == select_kept
          && select_held_token.job.seq == select_seq
          && layers_legal(select_held_token.job.layers)))
      && (select_state != SelectLoad
          || 32'(u_order.u_select.load_row) < 32'(u_order.u_select.token.job.layers))
      && 32'(u_order.u_select.psi_slot) * Layers == slot_base(
          32'(psi_read_slot), select_held, OrderPsiSlots, Layers);
`else
  assign select_state_ok = 1'b1;
`endif

`ifdef ILM_FORMAL_STEP_FILTER
  // The filter's jobs, oldest first: those with words in the output queue, the one whose words
  // are being issued, and the one being computed. The queue depth is checked against the RTL
  // through push_ready.
  // the lemma reads the sequence number and the last flag of each queued word
  // verilator lint_off UNUSEDSIGNAL
  ilm_ws_write_t queue_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic [  31:0] queue_jobs;
  logic [  31:0] queue_count;
  logic [  31:0] queue_read;
  logic          queue_ok;
  logic          out_busy;
  logic          compute_busy;
  logic [  31:0] out_index;
  logic [  31:0] compute_index;

  assign queue_count = 32'(u_order.u_filter.u_out.u_queue.count);
  assign queue_read = 32'(u_order.u_filter.u_out.u_queue.read_ptr);
  assign out_busy = u_order.u_filter.out_busy;
  assign compute_busy = u_order.u_filter.busy;

  always_comb begin
    queue_jobs = 0;
    queue_ok = queue_count <= QueueDepth && queue_read < QueueDepth
        && 32'(u_order.u_filter.u_out.u_queue.write_ptr) == (queue_read + queue_count) % QueueDepth
        && u_order.u_filter.u_out.u_queue.push_ready == (queue_count != QueueDepth)
        && 32'(u_order.u_filter.u_out.in_flight) + queue_count <= QueueDepth;
    for (int slot = 0; slot < QueueDepth; slot++) begin
      queue_entry = u_order.u_filter.u_out.u_queue.entries[(queue_read+slot)%QueueDepth];
      if (slot < queue_count) begin
        if (queue_jobs >= FilterJobs || queue_entry.seq != filter_seq[queue_jobs]) begin
          queue_ok = 1'b0;
        end
        queue_jobs = queue_jobs + 32'(queue_entry.last);
        // words after the last job end belong to the job being issued
        if (slot == queue_count - 1 && !queue_entry.last && !out_busy) begin
          queue_ok = 1'b0;
        end
      end
    end
  end

  // words in flight toward the queue, and no word of a job after its last one
  localparam int unsigned OutWords = 4;
  localparam int unsigned FinalWord = ws_record_base(Cfg) + 1;

  logic [31:0] out_state;
  logic        final_1;
  logic        final_add;
  logic        final_2;
  logic        pipe_ok;

  assign out_state = 32'(u_order.u_filter.u_out.state);
  assign final_1 = u_order.u_filter.u_out.s1.valid && u_order.u_filter.u_out.s1.last_sub
      && 32'(u_order.u_filter.u_out.s1.word) == FinalWord;
  assign final_add = u_order.u_filter.u_out.s_add.valid && u_order.u_filter.u_out.s_add.last_sub
      && 32'(u_order.u_filter.u_out.s_add.word) == FinalWord;
  assign final_2 = u_order.u_filter.u_out.s2.valid && u_order.u_filter.u_out.s2.last_sub
      && 32'(u_order.u_filter.u_out.s2.word) == FinalWord;
  assign pipe_ok = out_state <= OutWords
      && (out_state != OutWords || 32'(u_order.u_filter.u_out.word) <= FinalWord)
      && 32'(u_order.u_filter.u_out.in_flight) == 32'(out_state == OutWords
          && u_order.u_filter.u_out.sub != '0)
          + 32'(u_order.u_filter.u_out.s1.valid && u_order.u_filter.u_out.s1.last_sub)
          + 32'(u_order.u_filter.u_out.s_add.valid && u_order.u_filter.u_out.s_add.last_sub)
          + 32'(u_order.u_filter.u_out.s2.valid && u_order.u_filter.u_out.s2.last_sub)
      && (!final_1 || out_state == 0)
      && (!final_add || (out_state == 0 && !u_order.u_filter.u_out.s1.valid))
      && (!final_2 || (out_state == 0 && !u_order.u_filter.u_out.s1.valid
          && !u_order.u_filter.u_out.s_add.valid));

  // phi and eta read the filter rows, the Q1 rows and the xi rows of the job being computed, and
  // no finish of theirs reaches the filter after the job it belongs to
  // delay lines of phi and eta, as their RTL sizes them
  localparam int unsigned PhiCols = (Cfg.order_filter_lanes < Layers) ? Cfg.order_filter_lanes
      : Layers;
  localparam int unsigned PhiRows = Cfg.order_filter_lanes / PhiCols;
  localparam int unsigned PhiDepth = $clog2(PhiCols) + 12;
  localparam int unsigned EtaDepth = 10;

  logic phi_ok;
  logic eta_ok;

  always_comb begin
    logic pending;
    logic finals;
    pending = u_order.u_filter.u_phi.running || u_order.u_filter.u_phi.done
        || u_order.u_filter.starting;
    finals = 1'b0;
    phi_ok = !u_order.u_filter.starting || (!u_order.u_filter.u_phi.running
        && !u_order.u_filter.u_phi.done);
    // from the oldest item, none may follow the final one
    for (int index = PhiDepth - 1; index >= 0; index--) begin
      if (u_order.u_filter.u_phi.item[index].valid) begin
        pending = 1'b1;
        if (u_order.u_filter.starting) begin
          phi_ok = 1'b0;
        end
      end
      if (u_order.u_filter.u_phi.item[index].valid && u_order.u_filter.u_phi.item[index].final_item)
          begin
        if (finals || u_order.u_filter.u_phi.running || u_order.u_filter.u_phi.done) begin
          phi_ok = 1'b0;
        end
        finals = 1'b1;
      end else if (finals && u_order.u_filter.u_phi.item[index].valid) begin
        phi_ok = 1'b0;
      end
    end
    if (pending && !(compute_busy && !u_order.u_filter.phi_finished)) begin
      phi_ok = 1'b0;
    end
    if (u_order.u_filter.u_phi.running && !(32'(u_order.u_filter.u_phi.pass)
        <= 32'(u_order.u_filter.u_phi.last_pass)
        && (32'(u_order.u_filter.u_phi.last_pass) + 1) * PhiRows <= Layers)) begin
      phi_ok = 1'b0;
    end
  end

  always_comb begin
    logic pending;
    logic finals;
    pending = u_order.u_filter.u_eta.running || u_order.u_filter.u_eta.done
        || u_order.u_filter.starting;
    finals = 1'b0;
    eta_ok = !u_order.u_filter.starting || (!u_order.u_filter.u_eta.running
        && !u_order.u_filter.u_eta.done);
    for (int index = EtaDepth - 1; index >= 0; index--) begin
      if (u_order.u_filter.u_eta.item[index].valid) begin
        pending = 1'b1;
        if (u_order.u_filter.starting) begin
          eta_ok = 1'b0;
        end
      end
      if (u_order.u_filter.u_eta.item[index].valid && u_order.u_filter.u_eta.item[index].final_item)
          begin
        if (finals || u_order.u_filter.u_eta.running || u_order.u_filter.u_eta.done) begin
          eta_ok = 1'b0;
        end
        finals = 1'b1;
      end else if (finals && u_order.u_filter.u_eta.item[index].valid) begin
        eta_ok = 1'b0;
      end
    end
    if (pending && !(compute_busy && !u_order.u_filter.eta_finished)) begin
      eta_ok = 1'b0;
    end
    if (u_order.u_filter.u_eta.running && !(32'(u_order.u_filter.u_eta.stage)
        <= 32'(u_order.u_filter.u_eta.last_stage)
        && 32'(u_order.u_filter.u_eta.last_stage) < Layers)) begin
      eta_ok = 1'b0;
    end
  end

  assign out_index = queue_jobs;
  assign compute_index = queue_jobs + 32'(out_busy);
  assign filter_state_ok = queue_ok && pipe_ok && (!CheckSlots || (phi_ok && eta_ok
      && 32'(u_order.u_filter.stage_base) == slot_base(
          32'(stage_read_slot), compute_busy, OrderStageSlots, Layers)
      && 32'(u_order.u_filter.q_base) == slot_base(
          32'(q_read_slot), compute_busy, OrderQSlots, Ports)
      && stage_read_slot == xi_read_slot && 32'(q_read_slot) < OrderQSlots))
      && 32'(filter_count) == queue_jobs + 32'(out_busy) + 32'(compute_busy)
      && (!out_busy || (out_index < FilterJobs
          && u_order.u_filter.u_out.job.job.seq == filter_seq[out_index]))
      && (!compute_busy || (compute_index < FilterJobs
          && u_order.u_filter.job.job.seq == filter_seq[compute_index]));
`else
  assign filter_state_ok = 1'b1;
`endif

  logic sort_state_ok;

`ifdef ILM_FORMAL_STEP_SORT
  // the post-sort holds a job from its take until its token is taken
  localparam int unsigned SortDone = 3;

  // verilator lint_off UNUSEDSIGNAL
  ilm_order_token_t sort_held_token;
  // verilator lint_on UNUSEDSIGNAL
  logic [31:0]      sort_state;

  assign sort_held_token = sort_kept;
  assign sort_state = 32'(u_order.u_sort.state);
  assign sort_state_ok = sort_held == (sort_state != 0)
      && u_order.sort_valid == (sort_state == SortDone)
      && (!sort_held || (sort_keep(u_order.u_sort.tok) == sort_kept
          && sort_held_token.job.seq == sort_seq
          && layers_legal(sort_held_token.job.layers)));
`else
  assign sort_state_ok = 1'b1;
`endif

  // simulation activity

`ifdef FORMAL
  assign activity = '0;
`else
  // commits count headers, swaps jobs written, retires detection jobs written, reads jobs written
  // while four later jobs were already in the unit
  logic write_detect;

  assign write_detect = ws_write.word == 7'(ws_feedback_base(Cfg));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      activity <= '0;
    end else begin
      activity.commits <= activity.commits + 16'(fill_take && activity.commits != '1);
      activity.swaps <= activity.swaps + 16'(write_end && activity.swaps != '1);
      activity.retires <= activity.retires
          + 16'(ws_write_valid && ws_write_ready && write_detect && activity.retires != '1);
      activity.reads <= activity.reads + 16'(write_end && ref_count > 4 && activity.reads != '1);
    end
  end
`endif

  // properties

`ifdef FORMAL
  // the solver starts from any register values, so the first step is held in reset
  logic formal_started = 1'b0;

  always_ff @(posedge clk) begin
    formal_started <= 1'b1;
  end

  always_comb begin
    if (!formal_started) begin
      assume (!rst_n);
    end
  end

`ifdef ILM_FORMAL_STEPS
`ifdef ILM_FORMAL_STEP_FILL
  ilm_formal_write_fill_state :
  assert property (@(posedge clk) !rst_n || fill_state_ok);
  ilm_formal_write_fill_layers :
  assert property (@(posedge clk) !rst_n || fill_layers_ok);
  ilm_formal_write_fill_progress :
  assert property (@(posedge clk) !rst_n || fill_progress_ok);
`endif
`ifdef ILM_FORMAL_STEP_FRONT
  ilm_formal_write_fill_layers :
  assume property (@(posedge clk) !rst_n || fill_layers_ok);
  ilm_formal_write_front_state :
  assert property (@(posedge clk) !rst_n || front_state_ok);
  ilm_formal_write_front_layers :
  assert property (@(posedge clk) !rst_n || front_layers_ok);
`endif
`ifdef ILM_FORMAL_STEP_SELECT
  ilm_formal_write_front_layers :
  assume property (@(posedge clk) !rst_n || front_layers_ok);
  ilm_formal_write_select_state :
  assert property (@(posedge clk) !rst_n || select_state_ok);
  ilm_formal_write_select_layers :
  assert property (@(posedge clk) !rst_n || select_layers_ok);
`endif
`ifdef ILM_FORMAL_STEP_SORT
  ilm_formal_write_select_layers :
  assume property (@(posedge clk) !rst_n || select_layers_ok);
  ilm_formal_write_sort_state :
  assert property (@(posedge clk) !rst_n || sort_state_ok);
  ilm_formal_write_sort_layers :
  assert property (@(posedge clk) !rst_n || sort_layers_ok);
`endif
`ifdef ILM_FORMAL_STEP_FILTER
  ilm_formal_write_sort_layers :
  assume property (@(posedge clk) !rst_n || sort_layers_ok);
  ilm_formal_write_filter_state :
  assert property (@(posedge clk) !rst_n || filter_state_ok);
`endif
`else
  ilm_formal_write_order :
  assert property (@(posedge clk) !rst_n || order_ok);
  ilm_formal_write_steps :
  assert property (@(posedge clk) !rst_n || steps_ok);
  ilm_formal_write_slots :
  assert property (@(posedge clk) !rst_n || slots_ok);
  ilm_formal_write_rams :
  assert property (@(posedge clk) !rst_n || rams_ok);
`endif
`else
  ilm_formal_write_fill_state :
  assert property (@(posedge clk) disable iff (!rst_n) fill_state_ok);
  ilm_formal_write_fill_progress :
  assert property (@(posedge clk) disable iff (!rst_n) fill_progress_ok);
  ilm_formal_write_front_state :
  assert property (@(posedge clk) disable iff (!rst_n) front_state_ok);
  ilm_formal_write_select_state :
  assert property (@(posedge clk) disable iff (!rst_n) select_state_ok);
  ilm_formal_write_sort_state :
  assert property (@(posedge clk) disable iff (!rst_n) sort_state_ok);
  ilm_formal_write_fill_layers :
  assert property (@(posedge clk) disable iff (!rst_n) fill_layers_ok);
  ilm_formal_write_front_layers :
  assert property (@(posedge clk) disable iff (!rst_n) front_layers_ok);
  ilm_formal_write_select_layers :
  assert property (@(posedge clk) disable iff (!rst_n) select_layers_ok);
  ilm_formal_write_sort_layers :
  assert property (@(posedge clk) disable iff (!rst_n) sort_layers_ok);
  ilm_formal_write_filter_state :
  assert property (@(posedge clk) disable iff (!rst_n) filter_state_ok);
  ilm_formal_write_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok);
  ilm_formal_write_steps :
  assert property (@(posedge clk) disable iff (!rst_n) steps_ok);
  ilm_formal_write_slots :
  assert property (@(posedge clk) disable iff (!rst_n) slots_ok);
  ilm_formal_write_rams :
  assert property (@(posedge clk) disable iff (!rst_n) rams_ok);
`endif

endmodule
