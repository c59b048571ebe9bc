module ilm_coef_cache
  import ilm_pkg::*;
#(
    parameter int unsigned FilterWords = 0,
    parameter int unsigned PrecoderWords = 0,
    localparam int unsigned Entries = 2,
    localparam int unsigned WordIndexW = 7
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic             swap,
    // a cache that never serves the downlink leaves this open
    input  logic             dl = 1'b0,
    input  ilm_prefetch_t    prefetch,
    output ilm_cache_state_t cache_state,

    output logic        ws_req_valid,
    input  logic        ws_req_ready,
    output ilm_ws_req_t ws_req,
    input  logic        ws_rsp_valid,
    input  ilm_ws_rsp_t ws_rsp,

    input  logic               arrive,
    input  logic [ GroupW-1:0] arrive_group,
    input  logic               arrive_next_valid,
    input  logic [ GroupW-1:0] arrive_next_group,
    output logic               arrive_entry,
    input  logic [Entries-1:0] busy,

    output logic                  write_valid,
    output logic                  write_entry,
    output logic                  write_record,
    output logic [WordIndexW-1:0] write_word,
    output logic [     WordW-1:0] write_data
);

  typedef enum logic [1:0] {
    EntryFree,
    EntryWanted,
    EntryLoading,
    EntryValid
  } entry_state_e;

  typedef enum logic [1:0] {
    FillIdle,
    FillRequest,
    FillWait
  } fill_state_e;

  entry_state_e [   Entries-1:0]             entry_state;
  entry_state_e [   Entries-1:0]             entry_state_next;
  logic         [   Entries-1:0][GroupW-1:0] entry_group;
  logic         [   Entries-1:0][GroupW-1:0] entry_group_next;

  logic                                      current;
  logic                                      current_next;
  logic                                      current_valid;
  logic                                      current_valid_next;

  fill_state_e                               fill_state;
  fill_state_e                               fill_state_next;
  logic                                      fill_entry;
  logic                                      fill_entry_next;
  logic         [    GroupW-1:0]             fill_group;
  logic         [    GroupW-1:0]             fill_group_next;
  logic                                      fill_record;
  logic                                      fill_record_next;
  logic                                      fill_dl;
  logic                                      fill_dl_next;
  logic                                      fill_discard;
  logic                                      fill_discard_next;
  logic                                      fill_short;
  logic                                      fill_short_next;
  logic         [WordIndexW-1:0]             fill_count;
  logic         [WordIndexW-1:0]             fill_count_next;

  logic         [   Entries-1:0]             hit;
  logic                                      new_group;
  logic                                      other;
  logic                                      keep_other;
  logic         [WordIndexW-1:0]             region_words;
  logic                                      region_done;
  logic                                      prefetch_held;
  logic                                      start;
  logic                                      start_entry;

  // lookup

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      hit[e] = entry_state[e] == EntryValid && entry_group[e] == arrive_group;
    end
  end

  assign arrive_entry = hit[1];
  assign new_group = arrive && (!current_valid || entry_group[current] != arrive_group);
  assign other = !arrive_entry;

  assign region_words = fill_dl ? WordIndexW'(PrecoderWords)
      : fill_record ? WordIndexW'(WsRecordWords) : WordIndexW'(FilterWords);
  assign region_done = fill_state == FillWait && ws_rsp_valid && ws_rsp.last;

  // entry and fill state

  always_comb begin
    entry_state_next = entry_state;
    entry_group_next = entry_group;
    current_next = current;
    current_valid_next = current_valid;
    fill_state_next = fill_state;
    fill_entry_next = fill_entry;
    fill_group_next = fill_group;
    fill_record_next = fill_record;
    fill_dl_next = fill_dl;
    fill_discard_next = fill_discard;
    fill_short_next = fill_short;
    fill_count_next = fill_count;
    keep_other = 1'b0;
    prefetch_held = 1'b0;
    start = 1'b0;
    start_entry = 1'b0;

    // response words
    case (fill_state)
      FillRequest: begin
        if (ws_req_ready) begin
          fill_state_next = FillWait;
          fill_count_next = '0;
        end
      end
      FillWait: begin
        if (ws_rsp_valid) begin
          fill_count_next = fill_count + 1'b1;
        end
        if (region_done) begin
          if (fill_count + 1'b1 != region_words) begin
            fill_short_next = 1'b1;
          end
          if (!fill_record && !fill_discard) begin
            fill_state_next  = FillRequest;
            fill_record_next = 1'b1;
          end else begin
            fill_state_next = FillIdle;
            if (!fill_discard) begin
              // a fill with missing words is asked for again rather than reported
              entry_state_next[fill_entry] = fill_short_next ? EntryWanted : EntryValid;
            end
          end
        end
      end
      default: ;
    endcase

    // first vector of a group
    if (new_group) begin
      current_next = arrive_entry;
      current_valid_next = 1'b1;
      keep_other = arrive_next_valid && entry_state_next[other] != EntryFree &&
          entry_group_next[other] == arrive_next_group;
      if (!keep_other) begin
        if (entry_state_next[other] == EntryLoading) begin
          fill_discard_next = 1'b1;
        end
        entry_state_next[other] = EntryFree;
        if (arrive_next_valid && arrive_next_group != arrive_group) begin
          entry_state_next[other] = EntryWanted;
          entry_group_next[other] = arrive_next_group;
        end
      end
    end

    // prefetch into a free entry
    for (int e = 0; e < Entries; e++) begin
      if (entry_state_next[e] != EntryFree && entry_group_next[e] == prefetch.group) begin
        prefetch_held = 1'b1;
      end
    end
    if (prefetch.valid && !prefetch_held) begin
      if (entry_state_next[0] == EntryFree) begin
        entry_state_next[0] = EntryWanted;
        entry_group_next[0] = prefetch.group;
      end else if (entry_state_next[1] == EntryFree) begin
        entry_state_next[1] = EntryWanted;
        entry_group_next[1] = prefetch.group;
      end
    end

    // swap
    if (swap) begin
      for (int e = 0; e < Entries; e++) begin
        entry_state_next[e] = EntryFree;
      end
      current_valid_next = 1'b0;
      if (fill_state_next != FillIdle) begin
        fill_discard_next = 1'b1;
      end
    end

    // next fill, once no vector in flight reads the entry
    if (fill_state == FillIdle) begin
      if (entry_state_next[0] == EntryWanted && !busy[0]) begin
        start = 1'b1;
        start_entry = 1'b0;
      end else if (entry_state_next[1] == EntryWanted && !busy[1]) begin
        start = 1'b1;
        start_entry = 1'b1;
      end
    end
    if (start) begin
      entry_state_next[start_entry] = EntryLoading;
      fill_state_next = FillRequest;
      fill_entry_next = start_entry;
      fill_group_next = entry_group_next[start_entry];
      // the precoder region is the only one of a downlink fill, so it is taken as the last
      fill_record_next = FilterWords == 0 || dl;
      fill_dl_next = dl;
      fill_discard_next = 1'b0;
      fill_short_next = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_state <= {Entries{EntryFree}};
      entry_group <= '0;
      current <= 1'b0;
      current_valid <= 1'b0;
      fill_state <= FillIdle;
      fill_entry <= 1'b0;
      fill_group <= '0;
      fill_record <= 1'b0;
      fill_dl <= 1'b0;
      fill_discard <= 1'b0;
      fill_short <= 1'b0;
      fill_count <= '0;
    end else begin
      entry_state <= entry_state_next;
      entry_group <= entry_group_next;
      current <= current_next;
      current_valid <= current_valid_next;
      fill_state <= fill_state_next;
      fill_entry <= fill_entry_next;
      fill_group <= fill_group_next;
      fill_record <= fill_record_next;
      fill_dl <= fill_dl_next;
      fill_discard <= fill_discard_next;
      fill_short <= fill_short_next;
      fill_count <= fill_count_next;
    end
  end

  // outputs

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      cache_state.valid[e] = entry_state[e] == EntryValid;
      cache_state.group[e] = entry_group[e];
    end
  end

  assign ws_req_valid = fill_state == FillRequest;
  assign ws_req.group = fill_group;
  assign ws_req.region = fill_dl ? ILM_WS_PRECODER : fill_record ? ILM_WS_RECORD : ILM_WS_FILTER;

  assign write_valid = fill_state == FillWait && ws_rsp_valid && !fill_discard;
  assign write_entry = fill_entry;
  // the downlink record is the last word of the precoder region
  assign write_record = fill_dl ? ws_rsp.word == WordIndexW'(PrecoderWords - 1) : fill_record;
  assign write_word = ws_rsp.word;
  assign write_data = ws_rsp.data;

`ifndef SYNTHESIS
  localparam int unsigned UplinkWords = FilterWords + WsRecordWords;
  localparam int unsigned EntryWords = UplinkWords > PrecoderWords ? UplinkWords : PrecoderWords;

  logic [Entries-1:0]                 entry_dl;
  logic [Entries-1:0][EntryWords-1:0] needed;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      needed[e] = entry_dl[e] ? EntryWords'((64'd1 << PrecoderWords) - 1)
                              : EntryWords'((64'd1 << UplinkWords) - 1);
    end
  end

  logic [Entries-1:0][EntryWords-1:0] received;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      received <= '0;
      entry_dl <= '0;
    end else begin
      if (start) begin
        received[start_entry] <= '0;
        entry_dl[start_entry] <= dl;
      end
      if (write_valid) begin
        if (fill_dl) begin
          received[write_entry][32'(write_word)] <= 1'b1;
        end else begin
          received[write_entry][write_record?FilterWords+32'(write_word) : 32'(write_word)] <= 1'b1;
        end
      end
    end
  end

  ilm_coef_cache_arrive_cached :
  assert property (@(posedge clk) disable iff (!rst_n) arrive |-> |hit);
  ilm_coef_cache_rsp_pending :
  assert property (@(posedge clk) disable iff (!rst_n) ws_rsp_valid |-> fill_state == FillWait);
  ilm_coef_cache_rsp_group :
  assert property (@(posedge clk) disable iff (!rst_n) ws_rsp_valid |-> ws_rsp.group == fill_group);
  ilm_coef_cache_rsp_word :
  assert property (@(posedge clk) disable iff (!rst_n) ws_rsp_valid |-> ws_rsp.word < region_words);
  ilm_coef_cache_rsp_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      ws_rsp_valid |-> ws_rsp.last == (fill_count + 1'b1 == region_words));
  ilm_coef_cache_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ws_req_valid && !ws_req_ready |=> ws_req_valid && $stable(
      ws_req
  ));
  ilm_coef_cache_valid_complete_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      cache_state.valid[0] |-> (received[0] & needed[0]) == needed[0]);
  ilm_coef_cache_valid_complete_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      cache_state.valid[1] |-> (received[1] & needed[1]) == needed[1]);
  // the direction changes only with a flush, so no fill crosses it
  ilm_coef_cache_fill_direction :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> fill_dl == dl);
  ilm_coef_cache_dl_words :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !dl || PrecoderWords != 0);
  ilm_coef_cache_current_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      current_valid |-> entry_state[current] == EntryValid);
  ilm_coef_cache_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_state[0] != EntryFree && entry_state[1] != EntryFree |->
      entry_group[0] != entry_group[1]);
`endif

endmodule
