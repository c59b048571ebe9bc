module ilm_coef_entries
  import ilm_pkg::*;
#(
    // a prefetch with no free entry replaces the group in arrival, whose terms the caller keeps
    parameter bit PrefetchReplaces = 1'b0,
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

    input  logic               arrive,
    input  logic [ GroupW-1:0] arrive_group,
    input  logic               arrive_next_valid,
    input  logic [ GroupW-1:0] arrive_next_group,
    output logic               arrive_entry,
    input  logic [Entries-1:0] busy,

    input  logic                  fill_idle,
    input  logic                  fill_running,
    input  logic                  word_valid,
    input  logic                  region_done,
    input  logic [WordIndexW-1:0] region_words,
    input  logic                  fill_done,
    output logic                  start,
    output logic                  start_entry,
    output logic                  fill_entry,
    output logic [    GroupW-1:0] fill_group,
    output logic                  fill_discard,
    output logic [WordIndexW-1:0] fill_count,
    output logic                  filled
);

  typedef enum logic [1:0] {
    EntryFree,
    EntryWanted,
    EntryLoading,
    EntryValid
  } entry_state_e;

  entry_state_e [   Entries-1:0]             entry_state;
  entry_state_e [   Entries-1:0]             entry_state_next;
  logic         [   Entries-1:0][GroupW-1:0] entry_group;
  logic         [   Entries-1:0][GroupW-1:0] entry_group_next;

  logic                                      current;
  logic                                      current_next;
  logic                                      current_valid;
  logic                                      current_valid_next;

  logic                                      fill_entry_next;
  logic         [    GroupW-1:0]             fill_group_next;
  logic                                      fill_discard_next;
  logic                                      fill_short;
  logic                                      fill_short_next;
  logic         [WordIndexW-1:0]             fill_count_next;

  logic         [   Entries-1:0]             hit;
  logic                                      new_group;
  logic                                      other;
  logic                                      keep_other;
  logic                                      prefetch_held;

  // lookup

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      hit[e] = entry_state[e] == EntryValid && entry_group[e] == arrive_group;
    end
  end

  assign arrive_entry = hit[1];
  assign new_group = arrive && (!current_valid || entry_group[current] != arrive_group);
  assign other = !arrive_entry;

  // entry state

  always_comb begin
    entry_state_next = entry_state;
    entry_group_next = entry_group;
    current_next = current;
    current_valid_next = current_valid;
    fill_entry_next = fill_entry;
    fill_group_next = fill_group;
    fill_discard_next = fill_discard;
    fill_short_next = fill_short;
    fill_count_next = fill_count;
    keep_other = 1'b0;
    prefetch_held = 1'b0;
    start = 1'b0;
    start_entry = 1'b0;
    filled = 1'b0;

    // response words
    if (word_valid) begin
      fill_count_next = fill_count + 1'b1;
    end
    if (region_done) begin
      if (fill_count + 1'b1 != region_words) begin
        fill_short_next = 1'b1;
      end
      fill_count_next = '0;
    end
    if (fill_done && !fill_discard) begin
      // a fill with missing words is asked for again rather than reported
      entry_state_next[fill_entry] = fill_short_next ? EntryWanted : EntryValid;
      filled = !fill_short_next;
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
      end else if (PrefetchReplaces && current_valid_next &&
                   entry_state_next[current_next] == EntryValid) begin
        entry_state_next[current_next] = EntryWanted;
        entry_group_next[current_next] = prefetch.group;
        current_valid_next = 1'b0;
      end
    end

    // swap
    if (swap) begin
      for (int e = 0; e < Entries; e++) begin
        entry_state_next[e] = EntryFree;
      end
      current_valid_next = 1'b0;
      if (fill_running) begin
        fill_discard_next = 1'b1;
      end
      filled = 1'b0;
    end

    // next fill, once nothing still reads the entry
    if (fill_idle) begin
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
      fill_entry_next = start_entry;
      fill_group_next = entry_group_next[start_entry];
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
      fill_entry <= 1'b0;
      fill_group <= '0;
      fill_discard <= 1'b0;
      fill_short <= 1'b0;
      fill_count <= '0;
    end else begin
      entry_state <= entry_state_next;
      entry_group <= entry_group_next;
      current <= current_next;
      current_valid <= current_valid_next;
      fill_entry <= fill_entry_next;
      fill_group <= fill_group_next;
      fill_discard <= fill_discard_next;
      fill_short <= fill_short_next;
      fill_count <= fill_count_next;
    end
  end

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      cache_state.valid[e] = entry_state[e] == EntryValid;
      cache_state.group[e] = entry_group[e];
    end
  end

`ifndef SYNTHESIS
  ilm_coef_entries_arrive_cached :
  assert property (@(posedge clk) disable iff (!rst_n) arrive |-> |hit);
  ilm_coef_entries_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !fill_running);
  ilm_coef_entries_current_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      current_valid |-> entry_state[current] == EntryValid);
  ilm_coef_entries_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_state[0] != EntryFree && entry_state[1] != EntryFree |->
      entry_group[0] != entry_group[1]);
  ilm_coef_entries_one_loading :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(entry_state[0] == EntryLoading && entry_state[1] == EntryLoading));
`endif

endmodule
