module ilm_sfa_tb;
  import ilm_pkg::*;

`ifdef ILM_CFG_IMPL
  localparam ilm_cfg_t Cfg = IlmCfgImpl;
`else
  localparam ilm_cfg_t Cfg = IlmCfgRef;
`endif

  localparam int Ports = Cfg.ports;
  localparam int Layers = Cfg.layers;
  localparam int Beats = Ports / PortsPerBeat;
  localparam int PrecoderWords = Layers * Beats + 1;
  localparam int Groups = 6;
  localparam int VectorsPerGroup = 5;
  localparam int Watchdog = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // the device

  logic                        flush;
  logic                        dl_mode;
  logic             [    15:0] dl_scale;
  ilm_prefetch_t               prefetch;
  ilm_cache_state_t            cache_state;
  logic                        ws_req_valid;
  logic                        ws_req_ready;
  ilm_ws_req_t                 ws_req;
  logic                        ws_rsp_valid;
  ilm_ws_rsp_t                 ws_rsp;
  logic                        vec_valid;
  ilm_vec_beat_t               vec_beat;
  logic                        out_valid;
  ilm_layer_vec_t              out;
  logic             [IncW-1:0] sat_inc;
  logic                        tx_valid;
  ilm_vec_beat_t               tx_beat;
  logic             [IncW-1:0] tx_clip_inc;

  ilm_sfa #(
      .Cfg(Cfg)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .dl_mode     (dl_mode),
      .dl_scale    (dl_scale),
      .prefetch    (prefetch),
      .cache_state (cache_state),
      .ws_req_valid(ws_req_valid),
      .ws_req_ready(ws_req_ready),
      .ws_req      (ws_req),
      .ws_rsp_valid(ws_rsp_valid),
      .ws_rsp      (ws_rsp),
      .vec_valid   (vec_valid),
      .vec_beat    (vec_beat),
      .out_valid   (out_valid),
      .out         (out),
      .sat_inc     (sat_inc),
      .tx_valid    (tx_valid),
      .tx_beat     (tx_beat),
      .tx_clip_inc (tx_clip_inc)
  );

  // precoder words of every group, written by the stimulus

  logic [WordW-1:0] store[Groups][PrecoderWords];

  function automatic longint field_re(int group, int word, int index);
    logic signed [CoefW-1:0] value;
    value = store[group][word][36*index+:CoefW];
    return longint'(value);
  endfunction

  function automatic longint field_im(int group, int word, int index);
    logic signed [CoefW-1:0] value;
    value = store[group][word][36*index+CoefW+:CoefW];
    return longint'(value);
  endfunction

  // weight store read port, one word per cycle after the request

  int stream_left = 0;
  int stream_word = 0;
  int stream_group = 0;

  assign ws_req_ready = stream_left == 0;

  always @(posedge clk) begin
    ws_rsp_valid <= 1'b0;
    if (stream_left != 0) begin
      ws_rsp_valid <= 1'b1;
      ws_rsp.group <= GroupW'(stream_group);
      ws_rsp.word  <= 7'(stream_word);
      ws_rsp.data  <= store[stream_group][stream_word];
      ws_rsp.last  <= stream_left == 1;
      stream_word  <= stream_word + 1;
      stream_left  <= stream_left - 1;
    end else if (ws_req_valid) begin
      if (ws_req.region != ILM_WS_PRECODER) begin
        $fatal(1, "downlink fill asked for region %0d", ws_req.region);
      end
      stream_group <= int'(ws_req.group);
      stream_word  <= 0;
      stream_left  <= PrecoderWords;
    end
  end

  // expected samples, from the numerics specification

  typedef logic [PortsPerBeat-1:0][2*SampleW-1:0] beat_data_t;

  beat_data_t expected           [$];
  int         expected_clips = 0;
  int         seen_clips = 0;
  int         seen_beats = 0;

  function automatic longint round_shift(longint value, int shift);
    if (shift <= 0) begin
      return value <<< -shift;
    end
    if (shift >= 62) begin
      return 0;
    end
    return (value + (longint'(1) <<< (shift - 1))) >>> shift;
  endfunction

  function automatic logic [SampleW-1:0] saturate(longint value, ref int clips);
    if (value > 32767) begin
      clips++;
      return 16'sd32767;
    end else if (value < -32768) begin
      clips++;
      return -16'sd32768;
    end
    return SampleW'(value);
  endfunction

  task automatic expect_vector(int group, int layers, int shift, int scale, beat_data_t symbols,
                               bit blank);
    for (int b = 0; b < Beats; b++) begin
      beat_data_t samples;
      for (int i = 0; i < PortsPerBeat; i++) begin
        longint acc_re = 0;
        longint acc_im = 0;
        for (int l = 0; l < layers; l++) begin
          longint w_re = field_re(group, l * Beats + b, i);
          longint w_im = field_im(group, l * Beats + b, i);
          longint d_re = longint'($signed(symbols[l][SampleW-1:0]));
          longint d_im = longint'($signed(symbols[l][2*SampleW-1:SampleW]));
          acc_re += w_re * d_re - w_im * d_im;
          acc_im += w_re * d_im + w_im * d_re;
        end
        if (blank) begin
          samples[i] = '0;
        end else begin
          samples[i][SampleW-1:0] =
              saturate(round_shift(acc_re * scale, 32 - shift), expected_clips);
          samples[i][2*SampleW-1:SampleW] =
              saturate(round_shift(acc_im * scale, 32 - shift), expected_clips);
        end
      end
      expected.push_back(samples);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && tx_valid) begin
      beat_data_t want;
      if (expected.size() == 0) begin
        $fatal(1, "unexpected tx beat");
      end
      want = expected.pop_front();
      if (tx_beat.data !== want) begin
        for (int i = 0; i < PortsPerBeat; i++) begin
          $display("port %0d: got %h want %h", i, tx_beat.data[i], want[i]);
        end
        $fatal(1, "tx beat %0d differs", seen_beats);
      end
      if (32'(tx_beat.beat) != seen_beats % Beats || tx_beat.last_beat != (seen_beats % Beats == Beats - 1)) begin
        $fatal(1, "tx beat %0d has index %0d", seen_beats, tx_beat.beat);
      end
      seen_beats++;
    end
    if (rst_n) begin
      seen_clips += int'(tx_clip_inc);
    end
    if (rst_n && out_valid) begin
      $fatal(1, "uplink output in a downlink run");
    end
  end

  // stimulus

  int shift_of[Groups];
  int layers_of[Groups];
  int vectors_sent = 0;

  task automatic fill_store(int group);
    logic [WordW-1:0] record;
    int amplitude;
    amplitude = 1 + int'($urandom_range(17, 0));
    for (int w = 0; w < PrecoderWords - 1; w++) begin
      for (int f = 0; f < 2 * PortsPerBeat; f++) begin
        logic signed [CoefW-1:0] value;
        value = CoefW'($signed($urandom) >>> (32 - amplitude));
        store[group][w][18*f+:CoefW] = value;
      end
    end
    record = '0;
    record[0] = 1'b1;
    record[8:1] = 8'(shift_of[group]);
    record[12:9] = 4'(layers_of[group]);
    store[group][PrecoderWords-1] = record;
  endtask

  task automatic send_vector(int group, int next, bit first, bit blank, int scale);
    beat_data_t   symbols;
    ilm_vec_tag_t tag;
    for (int l = 0; l < PortsPerBeat; l++) begin
      symbols[l] = blank ? '0 : $urandom;
    end
    tag = '0;
    tag.dir = ILM_DIR_DL;
    tag.group = GroupW'(group);
    tag.first_of_group = first && !blank;
    tag.erased = blank;
    tag.unallocated = blank;
    tag.next_valid = !blank && next >= 0;
    tag.next_group = GroupW'(next < 0 ? 0 : next);
    tag.sc = ScW'(vectors_sent);
    if (!blank) begin
      expect_vector(group, layers_of[group], shift_of[group], scale, symbols, 1'b0);
    end else begin
      expect_vector(0, 0, 0, scale, symbols, 1'b1);
    end
    @(negedge clk);
    vec_valid = 1'b1;
    vec_beat.tag = tag;
    vec_beat.beat = '0;
    vec_beat.last_beat = 1'b1;
    vec_beat.data = symbols;
    @(negedge clk);
    vec_valid = 1'b0;
    repeat (VectorPeriod - 1) @(negedge clk);
    vectors_sent++;
  endtask

  function automatic bit cached(int group);
    return (cache_state.valid[0] && int'(cache_state.group[0]) == group)
        || (cache_state.valid[1] && int'(cache_state.group[1]) == group);
  endfunction

  task automatic run_slot(int scale);
    dl_scale = 16'(scale);
    @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    prefetch.valid = 1'b1;
    prefetch.group = '0;
    @(negedge clk);
    prefetch.valid = 1'b0;
    for (int g = 0; g < Groups; g++) begin
      while (!cached(g)) @(negedge clk);
      for (int v = 0; v < VectorsPerGroup; v++) begin
        send_vector(g, g + 1 < Groups ? g + 1 : -1, v == 0, 1'b0, scale);
      end
      if (g % 2 == 1) begin
        send_vector(0, -1, 1'b0, 1'b1, scale);
      end
    end
    repeat (60) @(negedge clk);
  endtask

  int cycles = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > Watchdog) begin
      $fatal(1, "watchdog: %0d cycles", cycles);
    end
  end

  initial begin
    void'($urandom(32'd20261220));
    flush = 1'b0;
    dl_mode = 1'b1;
    dl_scale = 16'd32768;
    prefetch = '0;
    vec_valid = 1'b0;
    vec_beat = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // shifts around the usual range, a left shift and one past every product
    for (int g = 0; g < Groups; g++) begin
      layers_of[g] = 1 + int'($urandom_range(Layers - 1, 0));
      shift_of[g]  = -int'($urandom_range(24, 0));
    end
    shift_of[1]  = 36;
    shift_of[2]  = -40;
    layers_of[3] = Layers;
    for (int g = 0; g < Groups; g++) begin
      fill_store(g);
    end

    run_slot(32768);
    run_slot(65535);
    run_slot(12345);
    run_slot(0);

    if (expected.size() != 0) begin
      $fatal(1, "%0d tx beats missing", expected.size());
    end
    if (seen_clips != expected_clips) begin
      $fatal(1, "TX_CLIP increments %0d, expected %0d", seen_clips, expected_clips);
    end
    $display("PASS %0d vectors, %0d tx beats, %0d clipped parts", vectors_sent, seen_beats,
             seen_clips);
    $finish;
  end

endmodule
