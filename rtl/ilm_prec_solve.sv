module ilm_prec_solve
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    localparam int unsigned Ports = Cfg.ports,
    localparam int unsigned Layers = Cfg.layers,
    localparam int unsigned ColW = (Layers > 1) ? $clog2(Layers) : 1,
    localparam int unsigned Lanes = Cfg.prec_macs,
    localparam int unsigned Groups = Ports / Lanes,
    localparam int unsigned GroupIdxW = (Groups > 1) ? $clog2(Groups) : 1,
    localparam int unsigned PortW = $clog2(Ports),
    localparam int unsigned EntryW = 64
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic         qr_valid,
    output logic         qr_ready,
    input  ilm_qr_word_t qr_word,

    output logic                          row_write,
    output logic                          row_bank,
    output logic [ PortW-1:0]             row_port,
    output logic [Layers-1:0][EntryW-1:0] row_data,
    output logic                          lane_write,
    output logic                          lane_bank,
    output logic [ Lanes-1:0][ PortW-1:0] lane_port,
    output logic [  ColW-1:0]             lane_column,
    output logic [ Lanes-1:0][EntryW-1:0] lane_data,
    output logic                          read_bank,
    output logic [ Lanes-1:0][ PortW-1:0] read_port,
    output logic [  ColW-1:0]             read_x_column,
    output logic [  ColW-1:0]             read_kappa_column,
    input  logic [ Lanes-1:0][EntryW-1:0] read_x,
    input  logic [ Lanes-1:0][EntryW-1:0] read_kappa,

    output logic          done_valid,
    input  logic          done_ready,
    output ilm_prec_job_t done_job,

    output logic [IncW-1:0] sat_inc
);

  localparam int unsigned XW = 32;
  localparam int unsigned YW = QrW + 1;
  localparam int unsigned ShiftW = 8;
  localparam int unsigned PortCntW = $clog2(Ports + 1);
  localparam int unsigned WaitW = 3;
  // an op's results are readable this many cycles after its issue, less one
  localparam logic [WaitW-1:0] OmegaWait = WaitW'(4);
  localparam logic [WaitW-1:0] ShiftWait = WaitW'(5);
  localparam int unsigned Drain = 4;

  typedef enum logic [2:0] {
    SOLVE_IDLE,
    SOLVE_R,
    SOLVE_Q,
    SOLVE_RUN,
    SOLVE_DRAIN,
    SOLVE_HANDOFF
  } solve_state_e;

  typedef enum logic [1:0] {
    OP_PROD,
    OP_DIAG,
    OP_DONE
  } op_e;

  solve_state_e state;
  logic bank;
  // the header is kept whole, and sigma, the reciprocal exponents and the flag are used on arrival
  // verilator lint_off UNUSEDSIGNAL
  ilm_qr_header_t hdr;
  // verilator lint_on UNUSEDSIGNAL
  logic [ColW-1:0] last_layer;
  logic [4:0] lambda;
  logic singular;
  logic [31:0] omega_or;
  logic [PortCntW-1:0] q_count;
  logic [$clog2(Drain+1)-1:0] drain_count;

  logic signed [QrW-1:0] rho_re[Layers][Layers];
  logic signed [QrW-1:0] rho_im[Layers][Layers];
  logic signed [ShiftW-1:0] col_shift[Layers];

  logic take;
  logic all_done;

  // nothing is taken in the first cycle after reset
  logic running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  assign qr_ready = running && (state == SOLVE_IDLE || state == SOLVE_R || state == SOLVE_Q);
  assign take = qr_valid && qr_ready;

  // header quantities

  function automatic logic [4:0] leading_zeros(logic [QrW-1:0] value);
    logic [4:0] count;
    count = 5'(QrW);
    for (int position = 0; position < QrW; position++) begin
      if (value[position]) count = 5'(QrW - 1 - position);
    end
    return count;
  endfunction

  function automatic logic signed [ShiftW-1:0] column_shift(logic signed [ExpW-1:0] exponent);
    logic signed [ExpW+1:0] amount;
    amount = (ExpW + 2)'(18) - (ExpW + 2)'(exponent);
    if (amount > (ExpW + 2)'(63)) return ShiftW'(63);
    if (amount < -(ExpW + 2)'(8)) return -ShiftW'(8);
    return ShiftW'(amount);
  endfunction

  always_ff @(posedge clk) begin
    if (take && qr_word.kind == ILM_QRW_HEADER) begin
      hdr <= qr_word.header;
      last_layer <= ColW'(qr_word.header.job.layers - 1'b1);
      lambda <= leading_zeros(qr_word.header.sigma);
      singular <= 1'b0;
      for (int column = 0; column < Layers; column++) begin
        col_shift[column] <= column_shift(qr_word.header.inv_r_exp[column]);
        if (LayerCntW'(column) < qr_word.header.job.layers && $signed(
                qr_word.header.inv_r_exp[column]
            ) >= ExpW'(24)) begin
          singular <= 1'b1;
        end
      end
    end
    if (take && qr_word.kind == ILM_QRW_R) begin
      for (int column = 0; column < Layers; column++) begin
        rho_re[qr_word.row[ColW-1:0]][column] <= qr_word.data[column][QrW-1:0];
        rho_im[qr_word.row[ColW-1:0]][column] <= qr_word.data[column][2*QrW-1:QrW];
      end
    end
  end

  // capture

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= SOLVE_IDLE;
      bank <= 1'b0;
      q_count <= '0;
      drain_count <= '0;
    end else begin
      case (state)
        SOLVE_IDLE: begin
          q_count <= '0;
          if (take) begin
            state <= SOLVE_R;
          end
        end
        SOLVE_R: begin
          if (take && qr_word.kind == ILM_QRW_Q) begin
            state   <= SOLVE_Q;
            q_count <= PortCntW'(1);
          end
        end
        SOLVE_Q: begin
          if (take) begin
            q_count <= q_count + 1'b1;
            if (qr_word.last) begin
              state <= SOLVE_RUN;
            end
          end
        end
        SOLVE_RUN: begin
          if (all_done) begin
            state <= SOLVE_DRAIN;
            drain_count <= '0;
          end
        end
        SOLVE_DRAIN: begin
          drain_count <= drain_count + 1'b1;
          if (32'(drain_count) == Drain - 1) begin
            state <= SOLVE_HANDOFF;
          end
        end
        SOLVE_HANDOFF: begin
          if (done_ready) begin
            state <= SOLVE_IDLE;
            bank  <= !bank;
          end
        end
        default: state <= SOLVE_IDLE;
      endcase
    end
  end

  assign row_write = take && qr_word.kind == ILM_QRW_Q;
  assign row_bank  = bank;
  assign row_port  = qr_word.row[PortW-1:0];

  always_comb begin
    for (int column = 0; column < Layers; column++) begin
      row_data[column] = {
        XW'($signed(qr_word.data[column][2*QrW-1:QrW])), XW'($signed(qr_word.data[column][QrW-1:0]))
      };
    end
  end

  // issue, one op per cycle across all lanes

  op_e grp_op[Groups];
  logic [ColW-1:0] grp_j[Groups];
  logic [ColW-1:0] grp_k[Groups];
  logic [WaitW-1:0] grp_omega_wait[Groups];
  logic [WaitW-1:0] grp_shift_wait[Groups];
  logic [Groups-1:0] eligible;
  logic [GroupIdxW-1:0] last_pick;
  logic [GroupIdxW-1:0] pick;
  logic issue;

  always_comb begin
    all_done = 1'b1;
    for (int group = 0; group < Groups; group++) begin
      logic captured;
      captured = 32'(q_count) >= (group + 1) * Lanes || state == SOLVE_RUN;
      if (grp_op[group] != OP_DONE) begin
        all_done = 1'b0;
      end
      case (grp_op[group])
        OP_PROD: begin
          eligible[group] = captured
              && (grp_k[group] != grp_j[group] + 1'b1 || grp_omega_wait[group] == '0);
        end
        OP_DIAG: eligible[group] = grp_shift_wait[group] == '0;
        default: eligible[group] = 1'b0;
      endcase
      if (!(state == SOLVE_Q || state == SOLVE_RUN)) begin
        eligible[group] = 1'b0;
      end
    end
  end

  // the earliest group goes first
  always_comb begin
    issue = 1'b0;
    pick  = '0;
    for (int group = Groups - 1; group >= 0; group--) begin
      if (eligible[group]) begin
        issue = 1'b1;
        pick  = GroupIdxW'(group);
      end
    end
  end

  logic [ColW-1:0] pick_j;
  logic [ColW-1:0] pick_k;
  logic pick_diag;
  logic pick_init;
  logic pick_last;

  assign pick_j = grp_j[pick];
  assign pick_k = grp_k[pick];
  assign pick_diag = grp_op[pick] == OP_DIAG;
  assign pick_init = !pick_diag && pick_k == pick_j;
  assign pick_last = !pick_diag && (pick_k == pick_j || pick_k == pick_j + 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_pick <= GroupIdxW'(Groups - 1);
      for (int group = 0; group < Groups; group++) begin
        grp_op[group] <= OP_DONE;
        grp_j[group] <= '0;
        grp_k[group] <= '0;
        grp_omega_wait[group] <= '0;
        grp_shift_wait[group] <= '0;
      end
    end else begin
      for (int group = 0; group < Groups; group++) begin
        if (grp_omega_wait[group] != '0) grp_omega_wait[group] <= grp_omega_wait[group] - 1'b1;
        if (grp_shift_wait[group] != '0) grp_shift_wait[group] <= grp_shift_wait[group] - 1'b1;
      end
      if (take && qr_word.kind == ILM_QRW_HEADER) begin
        last_pick <= GroupIdxW'(Groups - 1);
        for (int group = 0; group < Groups; group++) begin
          grp_op[group] <= OP_PROD;
          grp_j[group]  <= ColW'(qr_word.header.job.layers - 1'b1);
          grp_k[group]  <= ColW'(qr_word.header.job.layers - 1'b1);
        end
      end else if (issue) begin
        last_pick <= pick;
        if (pick_diag) begin
          if (pick_j == '0) begin
            grp_op[pick] <= OP_DONE;
          end else begin
            grp_op[pick] <= OP_PROD;
            grp_j[pick] <= pick_j - 1'b1;
            grp_k[pick] <= last_layer;
            grp_omega_wait[pick] <= OmegaWait;
          end
        end else if (pick_last) begin
          grp_op[pick] <= OP_DIAG;
          grp_shift_wait[pick] <= ShiftWait;
        end else begin
          grp_k[pick] <= pick_k - 1'b1;
        end
      end
    end
  end

  // operands

  assign read_bank = bank;
  assign read_x_column = pick_k;
  assign read_kappa_column = pick_j;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      read_port[lane] = PortW'(32'(pick) * Lanes + lane);
    end
  end

  logic [Lanes-1:0] omega_valid;
  // every lane returns the same group and column, and lane 0's are used
  // verilator lint_off UNUSEDSIGNAL
  logic [Lanes-1:0][GroupIdxW-1:0] omega_group;
  logic [Lanes-1:0][ColW-1:0] omega_column;
  // verilator lint_on UNUSEDSIGNAL
  logic [Lanes-1:0][XW-1:0] omega_re;
  logic [Lanes-1:0][XW-1:0] omega_im;
  logic [Lanes-1:0][2:0] lane_sat;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    logic signed [XW-1:0] x_re;
    logic signed [XW-1:0] x_im;
    logic signed [YW-1:0] y_re;
    logic signed [YW-1:0] y_im;

    always_comb begin
      x_re = pick_init ? '0 : read_x[lane][XW-1:0];
      x_im = pick_init ? '0 : read_x[lane][2*XW-1:XW];
      if (pick_diag) begin
        y_re = YW'({1'b0, hdr.inv_r_mant[pick_j]});
        y_im = '0;
      end else if (pick_init) begin
        y_re = '0;
        y_im = '0;
      end else begin
        y_re = YW'(rho_re[pick_j][pick_k]);
        y_im = YW'(rho_im[pick_j][pick_k]);
      end
    end

    ilm_prec_lane #(
        .Groups(Groups),
        .ColW  (ColW)
    ) u_lane (
        .clk           (clk),
        .rst_n         (rst_n),
        .kappa_shift   (5'(27 - 32'(lambda))),
        .issue_valid   (issue),
        .issue_diag    (pick_diag),
        .issue_first   (!pick_diag && pick_k == last_layer),
        .issue_last    (pick_last),
        .issue_newest  (!pick_diag && !pick_init && pick_k == pick_j + 1'b1),
        .issue_group   (pick),
        .issue_column  (pick_j),
        .issue_x_re    (x_re),
        .issue_x_im    (x_im),
        .issue_y_re    (y_re),
        .issue_y_im    (y_im),
        .issue_kappa_re(QrW'(read_kappa[lane][XW-1:0])),
        .issue_kappa_im(QrW'(read_kappa[lane][2*XW-1:XW])),
        .issue_shift   (col_shift[pick_j]),
        .omega_valid   (omega_valid[lane]),
        .omega_group   (omega_group[lane]),
        .omega_column  (omega_column[lane]),
        .omega_re      (omega_re[lane]),
        .omega_im      (omega_im[lane]),
        .sat_count     (lane_sat[lane])
    );
  end

  // results back into the job buffer

  assign lane_write  = omega_valid[0];
  assign lane_bank   = bank;
  assign lane_column = omega_column[0];

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_port[lane] = PortW'(32'(omega_group[0]) * Lanes + lane);
      lane_data[lane] = {omega_im[lane], omega_re[lane]};
    end
  end

  function automatic logic [XW-1:0] magnitude(logic [XW-1:0] value);
    return value[XW-1] ? XW'(-value) : value;
  endfunction

  always_ff @(posedge clk) begin
    if (take && qr_word.kind == ILM_QRW_HEADER) begin
      omega_or <= '0;
    end else if (omega_valid[0]) begin
      logic [XW-1:0] bits;
      bits = omega_or;
      for (int lane = 0; lane < Lanes; lane++) begin
        bits = bits | magnitude(omega_re[lane]) | magnitude(omega_im[lane]);
      end
      omega_or <= bits;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_inc <= '0;
    end else begin
      logic [IncW-1:0] total;
      total = '0;
      for (int lane = 0; lane < Lanes; lane++) begin
        total = total + IncW'(lane_sat[lane]);
      end
      sat_inc <= singular ? '0 : total;
    end
  end

  // handoff

  assign done_valid = state == SOLVE_HANDOFF;

  always_comb begin
    done_job.job = hdr.job;
    done_job.exponent = hdr.exponent;
    done_job.perm = hdr.perm;
    done_job.lambda = lambda;
    done_job.singular = singular;
    done_job.omega_or = omega_or;
    done_job.bank = bank;
  end

`ifndef SYNTHESIS
  ilm_prec_solve_header_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && state == SOLVE_IDLE |-> qr_word.kind == ILM_QRW_HEADER);
  ilm_prec_solve_r_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && state == SOLVE_R && qr_word.kind == ILM_QRW_R |-> 32'(qr_word.row) < 32'(hdr.job.layers));
  ilm_prec_solve_q_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && qr_word.kind == ILM_QRW_Q |-> 32'(qr_word.row) == 32'(state == SOLVE_Q ? q_count : '0));
  ilm_prec_solve_q_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && qr_word.kind == ILM_QRW_Q |-> qr_word.last == (32'(qr_word.row) == Ports - 1));
  ilm_prec_solve_layers :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && qr_word.kind == ILM_QRW_HEADER |-> qr_word.header.job.layers >= 1
      && 32'(qr_word.header.job.layers) <= Layers);
  ilm_prec_solve_lanes_agree :
  assert property (@(posedge clk) disable iff (!rst_n) omega_valid == '0 || omega_valid == '1);
  ilm_prec_solve_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      qr_valid && !qr_ready |=> qr_valid && $stable(
      qr_word
  ));
`endif

endmodule
