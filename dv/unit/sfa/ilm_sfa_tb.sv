`include "ilm_typedef.svh"

module ilm_sfa_tb;
  import ilm_pkg::*;

`ifdef ILM_CFG_IMPL
  localparam ilm_cfg_t Cfg = IlmCfgImpl;
`elsif ILM_CFG_WIDE
  localparam ilm_cfg_t Cfg = IlmCfgWide;
`else
  localparam ilm_cfg_t Cfg = IlmCfgRef;
`endif

  `ILM_TYPEDEF_ALL(Cfg)

  localparam int Ports = Cfg.ports;
  localparam int Layers = Cfg.layers;
  localparam int PortsPerBeat = ports_per_beat(Cfg);
  localparam int Beats = beats_per_vector(Cfg);
  localparam int BeatEntries = beat_entries(Cfg);
  localparam int StoreW = ws_word_w(Cfg);
  localparam int WordCoefs = ws_entries(Cfg);
  localparam int FilterWords = ws_filter_words(Cfg);
  localparam int PrecoderWords = ws_precoder_words(Cfg);
  localparam int UplinkWords = FilterWords + 1;
  localparam int MaxWords = (UplinkWords > PrecoderWords) ? UplinkWords : PrecoderWords;
  localparam int Groups = 6;
  localparam int VectorsPerGroup = 5;
  localparam int Watchdog = 400000;
  localparam int Slots = 7;
  localparam int FirstUplinkSlot = 4;
  localparam bit SlotDownlink[Slots] = '{1, 1, 1, 1, 0, 1, 0};
  localparam int SlotScale[Slots] = '{32768, 65535, 12345, 0, 0, 32768, 0};

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // the device

  logic                            flush;
  logic                            dl_mode;
  logic             [DlScaleW-1:0] dl_scale;
  ilm_prefetch_t                   prefetch;
  ilm_cache_state_t                cache_state;
  logic                            ws_req_valid;
  logic                            ws_req_ready;
  ilm_ws_req_t                     ws_req;
  logic                            ws_rsp_valid;
  ilm_ws_rsp_t                     ws_rsp;
  logic                            vec_valid;
  ilm_vec_beat_t                   vec_beat;
  logic                            out_valid;
  ilm_layer_vec_t                  out;
  logic             [    IncW-1:0] sat_inc;
  logic                            tx_valid;
  ilm_vec_beat_t                   tx_beat;
  logic             [    IncW-1:0] tx_clip_inc;

  ilm_sfa #(
      .Cfg      (Cfg),
      .VecBeatT (ilm_vec_beat_t),
      .LayerVecT(ilm_layer_vec_t),
      .WsRspT   (ilm_ws_rsp_t),
      .GroupRecT(ilm_group_rec_t),
      .DlRecT   (ilm_dl_rec_t)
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

  // filter and precoder regions of every group, written by the stimulus

  logic [StoreW-1:0] filter_store  [Groups][  UplinkWords];
  logic [StoreW-1:0] precoder_store[Groups][PrecoderWords];

  // coefficient of layer l and port p, entry l x ports + p of the flattened region
  function automatic longint coef_part(bit uplink, int group, int layer, int port, bit imag);
    logic signed [CoefW-1:0] value;
    int entry;
    entry = layer * Ports + port;
    if (uplink) begin
      value = filter_store[group][entry/WordCoefs][36*(entry%WordCoefs)+18*int'(imag)+:CoefW];
    end else begin
      value = precoder_store[group][entry/WordCoefs][36*(entry%WordCoefs)+18*int'(imag)+:CoefW];
    end
    return longint'(value);
  endfunction

  // weight store read port, one word per cycle after the request

  int stream_left = 0;
  int stream_word = 0;
  int stream_group = 0;
  bit stream_filter = 1'b0;

  assign ws_req_ready = stream_left == 0;

  always @(posedge clk) begin
    ws_rsp_valid <= 1'b0;
    if (stream_left != 0) begin
      ws_rsp_valid <= 1'b1;
      ws_rsp.group <= GroupW'(stream_group);
      ws_rsp.word <= 7'(stream_word);
      ws_rsp.data  <= stream_filter ? filter_store[stream_group][stream_word]
                                    : precoder_store[stream_group][stream_word];
      ws_rsp.last <= stream_left == 1;
      stream_word <= stream_word + 1;
      stream_left <= stream_left - 1;
    end else if (ws_req_valid) begin
      if (ws_req.region != (dl_mode ? ILM_WS_PRECODER : ILM_WS_FILTER)) begin
        $fatal(1, "fill asked for region %0d in %s mode", ws_req.region, dl_mode ? "dl" : "ul");
      end
      stream_group  <= int'(ws_req.group);
      stream_filter <= !dl_mode;
      stream_word   <= 0;
      stream_left   <= dl_mode ? PrecoderWords : UplinkWords;
    end
  end

  // expected samples and layer values, from the numerics specification

  typedef logic [PortsPerBeat-1:0][2*SampleW-1:0] beat_data_t;
  typedef logic [Layers-1:0][2*ZPartW-1:0] layer_data_t;
  typedef logic [BeatEntries-1:0][2*SampleW-1:0] symbols_t;
  typedef logic [Ports-1:0][2*SampleW-1:0] samples_t;

  beat_data_t  expected           [$];
  layer_data_t expected_z         [$];
  int          expected_clips = 0;
  int          expected_sats = 0;
  int          seen_clips = 0;
  int          seen_sats = 0;
  int          seen_beats = 0;
  int          seen_vectors = 0;

  function automatic longint round_shift(longint value, int shift);
    if (shift <= 0) begin
      return value <<< -shift;
    end
    if (shift >= 62) begin
      return 0;
    end
    return (value + (longint'(1) <<< (shift - 1))) >>> shift;
  endfunction

  function automatic longint saturate(longint value, int bits, ref int count);
    longint high;
    high = (longint'(1) <<< (bits - 1)) - 1;
    if (value > high) begin
      count++;
      return high;
    end else if (value < -high - 1) begin
      count++;
      return -high - 1;
    end
    return value;
  endfunction

  function automatic longint part(logic [2*SampleW-1:0] value, bit imag);
    return imag ? longint'($signed(value[2*SampleW-1:SampleW])) :
        longint'($signed(value[SampleW-1:0]));
  endfunction

  task automatic expect_tx(int group, int layers, int shift, int scale, symbols_t symbols,
                           bit blank);
    for (int b = 0; b < Beats; b++) begin
      beat_data_t samples;
      for (int i = 0; i < PortsPerBeat; i++) begin
        longint acc_re = 0;
        longint acc_im = 0;
        for (int l = 0; l < layers; l++) begin
          longint w_re = coef_part(1'b0, group, l, b * PortsPerBeat + i, 1'b0);
          longint w_im = coef_part(1'b0, group, l, b * PortsPerBeat + i, 1'b1);
          acc_re += w_re * part(symbols[l], 1'b0) - w_im * part(symbols[l], 1'b1);
          acc_im += w_re * part(symbols[l], 1'b1) + w_im * part(symbols[l], 1'b0);
        end
        if (blank) begin
          samples[i] = '0;
        end else begin
          samples[i][SampleW-1:0] =
              SampleW'(saturate(round_shift(acc_re * scale, 32 - shift), SampleW, expected_clips));
          samples[i][2*SampleW-1:SampleW] =
              SampleW'(saturate(round_shift(acc_im * scale, 32 - shift), SampleW, expected_clips));
        end
      end
      expected.push_back(samples);
    end
  endtask

  task automatic expect_z(int group, int layers, int shift, samples_t samples, bit erased);
    layer_data_t z;
    z = '0;
    for (int k = 0; k < layers && !erased; k++) begin
      longint acc_re = 0;
      longint acc_im = 0;
      for (int p = 0; p < Ports; p++) begin
        longint f_re = coef_part(1'b1, group, k, p, 1'b0);
        longint f_im = coef_part(1'b1, group, k, p, 1'b1);
        acc_re += f_re * part(samples[p], 1'b0) - f_im * part(samples[p], 1'b1);
        acc_im += f_re * part(samples[p], 1'b1) + f_im * part(samples[p], 1'b0);
      end
      z[k][ZPartW-1:0] =
          ZPartW'(saturate(round_shift(acc_re, -(shift + 3)), ZPartW, expected_sats));
      z[k][2*ZPartW-1:ZPartW] =
          ZPartW'(saturate(round_shift(acc_im, -(shift + 3)), ZPartW, expected_sats));
    end
    expected_z.push_back(z);
  endtask

  always @(posedge clk) begin
    if (rst_n && tx_valid) begin
      beat_data_t want;
      if (expected.size() == 0) begin
        $fatal(1, "unexpected tx beat");
      end
      want = expected.pop_front();
      if (tx_beat.data[PortsPerBeat-1:0] !== want) begin
        for (int i = 0; i < PortsPerBeat; i++) begin
          $display("port %0d: got %h want %h", i, tx_beat.data[i], want[i]);
        end
        $fatal(1, "tx beat %0d differs", seen_beats);
      end
      if (32'(tx_beat.beat) != seen_beats % Beats ||
          tx_beat.last_beat != (seen_beats % Beats == Beats - 1)) begin
        $fatal(1, "tx beat %0d has index %0d", seen_beats, tx_beat.beat);
      end
      seen_beats++;
    end
    if (rst_n && out_valid) begin
      layer_data_t want;
      if (expected_z.size() == 0) begin
        $fatal(1, "unexpected layer vector");
      end
      want = expected_z.pop_front();
      if (out.z !== want) begin
        for (int k = 0; k < Layers; k++) begin
          $display("layer %0d: got %h want %h", k, out.z[k], want[k]);
        end
        $fatal(1, "layer vector %0d differs", seen_vectors);
      end
      seen_vectors++;
    end
    if (rst_n) begin
      seen_clips += int'(tx_clip_inc);
      seen_sats += int'(sat_inc);
    end
  end

  // stimulus

  int dl_shift_of[Groups];
  int ul_shift_of[Groups];
  int layers_of[Groups];
  int vectors_sent = 0;

  function automatic logic [StoreW-1:0] random_word(int amplitude);
    logic [StoreW-1:0] word;
    word = '0;
    for (int f = 0; f < 2 * WordCoefs; f++) begin
      word[18*f+:CoefW] = CoefW'($signed($urandom) >>> (32 - amplitude));
    end
    return word;
  endfunction

  task automatic fill_precoder(int group);
    ilm_dl_rec_t dl_record;
    int          amplitude;
    amplitude = 1 + int'($urandom_range(17, 0));
    for (int w = 0; w < PrecoderWords - 1; w++) begin
      precoder_store[group][w] = random_word(amplitude);
    end
    dl_record = '0;
    dl_record.valid = 1'b1;
    dl_record.precoder_shift = ExpW'(dl_shift_of[group]);
    dl_record.layers = $bits(dl_record.layers)'(layers_of[group]);
    precoder_store[group][PrecoderWords-1] = StoreW'(dl_record);
  endtask

  // the group record carries random fields that the combiner must ignore, and the words above it
  // hold noise
  task automatic fill_filter(int group);
    ilm_group_rec_t group_record;
    int             amplitude;
    amplitude = 1 + int'($urandom_range(17, 0));
    for (int w = 0; w < FilterWords; w++) begin
      filter_store[group][w] = random_word(amplitude);
    end
    for (int b = 0; b < WordW; b += 32) begin
      group_record[b+:32] = $urandom;
    end
    group_record.valid = 1'b1;
    group_record.filter_shift = ExpW'(ul_shift_of[group]);
    group_record.layers = $bits(group_record.layers)'(layers_of[group]);
    filter_store[group][FilterWords] = random_word(18);
    filter_store[group][FilterWords][WordW-1:0] = group_record;
  endtask

  function automatic ilm_vec_tag_t vector_tag(bit dl, int group, int next, bit first, bit blank);
    ilm_vec_tag_t tag;
    tag = '0;
    tag.dir = dl;
    tag.group = GroupW'(group);
    tag.first_of_group = first && !blank;
    tag.erased = blank;
    tag.unallocated = blank && dl;
    tag.next_valid = !(blank && dl) && next >= 0;
    tag.next_group = GroupW'(next < 0 ? 0 : next);
    tag.sc = ScW'(vectors_sent);
    return tag;
  endfunction

  task automatic send_dl_vector(int group, int next, bit first, bit blank, int scale);
    symbols_t symbols;
    for (int l = 0; l < BeatEntries; l++) begin
      symbols[l] = blank ? '0 : $urandom;
    end
    if (!blank) begin
      expect_tx(group, layers_of[group], dl_shift_of[group], scale, symbols, 1'b0);
    end else begin
      expect_tx(0, 0, 0, scale, symbols, 1'b1);
    end
    @(negedge clk);
    vec_valid = 1'b1;
    vec_beat.tag = vector_tag(1'b1, group, next, first, blank);
    vec_beat.beat = '0;
    vec_beat.last_beat = 1'b1;
    vec_beat.data = symbols;
    @(negedge clk);
    vec_valid = 1'b0;
    repeat (VectorPeriod - 1) @(negedge clk);
    vectors_sent++;
  endtask

  // uplink samples span the full 16-bit range, so that the combiner saturates at times
  task automatic send_ul_vector(int group, int next, bit first, bit erased);
    samples_t samples;
    for (int p = 0; p < Ports; p++) begin
      samples[p] = $urandom;
    end
    expect_z(group, layers_of[group], ul_shift_of[group], samples, erased);
    for (int b = 0; b < VectorPeriod; b++) begin
      @(negedge clk);
      vec_valid = b < Beats;
      vec_beat  = '0;
      if (b < Beats) begin
        vec_beat.tag = vector_tag(1'b0, group, next, first, erased);
        vec_beat.beat = 2'(b);
        vec_beat.last_beat = b == Beats - 1;
        for (int i = 0; i < PortsPerBeat; i++) begin
          vec_beat.data[i] = samples[b*PortsPerBeat+i];
        end
      end
    end
    @(negedge clk);
    vec_valid = 1'b0;
    vectors_sent++;
  endtask

  function automatic bit cached(int group);
    return (cache_state.valid[0] && int'(cache_state.group[0]) == group)
        || (cache_state.valid[1] && int'(cache_state.group[1]) == group);
  endfunction

  task automatic run_slot(bit dl, int scale);
    dl_scale = DlScaleW'(scale);
    @(negedge clk);
    dl_mode = dl;
    flush   = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    prefetch.valid = 1'b1;
    prefetch.group = '0;
    @(negedge clk);
    prefetch.valid = 1'b0;
    for (int g = 0; g < Groups; g++) begin
      int next;
      bit blank;
      next = g + 1 < Groups ? g + 1 : -1;
      while (!cached(g)) @(negedge clk);
      // a downlink group of odd number is followed by a vector outside every allocation
      for (int v = 0; v < VectorsPerGroup + int'(dl && g % 2 == 1); v++) begin
        if (dl) begin
          blank = v == VectorsPerGroup;
          send_dl_vector(blank ? 0 : g, blank ? -1 : next, v == 0, blank, scale);
        end else begin
          send_ul_vector(g, next, v == 0, g % 2 == 1 && v == 2);
        end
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
      layers_of[g]   = 1 + int'($urandom_range(Layers - 1, 0));
      dl_shift_of[g] = -int'($urandom_range(24, 0));
    end
    dl_shift_of[1] = 36;
    dl_shift_of[2] = -40;
    layers_of[3]   = Layers;

    for (int g = 0; g < Groups; g++) begin
      fill_precoder(g);
    end

    // four downlink slots, then the uplink filters are filled for the mixed slots after them
    for (int slot = 0; slot < Slots; slot++) begin
      if (slot == FirstUplinkSlot) begin
        for (int g = 0; g < Groups; g++) begin
          ul_shift_of[g] = -8 - int'($urandom_range(16, 0));
        end
        ul_shift_of[1] = -60;
        ul_shift_of[2] = 4;
        ul_shift_of[4] = -3;
        for (int g = 0; g < Groups; g++) begin
          fill_filter(g);
        end
      end
      run_slot(SlotDownlink[slot], SlotScale[slot]);
    end

    if (expected.size() != 0 || expected_z.size() != 0) begin
      $fatal(1, "%0d tx beats and %0d layer vectors missing", expected.size(), expected_z.size());
    end
    if (seen_clips != expected_clips) begin
      $fatal(1, "TX_CLIP increments %0d, expected %0d", seen_clips, expected_clips);
    end
    if (seen_sats != expected_sats) begin
      $fatal(1, "SFA_SAT increments %0d, expected %0d", seen_sats, expected_sats);
    end
    if (seen_sats == 0 || seen_clips == 0) begin
      $fatal(1, "no saturation was exercised");
    end
    $display(
        "PASS %0d vectors, %0d tx beats, %0d clipped parts, %0d layer vectors, %0d saturated parts",
        vectors_sent, seen_beats, seen_clips, seen_vectors, seen_sats);
    $finish;
  end

endmodule
