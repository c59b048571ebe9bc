module ilm_order_select_tb
  import ilm_pkg::*;
  import ilm_order_bench_pkg::*;
#(
    parameter ilm_cfg_t Base = BenchCfg,
    // The reference configuration needs 16 selection lanes to finish a job at 8 layers within 190
    // cycles. ILM_SELECT_LANES builds the bench with another lane count.
`ifdef ILM_SELECT_LANES
    parameter int unsigned SelectLanes = `ILM_SELECT_LANES,
`else
    parameter int unsigned SelectLanes = Base.order_select_lanes,
`endif
    localparam int unsigned Layers = Base.layers,
    localparam int unsigned PsiWordW = order_psi_word_w(Base),
    localparam int unsigned PsiAddrW = $clog2(OrderPsiSlots * Layers),
    localparam int unsigned TokenW = $bits(ilm_order_token_t),
    localparam int unsigned PiW = OrderPsiW - 1
) (
    input logic clk,
    input logic rst_n,

    input  logic                          in_valid,
    output logic                          in_ready,
    input  logic [            TokenW-1:0] tok_fill,
    input  logic [         LayerCntW-1:0] tok_layers,
    input  logic [                   1:0] tok_mode,
    input  logic [                   3:0] tok_list_size,
    input  logic [     BenchLayers*4-1:0] tok_layer_code,
    input  logic [BenchLayers*LayerW-1:0] tok_perm,
    input  logic                          tok_singular,

    input logic                psi_we,
    input logic [PsiAddrW-1:0] psi_waddr,
    input logic [PsiWordW-1:0] psi_wdata,

    input  logic                other_valid,
    output logic                other_ready,
    input  logic [RsqrtInW-1:0] other_value,
    output logic                other_rsp_valid,

    output logic                       out_valid,
    input  logic                       out_ready,
    output logic                       out_first_valid,
    output logic [         LayerW-1:0] out_first,
    output logic                       out_rest_same,
    output logic [BenchLayers*PiW-1:0] cand_metric,
    output logic [         Layers-1:0] cand_done,
    output logic                       psi_read,

    output logic [WeightIncW-1:0] sat_inc,
    output logic [           7:0] select_lanes
);

  localparam ilm_cfg_t Cfg = '{
      ports: Base.ports,
      layers: Base.layers,
      prbs: Base.prbs,
      ues: Base.ues,
      qr_lanes: Base.qr_lanes,
      qr_lane_macs: Base.qr_lane_macs,
      order_fill_lanes: Base.order_fill_lanes,
      order_front_lanes: Base.order_front_lanes,
      order_select_lanes: SelectLanes,
      order_sort_lanes: Base.order_sort_lanes,
      order_filter_lanes: Base.order_filter_lanes,
      order_rsqrt_units: Base.order_rsqrt_units,
      prec_macs: Base.prec_macs
  };

  ilm_order_token_t token;
  ilm_order_token_t taken;
  ilm_order_token_t result;

  always_comb begin
    token = ilm_order_token_t'(tok_fill);
    token.job.layers = tok_layers;
    token.job.mode = tok_mode;
    token.job.list_size = tok_list_size;
    token.job.layer_code = tok_layer_code;
    token.perm = tok_perm;
    token.singular = tok_singular;
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      taken <= token;
    end
  end

  // Psi RAM, written by the harness as the front step would

  logic                psi_re;
  logic [PsiAddrW-1:0] psi_raddr;
  logic [PsiWordW-1:0] psi_rdata;

  ilm_ram_1r1w #(
      .Words(OrderPsiSlots * Layers),
      .Width(PsiWordW)
  ) u_psi_ram (
      .clk  (clk),
      .we   (psi_we),
      .waddr(psi_waddr),
      .wdata(psi_wdata),
      .re   (psi_re),
      .raddr(psi_raddr),
      .rdata(psi_rdata)
  );

  // reciprocal square root, requester 1 stands in for the sort step

  logic           [1:0] rsqrt_req_valid;
  logic           [1:0] rsqrt_req_ready;
  ilm_rsqrt_req_t [1:0] rsqrt_req;
  logic           [1:0] rsqrt_rsp_valid;
  ilm_rsqrt_rsp_t       rsqrt_rsp;

  assign rsqrt_req_valid[1] = other_valid;
  assign rsqrt_req[1].value = other_value;
  assign rsqrt_req[1].tag = '0;
  assign other_ready = rsqrt_req_ready[1];
  assign other_rsp_valid = rsqrt_rsp_valid[1];

  ilm_rsqrt #(
      .Requesters(2)
  ) u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(rsqrt_req_valid),
      .req_ready(rsqrt_req_ready),
      .req      (rsqrt_req),
      .rsp_valid(rsqrt_rsp_valid),
      .rsp      (rsqrt_rsp)
  );

  ilm_order_select #(
      .Cfg        (Cfg),
      .OrderTokenT(ilm_order_token_t)
  ) u_select (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (in_valid),
      .in_ready       (in_ready),
      .in_token       (token),
      .psi_re         (psi_re),
      .psi_raddr      (psi_raddr),
      .psi_rdata      (psi_rdata),
      .rsqrt_req_valid(rsqrt_req_valid[0]),
      .rsqrt_req_ready(rsqrt_req_ready[0]),
      .rsqrt_req      (rsqrt_req[0]),
      .rsqrt_rsp_valid(rsqrt_rsp_valid[0]),
      .rsqrt_rsp      (rsqrt_rsp),
      .out_valid      (out_valid),
      .out_ready      (out_ready),
      .out_token      (result),
      .sat_inc        (sat_inc)
  );

  assign out_first_valid = result.first_valid;
  assign out_first = result.first;
  assign psi_read = psi_re;
  assign select_lanes = 8'(SelectLanes);

  // every field but the selection's own leaves as it came in
  always_comb begin
    ilm_order_token_t left;
    ilm_order_token_t right;
    left = result;
    right = taken;
    left.first = '0;
    left.first_valid = 1'b0;
    right.first = '0;
    right.first_valid = 1'b0;
    out_rest_same = left == right;
  end

  // candidate metrics, read from inside the step
  always_comb begin
    cand_metric = '0;
    for (int k = 0; k < Layers; k++) begin
      cand_metric[k*PiW+:PiW] = u_select.metric[k];
    end
  end

  assign cand_done = u_select.done;

endmodule
