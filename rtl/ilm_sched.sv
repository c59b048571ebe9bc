module ilm_sched
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter type AllocT
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // the assertions use rst_n in disable iff, which Verilator takes for a synchronous use
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic                                        commit_req,
    output logic              [    PageW-1:0]           write_page,
    output logic                                        write_page_valid,
    output logic              [ NumPages-1:0]           page_clear,
    output logic              [    PageW-1:0]           desc_rd_page,
    output logic              [          3:0]           desc_rd_index,
    input  ilm_desc_t                                   desc_rd_data,
    input  ilm_slot_cfg_t     [ NumPages-1:0]           page_cfg,
    output ilm_page_e         [ NumPages-1:0]           page_state,
    output logic              [ NumPages-1:0][TagW-1:0] page_tag,
    output logic              [     TagW-1:0]           next_tag,
    input  logic                                        tag_load,
    input  logic              [     TagW-1:0]           tag_load_value,
    input  logic              [DeadlineW-1:0]           deadline,
    output ilm_sched_events_t                           events,

    output ilm_slot_t            pending_slot,
    output ilm_slot_t            active_slot,
    output ilm_slot_cfg_t        pending_cfg,
    output ilm_slot_cfg_t        active_cfg,
    input  logic           [4:0] pending_alloc_index,
    output AllocT                pending_alloc,
    input  logic           [4:0] active_alloc_index,
    output AllocT                active_alloc,
    output ilm_ue_totals_t       ue_totals,

    input  logic            ce_first_beat,
    input  logic            retire,
    input  logic [SeqW-1:0] retire_seq,
    input  logic            active_done,
    output logic            swap,
    output logic            active_bank
);

  localparam int unsigned QueueDepth = NumPages - 1;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);

  typedef ilm_page_e [NumPages-1:0] page_states_t;

  // commit engine

  logic cm_done;
  ilm_commit_e cm_status;
  logic [PageW-1:0] cm_page;
  logic cm_malformed;
  logic [3:0] cm_mal_index;
  ilm_mal_e cm_mal_reason;
  logic [NumDesc-1:0] cm_mal_mask;
  logic cm_busy;
  logic [NumPages-1:0][4:0] alloc_count;
  logic [NumPages-1:0][4:0] dl_alloc_count;
  logic [NumPages-1:0][SeqW:0] job_count;
  logic [NumPages-1:0][SeqW:0] dl_job_count;
  AllocT table_pending_alloc;
  AllocT table_active_alloc;
  ilm_ue_totals_t active_totals;

  // page ownership

  logic active_valid;
  logic [PageW-1:0] active_page;
  logic pending_valid;
  logic [PageW-1:0] pending_page;
  logic [QueueCountW-1:0] queue_count;
  logic [QueueDepth-1:0][PageW-1:0] queue_page;

  ilm_sched_commit #(
      .Cfg   (Cfg),
      .AllocT(AllocT)
  ) u_commit (
      .clk             (clk),
      .rst_n           (rst_n),
      .commit_req      (commit_req),
      .write_page      (write_page),
      .write_page_valid(write_page_valid),
      .desc_rd_page    (desc_rd_page),
      .desc_rd_index   (desc_rd_index),
      .desc_rd_data    (desc_rd_data),
      .page_cfg        (page_cfg),
      .done            (cm_done),
      .status          (cm_status),
      .done_page       (cm_page),
      .malformed       (cm_malformed),
      .mal_index       (cm_mal_index),
      .mal_reason      (cm_mal_reason),
      .mal_mask        (cm_mal_mask),
      .busy            (cm_busy),
      .alloc_count     (alloc_count),
      .dl_alloc_count  (dl_alloc_count),
      .job_count       (job_count),
      .dl_job_count    (dl_job_count),
      .pending_page    (pending_page),
      .pending_index   (pending_alloc_index),
      .pending_alloc   (table_pending_alloc),
      .active_page     (active_page),
      .active_index    (active_alloc_index),
      .active_alloc    (table_active_alloc),
      .active_totals   (active_totals)
  );

  function automatic page_states_t states_of(
      logic active_ok, logic [PageW-1:0] active_at, logic pending_ok, logic [PageW-1:0] pending_at,
      logic [QueueCountW-1:0] queued, logic [QueueDepth-1:0][PageW-1:0] queue_at);
    page_states_t states;
    for (int p = 0; p < NumPages; p++) begin
      states[p] = ILM_PAGE_FREE;
      for (int q = 0; q < QueueDepth; q++) begin
        if (q < int'(queued) && queue_at[q] == PageW'(p)) begin
          states[p] = ILM_PAGE_QUEUED;
        end
      end
      if (pending_ok && pending_at == PageW'(p)) begin
        states[p] = ILM_PAGE_PENDING;
      end
      if (active_ok && active_at == PageW'(p)) begin
        states[p] = ILM_PAGE_ACTIVE;
      end
    end
    return states;
  endfunction

  assign page_state = states_of(
      active_valid, active_page, pending_valid, pending_page, queue_count, queue_page
  );

  // swap

  logic pending_retired;
  logic commit_ok;
  logic [SeqW:0] retired;

  assign pending_retired = retired == job_count[pending_page];
  assign swap = pending_valid && pending_retired && (!active_valid || active_done);
  assign commit_ok = cm_done && cm_status == ILM_COMMIT_OK;

  always_comb begin
    page_clear = '0;
    if (swap && active_valid) begin
      page_clear[active_page] = 1'b1;
    end
  end

  // next ownership, the swap before a commit of the same cycle

  logic next_active_valid;
  logic [PageW-1:0] next_active_page;
  logic next_pending_valid;
  logic [PageW-1:0] next_pending_page;
  logic [QueueCountW-1:0] next_queue_count;
  logic [QueueDepth-1:0][PageW-1:0] next_queue_page;
  page_states_t next_states;
  logic next_free_found;
  logic [PageW-1:0] next_free_page;

  always_comb begin
    next_active_valid = active_valid;
    next_active_page = active_page;
    next_pending_valid = pending_valid;
    next_pending_page = pending_page;
    next_queue_count = queue_count;
    next_queue_page = queue_page;

    if (swap) begin
      next_active_valid = 1'b1;
      next_active_page  = pending_page;
      if (queue_count != '0) begin
        next_pending_page  = queue_page[0];
        next_queue_page[0] = queue_page[1];
        next_queue_count   = queue_count - 1'b1;
      end else begin
        next_pending_valid = 1'b0;
      end
    end

    if (commit_ok) begin
      if (!next_pending_valid) begin
        next_pending_valid = 1'b1;
        next_pending_page  = cm_page;
      end else begin
        next_queue_page[1'(next_queue_count)] = cm_page;
        next_queue_count = next_queue_count + 1'b1;
      end
    end

    next_states = states_of(
      next_active_valid,
      next_active_page,
      next_pending_valid,
      next_pending_page,
      next_queue_count,
      next_queue_page
    );
    next_free_found = 1'b0;
    next_free_page = '0;
    for (int p = NumPages - 1; p >= 0; p--) begin
      if (next_states[p] == ILM_PAGE_FREE) begin
        next_free_found = 1'b1;
        next_free_page  = PageW'(p);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_valid <= 1'b0;
      active_page <= '0;
      pending_valid <= 1'b0;
      pending_page <= '0;
      queue_count <= '0;
      queue_page <= '0;
      write_page <= '0;
      write_page_valid <= 1'b1;
      page_tag <= '0;
      next_tag <= '0;
      active_bank <= 1'b0;
      retired <= '0;
    end else begin
      active_valid <= next_active_valid;
      active_page <= next_active_page;
      pending_valid <= next_pending_valid;
      pending_page <= next_pending_page;
      queue_count <= next_queue_count;
      queue_page <= next_queue_page;

      // a write page is kept until committed, and a freed page is taken only when none is left
      if (commit_ok || !write_page_valid) begin
        write_page <= next_free_page;
        write_page_valid <= next_free_found;
      end

      if (swap && active_valid) begin
        page_tag[active_page] <= '0;
      end
      if (commit_ok) begin
        page_tag[cm_page] <= next_tag;
        next_tag <= next_tag + 1'b1;
      end else if (tag_load) begin
        next_tag <= tag_load_value;
      end

      if (swap) begin
        active_bank <= !active_bank;
        retired <= '0;
      end else if (retire) begin
        retired <= retired + 1'b1;
      end
    end
  end

  // deadline timer

  logic timing;
  logic timed;
  logic [DeadlineW-1:0] elapsed;
  logic [DeadlineW-1:0] count_now;
  logic timer_start;
  logic counting;
  logic all_retired_now;
  logic late_now;
  logic late;
  logic [TagW-1:0] late_tag;

  assign count_now = timing ? elapsed : '0;
  assign timer_start = ce_first_beat && pending_valid && !timed;
  assign counting = timing || timer_start;
  assign all_retired_now = retired + (SeqW + 1)'(retire) == job_count[pending_page];
  assign late_now = counting && !all_retired_now && count_now >= deadline;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing <= 1'b0;
      timed <= 1'b0;
      elapsed <= '0;
      late <= 1'b0;
      late_tag <= '0;
    end else begin
      late <= late_now;
      if (late_now) begin
        late_tag <= page_tag[pending_page];
      end
      if (swap) begin
        timing <= 1'b0;
        timed  <= 1'b0;
      end else begin
        timing <= counting && !all_retired_now && !late_now;
        if (timer_start) begin
          timed <= 1'b1;
        end
      end
      elapsed <= counting ? count_now + 1'b1 : '0;
    end
  end

  // events toward the registers

  always_comb begin
    events = '0;
    events.commit_done = cm_done;
    events.commit_status = cm_status;
    events.commit_tag = next_tag;
    events.late = late;
    events.late_tag = late_tag;
    if (cm_done) begin
      events.malformed  = cm_malformed;
      events.mal_index  = cm_mal_index;
      events.mal_reason = cm_mal_reason;
      events.mal_mask   = cm_mal_mask;
    end
  end

  // slot views

  function automatic logic [2:0] group_size_of(logic [1:0] group_code);
    return 3'(1 << group_code);
  endfunction

  function automatic ilm_slot_t slot_view(
      logic valid, logic [PageW-1:0] page, logic [TagW-1:0] tag, logic [4:0] groups,
      logic [4:0] dl_groups, logic [SeqW:0] jobs, logic [SeqW:0] dl_jobs, logic [1:0] group_code,
      logic [NumSymbols-1:0][1:0] symbol_map);
    ilm_slot_t slot;
    slot = '0;
    if (valid) begin
      slot.valid = 1'b1;
      slot.tag = tag;
      slot.page = page;
      slot.alloc_count = groups;
      slot.ul_alloc_first = dl_groups;
      slot.job_count = jobs;
      slot.dl_job_count = dl_jobs;
      slot.group_size = group_size_of(group_code);
      slot.symbol_map = symbol_map;
    end
    return slot;
  endfunction

  // slot settings

  // Both views are registered so that they leave the unit at clock-to-q. Each loads the page that
  // holds its slot in the next cycle, which equals page_cfg of the current page whenever the slot
  // is valid, because a committed page is never written and the APB bus is held while COMMIT runs.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_cfg  <= SlotCfgReset;
      pending_cfg <= SlotCfgReset;
    end else begin
      active_cfg  <= page_cfg[next_active_page];
      pending_cfg <= page_cfg[next_pending_page];
    end
  end
  assign pending_slot = slot_view(
      pending_valid,
      pending_page,
      page_tag[pending_page],
      alloc_count[pending_page],
      dl_alloc_count[pending_page],
      job_count[pending_page],
      dl_job_count[pending_page],
      pending_cfg.group_code,
      pending_cfg.symbol_map
  );
  assign active_slot = slot_view(
      active_valid,
      active_page,
      page_tag[active_page],
      alloc_count[active_page],
      dl_alloc_count[active_page],
      job_count[active_page],
      dl_job_count[active_page],
      active_cfg.group_code,
      active_cfg.symbol_map
  );
  assign pending_alloc = pending_valid ? table_pending_alloc : '0;
  assign active_alloc = active_valid ? table_active_alloc : '0;
  assign ue_totals = active_valid ? active_totals : '0;

`ifndef SYNTHESIS
  logic [6:0] commit_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_cycles <= '0;
    end else if (cm_busy && !cm_done) begin
      commit_cycles <= commit_cycles + 1'b1;
    end else begin
      commit_cycles <= '0;
    end
  end

  function automatic int count_state(page_states_t states, ilm_page_e kind);
    int count;
    count = 0;
    for (int p = 0; p < NumPages; p++) begin
      count += int'(states[p] == kind);
    end
    return count;
  endfunction

  ilm_sched_one_pending :
  assert property (@(posedge clk) disable iff (!rst_n) count_state(
      page_state, ILM_PAGE_PENDING
  ) <= 1);
  ilm_sched_one_active :
  assert property (@(posedge clk) disable iff (!rst_n) count_state(
      page_state, ILM_PAGE_ACTIVE
  ) <= 1);
  ilm_sched_pages_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) count_state(
      page_state, ILM_PAGE_FREE
  ) + count_state(
      page_state, ILM_PAGE_QUEUED
  ) + int'(pending_valid) + int'(active_valid) == NumPages && count_state(
      page_state, ILM_PAGE_QUEUED
  ) == int'(queue_count));
  ilm_sched_queue_behind_pending :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count != '0 |-> pending_valid);
  ilm_sched_write_page_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_page_valid |-> page_state[write_page] == ILM_PAGE_FREE);
  ilm_sched_write_page_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) write_page_valid == (count_state(
      page_state, ILM_PAGE_FREE
  ) != 0));
  ilm_sched_swap_conditions :
  assert property (@(posedge clk) disable iff (!rst_n)
      swap |-> pending_valid && retired == job_count[pending_page] &&
      (!active_valid || active_done));
  ilm_sched_retire_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire |-> pending_valid && !swap && retire_seq == retired[SeqW-1:0] &&
      retired < job_count[pending_page]);
  ilm_sched_commit_answered :
  assert property (@(posedge clk) disable iff (!rst_n) commit_cycles < 7'd64);
  ilm_sched_commit_page_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_ok |-> page_state[cm_page] == ILM_PAGE_FREE && write_page == cm_page);
  ilm_sched_first_beat_once :
  assert property (@(posedge clk) disable iff (!rst_n) ce_first_beat |-> pending_valid && !timed);
  ilm_sched_clear_one_page :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(page_clear));
  // the bus is held through a commit, so a tag load never meets one
  ilm_sched_tag_load_apart :
  assert property (@(posedge clk) disable iff (!rst_n) tag_load |-> !cm_busy && !cm_done);
`endif

endmodule
