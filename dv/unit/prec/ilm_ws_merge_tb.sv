`include "ilm_typedef.svh"

module ilm_ws_merge_tb;
  import ilm_pkg::*;

  `ILM_TYPEDEF_ALL(IlmCfgRef)

  localparam int unsigned Slots = 40;
  localparam int unsigned MaxJobs = 12;
  localparam int unsigned MaxWords = 6;
  localparam int unsigned WatchdogCycles = 200000;

  logic clk;
  logic rst_n;
  logic slot_start;
  logic [1:0] in_valid;
  logic [1:0] in_ready;
  ilm_ws_write_t [1:0] in_data;
  logic out_valid;
  logic out_ready;
  ilm_ws_write_t out_data;

  ilm_ws_merge #(
      .Inputs  (2),
      .WsWriteT(ilm_ws_write_t)
  ) u_merge (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot_start(slot_start),
      .in_valid  (in_valid),
      .in_ready  (in_ready),
      .in_data   (in_data),
      .out_valid (out_valid),
      .out_ready (out_ready),
      .out_data  (out_data)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // one slot's jobs: input 1 (downlink) carries sequence numbers 0 to split-1, input 0 the rest
  int job_count;
  int split;
  int words[MaxJobs];
  int queue_job[2][$];
  int queue_word[2][$];
  int expect_job;
  int expect_word;
  int errors;
  int taken;
  int total;
  int in_prob[2];
  int out_prob;

  function automatic ilm_ws_write_t word_of(int job, int index);
    ilm_ws_write_t word;
    word = '0;
    word.seq = SeqW'(job);
    word.group = GroupW'(job * 7 + 3);
    word.word = 7'(index);
    word.data = WordW'({job[15:0], index[15:0]});
    word.last = index == words[job] - 1;
    return word;
  endfunction

  task automatic plan_slot();
    job_count = $urandom_range(MaxJobs, 0);
    split = (job_count == 0) ? 0 : $urandom_range(job_count, 0);
    for (int source = 0; source < 2; source++) begin
      queue_job[source].delete();
      queue_word[source].delete();
    end
    for (int job = 0; job < job_count; job++) begin
      int source;
      source = (job < split) ? 1 : 0;
      words[job] = $urandom_range(MaxWords, 1);
      for (int index = 0; index < words[job]; index++) begin
        queue_job[source].push_back(job);
        queue_word[source].push_back(index);
      end
      total += words[job];
    end
    for (int source = 0; source < 2; source++) in_prob[source] = $urandom_range(100, 10);
    out_prob = $urandom_range(100, 10);
    expect_job = 0;
    expect_word = 0;
  endtask

  // sources hold a word until it is taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= '0;
    end else begin
      for (int source = 0; source < 2; source++) begin
        logic fire;
        fire = in_valid[source] && in_ready[source];
        if (fire) begin
          void'(queue_job[source].pop_front());
          void'(queue_word[source].pop_front());
        end
        if (!in_valid[source] || fire) begin
          if (fire ? queue_job[source].size() > 1 : queue_job[source].size() > 0) begin
            in_valid[source] <= $urandom_range(99, 0) < in_prob[source];
          end else begin
            in_valid[source] <= 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    for (int source = 0; source < 2; source++) begin
      in_data[source] = '0;
      if (queue_job[source].size() > 0) begin
        in_data[source] = word_of(queue_job[source][0], queue_word[source][0]);
      end
    end
  end

  always @(posedge clk) begin
    out_ready <= $urandom_range(99, 0) < out_prob;
  end

  // every word in sequence order, each job whole
  int check_errors;
  int cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      ilm_ws_write_t want;
      taken <= taken + 1;
      if (expect_job >= job_count) begin
        $display("  error: word seq %0d beyond the slot's %0d jobs", out_data.seq, job_count);
        check_errors <= check_errors + 1;
      end else begin
        want = word_of(expect_job, expect_word);
        if (out_data != want) begin
          $display("  error: seen seq %0d word %0d last %0d, expected seq %0d word %0d last %0d",
                   out_data.seq, out_data.word, out_data.last, want.seq, want.word, want.last);
          check_errors <= check_errors + 1;
        end
        if (want.last) begin
          expect_job  <= expect_job + 1;
          expect_word <= 0;
        end else begin
          expect_word <= expect_word + 1;
        end
      end
    end
  end

  initial begin
    int cycles;
    errors = 0;
    check_errors = 0;
    cycle = 0;
    taken = 0;
    total = 0;
    slot_start = 1'b0;
    rst_n = 1'b0;
    plan_slot();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int slot = 0; slot < Slots; slot++) begin
      cycles = 0;
      while (expect_job < job_count && cycles < WatchdogCycles) begin
        @(posedge clk);
        cycles++;
      end
      if (cycles >= WatchdogCycles) begin
        $display("  error: slot %0d stalled with %0d of %0d jobs out", slot, expect_job, job_count);
        errors++;
        break;
      end
      repeat ($urandom_range(4, 1)) @(posedge clk);
      slot_start <= 1'b1;
      @(posedge clk);
      slot_start <= 1'b0;
      if (slot < Slots - 1) plan_slot();
    end
    repeat (5) @(posedge clk);
    if (taken != total) begin
      $display("  error: %0d words out of %0d offered", taken, total);
      errors++;
    end
    errors += check_errors;
    if (errors == 0) begin
      $display("PASS ws_merge (%0d slots, %0d words, %0d cycles)", Slots, taken, cycle);
      $display("1 passed, 0 failed");
    end else begin
      $display("FAIL ws_merge (%0d errors)", errors);
      $display("0 passed, 1 failed");
    end
    $finish;
  end

endmodule
