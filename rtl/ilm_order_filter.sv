module ilm_order_filter
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter int unsigned PoolAW = 32,
    parameter int unsigned PoolBW = 26,
    localparam int unsigned Layers = Cfg.layers,
    localparam int unsigned PoolPW = PoolAW + PoolBW + 1,
    localparam int unsigned Ports = Cfg.ports,
    localparam int unsigned Pairs = Layers / 2,
    localparam int unsigned Blocks = Ports / PortsPerBeat,
    localparam int unsigned PortW = $clog2(Ports),
    localparam int unsigned PairW = (Pairs > 1) ? $clog2(Pairs) : 1,
    localparam int unsigned BlockW = (Blocks > 1) ? $clog2(Blocks) : 1,
    localparam int unsigned GainW = 25,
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
    input  logic           [Layers-1:0][     Layers-1:0][  2*QrW-1:0] in_tau,
    input  logic           [Layers-1:0][      GainW-1:0]              in_gain,
    input  logic           [Layers-1:0][    RowExpW-1:0]              in_row_exp,
    input  logic           [Layers-1:0]                               in_live,
    input  logic           [Layers-1:0][WeightMantW-1:0]              in_weight_mant,
    input  logic           [Layers-1:0][            5:0]              in_weight_shift,
    input  logic           [Layers-1:0][     Layers-1:0][2*CoefW-1:0] in_feedback,
    input  logic signed    [  ExpW-1:0]                               in_feedback_shift,

    output logic                    q_read,
    output logic [       PortW-1:0] q_read_port,
    input  logic [Layers*2*QrW-1:0] q_read_data,
    output logic                    q_release,

    output logic                            pool_req_valid,
    input  logic                            pool_req_ready,
    output logic [2*Layers-1:0][PoolAW-1:0] pool_a_re,
    output logic [2*Layers-1:0][PoolAW-1:0] pool_a_im,
    output logic [2*Layers-1:0][PoolBW-1:0] pool_b_re,
    output logic [2*Layers-1:0][PoolBW-1:0] pool_b_im,
    input  logic [2*Layers-1:0][PoolPW-1:0] pool_rsp_re,
    input  logic [2*Layers-1:0][PoolPW-1:0] pool_rsp_im,

    output logic                    f_write,
    output logic [PairW+BlockW-1:0] f_write_addr,
    output logic [      FWordW-1:0] f_write_data,

    output logic                                                      out_valid,
    input  logic                                                      out_ready,
    output ilm_qr_header_t                                            out_header,
    output logic           [Layers-1:0][    RowExpW-1:0]              out_row_exp,
    output logic           [Layers-1:0][       PhiW-1:0]              out_row_bits,
    output logic           [Layers-1:0]                               out_live,
    output logic           [Layers-1:0][WeightMantW-1:0]              out_weight_mant,
    output logic           [Layers-1:0][            5:0]              out_weight_shift,
    output logic           [Layers-1:0][     Layers-1:0][2*CoefW-1:0] out_feedback,
    output logic signed    [  ExpW-1:0]                               out_feedback_shift
);

  localparam int unsigned TreeLevels = (Layers > 1) ? $clog2(Layers) : 1;
  localparam int unsigned ProdW = 2 * QrW;
  localparam int unsigned AccW = ProdW + 1 + TreeLevels;
  localparam int unsigned VW = AccW - 23;
  localparam int unsigned ScaledW = VW + GainW;
  // three pool stages after the grant, tree, v, two multiply, phi
  localparam int unsigned PhiStage = 3 + TreeLevels + 1 + 2 + 1;
  localparam int unsigned Lat = PhiStage + 1;

  typedef enum logic [1:0] {
    FLT_IDLE,
    FLT_RUN,
    FLT_DRAIN,
    FLT_HAND
  } flt_state_e;

  typedef logic signed [QrW-1:0] qword_t;

  flt_state_e state;

  // job registers

  ilm_qr_header_t hdr;
  qword_t tau_re[Layers][Layers];
  qword_t tau_im[Layers][Layers];
  logic [GainW-1:0] gain[Layers];
  logic [Layers-1:0][RowExpW-1:0] row_exp;
  logic [Layers-1:0][Layers-1:0][2*CoefW-1:0] feedback;
  logic signed [ExpW-1:0] feedback_shift;
  logic [Layers-1:0] live;
  logic [Layers-1:0][WeightMantW-1:0] weight_mant;
  logic [Layers-1:0][5:0] weight_shift;
  logic [Layers-1:0][PhiW-1:0] row_bits;

  assign in_ready = state == FLT_IDLE;

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      hdr <= in_header;
      row_exp <= in_row_exp;
      feedback <= in_feedback;
      feedback_shift <= in_feedback_shift;
      live <= in_live;
      weight_mant <= in_weight_mant;
      weight_shift <= in_weight_shift;
      for (int row = 0; row < Layers; row++) begin
        gain[row] <= in_gain[row];
        for (int col = 0; col < Layers; col++) begin
          tau_re[row][col] <= in_tau[row][col][QrW-1:0];
          tau_im[row][col] <= in_tau[row][col][2*QrW-1:QrW];
        end
      end
    end
  end

  // reads, one port of one row pair per cycle

  // A read whose request is not granted at once is held, and no further read is made until the
  // held request goes, so the RAM output is never needed for more than one cycle.
  logic [       PairW-1:0] pair;
  logic [       PortW-1:0] port;
  logic                    read_last;
  logic                    fresh;
  logic [       PairW-1:0] fresh_pair;
  logic [       PortW-1:0] fresh_port;
  logic                    held;
  logic [       PairW-1:0] held_pair;
  logic [       PortW-1:0] held_port;
  logic [Layers*2*QrW-1:0] held_data;
  logic                    grant;
  logic [       PairW-1:0] req_pair;
  logic [       PortW-1:0] req_port;
  logic [Layers*2*QrW-1:0] req_data;

  assign read_last = pair == PairW'(Pairs - 1) && port == PortW'(Ports - 1);
  assign pool_req_valid = fresh || held;
  assign grant = pool_req_valid && pool_req_ready;
  assign q_read = state == FLT_RUN && (!pool_req_valid || pool_req_ready);
  assign q_read_port = port;
  assign req_pair = held ? held_pair : fresh_pair;
  assign req_port = held ? held_port : fresh_port;
  assign req_data = held ? held_data : q_read_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh <= 1'b0;
      held  <= 1'b0;
    end else begin
      fresh <= q_read;
      held  <= pool_req_valid && !pool_req_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (q_read) begin
      fresh_pair <= pair;
      fresh_port <= port;
    end
    if (fresh && !pool_req_ready) begin
      held_pair <= fresh_pair;
      held_port <= fresh_port;
      held_data <= q_read_data;
    end
  end

  logic [  Lat-1:0] pipe_valid;
  logic [PairW-1:0] pipe_pair  [Lat];
  logic [PortW-1:0] pipe_port  [Lat];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid <= '0;
    end else begin
      pipe_valid <= {pipe_valid[Lat-2:0], grant};
    end
  end

  always_ff @(posedge clk) begin
    pipe_pair[0] <= req_pair;
    pipe_port[0] <= req_port;
    for (int stage = 1; stage < Lat; stage++) begin
      pipe_pair[stage] <= pipe_pair[stage-1];
      pipe_port[stage] <= pipe_port[stage-1];
    end
  end

  // tau * conj(q), two rows of tau against one port of Q1

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      for (int col = 0; col < Layers; col++) begin
        pool_a_re[half*Layers+col] = PoolAW'(tau_re[2*req_pair+half][col]);
        pool_a_im[half*Layers+col] = PoolAW'(tau_im[2*req_pair+half][col]);
        pool_b_re[half*Layers+col] = PoolBW'($signed(req_data[2*QrW*col+:QrW]));
        pool_b_im[half*Layers+col] = PoolBW'($signed(req_data[2*QrW*col+QrW+:QrW]));
      end
    end
  end

  // combine and sum over columns

  logic signed [AccW-1:0] tree_re[2][TreeLevels+1][Layers];
  logic signed [AccW-1:0] tree_im[2][TreeLevels+1][Layers];

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      for (int col = 0; col < Layers; col++) begin
        tree_re[half][0][col] = AccW'($signed(pool_rsp_re[half*Layers+col]));
        tree_im[half][0][col] = AccW'($signed(pool_rsp_im[half*Layers+col]));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int half = 0; half < 2; half++) begin
      for (int level = 1; level <= TreeLevels; level++) begin
        for (int node = 0; node < Layers; node++) begin
          if (2 * node + 1 < (Layers >> (level - 1))) begin
            tree_re[half][level][node] <= tree_re[half][level-1][2*node] + tree_re[half][level-1][2*node+1];
            tree_im[half][level][node] <= tree_im[half][level-1][2*node] + tree_im[half][level-1][2*node+1];
          end else if (2 * node < (Layers >> (level - 1))) begin
            tree_re[half][level][node] <= tree_re[half][level-1][2*node];
            tree_im[half][level][node] <= tree_im[half][level-1][2*node];
          end else begin
            tree_re[half][level][node] <= '0;
            tree_im[half][level][node] <= '0;
          end
        end
      end
    end
  end

  // v = rnd(acc, 23), then the row gain

  logic signed [VW-1:0] v_re[2];
  logic signed [VW-1:0] v_im[2];
  logic [GainW-1:0] v_gain[2];
  logic [ScaledW-1:0] scaled_re[2];
  logic [ScaledW-1:0] scaled_im[2];

  always_ff @(posedge clk) begin
    for (int half = 0; half < 2; half++) begin
      v_re[half]   <= VW'((tree_re[half][TreeLevels][0] + AccW'(1 << 22)) >>> 23);
      v_im[half]   <= VW'((tree_im[half][TreeLevels][0] + AccW'(1 << 22)) >>> 23);
      v_gain[half] <= gain[2*pipe_pair[PhiStage-4]+half];
    end
  end

  for (genvar half = 0; half < 2; half++) begin : g_gain
    ilm_order_mult #(
        .AW(VW),
        .BW(GainW),
        .BSigned(1'b0)
    ) u_gain_re (
        .clk(clk),
        .a  (v_re[half]),
        .b  (v_gain[half]),
        .p  (scaled_re[half])
    );
    ilm_order_mult #(
        .AW(VW),
        .BW(GainW),
        .BSigned(1'b0)
    ) u_gain_im (
        .clk(clk),
        .a  (v_im[half]),
        .b  (v_gain[half]),
        .p  (scaled_im[half])
    );
  end

  // phi = rnd(v g, 20)

  logic signed [PhiW-1:0] phi_re[2];
  logic signed [PhiW-1:0] phi_im[2];

  always_ff @(posedge clk) begin
    for (int half = 0; half < 2; half++) begin
      phi_re[half] <= PhiW'(($signed(scaled_re[half]) + ScaledW'(1 << 19)) >>> 20);
      phi_im[half] <= PhiW'(($signed(scaled_im[half]) + ScaledW'(1 << 19)) >>> 20);
    end
  end

  // staging word and row magnitudes

  logic [      FWordW-1:0] staging;
  logic                    stage_full;
  logic [PairW+BlockW-1:0] stage_addr;

  function automatic logic [PhiW-1:0] magnitude(logic signed [PhiW-1:0] value);
    return value[PhiW-1] ? PhiW'(-value) : PhiW'(value);
  endfunction

  always_ff @(posedge clk) begin
    logic [2:0] slot;
    slot = 3'(pipe_port[PhiStage]);
    if (pipe_valid[PhiStage]) begin
      for (int half = 0; half < 2; half++) begin
        staging[(half*PortsPerBeat+int'(slot))*2*PhiW+:2*PhiW] <= {phi_im[half], phi_re[half]};
      end
    end
    stage_addr <= {pipe_pair[PhiStage], BlockW'(32'(pipe_port[PhiStage]) >> $clog2(PortsPerBeat))};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_full <= 1'b0;
    end else begin
      stage_full <= pipe_valid[PhiStage] && pipe_port[PhiStage][2:0] == 3'd7;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      row_bits <= '0;
    end else if (pipe_valid[PhiStage]) begin
      for (int half = 0; half < 2; half++) begin
        row_bits[2*pipe_pair[PhiStage]+half] <= row_bits[2*pipe_pair[PhiStage]+half] |
            magnitude(phi_re[half]) | magnitude(phi_im[half]);
      end
    end
  end

  assign f_write = stage_full;
  assign f_write_addr = stage_addr;
  assign f_write_data = staging;

  // control

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= FLT_IDLE;
      pair <= '0;
      port <= '0;
      q_release <= 1'b0;
    end else begin
      q_release <= 1'b0;
      case (state)
        FLT_IDLE: begin
          if (in_valid) begin
            state <= FLT_RUN;
            pair  <= '0;
            port  <= '0;
          end
        end
        FLT_RUN: begin
          if (q_read && read_last) begin
            state <= FLT_DRAIN;
            q_release <= 1'b1;
          end else if (q_read && port == PortW'(Ports - 1)) begin
            port <= '0;
            pair <= pair + 1'b1;
          end else if (q_read) begin
            port <= port + 1'b1;
          end
        end
        FLT_DRAIN: begin
          if (!pool_req_valid && pipe_valid == '0 && !stage_full) begin
            state <= FLT_HAND;
          end
        end
        FLT_HAND: begin
          if (out_ready) begin
            state <= FLT_IDLE;
          end
        end
        default: state <= FLT_IDLE;
      endcase
    end
  end

  assign out_valid = state == FLT_HAND;
  assign out_header = hdr;
  assign out_row_exp = row_exp;
  assign out_feedback = feedback;
  assign out_feedback_shift = feedback_shift;
  assign out_row_bits = row_bits;
  assign out_live = live;
  assign out_weight_mant = weight_mant;
  assign out_weight_shift = weight_shift;

`ifndef SYNTHESIS
  ilm_order_filter_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_row_bits
  ) && $stable(
      out_row_exp
  ));
  ilm_order_filter_drained :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> pipe_valid == '0 && !stage_full);
  ilm_order_filter_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_ready |-> pipe_valid == '0);
`endif

endmodule
