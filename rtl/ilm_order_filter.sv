module ilm_order_filter
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    localparam int unsigned Layers = Cfg.layers,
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

    input  logic                                                  in_valid,
    output logic                                                  in_ready,
    input  ilm_qr_header_t                                        in_header,
    input  logic           [Layers-1:0][ Layers-1:0][  2*QrW-1:0] in_tau,
    input  logic           [Layers-1:0][  GainW-1:0]              in_gain,
    input  logic           [Layers-1:0][RowExpW-1:0]              in_row_exp,
    input  logic           [Layers-1:0]                           in_live,
    input  logic           [Layers-1:0][       15:0]              in_weight_mant,
    input  logic           [Layers-1:0][        5:0]              in_weight_shift,
    input  logic           [Layers-1:0][ Layers-1:0][2*CoefW-1:0] in_feedback,
    input  logic signed    [  ExpW-1:0]                           in_feedback_shift,

    output logic                    q_read,
    output logic [       PortW-1:0] q_read_port,
    input  logic [Layers*2*QrW-1:0] q_read_data,
    output logic                    q_release,

    output logic                    f_write,
    output logic [PairW+BlockW-1:0] f_write_addr,
    output logic [      FWordW-1:0] f_write_data,

    output logic                                                  out_valid,
    input  logic                                                  out_ready,
    output ilm_qr_header_t                                        out_header,
    output logic           [Layers-1:0][RowExpW-1:0]              out_row_exp,
    output logic           [Layers-1:0][   PhiW-1:0]              out_row_bits,
    output logic           [Layers-1:0]                           out_live,
    output logic           [Layers-1:0][       15:0]              out_weight_mant,
    output logic           [Layers-1:0][        5:0]              out_weight_shift,
    output logic           [Layers-1:0][ Layers-1:0][2*CoefW-1:0] out_feedback,
    output logic signed    [  ExpW-1:0]                           out_feedback_shift
);

  localparam int unsigned TreeLevels = (Layers > 1) ? $clog2(Layers) : 1;
  localparam int unsigned ProdW = 2 * QrW;
  localparam int unsigned AccW = ProdW + 1 + TreeLevels;
  localparam int unsigned VW = AccW - 23;
  localparam int unsigned ScaledW = VW + GainW;
  // read, operand, two multiply, combine, tree, v, two multiply, phi
  localparam int unsigned PhiStage = 1 + 1 + 2 + 1 + TreeLevels + 1 + 2;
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
  logic [Layers-1:0][15:0] weight_mant;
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

  // issue, one port of one row pair per cycle

  logic [PairW-1:0] pair;
  logic [PortW-1:0] port;
  logic             issue;
  logic             issue_last;
  logic [      4:0] drain;

  assign issue = state == FLT_RUN;
  assign issue_last = pair == PairW'(Pairs - 1) && port == PortW'(Ports - 1);
  assign q_read = issue;
  assign q_read_port = port;

  logic [  Lat-1:0] pipe_valid;
  logic [PairW-1:0] pipe_pair  [Lat];
  logic [PortW-1:0] pipe_port  [Lat];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid <= '0;
    end else begin
      pipe_valid <= {pipe_valid[Lat-2:0], issue};
    end
  end

  always_ff @(posedge clk) begin
    pipe_pair[0] <= pair;
    pipe_port[0] <= port;
    for (int stage = 1; stage < Lat; stage++) begin
      pipe_pair[stage] <= pipe_pair[stage-1];
      pipe_port[stage] <= pipe_port[stage-1];
    end
  end

  // operands

  qword_t op_q_re[Layers];
  qword_t op_q_im[Layers];
  qword_t op_t_re[2][Layers];
  qword_t op_t_im[2][Layers];

  always_ff @(posedge clk) begin
    for (int col = 0; col < Layers; col++) begin
      op_q_re[col] <= q_read_data[2*QrW*col+:QrW];
      op_q_im[col] <= q_read_data[2*QrW*col+QrW+:QrW];
      for (int half = 0; half < 2; half++) begin
        op_t_re[half][col] <= tau_re[2*pipe_pair[0]+half][col];
        op_t_im[half][col] <= tau_im[2*pipe_pair[0]+half][col];
      end
    end
  end

  // tau * conj(q)

  logic [ProdW-1:0] prod_rr[2][Layers];
  logic [ProdW-1:0] prod_ii[2][Layers];
  logic [ProdW-1:0] prod_ri[2][Layers];
  logic [ProdW-1:0] prod_ir[2][Layers];

  for (genvar half = 0; half < 2; half++) begin : g_row
    for (genvar col = 0; col < Layers; col++) begin : g_col
      ilm_order_cmult #(
          .AW(QrW),
          .BW(QrW)
      ) u_product (
          .clk (clk),
          .a_re(op_t_re[half][col]),
          .a_im(op_t_im[half][col]),
          .b_re(op_q_re[col]),
          .b_im(op_q_im[col]),
          .p_rr(prod_rr[half][col]),
          .p_ii(prod_ii[half][col]),
          .p_ri(prod_ri[half][col]),
          .p_ir(prod_ir[half][col])
      );
    end
  end

  // combine and sum over columns

  logic signed [AccW-1:0] tree_re[2][TreeLevels+1][Layers];
  logic signed [AccW-1:0] tree_im[2][TreeLevels+1][Layers];

  always_ff @(posedge clk) begin
    for (int half = 0; half < 2; half++) begin
      for (int col = 0; col < Layers; col++) begin
        tree_re[half][0][col] <= AccW'($signed(
            prod_rr[half][col]
        )) + AccW'($signed(
            prod_ii[half][col]
        ));
        tree_im[half][0][col] <= AccW'($signed(
            prod_ir[half][col]
        )) - AccW'($signed(
            prod_ri[half][col]
        ));
      end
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
    stage_addr <= {pipe_pair[PhiStage], BlockW'(32'(pipe_port[PhiStage]) / PortsPerBeat)};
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
      drain <= '0;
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
          if (issue_last) begin
            state <= FLT_DRAIN;
            drain <= 5'(Lat + 1);
            q_release <= 1'b1;
          end else if (port == PortW'(Ports - 1)) begin
            port <= '0;
            pair <= pair + 1'b1;
          end else begin
            port <= port + 1'b1;
          end
        end
        FLT_DRAIN: begin
          drain <= drain - 1'b1;
          if (drain == 0) begin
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
