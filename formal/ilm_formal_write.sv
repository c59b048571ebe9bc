module ilm_formal_write
  import ilm_pkg::*;
  import ilm_formal_pkg::*;
(
    input  logic                                         clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input  logic                                         rst_n,
    // verilator lint_on SYNCASYNCNET
    // the stimulus is padded to whole 32-bit words for the simulation driver
    // verilator lint_off UNUSEDSIGNAL
    input  logic                 [WriteStimWords*32-1:0] stim_bits,
    // verilator lint_on UNUSEDSIGNAL
    output ilm_formal_activity_t                         activity
);

  localparam ilm_cfg_t Cfg = FormalOrderCfg;
  localparam int unsigned Layers = Cfg.layers;
  localparam int unsigned Ports = Cfg.ports;
  localparam int unsigned SelectEngines = Cfg.order_select_engines;
  localparam int unsigned SortEngines = Cfg.order_sort_engines;
  localparam int unsigned RefDepth = 16;
  localparam int unsigned RefW = $clog2(RefDepth);
  localparam int unsigned PosW = RefW + 1;
  localparam int unsigned FifoDepth = 4;
  localparam int unsigned FifoPtrW = $clog2(FifoDepth);
  localparam int unsigned RecordLastLayer = WsRecordWords - 1;
  localparam int unsigned RowW = $clog2(Layers);
  // Q-row slots of ilm_order, one per job its sections can hold
  localparam int unsigned QSlots = SelectEngines + SortEngines + 5;

  // verilator lint_off UNUSEDSIGNAL
  ilm_formal_write_stim_t stim;
  // verilator lint_on UNUSEDSIGNAL

  assign stim = stim_bits[WriteStimW-1:0];

  // QR results

  logic         qr_valid;
  logic         qr_ready;
  ilm_qr_word_t qr_word;

