module ilm_order_pool
  import ilm_pkg::*;
#(
    parameter int unsigned Requesters = 2,
    parameter int unsigned Lanes = 16,
    parameter int unsigned AW = 32,
    parameter int unsigned BW = 26,
    parameter int unsigned TagBits = 8,
    localparam int unsigned PW = AW + BW + 1,
    localparam int unsigned RequesterW = (Requesters > 1) ? $clog2(Requesters) : 1
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic [Requesters-1:0]                      req_valid,
    output logic [Requesters-1:0]                      req_ready,
    input  logic [Requesters-1:0][  Lanes-1:0][AW-1:0] req_a_re,
    input  logic [Requesters-1:0][  Lanes-1:0][AW-1:0] req_a_im,
    input  logic [Requesters-1:0][  Lanes-1:0][BW-1:0] req_b_re,
    input  logic [Requesters-1:0][  Lanes-1:0][BW-1:0] req_b_im,
    input  logic [Requesters-1:0]                      req_conj,
    input  logic [Requesters-1:0][TagBits-1:0]         req_tag,

    output logic [Requesters-1:0]         rsp_valid,
    output logic [   TagBits-1:0]         rsp_tag,
    output logic [     Lanes-1:0][PW-1:0] rsp_re,
    output logic [     Lanes-1:0][PW-1:0] rsp_im
);

  localparam int unsigned ProdW = AW + BW;
  localparam int unsigned Latency = 4;

  // round-robin grant, one request per cycle

  logic [RequesterW-1:0] last_grant;
  logic [RequesterW-1:0] grant_index;
  logic                  grant_any;

  always_comb begin
    grant_any   = 1'b0;
    grant_index = last_grant;
    for (int step = 1; step <= Requesters; step++) begin
      logic [RequesterW-1:0] candidate;
      candidate = RequesterW'((int'(last_grant) + step) % Requesters);
      if (!grant_any && req_valid[candidate]) begin
        grant_any   = 1'b1;
        grant_index = candidate;
      end
    end
    req_ready = '0;
    if (grant_any) begin
      req_ready[grant_index] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_grant <= '0;
    end else if (grant_any) begin
      last_grant <= grant_index;
    end
  end

  // operands

  logic [AW-1:0] op_a_re[Lanes];
  logic [AW-1:0] op_a_im[Lanes];
  logic [BW-1:0] op_b_re[Lanes];
  logic [BW-1:0] op_b_im[Lanes];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      op_a_re[lane] <= req_a_re[grant_index][lane];
      op_a_im[lane] <= req_a_im[grant_index][lane];
      op_b_re[lane] <= req_b_re[grant_index][lane];
      op_b_im[lane] <= req_b_im[grant_index][lane];
    end
  end

  logic [Latency-1:0] pipe_valid;
  logic [RequesterW-1:0] pipe_requester[Latency];
  logic [TagBits-1:0] pipe_tag[Latency];
  logic [Latency-1:0] pipe_conj;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid <= '0;
    end else begin
      pipe_valid <= {pipe_valid[Latency-2:0], grant_any};
    end
  end

  always_ff @(posedge clk) begin
    pipe_requester[0] <= grant_index;
    pipe_tag[0] <= req_tag[grant_index];
    pipe_conj[0] <= req_conj[grant_index];
    for (int stage = 1; stage < Latency; stage++) begin
      pipe_requester[stage] <= pipe_requester[stage-1];
      pipe_tag[stage] <= pipe_tag[stage-1];
      pipe_conj[stage] <= pipe_conj[stage-1];
    end
  end

  // products

  logic [ProdW-1:0] prod_rr[Lanes];
  logic [ProdW-1:0] prod_ii[Lanes];
  logic [ProdW-1:0] prod_ri[Lanes];
  logic [ProdW-1:0] prod_ir[Lanes];

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    ilm_order_cmult #(
        .AW(AW),
        .BW(BW)
    ) u_product (
        .clk (clk),
        .a_re(op_a_re[lane]),
        .a_im(op_a_im[lane]),
        .b_re(op_b_re[lane]),
        .b_im(op_b_im[lane]),
        .p_rr(prod_rr[lane]),
        .p_ii(prod_ii[lane]),
        .p_ri(prod_ri[lane]),
        .p_ir(prod_ir[lane])
    );
  end

  // combine, with b conjugated on request

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      if (pipe_conj[2]) begin
        rsp_re[lane] <= PW'($signed(prod_rr[lane])) + PW'($signed(prod_ii[lane]));
        rsp_im[lane] <= PW'($signed(prod_ir[lane])) - PW'($signed(prod_ri[lane]));
      end else begin
        rsp_re[lane] <= PW'($signed(prod_rr[lane])) - PW'($signed(prod_ii[lane]));
        rsp_im[lane] <= PW'($signed(prod_ri[lane])) + PW'($signed(prod_ir[lane]));
      end
    end
  end

  always_comb begin
    rsp_valid = '0;
    rsp_valid[pipe_requester[Latency-1]] = pipe_valid[Latency-1];
  end

  assign rsp_tag = pipe_tag[Latency-1];

`ifndef SYNTHESIS
  ilm_order_pool_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req_ready));
  ilm_order_pool_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (req_ready & ~req_valid) == '0);
`endif

endmodule
