module ilm_sfa
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter type VecBeatT,
    parameter type LayerVecT,
    parameter type WsRspT,
    parameter type GroupRecT,
    parameter type DlRecT
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic                            flush,
    input  logic                            dl_mode,
    input  logic             [DlScaleW-1:0] dl_scale,
    input  ilm_prefetch_t                   prefetch,
    output ilm_cache_state_t                cache_state,

    output logic        ws_req_valid,
    input  logic        ws_req_ready,
    output ilm_ws_req_t ws_req,
    input  logic        ws_rsp_valid,
    input  WsRspT       ws_rsp,

    input logic    vec_valid,
    input VecBeatT vec_beat,

    output logic                out_valid,
    output LayerVecT            out,
    output logic     [IncW-1:0] sat_inc,

    output logic               tx_valid,
    output VecBeatT            tx_beat,
    output logic    [IncW-1:0] tx_clip_inc
);

  localparam int unsigned Beats = beats_per_vector(Cfg);
  localparam int unsigned Layers = Cfg.layers;
  localparam int unsigned LayerCntW = layer_cnt_w(Cfg);
  // a lane multiplies one beat of ports, or one layer symbol by the coefficients of a beat
  localparam int unsigned Width = ports_per_beat(Cfg);
  localparam int unsigned Lanes = sfa_macs(Cfg) / Width;
  localparam int unsigned BeatEntries = beat_entries(Cfg);
  localparam int unsigned BeatDataW = BeatEntries * 2 * SampleW;
  localparam int unsigned FilterWords = ws_filter_words(Cfg);
  localparam int unsigned PrecoderWords = ws_precoder_words(Cfg);
  localparam int unsigned GroupRecordWord = ws_group_record_word(Cfg);
  localparam int unsigned StoreW = ws_word_w(Cfg);
  localparam int unsigned WordCoefs = ws_entries(Cfg);
  localparam int unsigned Entries = 2;
  localparam int unsigned WordIndexW = 7;
  localparam int unsigned PhaseW = $clog2(VectorPeriod);
  // A store word serves PhasesPerWord phases of a lane, each from a coefficient RAM of its own,
  // so that a word is written in one cycle.
  localparam int unsigned LaneCoefW = Width * 2 * CoefW;
  localparam int unsigned PhasesPerWord = WordCoefs / Width;
  localparam int unsigned PickW = (PhasesPerWord > 1) ? $clog2(PhasesPerWord) : 1;
  localparam int unsigned SlotW = PhaseW - $clog2(PhasesPerWord);
  localparam int unsigned CoefWords = Entries * (VectorPeriod / PhasesPerWord);
  localparam int unsigned CoefAddrW = $clog2(CoefWords);
  localparam int unsigned TermW = SampleW + CoefW + 1;
  localparam int unsigned SumW = TermW + $clog2(Width);
  localparam int unsigned AccW = SumW + $clog2(VectorPeriod);
  localparam int unsigned RightMax = AccW;
  localparam int unsigned LeftMax = SampleW;
  localparam int unsigned UplinkLeftMax = ZPartW;
  localparam int unsigned WideW = AccW + 1 + UplinkLeftMax;
  localparam int unsigned FilterFracW = 9;
  // downlink products are scaled by DL_SCALE to this width before rounding
  localparam int unsigned DlProductW = TermW + max2(3, $clog2(Layers)) + 17;
  localparam int unsigned DlRightMax = DlProductW;
  localparam int unsigned AmountW = $clog2(DlRightMax + LeftMax + 1);
  localparam int unsigned DlExponent = 32;
  localparam int unsigned LaneDelay = 2 + $clog2(Width);
  localparam int unsigned InfoDepth = 4;

  localparam int unsigned InfoCountW = $clog2(InfoDepth + 1);
  localparam int unsigned Parts = 2 * Layers;
  localparam logic signed [ExpW+1:0] ShiftMin = -(ExpW + 2)'(RightMax);
  localparam logic signed [ExpW+1:0] ShiftMax = (ExpW + 2)'(UplinkLeftMax);

  typedef struct packed {
    ilm_vec_tag_t         tag;
    logic [AmountW-1:0]   right;
    logic [AmountW-1:0]   left;
    logic [LayerCntW-1:0] layers;
  } vector_info_t;

  // coefficients of lane m in phase c: the store word and the lane-wide slice of it
  function automatic int unsigned coef_entry_of(int unsigned m, int unsigned c);
    int unsigned pair;
    pair = c * Lanes + m;
    return (pair % Layers) * Cfg.ports + (pair / Layers) * Width;
  endfunction

  function automatic int unsigned coef_word_of(int unsigned m, int unsigned c);
    return coef_entry_of(m, c) / WordCoefs;
  endfunction

  function automatic int unsigned coef_slice_of(int unsigned m, int unsigned c);
    return (coef_entry_of(m, c) % WordCoefs) / Width;
  endfunction

  // each store word must reach each lane's coefficient RAMs at most once
  function automatic bit words_apart();
    for (int m = 0; m < Lanes; m++) begin
      for (int c = 0; c < VectorPeriod; c++) begin
        for (int d = c + PhasesPerWord; d < VectorPeriod; d += PhasesPerWord) begin
          if (coef_word_of(m, c) == coef_word_of(m, d)) begin
            return 1'b0;
          end
        end
      end
    end
    return 1'b1;
  endfunction

  localparam bit WordsApart = words_apart();
  localparam int unsigned GroupRecW = $bits(GroupRecT);
  localparam int unsigned DlRecW = $bits(DlRecT);

  if (Beats * Width != Cfg.ports || Beats == 0 || Beats > VectorPeriod) begin : g_bad_ports
    $error("ilm_sfa: a vector must be at most four beats of whole lanes");
  end
  if (Layers == 0 || Lanes * VectorPeriod != Beats * Layers) begin : g_bad_layers
    $error("ilm_sfa: the lanes must take every beat and layer in the vector period");
  end
  if (WordCoefs % Width != 0 || (PhasesPerWord != 1 && PhasesPerWord != 2) || !WordsApart)
  begin : g_bad_words
    $error("ilm_sfa: a store word must fill one or two phases of a single lane");
  end
  if (GroupRecW != WordW || DlRecW != WordW || BeatEntries < Width || BeatEntries < Layers)
  begin : g_bad_records
    $error("ilm_sfa: the records must fill a detector word and a beat hold a lane or a vector");
  end

  // coefficient cache

  logic                  vector_start;
  logic                  arrive;
  logic                  arrive_entry;
  logic [   Entries-1:0] busy;
  logic                  write_valid;
  logic                  write_entry;
  logic                  write_record;
  logic [WordIndexW-1:0] write_word;
  logic [    StoreW-1:0] write_data;

  assign vector_start = vec_valid && vec_beat.beat == '0;
  // a downlink vector outside every allocation reads no coefficients
  assign arrive = vector_start && !vec_beat.tag.unallocated;

  ilm_coef_cache #(
      .FilterWords    (FilterWords),
      .PrecoderWords  (PrecoderWords),
      .GroupRecordWord(GroupRecordWord),
      .DataW          (StoreW),
      .WsRspT         (WsRspT)
  ) u_cache (
      .clk              (clk),
      .rst_n            (rst_n),
      .swap             (flush),
      .dl               (dl_mode),
      .prefetch         (prefetch),
      .cache_state      (cache_state),
      .ws_req_valid     (ws_req_valid),
      .ws_req_ready     (ws_req_ready),
      .ws_req           (ws_req),
      .ws_rsp_valid     (ws_rsp_valid),
      .ws_rsp           (ws_rsp),
      .arrive           (arrive),
      .arrive_group     (vec_beat.tag.group),
      .arrive_next_valid(vec_beat.tag.next_valid),
      .arrive_next_group(vec_beat.tag.next_group),
      .arrive_entry     (arrive_entry),
      .busy             (busy),
      .write_valid      (write_valid),
      .write_entry      (write_entry),
      .write_record     (write_record),
      .write_word       (write_word),
      .write_data       (write_data)
  );

  logic signed [     ExpW-1:0] entry_shift [Entries];
  logic        [LayerCntW-1:0] entry_layers[Entries];
  // only the shift and layer count of either record are used here
  /* verilator lint_off UNUSEDSIGNAL */
  GroupRecT                    write_group;
  DlRecT                       write_dl;
  /* verilator lint_on UNUSEDSIGNAL */

  // either record sits in the low detector word of a store word
  assign write_group = GroupRecT'(write_data[WordW-1:0]);
  assign write_dl = DlRecT'(write_data[WordW-1:0]);

  always_ff @(posedge clk) begin
    if (write_valid && write_record && dl_mode) begin
      entry_shift[write_entry]  <= write_dl.precoder_shift;
      entry_layers[write_entry] <= write_dl.layers;
    end else if (write_valid && write_record && write_word == WordIndexW'(GroupRecordWord)) begin
      entry_shift[write_entry]  <= write_group.filter_shift;
      entry_layers[write_entry] <= write_group.layers;
    end
  end

  // input beats

  logic                                                           in_valid;
  ilm_vec_tag_t                                                   in_tag;
  logic         [            1:0]                                 in_index;
  logic         [BeatEntries-1:0][  2*SampleW-1:0]                in_data;
  logic                                                           in_entry;
  logic         [      Beats-1:0][BeatEntries-1:0][2*SampleW-1:0] buffer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_entry <= 1'b0;
    end else begin
      in_valid <= vec_valid;
      if (vector_start) begin
        in_entry <= arrive_entry;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (vec_valid) begin
      in_tag   <= vec_beat.tag;
      in_index <= vec_beat.beat;
      in_data  <= vec_beat.data;
    end
  end

  // layer symbols above the group's layer count are cleared on the way in
  logic [BeatEntries-1:0][2*SampleW-1:0] in_symbols;

  always_comb begin
    for (int l = 0; l < BeatEntries; l++) begin
      in_symbols[l] = (LayerCntW'(l) < entry_layers[in_entry]) ? in_data[l] : '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < Beats; b++) begin
      if (in_valid && in_index == 2'(b)) begin
        buffer[b] <= (in_tag.dir == ILM_DIR_DL && !in_tag.unallocated) ? in_symbols : in_data;
      end
    end
  end

  // coefficient reads, one phase per cycle

  logic              read_start;
  logic              read_active;
  logic [PhaseW-1:0] read_phase;
  logic              read_entry;
  logic              read_dl;
  logic              read_skip;
  logic              issue_valid;
  logic [PhaseW-1:0] issue_phase;
  logic              issue_entry;
  logic              issue_dl;
  logic              issue_read;

  assign read_start  = in_valid && in_index == '0;
  assign issue_valid = read_start || read_active;
  assign issue_phase = read_start ? '0 : read_phase;
  assign issue_entry = read_start ? in_entry : read_entry;
  assign issue_dl    = read_start ? in_tag.dir == ILM_DIR_DL : read_dl;
  assign issue_read  = issue_valid && !(read_start ? in_tag.unallocated : read_skip);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active <= 1'b0;
      read_phase  <= '0;
      read_entry  <= 1'b0;
      read_dl     <= 1'b0;
      read_skip   <= 1'b0;
    end else begin
      if (read_start) begin
        read_active <= 1'b1;
        read_phase  <= PhaseW'(1);
        read_entry  <= in_entry;
        read_dl     <= in_tag.dir == ILM_DIR_DL;
        read_skip   <= in_tag.unallocated;
      end else if (read_active) begin
        read_phase <= read_phase + 1'b1;
        if (read_phase == PhaseW'(VectorPeriod - 1)) begin
          read_active <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    busy = '0;
    busy[issue_entry] = issue_read;
  end

  logic [LaneDelay:0]             pipe_valid;
  logic [LaneDelay:0][PhaseW-1:0] pipe_phase;
  logic [LaneDelay:0]             pipe_dl;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid <= '0;
      pipe_phase <= '0;
      pipe_dl    <= '0;
    end else begin
      pipe_valid <= {pipe_valid[LaneDelay-1:0], issue_valid};
      pipe_phase <= {pipe_phase[LaneDelay-1:0], issue_phase};
      pipe_dl    <= {pipe_dl[LaneDelay-1:0], issue_dl};
    end
  end

  // multiply lanes

  logic signed [ SumW-1:0] lane_re    [Lanes];
  logic signed [ SumW-1:0] lane_im    [Lanes];
  logic signed [TermW-1:0] term_re    [Lanes] [Width];
  logic signed [TermW-1:0] term_im    [Lanes] [Width];
  logic        [PickW-1:0] issue_pick;
  logic        [SlotW-1:0] issue_slot;
  logic        [PickW-1:0] pipe_pick;

  if (PhasesPerWord > 1) begin : g_pick
    assign issue_pick = issue_phase[PickW-1:0];
    assign issue_slot = issue_phase[PhaseW-1:PickW];
    assign pipe_pick  = pipe_phase[0][PickW-1:0];
  end else begin : g_no_pick
    assign issue_pick = '0;
    assign issue_slot = issue_phase;
    assign pipe_pick  = '0;
  end

  // uplink lanes take one beat of ports, downlink lanes one layer symbol on every multiplier
  for (genvar m = 0; m < Lanes; m++) begin : g_lane
    logic [ VectorPeriod-1:0]                               word_match;
    logic [ VectorPeriod-1:0][    Width-1:0][2*SampleW-1:0] phase_data;
    logic [ VectorPeriod-1:0][    Width-1:0][2*SampleW-1:0] phase_symbol;
    logic [PhasesPerWord-1:0][LaneCoefW-1:0]                pick_word;
    logic [    LaneCoefW-1:0]                               coef_word;

    for (genvar c = 0; c < VectorPeriod; c++) begin : g_phase
      localparam int unsigned Pair = c * Lanes + m;
      assign word_match[c]   = write_word == WordIndexW'(coef_word_of(m, c));
      assign phase_data[c]   = buffer[Pair/Layers][Width-1:0];
      assign phase_symbol[c] = {Width{buffer[0][Pair%Layers]}};
    end

    for (genvar k = 0; k < PhasesPerWord; k++) begin : g_pick_ram
      logic                 coef_we;
      logic [CoefAddrW-1:0] coef_waddr;
      logic [LaneCoefW-1:0] coef_wdata;

      always_comb begin
        coef_we = 1'b0;
        coef_waddr = {write_entry, SlotW'(0)};
        coef_wdata = write_data[coef_slice_of(m, k)*LaneCoefW+:LaneCoefW];
        for (int c = k; c < VectorPeriod; c += PhasesPerWord) begin
          if (word_match[c]) begin
            coef_we = write_valid && !write_record;
            coef_waddr = {write_entry, SlotW'(c / PhasesPerWord)};
            coef_wdata = write_data[coef_slice_of(m, c)*LaneCoefW+:LaneCoefW];
          end
        end
      end

      ilm_ram_1r1w #(
          .Words(CoefWords),
          .Width(LaneCoefW)
      ) u_coef (
          .clk  (clk),
          .we   (coef_we),
          .waddr(coef_waddr),
          .wdata(coef_wdata),
          .re   (issue_read && issue_pick == PickW'(k)),
          .raddr({issue_entry, issue_slot}),
          .rdata(pick_word[k])
      );
    end

    assign coef_word = pick_word[pipe_pick];

    ilm_sfa_lane #(
        .Width(Width)
    ) u_lane (
        .clk    (clk),
        .data   (pipe_dl[0] ? phase_symbol[pipe_phase[0]] : phase_data[pipe_phase[0]]),
        .coef   (coef_word),
        .sum_re (lane_re[m]),
        .sum_im (lane_im[m]),
        .term_re(term_re[m]),
        .term_im(term_im[m])
    );
  end

  // accumulation over the beats

  logic              acc_valid;
  logic [PhaseW-1:0] acc_phase;
  logic              acc_done;

  assign acc_valid = pipe_valid[LaneDelay] && !pipe_dl[LaneDelay];
  assign acc_phase = pipe_phase[LaneDelay];

  logic signed [AccW-1:0] acc_re[Layers];
  logic signed [AccW-1:0] acc_im[Layers];

  for (genvar k = 0; k < Layers; k++) begin : g_acc
    logic [VectorPeriod-1:0] add;
    logic [VectorPeriod-1:0] clear;
    logic signed [SumW-1:0] addend_re[VectorPeriod];
    logic signed [SumW-1:0] addend_im[VectorPeriod];

    for (genvar c = 0; c < VectorPeriod; c++) begin : g_phase
      localparam int unsigned Lane = (k + Layers - (c * Lanes) % Layers) % Layers;
      if (Lane < Lanes) begin : g_add
        assign add[c] = 1'b1;
        assign clear[c] = c * Lanes + Lane < Layers;
        assign addend_re[c] = lane_re[Lane];
        assign addend_im[c] = lane_im[Lane];
      end else begin : g_idle
        assign add[c] = 1'b0;
        assign clear[c] = 1'b0;
        assign addend_re[c] = '0;
        assign addend_im[c] = '0;
      end
    end

    always_ff @(posedge clk) begin
      if (acc_valid && add[acc_phase]) begin
        acc_re[k] <= (clear[acc_phase] ? '0 : acc_re[k]) + AccW'(addend_re[acc_phase]);
        acc_im[k] <= (clear[acc_phase] ? '0 : acc_im[k]) + AccW'(addend_im[acc_phase]);
      end
    end
  end

  // vector information, from the first beat to the output

  logic                          info_push;
  logic                          info_push_ready;
  vector_info_t                  info_in;
  logic                          info_valid;
  vector_info_t                  info;
  logic                          info_pop;
  logic         [InfoCountW-1:0] info_count;

  // the shift is split into right and left amounts here to keep it off the rounding path
  always_comb begin
    logic signed [ExpW-1:0] shift;
    logic signed [ExpW+1:0] dl_right;
    logic signed [ExpW+1:0] uplink_shift;
    shift = entry_shift[in_entry];
    dl_right = (ExpW + 2)'(DlExponent) - (ExpW + 2)'(shift);
    uplink_shift = (ExpW + 2)'(shift) + (ExpW + 2)'(ZFracW - FilterFracW);
    info_in = '0;
    info_in.tag = in_tag;
    info_in.layers = entry_layers[in_entry];
    if (in_tag.dir == ILM_DIR_DL) begin
      if (dl_right >= 0) begin
        info_in.right = (dl_right > (ExpW + 2)'(DlRightMax)) ? AmountW'(DlRightMax) : AmountW'(dl_right);
      end else begin
        info_in.left = (-dl_right > (ExpW + 2)'(LeftMax)) ? AmountW'(LeftMax) : AmountW'(-dl_right);
      end
    end else if (uplink_shift <= 0) begin
      info_in.right = (uplink_shift < ShiftMin) ? AmountW'(RightMax) : AmountW'(-uplink_shift);
    end else begin
      info_in.left = (uplink_shift > ShiftMax) ? AmountW'(UplinkLeftMax) : AmountW'(uplink_shift);
    end
  end

  assign info_push = read_start;

  ilm_fifo #(
      .T    (vector_info_t),
      .Depth(InfoDepth)
  ) u_info (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(info_push),
      .push_ready(info_push_ready),
      .push_data (info_in),
      .pop_valid (info_valid),
      .pop_ready (info_pop),
      .pop_data  (info),
      .count     (info_count)
  );

  // rounding

  logic                      round_valid;
  logic        [AmountW-1:0] round_amount;
  logic signed [     AccW:0] round_re     [Layers];
  logic signed [     AccW:0] round_im     [Layers];
  logic        [     AccW:0] half;

  assign half = ((AccW + 1)'(1) << info.right) >> 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_done <= 1'b0;
      round_valid <= 1'b0;
    end else begin
      acc_done <= acc_valid && acc_phase == PhaseW'(VectorPeriod - 1);
      round_valid <= acc_done;
    end
  end

  always_ff @(posedge clk) begin
    if (acc_done) begin
      round_amount <= AmountW'(UplinkLeftMax) + info.right - info.left;
      for (int k = 0; k < Layers; k++) begin
        round_re[k] <= (AccW + 1)'(acc_re[k]) + $signed(half);
        round_im[k] <= (AccW + 1)'(acc_im[k]) + $signed(half);
      end
    end
  end

  // shift, saturate and mask

  logic signed [ZPartW-1:0] shifted_z   [Parts];
  logic        [ Parts-1:0] shifted_sat;

  function automatic logic signed [ZPartW:0] shift_part(logic signed [AccW:0] value,
                                                        logic [AmountW-1:0] amount);
    logic signed [WideW-1:0] wide;
    logic sat_high;
    logic sat_low;
    wide = $signed({value, {UplinkLeftMax{1'b0}}}) >>> amount;
    sat_high = !wide[WideW-1] && wide[WideW-2:ZPartW-1] != '0;
    sat_low = wide[WideW-1] && wide[WideW-2:ZPartW-1] != '1;
    if (sat_high) begin
      return {1'b1, 1'b0, {(ZPartW - 1) {1'b1}}};
    end else if (sat_low) begin
      return {1'b1, 1'b1, {(ZPartW - 1) {1'b0}}};
    end
    return {1'b0, wide[ZPartW-1:0]};
  endfunction

  always_comb begin
    shifted_z   = '{default: '0};
    shifted_sat = '0;
    for (int k = 0; k < Layers; k++) begin
      if (LayerCntW'(k) < info.layers && !info.tag.erased) begin
        {shifted_sat[2*k], shifted_z[2*k]} = shift_part(round_re[k], round_amount);
        {shifted_sat[2*k+1], shifted_z[2*k+1]} = shift_part(round_im[k], round_amount);
      end
    end
  end

  logic dl_info_pop;

  assign info_pop = round_valid || dl_info_pop;

  logic [Parts-1:0] sat_flags;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      sat_flags <= '0;
      sat_inc   <= '0;
    end else begin
      out_valid <= round_valid;
      sat_flags <= round_valid ? shifted_sat : '0;
      sat_inc   <= IncW'($countones(sat_flags));
    end
  end

  always_ff @(posedge clk) begin
    if (round_valid) begin
      out.tag <= info.tag;
      for (int k = 0; k < Layers; k++) begin
        out.z[k] <= {shifted_z[2*k+1], shifted_z[2*k]};
      end
    end
  end

  // downlink

  ilm_vec_tag_t                            tx_tag;
  logic         [        1:0]              tx_index;
  logic         [2*Width-1:0][SampleW-1:0] tx_data;

  ilm_sfa_dl #(
      .Cfg    (Cfg),
      .AmountW(AmountW)
  ) u_dl (
      .clk       (clk),
      .rst_n     (rst_n),
      .dl_scale  (dl_scale),
      .term_valid(pipe_valid[2] && pipe_dl[2]),
      .term_phase(pipe_phase[2]),
      .term_re   (term_re),
      .term_im   (term_im),
      .info_valid(info_valid),
      .info_tag  (info.tag),
      .info_right(info.right),
      .info_left (info.left),
      .info_pop  (dl_info_pop),
      .tx_valid  (tx_valid),
      .tx_tag    (tx_tag),
      .tx_index  (tx_index),
      .tx_data   (tx_data),
      .clip_inc  (tx_clip_inc)
  );

  always_comb begin
    tx_beat = '0;
    tx_beat.tag = tx_tag;
    tx_beat.beat = tx_index;
    tx_beat.last_beat = tx_index == 2'(Beats - 1);
    tx_beat.data = BeatDataW'(tx_data);
  end

`ifndef SYNTHESIS
  logic [PhaseW-1:0] start_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_gap <= PhaseW'(VectorPeriod - 1);
    end else if (vector_start) begin
      start_gap <= '0;
    end else if (start_gap != PhaseW'(VectorPeriod - 1)) begin
      start_gap <= start_gap + 1'b1;
    end
  end

  ilm_sfa_vector_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      vector_start |-> start_gap == PhaseW'(VectorPeriod - 1));
  ilm_sfa_beat_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      vec_valid |-> vec_beat.tag.dir == ILM_DIR_DL ? vec_beat.beat == '0 && vec_beat.last_beat
      : 32'(vec_beat.beat) < Beats && vec_beat.last_beat == (32'(vec_beat.beat) == Beats - 1));
  ilm_sfa_beat_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      vec_valid && vec_beat.beat != '0 |-> in_valid && vec_beat.beat == in_index + 1'b1);
  ilm_sfa_beat_whole :
  assert property (@(posedge clk) disable iff (!rst_n) vec_valid && !vec_beat.last_beat |=> vec_valid);
  ilm_sfa_group_cached :
  assert property (@(posedge clk) disable iff (!rst_n)
      arrive |-> (cache_state.valid[0] && cache_state.group[0] == vec_beat.tag.group) ||
      (cache_state.valid[1] && cache_state.group[1] == vec_beat.tag.group));
  // directions never share the array, and only downlink vectors skip the coefficients
  ilm_sfa_direction :
  assert property (@(posedge clk) disable iff (!rst_n) vec_valid |-> vec_beat.tag.dir == dl_mode);
  ilm_sfa_unallocated :
  assert property (@(posedge clk) disable iff (!rst_n)
      vec_valid && vec_beat.tag.unallocated |-> vec_beat.tag.dir == ILM_DIR_DL && vec_beat.tag.erased);
  ilm_sfa_tx_clip_bound :
  assert property (@(posedge clk) disable iff (!rst_n) tx_clip_inc <= IncW'(2 * Width));
  ilm_sfa_info_room :
  assert property (@(posedge clk) disable iff (!rst_n) info_push |-> info_push_ready);
  ilm_sfa_info_present :
  assert property (@(posedge clk) disable iff (!rst_n) info_pop |-> info_valid);
  ilm_sfa_info_depth :
  assert property (@(posedge clk) disable iff (!rst_n) info_count < InfoCountW'(InfoDepth));
  ilm_sfa_issue_whole :
  assert property (@(posedge clk) disable iff (!rst_n) read_start |-> !read_active);
  ilm_sfa_sat_bound :
  assert property (@(posedge clk) disable iff (!rst_n) sat_inc <= IncW'(2 * Layers));
`endif

endmodule
