`include "ilm_typedef.svh"

module ilm_wstore_tb;
  import ilm_pkg::*;

`ifdef ILM_CFG_IMPL
  localparam ilm_cfg_t Cfg = IlmCfgImpl;
`elsif ILM_CFG_WIDE
  localparam ilm_cfg_t Cfg = IlmCfgWide;
`else
  localparam ilm_cfg_t Cfg = IlmCfgRef;
`endif

  `ILM_TYPEDEF_ALL(Cfg)

  localparam int StoreW = ws_word_w(Cfg);
  localparam int Stride = ws_stride(Cfg);
  localparam int FilterWords = ws_filter_words(Cfg);
  localparam int FeedbackWords = ws_feedback_words(Cfg);
  localparam int RecordWords = ws_record_words(Cfg);
  localparam int PrecoderWords = ws_precoder_words(Cfg);
  localparam int Groups = 5;
  localparam int Rounds = 3;
  localparam int GroupReadMax = 36;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  logic                          active_bank;
  logic                          write_valid;
  logic                          write_ready;
  ilm_ws_write_t                 write;
  logic                          retire;
  logic          [     SeqW-1:0] retire_seq;
  logic          [WsReaders-1:0] req_valid;
  logic          [WsReaders-1:0] req_ready;
  ilm_ws_req_t   [WsReaders-1:0] req;
  logic          [WsReaders-1:0] rsp_valid;
  ilm_ws_rsp_t   [WsReaders-1:0] rsp;

  ilm_wstore #(
      .Cfg     (Cfg),
      .WsWriteT(ilm_ws_write_t),
      .WsRspT  (ilm_ws_rsp_t)
  ) u_dut (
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

  // words as the writers lay them out, one group after another

  logic [StoreW-1:0] written[2][Groups][Stride];

  function automatic logic [StoreW-1:0] random_word();
    logic [StoreW-1:0] word;
    for (int b = 0; b < StoreW; b += 32) begin
      word[b+:32] = $urandom;
    end
    return word;
  endfunction

  // expected responses of each port, whole words for the combiner and the low detector word for
  // the list detector

  typedef struct {
    int                group;
    int                word;
    logic [StoreW-1:0] data;
    bit                last;
  } response_t;

  response_t expected    [WsReaders] [$];
  int        seen        [WsReaders];
  int        retired = 0;
  int        errors = 0;

  task automatic expect_region(int port, int group, ilm_ws_region_e region);
    int first;
    int count;
    case (region)
      ILM_WS_FILTER: begin
        first = 0;
        count = FilterWords + 1;
      end
      ILM_WS_FEEDBACK: begin
        first = ws_feedback_base(Cfg);
        count = FeedbackWords;
      end
      ILM_WS_RECORD: begin
        first = ws_record_base(Cfg);
        count = RecordWords;
      end
      default: begin
        first = ws_precoder_base(Cfg);
        count = PrecoderWords;
      end
    endcase
    for (int w = 0; w < count; w++) begin
      response_t item;
      int source;
      source = first + w;
      // the filter stream ends with the group record
      if (region == ILM_WS_FILTER && w == FilterWords) begin
        source = ws_record_base(Cfg) + ws_group_record_word(Cfg);
      end
      item.group = group;
      item.word  = w;
      item.data  = written[active_bank][group][source];
      if (port == WsReadChase) begin
        item.data = StoreW'(item.data[WordW-1:0]);
      end
      item.last = w == count - 1;
      expected[port].push_back(item);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < WsReaders; port++) begin
        if (rsp_valid[port]) begin
          response_t want;
          if (expected[port].size() == 0) begin
            $fatal(1, "port %0d: unexpected response", port);
          end
          want = expected[port].pop_front();
          if (int'(rsp[port].group) != want.group || int'(rsp[port].word) != want.word ||
              rsp[port].data !== want.data || rsp[port].last != want.last) begin
            $display("port %0d: got group %0d word %0d last %0d data %h", port, rsp[port].group,
                     rsp[port].word, rsp[port].last, rsp[port].data);
            $display("port %0d: want group %0d word %0d last %0d data %h", port, want.group,
                     want.word, want.last, want.data);
            errors++;
          end
          seen[port]++;
        end
      end
      if (retire) begin
        if (int'(retire_seq) != retired % Groups) begin
          $display("retire %0d has sequence number %0d", retired, retire_seq);
          errors++;
        end
        retired++;
      end
    end
  end

  // stimulus

  // writes go to the bank that is not active
  task automatic write_slot();
    for (int g = 0; g < Groups; g++) begin
      for (int w = 0; w < Stride; w++) begin
        written[!active_bank][g][w] = random_word();
        @(negedge clk);
        write_valid = 1'b1;
        write.seq   = SeqW'(g);
        write.group = GroupW'(g);
        write.word  = 7'(w);
        write.data  = written[!active_bank][g][w];
        write.last  = w == Stride - 1;
      end
    end
    @(negedge clk);
    write_valid = 1'b0;
    repeat (4) @(negedge clk);
  endtask

  task automatic request(int port, int group, ilm_ws_region_e region);
    expect_region(port, group, region);
    req_valid[port]  = 1'b1;
    req[port].group  = GroupW'(group);
    req[port].region = region;
    @(posedge clk);
    while (!req_ready[port]) @(posedge clk);
    @(negedge clk);
    req_valid[port] = 1'b0;
  endtask

  // both ports read every group of the active bank, the detector its two regions back to back
  task automatic read_slot();
    fork
      for (int g = Groups - 1; g >= 0; g--) begin
        request(WsReadSfa, g, ILM_WS_FILTER);
        request(WsReadSfa, g, ILM_WS_PRECODER);
      end
      for (int g = 0; g < Groups; g++) begin
        request(WsReadChase, g, ILM_WS_FEEDBACK);
        request(WsReadChase, g, ILM_WS_RECORD);
      end
    join
    while (expected[WsReadSfa].size() != 0 || expected[WsReadChase].size() != 0) begin
      @(negedge clk);
    end
    repeat (4) @(negedge clk);
  endtask

  initial begin
    void'($urandom(32'd20261222));
    active_bank = 1'b0;
    write_valid = 1'b0;
    write = '0;
    req_valid = '0;
    req = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // each round swaps in the bank written last and reads it while the other one fills
    write_slot();
    for (int r = 0; r < Rounds; r++) begin
      active_bank = !active_bank;
      fork
        read_slot();
        if (r + 1 < Rounds) begin
          write_slot();
        end
      join
    end

    if (errors != 0) begin
      $fatal(1, "%0d responses or retirements differ", errors);
    end
    if (retired != Groups * Rounds) begin
      $fatal(1, "%0d jobs retired, expected %0d", retired, Groups * Rounds);
    end
    $display("PASS wstore %0d jobs, %0d combiner words, %0d detector words", retired,
             seen[WsReadSfa], seen[WsReadChase]);
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "wstore: watchdog");
  end

endmodule
