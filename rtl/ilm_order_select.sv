module ilm_order_select
  import ilm_pkg::*;
#(
    parameter  ilm_cfg_t    Cfg         = IlmCfgRef,
    parameter  type         OrderTokenT,
    localparam int unsigned Layers      = Cfg.layers,
    localparam int unsigned WeightIncW  = weight_inc_w(Cfg),
    localparam int unsigned PsiWordW    = order_psi_word_w(Cfg),
    localparam int unsigned PsiAddrW    = $clog2(OrderPsiSlots * Layers)
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic       in_valid,
    output logic       in_ready,
    input  OrderTokenT in_token,

    output logic                psi_re,
    output logic [PsiAddrW-1:0] psi_raddr,
    input  logic [PsiWordW-1:0] psi_rdata,

    output logic           rsqrt_req_valid,
    input  logic           rsqrt_req_ready,
    output ilm_rsqrt_req_t rsqrt_req,
    input  logic           rsqrt_rsp_valid,
    input  ilm_rsqrt_rsp_t rsqrt_rsp,

    output logic       out_valid,
    input  logic       out_ready,
    output OrderTokenT out_token,

    output logic [WeightIncW-1:0] sat_inc
);

  localparam int unsigned Lanes = Cfg.order_select_lanes;
  localparam int unsigned LayerW = layer_w(Cfg);
  localparam int unsigned LayerCntW = layer_cnt_w(Cfg);
  localparam int unsigned Engines = (Lanes < Layers) ? Lanes : Layers;
  localparam int unsigned EngineLanes = Lanes / Engines;
  localparam int unsigned Slots = (Layers + Engines - 1) / Engines;
  // engines shared by candidates have time to spare, so they form one x value a lane and beat
  localparam int unsigned XPerLane = (Slots > 1) ? 1 : 2;
  localparam int unsigned RowW = (Layers > 1) ? $clog2(Layers) : 1;
  localparam int unsigned PsiSlotW = (OrderPsiSlots > 1) ? $clog2(OrderPsiSlots) : 1;
  localparam int unsigned PiW = OrderPsiW - 1;
  localparam int unsigned IotaW = QrW + 1;
  localparam int unsigned GainW = 2;
  localparam int unsigned HalfW = QrW / 2;
  localparam int unsigned SatW = $clog2(2 * EngineLanes + 1);
  localparam int unsigned SumSatW = $clog2(2 * Lanes + 1);

  typedef logic [RowW-1:0] row_t;

  typedef enum logic [2:0] {
    SEL_IDLE,
    SEL_LOAD,
    SEL_RUN,
    SEL_PICK,
    SEL_DONE
  } sel_state_e;

  // list gain exponent g of a candidate's layer, and whether it is unbounded
  function automatic logic [GainW:0] list_gain(logic [3:0] code, logic [3:0] list_size);
    logic [3:0] size;
    size = (list_size > 4'd8) ? 4'd8 : list_size;
    if (code < ILM_MOD_QPSK || code > ILM_MOD_QAM256 || size <= 4'd1) begin
      return {1'b0, 2'd0};
    end
    if (size == 4'd2) begin
      return {1'b0, 2'd1};
    end
    if (size == 4'd3) begin
      return {1'b0, 2'd2};
    end
    if (code == ILM_MOD_QPSK) begin
      return {1'b1, 2'd0};
    end
    return {1'b0, (size == 4'd8) ? 2'd3 : 2'd2};
  endfunction

  function automatic logic selects(logic [1:0] mode, logic [3:0] list_size,
                                   logic [LayerCntW-1:0] layers, logic singular);
    return mode == ILM_MODE_CHASE && list_size >= 4'd2 && layers >= LayerCntW'(2) && !singular;
  endfunction

  sel_state_e state;
  OrderTokenT token;
  logic [PsiSlotW-1:0] psi_slot;
  row_t load_row;
  logic start;

  assign in_ready = state == SEL_IDLE;
  assign start = in_valid && in_ready && selects(
      in_token.job.mode, in_token.job.list_size, in_token.job.layers, in_token.singular
  );

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      token <= in_token;
    end
  end

  // Psi rows of the job's slot, one a cycle, data the cycle after

  logic row_valid;
  row_t row_index;

  assign psi_re = state == SEL_LOAD;
  assign psi_raddr = PsiAddrW'(32'(psi_slot) * Layers + 32'(load_row));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid <= 1'b0;
      row_index <= '0;
    end else begin
      row_valid <= psi_re;
      row_index <= load_row;
    end
  end

  // candidates' rsqrt requests: the lowest pending one, held while it waits for a grant

  logic [Layers-1:0] req_pending;
  logic [PiW-1:0] req_value[Layers];
  logic [Layers-1:0] req_grant;
  logic held;
  row_t held_index;
  row_t req_index;

  always_comb begin
    req_index = '0;
    for (int k = Layers - 1; k >= 0; k--) begin
      if (req_pending[k]) begin
        req_index = row_t'(k);
      end
    end
    if (held) begin
      req_index = held_index;
    end
  end

  assign rsqrt_req_valid = held || req_pending != '0;
  assign rsqrt_req.value = RsqrtInW'(req_value[req_index]);
  assign rsqrt_req.tag   = RsqrtTagW'(req_index);

  always_comb begin
    req_grant = '0;
    req_grant[req_index] = rsqrt_req_valid && rsqrt_req_ready;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= 1'b0;
      held_index <= '0;
    end else begin
      held <= rsqrt_req_valid && !rsqrt_req_ready;
      held_index <= req_index;
    end
  end

  // iota = rnd(m * m, 24) of each answer, in two halves of m

  logic iota_valid_1;
  row_t iota_candidate_1;
  logic signed [ExpW-1:0] iota_exponent_1;
  logic [2*HalfW-1:0] iota_low_1;
  logic [HalfW+QrW:0] iota_high_1;
  logic [IotaW-1:0] iota_value;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iota_valid_1 <= 1'b0;
    end else begin
      iota_valid_1 <= rsqrt_rsp_valid;
    end
  end

  // m * m = (h (h 2^12 + 2 l)) 2^12 + l * l for the halves h and l of m, which takes fewer
  // partial products than m * l and m * h
  always_ff @(posedge clk) begin
    logic [QrW:0] middle;
    middle = {1'b0, rsqrt_rsp.mant[QrW-1:HalfW], HalfW'(0)}
        + (QrW + 1)'({rsqrt_rsp.mant[HalfW-1:0], 1'b0});
    iota_candidate_1 <= row_t'(rsqrt_rsp.tag);
    iota_exponent_1 <= rsqrt_rsp.exponent;
    iota_low_1 <= (2 * HalfW)'(rsqrt_rsp.mant[HalfW-1:0]) * (2 * HalfW)'(rsqrt_rsp.mant[HalfW-1:0]);
    iota_high_1 <= (HalfW + QrW + 1)'(rsqrt_rsp.mant[QrW-1:HalfW]) * (HalfW + QrW + 1)'(middle);
  end

  always_comb begin
    logic [2*QrW:0] square;
    square = (2 * QrW + 1)'(iota_low_1) + ((2 * QrW + 1)'(iota_high_1) << HalfW)
        + (2 * QrW + 1)'(1 << (QrW - 1));
    iota_value = IotaW'(square >> QrW);
  end

  // engines, candidate k = slot * Engines + engine

  if (Lanes % Engines != 0) begin : g_lanes_check
    $error("order_select_lanes must be below the layer count or a multiple of it");
  end

  logic [Layers-1:0] done;
  logic [PiW-1:0] metric[Layers];
  logic [SatW-1:0] engine_sat[Engines];
  logic [Layers-1:0][GainW-1:0] gain_shift;
  logic [Layers-1:0] gain_unbounded;

  always_comb begin
    for (int k = 0; k < Layers; k++) begin
      logic [GainW:0] gain;
      gain = list_gain(token.job.layer_code[token.perm[k]], token.job.list_size);
      gain_shift[k] = gain[GainW-1:0];
      gain_unbounded[k] = gain[GainW];
    end
  end

  for (genvar engine = 0; engine < Engines; engine++) begin : g_engine
    logic [Slots-1:0] slot_pending;
    logic [Slots-1:0][PiW-1:0] slot_value;
    logic [Slots-1:0] slot_grant;
    logic [Slots-1:0] slot_done;
    logic [Slots-1:0][PiW-1:0] slot_metric;
    logic [Slots-1:0][GainW-1:0] slot_gain_shift;
    logic [Slots-1:0] slot_gain_unbounded;

    for (genvar slot = 0; slot < Slots; slot++) begin : g_map
      localparam int unsigned K = slot * Engines + engine;
      if (K < Layers) begin : g_used
        assign req_pending[K] = slot_pending[slot];
        assign req_value[K] = slot_value[slot];
        assign slot_grant[slot] = req_grant[K];
        assign done[K] = slot_done[slot];
        assign metric[K] = slot_metric[slot];
        assign slot_gain_shift[slot] = gain_shift[K];
        assign slot_gain_unbounded[slot] = gain_unbounded[K];
      end else begin : g_unused
        assign slot_grant[slot] = 1'b0;
        assign slot_gain_shift[slot] = '0;
        assign slot_gain_unbounded[slot] = 1'b0;
      end
    end

    ilm_order_select_engine #(
        .Cfg         (Cfg),
        .Engine      (engine),
        .Engines     (Engines),
        .Slots       (Slots),
        .Lanes       (EngineLanes),
        .XPerLane    (XPerLane),
        .OperandStage(Slots > 1)
    ) u_engine (
        .clk           (clk),
        .rst_n         (rst_n),
        .start         (start),
        .layers        (in_token.job.layers),
        .gain_shift    (slot_gain_shift),
        .gain_unbounded(slot_gain_unbounded),
        .row_valid     (row_valid),
        .row_index     (row_index),
        .row_data      (psi_rdata),
        .iota_valid    (iota_valid_1),
        .iota_candidate(iota_candidate_1),
        .iota_value    (iota_value),
        .iota_exponent (iota_exponent_1),
        .req_pending   (slot_pending),
        .req_value     (slot_value),
        .req_grant     (slot_grant),
        .done          (slot_done),
        .metric        (slot_metric),
        .sat_count     (engine_sat[engine])
    );
  end

  // k*: least metric, lowest k on a tie

  logic [Layers-1:0] candidates;
  logic [Layers-1:0][Layers-1:0] less;
  row_t chosen;

  always_comb begin
    for (int k = 0; k < Layers; k++) begin
      candidates[k] = 32'(token.job.layers) > k;
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < Layers; k++) begin
      for (int other = 0; other < Layers; other++) begin
        less[k][other] <= (k > other) && (metric[k] < metric[other]);
      end
    end
  end

  always_comb begin
    chosen = '0;
    for (int k = Layers - 1; k >= 0; k--) begin
      logic wins;
      wins = candidates[k];
      for (int other = 0; other < Layers; other++) begin
        if (other < k && candidates[other] && !less[k][other]) begin
          wins = 1'b0;
        end
        if (other > k && candidates[other] && less[other][k]) begin
          wins = 1'b0;
        end
      end
      if (wins) begin
        chosen = row_t'(k);
      end
    end
  end

  // job sequence

  logic selecting;
  logic all_done;

  assign all_done = (done & candidates) == candidates;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= SEL_IDLE;
      psi_slot <= '0;
      load_row <= '0;
      selecting <= 1'b0;
    end else begin
      case (state)
        SEL_IDLE: begin
          if (in_valid) begin
            selecting <= selects(
                in_token.job.mode, in_token.job.list_size, in_token.job.layers, in_token.singular
            );
            load_row <= '0;
            state <= selects(
                in_token.job.mode, in_token.job.list_size, in_token.job.layers, in_token.singular
            ) ? SEL_LOAD : SEL_DONE;
          end
        end
        SEL_LOAD: begin
          load_row <= load_row + 1'b1;
          if (32'(load_row) + 1 == 32'(token.job.layers)) begin
            state <= SEL_RUN;
          end
        end
        SEL_RUN: begin
          if (all_done) begin
            state <= SEL_PICK;
          end
        end
        SEL_PICK: state <= SEL_DONE;
        SEL_DONE: begin
          if (out_ready) begin
            state <= SEL_IDLE;
            psi_slot <= (32'(psi_slot) + 1 == OrderPsiSlots) ? '0 : psi_slot + 1'b1;
          end
        end
        default:  state <= SEL_IDLE;
      endcase
    end
  end

  logic [LayerW-1:0] first;

  always_ff @(posedge clk) begin
    if (state == SEL_PICK) begin
      first <= LayerW'(chosen);
    end
  end

  always_comb begin
    out_token = token;
    out_token.first_valid = selecting;
    out_token.first = selecting ? first : '0;
  end

  assign out_valid = state == SEL_DONE;

  // saturations of W

  logic [SumSatW-1:0] sat_sum;

  always_comb begin
    sat_sum = '0;
    for (int engine = 0; engine < Engines; engine++) begin
      sat_sum = sat_sum + SumSatW'(engine_sat[engine]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_inc <= '0;
    end else begin
      sat_inc <= WeightIncW'(sat_sum);
    end
  end

  // assertions

`ifndef SYNTHESIS
  ilm_order_select_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_token
  ));

  ilm_order_select_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsqrt_req_valid && !rsqrt_req_ready |=> rsqrt_req_valid && $stable(
      rsqrt_req
  ));

  ilm_order_select_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsqrt_rsp_valid |-> state == SEL_RUN || state == SEL_LOAD);

  ilm_order_select_sat_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(sat_inc) <= order_step_sat_flags(Lanes));
`endif

endmodule
