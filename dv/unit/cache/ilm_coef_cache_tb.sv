`include "ilm_typedef.svh"

module ilm_coef_cache_tb;
  import ilm_pkg::*;

`ifdef ILM_CFG_WIDE
  localparam ilm_cfg_t Cfg = IlmCfgWide;
`else
  localparam ilm_cfg_t Cfg = IlmCfgRef;
`endif

  `ILM_TYPEDEF_ALL(Cfg)

  localparam int unsigned FilterWords = 4;
  localparam int unsigned Latency = 2;
  localparam int unsigned DataW = ws_word_w(Cfg);
  localparam int unsigned GroupRecordWord = ws_group_record_word(Cfg);

  logic                         clk;
  logic                         rst_n;
  logic                         swap;
  ilm_prefetch_t                prefetch;
  ilm_cache_state_t             cache_state;
  logic                         ws_req_valid;
  logic                         ws_req_ready;
  ilm_ws_req_t                  ws_req;
  logic                         ws_rsp_valid;
  ilm_ws_rsp_t                  ws_rsp;
  logic                         arrive_entry;
  logic                         write_valid;
  logic                         write_entry;
  logic                         write_record;
  logic             [      6:0] write_word;
  logic             [DataW-1:0] write_data;

  ilm_coef_cache #(
      .FilterWords    (FilterWords),
      .GroupRecordWord(GroupRecordWord),
      .DataW          (DataW),
      .WsRspT         (ilm_ws_rsp_t)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .swap             (swap),
      .prefetch         (prefetch),
      .cache_state      (cache_state),
      .ws_req_valid     (ws_req_valid),
      .ws_req_ready     (ws_req_ready),
      .ws_req           (ws_req),
      .ws_rsp_valid     (ws_rsp_valid),
      .ws_rsp           (ws_rsp),
      .arrive           (1'b0),
      .arrive_group     ('0),
      .arrive_next_valid(1'b0),
      .arrive_next_group('0),
      .arrive_entry     (arrive_entry),
      .busy             ('0),
      .write_valid      (write_valid),
      .write_entry      (write_entry),
      .write_record     (write_record),
      .write_word       (write_word),
      .write_data       (write_data)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int errors = 0;
  int requests = 0;
  int writes = 0;
  int records = 0;

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      $display("FAIL coef_cache: %s", what);
      errors++;
    end
  endtask

  // weight store model: grants at once and streams the region after a fixed latency, with an
  // optional swap pulse after a given number of words
  task automatic serve(input int swap_after);
    ilm_ws_req_t request;
    int words;
    while (!ws_req_valid) @(posedge clk);
    request = ws_req;
    requests++;
    ws_req_ready <= 1'b1;
    @(posedge clk);
    ws_req_ready <= 1'b0;
    check(request.region == ILM_WS_FILTER, "an uplink fill asks for the filter region");
    words = FilterWords + 1;
    repeat (Latency) @(posedge clk);
    for (int w = 0; w < words; w++) begin
      ws_rsp_valid <= 1'b1;
      ws_rsp.group <= request.group;
      ws_rsp.word <= 7'(w);
      ws_rsp.data <= DataW'({request.group, 7'(w)}) << (DataW - 16);
      ws_rsp.last <= w == words - 1;
      swap <= w == swap_after;
      @(posedge clk);
    end
    ws_rsp_valid <= 1'b0;
    swap <= 1'b0;
  endtask

  // the last word of the filter region is the group record, handed on as its record word
  always @(posedge clk) begin
    if (write_valid) begin
      writes++;
      check(write_record == ws_rsp.last, "only the last word of the fill is the group record");
      check(write_data == ws_rsp.data, "a word is written as the store sent it");
      if (write_record) begin
        check(write_word == 7'(GroupRecordWord), "the group record is written as its record word");
        records++;
      end else begin
        check(write_word == ws_rsp.word, "a filter word keeps its number");
      end
    end
  end

  initial begin
    rst_n = 1'b0;
    swap = 1'b0;
    prefetch = '0;
    ws_req_ready = 1'b0;
    ws_rsp_valid = 1'b0;
    ws_rsp = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // a prefetched group fills its filter words and its group record in one stream
    prefetch.valid <= 1'b1;
    prefetch.group <= 9'd5;
    @(posedge clk);
    prefetch.valid <= 1'b0;
    serve(-1);
    repeat (40) begin
      @(posedge clk);
      check(!ws_req_valid, "a fill makes one weight-store request");
    end
    check(requests == 1, "a fill makes one request");
    check(writes == FilterWords + 1, "every word of a kept fill is written");
    check(records == 1, "the group record is written once");
    check(cache_state.valid[0] && cache_state.group[0] == 9'd5, "the filled entry holds group 5");

    // a swap inside the filter words discards the fill, and nothing is asked for afterwards
    prefetch.valid <= 1'b1;
    prefetch.group <= 9'd7;
    @(posedge clk);
    prefetch.valid <= 1'b0;
    requests = 0;
    writes   = 0;
    serve(1);
    repeat (40) begin
      @(posedge clk);
      check(!ws_req_valid, "no weight-store request after a fill discarded by a swap");
    end
    check(requests == 1, "the discarded fill made one request");
    check(writes == 2, "only the words before the swap are written");
    check(!cache_state.valid[0] && !cache_state.valid[1], "every entry is free after the swap");

    if (errors != 0) $fatal(1, "coef_cache: %0d checks failed", errors);
    $display("PASS coef_cache");
    $finish;
  end

  initial begin
    #100000;
    $fatal(1, "coef_cache: watchdog");
  end

endmodule
