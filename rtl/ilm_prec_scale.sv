module ilm_prec_scale
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter type WsWriteT,
    parameter type PrecJobT,
    parameter type DlRecT,
    parameter int unsigned Slots = 2,
    parameter int unsigned SatIncW = IncW,
    localparam int unsigned Ports = Cfg.ports,
    localparam int unsigned Layers = Cfg.layers,
    localparam int unsigned ColW = (Layers > 1) ? $clog2(Layers) : 1,
    localparam int unsigned LayerW = layer_w(Cfg),
    localparam int unsigned LayerCntW = layer_cnt_w(Cfg),
    localparam int unsigned Entries = ws_entries(Cfg),
    localparam int unsigned Blocks = Ports / Entries,
    localparam int unsigned BlockW = (Blocks > 1) ? $clog2(Blocks) : 1,
    localparam int unsigned SlotW = (Slots > 1) ? $clog2(Slots) : 1,
    localparam int unsigned EntryW = 64
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic                      job_valid,
    output logic                      job_ready,
    input  PrecJobT                   job_in,
    input  logic    [      SlotW-1:0] job_slot,
    input  logic    [PowerLimitW-1:0] power_limit,

    output logic [  SlotW-1:0]             read_bank,
    output logic [   ColW-1:0]             read_column,
    output logic [ BlockW-1:0]             read_block,
    input  logic [Entries-1:0][EntryW-1:0] read_data,

    output logic           rsqrt_req_valid,
    input  logic           rsqrt_req_ready,
    output ilm_rsqrt_req_t rsqrt_req,
    input  logic           rsqrt_rsp_valid,
    // one request at a time, so the tag is not needed
    // verilator lint_off UNUSEDSIGNAL
    input  ilm_rsqrt_rsp_t rsqrt_rsp,
    // verilator lint_on UNUSEDSIGNAL

    output logic    ws_write_valid,
    input  logic    ws_write_ready,
    output WsWriteT ws_write,

    output logic [SatIncW-1:0] sat_inc
);

  localparam int unsigned XW = 32;
  localparam int unsigned TW = 26;
  // exact port powers take one more bit at 16 layers
  localparam int unsigned PowerW = max2(55, 52 + $clog2(Layers));
  localparam int unsigned RoundW = 41;
  localparam int unsigned LimitLeftMax = 56;
  localparam int unsigned LimitScaledW = PowerLimitW + LimitLeftMax;
  localparam int unsigned BetaW = 25;
  localparam int unsigned CoefScaleW = 29;
  localparam int unsigned ExpoW = 12;
  localparam int unsigned SAW = 42;
  localparam int unsigned SBW = 26;
  localparam int unsigned SPW = SAW + SBW;
  localparam int unsigned FifoDepth = 8;
  localparam int unsigned CountW = $clog2(FifoDepth + 1);
  localparam int unsigned PipeDepth = 5;
  localparam int unsigned WsWordW = ws_word_w(Cfg);
  localparam int unsigned SatW = $clog2(2 * Entries + 1);

  typedef logic signed [ExpoW-1:0] expo_t;

  typedef enum logic [3:0] {
    SC_IDLE,
    SC_PREP,
    SC_POWER,
    SC_POWER_DRAIN,
    SC_MAX,
    SC_TEST,
    SC_ROUND,
    SC_LOAD_MUL,
    SC_RSQRT,
    SC_BETA_MUL,
    SC_BETA,
    SC_CHECK,
    SC_X_MUL,
    SC_SHIFT,
    SC_WRITE,
    SC_RECORD
  } scale_state_e;

  scale_state_e state;
  logic [PipeDepth-1:0] pipe_valid;
  // the buffer number comes on job_slot, so the job's bank field is left unread
  // verilator lint_off UNUSEDSIGNAL
  PrecJobT job;
  // verilator lint_on UNUSEDSIGNAL
  logic [SlotW-1:0] slot;
  logic [PowerLimitW-1:0] limit;

  // job constants

  logic [Layers-1:0] src_valid;
  logic [ColW-1:0] src_column[Layers];
  logic [4:0] gain[Layers];
  logic [3:0] z_shift;
  expo_t d_expo;

  function automatic logic [5:0] bitlen32(logic [XW-1:0] value);
    logic [5:0] length;
    length = '0;
    for (int position = 0; position < XW; position++) begin
      if (value[position]) length = 6'(position + 1);
    end
    return length;
  endfunction

  function automatic logic [6:0] bitlen_wide(logic [SPW-1:0] value);
    logic [6:0] length;
    length = '0;
    for (int position = 0; position < SPW; position++) begin
      if (value[position]) length = 7'(position + 1);
    end
    return length;
  endfunction

  // the tail of the previous job still reads the job registers
  assign job_ready = state == SC_IDLE && pipe_valid == '0;

  always_ff @(posedge clk) begin
    if (job_valid && job_ready) begin
      job   <= job_in;
      slot  <= job_slot;
      limit <= power_limit;
    end
    if (state == SC_PREP) begin
      logic [5:0] length;
      length = bitlen32(job.omega_or);
      z_shift <= (length > 6'd21) ? 4'(length - 6'd21) : '0;
      d_expo <= ((length > 6'd21) ? expo_t'(length) - expo_t'(21) : '0) + expo_t'(job.lambda)
          - expo_t'(35) - expo_t'(job.exponent);
      for (int natural = 0; natural < Layers; natural++) begin
        src_valid[natural] <= 1'b0;
        src_column[natural] <= '0;
        gain[natural] <= 5'd16 - 5'(job.job.layer_code[natural]);
        for (int column = Layers - 1; column >= 0; column--) begin
          if (LayerCntW'(column) < job.job.layers && job.perm[column] == LayerW'(natural)) begin
            src_valid[natural]  <= 1'b1;
            src_column[natural] <= ColW'(column);
          end
        end
      end
    end
  end

  // pass counters, shared by the power and write passes

  logic [ColW-1:0] pass_layer;
  logic [BlockW-1:0] pass_block;
  logic pass_issue;
  logic pass_end;
  logic [CountW-1:0] fifo_count;
  localparam int unsigned ScanW = $clog2(Blocks + 3);

  logic [ScanW-1:0] scan_count;
  logic [2:0] wait_count;

  assign pass_end = 32'(pass_layer) == Layers - 1 && 32'(pass_block) == Blocks - 1;

  always_comb begin
    int unsigned in_flight;
    in_flight = int'(fifo_count);
    for (int stage = 0; stage < PipeDepth; stage++) in_flight += int'(pipe_valid[stage]);
    case (state)
      SC_POWER: pass_issue = 1'b1;
      SC_WRITE, SC_RECORD: pass_issue = in_flight < FifoDepth;
      default: pass_issue = 1'b0;
    endcase
  end

  assign read_bank   = slot;
  assign read_column = src_column[pass_layer];
  assign read_block  = pass_block;

  // beta, scalar steps

  logic [PowerW-1:0] power_max;
  logic [TW-1:0] column_max;
  logic scaled;
  logic [5:0] round_shift;
  logic [RoundW-1:0] power_round;
  logic [SAW-1:0] scalar_a;
  logic [SBW-1:0] scalar_b;
  logic signed [SPW-1:0] scalar_p;
  logic [QrW-1:0] rsqrt_mant;
  logic signed [ExpW-1:0] rsqrt_exp;
  logic [BetaW-1:0] beta_mant;
  expo_t f_expo;
  logic signed [ExpW-1:0] shift_w;
  expo_t coef_shift;
  logic [CoefScaleW-1:0] coef_scale[Layers];

  ilm_prec_mult #(
      .AW(SAW),
      .BW(SBW)
  ) u_scalar (
      .clk(clk),
      .a  ($signed(scalar_a)),
      .b  ($signed(scalar_b)),
      .p  (scalar_p)
  );

  always_comb begin
    scalar_a = '0;
    scalar_b = '0;
    case (state)
      SC_LOAD_MUL, SC_RSQRT: begin
        scalar_a = SAW'(power_round);
        scalar_b = SBW'(limit);
      end
      SC_BETA_MUL: begin
        scalar_a = SAW'(rsqrt_mant);
        scalar_b = SBW'(limit);
      end
      SC_X_MUL: begin
        scalar_a = SAW'(column_max);
        scalar_b = SBW'(beta_mant);
      end
      default: ;
    endcase
  end

  logic [6:0] power_length;
  logic [4:0] round_even;
  expo_t limit_shift;
  logic [LimitScaledW-1:0] limit_scaled;

  always_comb begin
    power_length = '0;
    for (int position = 0; position < PowerW; position++) begin
      if (power_max[position]) power_length = 7'(position + 1);
    end
    round_even  = (power_length > 7'd40) ? 5'((power_length - 7'd39) & ~7'd1) : '0;
    // floor(PL * 2^-(2D+16)), which exceeds any power once shifted left by 56 bits
    limit_shift = -(expo_t'(2) * d_expo + expo_t'(16));
    if (limit_shift >= expo_t'(LimitLeftMax)) begin
      limit_scaled = (limit == '0) ? '0 : {1'b1, (LimitScaledW - 1)'(0)};
    end else if (limit_shift >= 0) begin
      limit_scaled = LimitScaledW'(limit) << limit_shift;
    end else if (limit_shift > -expo_t'(PowerLimitW + 1)) begin
      limit_scaled = LimitScaledW'(limit) >> (-limit_shift);
    end else begin
      limit_scaled = '0;
    end
  end

  // precoder shift. The coefficient shift is held within [-18, 56], which gives the same coefficients.
  logic signed [ExpW-1:0] shift_next;
  expo_t coef_shift_next;
  logic shift_clamp;

  always_comb begin
    logic [6:0] length;
    expo_t raw;
    expo_t amount;
    length = bitlen_wide(SPW'(scalar_p));
    raw = expo_t'(length) + f_expo;
    shift_clamp = 1'b0;
    if (raw > expo_t'(127)) begin
      shift_next  = ExpW'(127);
      shift_clamp = 1'b1;
    end else if (raw < -expo_t'(128)) begin
      shift_next  = ExpW'(-128);
      shift_clamp = 1'b1;
    end else begin
      shift_next = ExpW'(raw);
    end
    amount = expo_t'(shift_next) - expo_t'(17) - f_expo;
    if (length == '0) begin
      shift_next = '0;
      shift_clamp = 1'b0;
      amount = '0;
    end
    if (amount > expo_t'(56)) begin
      coef_shift_next = expo_t'(56);
    end else if (amount < -expo_t'(18)) begin
      coef_shift_next = -expo_t'(18);
    end else begin
      coef_shift_next = amount;
    end
  end

  logic rsqrt_sent;

  assign rsqrt_req_valid = state == SC_RSQRT && !rsqrt_sent;
  assign rsqrt_req.value = RsqrtInW'(scalar_p);
  assign rsqrt_req.tag   = '0;

  always_ff @(posedge clk) begin
    case (state)
      SC_TEST: begin
        scaled <= LimitScaledW'(power_max) > limit_scaled;
        round_shift <= 6'(round_even);
      end
      SC_ROUND: begin
        if (round_shift == '0) begin
          power_round <= RoundW'(power_max);
        end else begin
          power_round <= RoundW'(((PowerW + 1)'(power_max) + ((PowerW + 1)'(1) << (round_shift - 1'b1)))
              >> round_shift);
        end
      end
      SC_RSQRT: begin
        if (rsqrt_rsp_valid) begin
          rsqrt_mant <= rsqrt_rsp.mant;
          rsqrt_exp  <= rsqrt_rsp.exponent;
        end
      end
      SC_BETA: begin
        logic [6:0] length;
        logic [4:0] excess;
        length = bitlen_wide(SPW'(scalar_p));
        excess = (length > 7'd24) ? 5'(length - 7'd24) : '0;
        if (excess == '0) begin
          beta_mant <= BetaW'(scalar_p);
        end else begin
          beta_mant <= BetaW'((SPW'(scalar_p) + (SPW'(1) << (excess - 1'b1))) >> excess);
        end
        f_expo <= expo_t'(excess) + expo_t'(rsqrt_exp) - expo_t'(31) - expo_t'(round_shift[5:1]);
      end
      SC_CHECK: begin
        expo_t excess;
        logic  replace;
        excess = f_expo - d_expo;
        if (beta_mant == '0) begin
          replace = 1'b0;
        end else if (excess >= 0) begin
          replace = 1'b1;
        end else if (excess < -expo_t'(BetaW)) begin
          replace = 1'b0;
        end else begin
          replace = 32'(beta_mant) > (32'(1) << (-excess));
        end
        if (!scaled || replace) begin
          beta_mant <= BetaW'(1 << 23);
          f_expo <= d_expo - expo_t'(23);
        end
      end
      SC_SHIFT: begin
        shift_w <= shift_next;
        coef_shift <= coef_shift_next;
        for (int natural = 0; natural < Layers; natural++) begin
          coef_scale[natural] <= CoefScaleW'(gain[natural]) * CoefScaleW'(beta_mant);
        end
      end
      default: ;
    endcase
  end

  // control

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= SC_IDLE;
      pass_layer <= '0;
      pass_block <= '0;
      scan_count <= '0;
      wait_count <= '0;
      rsqrt_sent <= 1'b0;
    end else begin
      case (state)
        SC_IDLE: begin
          if (job_valid && job_ready) begin
            state <= SC_PREP;
          end
        end
        SC_PREP: begin
          pass_layer <= '0;
          pass_block <= '0;
          state <= job.singular ? SC_SHIFT : SC_POWER;
        end
        SC_POWER, SC_WRITE: begin
          if (pass_issue) begin
            if (32'(pass_block) == Blocks - 1) begin
              pass_block <= '0;
              pass_layer <= pass_layer + 1'b1;
            end else begin
              pass_block <= pass_block + 1'b1;
            end
            if (pass_end) begin
              state <= (state == SC_POWER) ? SC_POWER_DRAIN : SC_RECORD;
              pass_layer <= '0;
            end
          end
        end
        SC_POWER_DRAIN: begin
          if (pipe_valid == '0) begin
            state <= SC_MAX;
            scan_count <= '0;
          end
        end
        SC_MAX: begin
          scan_count <= scan_count + 1'b1;
          if (32'(scan_count) == Blocks + 1) begin
            state <= SC_TEST;
          end
        end
        SC_TEST: state <= SC_ROUND;
        SC_ROUND: begin
          state <= scaled ? SC_LOAD_MUL : SC_CHECK;
          wait_count <= '0;
        end
        SC_LOAD_MUL: begin
          wait_count <= wait_count + 1'b1;
          if (wait_count == 3'd2) begin
            state <= SC_RSQRT;
            rsqrt_sent <= 1'b0;
          end
        end
        SC_RSQRT: begin
          if (rsqrt_req_valid && rsqrt_req_ready) begin
            rsqrt_sent <= 1'b1;
          end
          if (rsqrt_rsp_valid) begin
            state <= SC_BETA_MUL;
            wait_count <= '0;
          end
        end
        SC_BETA_MUL: begin
          wait_count <= wait_count + 1'b1;
          if (wait_count == 3'd2) begin
            state <= SC_BETA;
          end
        end
        SC_BETA: state <= SC_CHECK;
        SC_CHECK: begin
          state <= SC_X_MUL;
          wait_count <= '0;
        end
        SC_X_MUL: begin
          wait_count <= wait_count + 1'b1;
          if (wait_count == 3'd2) begin
            state <= SC_SHIFT;
          end
        end
        SC_SHIFT: begin
          state <= SC_WRITE;
          pass_layer <= '0;
          pass_block <= '0;
        end
        SC_RECORD: begin
          if (pass_issue) begin
            state <= SC_IDLE;
          end
        end
        default: state <= SC_IDLE;
      endcase
    end
  end

  // power and write passes

  logic               push_valid;
  logic               push_ready;
  logic               push_record;
  logic [   ColW-1:0] push_layer;
  logic [ BlockW-1:0] push_block;
  logic [WsWordW-1:0] push_word;
  logic [   SatW-1:0] push_sat;

  ilm_prec_pass #(
      .Cfg   (Cfg),
      .PowerW(PowerW)
  ) u_pass (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (state == SC_PREP),
      .issue       (pass_issue),
      .issue_write (state == SC_WRITE || state == SC_RECORD),
      .issue_record(state == SC_RECORD),
      .issue_live  (src_valid[pass_layer] && !job.singular),
      .issue_layer (pass_layer),
      .issue_block (pass_block),
      .issue_gain  (gain[pass_layer]),
      .issue_scale (coef_scale[pass_layer]),
      .z_shift     (z_shift),
      .coef_shift  (coef_shift),
      .read_data   (read_data),
      .scan        (state == SC_MAX && 32'(scan_count) < Blocks),
      .scan_block  (BlockW'(scan_count)),
      .power_max   (power_max),
      .column_max  (column_max),
      .pipe_valid  (pipe_valid),
      .push_valid  (push_valid),
      .push_record (push_record),
      .push_layer  (push_layer),
      .push_block  (push_block),
      .push_word   (push_word),
      .push_sat    (push_sat)
  );

  DlRecT record;

  always_comb begin
    record = '0;
    record.valid = 1'b1;
    record.precoder_shift = shift_w;
    record.layers = job.job.layers;
  end

  WsWriteT push_data;

  always_comb begin
    push_data.seq   = job.job.seq;
    push_data.group = job.job.group;
    push_data.last  = push_record;
    if (push_record) begin
      push_data.word = 7'(ws_dl_record_word(Cfg));
      push_data.data = WsWordW'(record);
    end else begin
      push_data.word = 7'(ws_precoder_base(Cfg) + 32'(push_layer) * Blocks + 32'(push_block));
      push_data.data = push_word;
    end
  end

  ilm_fifo #(
      .T    (WsWriteT),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (ws_write_valid),
      .pop_ready (ws_write_ready),
      .pop_data  (ws_write),
      .count     (fifo_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_inc <= '0;
    end else begin
      sat_inc <= ((push_valid && !push_record) ? SatIncW'(push_sat) : '0)
          + ((state == SC_SHIFT && shift_clamp) ? SatIncW'(1) : '0);
    end
  end

`ifndef SYNTHESIS
  ilm_prec_scale_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> push_ready);
  ilm_prec_scale_write_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ws_write_valid && !ws_write_ready |=> ws_write_valid && $stable(
      ws_write
  ));
  ilm_prec_scale_rsqrt_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsqrt_rsp_valid |-> state == SC_RSQRT && rsqrt_sent);
  ilm_prec_scale_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid && job_ready |-> pipe_valid == '0);
`endif

endmodule
