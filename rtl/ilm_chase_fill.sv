module ilm_chase_fill
  import ilm_pkg::*;
#(
    parameter int unsigned FeedbackWords = MaxLayers,
    localparam int unsigned Entries = 2,
    localparam int unsigned WordIndexW = 7
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic             swap,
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
    input  logic [Entries-1:0] hold,

    output logic [Entries-1:0][FeedbackWords-1:0][WordW-1:0] feedback,
    output logic [Entries-1:0][WsRecordWords-1:0][WordW-1:0] record,
    output logic                                             publish,
    output logic                                             publish_entry
);

  typedef enum logic [1:0] {
    EntryFree,
    EntryWanted,
    EntryLoading,
    EntryValid
  } entry_state_e;

  // the record region is asked for as soon as the feedback region is granted, so the two streams
  // follow each other on the port without a turnaround
  typedef enum logic [1:0] {
    FillIdle,
    FillFeedback,
    FillRecord,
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
  logic                                      done;

  // lookup

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      hit[e] = entry_state[e] == EntryValid && entry_group[e] == arrive_group;
    end
  end

  assign arrive_entry = hit[1];
  assign new_group = arrive && (!current_valid || entry_group[current] != arrive_group);
  assign other = !arrive_entry;

  assign region_words = fill_record ? WordIndexW'(WsRecordWords) : WordIndexW'(FeedbackWords);
  assign region_done = ws_rsp_valid && ws_rsp.last;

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
    fill_discard_next = fill_discard;
    fill_short_next = fill_short;
    fill_count_next = fill_count;
    keep_other = 1'b0;
    prefetch_held = 1'b0;
    start = 1'b0;
    start_entry = 1'b0;
    done = 1'b0;

    // requests
    case (fill_state)
      FillFeedback: begin
        if (ws_req_ready) begin
          fill_state_next = FillRecord;
        end
      end
      FillRecord: begin
        if (ws_req_ready) begin
          fill_state_next = FillWait;
        end
      end
      default: ;
    endcase

    // response words, feedback region first
    if (ws_rsp_valid) begin
      fill_count_next = fill_count + 1'b1;
    end
    if (region_done) begin
      if (fill_count + 1'b1 != region_words) begin
        fill_short_next = 1'b1;
      end
      fill_count_next = '0;
      if (!fill_record) begin
        fill_record_next = 1'b1;
      end else begin
        fill_state_next = FillIdle;
        if (!fill_discard) begin
          // a fill with missing words is asked for again rather than reported
          entry_state_next[fill_entry] = fill_short_next ? EntryWanted : EntryValid;
          done = !fill_short_next;
        end
      end
    end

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
      done = 1'b0;
    end

    // next fill, once no vector or stage copy still reads the entry
    if (fill_state == FillIdle) begin
      if (entry_state_next[0] == EntryWanted && !hold[0]) begin
        start = 1'b1;
        start_entry = 1'b0;
      end else if (entry_state_next[1] == EntryWanted && !hold[1]) begin
        start = 1'b1;
        start_entry = 1'b1;
      end
    end
    if (start) begin
      entry_state_next[start_entry] = EntryLoading;
      fill_state_next = FillFeedback;
      fill_entry_next = start_entry;
      fill_group_next = entry_group_next[start_entry];
      fill_record_next = 1'b0;
      fill_discard_next = 1'b0;
      fill_short_next = 1'b0;
      fill_count_next = '0;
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
      fill_discard <= 1'b0;
      fill_short <= 1'b0;
      fill_count <= '0;
      publish <= 1'b0;
      publish_entry <= 1'b0;
    end else begin
      entry_state <= entry_state_next;
      entry_group <= entry_group_next;
      current <= current_next;
      current_valid <= current_valid_next;
      fill_state <= fill_state_next;
      fill_entry <= fill_entry_next;
      fill_group <= fill_group_next;
      fill_record <= fill_record_next;
      fill_discard <= fill_discard_next;
      fill_short <= fill_short_next;
      fill_count <= fill_count_next;
      publish <= done;
      publish_entry <= fill_entry;
    end
  end

  // entry contents

  logic write_valid;

  assign write_valid = ws_rsp_valid && !fill_discard;

  always_ff @(posedge clk) begin
    if (write_valid) begin
      for (int w = 0; w < FeedbackWords; w++) begin
        if (!fill_record && ws_rsp.word == WordIndexW'(w)) begin
          feedback[fill_entry][w] <= ws_rsp.data;
        end
      end
      for (int w = 0; w < WsRecordWords; w++) begin
        if (fill_record && ws_rsp.word == WordIndexW'(w)) begin
          record[fill_entry][w] <= ws_rsp.data;
        end
      end
    end
  end

  // outputs

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      cache_state.valid[e] = entry_state[e] == EntryValid;
      cache_state.group[e] = entry_group[e];
    end
  end

  assign ws_req_valid  = fill_state == FillFeedback || fill_state == FillRecord;
  assign ws_req.group  = fill_group;
  assign ws_req.region = (fill_state == FillRecord) ? ILM_WS_RECORD : ILM_WS_FEEDBACK;

`ifndef SYNTHESIS
  ilm_chase_fill_arrive_cached :
  assert property (@(posedge clk) disable iff (!rst_n) arrive |-> |hit);
  ilm_chase_fill_rsp_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      ws_rsp_valid |-> fill_state == FillRecord || fill_state == FillWait);
  ilm_chase_fill_record_after :
  assert property (@(posedge clk) disable iff (!rst_n)
      ws_rsp_valid && fill_record |-> fill_state == FillWait);
  ilm_chase_fill_rsp_group :
  assert property (@(posedge clk) disable iff (!rst_n) ws_rsp_valid |-> ws_rsp.group == fill_group);
  ilm_chase_fill_rsp_word :
  assert property (@(posedge clk) disable iff (!rst_n) ws_rsp_valid |-> ws_rsp.word < region_words);
  ilm_chase_fill_rsp_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      ws_rsp_valid |-> ws_rsp.last == (fill_count + 1'b1 == region_words));
  ilm_chase_fill_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ws_req_valid && !ws_req_ready |=> ws_req_valid && $stable(
      ws_req
  ));
  ilm_chase_fill_no_held_write :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> !hold[fill_entry]);
  ilm_chase_fill_current_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      current_valid |-> entry_state[current] == EntryValid);
  ilm_chase_fill_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_state[0] != EntryFree && entry_state[1] != EntryFree |->
      entry_group[0] != entry_group[1]);
`endif

endmodule
