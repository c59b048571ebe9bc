module ilm_order_pool
  import ilm_pkg::*;
#(
    parameter int unsigned Requesters = 2,
    parameter int unsigned Groups = 4,
    parameter int unsigned GroupLanes = 4,
    parameter int unsigned AW = 32,
    parameter int unsigned BW = 26,
    parameter int unsigned TagBits = 8,
    localparam int unsigned Lanes = Groups * GroupLanes,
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
    input  logic [Requesters-1:0][ Groups-1:0]         req_groups,
    input  logic [Requesters-1:0][  Lanes-1:0][AW-1:0] req_a_re,
    input  logic [Requesters-1:0][  Lanes-1:0][AW-1:0] req_a_im,
    input  logic [Requesters-1:0][  Lanes-1:0][BW-1:0] req_b_re,
    input  logic [Requesters-1:0][  Lanes-1:0][BW-1:0] req_b_im,
    input  logic [Requesters-1:0]                      req_conj,
    input  logic [Requesters-1:0][TagBits-1:0]         req_tag,

    output logic [Requesters-1:0]              rsp_valid,
    output logic [Requesters-1:0][TagBits-1:0] rsp_tag,
    output logic [     Lanes-1:0][     PW-1:0] rsp_re,
    output logic [     Lanes-1:0][     PW-1:0] rsp_im
);

  localparam int unsigned ProdW = AW + BW;
  localparam int unsigned Latency = 4;

  // round-robin grant of disjoint lane groups

  // Requests are taken in turn from the one after the first grant of the last cycle, and every
  // request whose groups are still free is granted, so several sections can share a cycle.
  logic [RequesterW-1:0] first_grant;
  logic [RequesterW-1:0] next_first;
  logic                  grant_any;
  logic [RequesterW-1:0] group_owner [Groups];
  logic [    Groups-1:0] group_taken;

  always_comb begin
    logic [Groups-1:0] taken;
    taken      = '0;
    grant_any  = 1'b0;
    next_first = first_grant;
    req_ready  = '0;
    for (int group = 0; group < Groups; group++) begin
      group_owner[group] = '0;
    end
    for (int step = 1; step <= Requesters; step++) begin
      logic [RequesterW-1:0] candidate;
      int unsigned position;
      position = 32'(first_grant) + 32'(step);
      if (position >= Requesters) begin
        position = position - Requesters;
      end
      candidate = RequesterW'(position);
      if (req_valid[candidate] && (req_groups[candidate] & taken) == '0) begin
        req_ready[candidate] = 1'b1;
        taken = taken | req_groups[candidate];
        for (int group = 0; group < Groups; group++) begin
          if (req_groups[candidate][group]) begin
            group_owner[group] = candidate;
          end
        end
        if (!grant_any) begin
          next_first = candidate;
        end
        grant_any = 1'b1;
      end
    end
    group_taken = taken;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_grant <= '0;
    end else if (grant_any) begin
      first_grant <= next_first;
    end
  end

  // operands, each group from its owner

  logic [AW-1:0] op_a_re[Lanes];
  logic [AW-1:0] op_a_im[Lanes];
  logic [BW-1:0] op_b_re[Lanes];
  logic [BW-1:0] op_b_im[Lanes];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      op_a_re[lane] <= req_a_re[group_owner[lane/GroupLanes]][lane];
      op_a_im[lane] <= req_a_im[group_owner[lane/GroupLanes]][lane];
      op_b_re[lane] <= req_b_re[group_owner[lane/GroupLanes]][lane];
      op_b_im[lane] <= req_b_im[group_owner[lane/GroupLanes]][lane];
    end
  end

  logic [Requesters-1:0] pipe_valid[Latency];
  logic [TagBits-1:0] pipe_tag[Latency][Requesters];
  logic [Groups-1:0] pipe_conj[Latency];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < Latency; stage++) begin
        pipe_valid[stage] <= '0;
      end
    end else begin
      pipe_valid[0] <= req_ready;
      for (int stage = 1; stage < Latency; stage++) begin
        pipe_valid[stage] <= pipe_valid[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int requester = 0; requester < Requesters; requester++) begin
      pipe_tag[0][requester] <= req_tag[requester];
    end
    for (int group = 0; group < Groups; group++) begin
      pipe_conj[0][group] <= req_conj[group_owner[group]];
    end
    for (int stage = 1; stage < Latency; stage++) begin
      pipe_tag[stage]  <= pipe_tag[stage-1];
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

  // combine, with b conjugated where the group's owner asked for it

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      if (pipe_conj[2][lane/GroupLanes]) begin
        rsp_re[lane] <= PW'($signed(prod_rr[lane])) + PW'($signed(prod_ii[lane]));
        rsp_im[lane] <= PW'($signed(prod_ir[lane])) - PW'($signed(prod_ri[lane]));
      end else begin
        rsp_re[lane] <= PW'($signed(prod_rr[lane])) - PW'($signed(prod_ii[lane]));
        rsp_im[lane] <= PW'($signed(prod_ri[lane])) + PW'($signed(prod_ir[lane]));
      end
    end
  end

  assign rsp_valid = pipe_valid[Latency-1];

  always_comb begin
    for (int requester = 0; requester < Requesters; requester++) begin
      rsp_tag[requester] = pipe_tag[Latency-1][requester];
    end
  end

`ifndef SYNTHESIS
  ilm_order_pool_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (req_ready & ~req_valid) == '0);
  // the turn passes every requester within one round, so no request waits longer
  logic [RequesterW:0] wait_cycles[Requesters];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int requester = 0; requester < Requesters; requester++) begin
        wait_cycles[requester] <= '0;
      end
    end else begin
      for (int requester = 0; requester < Requesters; requester++) begin
        wait_cycles[requester] <= (req_valid[requester] && !req_ready[requester])
            ? wait_cycles[requester] + 1'b1 : '0;
      end
    end
  end

  for (genvar requester = 0; requester < Requesters; requester++) begin : g_check
    ilm_order_pool_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(wait_cycles[requester]) < Requesters);
    ilm_order_pool_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_ready[requester] |-> ##Latency rsp_valid[requester]);
    ilm_order_pool_request_groups :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[requester] |-> req_groups[requester] != '0);
    ilm_order_pool_no_idle_group :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[requester] && (req_groups[requester] & group_taken) == '0
        |-> req_ready[requester]);
    for (genvar other = requester + 1; other < Requesters; other++) begin : g_pair
      ilm_order_pool_disjoint :
      assert property (@(posedge clk) disable iff (!rst_n)
          req_ready[requester] && req_ready[other]
          |-> (req_groups[requester] & req_groups[other]) == '0);
    end
  end
`endif

endmodule
