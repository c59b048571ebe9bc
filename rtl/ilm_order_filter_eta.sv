module ilm_order_filter_eta
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    localparam int unsigned Layers = Cfg.layers,
    localparam int unsigned LayerW = layer_w(Cfg),
    localparam int unsigned LayerCntW = layer_cnt_w(Cfg),
    localparam int unsigned Lanes = Cfg.order_filter_lanes,
    localparam int unsigned Group = (Lanes < ws_entries(Cfg)) ? Lanes : ws_entries(Cfg),
    // stage s keeps ceil(s / Group) words of its terms t < s
    localparam int unsigned Terms = Layers - 1,
    localparam int unsigned SlotWords = Group * (Terms / Group) * (Terms / Group + 1) / 2
        + (Terms / Group + 1) * (Terms % Group),
    localparam int unsigned EtaAddrW = $clog2(2 * SlotWords),
    localparam int unsigned EtaW = 33,
    localparam int unsigned EtaWordW = Group * 2 * EtaW,
    localparam int unsigned TopW = 12,
    localparam int unsigned StageAddrW = $clog2(OrderStageSlots * Layers),
    localparam int unsigned XiWordW = Layers * 2 * OrderXiW,
    localparam int unsigned RoundedW = EtaW + OrderGainW + 1 - 24
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,

    // verilator lint_on SYNCASYNCNET
    input logic                                  start,
    input logic [ LayerCntW-1:0]                 layers,
    input logic                                  detect,
    input logic [    Layers-1:0]                 live,
    input logic [    Layers-1:0][    LayerW-1:0] pivot,
    input logic [    Layers-1:0][           3:0] code,
    input logic [    Layers-1:0][OrderGainW-1:0] fb_gain,
    input logic [    Layers-1:0][      ExpW-1:0] fb_exp,
    input logic [StageAddrW-1:0]                 xi_base,
    input logic                                  slot,

    output logic                  xi_re,
    output logic [StageAddrW-1:0] xi_raddr,
    input  logic [   XiWordW-1:0] xi_rdata,

    output logic                eta_we,
    output logic [EtaAddrW-1:0] eta_waddr,
    output logic [EtaWordW-1:0] eta_wdata,

    output logic                   top_any,
    output logic signed [TopW-1:0] top_exp,
    output logic                   done,

    // phi's gain multiplier, which eta borrows where phi has only one
    // verilator lint_off UNUSEDSIGNAL
    input  logic                         lend_free,
    input  logic signed [  RoundedW-1:0] borrow_p,
    // verilator lint_on UNUSEDSIGNAL
    output logic                         borrow,
    output logic signed [      EtaW-1:0] borrow_a,
    output logic        [OrderGainW-1:0] borrow_b
);

  localparam int unsigned GroupBits = $clog2(Group);
  localparam int unsigned IndexW = $clog2(Layers);
  localparam int unsigned GainOpW = OrderGainW + 1;
  localparam int unsigned JW = 25;
  localparam int unsigned ProductW = EtaW + GainOpW;
  localparam int unsigned EtaDropW = 24;
  localparam int unsigned Cols = (Lanes < Layers) ? Lanes : Layers;
  localparam bit Borrow = Cols < Layers;
  localparam int unsigned SliceW = (OrderGainW + 1) / 2;
  localparam int unsigned MsbW = 6;
  // positions in the item delay line, counted from the cycle after the xi read
  localparam int unsigned AtScale = 1;
  localparam int unsigned AtScaled = AtScale + 2;
  localparam int unsigned AtTerm = AtScaled + 1;
  localparam int unsigned AtEta = AtTerm + 2;
  localparam int unsigned AtStore = AtEta + 1;
  localparam int unsigned AtCandidate = 8;
  localparam int unsigned AtTop = AtCandidate + 1;
  localparam int unsigned Depth = AtTop + 1;

  typedef struct packed {
    logic              valid;
    logic [IndexW-1:0] stage;
    logic [IndexW-1:0] term;
    logic              part;
    logic              final_item;
  } item_t;

  function automatic int unsigned eta_base(logic [IndexW-1:0] stage);
    int unsigned base;
    base = 0;
    for (int unsigned index = 1; index < Layers; index++) begin
      if (index < 32'(stage)) begin
        base += (index + Group - 1) / Group;
      end
    end
    return base;
  endfunction

  // 1/sqrt(c_M) as J_M * 2^-j_M
  function automatic logic [JW-1:0] inverse_root(logic [3:0] value);
    case (value)
      ILM_MOD_QPSK: return JW'(11863283);
      ILM_MOD_QAM16: return JW'(10610843);
      ILM_MOD_QAM64: return JW'(10355123);
      default: return JW'(10294030);
    endcase
  endfunction

  // program of the detection modes: stages s = 1 .. L-1, terms t < s, real then imaginary part.
  // The multiplier takes chi g_s two cycles after a part is issued and a J_M three cycles later.
  // With a multiplier of its own a part is issued every other cycle. On phi's multiplier a part
  // waits for a cycle in which both uses find it free, and none of an earlier part's.

  logic              running;
  logic [IndexW-1:0] stage;
  logic [IndexW-1:0] term;
  logic              part;
  logic [IndexW-1:0] last_stage;
  logic              stage_end;
  logic              job_end;
  logic              issue;

  assign stage_end = part && term + 1'b1 == stage;
  assign job_end   = stage_end && stage == last_stage;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      stage <= '0;
      term <= '0;
      part <= 1'b0;
      last_stage <= '0;
    end else if (start) begin
      running <= detect && layers > LayerCntW'(1);
      stage <= IndexW'(1);
      term <= '0;
      part <= 1'b0;
      last_stage <= IndexW'(layers - 1'b1);
    end else if (issue) begin
      part <= !part;
      if (part) begin
        term <= term + 1'b1;
      end
      if (stage_end) begin
        term  <= '0;
        stage <= stage + 1'b1;
      end
      if (job_end) begin
        running <= 1'b0;
      end
    end
  end

  item_t item[Depth];
  item_t issued;

  if (Borrow) begin : g_borrow_issue
    assign issue = running && lend_free && !item[AtTerm-AtScale-1].valid;
  end else begin : g_own_issue
    logic wait_cycle;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_cycle <= 1'b0;
      end else if (start) begin
        wait_cycle <= 1'b0;
      end else if (running) begin
        wait_cycle <= !wait_cycle;
      end
    end

    assign issue = running && !wait_cycle;
  end

  assign xi_re = issue;
  assign xi_raddr = xi_base + StageAddrW'(stage);

  always_comb begin
    issued = '0;
    issued.valid = issue;
    issued.stage = stage;
    issued.term = term;
    issued.part = part;
    issued.final_item = job_end;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < Depth; index++) begin
        item[index] <= '0;
      end
    end else begin
      item[0] <= issued;
      for (int index = 1; index < Depth; index++) begin
        item[index] <= item[index-1];
      end
    end
  end

  // chi = xi^s at column p_t

  logic signed [  OrderXiW-1:0] chi;
  logic        [OrderGainW-1:0] gain;

  always_ff @(posedge clk) begin
    chi <= '0;
    for (int column = 0; column < Layers; column++) begin
      if (32'(pivot[item[0].term]) == column) begin
        chi <= xi_rdata[(2*column+(item[0].part?1 : 0))*OrderXiW+:OrderXiW];
      end
    end
    gain <= fb_gain[item[0].stage];
  end

  // a = rnd(chi g_s, 24), then eta = rnd(a J, 24), through one multiplier whose addend is the
  // rounding constant

  logic signed [      EtaW-1:0] mult_a;
  logic        [OrderGainW-1:0] mult_b;
  logic signed [  RoundedW-1:0] rounded;
  logic signed [      EtaW-1:0] a_term;
  logic        [        JW-1:0] j_term;
  logic signed [      EtaW-1:0] eta;

  assign mult_a = item[AtScale].valid ? EtaW'(chi) : a_term;
  assign mult_b = item[AtScale].valid ? gain : OrderGainW'(j_term);

  if (Borrow) begin : g_borrow
    assign borrow   = item[AtScale].valid || item[AtTerm].valid;
    assign borrow_a = mult_a;
    assign borrow_b = mult_b;
    assign rounded  = borrow_p;
  end else begin : g_mult
    assign borrow   = 1'b0;
    assign borrow_a = '0;
    assign borrow_b = '0;

    ilm_order_mult #(
        .AW     (EtaW),
        .BW     (OrderGainW),
        .ASigned(1'b1),
        .BSigned(1'b0),
        .PW     (ProductW),
        .DropW  (EtaDropW),
        .SliceW (SliceW)
    ) u_mult (
        .clk   (clk),
        .a     (mult_a),
        .b     (mult_b),
        .addend(ProductW'(1 << (EtaDropW - 1))),
        .p     (rounded)
    );
  end

  always_ff @(posedge clk) begin
    if (item[AtScaled].valid) begin
      a_term <= EtaW'(rounded);
      j_term <= inverse_root(code[item[AtScaled].term]);
    end
    if (item[AtEta].valid) begin
      eta <= EtaW'(rounded);
    end
  end

  // eta words, Group terms of one stage each

  logic signed [EtaW-1:0] eta_re;
  logic [31:0] place;
  logic [EtaAddrW-1:0] slot_base;

  assign place = 32'(item[AtStore].term) & (Group - 1);
  assign slot_base = slot ? EtaAddrW'(SlotWords) : '0;

  always_ff @(posedge clk) begin
    if (!item[AtStore].part) begin
      eta_re <= eta;
    end
  end

  assign eta_we = item[AtStore].valid && item[AtStore].part
      && (place == Group - 1 || item[AtStore].term + 1'b1 == item[AtStore].stage);
  assign eta_waddr = slot_base + EtaAddrW'(eta_base(
      item[AtStore].stage
  ) + (32'(item[AtStore].term) >> GroupBits));

  if (Group > 1) begin : g_staging
    logic [Group-1:0][2*EtaW-1:0] staging;

    always_ff @(posedge clk) begin
      if (item[AtStore].valid && item[AtStore].part) begin
        for (int index = 0; index < Group; index++) begin
          if (place == index) begin
            staging[index] <= {eta, eta_re};
          end
        end
      end
    end

    always_comb begin
      for (int index = 0; index < Group; index++) begin
        eta_wdata[index*2*EtaW+:2*EtaW] = (place == index) ? {eta, eta_re} : staging[index];
      end
    end
  end else begin : g_direct
    assign eta_wdata = {eta, eta_re};
  end

  // feedback shift: the largest floor(log2 m_st) + e_st over live pairs

  logic [EtaW-1:0] pair_magnitudes;
  logic [MsbW-1:0] pair_msb;
  logic [EtaW-1:0] pair_or;
  logic signed [TopW-1:0] pair_exp;
  logic pair_live;

  ilm_order_filter_msb #(
      .W   (EtaW),
      .MsbW(MsbW)
  ) u_msb (
      .first     (eta),
      .second    (eta_re),
      .magnitudes(pair_magnitudes),
      .value     (pair_or),
      .index     (pair_msb)
  );

  always_ff @(posedge clk) begin
    pair_or <= pair_magnitudes;
    // e_st = 2 b_s + 66 - k_M(s) - j_M(t), with k_M = 24 - code and j_M = 23 + code
    pair_exp <= TopW'($signed(
        fb_exp[item[AtStore].stage]
    )) * 2 + TopW'(19) + TopW'(code[item[AtStore].stage]) - TopW'(code[item[AtStore].term]);
    pair_live <= detect && live[IndexW'(item[AtStore].stage)] && live[IndexW'(item[AtStore].term)];
  end

  logic signed [TopW-1:0] candidate;
  logic candidate_ok;
  logic take;

  always_ff @(posedge clk) begin
    candidate <= TopW'(pair_msb) + pair_exp;
  end

  assign take = candidate_ok && (!top_any || candidate > top_exp);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_ok <= 1'b0;
      top_any <= 1'b0;
      top_exp <= '0;
      done <= 1'b0;
    end else begin
      candidate_ok <= item[AtCandidate].valid && item[AtCandidate].part && pair_live
          && pair_or != '0;
      if (start) begin
        top_any <= 1'b0;
        top_exp <= '0;
      end else if (take) begin
        top_any <= 1'b1;
        top_exp <= candidate;
      end
      done <= (start && (!detect || layers <= LayerCntW'(1)))
          || (item[AtTop].valid && item[AtTop].final_item);
    end
  end

  // assertions

`ifndef SYNTHESIS
  ilm_order_filter_eta_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !running);

  ilm_order_filter_eta_one_product :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(item[AtScale].valid && item[AtTerm].valid));

  ilm_order_filter_eta_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      item[AtScaled].valid || item[AtEta].valid |->
      rounded == RoundedW'(EtaW'(rounded)));
`endif

endmodule