`ifdef FORMAL
  // any word in any cycle, as ilm_order takes only the kinds its capture state expects
  assign qr_valid = stim.offer;
  assign qr_word  = stim.word;
`else
  // whole jobs as ilm_qr_out sends them: the header, one R row per layer, then the Q rows
  logic                         job_open;
  logic                         word_held;
  ilm_qr_word_t                 held_word;
  logic         [          5:0] next_row;
  logic         [LayerCntW-1:0] job_layers;
  ilm_qr_word_t                 fresh_word;

  always_comb begin
    fresh_word = stim.word;
    fresh_word.last = 1'b0;
    if (!job_open) begin
      fresh_word.kind = ILM_QRW_HEADER;
      fresh_word.row = '0;
      fresh_word.header.job.layers = LayerCntW'(stim.layers) + 1'b1;
      fresh_word.header.job.mode = (stim.mode == 2'd3) ? ILM_MODE_CHASE : stim.mode;
      fresh_word.header.job.list_size = 4'(stim.list_size) + 1'b1;
      for (int position = 0; position < MaxLayers; position++) begin
        fresh_word.header.perm[position] = LayerW'(position);
        if (stim.layers == 2'd3 && position < Layers) begin
          fresh_word.header.perm[position] = LayerW'(position) ^ LayerW'(stim.perm);
        end
      end
    end else if (next_row < 6'(job_layers)) begin
      fresh_word.kind = ILM_QRW_R;
      fresh_word.row  = next_row;
    end else begin
      fresh_word.kind = ILM_QRW_Q;
      fresh_word.row  = next_row - 6'(job_layers);
      fresh_word.last = fresh_word.row == 6'(Ports - 1);
    end
  end

  assign qr_valid = word_held || stim.offer;
  assign qr_word  = word_held ? held_word : fresh_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open   <= 1'b0;
      word_held  <= 1'b0;
      next_row   <= '0;
      job_layers <= '0;
    end else begin
      word_held <= qr_valid && !qr_ready;
      if (qr_valid && qr_ready) begin
        if (qr_word.kind == ILM_QRW_HEADER) begin
          job_open   <= 1'b1;
          next_row   <= '0;
          job_layers <= qr_word.header.job.layers;
        end else begin
          job_open <= !qr_word.last;
          next_row <= next_row + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    held_word <= qr_word;
  end
`endif

  // the unit under proof

  logic                           ws_write_valid;
  logic                           ws_write_ready;
  // the proof reads the sequence number, the first words and the job ends only
  // verilator lint_off UNUSEDSIGNAL
  ilm_ws_write_t                  ws_write;
  logic          [WeightIncW-1:0] sat_inc;
  // verilator lint_on UNUSEDSIGNAL

  assign ws_write_ready = stim.ready != '0;

  ilm_order #(
      .Cfg(Cfg)
  ) u_order (
      .clk           (clk),
      .rst_n         (rst_n),
      .qr_valid      (qr_valid),
      .qr_ready      (qr_ready),
      .qr_word       (qr_word),
      .ws_write_valid(ws_write_valid),
      .ws_write_ready(ws_write_ready),
      .ws_write      (ws_write),
      .sat_inc       (sat_inc)
  );

  // section contracts

  // Where the sections are cut away (write.sby) the contracts are assumed, and sections.sby proves
  // them on the real sections with every input free.
`ifdef ILM_FORMAL_SECTIONS
  localparam bit Assume = 1'b0;
`else
  localparam bit Assume = 1'b1;
`endif

  logic                               inv_held;
  logic [         SeqW-1:0]           inv_seq;
  logic                               inv_released;
  logic                               cor_held;
  logic [         SeqW-1:0]           cor_seq;
  logic [SelectEngines-1:0]           sel_held;
  logic [SelectEngines-1:0][SeqW-1:0] sel_seq;
  logic [  SortEngines-1:0]           srt_held;
  logic [  SortEngines-1:0][SeqW-1:0] srt_seq;
  logic                               stg_held;
  logic [         SeqW-1:0]           stg_seq;
  logic                               flt_held;
  logic [         SeqW-1:0]           flt_seq;

  // verilator lint_off UNUSEDSIGNAL
  logic                               cor_released;
  logic [SelectEngines-1:0]           sel_released;
  logic [  SortEngines-1:0]           srt_released;
  logic                               stg_released;
  logic                               flt_released;
  // verilator lint_on UNUSEDSIGNAL

  // section lemmas: a section holds a job exactly while it is out of its idle state

  logic                               state_ok;
  logic [SelectEngines-1:0]           sel_state_ok;
  logic [  SortEngines-1:0]           srt_state_ok;

  function automatic logic holds(logic held, int unsigned state, int unsigned last_state,
                                 logic [SeqW-1:0] hdr_seq, logic [SeqW-1:0] held_seq);
    return state <= last_state && held == (state != 0) && (!held || hdr_seq == held_seq);
  endfunction

  ilm_formal_section #(
      .Assume (Assume),
      .Release(1'b1)
  ) u_inverse_contract (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_take     (u_order.u_inverse.start && u_order.u_inverse.idle),
      .in_ready    (u_order.u_inverse.idle),
      .in_seq      (u_order.u_inverse.header.job.seq),
      .out_valid   (u_order.u_inverse.out_valid),
      .out_take    (u_order.u_inverse.out_valid && u_order.u_inverse.out_ready),
      .out_seq     (u_order.u_inverse.out_header.job.seq),
      .release_rows(u_order.u_inverse.r_release),
      .held        (inv_held),
      .held_seq    (inv_seq),
      .released    (inv_released)
  );

  ilm_formal_section #(
      .Assume(Assume)
  ) u_correct_contract (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_take     (u_order.u_correct.in_valid && u_order.u_correct.in_ready),
      .in_ready    (u_order.u_correct.in_ready),
      .in_seq      (u_order.u_correct.in_header.job.seq),
      .out_valid   (u_order.u_correct.out_valid),
      .out_take    (u_order.u_correct.out_valid && u_order.u_correct.out_ready),
      .out_seq     (u_order.u_correct.out_header.job.seq),
      .release_rows(1'b0),
      .held        (cor_held),
      .held_seq    (cor_seq),
      .released    (cor_released)
  );

  for (genvar engine = 0; engine < SelectEngines; engine++) begin : g_select_contract
    logic in_take;
    logic out_take;

    assign in_take = u_order.g_select[engine].u_select.in_valid
        && u_order.g_select[engine].u_select.in_ready;
    assign out_take = u_order.g_select[engine].u_select.out_valid
        && u_order.g_select[engine].u_select.out_ready;

    ilm_formal_section #(
        .Assume(Assume)
    ) u_contract (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_take     (in_take),
        .in_ready    (u_order.g_select[engine].u_select.in_ready),
        .in_seq      (u_order.g_select[engine].u_select.in_header.job.seq),
        .out_valid   (u_order.g_select[engine].u_select.out_valid),
        .out_take    (out_take),
        .out_seq     (u_order.g_select[engine].u_select.out_header.job.seq),
        .release_rows(1'b0),
        .held        (sel_held[engine]),
        .held_seq    (sel_seq[engine]),
        .released    (sel_released[engine])
    );

    assign sel_state_ok[engine] = holds(
        sel_held[engine],
        32'(u_order.g_select[engine].u_select.state),
        7,
        u_order.g_select[engine].u_select.hdr.job.seq,
        sel_seq[engine]
    );
  end

  for (genvar engine = 0; engine < SortEngines; engine++) begin : g_sort_contract
    logic in_take;
    logic out_take;

    assign in_take = u_order.g_sort[engine].u_sort.in_valid
        && u_order.g_sort[engine].u_sort.in_ready;
    assign out_take = u_order.g_sort[engine].u_sort.out_valid
        && u_order.g_sort[engine].u_sort.out_ready;

    ilm_formal_section #(
        .Assume(Assume)
    ) u_contract (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_take     (in_take),
        .in_ready    (u_order.g_sort[engine].u_sort.in_ready),
        .in_seq      (u_order.g_sort[engine].u_sort.in_header.job.seq),
        .out_valid   (u_order.g_sort[engine].u_sort.out_valid),
        .out_take    (out_take),
        .out_seq     (u_order.g_sort[engine].u_sort.out_header.job.seq),
        .release_rows(1'b0),
        .held        (srt_held[engine]),
        .held_seq    (srt_seq[engine]),
        .released    (srt_released[engine])
    );

    assign srt_state_ok[engine] = holds(
        srt_held[engine],
        32'(u_order.g_sort[engine].u_sort.state),
        6,
        u_order.g_sort[engine].u_sort.hdr.job.seq,
        srt_seq[engine]
    );
  end

  ilm_formal_section #(
      .Assume(Assume)
  ) u_stage_contract (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_take     (u_order.u_stage.in_valid && u_order.u_stage.in_ready),
      .in_ready    (u_order.u_stage.in_ready),
      .in_seq      (u_order.u_stage.in_header.job.seq),
      .out_valid   (u_order.u_stage.out_valid),
      .out_take    (u_order.u_stage.out_valid && u_order.u_stage.out_ready),
      .out_seq     (u_order.u_stage.out_header.job.seq),
      .release_rows(1'b0),
      .held        (stg_held),
      .held_seq    (stg_seq),
      .released    (stg_released)
  );

  ilm_formal_section #(
      .Assume(Assume)
  ) u_filter_contract (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_take     (u_order.u_filter.in_valid && u_order.u_filter.in_ready),
      .in_ready    (u_order.u_filter.in_ready),
      .in_seq      (u_order.u_filter.in_header.job.seq),
      .out_valid   (u_order.u_filter.out_valid),
      .out_take    (u_order.u_filter.out_valid && u_order.u_filter.out_ready),
      .out_seq     (u_order.u_filter.out_header.job.seq),
      .release_rows(1'b0),
      .held        (flt_held),
      .held_seq    (flt_seq),
      .released    (flt_released)
  );

  // The inverse frees the R rows with a registered pulse on entering its normalization state
  // (3), before the squares, weights and done states (4 to 6).
  localparam int unsigned InverseNorm = 3;

  logic [2:0] inverse_state;
  logic       inverse_ok;

  assign inverse_state = u_order.u_inverse.state;
  assign inverse_ok = (!u_order.u_inverse.r_release || inverse_state == 3'(InverseNorm))
      && (!inv_held || inv_released == (inverse_state > 3'(InverseNorm)
          || (inverse_state == 3'(InverseNorm) && !u_order.u_inverse.r_release)));

  logic inv_state_ok;
  logic cor_state_ok;
  logic stg_state_ok;
  logic flt_state_ok;

  assign inv_state_ok = holds(
      inv_held, 32'(inverse_state), 6, u_order.u_inverse.hdr.job.seq, inv_seq
  );
  assign cor_state_ok = holds(
      cor_held, 32'(u_order.u_correct.state), 7, u_order.u_correct.hdr.job.seq, cor_seq
  );
  assign stg_state_ok = holds(
      stg_held, 32'(u_order.u_stage.state), 7, u_order.u_stage.hdr.job.seq, stg_seq
  );
  assign flt_state_ok = holds(
      flt_held, 32'(u_order.u_filter.state), 3, u_order.u_filter.hdr.job.seq, flt_seq
  );
  assign state_ok = inverse_ok && inv_state_ok && cor_state_ok && sel_state_ok == '1
      && srt_state_ok == '1 && stg_state_ok && flt_state_ok;

`ifndef ILM_FORMAL_SECTIONS
  // reference: the sequence numbers of the headers taken and not yet written, oldest first

  logic [SeqW-1:0] ref_seq     [RefDepth];
  logic [RefW-1:0] ref_head;
  logic [PosW-1:0] ref_count;
  logic            take_header;
  logic            write_end;

  assign take_header = u_order.take_header;
  assign write_end   = ws_write_valid && ws_write_ready && ws_write.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_head  <= '0;
      ref_count <= '0;
    end else begin
      ref_head  <= ref_head + RefW'(write_end);
      ref_count <= ref_count + PosW'(take_header) - PosW'(write_end);
    end
  end

  always_ff @(posedge clk) begin
    if (take_header) begin
      ref_seq[RefW'(ref_head+RefW'(ref_count))] <= qr_word.header.job.seq;
    end
  end

  // positions wrap with the reference, which never holds more than RefDepth - 1 jobs
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [SeqW-1:0] ref_at(logic [PosW-1:0] position);
    return ref_seq[ref_head+position[RefW-1:0]];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // a header waits in capture from its take until the inverse starts on it
  logic cap_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_pending <= 1'b0;
    end else if (take_header) begin
      cap_pending <= 1'b1;
    end else if (u_order.inv_start) begin
      cap_pending <= 1'b0;
    end
  end

  // jobs in the output section: those with words in its fifo, then the one it is issuing

  logic              out_active;
  logic              o1_last;
  logic              o2_last;
  logic [FifoPtrW:0] fifo_count;
  logic [  PosW-1:0] fifo_jobs;
  logic              fifo_ok;
  logic              output_ok;

  assign fifo_count = u_order.u_output.u_fifo.count;
  assign o1_last = u_order.u_output.o1_record
      && u_order.u_output.o1_layer == RowW'(RecordLastLayer);
  assign o2_last = u_order.u_output.o2_record
      && u_order.u_output.o2_layer == RowW'(RecordLastLayer);
  assign out_active = u_order.u_output.state != '0 || u_order.u_output.o1_valid
      || u_order.u_output.o2_valid;

  // verilator lint_off UNUSEDSIGNAL
  ilm_ws_write_t                entry;
  // verilator lint_on UNUSEDSIGNAL
  logic          [FifoPtrW-1:0] fifo_read;

  assign fifo_read = u_order.u_output.u_fifo.read_ptr;

  always_comb begin
    fifo_jobs = '0;
    fifo_ok   = 1'b1;
    for (int slot = 0; slot < FifoDepth; slot++) begin
      entry = u_order.u_output.u_fifo.entries[fifo_read+FifoPtrW'(slot)];
      if (slot < 32'(fifo_count)) begin
        if (entry.seq != ref_at(fifo_jobs)) begin
          fifo_ok = 1'b0;
        end
        fifo_jobs = fifo_jobs + PosW'(entry.last);
        // words after the last job end belong to the job still being issued
        if (slot == 32'(fifo_count) - 1 && !entry.last && !out_active) begin
          fifo_ok = 1'b0;
        end
      end
    end
  end

  // the last word of a job leaves the issue pipeline before the next job is taken
  logic       output_idle;
  logic       pipe_ok;
  logic       last_ok;
  logic       issue_ok;
  logic [1:0] pipe_words;

  assign output_idle = u_order.u_output.state == '0;
  assign pipe_words = 2'(u_order.u_output.o1_valid) + 2'(u_order.u_output.o2_valid);
  assign pipe_ok = 32'(u_order.u_output.state) <= 4
      && 32'(fifo_count) + 32'(pipe_words) <= FifoDepth
      && u_order.u_output.u_fifo.write_ptr == fifo_read + FifoPtrW'(fifo_count);
  assign last_ok = (!(u_order.u_output.o1_valid && o1_last) || output_idle)
      && (!(u_order.u_output.o2_valid && o2_last) || (output_idle && !u_order.u_output.o1_valid))
      && (!(output_idle && u_order.u_output.o1_valid) || o1_last)
      && (!(output_idle && u_order.u_output.o2_valid && !u_order.u_output.o1_valid) || o2_last);
  assign issue_ok = !out_active || u_order.u_output.hdr.job.seq == ref_at(fifo_jobs);
  assign output_ok = pipe_ok && last_ok && issue_ok;

  // positions of each section's job in the reference, from the output backwards

  logic [PosW-1:0] flt_position;
  logic [PosW-1:0] stg_position;
  logic [PosW-1:0] srt_position;
  logic [PosW-1:0] srt_count;
  logic [PosW-1:0] sel_position;
  logic [PosW-1:0] sel_count;
  logic [PosW-1:0] cor_position;
  logic [PosW-1:0] inv_position;
  logic [PosW-1:0] cap_position;
  logic            sort_ok;
  logic            select_ok;
  logic            sections_ok;
  logic            capture_ok;

  assign flt_position = fifo_jobs + PosW'(out_active);
  assign stg_position = flt_position + PosW'(flt_held);
  assign srt_position = stg_position + PosW'(stg_held);
  assign sel_position = srt_position + srt_count;
  assign cor_position = sel_position + sel_count;
  assign inv_position = cor_position + PosW'(cor_held);
  assign cap_position = inv_position + PosW'(inv_held);

  always_comb begin
    srt_count = '0;
    sel_count = '0;
    for (int index = 0; index < SortEngines; index++) begin
      srt_count = srt_count + PosW'(srt_held[index]);
    end
    for (int index = 0; index < SelectEngines; index++) begin
      sel_count = sel_count + PosW'(sel_held[index]);
    end
  end

  // each bank holds its jobs in the engines from the output turn on, oldest first
  always_comb begin
    int unsigned engine;
    sort_ok = 32'(u_order.srt_out_pick) < SortEngines && 32'(u_order.srt_in_pick) < SortEngines
        && 32'(u_order.srt_in_pick) == (32'(u_order.srt_out_pick) + 32'(srt_count)) % SortEngines;
    for (int index = 0; index < SortEngines; index++) begin
      engine = (32'(u_order.srt_out_pick) + index) % SortEngines;
      if (srt_held[engine] != (index < 32'(srt_count))) begin
        sort_ok = 1'b0;
      end
      if (srt_held[engine] && srt_seq[engine] != ref_at(srt_position + PosW'(index))) begin
        sort_ok = 1'b0;
      end
    end
    select_ok = 32'(u_order.sel_out_pick) < SelectEngines
        && 32'(u_order.sel_in_pick) < SelectEngines
        && 32'(u_order.sel_in_pick) == (32'(u_order.sel_out_pick) + 32'(sel_count)) % SelectEngines;
    for (int index = 0; index < SelectEngines; index++) begin
      engine = (32'(u_order.sel_out_pick) + index) % SelectEngines;
      if (sel_held[engine] != (index < 32'(sel_count))) begin
        select_ok = 1'b0;
      end
      if (sel_held[engine] && sel_seq[engine] != ref_at(sel_position + PosW'(index))) begin
        select_ok = 1'b0;
      end
    end
  end

  assign sections_ok = (!flt_held || flt_seq == ref_at(
      flt_position
  )) && (!stg_held || stg_seq == ref_at(
      stg_position
  )) && (!cor_held || cor_seq == ref_at(
      cor_position
  )) && (!inv_held || inv_seq == ref_at(
      inv_position
  ));

  // a header is captured only once the inverse has let go of the R rows of the job before
  logic capture_seq_ok;
  logic capture_state_ok;
  logic rows_ok;
  logic slots_ok;

  assign capture_seq_ok = !cap_pending || u_order.cap_header.job.seq == ref_at(cap_position);
  assign capture_state_ok = (!cap_pending || u_order.first_q != u_order.start_pending)
      && (!u_order.start_pending || cap_pending) && (!u_order.first_q || cap_pending);
  assign rows_ok = (!cap_pending || (u_order.r_busy && (!inv_held || inv_released)))
      && (u_order.r_busy && !cap_pending) == (inv_held && !inv_released);
  assign slots_ok = 32'(u_order.q_write_slot) < QSlots && 32'(u_order.q_read_slot) < QSlots;
  assign capture_ok = capture_seq_ok && capture_state_ok && rows_ok && slots_ok
      && ref_count == cap_position + PosW'(cap_pending);

  // the order rule: each word carries the sequence number of the oldest job not yet written
  logic order_ok;

  assign order_ok = !ws_write_valid || (ref_count != '0 && ws_write.seq == ref_at('0));
`endif

  // simulation activity

`ifdef FORMAL
  assign activity = '0;
`else
  // commits count headers, swaps jobs written, retires detection jobs written, reads jobs written
  // while four later jobs were already in the unit
  logic write_detect;

  assign write_detect = ws_write.word == 7'(ws_feedback_base(Cfg));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      activity <= '0;
    end else begin
      activity.commits <= activity.commits + 16'(u_order.take_header && activity.commits != '1);
      activity.swaps <= activity.swaps + 16'(write_end && activity.swaps != '1);
      activity.retires <= activity.retires
          + 16'(ws_write_valid && ws_write_ready && write_detect && activity.retires != '1);
      activity.reads <= activity.reads + 16'(write_end && ref_count > 4 && activity.reads != '1);
    end
  end
`endif

  // properties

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

`ifdef ILM_FORMAL_SECTIONS
  ilm_formal_write_states :
  assert property (@(posedge clk) !rst_n || state_ok);
`else
  ilm_formal_write_order :
  assert property (@(posedge clk) !rst_n || order_ok);
  ilm_formal_write_fifo :
  assert property (@(posedge clk) !rst_n || fifo_ok);
  ilm_formal_write_output :
  assert property (@(posedge clk) !rst_n || output_ok);
  ilm_formal_write_sections :
  assert property (@(posedge clk) !rst_n || sections_ok);
  ilm_formal_write_sort :
  assert property (@(posedge clk) !rst_n || sort_ok);
  ilm_formal_write_select :
  assert property (@(posedge clk) !rst_n || select_ok);
  ilm_formal_write_capture :
  assert property (@(posedge clk) !rst_n || capture_ok);
`endif
`else
  ilm_formal_write_states :
  assert property (@(posedge clk) disable iff (!rst_n) state_ok);
  ilm_formal_write_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok);
  ilm_formal_write_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_ok);
  ilm_formal_write_output :
  assert property (@(posedge clk) disable iff (!rst_n) output_ok);
  ilm_formal_write_sections :
  assert property (@(posedge clk) disable iff (!rst_n) sections_ok);
  ilm_formal_write_sort :
  assert property (@(posedge clk) disable iff (!rst_n) sort_ok);
  ilm_formal_write_select :
  assert property (@(posedge clk) disable iff (!rst_n) select_ok);
  ilm_formal_write_capture :
  assert property (@(posedge clk) disable iff (!rst_n) capture_ok);
`endif

endmodule
