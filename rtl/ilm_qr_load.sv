module ilm_qr_load
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter type CeBeatT,
    parameter int unsigned JobW = 1,
    parameter int unsigned WriteW = 8,
    parameter int unsigned NormW = 53,
    localparam int unsigned Ports = Cfg.ports,
    localparam int unsigned Layers = Cfg.layers,
    localparam int unsigned Banks = Cfg.qr_lane_macs,
    localparam int unsigned Rows = Ports + Layers,
    localparam int unsigned RowW = $clog2(Rows),
    localparam int unsigned ColumnW = (Layers > 1) ? $clog2(Layers) : 1,
    localparam int unsigned LayerCntW = layer_cnt_w(Cfg)
) (
    input logic clk,
    input logic rst_n,

    input  logic   ce_valid,
    output logic   ce_ready,
    // the lane field has already steered the beat here
    /* verilator lint_off UNUSEDSIGNAL */
    input  CeBeatT ce_beat,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic buffer_free,
    output logic start,
    input logic [Rows-1:0][Layers-1:0][2*QrW-1:0] entries,

    output logic                          write_valid,
    output logic [ColumnW-1:0]            write_column,
    output logic [   RowW-1:0]            write_row,
    output logic [ WriteW-1:0]            write_mask,
    output logic [ WriteW-1:0][2*QrW-1:0] write_data,

    output logic                        done,
    output logic        [     JobW-1:0] done_job,
    output logic        [LayerCntW-1:0] done_layers,
    output logic signed [     ExpW-1:0] done_exponent,
    output logic        [      QrW-1:0] done_sigma,
    output logic        [  ColumnW-1:0] done_pivot,
    output logic        [    NormW-1:0] done_norm
);

  localparam int unsigned BeatPorts = ports_per_beat(Cfg);
  localparam int unsigned Slots = Rows / Banks;
  localparam int unsigned SlotW = (Slots > 1) ? $clog2(Slots) : 1;
  localparam int unsigned AccFraction = 5;
  localparam int unsigned WorkFraction = 21;
  localparam int unsigned NewW = SampleW + AccFraction + 1;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned BitW = 5;
  localparam int unsigned ScaleW = 10;
  localparam int unsigned SumW = 2 * QrW + max2(3, $clog2(Banks));
  localparam logic signed [CeExpW:0] EmptyExp = -(CeExpW + 1)'(32);
  localparam int unsigned ProductW = SampleW + 21;
  localparam int unsigned ProductShift = 14;
  localparam int unsigned AccLimit = 3 * 2 * 699051;
  localparam logic signed [ProductW-1:0] Third = ProductW'(699051);

  typedef enum logic [2:0] {
    LOAD_IDLE,
    LOAD_DATA,
    LOAD_SETUP,
    LOAD_PASS,
    LOAD_FLUSH
  } load_state_e;

  typedef logic signed [QrW-1:0] part_t;
  typedef logic signed [NewW-1:0] new_t;
  typedef logic signed [ProductW-1:0] product_t;

  // The rounding bit is cast through $unsigned, because slang types a bit of a signed typedef
  // variable as signed and synthesis would then add -1 where simulation adds 1.
  function automatic part_t round_acc(part_t value, logic [ShiftW-1:0] shift);
    logic [ShiftW-1:0] limited;
    limited = (shift > ShiftW'(QrW)) ? ShiftW'(QrW) : shift;
    if (limited == '0) return value;
    return (value >>> limited) + part_t'($unsigned(value[limited-1'b1]));
  endfunction

  function automatic new_t round_new(new_t value, logic [ShiftW-1:0] shift);
    logic [ShiftW-1:0] limited;
    limited = (shift > ShiftW'(NewW)) ? ShiftW'(NewW) : shift;
    if (limited == '0) return value;
    return (value >>> limited) + new_t'($unsigned(value[limited-1'b1]));
  endfunction

  function automatic product_t round_product(product_t value);
    return (value >>> ProductShift) + product_t'($unsigned(value[ProductShift-1]));
  endfunction

  function automatic logic [BitW-1:0] bit_length(logic [QrW-1:0] value);
    bit_length = '0;
    for (int position = 0; position < QrW; position++) begin
      if (value[position]) bit_length = BitW'(position + 1);
    end
  endfunction

  // rounding shift, to the left for a negative count
  function automatic part_t scale_part(part_t value, logic signed [ScaleW-1:0] shift);
    if (shift < 0) return value <<< (-shift);
    return round_acc(value, (shift > ScaleW'(QrW)) ? ShiftW'(QrW) : ShiftW'(shift));
  endfunction

  load_state_e state;
  logic [JobW-1:0] job;
  logic [LayerCntW-1:0] layers;
  logic [2:0] prb_count;
  logic [SlotMantW-1:0] sigma_mant;
  logic [5:0] sigma_exp_code;
  logic [1:0] average_shift;
  logic signed [CeExpW:0] acc_exp;
  logic [2:0] prbs_seen;
  logic [2:0] setup_count;

  // per-PRB alignment, fixed at the PRB's first beat
  logic prb_first;
  logic prb_write;
  logic prb_up;
  logic [ShiftW-1:0] prb_shift;

  logic accept;
  logic first_of_prb;
  logic now_first;
  logic now_write;
  logic now_up;
  logic [ShiftW-1:0] now_shift;
  logic signed [CeExpW:0] beat_exp;
  logic signed [CeExpW+1:0] exp_delta;

  logic running;

  // ready stays low in reset and in the cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) running <= 1'b0;
    else running <= 1'b1;
  end

  assign accept = ce_valid && ce_ready;
  assign ce_ready = running && ((state == LOAD_IDLE) ? buffer_free : (state == LOAD_DATA));
  assign start = accept && (state == LOAD_IDLE);
  assign first_of_prb = (ce_beat.column == '0) && (ce_beat.beat == '0);
  assign beat_exp = (CeExpW + 1)'(ce_beat.exponent);
  assign exp_delta = (CeExpW + 2)'(beat_exp) - (CeExpW + 2)'(acc_exp);

  always_comb begin
    if (first_of_prb) begin
      now_first = (prbs_seen == '0);
      now_write = now_first || !ce_beat.zero;
      now_up = now_first || (exp_delta >= 0);
      if (now_first) begin
        now_shift = '0;
      end else if (exp_delta >= 0) begin
        now_shift = (exp_delta > (CeExpW + 2)'(QrW)) ? ShiftW'(QrW) : ShiftW'(exp_delta);
      end else begin
        now_shift = (-exp_delta > (CeExpW + 2)'(QrW)) ? ShiftW'(QrW) : ShiftW'(-exp_delta);
      end
    end else begin
      now_first = prb_first;
      now_write = prb_write;
      now_up = prb_up;
      now_shift = prb_shift;
    end
  end

  // control

  logic pass_issue_done;
  logic pass_finished;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= LOAD_IDLE;
      job <= '0;
      layers <= '0;
      prb_count <= '0;
      sigma_mant <= '0;
      sigma_exp_code <= '0;
      average_shift <= '0;
      acc_exp <= EmptyExp;
      prbs_seen <= '0;
      setup_count <= '0;
      prb_first <= 1'b0;
      prb_write <= 1'b0;
      prb_up <= 1'b0;
      prb_shift <= '0;
    end else begin
      unique case (state)
        LOAD_IDLE: begin
          if (accept) begin
            state <= LOAD_DATA;
            job <= JobW'(ce_beat.job);
            layers <= ce_beat.job.layers;
            prb_count <= ce_beat.job.prb_count;
            sigma_mant <= ce_beat.job.sigma_mant;
            sigma_exp_code <= ce_beat.job.sigma_exp;
            average_shift <= (ce_beat.job.prb_count >= 3'd3) ? 2'd2 :
                             (ce_beat.job.prb_count == 3'd2) ? 2'd1 : 2'd0;
            acc_exp <= EmptyExp;
            prbs_seen <= '0;
          end
        end
        LOAD_DATA: begin
          if (accept) begin
            if (first_of_prb) begin
              prbs_seen <= prbs_seen + 1'b1;
              prb_first <= now_first;
              prb_write <= now_write;
              prb_up <= now_up;
              prb_shift <= now_shift;
              if (!ce_beat.zero && (now_first || exp_delta > 0)) begin
                acc_exp <= beat_exp;
              end
            end
            if (ce_beat.last) begin
              state <= LOAD_SETUP;
              setup_count <= '0;
            end
          end
        end
        LOAD_SETUP: begin
          setup_count <= setup_count + 1'b1;
          if (setup_count == 3'd5) state <= LOAD_PASS;
        end
        LOAD_PASS: begin
          if (pass_issue_done) state <= LOAD_FLUSH;
        end
        LOAD_FLUSH: begin
          if (pass_finished) state <= LOAD_IDLE;
        end
        default: state <= LOAD_IDLE;
      endcase
    end
  end

  // stage 0 takes the beat, stage p multiplies each part by K_n, which is 4/3 of 2^19 for a
  // group of 3 PRBs

  logic three;
  logic s0_valid;
  logic s0_write;
  logic s0_first;
  logic s0_up;
  logic s0_prb_start;
  logic [ShiftW-1:0] s0_shift;
  logic [ColumnW-1:0] s0_column;
  logic [RowW-1:0] s0_row;
  logic [BeatPorts-1:0][1:0][SampleW:0] s0_value;

  assign three = (prb_count == 3'd3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid <= 1'b0;
    end else begin
      s0_valid <= accept && (state == LOAD_DATA);
    end
  end

  always_ff @(posedge clk) begin
    s0_write <= now_write;
    s0_first <= now_first;
    s0_up <= now_up;
    s0_shift <= now_shift;
    s0_prb_start <= first_of_prb;
    s0_column <= ColumnW'(ce_beat.column);
    s0_row <= RowW'(int'(ce_beat.beat) * BeatPorts);
    for (int port = 0; port < BeatPorts; port++) begin
      logic signed [SampleW:0] re;
      logic signed [SampleW:0] im;
      re = (SampleW + 1)'($signed(ce_beat.data[port][SampleW-1:0]));
      im = (SampleW + 1)'($signed(ce_beat.data[port][2*SampleW-1:SampleW]));
      if (ce_beat.job.dir) im = -im;
      if (ce_beat.zero) begin
        re = '0;
        im = '0;
      end
      s0_value[port][0] <= re;
      s0_value[port][1] <= im;
    end
  end

  logic p_valid;
  logic p_write;
  logic p_first;
  logic p_up;
  logic p_prb_start;
  logic [ShiftW-1:0] p_shift;
  logic [ColumnW-1:0] p_column;
  logic [RowW-1:0] p_row;
  logic [BeatPorts-1:0][1:0][ProductW-1:0] p_product;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_valid <= 1'b0;
    end else begin
      p_valid <= s0_valid;
    end
  end

  always_ff @(posedge clk) begin
    p_write <= s0_write;
    p_first <= s0_first;
    p_up <= s0_up;
    p_shift <= s0_shift;
    p_prb_start <= s0_prb_start;
    p_column <= s0_column;
    p_row <= s0_row;
    for (int port = 0; port < BeatPorts; port++) begin
      for (int part = 0; part < 2; part++) begin
        logic signed [ProductW-1:0] value;
        value = ProductW'($signed(s0_value[port][part]));
        p_product[port][part] <= three ? value * Third : value <<< 19;
      end
    end
  end

  // accumulate: stage 1 reads, aligns, adds and writes back in one cycle

  logic s1_valid;
  logic s1_write;
  logic s1_first;
  logic s1_up;
  logic s1_prb_start;
  logic [ShiftW-1:0] s1_shift;
  logic [ColumnW-1:0] s1_column;
  logic [RowW-1:0] s1_row;
  logic [BeatPorts-1:0][1:0][NewW-1:0] s1_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= p_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_write <= p_write;
    s1_first <= p_first;
    s1_up <= p_up;
    s1_shift <= p_shift;
    s1_prb_start <= p_prb_start;
    s1_column <= p_column;
    s1_row <= p_row;
    for (int port = 0; port < BeatPorts; port++) begin
      for (int part = 0; part < 2; part++) begin
        new_t scaled;
        scaled = new_t'(round_product(p_product[port][part]));
        s1_new[port][part] <= p_up ? scaled : round_new(scaled, p_shift);
      end
    end
  end

  logic [BeatPorts-1:0][2*QrW-1:0] sum_data;
  logic [QrW-1:0] sum_magnitude;
  logic [QrW-1:0] magnitude_or;

  always_comb begin
    sum_magnitude = '0;
    for (int port = 0; port < BeatPorts; port++) begin
      for (int part = 0; part < 2; part++) begin
        part_t old;
        part_t aligned;
        part_t total;
        old = s1_first ? '0 : entries[int'(s1_row)+port][s1_column][part*QrW+:QrW];
        aligned = s1_up ? round_acc(old, s1_shift) : old;
        total = aligned + part_t'($signed(s1_new[port][part]));
        sum_data[port][part*QrW+:QrW] = total;
        sum_magnitude |= total[QrW-1] ? QrW'(-total) : QrW'(total);
      end
    end
  end

  // magnitudes of the last writing PRB, which hold the final values
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      magnitude_or <= '0;
    end else if (s1_valid && s1_write) begin
      magnitude_or <= (s1_prb_start ? '0 : magnitude_or) | sum_magnitude;
    end
  end

  // normalization

  logic [BitW-1:0] h_bits;
  logic [BitW-1:0] sigma_bits;
  logic signed [ScaleW-1:0] h_top;
  logic signed [ScaleW-1:0] sigma_top;
  logic signed [ExpW-1:0] exponent;
  logic signed [ScaleW-1:0] h_shift;
  logic [QrW-1:0] sigma_work;
  logic signed [ScaleW-1:0] sigma_exp;

  assign sigma_exp = ScaleW'($signed(sigma_exp_code));

  always_ff @(posedge clk) begin
    if (state == LOAD_SETUP) begin
      unique case (setup_count)
        3'd3: begin
          h_bits <= bit_length(magnitude_or);
          sigma_bits <= bit_length(QrW'(sigma_mant));
        end
        3'd4: begin
          h_top <= ScaleW'(acc_exp) - ScaleW'(AccFraction) - ScaleW'(average_shift) + ScaleW'(h_bits);
          sigma_top <= sigma_exp + ScaleW'(sigma_bits);
        end
        3'd5: begin
          logic signed [ScaleW-1:0] top;
          logic signed [ScaleW-1:0] sigma_shift;
          if (h_bits != '0 && (sigma_bits == '0 || h_top >= sigma_top)) top = h_top;
          else if (sigma_bits != '0) top = sigma_top;
          else top = '0;
          exponent <= ExpW'(top);
          h_shift <= top - ScaleW'(acc_exp) + ScaleW'(AccFraction) + ScaleW'(average_shift)
                   - ScaleW'(WorkFraction);
          sigma_shift = top - sigma_exp - ScaleW'(WorkFraction);
          sigma_work <= scale_part(part_t'({1'b0, sigma_mant}), sigma_shift);
        end
        default: ;
      endcase
    end
  end

  // pass: column by column, one row of every bank per cycle

  logic [ColumnW-1:0] pass_column;
  logic [SlotW-1:0] pass_slot;
  logic pass_active;

  assign pass_active = (state == LOAD_PASS);
  assign pass_issue_done = pass_active && (pass_slot == SlotW'(Slots - 1))
      && (pass_column == ColumnW'(layers - 1'b1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_column <= '0;
      pass_slot   <= '0;
    end else if (state == LOAD_SETUP) begin
      pass_column <= '0;
      pass_slot   <= '0;
    end else if (pass_active) begin
      if (pass_slot == SlotW'(Slots - 1)) begin
        pass_slot   <= '0;
        pass_column <= pass_column + 1'b1;
      end else begin
        pass_slot <= pass_slot + 1'b1;
      end
    end
  end

  logic b_valid;
  logic b_first_slot;
  logic b_last_slot;
  logic b_last_column;
  logic [ColumnW-1:0] b_column;
  logic [SlotW-1:0] b_slot;
  logic [Banks-1:0][2*QrW-1:0] b_work;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else begin
      b_valid <= pass_active;
    end
  end

  always_ff @(posedge clk) begin
    b_first_slot <= (pass_slot == '0);
    b_last_slot <= (pass_slot == SlotW'(Slots - 1));
    b_last_column <= pass_issue_done;
    b_column <= pass_column;
    b_slot <= pass_slot;
    for (int bank = 0; bank < Banks; bank++) begin
      int row;
      row = int'(pass_slot) * Banks + bank;
      if (row < Ports) begin
        for (int part = 0; part < 2; part++) begin
          b_work[bank][part*QrW+:QrW] <=
              scale_part(entries[row][pass_column][part*QrW+:QrW], h_shift);
        end
      end else if (row - Ports == int'(pass_column)) begin
        b_work[bank] <= {QrW'(0), sigma_work};
      end else begin
        b_work[bank] <= '0;
      end
    end
  end

  // write port, shared by accumulation and pass

  always_comb begin
    write_valid = 1'b0;
    write_column = s1_column;
    write_row = s1_row;
    write_mask = '0;
    write_data = '0;
    for (int port = 0; port < BeatPorts; port++) begin
      write_mask[port] = 1'b1;
      write_data[port] = sum_data[port];
    end
    if (s1_valid) begin
      write_valid = s1_write;
    end else if (b_valid) begin
      write_valid = 1'b1;
      write_column = b_column;
      write_row = RowW'(int'(b_slot) * Banks);
      for (int offset = 0; offset < WriteW; offset++) begin
        write_mask[offset] = (offset < Banks);
        write_data[offset] = (offset < Banks) ? b_work[offset%Banks] : '0;
      end
    end
  end

  // column norms

  logic [Banks-1:0][2*QrW-1:0] bank_norm;
  logic [3:0] norm_valid;
  logic [2:0] norm_first_slot;
  logic [3:0] norm_last_slot;
  logic [3:0] norm_last_column;
  logic [3:0][ColumnW-1:0] norm_column;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_norm
    ilm_qr_norm2 u_norm2 (
        .clk  (clk),
        .value(b_work[bank]),
        .norm (bank_norm[bank])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid <= '0;
    end else begin
      norm_valid <= {norm_valid[2:0], b_valid};
    end
  end

  always_ff @(posedge clk) begin
    norm_first_slot <= {norm_first_slot[1:0], b_first_slot};
    norm_last_slot <= {norm_last_slot[2:0], b_last_slot};
    norm_last_column <= {norm_last_column[2:0], b_last_column};
    norm_column <= {norm_column[2:0], b_column};
  end

  logic [SumW-1:0] slot_sum;
  logic [NormW-1:0] column_norm;
  logic [NormW-1:0] best_norm;
  logic [ColumnW-1:0] best_column;

  // stage 2 of the norm pipeline sums the banks, stage 3 the slots
  always_ff @(posedge clk) begin
    logic [SumW-1:0] total;
    total = '0;
    for (int bank = 0; bank < Banks; bank++) total += SumW'(bank_norm[bank]);
    slot_sum <= total;
    if (norm_valid[2]) begin
      column_norm <= (norm_first_slot[2] ? '0 : column_norm) + NormW'(slot_sum);
    end
  end

  // least norm, ties to the lower column because columns arrive in order
  always_ff @(posedge clk) begin
    if (norm_valid[3] && norm_last_slot[3]) begin
      if (norm_column[3] == '0 || column_norm < best_norm) begin
        best_norm   <= column_norm;
        best_column <= norm_column[3];
      end
    end
  end

  logic finish;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish <= 1'b0;
    end else begin
      finish <= norm_valid[3] && norm_last_slot[3] && norm_last_column[3];
    end
  end

  assign pass_finished = finish;
  assign done = finish;
  assign done_job = job;
  assign done_layers = layers;
  assign done_exponent = exponent;
  assign done_sigma = sigma_work << 2;
  assign done_pivot = best_column;
  assign done_norm = best_norm;

`ifndef SYNTHESIS
  ilm_qr_load_header_first :
  assert property (@(posedge clk) disable iff (!rst_n) accept && state == LOAD_IDLE |-> ce_beat.header);
  ilm_qr_load_no_header_inside :
  assert property (@(posedge clk) disable iff (!rst_n) accept && state == LOAD_DATA |-> !ce_beat.header);
  ilm_qr_load_layers :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> ce_beat.job.layers >= 1 && int'(ce_beat.job.layers) <= Layers);
  ilm_qr_load_beat_range :
  assert property (@(posedge clk) disable iff (!rst_n) accept && state == LOAD_DATA
      |-> int'(ce_beat.column) < int'(layers) && int'(ce_beat.beat) < beats_per_vector(
      Cfg
  ));
  ilm_qr_load_prb_order :
  assert property (@(posedge clk) disable iff (!rst_n) accept && state == LOAD_DATA && first_of_prb
      |-> ce_beat.prb == prbs_seen[1:0]);
  ilm_qr_load_acc_bound :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid && s1_write |-> sum_magnitude <= QrW'(AccLimit));
  ilm_qr_load_prb_count :
  assert property (@(posedge clk) disable iff (!rst_n) accept && state == LOAD_DATA && ce_beat.last
      |-> prbs_seen + (first_of_prb ? 3'd1 : 3'd0) == ((prb_count == '0) ? 3'd1 : prb_count));
`endif

endmodule
