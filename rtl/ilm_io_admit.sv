module ilm_io_admit
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter type VecBeatT,
    parameter int unsigned CreditW = 12,
    parameter type entry_t = logic,
    parameter int unsigned DataDepth = 4,
    parameter int unsigned TagDepth = 4,
    parameter int unsigned VectorBeats = beats_per_vector(Cfg),
    parameter int unsigned InW = axis_w(Cfg),
    // bits of each beat that the datapath reads, from bit 0
    parameter int unsigned DataW = InW,
    localparam int unsigned VectorLlrW = llr_total_w(Cfg),
    localparam int unsigned DataCountW = $clog2(DataDepth + 1),
    localparam int unsigned TagCountW = $clog2(TagDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic                  data_push,
    // a downlink beat carries a symbol for every layer slot, of which only Cfg.layers are kept
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [       InW-1:0] data_in,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  data_pop,
    output logic                  data_valid,
    output logic [DataCountW-1:0] data_count,

    input  logic                   tag_push,
    input  entry_t                 tag_in,
    output logic                   tag_pop,
    output logic                   tag_valid,
    output logic   [TagCountW-1:0] tag_count,

    input ilm_cache_state_t sfa_cache,
    input ilm_cache_state_t llr_cache,

    input  logic [   CreditW-1:0] credit_free,
    input  logic                  slot_reserved,
    output logic                  admit_valid,
    output logic [           3:0] admit_alloc,
    output logic [VectorLlrW-1:0] admit_llrs,

    output logic    vec_valid,
    output VecBeatT vec_beat
);

  localparam int unsigned Beats = VectorBeats;
  localparam int unsigned BeatDataW = beat_entries(Cfg) * 2 * SampleW;

  function automatic logic cached(ilm_cache_state_t cache, logic [GroupW-1:0] group);
    return (cache.valid[0] && cache.group[0] == group) || (cache.valid[1] && cache.group[1] == group);
  endfunction

  localparam int unsigned DataAddrW = $clog2(DataDepth);
  localparam int unsigned HeadDepth = 2;
  localparam int unsigned HeadCountW = $clog2(HeadDepth + 1);

  logic                    data_push_ready;
  logic   [     DataW-1:0] data_head;
  logic                    tag_push_ready;
  entry_t                  tag_head;

  // data fifo, a ram with a two-beat head

  logic   [ DataAddrW-1:0] data_write;
  logic   [ DataAddrW-1:0] data_read;
  logic   [DataCountW-1:0] ram_count;
  logic                    ram_read;
  logic                    ram_read_q;
  logic   [     DataW-1:0] ram_data;
  logic   [HeadCountW-1:0] head_count;
  logic                    head_push_ready;

  assign data_push_ready = data_count != DataCountW'(DataDepth);
  assign ram_read = ram_count != '0
      && HeadCountW'(head_count) + HeadCountW'(ram_read_q) <= HeadCountW'(1) + HeadCountW'(data_pop);

  ilm_ram_1r1w #(
      .Words(DataDepth),
      .Width(DataW)
  ) u_data_ram (
      .clk  (clk),
      .we   (data_push),
      .waddr(data_write),
      .wdata(data_in[DataW-1:0]),
      .re   (ram_read),
      .raddr(data_read),
      .rdata(ram_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_write <= '0;
      data_read  <= '0;
      ram_count  <= '0;
      ram_read_q <= 1'b0;
      data_count <= '0;
    end else begin
      if (data_push) begin
        data_write <= data_write == DataAddrW'(DataDepth - 1) ? '0 : data_write + 1'b1;
      end
      if (ram_read) begin
        data_read <= data_read == DataAddrW'(DataDepth - 1) ? '0 : data_read + 1'b1;
      end
      ram_count  <= ram_count + DataCountW'(data_push) - DataCountW'(ram_read);
      ram_read_q <= ram_read;
      data_count <= data_count + DataCountW'(data_push) - DataCountW'(data_pop);
    end
  end

  ilm_fifo #(
      .T    (logic [DataW-1:0]),
      .Depth(HeadDepth)
  ) u_data_head (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ram_read_q),
      .push_ready(head_push_ready),
      .push_data (ram_data),
      .pop_valid (data_valid),
      .pop_ready (data_pop),
      .pop_data  (data_head),
      .count     (head_count)
  );

  ilm_fifo #(
      .T    (entry_t),
      .Depth(TagDepth)
  ) u_tag (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(tag_push),
      .push_ready(tag_push_ready),
      .push_data (tag_in),
      .pop_valid (tag_valid),
      .pop_ready (tag_pop),
      .pop_data  (tag_head),
      .count     (tag_count)
  );

  // admission, one vector every VectorPeriod cycles

  logic         [1:0] gap;
  logic         [1:0] emit_left;
  logic         [1:0] emit_index;
  ilm_vec_tag_t       emit_tag;
  logic         [1:0] emit_drop;
  logic               admit;
  logic               emit;
  logic         [1:0] beat_now;
  ilm_vec_tag_t       tag_now;
  logic         [1:0] drop_now;

  logic         [2:0] head_beats;
  logic               data_primed;

  // a vector starts only when the head holds two beats, or one with the next in flight, because a
  // beat read from the ram reaches the head a cycle later and the vector's beats leave one per cycle
  assign head_beats = tag_head.tag.erased ? 3'(tag_head.drop) : 3'(Beats);
  assign data_primed = head_beats == '0 || (head_count != '0
      && (head_beats == 3'd1 || HeadCountW'(head_count) + HeadCountW'(ram_read_q) >= HeadCountW'(2)));

  assign admit = tag_valid && gap == '0 && slot_reserved && data_primed
      && credit_free >= CreditW'(tag_head.llrs)
      && (!tag_head.tag.first_of_group
          || (cached(
      sfa_cache, tag_head.tag.group
  ) && cached(
      llr_cache, tag_head.tag.group
  )));
  assign emit = admit || emit_left != '0;
  assign beat_now = admit ? 2'd0 : emit_index;
  assign tag_now = admit ? tag_head.tag : emit_tag;
  assign drop_now = admit ? tag_head.drop : emit_drop;
  assign tag_pop = admit;
  assign data_pop = emit && (!tag_now.erased || beat_now < drop_now);

  assign admit_valid = admit;
  assign admit_alloc = tag_head.tag.alloc;
  assign admit_llrs = tag_head.llrs;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap <= '0;
      emit_left <= '0;
      emit_index <= '0;
      vec_valid <= 1'b0;
    end else begin
      vec_valid <= emit;
      if (admit) begin
        gap <= 2'(VectorPeriod - 1);
        emit_left <= 2'(Beats - 1);
        emit_index <= 2'd1;
      end else begin
        if (gap != '0) begin
          gap <= gap - 1'b1;
        end
        if (emit_left != '0) begin
          emit_left  <= emit_left - 1'b1;
          emit_index <= emit_index + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (admit) begin
      emit_tag  <= tag_head.tag;
      emit_drop <= tag_head.drop;
    end
    if (emit) begin
      vec_beat.tag <= tag_now;
      vec_beat.beat <= beat_now;
      vec_beat.last_beat <= beat_now == 2'(Beats - 1);
      vec_beat.data <= tag_now.erased ? '0 : BeatDataW'(data_head);
    end
  end

`ifndef SYNTHESIS
  localparam int unsigned GroupCycles = ScPerPrb * VectorPeriod;
  localparam int unsigned WatchW = $clog2(GroupCycles + 1);

  logic [       2:0] since_admit;

  // The first vector of the next group can be admitted GroupCycles after that of the group before
  // at the earliest, so both readers must hold its terms by then. The watch runs from each
  // admitted first vector that names a different next group.
  logic              watch_arm;
  logic              watch_armed;
  logic [WatchW-1:0] watch_left;
  logic [GroupW-1:0] watch_group;
  logic              watch_due;

  assign watch_arm = admit && tag_head.tag.first_of_group && tag_head.tag.next_valid
      && tag_head.tag.next_group != tag_head.tag.group;
  assign watch_due = watch_armed && watch_left == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_armed <= 1'b0;
      watch_left  <= '0;
      watch_group <= '0;
    end else if (watch_arm) begin
      watch_armed <= 1'b1;
      watch_left  <= WatchW'(GroupCycles - 1);
      watch_group <= tag_head.tag.next_group;
    end else if (watch_due) begin
      watch_armed <= 1'b0;
    end else if (watch_armed) begin
      watch_left <= watch_left - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_admit <= 3'(VectorPeriod);
    end else if (admit) begin
      since_admit <= 3'd1;
    end else if (since_admit != 3'(VectorPeriod)) begin
      since_admit <= since_admit + 1'b1;
    end
  end

  ilm_io_admit_vector_period :
  assert property (@(posedge clk) disable iff (!rst_n) admit |-> since_admit == 3'(VectorPeriod));
  ilm_io_admit_beats_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
      vec_valid && !vec_beat.last_beat |=> vec_valid && vec_beat.beat == $past(
      vec_beat.beat
  ) + 1'b1);
  ilm_io_admit_cached :
  assert property (@(posedge clk) disable iff (!rst_n)
      admit && tag_head.tag.first_of_group |-> cached(
      sfa_cache, tag_head.tag.group
  ) && cached(
      llr_cache, tag_head.tag.group
  ));
  ilm_io_admit_next_group_cached :
  assert property (@(posedge clk) disable iff (!rst_n) watch_due |-> cached(
      sfa_cache, watch_group
  ) && cached(
      llr_cache, watch_group
  ));
  ilm_io_admit_group_length :
  assert property (@(posedge clk) disable iff (!rst_n) watch_arm |-> !watch_armed || watch_due);
  ilm_io_admit_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      admit |-> slot_reserved && credit_free >= CreditW'(tag_head.llrs));
  ilm_io_admit_data_present :
  assert property (@(posedge clk) disable iff (!rst_n) data_pop |-> data_valid);
  ilm_io_admit_head_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read_q |-> head_push_ready);
  ilm_io_admit_data_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(data_count) == 32'(ram_count) + 32'(ram_read_q) + 32'(head_count));
  ilm_io_admit_data_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) data_push |-> data_push_ready);
  ilm_io_admit_tag_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) tag_push |-> tag_push_ready);
`endif

endmodule
