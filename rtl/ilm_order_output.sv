module ilm_order_output
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    localparam int unsigned Layers = Cfg.layers,
    localparam int unsigned Ports = Cfg.ports,
    localparam int unsigned Pairs = Layers / 2,
    localparam int unsigned Blocks = Ports / PortsPerBeat,
    localparam int unsigned RowW = $clog2(Layers),
    localparam int unsigned PairW = (Pairs > 1) ? $clog2(Pairs) : 1,
    localparam int unsigned BlockW = (Blocks > 1) ? $clog2(Blocks) : 1,
    localparam int unsigned RowExpW = 12,
    localparam int unsigned PhiW = 33,
    localparam int unsigned FWordW = 2 * PortsPerBeat * 2 * PhiW
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic                                                      in_valid,
    output logic                                                      in_ready,
    input  ilm_qr_header_t                                            in_header,
    input  logic           [Layers-1:0][    RowExpW-1:0]              in_row_exp,
    input  logic           [Layers-1:0][       PhiW-1:0]              in_row_bits,
    input  logic           [Layers-1:0]                               in_live,
    input  logic           [Layers-1:0][WeightMantW-1:0]              in_weight_mant,
    input  logic           [Layers-1:0][            5:0]              in_weight_shift,
    input  logic           [Layers-1:0][     Layers-1:0][2*CoefW-1:0] in_feedback,
    input  logic signed    [  ExpW-1:0]                               in_feedback_shift,

    output logic                    f_read,
    output logic [PairW+BlockW-1:0] f_read_addr,
    input  logic [      FWordW-1:0] f_read_data,

    output logic          ws_write_valid,
    input  logic          ws_write_ready,
    output ilm_ws_write_t ws_write,

    output logic [IncW-1:0] sat_inc
);

  localparam int unsigned FifoDepth = 4;
  localparam int unsigned CountW = $clog2(FifoDepth + 1);
  localparam int signed MaxRight = PhiW + 1;
  localparam int signed MaxLeft = CoefW;
  localparam int unsigned ShiftW = 7;
  localparam int unsigned WideW = PhiW + MaxLeft + 1;

  typedef enum logic [2:0] {
    OUT_IDLE,
    OUT_PREP,
    OUT_FILTER,
    OUT_FEEDBACK,
    OUT_RECORD
  } out_state_e;

  typedef logic signed [PhiW-1:0] phi_t;

  out_state_e                                                 state;

  logic           [ CountW-1:0]                               fifo_count;
  logic                                                       o1_valid;
  logic                                                       o2_valid;

  // job registers

  // the header travels whole between the sections, and only its job fields and perm are used here
  // verilator lint_off UNUSEDSIGNAL
  ilm_qr_header_t                                             hdr;
  // verilator lint_on UNUSEDSIGNAL
  logic signed    [RowExpW-1:0]                               row_exp        [Layers];
  logic           [   PhiW-1:0]                               row_bits       [Layers];
  logic           [ Layers-1:0]                               live;
  logic           [ Layers-1:0][WeightMantW-1:0]              weight_mant;
  logic           [ Layers-1:0][            5:0]              weight_shift;
  logic           [ Layers-1:0][     Layers-1:0][2*CoefW-1:0] feedback;
  logic signed    [   ExpW-1:0]                               feedback_shift;
  logic                                                       detect;

  assign detect   = hdr.job.mode == ILM_MODE_DF || hdr.job.mode == ILM_MODE_CHASE;

  // the last record words still read the job registers in o1 and o2
  assign in_ready = state == OUT_IDLE && !o1_valid && !o2_valid;

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      hdr <= in_header;
      live <= in_live;
      weight_mant <= in_weight_mant;
      weight_shift <= in_weight_shift;
      feedback <= in_feedback;
      feedback_shift <= in_feedback_shift;
      for (int row = 0; row < Layers; row++) begin
        row_exp[row]  <= in_row_exp[row];
        row_bits[row] <= in_row_bits[row];
      end
    end
  end

  // filter shift

  function automatic logic [5:0] msb_index(logic [PhiW-1:0] value);
    logic [5:0] index;
    index = '0;
    for (int pos = 0; pos < PhiW; pos++) begin
      if (value[pos]) begin
        index = 6'(pos);
      end
    end
    return index;
  endfunction

  logic                      shift_any;
  logic signed [RowExpW-1:0] shift_top;
  logic signed [   ExpW-1:0] shift_next;
  logic                      shift_clamp;

  always_comb begin
    logic signed [RowExpW-1:0] candidate;
    logic signed [RowExpW-1:0] raw;
    shift_any = 1'b0;
    shift_top = '0;
    for (int row = 0; row < Layers; row++) begin
      candidate = RowExpW'(msb_index(row_bits[row])) + row_exp[row];
      if (live[row] && row_bits[row] != '0 && (!shift_any || candidate > shift_top)) begin
        shift_any = 1'b1;
        shift_top = candidate;
      end
    end
    raw = shift_top - RowExpW'(7);
    shift_clamp = 1'b0;
    shift_next = ExpW'(raw);
    if (!shift_any) begin
      shift_next = '0;
    end else if (raw > RowExpW'(127)) begin
      shift_next  = ExpW'(127);
      shift_clamp = 1'b1;
    end else if (raw < -RowExpW'(128)) begin
      shift_next  = ExpW'(-128);
      shift_clamp = 1'b1;
    end
  end

  // per-row shift and source rows, fixed for the job

  logic signed [ExpW-1:0] filter_shift;
  logic signed [ShiftW-1:0] row_shift[Layers];
  logic [Layers-1:0] src_valid;
  logic [RowW-1:0] src_row[Layers];

  always_ff @(posedge clk) begin
    if (state == OUT_PREP) begin
      filter_shift <= shift_next;
      for (int row = 0; row < Layers; row++) begin
        logic signed [RowExpW-1:0] amount;
        amount = RowExpW'(shift_next) - RowExpW'(9) - row_exp[row];
        if (amount > RowExpW'(MaxRight)) begin
          row_shift[row] <= ShiftW'(MaxRight);
        end else if (amount < -RowExpW'(MaxLeft)) begin
          row_shift[row] <= -ShiftW'(MaxLeft);
        end else begin
          row_shift[row] <= ShiftW'(amount);
        end
      end
      for (int natural = 0; natural < Layers; natural++) begin
        src_valid[natural] <= 1'b0;
        src_row[natural]   <= '0;
        for (int row = Layers - 1; row >= 0; row--) begin
          if (LayerCntW'(row) < hdr.job.layers && hdr.perm[row] == LayerW'(natural)) begin
            src_valid[natural] <= 1'b1;
            src_row[natural]   <= RowW'(row);
          end
        end
      end
    end
  end

  // issue

  logic [RowW-1:0] issue_layer;
  logic [BlockW-1:0] issue_block;
  logic issue_record;
  logic issue_feedback;
  logic issue;

  assign issue = (state == OUT_FILTER || state == OUT_FEEDBACK || state == OUT_RECORD)
      && 32'(fifo_count) + 32'(o1_valid) + 32'(o2_valid) < FifoDepth;
  assign issue_record = state == OUT_RECORD;
  assign issue_feedback = state == OUT_FEEDBACK;
  assign f_read = issue && state == OUT_FILTER && src_valid[issue_layer];
  assign f_read_addr = {PairW'(src_row[issue_layer] >> 1), issue_block};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= OUT_IDLE;
      issue_layer <= '0;
      issue_block <= '0;
    end else begin
      case (state)
        OUT_IDLE: begin
          if (in_valid && in_ready) begin
            state <= OUT_PREP;
          end
        end
        OUT_PREP: begin
          state <= OUT_FILTER;
          issue_layer <= '0;
          issue_block <= '0;
        end
        OUT_FILTER: begin
          if (issue) begin
            if (32'(issue_block) == Blocks - 1) begin
              issue_block <= '0;
              issue_layer <= issue_layer + 1'b1;
              if (32'(issue_layer) == Layers - 1) begin
                state <= detect ? OUT_FEEDBACK : OUT_RECORD;
                issue_layer <= '0;
              end
            end else begin
              issue_block <= issue_block + 1'b1;
            end
          end
        end
        OUT_FEEDBACK: begin
          if (issue) begin
            issue_layer <= issue_layer + 1'b1;
            if (32'(issue_layer) == Layers - 1) begin
              state <= OUT_RECORD;
              issue_layer <= '0;
            end
          end
        end
        OUT_RECORD: begin
          if (issue) begin
            issue_layer <= issue_layer + 1'b1;
            if (issue_layer == RowW'(WsRecordWords - 1)) begin
              state <= OUT_IDLE;
            end
          end
        end
        default: state <= OUT_IDLE;
      endcase
    end
  end

  // rounding add

  logic                     o1_record;
  logic                     o1_feedback;
  logic        [  RowW-1:0] o1_layer;
  logic        [BlockW-1:0] o1_block;
  logic                     o1_zero;
  logic signed [ShiftW-1:0] o1_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      o1_valid <= 1'b0;
      o2_valid <= 1'b0;
    end else begin
      o1_valid <= issue;
      o2_valid <= o1_valid;
    end
  end

  always_ff @(posedge clk) begin
    o1_record <= issue_record;
    o1_feedback <= issue_feedback;
    o1_layer <= issue_layer;
    o1_block <= issue_block;
    o1_zero <= !src_valid[issue_layer] || !live[src_row[issue_layer]];
    o1_shift <= row_shift[src_row[issue_layer]];
  end

  logic signed [    PhiW:0] o2_sum      [2*PortsPerBeat];
  logic                     o2_record;
  logic                     o2_feedback;
  logic        [  RowW-1:0] o2_layer;
  logic        [BlockW-1:0] o2_block;
  logic                     o2_zero;
  logic signed [ShiftW-1:0] o2_shift;

  always_ff @(posedge clk) begin
    logic [PortsPerBeat*2*PhiW-1:0] half_word;
    half_word = f_read_data[src_row[o1_layer][0]*PortsPerBeat*2*PhiW+:PortsPerBeat*2*PhiW];
    for (int part = 0; part < 2 * PortsPerBeat; part++) begin
      phi_t value;
      value = half_word[part*PhiW+:PhiW];
      if (o1_shift >= 1) begin
        o2_sum[part] <= (PhiW + 1)'(value) + ((PhiW + 1)'(1) <<< (o1_shift - 1));
      end else begin
        o2_sum[part] <= (PhiW + 1)'(value);
      end
    end
    o2_record <= o1_record;
    o2_feedback <= o1_feedback;
    o2_layer <= o1_layer;
    o2_block <= o1_block;
    o2_zero <= o1_zero;
    o2_shift <= o1_shift;
  end

  // shift, saturate and pack

  logic [WordW-1:0] coef_word;
  logic [      4:0] coef_sat;

  always_comb begin
    coef_word = '0;
    coef_sat  = '0;
    for (int part = 0; part < 2 * PortsPerBeat; part++) begin
      logic signed [WideW-1:0] wide;
      logic signed [CoefW-1:0] coef;
      if (o2_shift >= 1) begin
        wide = WideW'(o2_sum[part] >>> o2_shift);
      end else begin
        wide = WideW'(o2_sum[part]) <<< (-o2_shift);
      end
      if (&wide[WideW-1:CoefW-1] || ~|wide[WideW-1:CoefW-1]) begin
        coef = CoefW'(wide);
      end else begin
        coef = {wide[WideW-1], {(CoefW - 1) {!wide[WideW-1]}}};
        coef_sat = coef_sat + 1'b1;
      end
      coef_word[part*CoefW+:CoefW] = o2_zero ? '0 : coef;
    end
    if (o2_zero) begin
      coef_sat = '0;
    end
  end

  logic [WordW-1:0] layer_word;
  ilm_group_rec_t group_word;

  always_comb begin
    layer_word = '0;
    for (int natural = 0; natural < Layers; natural++) begin
      ilm_layer_rec_t record;
      record = '0;
      if (src_valid[natural]) begin
        record.weight_mant = weight_mant[src_row[natural]];
        record.weight_shift = weight_shift[src_row[natural]];
        record.ue = hdr.job.layer_ue[natural];
        record.mod_code = hdr.job.layer_code[natural];
      end
      layer_word[natural*$bits(ilm_layer_rec_t)+:$bits(ilm_layer_rec_t)] = record;
    end
    group_word = '0;
    group_word.valid = 1'b1;
    group_word.filter_shift = filter_shift;
    group_word.mode = detect ? hdr.job.mode : ILM_MODE_LMMSE;
    group_word.layers = hdr.job.layers;
    group_word.list_size = hdr.job.list_size;
    group_word.list_layer = detect ? hdr.perm[0] : '0;
    group_word.perm = hdr.perm;
    group_word.feedback_shift = detect ? feedback_shift : '0;
  end

  logic [WordW-1:0] feedback_word;

  always_comb begin
    feedback_word = '0;
    for (int term = 0; term < Layers; term++) begin
      feedback_word[term*2*CoefW+:2*CoefW] = feedback[o2_layer][term];
    end
  end

  ilm_ws_write_t push_data;

  always_comb begin
    push_data.seq   = hdr.job.seq;
    push_data.group = hdr.job.group;
    push_data.last  = o2_record && o2_layer == RowW'(WsRecordWords - 1);
    if (o2_record) begin
      push_data.word = 7'(ws_record_base(Cfg)) + 7'(o2_layer);
      push_data.data = (o2_layer == '0) ? layer_word : WordW'(group_word);
    end else if (o2_feedback) begin
      push_data.word = 7'(ws_feedback_base(Cfg)) + 7'(o2_layer);
      push_data.data = feedback_word;
    end else begin
      push_data.word = 7'(32'(o2_layer) * Blocks + 32'(o2_block));
      push_data.data = coef_word;
    end
  end

  logic push_ready;

  ilm_fifo #(
      .T    (ilm_ws_write_t),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(o2_valid),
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
      sat_inc <= ((o2_valid && !o2_record && !o2_feedback) ? IncW'(coef_sat) : '0)
          + ((state == OUT_PREP && shift_clamp) ? IncW'(1) : '0);
    end
  end

`ifndef SYNTHESIS
  ilm_order_output_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) o2_valid |-> push_ready);
  ilm_order_output_write_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ws_write_valid && !ws_write_ready |=> ws_write_valid && $stable(
      ws_write
  ));
  ilm_order_output_issue_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(fifo_count) + 32'(o1_valid) + 32'(o2_valid) <= FifoDepth);
`endif

endmodule
