module ilm_order_filter_out
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter type OrderTokenT,
    parameter type WsWriteT,
    parameter type GroupRecT,
    localparam int unsigned Layers = Cfg.layers,
    localparam int unsigned WeightIncW = weight_inc_w(Cfg),
    localparam int unsigned Entries = ws_entries(Cfg),
    localparam int unsigned Ports = Cfg.ports,
    localparam int unsigned Lanes = Cfg.order_filter_lanes,
    localparam int unsigned Cols = (Lanes < Layers) ? Lanes : Layers,
    localparam int unsigned Rows = Lanes / Cols,
    localparam int unsigned Passes = (Layers + Rows - 1) / Rows,
    localparam int unsigned Group = (Lanes < Entries) ? Lanes : Entries,
    localparam int unsigned PortGroups = Ports / Group,
    localparam int unsigned PhiSlotWords = Passes * PortGroups,
    localparam int unsigned PhiAddrW = $clog2(2 * PhiSlotWords),
    localparam int unsigned Terms = Layers - 1,
    localparam int unsigned EtaSlotWords = Group * (Terms / Group) * (Terms / Group + 1) / 2
        + (Terms / Group + 1) * (Terms % Group),
    localparam int unsigned EtaAddrW = $clog2(2 * EtaSlotWords),
    localparam int unsigned ValueW = 33,
    localparam int unsigned ValueWordW = Group * 2 * ValueW,
    localparam int unsigned TopW = 12
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic                   start,
    input  OrderTokenT             token,
    input  logic                   filter_any,
    input  logic signed [TopW-1:0] filter_top,
    input  logic                   fb_any,
    input  logic signed [TopW-1:0] fb_top,
    input  logic                   slot,
    output logic                   busy,

    output logic [      Rows-1:0]                 phi_re,
    output logic [  PhiAddrW-1:0]                 phi_raddr,
    input  logic [      Rows-1:0][ValueWordW-1:0] phi_rdata,
    output logic                                  eta_re,
    output logic [  EtaAddrW-1:0]                 eta_raddr,
    input  logic [ValueWordW-1:0]                 eta_rdata,

    output logic    ws_write_valid,
    input  logic    ws_write_ready,
    output WsWriteT ws_write,

    output logic [WeightIncW-1:0] sat_inc
);

  localparam int unsigned Blocks = Ports / Entries;
  localparam int unsigned BlockBits = $clog2(Blocks);
  localparam int unsigned RowBits = $clog2(Rows);
  localparam int unsigned BankW = (Rows > 1) ? RowBits : 1;
  localparam int unsigned SubSteps = Entries / Group;
  localparam int unsigned SubW = (SubSteps > 1) ? $clog2(SubSteps) : 1;
  localparam int unsigned IndexW = $clog2(Layers);
  localparam int unsigned FieldW = 2 * CoefW;
  localparam int unsigned FilterWords = ws_filter_words(Cfg);
  localparam int unsigned WsWordW = ws_word_w(Cfg);
  localparam int unsigned FeedbackBase = ws_feedback_base(Cfg);
  localparam int unsigned RecordBase = ws_record_base(Cfg);
  localparam int unsigned RowWords = ws_row_words(Cfg);
  localparam int unsigned RowWordBits = $clog2(RowWords);
  localparam int unsigned HalfW = (RowWords > 1) ? RowWordBits : 1;
  localparam int unsigned GroupRecordWord = RecordBase + ws_group_record_word(Cfg);
  localparam int unsigned GroupBits = $clog2(Group);
  localparam int unsigned AmountW = 8;
  // right shifts past 34 give zero and left shifts past 18 saturate every nonzero part
  localparam int signed MaxRight = 34;
  localparam int signed MaxLeft = 18;
  localparam int unsigned SumW = ValueW + 2;
  localparam int unsigned WideW = ValueW + MaxLeft + 1;
  localparam int unsigned RaiseW = $clog2(MaxRight + MaxLeft + 1);
  localparam int unsigned Latency = 4;
  // words of several sub-steps leave one at a time, so one entry is enough for them
  localparam int unsigned FifoDepth = (SubSteps >= Latency) ? 1
      : (Latency + SubSteps - 1) / SubSteps + 1;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);
  localparam int unsigned SatW = $clog2(2 * Group + 3);

  typedef enum logic [2:0] {
    OUT_IDLE,
    OUT_CANDIDATE,
    OUT_SHIFT,
    OUT_AMOUNT,
    OUT_WORDS
  } out_state_e;

  typedef enum logic [1:0] {
    WORD_FILTER,
    WORD_FEEDBACK,
    WORD_RECORD
  } word_kind_e;

  typedef struct packed {
    logic                          valid;
    word_kind_e                    kind;
    logic [6:0]                    word;
    logic [SubW-1:0]               sub;
    logic                          last_sub;
    logic [BankW-1:0]              bank;
    logic [IndexW-1:0]             stage;
    logic [Group-1:0]              keep;
    logic [Group-1:0]              energy;
    logic [Group-1:0][AmountW-1:0] amount;
  } issue_t;

  function automatic logic signed [AmountW-1:0] clamp_amount(logic signed [TopW-1:0] value);
    if (value > TopW'(MaxRight)) begin
      return AmountW'(MaxRight);
    end else if (value < -TopW'(MaxLeft)) begin
      return -AmountW'(MaxLeft);
    end
    return AmountW'(value);
  endfunction

  function automatic int unsigned eta_base(logic [IndexW-1:0] stage);
    int unsigned base;
    base = 0;
    for (int unsigned index = 1; index < Layers; index++) begin
      if (index < 32'(stage)) begin
        base += (index + Group - 1) / Group;
      end
    end
    return base;
  endfunction

  out_state_e             state;
  logic                   detect;

  // job, held until its last word is queued

  // every token field is registered, and the output uses only its own part of them
  // verilator lint_off UNUSEDSIGNAL
  OrderTokenT             job;
  // verilator lint_on UNUSEDSIGNAL
  logic                   f_found;
  logic signed [TopW-1:0] f_exp_top;
  logic                   fb_found;
  logic signed [TopW-1:0] fb_exp_top;
  logic                   job_slot;

  always_ff @(posedge clk) begin
    if (start) begin
      job <= token;
      f_found <= filter_any;
      f_exp_top <= filter_top;
      fb_found <= fb_any;
      fb_exp_top <= fb_top;
      job_slot <= slot;
    end
  end

  assign detect = job.job.mode == ILM_MODE_DF || job.job.mode == ILM_MODE_CHASE;

  // rows that count, the source row of each natural layer and the stage constants

  logic [Layers-1:0] live;
  logic [Layers-1:0][3:0] stage_code;

  always_comb begin
    for (int row = 0; row < Layers; row++) begin
      live[row] = job.row_live[row] && 32'(row) < 32'(job.job.layers);
      stage_code[row] = job.job.layer_code[job.row_layer[row]];
    end
  end

  logic [Layers-1:0] found;
  logic [IndexW-1:0] source[Layers];
  logic signed [TopW-1:0] fb_base[Layers];
  logic [3:0] term_code[Layers];

  always_ff @(posedge clk) begin
    if (state == OUT_CANDIDATE) begin
      for (int row = 0; row < Layers; row++) begin
        // fb_st shifts by s_B - 16 - e_st, and e_st = 2 b_s + 19 + code_s - code_t
        fb_base[row]   <= TopW'($signed(job.fb_exp[row])) * 2 + TopW'(35) + TopW'(stage_code[row]);
        term_code[row] <= stage_code[row];
      end
      for (int natural = 0; natural < Layers; natural++) begin
        found[natural]  <= 1'b0;
        source[natural] <= '0;
        for (int row = Layers - 1; row >= 0; row--) begin
          if (32'(row) < 32'(job.job.layers) && 32'(job.row_layer[row]) == natural) begin
            found[natural]  <= 1'b1;
            source[natural] <= IndexW'(row);
          end
        end
      end
    end
  end

  // filter and feedback shifts

  logic signed [ExpW-1:0] filter_shift;
  logic signed [ExpW-1:0] feedback_shift;
  logic filter_clamp;
  logic feedback_clamp;

  always_ff @(posedge clk) begin
    if (state == OUT_SHIFT) begin
      logic signed [TopW-1:0] raw;
      raw = f_exp_top - TopW'(7);
      filter_shift <= ExpW'(raw);
      filter_clamp <= 1'b0;
      if (!f_found) begin
        filter_shift <= '0;
      end else if (raw > TopW'(127)) begin
        filter_shift <= ExpW'(127);
        filter_clamp <= 1'b1;
      end else if (raw < -TopW'(128)) begin
        filter_shift <= ExpW'(-128);
        filter_clamp <= 1'b1;
      end
      feedback_shift <= ExpW'(fb_exp_top);
      feedback_clamp <= 1'b0;
      if (!fb_found || !detect) begin
        feedback_shift <= '0;
      end else if (fb_exp_top > TopW'(127)) begin
        feedback_shift <= ExpW'(127);
        feedback_clamp <= 1'b1;
      end else if (fb_exp_top < -TopW'(128)) begin
        feedback_shift <= ExpW'(-128);
        feedback_clamp <= 1'b1;
      end
    end
  end

  logic signed [AmountW-1:0] row_amount[Layers];

  logic signed [TopW-1:0] stage_amount[Layers];

  always_ff @(posedge clk) begin
    if (state == OUT_AMOUNT) begin
      for (int row = 0; row < Layers; row++) begin
        row_amount[row] <= clamp_amount(
            TopW'(filter_shift) - TopW'(9) - TopW'($signed(job.row_exp[row]))
        );
        stage_amount[row] <= TopW'(feedback_shift) - fb_base[row];
      end
    end
  end

  // word sequence: filter words, feedback words in the detection modes, then the two records

  logic [6:0] word;
  logic [SubW-1:0] sub;
  logic last_sub;
  logic word_done;
  logic last_word;
  logic issue;
  logic room;
  logic [FifoCountW-1:0] fifo_count;
  logic [FifoCountW-1:0] in_flight;
  word_kind_e kind;

  assign kind = (32'(word) < FeedbackBase) ? WORD_FILTER
      : (32'(word) < RecordBase) ? WORD_FEEDBACK : WORD_RECORD;
  assign last_sub = kind == WORD_RECORD || 32'(sub) == SubSteps - 1;
  assign room = sub != '0 || 32'(in_flight) + 32'(fifo_count) < FifoDepth;
  assign issue = state == OUT_WORDS && room;
  assign word_done = issue && last_sub;
  assign last_word = 32'(word) == GroupRecordWord;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= OUT_IDLE;
      word  <= '0;
      sub   <= '0;
    end else begin
      case (state)
        OUT_IDLE: begin
          if (start) begin
            state <= OUT_CANDIDATE;
          end
        end
        OUT_CANDIDATE: state <= OUT_SHIFT;
        OUT_SHIFT: state <= OUT_AMOUNT;
        OUT_AMOUNT: begin
          state <= OUT_WORDS;
          word  <= '0;
          sub   <= '0;
        end
        OUT_WORDS: begin
          if (issue) begin
            sub <= last_sub ? '0 : sub + 1'b1;
          end
          if (word_done) begin
            word <= word + 1'b1;
            if (32'(word) == FilterWords - 1 && !detect) begin
              word <= 7'(RecordBase);
            end
            if (last_word) begin
              state <= OUT_IDLE;
            end
          end
        end
        default: state <= OUT_IDLE;
      endcase
    end
  end

  // reads and per-field shifts of the sub-step

  logic [IndexW-1:0] natural_layer;
  logic [IndexW-1:0] row;
  logic [BlockBits:0] block;
  logic [IndexW-1:0] stage;
  logic [HalfW-1:0] half;
  logic [IndexW:0] first_term;
  logic row_keep;
  issue_t issued;

  // a feedback row takes RowWords words of WordEntries terms each
  function automatic logic [HalfW-1:0] row_half(logic [6:0] offset);
    return HalfW'(32'(offset) & (RowWords - 1));
  endfunction

  assign natural_layer = IndexW'(32'(word) >> BlockBits);
  assign block = (BlockBits + 1)'(32'(word) & (Blocks - 1));
  assign row = source[natural_layer];
  assign row_keep = found[natural_layer] && live[row];
  assign stage = IndexW'((32'(word) - FeedbackBase) >> RowWordBits);
  assign half = row_half(7'(32'(word) - FeedbackBase));
  assign first_term = (IndexW + 1)'(32'(half) * WordEntries + 32'(sub) * Group);

  always_comb begin
    issued = '0;
    issued.valid = issue;
    issued.kind = kind;
    issued.word = word;
    issued.sub = sub;
    issued.last_sub = last_sub;
    issued.bank = BankW'(32'(row) & (Rows - 1));
    issued.stage = stage;
    for (int field = 0; field < Group; field++) begin
      int term;
      term = 32'(first_term) + field;
      if (kind == WORD_FILTER) begin
        issued.keep[field]   = row_keep;
        issued.amount[field] = row_amount[row];
      end else if (kind == WORD_FEEDBACK && term < Layers
          && 32'(sub) * Group + field < WordEntries) begin
        issued.keep[field]   = detect && term < 32'(stage) && live[stage] && live[IndexW'(term)];
        issued.energy[field] = detect && term == 32'(stage) && live[stage];
        issued.amount[field] = clamp_amount(stage_amount[stage] + TopW'(term_code[IndexW'(term)]));
      end
    end
  end

  always_comb begin
    phi_re = '0;
    phi_re[issued.bank] = issue && kind == WORD_FILTER;
    phi_raddr = (job_slot ? PhiAddrW'(PhiSlotWords) : '0)
        + PhiAddrW'((32'(row) >> RowBits) * PortGroups + 32'(block) * SubSteps + 32'(sub));
    eta_re = issue && kind == WORD_FEEDBACK && 32'(first_term) < 32'(stage);
    eta_raddr = (job_slot ? EtaAddrW'(EtaSlotWords) : '0) +
        EtaAddrW'(eta_base(stage) + (32'(first_term) >> GroupBits));
  end

  // read data, then the rounding add, or the part as it is for a left shift

  issue_t s1;
  issue_t s_add;
  logic signed [SumW-1:0] sum[Group][2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1 <= '0;
      s_add <= '0;
    end else begin
      s1 <= issued;
      s_add <= s1;
    end
  end

  // the second word of a feedback row starts WordEntries terms into the stage's eta word
  logic [HalfW-1:0] s1_half;

  assign s1_half = row_half(7'(32'(s1.word) - FeedbackBase));

  always_ff @(posedge clk) begin
    for (int field = 0; field < Group; field++) begin
      for (int part = 0; part < 2; part++) begin
        logic signed [ValueW-1:0] value;
        logic signed [SumW-1:0] round;
        logic signed [AmountW-1:0] amount;
        int eta_field;
        eta_field = (32'(s1_half) * WordEntries + field) & (Group - 1);
        if (s1.kind == WORD_FILTER) begin
          value = phi_rdata[s1.bank][(2*field+part)*ValueW+:ValueW];
        end else begin
          value = eta_rdata[(2*eta_field+part)*ValueW+:ValueW];
        end
        amount = $signed(s1.amount[field]);
        round  = (amount > 0) ? SumW'(1) <<< (amount - 1) : '0;
        sum[field][part] <= SumW'(value) + round;
      end
    end
  end

  // second stage: shift and saturate to 18 bits

  // the shift amounts, keeps and bank of the record end in the second stage
  // verilator lint_off UNUSEDSIGNAL
  issue_t s2;
  // verilator lint_on UNUSEDSIGNAL
  logic [Group-1:0][FieldW-1:0] s2_field;
  logic [2*Group-1:0] s2_sat;

  logic [Group-1:0][FieldW-1:0] next_field;
  logic [2*Group-1:0] next_sat;

  always_comb begin
    next_field = '0;
    for (int field = 0; field < Group; field++) begin
      for (int part = 0; part < 2; part++) begin
        logic signed [ WideW-1:0] wide;
        logic signed [   WideW:0] raised;
        logic        [RaiseW-1:0] shift;
        logic                     over;
        // one right shift of the part raised by the largest left shift serves both directions
        raised = (WideW + 1)'(sum[field][part]) <<< MaxLeft;
        shift = RaiseW'(s_add.amount[field] + AmountW'(MaxLeft));
        wide = WideW'(raised >>> shift);
        over = !(&wide[WideW-1:CoefW-1] || ~|wide[WideW-1:CoefW-1]);
        next_sat[2*field+part] = s_add.valid && s_add.keep[field] && over;
        if (!s_add.keep[field]) begin
          next_field[field][part*CoefW+:CoefW] = '0;
        end else if (over) begin
          next_field[field][part*CoefW+:CoefW] = {wide[WideW-1], {(CoefW - 1) {!wide[WideW-1]}}};
        end else begin
          next_field[field][part*CoefW+:CoefW] = CoefW'(wide);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2 <= '0;
      s2_sat <= '0;
    end else begin
      s2 <= s_add;
      s2_sat <= next_sat;
    end
  end

  always_ff @(posedge clk) begin
    s2_field <= next_field;
  end

  // records

  localparam int unsigned RecordW = $bits(ilm_layer_rec_t);

  logic [RowWords*WordEntries-1:0][RecordW-1:0] layer_records;
  logic [HalfW-1:0] record_half;
  logic [WordW-1:0] layer_word;
  GroupRecT group_word;

  assign record_half = row_half(7'(32'(s2.word) - RecordBase));
  assign layer_word  = layer_records[32'(record_half)*WordEntries+:WordEntries];

  always_comb begin
    layer_records = '0;
    for (int natural = 0; natural < Layers; natural++) begin
      ilm_layer_rec_t record;
      record = '0;
      if (32'(natural) < 32'(job.job.layers)) begin
        if (found[natural] && live[source[natural]]) begin
          record.weight_mant  = job.w_mant[source[natural]];
          record.weight_shift = job.w_shift[source[natural]];
        end
        record.ue = job.job.layer_ue[natural];
        record.mod_code = job.job.layer_code[natural];
      end
      layer_records[natural] = record;
    end

    group_word = '0;
    group_word.valid = 1'b1;
    group_word.filter_shift = filter_shift;
    group_word.mode = detect ? job.job.mode : ILM_MODE_LMMSE;
    group_word.layers = job.job.layers;
    group_word.list_size = job.job.list_size;
    group_word.perm = job.perm;
    if (detect) begin
      group_word.list_layer = job.row_layer[0];
      for (int index = 0; index < Layers; index++) begin
        group_word.perm[index] = (32'(index) < 32'(job.job.layers)) ? job.row_layer[index] : '0;
      end
      group_word.feedback_shift = feedback_shift;
    end
  end

  // assembly of the word and the queue toward the weight store

  logic    [  Group-1:0][FieldW-1:0] fresh;
  logic    [Entries-1:0][FieldW-1:0] merged;
  WsWriteT                           push_data;
  logic                              push;
  logic                              push_ready;

  always_comb begin
    for (int field = 0; field < Group; field++) begin
      fresh[field] = s2.energy[field] ? FieldW'({job.v_shift[s2.stage], job.v_mant[s2.stage]})
          : s2_field[field];
    end
  end

  // The fields of a sub-step enter at the top and move down a group every sub-step, so the first
  // sub-step's fields end at the bottom. A record passes through without a full word behind it,
  // and the next word refills every field.
  if (Group < Entries) begin : g_assembly
    logic [Entries-Group-1:0][FieldW-1:0] assembly;

    assign merged = {fresh, assembly};

    always_ff @(posedge clk) begin
      if (s2.valid) begin
        assembly <= merged[Entries-1:Group];
      end
    end
  end else begin : g_whole
    assign merged = fresh;
  end

  assign push = s2.valid && s2.last_sub;

  always_comb begin
    push_data.seq   = job.job.seq;
    push_data.group = job.job.group;
    push_data.word  = s2.word;
    push_data.last  = 32'(s2.word) == GroupRecordWord;
    if (s2.kind != WORD_RECORD) begin
      push_data.data = merged;
    end else if (32'(s2.word) < GroupRecordWord) begin
      push_data.data = WsWordW'(layer_word);
    end else begin
      push_data.data = WsWordW'(group_word);
    end
  end

  ilm_fifo #(
      .T    (WsWriteT),
      .Depth(FifoDepth)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (ws_write_valid),
      .pop_ready (ws_write_ready),
      .pop_data  (ws_write),
      .count     (fifo_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + FifoCountW'(issue && sub == '0) - FifoCountW'(push);
    end
  end

  assign busy = state != OUT_IDLE || s1.valid || s_add.valid || s2.valid;

  // saturations: every part of the sub-step, then the two clamps once per job

  logic [SatW-1:0] sat_count;

  always_comb begin
    sat_count = '0;
    for (int flag = 0; flag < 2 * Group; flag++) begin
      sat_count = sat_count + SatW'(s2_sat[flag]);
    end
    if (state == OUT_AMOUNT) begin
      sat_count = sat_count + SatW'(filter_clamp) + SatW'(feedback_clamp);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_inc <= '0;
    end else begin
      sat_inc <= WeightIncW'(sat_count);
    end
  end

  // assertions

`ifndef SYNTHESIS
  ilm_order_filter_out_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

  ilm_order_filter_out_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> push_ready);

  ilm_order_filter_out_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(in_flight) + 32'(fifo_count) <= FifoDepth);

  logic amount_legal;

  always_comb begin
    amount_legal = 1'b1;
    for (int field = 0; field < Group; field++) begin
      logic signed [AmountW-1:0] amount;
      amount = $signed(s_add.amount[field]);
      if (amount < -AmountW'(MaxLeft) || amount > AmountW'(MaxRight)) begin
        amount_legal = 1'b0;
      end
    end
  end

  ilm_order_filter_out_amount_range :
  assert property (@(posedge clk) disable iff (!rst_n) s_add.valid |-> amount_legal);

  // the stage of a feedback word is its offset shifted by RowWordBits
  if ((RowWords & (RowWords - 1)) != 0) begin : g_row_words
    $error("ilm_order_filter_out: ws_row_words must be a power of two");
  end

  ilm_order_filter_out_sat_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(sat_inc) <= order_step_sat_flags(Lanes));
`endif

endmodule
