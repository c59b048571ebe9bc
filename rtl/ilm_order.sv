module ilm_order
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic         qr_valid,
    output logic         qr_ready,
    input  ilm_qr_word_t qr_word,

    output logic          ws_write_valid,
    input  logic          ws_write_ready,
    output ilm_ws_write_t ws_write,

    output logic [WeightIncW-1:0] sat_inc
);

  localparam int unsigned Layers = Cfg.layers;
  localparam int unsigned Ports = Cfg.ports;
  localparam int unsigned PortW = $clog2(Ports);
  localparam int unsigned Pairs = Layers / 2;
  localparam int unsigned Blocks = Ports / PortsPerBeat;
  localparam int unsigned PairW = (Pairs > 1) ? $clog2(Pairs) : 1;
  localparam int unsigned BlockW = (Blocks > 1) ? $clog2(Blocks) : 1;
  localparam int unsigned GainW = 25;
  localparam int unsigned RowExpW = 12;
  localparam int unsigned PhiW = 33;
  localparam int unsigned FWordW = 2 * PortsPerBeat * 2 * PhiW;
  localparam int unsigned QWordW = Layers * 2 * QrW;
  localparam int unsigned RowW = $clog2(Layers);
  localparam int unsigned SelectEngines = Cfg.order_select_engines;
  localparam int unsigned SortEngines = Cfg.order_sort_engines;
  localparam int unsigned Slots = SelectEngines + SortEngines + 5;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned Entries = Layers * (Layers + 1) / 2;
  localparam int unsigned GramW = 2 * QrW + 1 + PortW;

  typedef enum logic {
    CAP_HEADER,
    CAP_BODY
  } cap_state_e;

  // capture

  cap_state_e                                         cap_state;
  ilm_qr_header_t                                     cap_header;
  logic           [Layers-1:0][Layers-1:0][2*QrW-1:0] r_matrix;
  logic                                               r_busy;
  logic                                               start_pending;
  logic                                               first_q;
  logic           [ Slots-1:0]                        q_full;
  logic           [ SlotW-1:0]                        q_write_slot;
  logic           [ SlotW-1:0]                        q_read_slot;
  logic                                               gram_in_ready;
  logic                                               take;
  logic                                               take_header;
  logic                                               take_r;
  logic                                               take_q;
  logic                                               inv_idle;
  logic                                               inv_start;
  logic                                               r_release;
  logic                                               q_release;

  // A Q word is taken only when the Gram array is free, which is once every Layers/2 cycles. The
  // kind is read only with a word on offer, because the route's skid holding it has no reset.
  always_comb begin
    qr_ready = 1'b0;
    if (qr_valid) begin
      case (qr_word.kind)
        ILM_QRW_HEADER: qr_ready = cap_state == CAP_HEADER && !r_busy;
        ILM_QRW_R: qr_ready = cap_state == CAP_BODY;
        default: qr_ready = cap_state == CAP_BODY && !q_full[q_write_slot] && gram_in_ready;
      endcase
    end
  end

  assign take = qr_valid && qr_ready;
  assign take_header = take && qr_word.kind == ILM_QRW_HEADER;
  assign take_r = take && qr_word.kind == ILM_QRW_R;
  assign take_q = take && qr_word.kind == ILM_QRW_Q;
  assign inv_start = start_pending && inv_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_state <= CAP_HEADER;
      r_busy <= 1'b0;
      start_pending <= 1'b0;
      first_q <= 1'b0;
      q_full <= '0;
      q_write_slot <= '0;
      q_read_slot <= '0;
    end else begin
      if (take_header) begin
        cap_state <= CAP_BODY;
        r_busy <= 1'b1;
        first_q <= 1'b1;
      end
      if (take_q) begin
        first_q <= 1'b0;
        if (first_q) begin
          start_pending <= 1'b1;
        end
        if (qr_word.last) begin
          cap_state <= CAP_HEADER;
          q_full[q_write_slot] <= 1'b1;
          q_write_slot <= (q_write_slot == SlotW'(Slots - 1)) ? '0 : q_write_slot + 1'b1;
        end
      end
      if (inv_start) begin
        start_pending <= 1'b0;
      end
      if (r_release) begin
        r_busy <= 1'b0;
      end
      if (q_release) begin
        q_full[q_read_slot] <= 1'b0;
        q_read_slot <= (q_read_slot == SlotW'(Slots - 1)) ? '0 : q_read_slot + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_header) begin
      cap_header <= qr_word.header;
      r_matrix   <= '0;
    end
    if (take_r && 32'(qr_word.row) < Layers) begin
      for (int col = 0; col < Layers; col++) begin
        if (LayerCntW'(col) < cap_header.job.layers) begin
          r_matrix[qr_word.row[RowW-1:0]][col] <= qr_word.data[col];
        end
      end
    end
  end

  // Q1 rows, ten jobs in flight

  // A job keeps its Q1 rows from capture until its filter pass. In the detection modes one job
  // can sit in each of capture, inverse, correction, stage, filter and every selection and
  // post-sort engine, so there is one slot for each.

  logic              q_read;
  logic [ PortW-1:0] q_read_port;
  logic [QWordW-1:0] q_read_data;
  logic [QWordW-1:0] q_write_data;

  always_comb begin
    for (int col = 0; col < Layers; col++) begin
      q_write_data[col*2*QrW+:2*QrW] = qr_word.data[col];
    end
  end

  ilm_ram_1r1w #(
      .Words(Slots * Ports),
      .Width(QWordW)
  ) u_q_ram (
      .clk  (clk),
      .we   (take_q),
      .waddr({q_write_slot, qr_word.row[PortW-1:0]}),
      .wdata(q_write_data),
      .re   (q_read),
      .raddr({q_read_slot, q_read_port}),
      .rdata(q_read_data)
  );

  // multiplier pool

  // The detection sections place their rows on the lowest order_detect_macs lanes and the LMMSE
  // sections take groups from the top. At eight layers the selection and post-sort engines keep
  // 32 lanes busy for about 150 of every 200 cycles in Chase mode, so the reference configuration
  // builds 64 lanes to leave the LMMSE sections groups of their own.
  localparam int unsigned BaseGroups = Cfg.order_detect_macs / Layers;
  localparam int unsigned PoolGroups = Cfg.order_macs / Layers;
  localparam int unsigned BaseLanes = BaseGroups * Layers;
  localparam int unsigned PoolLanes = PoolGroups * Layers;
  localparam int unsigned PoolAW = 32;
  localparam int unsigned PoolBW = 26;
  localparam int unsigned PoolPW = PoolAW + PoolBW + 1;
  localparam int unsigned PoolTagW = 24;
  localparam int unsigned PoolStage = 0;
  localparam int unsigned PoolSelect = 1;
  localparam int unsigned PoolSort = PoolSelect + SelectEngines;
  localparam int unsigned DetectUsers = PoolSort + SortEngines;
  localparam int unsigned PoolInverse = DetectUsers;
  localparam int unsigned PoolCorrect = DetectUsers + 1;
  localparam int unsigned PoolFilter = DetectUsers + 2;
  localparam int unsigned PoolGram = DetectUsers + 3;
  localparam int unsigned PoolUsers = DetectUsers + 4;

  // first group of each LMMSE section, from the top of the pool
  localparam int unsigned InverseGroup = PoolGroups - 1;
  localparam int unsigned CorrectGroup = PoolGroups - 2;
  localparam int unsigned GramGroup = PoolGroups - 2;
  localparam int unsigned FilterGroup = PoolGroups - 4;
  localparam int unsigned GramLanes = 2 * Layers;
  localparam int unsigned XiW = 32;
  localparam int unsigned MseW = 33;

  if (Cfg.order_macs % Layers != 0 || Cfg.order_detect_macs % Layers != 0) begin : g_pool_groups
    $error("ilm_order builds its multiplier pool in whole groups of Cfg.layers lanes");
  end
  if (PoolGroups < 4 || BaseGroups < 1 || BaseGroups > PoolGroups) begin : g_pool_size
    $error("ilm_order needs four lane groups, and the detection groups must fit in the pool");
  end

  logic [  PoolUsers-1:0]                             pool_req_valid;
  logic [  PoolUsers-1:0]                             pool_req_ready;
  logic [  PoolUsers-1:0][PoolGroups-1:0]             pool_groups;
  logic [  PoolUsers-1:0][ PoolLanes-1:0][PoolAW-1:0] pool_a_re;
  logic [  PoolUsers-1:0][ PoolLanes-1:0][PoolAW-1:0] pool_a_im;
  logic [  PoolUsers-1:0][ PoolLanes-1:0][PoolBW-1:0] pool_b_re;
  logic [  PoolUsers-1:0][ PoolLanes-1:0][PoolBW-1:0] pool_b_im;
  logic [  PoolUsers-1:0]                             pool_conj;
  logic [  PoolUsers-1:0][  PoolTagW-1:0]             pool_tag;
  logic [  PoolUsers-1:0]                             pool_rsp_valid;
  logic [  PoolUsers-1:0][  PoolTagW-1:0]             pool_rsp_tag;
  logic [  PoolLanes-1:0][    PoolPW-1:0]             pool_rsp_re;
  logic [  PoolLanes-1:0][    PoolPW-1:0]             pool_rsp_im;
  logic [DetectUsers-1:0][ BaseLanes-1:0][PoolAW-1:0] det_a_re;
  logic [DetectUsers-1:0][ BaseLanes-1:0][PoolAW-1:0] det_a_im;
  logic [DetectUsers-1:0][ BaseLanes-1:0][PoolBW-1:0] det_b_re;
  logic [DetectUsers-1:0][ BaseLanes-1:0][PoolBW-1:0] det_b_im;
  logic [  BaseLanes-1:0][    PoolPW-1:0]             det_rsp_re;
  logic [  BaseLanes-1:0][    PoolPW-1:0]             det_rsp_im;

  assign det_rsp_re = pool_rsp_re[BaseLanes-1:0];
  assign det_rsp_im = pool_rsp_im[BaseLanes-1:0];

  logic [Layers-1:0][PoolAW-1:0] inv_a_re;
  logic [Layers-1:0][PoolAW-1:0] inv_a_im;
  logic [Layers-1:0][PoolBW-1:0] inv_b_re;
  logic [Layers-1:0][PoolBW-1:0] inv_b_im;
  logic [Layers-1:0][PoolAW-1:0] cor_a_re;
  logic [Layers-1:0][PoolAW-1:0] cor_a_im;
  logic [Layers-1:0][PoolBW-1:0] cor_b_re;
  logic [Layers-1:0][PoolBW-1:0] cor_b_im;
  logic [2*Layers-1:0][PoolAW-1:0] flt_a_re;
  logic [2*Layers-1:0][PoolAW-1:0] flt_a_im;
  logic [2*Layers-1:0][PoolBW-1:0] flt_b_re;
  logic [2*Layers-1:0][PoolBW-1:0] flt_b_im;
  logic [GramLanes-1:0][PoolAW-1:0] gram_a_re;
  logic [GramLanes-1:0][PoolAW-1:0] gram_a_im;
  logic [GramLanes-1:0][PoolBW-1:0] gram_b_re;
  logic [GramLanes-1:0][PoolBW-1:0] gram_b_im;

  // the detection sections place their rows from lane 0, and only the stage section fits in one group
  always_comb begin
    for (int user = 0; user < DetectUsers; user++) begin
      pool_groups[user] = (user == PoolStage) ? PoolGroups'(1) : PoolGroups'((1 << BaseGroups) - 1);
      pool_a_re[user] = (PoolLanes * PoolAW)'(det_a_re[user]);
      pool_a_im[user] = (PoolLanes * PoolAW)'(det_a_im[user]);
      pool_b_re[user] = (PoolLanes * PoolBW)'(det_b_re[user]);
      pool_b_im[user] = (PoolLanes * PoolBW)'(det_b_im[user]);
    end
    pool_groups[PoolInverse] = PoolGroups'(1) << InverseGroup;
    pool_a_re[PoolInverse] = (PoolLanes * PoolAW)'(inv_a_re) << (InverseGroup * Layers * PoolAW);
    pool_a_im[PoolInverse] = (PoolLanes * PoolAW)'(inv_a_im) << (InverseGroup * Layers * PoolAW);
    pool_b_re[PoolInverse] = (PoolLanes * PoolBW)'(inv_b_re) << (InverseGroup * Layers * PoolBW);
    pool_b_im[PoolInverse] = (PoolLanes * PoolBW)'(inv_b_im) << (InverseGroup * Layers * PoolBW);
    pool_conj[PoolInverse] = 1'b0;
    pool_tag[PoolInverse] = '0;
    pool_groups[PoolCorrect] = PoolGroups'(1) << CorrectGroup;
    pool_a_re[PoolCorrect] = (PoolLanes * PoolAW)'(cor_a_re) << (CorrectGroup * Layers * PoolAW);
    pool_a_im[PoolCorrect] = (PoolLanes * PoolAW)'(cor_a_im) << (CorrectGroup * Layers * PoolAW);
    pool_b_re[PoolCorrect] = (PoolLanes * PoolBW)'(cor_b_re) << (CorrectGroup * Layers * PoolBW);
    pool_b_im[PoolCorrect] = (PoolLanes * PoolBW)'(cor_b_im) << (CorrectGroup * Layers * PoolBW);
    pool_conj[PoolCorrect] = 1'b0;
    pool_tag[PoolCorrect] = '0;
    pool_groups[PoolFilter] = PoolGroups'(3) << FilterGroup;
    pool_a_re[PoolFilter] = (PoolLanes * PoolAW)'(flt_a_re) << (FilterGroup * Layers * PoolAW);
    pool_a_im[PoolFilter] = (PoolLanes * PoolAW)'(flt_a_im) << (FilterGroup * Layers * PoolAW);
    pool_b_re[PoolFilter] = (PoolLanes * PoolBW)'(flt_b_re) << (FilterGroup * Layers * PoolBW);
    pool_b_im[PoolFilter] = (PoolLanes * PoolBW)'(flt_b_im) << (FilterGroup * Layers * PoolBW);
    pool_conj[PoolFilter] = 1'b1;
    pool_tag[PoolFilter] = '0;
    pool_groups[PoolGram] = PoolGroups'(3) << GramGroup;
    pool_a_re[PoolGram] = (PoolLanes * PoolAW)'(gram_a_re) << (GramGroup * Layers * PoolAW);
    pool_a_im[PoolGram] = (PoolLanes * PoolAW)'(gram_a_im) << (GramGroup * Layers * PoolAW);
    pool_b_re[PoolGram] = (PoolLanes * PoolBW)'(gram_b_re) << (GramGroup * Layers * PoolBW);
    pool_b_im[PoolGram] = (PoolLanes * PoolBW)'(gram_b_im) << (GramGroup * Layers * PoolBW);
    pool_conj[PoolGram] = 1'b1;
    pool_tag[PoolGram] = '0;
  end

  ilm_order_pool #(
      .Requesters(PoolUsers),
      .Groups    (PoolGroups),
      .GroupLanes(Layers),
      .AW        (PoolAW),
      .BW        (PoolBW),
      .TagBits   (PoolTagW)
  ) u_pool (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (pool_req_valid),
      .req_ready (pool_req_ready),
      .req_groups(pool_groups),
      .req_a_re  (pool_a_re),
      .req_a_im  (pool_a_im),
      .req_b_re  (pool_b_re),
      .req_b_im  (pool_b_im),
      .req_conj  (pool_conj),
      .req_tag   (pool_tag),
      .rsp_valid (pool_rsp_valid),
      .rsp_tag   (pool_rsp_tag),
      .rsp_re    (pool_rsp_re),
      .rsp_im    (pool_rsp_im)
  );

  // Gram matrix of the captured rows

  logic                            gram_in_valid;
  logic                            gram_valid;
  logic                            gram_ready;
  logic [Entries-1:0][2*GramW-1:0] gram;

  assign gram_in_valid = qr_valid && qr_word.kind == ILM_QRW_Q && cap_state == CAP_BODY
      && !q_full[q_write_slot];

  ilm_order_gram #(
      .Cfg  (Cfg),
      .Lanes(GramLanes)
  ) u_gram (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (gram_in_valid),
      .in_ready      (gram_in_ready),
      .in_first      (first_q),
      .in_last       (qr_word.last),
      .in_layers     (cap_header.job.layers),
      .in_row        (qr_word.data),
      .pool_req_valid(pool_req_valid[PoolGram]),
      .pool_req_ready(pool_req_ready[PoolGram]),
      .pool_a_re     (gram_a_re),
      .pool_a_im     (gram_a_im),
      .pool_b_re     (gram_b_re),
      .pool_b_im     (gram_b_im),
      .pool_rsp_re   (pool_rsp_re[GramGroup*Layers+:GramLanes]),
      .pool_rsp_im   (pool_rsp_im[GramGroup*Layers+:GramLanes]),
      .out_valid     (gram_valid),
      .out_ready     (gram_ready),
      .out_gram      (gram)
  );

  // inverse and weights

  logic                                                    rsqrt_req_valid;
  logic                                                    rsqrt_req_ready;
  ilm_rsqrt_req_t                                          rsqrt_req;
  logic                                                    rsqrt_rsp_valid;
  ilm_rsqrt_rsp_t                                          rsqrt_rsp;
  logic                                                    inv_valid;
  logic                                                    inv_ready;
  ilm_qr_header_t                                          inv_header;
  logic           [Layers-1:0][     Layers-1:0][2*QrW-1:0] inv_tau;
  logic           [Layers-1:0][    RowExpW-1:0]            inv_tau_exp;
  logic           [Layers-1:0][      GainW-1:0]            inv_gain;
  logic           [Layers-1:0][    RowExpW-1:0]            inv_row_exp;
  logic           [Layers-1:0]                             inv_live;
  logic           [Layers-1:0][WeightMantW-1:0]            inv_weight_mant;
  logic           [Layers-1:0][            5:0]            inv_weight_shift;
  logic           [  IncW-1:0]                             inv_sat_inc;

  ilm_order_inverse #(
      .Cfg(Cfg)
  ) u_inverse (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (inv_start),
      .idle            (inv_idle),
      .header          (cap_header),
      .r_matrix        (r_matrix),
      .r_release       (r_release),
      .rsqrt_req_valid (rsqrt_req_valid),
      .rsqrt_req_ready (rsqrt_req_ready),
      .rsqrt_req       (rsqrt_req),
      .rsqrt_rsp_valid (rsqrt_rsp_valid),
      .rsqrt_rsp       (rsqrt_rsp),
      .pool_req_valid  (pool_req_valid[PoolInverse]),
      .pool_req_ready  (pool_req_ready[PoolInverse]),
      .pool_a_re       (inv_a_re),
      .pool_a_im       (inv_a_im),
      .pool_b_re       (inv_b_re),
      .pool_b_im       (inv_b_im),
      .pool_rsp_re     (pool_rsp_re[InverseGroup*Layers+:Layers]),
      .pool_rsp_im     (pool_rsp_im[InverseGroup*Layers+:Layers]),
      .out_valid       (inv_valid),
      .out_ready       (inv_ready),
      .out_header      (inv_header),
      .out_tau         (inv_tau),
      .out_tau_exp     (inv_tau_exp),
      .out_gain        (inv_gain),
      .out_row_exp     (inv_row_exp),
      .out_live        (inv_live),
      .out_weight_mant (inv_weight_mant),
      .out_weight_shift(inv_weight_shift),
      .sat_inc         (inv_sat_inc)
  );

  // requesters: inverse, stage weights, noise level, then the selection and post-sort engines
  localparam int unsigned RsqrtStage = 1;
  localparam int unsigned RsqrtSelect = RsqrtStage + 2;
  localparam int unsigned RsqrtSort = RsqrtSelect + SelectEngines;
  localparam int unsigned RsqrtUsers = RsqrtSort + SortEngines;

  logic           [RsqrtUsers-1:0] rs_req_valid;
  logic           [RsqrtUsers-1:0] rs_req_ready;
  ilm_rsqrt_req_t [RsqrtUsers-1:0] rs_req;
  logic           [RsqrtUsers-1:0] rs_rsp_valid;

  assign rs_req_valid[0] = rsqrt_req_valid;
  assign rsqrt_req_ready = rs_req_ready[0];
  assign rs_req[0] = rsqrt_req;
  assign rsqrt_rsp_valid = rs_rsp_valid[0];

  ilm_rsqrt #(
      .Requesters(RsqrtUsers)
  ) u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(rs_req_valid),
      .req_ready(rs_req_ready),
      .req      (rs_req),
      .rsp_valid(rs_rsp_valid),
      .rsp      (rsqrt_rsp)
  );

  // orthogonality correction

  logic                                                    cor_valid;
  logic                                                    cor_ready;
  ilm_qr_header_t                                          cor_header;
  logic           [Layers-1:0][     Layers-1:0][2*QrW-1:0] cor_tau;
  logic           [Layers-1:0][      GainW-1:0]            cor_gain;
  logic           [Layers-1:0][    RowExpW-1:0]            cor_row_exp;
  logic           [Layers-1:0]                             cor_live;
  logic           [Layers-1:0][WeightMantW-1:0]            cor_weight_mant;
  logic           [Layers-1:0][            5:0]            cor_weight_shift;
  logic           [  IncW-1:0]                             cor_sat_inc;

  ilm_order_correct #(
      .Cfg(Cfg)
  ) u_correct (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (inv_valid),
      .in_ready        (inv_ready),
      .in_header       (inv_header),
      .in_tau          (inv_tau),
      .in_tau_exp      (inv_tau_exp),
      .in_gain         (inv_gain),
      .in_row_exp      (inv_row_exp),
      .in_live         (inv_live),
      .in_weight_mant  (inv_weight_mant),
      .in_weight_shift (inv_weight_shift),
      .pool_req_valid  (pool_req_valid[PoolCorrect]),
      .pool_req_ready  (pool_req_ready[PoolCorrect]),
      .pool_a_re       (cor_a_re),
      .pool_a_im       (cor_a_im),
      .pool_b_re       (cor_b_re),
      .pool_b_im       (cor_b_im),
      .pool_rsp_re     (pool_rsp_re[CorrectGroup*Layers+:Layers]),
      .pool_rsp_im     (pool_rsp_im[CorrectGroup*Layers+:Layers]),
      .gram_valid      (gram_valid),
      .gram_ready      (gram_ready),
      .gram            (gram),
      .out_valid       (cor_valid),
      .out_ready       (cor_ready),
      .out_header      (cor_header),
      .out_tau         (cor_tau),
      .out_gain        (cor_gain),
      .out_row_exp     (cor_row_exp),
      .out_live        (cor_live),
      .out_weight_mant (cor_weight_mant),
      .out_weight_shift(cor_weight_shift),
      .sat_inc         (cor_sat_inc)
  );

  // list-layer selection and post-sort engines, taking jobs in turn

  // At eight layers a Chase job holds a selection engine for about 500 cycles and a post-sort
  // engine for about 310, so both configurations build three selection and two post-sort engines
  // to keep one job every 200 cycles.
  localparam int unsigned SelectPickW = (SelectEngines > 1) ? $clog2(SelectEngines) : 1;
  localparam int unsigned SortPickW = (SortEngines > 1) ? $clog2(SortEngines) : 1;

  logic [SelectEngines-1:0] sel_e_in_ready;
  logic [SelectEngines-1:0] sel_e_valid;
  ilm_qr_header_t [SelectEngines-1:0] sel_e_header;
  logic [SelectEngines-1:0][Layers-1:0][Layers-1:0][2*QrW-1:0] sel_e_rows;
  logic [SelectEngines-1:0] sel_e_select_valid;
  logic [SelectEngines-1:0][RowW-1:0] sel_e_select;
  logic [SelectEngines-1:0][Layers-1:0][GainW-1:0] sel_e_gain;
  logic [SelectEngines-1:0][Layers-1:0][RowExpW-1:0] sel_e_row_exp;
  logic [SelectEngines-1:0][Layers-1:0] sel_e_live;
  logic [SelectEngines-1:0][Layers-1:0][WeightMantW-1:0] sel_e_weight_mant;
  logic [SelectEngines-1:0][Layers-1:0][5:0] sel_e_weight_shift;
  logic [SelectEngines-1:0][IncW-1:0] sel_e_sat_inc;
  logic [SelectPickW-1:0] sel_in_pick;
  logic [SelectPickW-1:0] sel_out_pick;

  logic sel_valid;
  logic sel_ready;
  ilm_qr_header_t sel_header;
  logic [Layers-1:0][Layers-1:0][2*QrW-1:0] sel_rows;
  logic sel_select_valid;
  logic [RowW-1:0] sel_select;
  logic [Layers-1:0][GainW-1:0] sel_gain;
  logic [Layers-1:0][RowExpW-1:0] sel_row_exp;
  logic [Layers-1:0] sel_live;
  logic [Layers-1:0][WeightMantW-1:0] sel_weight_mant;
  logic [Layers-1:0][5:0] sel_weight_shift;

  assign cor_ready = sel_e_in_ready[sel_in_pick];

  for (genvar engine = 0; engine < SelectEngines; engine++) begin : g_select
    ilm_order_select #(
        .Cfg(Cfg)
    ) u_select (
        .clk             (clk),
        .rst_n           (rst_n),
        .in_valid        (cor_valid && sel_in_pick == SelectPickW'(engine)),
        .in_ready        (sel_e_in_ready[engine]),
        .in_header       (cor_header),
        .in_rows         (cor_tau),
        .in_gain         (cor_gain),
        .in_row_exp      (cor_row_exp),
        .in_live         (cor_live),
        .in_weight_mant  (cor_weight_mant),
        .in_weight_shift (cor_weight_shift),
        .pool_req_valid  (pool_req_valid[PoolSelect+engine]),
        .pool_req_ready  (pool_req_ready[PoolSelect+engine]),
        .pool_a_re       (det_a_re[PoolSelect+engine]),
        .pool_a_im       (det_a_im[PoolSelect+engine]),
        .pool_b_re       (det_b_re[PoolSelect+engine]),
        .pool_b_im       (det_b_im[PoolSelect+engine]),
        .pool_conj       (pool_conj[PoolSelect+engine]),
        .pool_tag        (pool_tag[PoolSelect+engine]),
        .pool_rsp_valid  (pool_rsp_valid[PoolSelect+engine]),
        .pool_rsp_tag    (pool_rsp_tag[PoolSelect+engine]),
        .pool_rsp_re     (det_rsp_re),
        .pool_rsp_im     (det_rsp_im),
        .rsqrt_req_valid (rs_req_valid[RsqrtSelect+engine]),
        .rsqrt_req_ready (rs_req_ready[RsqrtSelect+engine]),
        .rsqrt_req       (rs_req[RsqrtSelect+engine]),
        .rsqrt_rsp_valid (rs_rsp_valid[RsqrtSelect+engine]),
        .rsqrt_rsp       (rsqrt_rsp),
        .out_valid       (sel_e_valid[engine]),
        .out_ready       (sel_ready && sel_out_pick == SelectPickW'(engine)),
        .out_header      (sel_e_header[engine]),
        .out_rows        (sel_e_rows[engine]),
        .out_select_valid(sel_e_select_valid[engine]),
        .out_select      (sel_e_select[engine]),
        .out_gain        (sel_e_gain[engine]),
        .out_row_exp     (sel_e_row_exp[engine]),
        .out_live        (sel_e_live[engine]),
        .out_weight_mant (sel_e_weight_mant[engine]),
        .out_weight_shift(sel_e_weight_shift[engine]),
        .sat_inc         (sel_e_sat_inc[engine])
    );
  end

  assign sel_valid = sel_e_valid[sel_out_pick];
  assign sel_header = sel_e_header[sel_out_pick];
  assign sel_rows = sel_e_rows[sel_out_pick];
  assign sel_select_valid = sel_e_select_valid[sel_out_pick];
  assign sel_select = sel_e_select[sel_out_pick];
  assign sel_gain = sel_e_gain[sel_out_pick];
  assign sel_row_exp = sel_e_row_exp[sel_out_pick];
  assign sel_live = sel_e_live[sel_out_pick];
  assign sel_weight_mant = sel_e_weight_mant[sel_out_pick];
  assign sel_weight_shift = sel_e_weight_shift[sel_out_pick];

  logic           [SortEngines-1:0]                                              srt_e_in_ready;
  logic           [SortEngines-1:0]                                              srt_e_valid;
  ilm_qr_header_t [SortEngines-1:0]                                              srt_e_header;
  logic           [SortEngines-1:0]                                              srt_e_detect;
  logic           [SortEngines-1:0]                                              srt_e_singular;
  logic           [SortEngines-1:0][     Layers-1:0][     Layers-1:0][2*QrW-1:0] srt_e_rows;
  logic           [SortEngines-1:0][     Layers-1:0][     Layers-1:0][2*XiW-1:0] srt_e_xi;
  logic           [SortEngines-1:0][     Layers-1:0][       MseW-1:0]            srt_e_mse;
  logic           [SortEngines-1:0][     Layers-1:0][      GainW-1:0]            srt_e_gain;
  logic           [SortEngines-1:0][     Layers-1:0][    RowExpW-1:0]            srt_e_row_exp;
  logic           [SortEngines-1:0][     Layers-1:0]                             srt_e_live;
  logic           [SortEngines-1:0][     Layers-1:0][WeightMantW-1:0]            srt_e_weight_mant;
  logic           [SortEngines-1:0][     Layers-1:0][            5:0]            srt_e_weight_shift;
  logic           [SortEngines-1:0][       IncW-1:0]                             srt_e_sat_inc;
  logic           [  SortPickW-1:0]                                              srt_in_pick;
  logic           [  SortPickW-1:0]                                              srt_out_pick;

  logic                                                                          srt_valid;
  logic                                                                          srt_ready;
  ilm_qr_header_t                                                                srt_header;
  logic                                                                          srt_detect;
  logic                                                                          srt_singular;
  logic           [     Layers-1:0][     Layers-1:0][      2*QrW-1:0]            srt_rows;
  logic           [     Layers-1:0][     Layers-1:0][      2*XiW-1:0]            srt_xi;
  logic           [     Layers-1:0][       MseW-1:0]                             srt_mse;
  logic           [     Layers-1:0][      GainW-1:0]                             srt_gain;
  logic           [     Layers-1:0][    RowExpW-1:0]                             srt_row_exp;
  logic           [     Layers-1:0]                                              srt_live;
  logic           [     Layers-1:0][WeightMantW-1:0]                             srt_weight_mant;
  logic           [     Layers-1:0][            5:0]                             srt_weight_shift;

  assign sel_ready = srt_e_in_ready[srt_in_pick];

  for (genvar engine = 0; engine < SortEngines; engine++) begin : g_sort
    ilm_order_sort #(
        .Cfg(Cfg)
    ) u_sort (
        .clk             (clk),
        .rst_n           (rst_n),
        .in_valid        (sel_valid && srt_in_pick == SortPickW'(engine)),
        .in_ready        (srt_e_in_ready[engine]),
        .in_header       (sel_header),
        .in_rows         (sel_rows),
        .in_select_valid (sel_select_valid),
        .in_select       (sel_select),
        .in_gain         (sel_gain),
        .in_row_exp      (sel_row_exp),
        .in_live         (sel_live),
        .in_weight_mant  (sel_weight_mant),
        .in_weight_shift (sel_weight_shift),
        .pool_req_valid  (pool_req_valid[PoolSort+engine]),
        .pool_req_ready  (pool_req_ready[PoolSort+engine]),
        .pool_a_re       (det_a_re[PoolSort+engine]),
        .pool_a_im       (det_a_im[PoolSort+engine]),
        .pool_b_re       (det_b_re[PoolSort+engine]),
        .pool_b_im       (det_b_im[PoolSort+engine]),
        .pool_conj       (pool_conj[PoolSort+engine]),
        .pool_tag        (pool_tag[PoolSort+engine]),
        .pool_rsp_valid  (pool_rsp_valid[PoolSort+engine]),
        .pool_rsp_tag    (pool_rsp_tag[PoolSort+engine]),
        .pool_rsp_re     (det_rsp_re),
        .pool_rsp_im     (det_rsp_im),
        .rsqrt_req_valid (rs_req_valid[RsqrtSort+engine]),
        .rsqrt_req_ready (rs_req_ready[RsqrtSort+engine]),
        .rsqrt_req       (rs_req[RsqrtSort+engine]),
        .rsqrt_rsp_valid (rs_rsp_valid[RsqrtSort+engine]),
        .rsqrt_rsp       (rsqrt_rsp),
        .out_valid       (srt_e_valid[engine]),
        .out_ready       (srt_ready && srt_out_pick == SortPickW'(engine)),
        .out_header      (srt_e_header[engine]),
        .out_detect      (srt_e_detect[engine]),
        .out_singular    (srt_e_singular[engine]),
        .out_rows        (srt_e_rows[engine]),
        .out_xi          (srt_e_xi[engine]),
        .out_mse         (srt_e_mse[engine]),
        .out_gain        (srt_e_gain[engine]),
        .out_row_exp     (srt_e_row_exp[engine]),
        .out_live        (srt_e_live[engine]),
        .out_weight_mant (srt_e_weight_mant[engine]),
        .out_weight_shift(srt_e_weight_shift[engine]),
        .sat_inc         (srt_e_sat_inc[engine])
    );
  end

  assign srt_valid = srt_e_valid[srt_out_pick];
  assign srt_header = srt_e_header[srt_out_pick];
  assign srt_detect = srt_e_detect[srt_out_pick];
  assign srt_singular = srt_e_singular[srt_out_pick];
  assign srt_rows = srt_e_rows[srt_out_pick];
  assign srt_xi = srt_e_xi[srt_out_pick];
  assign srt_mse = srt_e_mse[srt_out_pick];
  assign srt_gain = srt_e_gain[srt_out_pick];
  assign srt_row_exp = srt_e_row_exp[srt_out_pick];
  assign srt_live = srt_e_live[srt_out_pick];
  assign srt_weight_mant = srt_e_weight_mant[srt_out_pick];
  assign srt_weight_shift = srt_e_weight_shift[srt_out_pick];

  function automatic logic [SelectPickW-1:0] next_select(logic [SelectPickW-1:0] pick);
    return (32'(pick) == SelectEngines - 1) ? '0 : pick + 1'b1;
  endfunction

  function automatic logic [SortPickW-1:0] next_sort(logic [SortPickW-1:0] pick);
    return (32'(pick) == SortEngines - 1) ? '0 : pick + 1'b1;
  endfunction

  // jobs go to the engines in turn and leave them in the same turn, so job order holds
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_in_pick  <= '0;
      sel_out_pick <= '0;
      srt_in_pick  <= '0;
      srt_out_pick <= '0;
    end else begin
      if (cor_valid && cor_ready) begin
        sel_in_pick <= next_select(sel_in_pick);
      end
      if (sel_valid && sel_ready) begin
        sel_out_pick <= next_select(sel_out_pick);
        srt_in_pick  <= next_sort(srt_in_pick);
      end
      if (srt_valid && srt_ready) begin
        srt_out_pick <= next_sort(srt_out_pick);
      end
    end
  end

  logic [WeightIncW-1:0] sel_sat_inc;
  logic [WeightIncW-1:0] srt_sat_inc;

  always_comb begin
    sel_sat_inc = '0;
    srt_sat_inc = '0;
    for (int engine = 0; engine < SelectEngines; engine++) begin
      sel_sat_inc += WeightIncW'(sel_e_sat_inc[engine]);
    end
    for (int engine = 0; engine < SortEngines; engine++) begin
      srt_sat_inc += WeightIncW'(srt_e_sat_inc[engine]);
    end
  end

  // stage weights, gains and feedback terms

  logic                                                      stg_valid;
  logic                                                      stg_ready;
  ilm_qr_header_t                                            stg_header;
  logic           [Layers-1:0][     Layers-1:0][  2*QrW-1:0] stg_rows;
  logic           [Layers-1:0][      GainW-1:0]              stg_gain;
  logic           [Layers-1:0][    RowExpW-1:0]              stg_row_exp;
  logic           [Layers-1:0]                               stg_live;
  logic           [Layers-1:0][WeightMantW-1:0]              stg_weight_mant;
  logic           [Layers-1:0][            5:0]              stg_weight_shift;
  logic           [Layers-1:0][     Layers-1:0][2*CoefW-1:0] stg_feedback;
  logic signed    [  ExpW-1:0]                               stg_feedback_shift;
  logic           [  IncW-1:0]                               stg_sat_inc;

  ilm_order_stage #(
      .Cfg(Cfg)
  ) u_stage (
      .clk               (clk),
      .rst_n             (rst_n),
      .in_valid          (srt_valid),
      .in_ready          (srt_ready),
      .in_header         (srt_header),
      .in_detect         (srt_detect),
      .in_singular       (srt_singular),
      .in_rows           (srt_rows),
      .in_xi             (srt_xi),
      .in_mse            (srt_mse),
      .in_gain           (srt_gain),
      .in_row_exp        (srt_row_exp),
      .in_live           (srt_live),
      .in_weight_mant    (srt_weight_mant),
      .in_weight_shift   (srt_weight_shift),
      .pool_req_valid    (pool_req_valid[PoolStage]),
      .pool_req_ready    (pool_req_ready[PoolStage]),
      .pool_a_re         (det_a_re[PoolStage]),
      .pool_a_im         (det_a_im[PoolStage]),
      .pool_b_re         (det_b_re[PoolStage]),
      .pool_b_im         (det_b_im[PoolStage]),
      .pool_conj         (pool_conj[PoolStage]),
      .pool_tag          (pool_tag[PoolStage]),
      .pool_rsp_valid    (pool_rsp_valid[PoolStage]),
      .pool_rsp_tag      (pool_rsp_tag[PoolStage]),
      .pool_rsp_re       (det_rsp_re),
      .pool_rsp_im       (det_rsp_im),
      .rsqrt_req_valid   (rs_req_valid[RsqrtStage+:2]),
      .rsqrt_req_ready   (rs_req_ready[RsqrtStage+:2]),
      .rsqrt_req         (rs_req[RsqrtStage+:2]),
      .rsqrt_rsp_valid   (rs_rsp_valid[RsqrtStage+:2]),
      .rsqrt_rsp         (rsqrt_rsp),
      .out_valid         (stg_valid),
      .out_ready         (stg_ready),
      .out_header        (stg_header),
      .out_rows          (stg_rows),
      .out_gain          (stg_gain),
      .out_row_exp       (stg_row_exp),
      .out_live          (stg_live),
      .out_weight_mant   (stg_weight_mant),
      .out_weight_shift  (stg_weight_shift),
      .out_feedback      (stg_feedback),
      .out_feedback_shift(stg_feedback_shift),
      .sat_inc           (stg_sat_inc)
  );

  // filter

  logic                                                            flt_in_valid;
  logic                                                            flt_in_ready;
  logic                                                            f_write;
  logic           [PairW+BlockW-1:0]                               f_write_addr;
  logic           [      FWordW-1:0]                               f_write_data;
  logic                                                            f_half;
  logic                                                            flt_valid;
  logic                                                            flt_ready;
  ilm_qr_header_t                                                  flt_header;
  logic           [      Layers-1:0][    RowExpW-1:0]              flt_row_exp;
  logic           [      Layers-1:0][       PhiW-1:0]              flt_row_bits;
  logic           [      Layers-1:0]                               flt_live;
  logic           [      Layers-1:0][WeightMantW-1:0]              flt_weight_mant;
  logic           [      Layers-1:0][            5:0]              flt_weight_shift;
  logic           [      Layers-1:0][     Layers-1:0][2*CoefW-1:0] flt_feedback;
  logic signed    [        ExpW-1:0]                               flt_feedback_shift;

  // a job enters the filter only once its Q1 rows are all written
  assign flt_in_valid = stg_valid && q_full[q_read_slot];
  assign stg_ready = flt_in_ready && q_full[q_read_slot];

  ilm_order_filter #(
      .Cfg(Cfg)
  ) u_filter (
      .clk               (clk),
      .rst_n             (rst_n),
      .in_valid          (flt_in_valid),
      .in_ready          (flt_in_ready),
      .in_header         (stg_header),
      .in_tau            (stg_rows),
      .in_gain           (stg_gain),
      .in_row_exp        (stg_row_exp),
      .in_live           (stg_live),
      .in_weight_mant    (stg_weight_mant),
      .in_weight_shift   (stg_weight_shift),
      .in_feedback       (stg_feedback),
      .in_feedback_shift (stg_feedback_shift),
      .q_read            (q_read),
      .q_read_port       (q_read_port),
      .q_read_data       (q_read_data),
      .q_release         (q_release),
      .pool_req_valid    (pool_req_valid[PoolFilter]),
      .pool_req_ready    (pool_req_ready[PoolFilter]),
      .pool_a_re         (flt_a_re),
      .pool_a_im         (flt_a_im),
      .pool_b_re         (flt_b_re),
      .pool_b_im         (flt_b_im),
      .pool_rsp_re       (pool_rsp_re[FilterGroup*Layers+:2*Layers]),
      .pool_rsp_im       (pool_rsp_im[FilterGroup*Layers+:2*Layers]),
      .f_write           (f_write),
      .f_write_addr      (f_write_addr),
      .f_write_data      (f_write_data),
      .out_valid         (flt_valid),
      .out_ready         (flt_ready),
      .out_header        (flt_header),
      .out_row_exp       (flt_row_exp),
      .out_row_bits      (flt_row_bits),
      .out_live          (flt_live),
      .out_weight_mant   (flt_weight_mant),
      .out_weight_shift  (flt_weight_shift),
      .out_feedback      (flt_feedback),
      .out_feedback_shift(flt_feedback_shift)
  );

  // filter words, one half per job

  logic                    f_read;
  logic [PairW+BlockW-1:0] f_read_addr;
  logic [      FWordW-1:0] f_read_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_half <= 1'b0;
    end else if (flt_valid && flt_ready) begin
      f_half <= !f_half;
    end
  end

  ilm_ram_1r1w #(
      .Words(2 << (PairW + BlockW)),
      .Width(FWordW)
  ) u_f_ram (
      .clk  (clk),
      .we   (f_write),
      .waddr({f_half, f_write_addr}),
      .wdata(f_write_data),
      .re   (f_read),
      .raddr({!f_half, f_read_addr}),
      .rdata(f_read_data)
  );

  // output

  logic [IncW-1:0] out_sat_inc;

  ilm_order_output #(
      .Cfg(Cfg)
  ) u_output (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (flt_valid),
      .in_ready         (flt_ready),
      .in_header        (flt_header),
      .in_row_exp       (flt_row_exp),
      .in_row_bits      (flt_row_bits),
      .in_live          (flt_live),
      .in_weight_mant   (flt_weight_mant),
      .in_weight_shift  (flt_weight_shift),
      .in_feedback      (flt_feedback),
      .in_feedback_shift(flt_feedback_shift),
      .f_read           (f_read),
      .f_read_addr      (f_read_addr),
      .f_read_data      (f_read_data),
      .ws_write_valid   (ws_write_valid),
      .ws_write_ready   (ws_write_ready),
      .ws_write         (ws_write),
      .sat_inc          (out_sat_inc)
  );

  logic [WeightIncW-1:0] sat_sum;

  assign sat_sum = WeightIncW'(inv_sat_inc) + WeightIncW'(cor_sat_inc) + sel_sat_inc + srt_sat_inc
      + WeightIncW'(stg_sat_inc) + WeightIncW'(out_sat_inc);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_inc <= '0;
    end else begin
      sat_inc <= sat_sum;
    end
  end

`ifndef SYNTHESIS
  ilm_order_qr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      qr_valid && !qr_ready |=> qr_valid && $stable(
      qr_word
  ));
  ilm_order_header_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      qr_valid && cap_state == CAP_HEADER |-> qr_word.kind == ILM_QRW_HEADER);
  ilm_order_body_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      qr_valid && cap_state == CAP_BODY |-> qr_word.kind != ILM_QRW_HEADER);
  ilm_order_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(q_write_slot) < Slots && 32'(q_read_slot) < Slots);
  ilm_order_q_row_range :
  assert property (@(posedge clk) disable iff (!rst_n) take_q |-> 32'(qr_word.row) < Ports);

  // saturation flags of the cycle, summed without a width limit
  localparam int unsigned SatFlags = order_sat_flags(Cfg);

  int unsigned sat_flags;

  always_comb begin
    sat_flags = 32'(inv_sat_inc) + 32'(cor_sat_inc) + 32'(stg_sat_inc) + 32'(out_sat_inc);
    for (int engine = 0; engine < SelectEngines; engine++) begin
      sat_flags += 32'(sel_e_sat_inc[engine]);
    end
    for (int engine = 0; engine < SortEngines; engine++) begin
      sat_flags += 32'(srt_e_sat_inc[engine]);
    end
  end

  ilm_order_sat_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      sat_flags <= SatFlags && 32'(sat_sum) == sat_flags);
  ilm_order_job_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ws_write_valid && ws_write_ready && !ws_write.last |=> !ws_write_valid
      || ws_write.seq == $past(
      ws_write.seq
  ));

  // jobs leave in header order
  localparam int unsigned TakenDepth = 16;
  localparam int unsigned TakenW = $clog2(TakenDepth);

  logic [  SeqW-1:0] taken_seq   [TakenDepth];
  logic [TakenW-1:0] taken_head;
  logic [TakenW-1:0] taken_tail;
  logic [  TakenW:0] taken_count;
  logic              write_open;
  logic              write_end;

  assign write_end = ws_write_valid && ws_write_ready && ws_write.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_head  <= '0;
      taken_tail  <= '0;
      taken_count <= '0;
      write_open  <= 1'b0;
    end else begin
      if (take_header) begin
        taken_tail <= taken_tail + 1'b1;
      end
      if (write_end) begin
        taken_head <= taken_head + 1'b1;
      end
      taken_count <= taken_count + (TakenW + 1)'(take_header) - (TakenW + 1)'(write_end);
      if (ws_write_valid && ws_write_ready) begin
        write_open <= !ws_write.last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_header) begin
      taken_seq[taken_tail] <= qr_word.header.job.seq;
    end
  end

  ilm_order_job_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      ws_write_valid && !write_open |-> taken_count != '0 && ws_write.seq == taken_seq[taken_head]);
  ilm_order_job_count :
  assert property (@(posedge clk) disable iff (!rst_n) taken_count < (TakenW + 1)'(TakenDepth));
`endif

endmodule
