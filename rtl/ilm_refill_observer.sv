module ilm_refill_observer
  import ilm_pkg::*;
(
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic             swap,
    input ilm_prefetch_t    prefetch,
    input ilm_cache_state_t cache_state,

    input logic ws_req_valid,
    input logic ws_req_ready,
    input logic ws_rsp_valid,
    input logic ws_rsp_last,

    input logic              arrive,
    input logic [GroupW-1:0] arrive_group,
    input logic              arrive_next_valid,
    input logic [GroupW-1:0] arrive_next_group
);

  function automatic logic cached(ilm_cache_state_t cache, logic [GroupW-1:0] group);
    return (cache.valid[0] && cache.group[0] == group) || (cache.valid[1] && cache.group[1] == group);
  endfunction

  // refill requests since the last flush, seen at the ports

  logic              opens;
  logic              request;
  logic              arrived;
  logic [GroupW-1:0] arrived_group;
  logic              asked;
  logic [GroupW-1:0] asked_group;
  logic [       1:0] streams_open;
  logic              refilling;
  logic              stale;

  assign opens = arrive && (!arrived || arrive_group != arrived_group);
  assign request = prefetch.valid || (opens && arrive_next_valid && arrive_next_group != arrive_group);
  assign refilling = ws_req_valid || streams_open != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrived <= 1'b0;
      arrived_group <= '0;
      asked <= 1'b0;
      asked_group <= '0;
      streams_open <= '0;
      stale <= 1'b0;
    end else begin
      streams_open <= streams_open + 2'(ws_req_valid && ws_req_ready) - 2'(ws_rsp_valid && ws_rsp_last);
      if (swap) begin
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
  end

`ifndef SYNTHESIS
  // A refill runs only for the group asked for last, until it is held, or is left from before a
  // flush. A held group is dropped only by a flush, by a new group arriving, or by a prefetch of
  // another group, which the list detector takes in place of the group in arrival.
  ilm_refill_observer_drained :
  assert property (@(posedge clk) disable iff (!rst_n) refilling |-> stale || (asked && !cached(
      cache_state, asked_group
  )));
  ilm_refill_observer_kept_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      cache_state.valid[0] && !swap && !(opens && arrive_group != cache_state.group[0])
      && !(prefetch.valid && prefetch.group != cache_state.group[0])
      |=> cached(
      cache_state, $past(cache_state.group[0])
  ));
  ilm_refill_observer_kept_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      cache_state.valid[1] && !swap && !(opens && arrive_group != cache_state.group[1])
      && !(prefetch.valid && prefetch.group != cache_state.group[1])
      |=> cached(
      cache_state, $past(cache_state.group[1])
  ));
`endif

endmodule
