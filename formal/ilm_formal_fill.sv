// verilator lint_off UNUSEDSIGNAL
// the environment reads only the handshake fields of the cache's request
module ilm_formal_fill
  import ilm_pkg::*;
  import ilm_formal_pkg::*;
#(
    parameter type WsRspT
) (
    input logic                  clk,
    input logic                  rst_n,
    input ilm_formal_fill_stim_t stim,

    output logic             swap,
    output ilm_prefetch_t    prefetch,
    input  ilm_cache_state_t cache_state,

    input  logic        ws_req_valid,
    output logic        ws_req_ready,
    input  ilm_ws_req_t ws_req,
    output logic        ws_rsp_valid,
    output WsRspT       ws_rsp,

    output logic              arrive,
    output logic [GroupW-1:0] arrive_group,
    output logic              arrive_next_valid,
    output logic [GroupW-1:0] arrive_next_group,
    output logic [       1:0] busy,

    output logic drained_ok,
    output logic kept_ok
);
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic cached(ilm_cache_state_t cache, logic [GroupW-1:0] group);
    return (cache.valid[0] && cache.group[0] == group) || (cache.valid[1] && cache.group[1] == group);
  endfunction

  // arrivals of held groups, and one prefetch before them

  logic first_request;

  assign swap = stim.flush;
  assign arrive = stim.arrive_go && cache_state.valid[stim.pick];
  assign arrive_group = cache_state.group[stim.pick];
  assign arrive_next_valid = stim.next_valid;
  assign arrive_next_group = stim.next_group;
  assign prefetch.valid = stim.prefetch_go && first_request && !arrive && !swap;
  assign prefetch.group = stim.group;
  assign busy = stim.busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_request <= 1'b1;
    end else if (swap) begin
      first_request <= 1'b1;
    end else if (arrive || prefetch.valid) begin
      first_request <= 1'b0;
    end
  end

  // weight store read port

  // Accepted requests are answered in order, from the next cycle on, each by a stream of any
  // length that ends with last. The length is free so that short streams are covered too.
  logic [1:0] queued;
  logic       rsp_last;

  assign ws_req_ready = stim.ready && queued != 2'd2;
  assign ws_rsp_valid = stim.rsp_go && queued != '0;
  assign rsp_last = ws_rsp_valid && stim.last;
  assign ws_rsp.group = stim.group;
  assign ws_rsp.word = stim.word;
  assign ws_rsp.data = '0;
  assign ws_rsp.last = stim.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued <= '0;
    end else begin
      queued <= queued + 2'(ws_req_valid && ws_req_ready) - 2'(rsp_last);
    end
  end

  // refill requests since the last flush, as the cache's own assertions count them

  logic              opens;
  logic              request;
  logic              arrived;
  logic [GroupW-1:0] arrived_group;
  logic              asked;
  logic [GroupW-1:0] asked_group;
  logic              refilling;
  logic              stale;

  assign opens = arrive && (!arrived || arrive_group != arrived_group);
  assign request = prefetch.valid || (opens && arrive_next_valid && arrive_next_group != arrive_group);
  assign refilling = ws_req_valid || queued != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrived <= 1'b0;
      arrived_group <= '0;
      asked <= 1'b0;
      asked_group <= '0;
      stale <= 1'b0;
    end else if (swap) begin
      arrived <= 1'b0;
      asked   <= 1'b0;
      stale   <= refilling;
    end else begin
      if (arrive) begin
        arrived <= 1'b1;
        arrived_group <= arrive_group;
      end
      if (request) begin
        asked <= 1'b1;
        asked_group <= prefetch.valid ? prefetch.group : arrive_next_group;
      end
      if (!refilling) begin
        stale <= 1'b0;
      end
    end
  end

  assign drained_ok = !refilling || stale || (asked && !cached(cache_state, asked_group));

  // held groups of the cycle before

  ilm_cache_state_t       held;
  logic             [1:0] keep;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
      keep <= '0;
    end else begin
      held <= cache_state;
      for (int e = 0; e < 2; e++) begin
        keep[e] <= cache_state.valid[e] && !swap && !(opens && arrive_group != cache_state.group[e]);
      end
    end
  end

  assign kept_ok = (!keep[0] || cached(
      cache_state, held.group[0]
  )) && (!keep[1] || cached(
      cache_state, held.group[1]
  ));

endmodule
