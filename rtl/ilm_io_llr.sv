module ilm_io_llr
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter type LlrVecT,
    parameter int unsigned Depth = 128,
    localparam int unsigned LlrPerBeat = llr_per_beat(Cfg),
    localparam int unsigned LlrAxisW = llr_axis_w(Cfg),
    localparam int unsigned VectorLlrW = llr_total_w(Cfg),
    localparam int unsigned CreditW = $clog2(Depth * LlrPerBeat + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic           swap,
    input logic           slot_start,
    input ilm_ue_totals_t ue_totals,
    input logic           slot_taken,
    input logic           slot_has_vectors,

    input  logic                  admit_valid,
    input  logic [           3:0] admit_alloc,
    input  logic [VectorLlrW-1:0] admit_llrs,
    output logic [   CreditW-1:0] credit_free,
    output logic                  slot_reserved,

    input logic   llr_valid,
    input LlrVecT llr_vec,

    output logic                  m_axis_llr_tvalid,
    input  logic                  m_axis_llr_tready,
    output logic [  LlrAxisW-1:0] m_axis_llr_tdata,
    output logic [LlrAxisW/8-1:0] m_axis_llr_tkeep,
    output logic [       UeW-1:0] m_axis_llr_tdest,
    output logic [  LlrUserW-1:0] m_axis_llr_tuser,
    output logic                  m_axis_llr_tlast,

    output logic active_done
);

  localparam int unsigned Ues = Cfg.ues;
  localparam int unsigned Layers = Cfg.layers;
  // layers merged in a cycle, enough to finish a vector in its period
  localparam int unsigned StepLayers = max2(2, (Layers + VectorPeriod - 1) / VectorPeriod);
  localparam int unsigned Steps = (Layers + StepLayers - 1) / StepLayers;
  localparam int unsigned StepW = (Steps > 1) ? $clog2(Steps) : 1;
  localparam int unsigned PaddedLayers = Steps * StepLayers;
  localparam int unsigned PaddedLayerW = $clog2(PaddedLayers);
  localparam int unsigned ResidueLen = LlrPerBeat - 1;
  localparam int unsigned JoinLen = 2 * LlrPerBeat - 1;
  localparam int unsigned CountW = $clog2(LlrPerBeat + 1);
  localparam int unsigned HeldW = $clog2(LlrPerBeat);
  localparam int unsigned TotalW = $bits(ue_totals.llr_total[0]);
  localparam int unsigned Offers = 2 * StepLayers;
  localparam int unsigned OfferCountW = $clog2(Offers + 1);
  // Full beats outrun the port by at most the ues' residues, and each ue adds one partial beat
  // per slot, so the stage holds both plus the beat of the current cycle.
  localparam int unsigned StageBeats = Ues + Ues * (LlrPerBeat - 1) / LlrPerBeat + 1;
  localparam int unsigned StageDepth = 2 ** $clog2(StageBeats);
  localparam int unsigned StagePtrW = $clog2(StageDepth);
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned Capacity = Depth * LlrPerBeat;
  localparam int unsigned Reserve = LlrPerBeat;
  localparam int unsigned UeCountW = $clog2(MaxUes + 1);

  typedef logic [LlrW-1:0] llr_t;
  typedef llr_t [ResidueLen-1:0] residue_t;
  typedef llr_t [LlrPerBeat-1:0] chunk_t;
  typedef llr_t [JoinLen-1:0] joined_t;

  typedef struct packed {
    logic                last;
    logic [LlrUserW-1:0] user;
    logic [UeW-1:0]      dest;
    logic [CountW-1:0]   count;
    chunk_t              data;
  } beat_t;

  localparam int unsigned BeatW = $bits(beat_t);

  // one merge of new llrs into a ue's packer
  typedef struct packed {
    logic              active;
    logic [UeW-1:0]    ue;
    logic [CountW-1:0] fresh_count;
    chunk_t            fresh;
  } append_t;

  typedef struct packed {
    logic              full;
    logic              full_last;
    logic              partial;
    chunk_t            full_data;
    chunk_t            rest;
    logic [CountW-1:0] rest_count;
    logic [HeldW-1:0]  held;
    logic [TotalW-1:0] remaining;
  } packed_t;

  // the symbols a merge unit takes in one step must fit in one beat
  if (StepLayers * MaxBitsPerSymbol > LlrPerBeat) begin : g_step_check
    $error("ilm_io_llr: a step's llrs exceed one beat");
  end

  function automatic joined_t join_llrs(residue_t residue, logic [HeldW-1:0] held, chunk_t fresh,
                                        logic [CountW-1:0] fresh_count);
    joined_t joined;
    for (int p = 0; p < JoinLen; p++) begin
      int k;
      k = p - int'(held);
      joined[p] = '0;
      if (p < ResidueLen && p < int'(held)) begin
        joined[p] = residue[p];
      end else if (k >= 0 && k < int'(fresh_count)) begin
        joined[p] = fresh[HeldW'(k)];
      end
    end
    return joined;
  endfunction

  // capture and layer steps

  LlrVecT                  vector;
  logic                    busy;
  logic   [     StepW-1:0] step;
  logic   [VectorLlrW-1:0] charge    [NumDesc];
  logic   [VectorLlrW-1:0] produced;
  logic   [VectorLlrW-1:0] unused;
  logic                    last_seen;

  always_comb begin
    produced = '0;
    for (int k = 0; k < Layers; k++) begin
      produced = produced + VectorLlrW'(vector.bits[k]);
    end
    unused = charge[vector.tag.alloc] - produced;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      step <= '0;
      last_seen <= 1'b0;
      for (int a = 0; a < NumDesc; a++) begin
        charge[a] <= '0;
      end
    end else begin
      if (llr_valid) begin
        busy <= 1'b1;
        step <= '0;
      end else if (busy) begin
        busy <= step != StepW'(Steps - 1);
        step <= step + 1'b1;
      end

      if (swap) begin
        last_seen <= 1'b0;
      end else if (llr_valid && llr_vec.tag.last_of_slot) begin
        last_seen <= 1'b1;
      end

      if (admit_valid) begin
        charge[admit_alloc] <= admit_llrs;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (llr_valid) begin
      vector <= llr_vec;
    end
  end

  // Split the step's layers between the merge units. A layer joins the first unit of its ue in the
  // step, so every ue takes one merge a cycle, and its llrs keep layer order.

  append_t [StepLayers-1:0] append;

  always_comb begin
    logic [PaddedLayers-1:0][3:0] all_bits;
    logic [PaddedLayers-1:0][UeW-1:0] all_ue;
    logic [PaddedLayers-1:0][MaxBitsPerSymbol-1:0][LlrW-1:0] all_llr;
    logic [StepLayers-1:0][3:0] layer_bits;
    logic [StepLayers-1:0][UeW-1:0] layer_ue;
    logic [StepLayers-1:0][MaxBitsPerSymbol-1:0][LlrW-1:0] layer_llr;
    logic [StepLayers-1:0][StepLayers-1:0] member;
    logic [StepLayers-1:0][CountW-1:0] offset;

    // layers past the last of an uneven final step carry no bits
    all_bits = '0;
    all_ue = '0;
    all_llr = '0;
    all_bits[Layers-1:0] = vector.bits;
    all_ue[Layers-1:0] = vector.ue;
    all_llr[Layers-1:0] = vector.llr;
    for (int j = 0; j < StepLayers; j++) begin
      layer_bits[j] = all_bits[PaddedLayerW'(int'(step)*StepLayers+j)];
      layer_ue[j]   = all_ue[PaddedLayerW'(int'(step)*StepLayers+j)];
      layer_llr[j]  = all_llr[PaddedLayerW'(int'(step)*StepLayers+j)];
    end

    append = '0;
    member = '0;
    offset = '0;
    for (int j = 0; j < StepLayers; j++) begin
      logic joined;
      joined = 1'b0;
      if (busy && layer_bits[j] != '0) begin
        for (int m = 0; m < j; m++) begin
          if (!joined && append[m].active && append[m].ue == layer_ue[j]) begin
            joined = 1'b1;
            member[m][j] = 1'b1;
            offset[j] = append[m].fresh_count;
            append[m].fresh_count = append[m].fresh_count + CountW'(layer_bits[j]);
          end
        end
        if (!joined) begin
          member[j][j] = 1'b1;
          append[j].active = 1'b1;
          append[j].ue = layer_ue[j];
          append[j].fresh_count = CountW'(layer_bits[j]);
        end
      end
    end

    // each member's symbol sits after those of the unit's earlier members
    for (int m = 0; m < StepLayers; m++) begin
      for (int p = 0; p < LlrPerBeat; p++) begin
        for (int j = m; j < StepLayers; j++) begin
          if (member[m][j] && p >= int'(offset[j])) begin
            append[m].fresh[p] = (p - int'(offset[j]) < MaxBitsPerSymbol)
                ? layer_llr[j][3'(p - int'(offset[j]))] : '0;
          end
        end
      end
    end
  end

  // per-ue packers

  residue_t                  residue  [Ues];
  logic     [     HeldW-1:0] held     [Ues];
  logic     [    TotalW-1:0] remaining[Ues];
  packed_t  [StepLayers-1:0] merged;

  always_comb begin
    for (int m = 0; m < StepLayers; m++) begin
      joined_t              joined;
      logic    [  CountW:0] total;
      logic    [TotalW-1:0] left;
      logic                 final_beat;
      logic    [   UeW-1:0] ue;

      ue = append[m].ue;
      joined = join_llrs(residue[ue], held[ue], append[m].fresh, append[m].fresh_count);
      total = (CountW + 1)'(held[ue]) + (CountW + 1)'(append[m].fresh_count);
      left = remaining[ue] - TotalW'(append[m].fresh_count);
      final_beat = append[m].active && left == '0;

      merged[m].full = append[m].active && total >= (CountW + 1)'(LlrPerBeat);
      for (int p = 0; p < LlrPerBeat; p++) begin
        merged[m].full_data[p] = joined[p];
      end
      for (int p = 0; p < ResidueLen; p++) begin
        merged[m].rest[p] = merged[m].full ? joined[LlrPerBeat+p] : joined[p];
      end
      merged[m].rest[LlrPerBeat-1] = '0;
      merged[m].rest_count = merged[m].full ? CountW'(total - (CountW + 1)'(LlrPerBeat))
                                            : CountW'(total);
      merged[m].full_last = final_beat && merged[m].full && merged[m].rest_count == '0;
      merged[m].partial = final_beat && merged[m].rest_count != '0;
      merged[m].held = final_beat ? '0 : HeldW'(merged[m].rest_count);
      merged[m].remaining = left;
    end
  end

  logic [UeCountW-1:0] open_ues;
  logic [UeCountW-1:0] tlast_pending;
  logic                tlast_written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int u = 0; u < Ues; u++) begin
        held[u] <= '0;
        remaining[u] <= '0;
      end
    end else begin
      if (slot_start) begin
        for (int u = 0; u < Ues; u++) begin
          held[u] <= '0;
          remaining[u] <= ue_totals.llr_total[u];
        end
      end else begin
        for (int m = 0; m < StepLayers; m++) begin
          if (append[m].active) begin
            held[append[m].ue] <= merged[m].held;
            remaining[append[m].ue] <= merged[m].remaining;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int m = 0; m < StepLayers; m++) begin
      if (append[m].active) begin
        for (int p = 0; p < ResidueLen; p++) begin
          residue[append[m].ue][p] <= merged[m].rest[p];
        end
      end
    end
  end

  // staging, up to a full and a partial beat from each unit in a cycle

  beat_t [Offers-1:0] offer;
  logic  [Offers-1:0] offer_valid;

  always_comb begin
    for (int m = 0; m < StepLayers; m++) begin
      offer_valid[2*m] = merged[m].full;
      offer[2*m].last = merged[m].full_last;
      offer[2*m].user = vector.tag.slot_tag;
      offer[2*m].dest = append[m].ue;
      offer[2*m].count = CountW'(LlrPerBeat);
      offer[2*m].data = merged[m].full_data;

      offer_valid[2*m+1] = merged[m].partial;
      offer[2*m+1].last = 1'b1;
      offer[2*m+1].user = vector.tag.slot_tag;
      offer[2*m+1].dest = append[m].ue;
      offer[2*m+1].count = merged[m].rest_count;
      offer[2*m+1].data = merged[m].rest;
    end
  end

  beat_t                   stage       [StageDepth];
  logic  [  StagePtrW-1:0] stage_wr;
  logic  [  StagePtrW-1:0] stage_rd;
  logic  [    StagePtrW:0] stage_count;
  logic  [OfferCountW-1:0] offer_count;
  logic  [  StagePtrW-1:0] offer_slot  [    Offers];
  logic                    stage_pop;

  always_comb begin
    logic [OfferCountW-1:0] taken;
    taken = '0;
    for (int i = 0; i < Offers; i++) begin
      offer_slot[i] = stage_wr + StagePtrW'(taken);
      taken = taken + OfferCountW'(offer_valid[i]);
    end
    offer_count = taken;
  end

  assign stage_pop = stage_count != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_wr <= '0;
      stage_rd <= '0;
      stage_count <= '0;
    end else begin
      stage_wr <= stage_wr + StagePtrW'(offer_count);
      if (stage_pop) begin
        stage_rd <= stage_rd + 1'b1;
      end
      stage_count <= stage_count + (StagePtrW + 1)'(offer_count) - (StagePtrW + 1)'(stage_pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < Offers; i++) begin
      if (offer_valid[i]) begin
        stage[offer_slot[i]] <= offer[i];
      end
    end
  end

  // output fifo

  logic  [AddrW-1:0] ram_wr;
  logic  [AddrW-1:0] ram_rd;
  logic  [  AddrW:0] ram_count;
  logic              ram_read;
  logic              ram_read_q;
  logic  [BeatW-1:0] ram_rdata;
  beat_t             head;
  logic              out_push_ready;
  logic              out_valid;
  logic              out_pop;
  logic  [      1:0] out_count;

  assign head = stage[stage_rd];
  assign out_pop = out_valid && m_axis_llr_tready;
  assign ram_read = ram_count != '0 && 2'(out_count) + 2'(ram_read_q) <= 2'(1) + 2'(out_pop);

  ilm_ram_1r1w #(
      .Words(Depth),
      .Width(BeatW)
  ) u_ram (
      .clk  (clk),
      .we   (stage_pop),
      .waddr(ram_wr),
      .wdata(head),
      .re   (ram_read),
      .raddr(ram_rd),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_wr <= '0;
      ram_rd <= '0;
      ram_count <= '0;
      ram_read_q <= 1'b0;
    end else begin
      if (stage_pop) begin
        ram_wr <= ram_wr + 1'b1;
      end
      if (ram_read) begin
        ram_rd <= ram_rd + 1'b1;
      end
      ram_count  <= ram_count + (AddrW + 1)'(stage_pop) - (AddrW + 1)'(ram_read);
      ram_read_q <= ram_read;
    end
  end

  beat_t out_beat;

  ilm_fifo #(
      .T    (beat_t),
      .Depth(2)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ram_read_q),
      .push_ready(out_push_ready),
      .push_data (ram_rdata),
      .pop_valid (out_valid),
      .pop_ready (m_axis_llr_tready),
      .pop_data  (out_beat),
      .count     (out_count)
  );

  always_comb begin
    m_axis_llr_tvalid = out_valid;
    m_axis_llr_tdata  = out_beat.data;
    m_axis_llr_tdest  = out_beat.dest;
    m_axis_llr_tuser  = out_beat.user;
    m_axis_llr_tlast  = out_beat.last;
    for (int j = 0; j < LlrPerBeat; j++) begin
      m_axis_llr_tkeep[j] = CountW'(j) < out_beat.count;
    end
  end

  // credits

  logic [CreditW-1:0] returned;
  logic [CreditW-1:0] reserve_amount;
  logic               reserve_pending;
  logic               reserve_now;

  always_comb begin
    open_ues = '0;
    for (int u = 0; u < Ues; u++) begin
      open_ues = open_ues + UeCountW'(ue_totals.llr_total[u] != '0);
    end
  end

  always_comb begin
    returned = '0;
    if (out_pop) begin
      returned = CreditW'(out_beat.count) + (out_beat.last ? CreditW'(Reserve) : '0);
    end
    if (busy && step == '0) begin
      returned = returned + CreditW'(unused);
    end
  end

  assign reserve_now   = reserve_pending && credit_free >= reserve_amount;
  assign tlast_written = stage_pop && head.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_free <= CreditW'(Capacity);
      reserve_pending <= 1'b0;
      reserve_amount <= '0;
      slot_reserved <= 1'b0;
      tlast_pending <= '0;
    end else begin
      credit_free <= credit_free + returned - (admit_valid ? CreditW'(admit_llrs) : '0)
          - (reserve_now ? reserve_amount : '0);

      if (swap) begin
        slot_reserved   <= 1'b0;
        reserve_pending <= 1'b0;
      end else if (slot_start) begin
        reserve_pending <= 1'b1;
        reserve_amount  <= CreditW'(open_ues) * CreditW'(Reserve);
      end else if (reserve_now) begin
        reserve_pending <= 1'b0;
        slot_reserved   <= 1'b1;
      end

      if (slot_start) begin
        tlast_pending <= open_ues;
      end else if (tlast_written && tlast_pending != '0) begin
        tlast_pending <= tlast_pending - 1'b1;
      end
    end
  end

  // slot completion

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_done <= 1'b1;
    end else begin
      if (swap) begin
        active_done <= 1'b0;
      end else if (!slot_start && slot_reserved && slot_taken && tlast_pending == '0
                   && (last_seen || !slot_has_vectors)) begin
        active_done <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  logic [ MaxUes-1:0] ue_totals_nonzero;
  logic [CreditW+4:0] residue_llrs;
  logic [CreditW+4:0] entries_llrs;

  always_comb begin
    for (int u = 0; u < MaxUes; u++) begin
      ue_totals_nonzero[u] = ue_totals.llr_total[u] != '0;
    end
    residue_llrs = '0;
    for (int u = 0; u < Ues; u++) begin
      residue_llrs = residue_llrs + (CreditW + 5)'(held[u]);
    end
    entries_llrs = (CreditW + 5)'(LlrPerBeat) * ((CreditW + 5)'(stage_count)
        + (CreditW + 5)'(ram_count) + (CreditW + 5)'(ram_read_q) + (CreditW + 5)'(out_count));
  end

  ilm_io_llr_axis_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_llr_tvalid && !m_axis_llr_tready |=> m_axis_llr_tvalid
      && $stable(
      {m_axis_llr_tdata, m_axis_llr_tkeep, m_axis_llr_tdest, m_axis_llr_tuser, m_axis_llr_tlast}
  ));
  ilm_io_llr_tkeep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_llr_tvalid |-> m_axis_llr_tkeep != '0
      && (m_axis_llr_tkeep & (m_axis_llr_tkeep + 1'b1)) == '0);
  ilm_io_llr_tkeep_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_llr_tvalid && !m_axis_llr_tlast |-> &m_axis_llr_tkeep);
  ilm_io_llr_ram_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_count <= (AddrW + 1)'(Depth) && !(stage_pop && !ram_read && ram_count == (AddrW + 1)'(Depth)));
  ilm_io_llr_stage_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(stage_count) + 32'(offer_count) <= StageDepth + 32'(stage_pop));
  ilm_io_llr_out_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read_q |-> out_push_ready);
  // entries and packer residues never hold more than the credits taken out
  ilm_io_llr_credit_invariant :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_free <= CreditW'(Capacity)
      && 32'(entries_llrs) + 32'(residue_llrs) <= Capacity - 32'(credit_free));
  ilm_io_llr_vector_period :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_valid |-> ##1 !llr_valid ##1 !llr_valid ##1 !llr_valid);
  ilm_io_llr_totals_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_start |-> (ue_totals.active | ~MaxUes'(ue_totals_nonzero)) == '1);
  for (genvar m = 0; m < StepLayers; m++) begin : g_unit_checks
    ilm_io_llr_ue_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        append[m].active |-> busy && 32'(append[m].ue) < Ues);
    ilm_io_llr_count_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        append[m].active |-> remaining[append[m].ue] >= TotalW'(append[m].fresh_count));
    for (genvar n = m + 1; n < StepLayers; n++) begin : g_pair
      ilm_io_llr_distinct_ues :
      assert property (@(posedge clk) disable iff (!rst_n)
          append[m].active && append[n].active |-> append[m].ue != append[n].ue);
    end
  end
  ilm_io_llr_charge_covers :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy && step == '0 |-> charge[vector.tag.alloc] >= produced);
  ilm_io_llr_slot_drained :
  assert property (@(posedge clk) disable iff (!rst_n) slot_start |-> residue_llrs == '0 && !busy);
`endif

endmodule
