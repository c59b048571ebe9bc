`include "ilm_typedef.svh"

module ilm_formal_cache
  import ilm_pkg::*;
  import ilm_formal_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input ilm_formal_fill_stim_t sfa_stim,
    input logic                  sfa_dl,
    input ilm_formal_fill_stim_t chase_stim
);

  `ILM_TYPEDEF_ALL(FormalCfg)

  // the combiner's cache

  logic sfa_swap;
  ilm_prefetch_t sfa_prefetch;
  ilm_cache_state_t sfa_cache;
  logic sfa_req_valid;
  logic sfa_req_ready;
  ilm_ws_req_t sfa_req;
  logic sfa_rsp_valid;
  ilm_ws_rsp_t sfa_rsp;
  logic sfa_arrive;
  logic [GroupW-1:0] sfa_group;
  logic sfa_next_valid;
  logic [GroupW-1:0] sfa_next_group;
  logic [1:0] sfa_busy;
  logic sfa_drained;
  logic sfa_kept;

  // the written words are the combiner's concern
  // verilator lint_off UNUSEDSIGNAL
  logic sfa_entry;
  logic sfa_write_valid;
  logic sfa_write_entry;
  logic sfa_write_record;
  logic [6:0] sfa_write_word;
  logic [WordW-1:0] sfa_write_data;
  // verilator lint_on UNUSEDSIGNAL

  ilm_formal_fill #(
      .WsRspT(ilm_ws_rsp_t)
  ) u_sfa_env (
      .clk              (clk),
      .rst_n            (rst_n),
      .stim             (sfa_stim),
      .swap             (sfa_swap),
      .prefetch         (sfa_prefetch),
      .cache_state      (sfa_cache),
      .ws_req_valid     (sfa_req_valid),
      .ws_req_ready     (sfa_req_ready),
      .ws_req           (sfa_req),
      .ws_rsp_valid     (sfa_rsp_valid),
      .ws_rsp           (sfa_rsp),
      .arrive           (sfa_arrive),
      .arrive_group     (sfa_group),
      .arrive_next_valid(sfa_next_valid),
      .arrive_next_group(sfa_next_group),
      .busy             (sfa_busy),
      .drained_ok       (sfa_drained),
      .kept_ok          (sfa_kept)
  );

  ilm_coef_cache #(
      .FilterWords  (FormalFilterWords),
      .PrecoderWords(FormalPrecoderWords),
      .WsRspT       (ilm_ws_rsp_t)
  ) u_sfa_cache (
      .clk              (clk),
      .rst_n            (rst_n),
      .swap             (sfa_swap),
      .dl               (sfa_dl),
      .prefetch         (sfa_prefetch),
      .cache_state      (sfa_cache),
      .ws_req_valid     (sfa_req_valid),
      .ws_req_ready     (sfa_req_ready),
      .ws_req           (sfa_req),
      .ws_rsp_valid     (sfa_rsp_valid),
      .ws_rsp           (sfa_rsp),
      .arrive           (sfa_arrive),
      .arrive_group     (sfa_group),
      .arrive_next_valid(sfa_next_valid),
      .arrive_next_group(sfa_next_group),
      .arrive_entry     (sfa_entry),
      .busy             (sfa_busy),
      .write_valid      (sfa_write_valid),
      .write_entry      (sfa_write_entry),
      .write_record     (sfa_write_record),
      .write_word       (sfa_write_word),
      .write_data       (sfa_write_data)
  );

  // the list detector's cache

  logic chase_swap;
  ilm_prefetch_t chase_prefetch;
  ilm_cache_state_t chase_cache;
  logic chase_req_valid;
  logic chase_req_ready;
  ilm_ws_req_t chase_req;
  logic chase_rsp_valid;
  ilm_ws_rsp_t chase_rsp;
  logic chase_arrive;
  logic [GroupW-1:0] chase_group;
  logic chase_next_valid;
  logic [GroupW-1:0] chase_next_group;
  logic [1:0] chase_hold;
  logic chase_drained;
  logic chase_kept;

  // the held terms are the detector's concern
  // verilator lint_off UNUSEDSIGNAL
  logic chase_entry;
  logic chase_start;
  logic chase_start_entry;
  logic chase_word_valid;
  logic chase_word_entry;
  logic chase_word_record;
  logic [6:0] chase_word_index;
  logic [WordW-1:0] chase_word_data;
  // verilator lint_on UNUSEDSIGNAL

  ilm_formal_fill #(
      .WsRspT(ilm_ws_rsp_t)
  ) u_chase_env (
      .clk              (clk),
      .rst_n            (rst_n),
      .stim             (chase_stim),
      .swap             (chase_swap),
      .prefetch         (chase_prefetch),
      .cache_state      (chase_cache),
      .ws_req_valid     (chase_req_valid),
      .ws_req_ready     (chase_req_ready),
      .ws_req           (chase_req),
      .ws_rsp_valid     (chase_rsp_valid),
      .ws_rsp           (chase_rsp),
      .arrive           (chase_arrive),
      .arrive_group     (chase_group),
      .arrive_next_valid(chase_next_valid),
      .arrive_next_group(chase_next_group),
      .busy             (chase_hold),
      .drained_ok       (chase_drained),
      .kept_ok          (chase_kept)
  );

  ilm_chase_fill #(
      .FeedbackWords(FormalFeedbackWords),
      .RecordWords  (ws_record_words(FormalCfg)),
      .WsRspT       (ilm_ws_rsp_t)
  ) u_chase_fill (
      .clk              (clk),
      .rst_n            (rst_n),
      .swap             (chase_swap),
      .prefetch         (chase_prefetch),
      .cache_state      (chase_cache),
      .ws_req_valid     (chase_req_valid),
      .ws_req_ready     (chase_req_ready),
      .ws_req           (chase_req),
      .ws_rsp_valid     (chase_rsp_valid),
      .ws_rsp           (chase_rsp),
      .arrive           (chase_arrive),
      .arrive_group     (chase_group),
      .arrive_next_valid(chase_next_valid),
      .arrive_next_group(chase_next_group),
      .arrive_entry     (chase_entry),
      .hold             (chase_hold),
      .start            (chase_start),
      .start_entry      (chase_start_entry),
      .word_valid       (chase_word_valid),
      .word_entry       (chase_word_entry),
      .word_record      (chase_word_record),
      .word_index       (chase_word_index),
      .word_data        (chase_word_data)
  );

  // lemmas that tie each cache's entries and fill machine to the observer of its environment

  function automatic logic entries_ok(
      logic [1:0][1:0] state, logic [1:0][GroupW-1:0] group, logic current, logic current_valid,
      logic fill_busy, logic fill_entry, logic [GroupW-1:0] fill_group, logic discard,
      logic first_request, logic arrived, logic [GroupW-1:0] arrived_group, logic asked,
      logic [GroupW-1:0] asked_group, logic stale);
    logic [1:0] loading;
    logic [1:0] pending;
    logic       ok;
    for (int e = 0; e < 2; e++) begin
      loading[e] = state[e] == EntryLoadingCode;
      pending[e] = state[e] == EntryWantedCode || loading[e];
    end
    ok = !(state[0] != EntryFreeCode && state[1] != EntryFreeCode && group[0] == group[1]);
    ok &= loading != 2'b11;
    ok &= arrived == current_valid;
    ok &= !current_valid || (state[current] == EntryValidCode && group[current] == arrived_group);
    ok &= (fill_busy && !discard) == (loading != '0);
    ok &= !(fill_busy && !discard) || (loading[fill_entry] && fill_group == group[fill_entry]);
    for (int e = 0; e < 2; e++) begin
      ok &= !pending[e] || (asked && group[e] == asked_group);
    end
    ok &= !(fill_busy && discard && !stale) || (asked && (state[0] != EntryValidCode ||
        group[0] != asked_group) && (state[1] != EntryValidCode || group[1] != asked_group));
    // a fill dropped at a group change leaves only the current entry valid until it ends
    ok &= !(fill_busy && discard && !stale) || (current_valid && state[!current] != EntryValidCode);
    ok &= !first_request || (state == '0 && !arrived && !asked);
    return ok;
  endfunction

  logic sfa_lemma;
  logic chase_lemma;
  logic sfa_ports;
  logic chase_ports;

  assign sfa_lemma = entries_ok(
      u_sfa_cache.u_entries.entry_state,
      u_sfa_cache.u_entries.entry_group,
      u_sfa_cache.u_entries.current,
      u_sfa_cache.u_entries.current_valid,
      u_sfa_cache.fill_state != FillIdleCode,
      u_sfa_cache.u_entries.fill_entry,
      u_sfa_cache.u_entries.fill_group,
      u_sfa_cache.u_entries.fill_discard,
      u_sfa_env.first_request,
      u_sfa_env.arrived,
      u_sfa_env.arrived_group,
      u_sfa_env.asked,
      u_sfa_env.asked_group,
      u_sfa_env.stale
  );
  assign chase_lemma = entries_ok(
      u_chase_fill.u_entries.entry_state,
      u_chase_fill.u_entries.entry_group,
      u_chase_fill.u_entries.current,
      u_chase_fill.u_entries.current_valid,
      u_chase_fill.fill_state != FillIdleCode,
      u_chase_fill.u_entries.fill_entry,
      u_chase_fill.u_entries.fill_group,
      u_chase_fill.u_entries.fill_discard,
      u_chase_env.first_request,
      u_chase_env.arrived,
      u_chase_env.arrived_group,
      u_chase_env.asked,
      u_chase_env.asked_group,
      u_chase_env.stale
  );

  // open streams against the fill machines' states
  assign sfa_ports = u_sfa_env.queued == 2'(u_sfa_cache.fill_state == CacheWaitCode) &&
      u_sfa_cache.fill_state <= CacheWaitCode;
  assign chase_ports = u_chase_env.queued ==
      (u_chase_fill.fill_state == FillIdleCode || u_chase_fill.fill_state == ChaseFeedbackCode ?
       2'd0 : 2'(u_chase_fill.fill_state == ChaseWaitCode) + 2'(!u_chase_fill.fill_record)) &&
      (u_chase_fill.fill_state != ChaseFeedbackCode || !u_chase_fill.fill_record);

  // the solver starts from any register values, so the first step is held in reset
  logic formal_started = 1'b0;

  always_ff @(posedge clk) begin
    formal_started <= 1'b1;
  end

  always_comb begin
    if (!formal_started) begin
      assume (!rst_n);
    end
  end

  ilm_formal_cache_sfa_drained :
  assert property (@(posedge clk) !rst_n || sfa_drained);
  ilm_formal_cache_sfa_kept :
  assert property (@(posedge clk) !rst_n || sfa_kept);
  ilm_formal_cache_chase_drained :
  assert property (@(posedge clk) !rst_n || chase_drained);
  ilm_formal_cache_chase_kept :
  assert property (@(posedge clk) !rst_n || chase_kept);
  ilm_formal_cache_sfa_entries :
  assert property (@(posedge clk) !rst_n || (sfa_lemma && sfa_ports));
  ilm_formal_cache_chase_entries :
  assert property (@(posedge clk) !rst_n || (chase_lemma && chase_ports));

endmodule
