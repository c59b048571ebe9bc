module ilm_order_select_engine
  import ilm_pkg::*;
  import ilm_order_codes_pkg::*;
#(
    parameter  ilm_cfg_t    Cfg          = IlmCfgRef,
    parameter  int unsigned Engine       = 0,
    parameter  int unsigned Engines      = 1,
    parameter  int unsigned Slots        = 1,
    parameter  int unsigned Lanes        = 1,
    // x values a lane forms in a beat, 2 from its single products or 1 from its pair sums
    parameter  int unsigned XPerLane     = 2,
    // registers between the beat choice and the lanes, for engines whose slot multiplexers are deep
    parameter  bit          OperandStage = 1'b0,
    localparam int unsigned Layers       = Cfg.layers,
    localparam int unsigned LayerCntW    = layer_cnt_w(Cfg),
    localparam int unsigned RowW         = (Layers > 1) ? $clog2(Layers) : 1,
    localparam int unsigned PsiWordW     = Layers * 2 * OrderPsiW,
    localparam int unsigned PiW          = OrderPsiW - 1,
    localparam int unsigned IotaW        = QrW + 1,
    localparam int unsigned GainW        = 2,
    localparam int unsigned SatW         = $clog2(2 * Lanes + 1)
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic                            start,
    input logic [LayerCntW-1:0]            layers,
    input logic [    Slots-1:0][GainW-1:0] gain_shift,
    input logic [    Slots-1:0]            gain_unbounded,

    input logic                row_valid,
    input logic [    RowW-1:0] row_index,
    input logic [PsiWordW-1:0] row_data,

    input logic                    iota_valid,
    input logic        [ RowW-1:0] iota_candidate,
    input logic        [IotaW-1:0] iota_value,
    input logic signed [ ExpW-1:0] iota_exponent,

    output logic [Slots-1:0]          req_pending,
    output logic [Slots-1:0][PiW-1:0] req_value,
    input  logic [Slots-1:0]          req_grant,

    output logic [Slots-1:0]          done,
    output logic [Slots-1:0][PiW-1:0] metric,

    output logic [SatW-1:0] sat_count
);

  localparam int unsigned PartW = OrderPsiW;
  localparam int unsigned EntryW = 2 * PartW;
  // a stored row keeps entries 1 to Layers-1, as only entries above the diagonal change
  localparam int unsigned Stored = (Layers > 1) ? Layers - 1 : 1;
  localparam int unsigned StoreW = Stored * EntryW;
  localparam int unsigned SlotW = (Slots > 1) ? $clog2(Slots) : 1;
  localparam int unsigned Halves = 2 * Lanes;
  localparam int unsigned XEntries = XPerLane * Lanes;
  localparam int unsigned XBeats = (Layers + XEntries - 1) / XEntries;
  localparam int unsigned BeatW = (XBeats > 1) ? $clog2(XBeats) : 1;
  localparam int unsigned BeatCntW = $clog2(XBeats + 1);
  localparam int unsigned CoefPartW = 24;
  localparam int unsigned ShiftW = 6;
  localparam int unsigned MulAW = PartW;
  localparam int unsigned MulBW = 25;
  localparam int unsigned ProductW = MulAW + MulBW;
  localparam int unsigned SumW = ProductW + 2;


  typedef logic signed [PartW-1:0] part_t;

  typedef logic [RowW-1:0] row_t;
  typedef logic [Layers-1:0] mask_t;

  function automatic part_t psi_real(logic [PsiWordW-1:0] word, int index);
    return word[index*EntryW+:PartW];
  endfunction

  function automatic logic [BeatCntW-1:0] beats_of(logic [LayerCntW-1:0] count, int per_beat);
    logic [BeatCntW-1:0] beats;
    beats = '0;
    for (int beat = 0; beat < XBeats; beat++) begin
      if (32'(count) > beat * per_beat) begin
        beats = BeatCntW'(beat + 1);
      end
    end
    return beats;
  endfunction

  // job

  logic [BeatCntW-1:0] x_beats;
  logic [BeatCntW-1:0] d_beats;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_beats <= '0;
      d_beats <= '0;
    end else if (start) begin
      x_beats <= beats_of(layers, XEntries);
      d_beats <= beats_of(layers, Halves);
    end
  end

  // candidate state, one set per slot

  row_t pivot[Slots];
  row_t next_pivot[Slots];
  mask_t open_rows[Slots];
  logic [Slots-1:0] active;
  logic [Slots-1:0] pass_pending;
  logic [BeatW-1:0] x_beat[Slots];
  logic [BeatW-1:0] d_beat[Slots];
  logic [IotaW-1:0] iota[Slots];
  logic signed [ExpW-1:0] exponent[Slots];
  part_t diag[Slots][Layers];

  // candidate rows, one RAM per slot

  logic [Slots-1:0] ram_we;
  row_t ram_waddr[Slots];
  logic [StoreW-1:0] ram_wdata[Slots];
  logic [Slots-1:0] ram_re;
  row_t ram_raddr[Slots];
  logic [StoreW-1:0] ram_rdata[Slots];

  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    ilm_ram_1r1w #(
        .Words(Layers),
        .Width(StoreW)
    ) u_rows (
        .clk  (clk),
        .we   (ram_we[slot]),
        .waddr(ram_waddr[slot]),
        .wdata(ram_wdata[slot]),
        .re   (ram_re[slot]),
        .raddr(ram_raddr[slot]),
        .rdata(ram_rdata[slot])
    );
  end

  // beat choice: D beats first, then X beats, then the row pass

  logic [Slots-1:0] x_want;
  logic [Slots-1:0] d_want;
  logic issue_valid;
  ilm_order_select_op_e issue_op;
  logic [SlotW-1:0] issue_slot;
  logic [BeatW-1:0] issue_beat;
  logic issue_last;

  logic [Slots-1:0] pass_start;
  logic pass_busy;
  logic [SlotW-1:0] pass_slot;
  row_t pass_row;
  logic [Lanes-1:0][RowW-1:0] pass_pick;
  logic [Lanes-1:0] pass_pick_valid;
  logic pass_first;
  logic pass_last_row;
  logic pass_last;
  logic [Slots-1:0][Layers-1:0] open_rows_packed;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      open_rows_packed[slot] = open_rows[slot];
    end
  end

  ilm_order_select_walk #(
      .Layers(Layers),
      .Slots (Slots),
      .Lanes (Lanes)
  ) u_walk (
      .clk       (clk),
      .rst_n     (rst_n),
      .pending   (pass_pending),
      .open_rows (open_rows_packed),
      .issue     (issue_valid && issue_op == OP_U),
      .start     (pass_start),
      .busy      (pass_busy),
      .slot      (pass_slot),
      .row       (pass_row),
      .pick      (pass_pick),
      .pick_valid(pass_pick_valid),
      .first     (pass_first),
      .last_row  (pass_last_row),
      .last      (pass_last)
  );

  always_comb begin
    issue_valid = 1'b0;
    issue_op = OP_U;
    issue_slot = '0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (x_want[slot]) begin
        issue_valid = 1'b1;
        issue_op = OP_X;
        issue_slot = SlotW'(slot);
      end
    end
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (d_want[slot]) begin
        issue_valid = 1'b1;
        issue_op = OP_D;
        issue_slot = SlotW'(slot);
      end
    end
    if (!issue_valid && pass_busy) begin
      issue_valid = 1'b1;
      issue_op = OP_U;
      issue_slot = pass_slot;
    end
    issue_beat = (issue_op == OP_X) ? x_beat[issue_slot] : d_beat[issue_slot];
    issue_last = 32'(issue_beat) + 1 == ((issue_op == OP_X) ? 32'(x_beats) : 32'(d_beats));
  end

  // beat as it enters the lanes, from the operand section at the end

  logic s0_valid;
  ilm_order_select_op_e s0_op;
  logic [SlotW-1:0] s0_slot;
  logic [BeatW-1:0] s0_beat;
  logic s0_last;
  row_t s0_row;
  logic s0_first;
  logic s0_last_row;
  logic s0_pass_last;
  logic [Lanes-1:0][1:0][RowW-1:0] s0_column;
  logic [Lanes-1:0][1:0] s0_column_valid;
  logic [Lanes-1:0][3:0][MulAW-1:0] s0_a;
  logic [Lanes-1:0][3:0][MulBW-1:0] s0_b;
  logic [Lanes-1:0][1:0] s0_negate;
  logic [Lanes-1:0][1:0][ShiftW-1:0] s0_shift;


  logic [Lanes-1:0][1:0][SumW-1:0] lane_pair;
  logic [Lanes-1:0][3:0][ProductW-1:0] lane_single;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    ilm_order_select_lane #(
        .AW     (MulAW),
        .BW     (MulBW),
        .ShiftW (ShiftW),
        .Singles(XPerLane == 2)
    ) u_lane (
        .clk   (clk),
        .a     (s0_a[lane]),
        .b     (s0_b[lane]),
        .negate(s0_negate[lane]),
        .shift (s0_shift[lane]),
        .pair  (lane_pair[lane]),
        .single(lane_single[lane])
    );
  end

  // beat side data beside the lanes

  logic s1_valid;
  ilm_order_select_op_e s1_op;
  logic [SlotW-1:0] s1_slot;
  logic [BeatW-1:0] s1_beat;
  logic s1_last;
  row_t s1_row;
  logic s1_first;
  logic s1_last_row;
  logic s1_pass_last;
  logic [Lanes-1:0][1:0][RowW-1:0] s1_column;
  logic [Lanes-1:0][1:0] s1_column_valid;
  logic [Lanes-1:0][1:0][ShiftW-1:0] s1_shift;

  logic s2_valid;
  ilm_order_select_op_e s2_op;
  logic [SlotW-1:0] s2_slot;
  logic [BeatW-1:0] s2_beat;
  logic s2_last;
  row_t s2_row;
  logic s2_first;
  logic s2_last_row;
  logic s2_pass_last;
  logic [Lanes-1:0][1:0][RowW-1:0] s2_column;
  logic [Lanes-1:0][1:0] s2_column_valid;
  logic [Lanes-1:0][1:0][ShiftW-1:0] s2_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
    end else begin
      s1_valid <= s0_valid;
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_op <= s0_op;
    s1_slot <= s0_slot;
    s1_beat <= s0_beat;
    s1_last <= s0_last;
    s1_row <= s0_row;
    s1_first <= s0_first;
    s1_last_row <= s0_last_row;
    s1_pass_last <= s0_pass_last;
    s1_column <= s0_column;
    s1_column_valid <= s0_column_valid;
    s1_shift <= s0_shift;
    s2_op <= s1_op;
    s2_slot <= s1_slot;
    s2_beat <= s1_beat;
    s2_last <= s1_last;
    s2_row <= s1_row;
    s2_first <= s1_first;
    s2_last_row <= s1_last_row;
    s2_pass_last <= s1_pass_last;
    s2_column <= s1_column;
    s2_column_valid <= s1_column_valid;
    s2_shift <= s1_shift;
  end

  // first beat of a row reads the row, which stays on rdata until the row's last beat is summed

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      ram_re[slot] = s1_valid && s1_op == OP_U && s1_first && s1_slot == SlotW'(slot);
      ram_raddr[slot] = s1_row;
    end
  end

  // third stage: old - rnd(product, s), saturated, on two parts a lane. A U beat updates the
  // real and imaginary part of one row entry, a D beat two diagonal entries.

  part_t update[Lanes][2];
  logic [StoreW-1:0] row_acc;

  ilm_order_select_update #(
      .Layers(Layers),
      .Slots (Slots),
      .Lanes (Lanes),
      .BeatW (BeatW),
      .ShiftW(ShiftW),
      .SumW  (SumW)
  ) u_update (
      .clk            (clk),
      .s2_valid       (s2_valid),
      .s2_op          (s2_op),
      .s2_slot        (s2_slot),
      .s2_beat        (s2_beat),
      .s2_first       (s2_first),
      .s2_column      (s2_column),
      .s2_column_valid(s2_column_valid),
      .s2_shift       (s2_shift),
      .lane_pair      (lane_pair),
      .ram_rdata      (ram_rdata),
      .diag           (diag),
      .open_rows      (open_rows),
      .update         (update),
      .row_acc        (row_acc),
      .sat_count      (sat_count)
  );

  // x values of an X beat

  logic [XEntries-1:0][SumW-1:0] x_re;
  logic [XEntries-1:0][SumW-1:0] x_im;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      if (XPerLane == 1) begin
        x_re[lane] = lane_pair[lane][0];
        x_im[lane] = lane_pair[lane][1];
      end else begin
        for (int h = 0; h < 2; h++) begin
          x_re[XPerLane*lane+h] = SumW'($signed(lane_single[lane][2*h]));
          x_im[XPerLane*lane+h] = SumW'($signed(lane_single[lane][2*h+1]));
        end
      end
    end
  end

  // fourth stage side data

  logic s3_valid;
  ilm_order_select_op_e s3_op;
  logic [SlotW-1:0] s3_slot;
  logic [BeatW-1:0] s3_beat;
  logic s3_last;
  row_t s3_row;
  logic s3_last_row;
  logic s3_pass_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    s3_op <= s2_op;
    s3_slot <= s2_slot;
    s3_beat <= s2_beat;
    s3_last <= s2_last;
    s3_row <= s2_row;
    s3_last_row <= s2_last_row;
    s3_pass_last <= s2_pass_last;
  end

  // coefficients of the x values

  logic [XEntries-1:0][CoefPartW-1:0] coef_next_re;
  logic [XEntries-1:0][CoefPartW-1:0] coef_next_im;
  logic [XEntries-1:0][ShiftW-1:0] coef_next_shift;
  logic coef_fits;
  mask_t coef_written;

  ilm_order_select_coef #(
      .Entries  (XEntries),
      .XW       (SumW),
      .CoefPartW(CoefPartW),
      .ShiftW   (ShiftW)
  ) u_coef (
      .clk       (clk),
      .x_re      (x_re),
      .x_im      (x_im),
      .exponent  (exponent[s3_slot]),
      .coef_re   (coef_next_re),
      .coef_im   (coef_next_im),
      .coef_shift(coef_next_shift),
      .fits      (coef_fits)
  );

  always_comb begin
    coef_written = '0;
    for (int entry = 0; entry < XEntries; entry++) begin
      for (int column = 0; column < Layers; column++) begin
        if (int'(s3_beat) * XEntries + entry == column) begin
          coef_written[column] = s3_valid && s3_op == OP_X;
        end
      end
    end
  end

  // pivot choice over the updated diagonal of the open rows

  logic [Layers-1:0][PartW-1:0] pick_diag;
  logic s4_valid;
  logic [SlotW-1:0] s4_slot;
  row_t chosen;
  part_t chosen_diag;
  logic [PiW-1:0] chosen_pi;

  always_comb begin
    for (int row = 0; row < Layers; row++) begin
      pick_diag[row] = diag[0][row];
      for (int slot = 1; slot < Slots; slot++) begin
        if (s3_slot == SlotW'(slot)) begin
          pick_diag[row] = diag[slot][row];
        end
      end
    end
  end

  ilm_order_select_pick #(
      .Layers(Layers),
      .PartW (PartW),
      .SlotW (SlotW)
  ) u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .valid      (s3_valid && s3_op == OP_D && s3_last),
      .slot       (s3_slot),
      .diag       (pick_diag),
      .open_rows  (open_rows[s3_slot]),
      .picked     (s4_valid),
      .picked_slot(s4_slot),
      .chosen     (chosen)
  );

  // A shared engine keeps the picked slot's diagonal for a cycle, so the chosen entry needs no
  // slot multiplexer. The slot waits for its pick, so no D beat changes that diagonal meanwhile.
  if (Slots > 1) begin : g_pick_held
    logic [Layers-1:0][PartW-1:0] pick_diag_1;

    always_ff @(posedge clk) begin
      pick_diag_1 <= pick_diag;
    end

    assign chosen_diag = pick_diag_1[chosen];
  end else begin : g_pick_direct
    assign chosen_diag = diag[0][chosen];
  end

  assign chosen_pi = (chosen_diag < 1) ? PiW'(1) : PiW'(chosen_diag);

  // entries a D beat needs, of the job's rows

  logic [LayerCntW-1:0] layers_held;
  mask_t d_need[Slots];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layers_held <= '0;
    end else if (start) begin
      layers_held <= layers;
    end
  end

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      for (int column = 0; column < Layers; column++) begin
        d_need[slot][column] = 32'(column) < 32'(layers_held)
            && column / Halves == int'(d_beat[slot]);
      end
    end
  end

  // candidate control

  for (genvar slot = 0; slot < Slots; slot++) begin : g_control
    localparam int unsigned K = slot * Engines + Engine;
    if (K < Layers) begin : g_used
      ilm_order_select_slot #(
          .Layers   (Layers),
          .LayerCntW(LayerCntW),
          .Candidate(K),
          .Beats    (XBeats)
      ) u_slot (
          .clk           (clk),
          .rst_n         (rst_n),
          .start         (start),
          .layers        (layers),
          .gain_shift    (gain_shift[slot]),
          .gain_unbounded(gain_unbounded[slot]),
          .row_valid     (row_valid),
          .row_index     (row_index),
          .row_own       (psi_real(row_data, K)),
          .req_pending   (req_pending[slot]),
          .req_value     (req_value[slot]),
          .req_grant     (req_grant[slot]),
          .iota_valid    (iota_valid && iota_candidate == row_t'(K)),
          .iota_value    (iota_value),
          .iota_exponent (iota_exponent),
          .x_issue       (issue_valid && issue_op == OP_X && issue_slot == SlotW'(slot)),
          .d_issue       (issue_valid && issue_op == OP_D && issue_slot == SlotW'(slot)),
          .issue_last    (issue_last),
          .d_need        (d_need[slot]),
          .coef_written  ((s3_slot == SlotW'(slot)) ? coef_written : '0),
          .pass_start    (pass_start[slot]),
          .pass_end      (s3_valid && s3_op == OP_U && s3_pass_last && s3_slot == SlotW'(slot)),
          .picked        (s4_valid && s4_slot == SlotW'(slot)),
          .chosen        (chosen),
          .chosen_pi     (chosen_pi),
          .active        (active[slot]),
          .x_want        (x_want[slot]),
          .d_want        (d_want[slot]),
          .x_beat        (x_beat[slot]),
          .d_beat        (d_beat[slot]),
          .pass_pending  (pass_pending[slot]),
          .pivot         (pivot[slot]),
          .next_pivot    (next_pivot[slot]),
          .open_rows     (open_rows[slot]),
          .iota          (iota[slot]),
          .exponent      (exponent[slot]),
          .done          (done[slot]),
          .metric        (metric[slot])
      );
    end else begin : g_unused
      assign req_pending[slot] = 1'b0;
      assign req_value[slot] = '0;
      assign active[slot] = 1'b0;
      assign x_want[slot] = 1'b0;
      assign d_want[slot] = 1'b0;
      assign x_beat[slot] = '0;
      assign d_beat[slot] = '0;
      assign pass_pending[slot] = 1'b0;
      assign pivot[slot] = '0;
      assign next_pivot[slot] = '0;
      assign open_rows[slot] = '0;
      assign iota[slot] = '0;
      assign exponent[slot] = '0;
      assign done[slot] = 1'b0;
      assign metric[slot] = '0;
    end
  end

  // candidate rows, coefficients and diagonal, and the lane operands they give

  ilm_order_select_operand #(
      .Layers      (Layers),
      .Engine      (Engine),
      .Engines     (Engines),
      .Slots       (Slots),
      .Lanes       (Lanes),
      .XPerLane    (XPerLane),
      .OperandStage(OperandStage),
      .BeatW       (BeatW),
      .CoefPartW   (CoefPartW),
      .ShiftW      (ShiftW),
      .MulBW       (MulBW)
  ) u_operand (
      .clk            (clk),
      .rst_n          (rst_n),
      .issue_valid    (issue_valid),
      .issue_op       (issue_op),
      .issue_slot     (issue_slot),
      .issue_beat     (issue_beat),
      .issue_last     (issue_last),
      .pass_row       (pass_row),
      .pass_pick      (pass_pick),
      .pass_pick_valid(pass_pick_valid),
      .pass_first     (pass_first),
      .pass_last_row  (pass_last_row),
      .pass_last      (pass_last),
      .iota           (iota),
      .pivot          (pivot),
      .next_pivot     (next_pivot),
      .open_rows      (open_rows),
      .active         (active),
      .row_valid      (row_valid),
      .row_index      (row_index),
      .row_data       (row_data),
      .s2_valid       (s2_valid),
      .s2_op          (s2_op),
      .s2_slot        (s2_slot),
      .s2_beat        (s2_beat),
      .update         (update),
      .s3_valid       (s3_valid),
      .s3_op          (s3_op),
      .s3_slot        (s3_slot),
      .s3_beat        (s3_beat),
      .s3_row         (s3_row),
      .s3_last_row    (s3_last_row),
      .row_acc        (row_acc),
      .coef_written   (coef_written),
      .coef_next_re   (coef_next_re),
      .coef_next_im   (coef_next_im),
      .coef_next_shift(coef_next_shift),
      .ram_we         (ram_we),
      .ram_waddr      (ram_waddr),
      .ram_wdata      (ram_wdata),
      .diag           (diag),
      .s0_valid       (s0_valid),
      .s0_op          (s0_op),
      .s0_slot        (s0_slot),
      .s0_beat        (s0_beat),
      .s0_last        (s0_last),
      .s0_row         (s0_row),
      .s0_first       (s0_first),
      .s0_last_row    (s0_last_row),
      .s0_pass_last   (s0_pass_last),
      .s0_column      (s0_column),
      .s0_column_valid(s0_column_valid),
      .s0_a           (s0_a),
      .s0_b           (s0_b),
      .s0_negate      (s0_negate),
      .s0_shift       (s0_shift)
  );

`ifndef SYNTHESIS
  // assertions

  ilm_order_select_engine_one_load :
  assert property (@(posedge clk) disable iff (!rst_n) row_valid |-> !(s3_valid && s3_op == OP_U));

  ilm_order_select_engine_read_write_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_re[s1_slot] && ram_we[s1_slot] |-> ram_raddr[s1_slot] != ram_waddr[s1_slot]);

  ilm_order_select_engine_pass_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_op == OP_U |-> open_rows[pass_slot][pass_row]
      && pass_row != pivot[pass_slot] && pass_pick_valid[0]);

  ilm_order_select_engine_coef_range :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid && s3_op == OP_X |-> coef_fits);

  ilm_order_select_engine_sat_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(sat_count) <= 2 * Lanes);

  ilm_order_select_engine_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> !pass_busy && !s0_valid && !s1_valid);
`endif

endmodule
