module ilm_formal_bench
  import ilm_pkg::*;
  import ilm_formal_pkg::*;
#(
    parameter ilm_cfg_t Cfg = FormalCfg,
    parameter type AllocT,
    parameter type WsWriteT,
    parameter type WsRspT
) (
    input logic             clk,
    input logic             rst_n,
    input ilm_formal_stim_t stim,

    output ilm_sched_events_t                events,
    output ilm_slot_t                        pending_slot,
    output ilm_slot_t                        active_slot,
    output logic              [NumPages-1:0] page_clear,
    output logic                             swap,
    output logic                             active_bank,
    output logic                             active_done,
    output logic                             retire,
    output logic              [    SeqW-1:0] retire_seq,

    output logic    write_valid,
    output logic    write_ready,
    output WsWriteT write,

    output logic  [WsReaders-1:0] rsp_valid,
    output WsRspT [WsReaders-1:0] rsp,

    output logic [WsReaders-1:0][1:0] bank_enable,
    output logic [WsReaders-1:0][1:0] bank_write,
    output logic [WsReaders-1:0]      response_valid,
    output logic [WsReaders-1:0]      response_bank
);

  // scheduler and weight store as wired in ilm_top

  // the page reads, slot configurations and allocation lookups serve units left out here
  // verilator lint_off UNUSEDSIGNAL
  logic                                     commit_req;
  logic           [    PageW-1:0]           write_page;
  logic                                     write_page_valid;
  logic           [    PageW-1:0]           desc_rd_page;
  logic           [          3:0]           desc_rd_index;
  ilm_desc_t                                desc_rd_data;
  ilm_slot_cfg_t  [ NumPages-1:0]           page_cfg;
  ilm_page_e      [ NumPages-1:0]           page_state;
  logic           [ NumPages-1:0][TagW-1:0] page_tag;
  ilm_slot_cfg_t                            pending_cfg;
  ilm_slot_cfg_t                            active_cfg;
  AllocT                                    pending_alloc;
  AllocT                                    active_alloc;
  ilm_ue_totals_t                           ue_totals;
  logic                                     ce_first_beat;
  logic           [     TagW-1:0]           sched_next_tag;
  logic           [WsReaders-1:0]           req_valid;
  logic           [WsReaders-1:0]           req_ready;
  ilm_ws_req_t    [WsReaders-1:0]           req;
  // verilator lint_on UNUSEDSIGNAL

  ilm_sched #(
      .Cfg   (Cfg),
      .AllocT(AllocT)
  ) u_sched (
      .clk                (clk),
      .rst_n              (rst_n),
      .commit_req         (commit_req),
      .write_page         (write_page),
      .write_page_valid   (write_page_valid),
      .page_clear         (page_clear),
      .desc_rd_page       (desc_rd_page),
      .desc_rd_index      (desc_rd_index),
      .desc_rd_data       (desc_rd_data),
      .page_cfg           (page_cfg),
      .page_state         (page_state),
      .page_tag           (page_tag),
      .next_tag           (sched_next_tag),
      .tag_load           (1'b0),
      .tag_load_value     ('0),
      .deadline           (DeadlineReset),
      .events             (events),
      .pending_slot       (pending_slot),
      .active_slot        (active_slot),
      .pending_cfg        (pending_cfg),
      .active_cfg         (active_cfg),
      .pending_alloc_index(5'd0),
      .pending_alloc      (pending_alloc),
      .active_alloc_index (5'd0),
      .active_alloc       (active_alloc),
      .ue_totals          (ue_totals),
      .ce_first_beat      (ce_first_beat),
      .retire             (retire),
      .retire_seq         (retire_seq),
      .active_done        (active_done),
      .swap               (swap),
      .active_bank        (active_bank)
  );

  ilm_wstore #(
      .Cfg     (Cfg),
      .WsWriteT(WsWriteT),
      .WsRspT  (WsRspT)
  ) u_wstore (
      .clk        (clk),
      .rst_n      (rst_n),
      .active_bank(active_bank),
      .write_valid(write_valid),
      .write_ready(write_ready),
      .write      (write),
      .retire     (retire),
      .retire_seq (retire_seq),
      .req_valid  (req_valid),
      .req_ready  (req_ready),
      .req        (req),
      .rsp_valid  (rsp_valid),
      .rsp        (rsp)
  );

  ilm_formal_env #(
      .WsWriteT(WsWriteT),
      .WsRspT  (WsRspT)
  ) u_env (
      .clk          (clk),
      .rst_n        (rst_n),
      .stim         (stim),
      .commit_req   (commit_req),
      .desc_rd_data (desc_rd_data),
      .page_cfg     (page_cfg),
      .events       (events),
      .pending_slot (pending_slot),
      .active_slot  (active_slot),
      .swap         (swap),
      .ce_first_beat(ce_first_beat),
      .active_done  (active_done),
      .write_valid  (write_valid),
      .write_ready  (write_ready),
      .write        (write),
      .req_valid    (req_valid),
      .req_ready    (req_ready),
      .req          (req),
      .rsp_valid    (rsp_valid),
      .rsp          (rsp)
  );

  // bank ports inside the weight store, one set per read port

  assign bank_enable[WsReadSfa] = u_wstore.g_port[WsReadSfa].bank_en;
  assign bank_enable[WsReadChase] = u_wstore.g_port[WsReadChase].bank_en;
  assign bank_write[WsReadSfa] = u_wstore.g_port[WsReadSfa].bank_we;
  assign bank_write[WsReadChase] = u_wstore.g_port[WsReadChase].bank_we;
  assign response_valid[WsReadSfa] = u_wstore.g_port[WsReadSfa].out_valid;
  assign response_valid[WsReadChase] = u_wstore.g_port[WsReadChase].out_valid;
  assign response_bank[WsReadSfa] = u_wstore.g_port[WsReadSfa].out_bank;
  assign response_bank[WsReadChase] = u_wstore.g_port[WsReadChase].out_bank;


  // internal state the lemmas relate

  localparam logic [2:0] EngineIdle = 3'd0;
  localparam logic [2:0] EngineStart = 3'd1;
  localparam logic [2:0] EngineDone = 3'd7;
  localparam logic [1:0] IssuerWait = 2'd1;
  localparam logic [1:0] IssuerUnused = 2'd3;

  logic                                   active_valid;
  logic                                   pending_valid;
  logic        [          1:0]            queue_count;
  logic        [          1:0][PageW-1:0] queue_page;
  logic        [    PageW-1:0]            pending_page;
  logic        [     TagW-1:0]            next_tag;
  logic        [       SeqW:0]            retired;
  logic        [ NumPages-1:0][   SeqW:0] job_count;
  logic        [          2:0]            engine_state;
  logic                                   engine_overflow;
  ilm_commit_e                            engine_status;
  logic        [    PageW-1:0]            engine_page;
  logic        [          1:0]            issuer_state;
  logic        [       SeqW:0]            emitted;
  logic                                   write_held;
  logic        [WsReaders-1:0][      1:0] streams_open;
  logic        [WsReaders-1:0]            read_held;
  logic                                   stage_valid;
  logic                                   stage_last;
  logic        [     SeqW-1:0]            stage_seq;
  logic        [WsReaders-1:0]            stream_busy;
  logic        [WsReaders-1:0]            out_last;

  assign active_valid = u_sched.active_valid;
  assign pending_valid = u_sched.pending_valid;
  assign queue_count = u_sched.queue_count;
  assign queue_page = u_sched.queue_page;
  assign pending_page = u_sched.pending_page;
  assign next_tag = sched_next_tag;
  assign retired = u_sched.retired;
  assign job_count = u_sched.job_count;
  assign engine_state = u_sched.u_commit.state;
  assign engine_overflow = u_sched.u_commit.overflow;
  assign engine_status = u_sched.u_commit.status;
  assign engine_page = u_sched.u_commit.page;
  assign issuer_state = u_env.commit_state;
  assign emitted = u_env.emitted;
  assign write_held = u_env.write_held;
  assign streams_open = u_env.streams_open;
  assign read_held = u_env.read_held;
  assign stage_valid = u_wstore.wr_valid;
  assign stage_last = u_wstore.wr_last;
  assign stage_seq = u_wstore.wr_seq;
  assign stream_busy[WsReadSfa] = u_wstore.g_port[WsReadSfa].stream_busy;
  assign stream_busy[WsReadChase] = u_wstore.g_port[WsReadChase].stream_busy;
  assign out_last[WsReadSfa] = u_wstore.g_port[WsReadSfa].out_last;
  assign out_last[WsReadChase] = u_wstore.g_port[WsReadChase].out_last;

  // reset at the first step

`ifdef FORMAL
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
`endif

  // lemmas

  // these invariants make the handover and ordering properties inductive, and each is proved
  // together with them, never assumed

  function automatic int count_state(ilm_page_e [NumPages-1:0] states, ilm_page_e kind);
    int count;
    count = 0;
    for (int p = 0; p < NumPages; p++) begin
      count += int'(states[p] == kind);
    end
    return count;
  endfunction

  int                   active_pages;
  int                   pending_pages;
  int                   queued_pages;
  int                   free_pages;
  logic [       SeqW:0] pending_jobs;
  logic [       SeqW:0] retiring;
  logic                 pages_ok;
  logic                 write_page_ok;
  logic                 engine_ok;
  logic                 writes_ok;
  logic [WsReaders-1:0] port_reads_ok;
  logic                 reads_ok;
  logic                 tags_ok;

  assign pending_jobs = job_count[pending_page];
  assign retiring = retired + (SeqW + 1)'(retire);

  assign active_pages = count_state(page_state, ILM_PAGE_ACTIVE);
  assign pending_pages = count_state(page_state, ILM_PAGE_PENDING);
  assign queued_pages = count_state(page_state, ILM_PAGE_QUEUED);
  assign free_pages = count_state(page_state, ILM_PAGE_FREE);

  assign pages_ok = active_pages == int'(active_valid) && pending_pages == int'(pending_valid) &&
      queued_pages == int'(queue_count) && queue_count <= 2'd2 &&
      (queue_count == '0 || pending_valid);

  assign write_page_ok = 32'(write_page) < NumPages && write_page_valid == (free_pages != 0) &&
      (!write_page_valid || page_state[write_page] == ILM_PAGE_FREE);

  // the request is registered, so the engine starts one cycle after the issuer leaves idle
  assign engine_ok = (issuer_state == IssuerWait && !commit_req) == (engine_state != EngineIdle) &&
      (!commit_req || issuer_state == IssuerWait) &&
      issuer_state != IssuerUnused &&
      (engine_state == EngineIdle || engine_state == EngineStart || engine_state == EngineDone ||
       (!engine_overflow && engine_status == ILM_COMMIT_OK)) &&
      (engine_state != EngineDone || engine_status != ILM_COMMIT_OK || !engine_overflow) &&
      (engine_state == EngineIdle || engine_overflow ||
       (write_page_valid && write_page == engine_page));

  assign writes_ok = !write_held && (!stage_last || stage_valid) &&
      emitted == retiring + (SeqW + 1)'(stage_last) &&
      (pending_valid ? emitted <= pending_jobs : emitted == '0) &&
      (!retire || retire_seq == retired[SeqW-1:0]) &&
      (!stage_last || stage_seq == retiring[SeqW-1:0]);

  for (genvar port = 0; port < WsReaders; port++) begin : g_port_reads
    assign port_reads_ok[port] = streams_open[port] == 2'(stream_busy[port]) +
        2'(response_valid[port] && out_last[port]) &&
        (!response_valid[port] || out_last[port] || stream_busy[port]);
  end

  assign reads_ok = &port_reads_ok &&
      (!active_done || (streams_open == '0 && read_held == '0)) &&
      (active_valid || active_done);

  assign tags_ok = !pending_valid ||
      (page_tag[pending_page] == next_tag - 1'b1 - TagW'(queue_count) &&
       (queue_count < 2'd1 || page_tag[queue_page[0]] == next_tag - TagW'(queue_count)) &&
       (queue_count < 2'd2 || page_tag[queue_page[1]] == next_tag - 1'b1));

`ifdef FORMAL
  ilm_formal_bench_pages :
  assert property (@(posedge clk) !rst_n || pages_ok);
  ilm_formal_bench_write_page :
  assert property (@(posedge clk) !rst_n || write_page_ok);
  ilm_formal_bench_engine :
  assert property (@(posedge clk) !rst_n || engine_ok);
  ilm_formal_bench_writes :
  assert property (@(posedge clk) !rst_n || writes_ok);
  ilm_formal_bench_reads :
  assert property (@(posedge clk) !rst_n || reads_ok);
  ilm_formal_bench_tags :
  assert property (@(posedge clk) !rst_n || tags_ok);
`else
  ilm_formal_bench_pages :
  assert property (@(posedge clk) disable iff (!rst_n) pages_ok);
  ilm_formal_bench_write_page :
  assert property (@(posedge clk) disable iff (!rst_n) write_page_ok);
  ilm_formal_bench_engine :
  assert property (@(posedge clk) disable iff (!rst_n) engine_ok);
  ilm_formal_bench_writes :
  assert property (@(posedge clk) disable iff (!rst_n) writes_ok);
  ilm_formal_bench_reads :
  assert property (@(posedge clk) disable iff (!rst_n) reads_ok);
  ilm_formal_bench_tags :
  assert property (@(posedge clk) disable iff (!rst_n) tags_ok);
`endif

endmodule
