module ilm_prec_solve
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter type QrWordT,
    parameter type PrecJobT,
    parameter int unsigned Ways = 1,
    parameter int unsigned Slots = 2,
    parameter int unsigned SatIncW = IncW,
    localparam int unsigned Ports = Cfg.ports,
    localparam int unsigned Layers = Cfg.layers,
    localparam int unsigned ColW = (Layers > 1) ? $clog2(Layers) : 1,
    localparam int unsigned LayerCntW = layer_cnt_w(Cfg),
    localparam int unsigned Lanes = Cfg.prec_macs,
    localparam int unsigned Groups = Ports / Lanes,
    localparam int unsigned GroupIdxW = (Groups > 1) ? $clog2(Groups) : 1,
    localparam int unsigned Contexts = Groups * Ways,
    localparam int unsigned ContextW = (Contexts > 1) ? $clog2(Contexts) : 1,
    localparam int unsigned WayW = $clog2(Ways),
    localparam bit Lookahead = Ways > 1,
    localparam int unsigned SlotW = (Slots > 1) ? $clog2(Slots) : 1,
    localparam int unsigned PortW = $clog2(Ports),
    localparam int unsigned EntryW = 64
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic   qr_valid,
    output logic   qr_ready,
    input  QrWordT qr_word,

    output logic                          row_write,
    output logic [ SlotW-1:0]             row_bank,
    output logic [ PortW-1:0]             row_port,
    output logic [Layers-1:0][EntryW-1:0] row_data,
    output logic                          lane_write,
    output logic [ SlotW-1:0]             lane_bank,
    output logic [ Lanes-1:0][ PortW-1:0] lane_port,
    output logic [  ColW-1:0]             lane_column,
    output logic [ Lanes-1:0][EntryW-1:0] lane_data,
    output logic [ SlotW-1:0]             read_bank,
    output logic [ Lanes-1:0][ PortW-1:0] read_port,
    output logic [  ColW-1:0]             read_x_column,
    output logic [  ColW-1:0]             read_kappa_column,
    input  logic [ Lanes-1:0][EntryW-1:0] read_x,
    input  logic [ Lanes-1:0][EntryW-1:0] read_kappa,

    output logic                done_valid,
    input  logic                done_ready,
    output PrecJobT             done_job,
    output logic    [SlotW-1:0] done_slot,

    output logic [SatIncW-1:0] sat_inc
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
  localparam int unsigned DrainW = $clog2(Drain + 1);

  // Every slot has its own job buffer. A group of rows takes the next job as soon as one of its
  // contexts is free. A lone group has two contexts, because one job's column chain cannot hide
  // the lane latency on its own.
  typedef enum logic [1:0] {
    SLOT_IDLE,
    SLOT_ACTIVE,
    SLOT_DRAIN,
    SLOT_HANDOFF
  } slot_state_e;

  typedef enum logic [1:0] {
    OP_IDLE,
    OP_PROD,
    OP_DIAG
  } op_e;

  function automatic logic [SlotW-1:0] slot_next(logic [SlotW-1:0] slot);
    return (32'(slot) == Slots - 1) ? '0 : slot + 1'b1;
  endfunction

  function automatic logic [SlotW-1:0] slot_after(logic [SlotW-1:0] slot, int unsigned steps);
    int unsigned sum;
    sum = 32'(slot) + steps;
    if (sum >= Slots) sum -= Slots;
    return SlotW'(sum);
  endfunction

  function automatic logic [GroupIdxW-1:0] group_of(logic [ContextW-1:0] index);
    return GroupIdxW'(32'(index) >> WayW);
  endfunction

  // per-slot job registers

  slot_state_e                slot_state  [Slots];
  PrecJobT                    slot_info   [Slots];
  logic        [    ColW-1:0] slot_last   [Slots];
  logic        [      XW-1:0] slot_or     [Slots];
  logic        [PortCntW-1:0] slot_rows   [Slots];
  logic        [  Groups-1:0] slot_started[Slots];
  logic        [  Groups-1:0] slot_done   [Slots];
  logic        [  DrainW-1:0] slot_drain  [Slots];
  logic        [     QrW-1:0] slot_u      [Slots] [Layers];
  logic signed [  ShiftW-1:0] slot_shift  [Slots] [Layers];
  logic signed [     QrW-1:0] rho_re      [Slots] [Layers] [Layers];
  logic signed [     QrW-1:0] rho_im      [Slots] [Layers] [Layers];

  logic        [   SlotW-1:0] head_slot;
  logic        [   SlotW-1:0] cap_slot;
  logic                       cap_body;
  logic                       running;
  logic                       take;
  logic                       take_header;
  logic                       take_q;
  logic                       cap_free;

  // nothing is taken in the first cycle after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // the scaling section holds the buffer of the job it took last until it is ready again
  logic [SlotW-1:0] handed_slot;

  assign cap_free = slot_state[cap_slot] == SLOT_IDLE && (done_ready || handed_slot != cap_slot);
  assign qr_ready = running && (cap_body || cap_free);
  assign take = qr_valid && qr_ready;
  assign take_header = take && !cap_body;
  assign take_q = take && cap_body && qr_word.kind == ILM_QRW_Q;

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

  logic header_singular;

  always_comb begin
    header_singular = 1'b0;
    for (int column = 0; column < Layers; column++) begin
      if (LayerCntW'(column) < qr_word.header.job.layers && $signed(
              qr_word.header.inv_r_exp[column]
          ) >= ExpW'(24)) begin
        header_singular = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_header) begin
      slot_info[cap_slot] <= '0;
      slot_info[cap_slot].job <= qr_word.header.job;
      slot_info[cap_slot].exponent <= qr_word.header.exponent;
      slot_info[cap_slot].perm <= qr_word.header.perm;
      slot_info[cap_slot].lambda <= leading_zeros(qr_word.header.sigma);
      slot_info[cap_slot].singular <= header_singular;
      slot_last[cap_slot] <= ColW'(qr_word.header.job.layers - 1'b1);
      for (int column = 0; column < Layers; column++) begin
        slot_u[cap_slot][column] <= qr_word.header.inv_r_mant[column];
        slot_shift[cap_slot][column] <= column_shift(qr_word.header.inv_r_exp[column]);
      end
    end
    if (take && cap_body && qr_word.kind == ILM_QRW_R) begin
      for (int column = 0; column < Layers; column++) begin
        rho_re[cap_slot][qr_word.row[ColW-1:0]][column] <= qr_word.data[column][QrW-1:0];
        rho_im[cap_slot][qr_word.row[ColW-1:0]][column] <= qr_word.data[column][2*QrW-1:QrW];
      end
    end
  end

  // capture: a header, the R rows, then the Q rows into the slot's buffer

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_slot <= '0;
      cap_body <= 1'b0;
    end else if (take_header) begin
      cap_body <= 1'b1;
    end else if (take_q && qr_word.last) begin
      cap_body <= 1'b0;
      cap_slot <= slot_next(cap_slot);
    end
  end

  assign row_write = take_q;
  assign row_bank  = cap_slot;
  assign row_port  = qr_word.row[PortW-1:0];

  always_comb begin
    for (int column = 0; column < Layers; column++) begin
      row_data[column] = {
        XW'($signed(qr_word.data[column][2*QrW-1:QrW])), XW'($signed(qr_word.data[column][QrW-1:0]))
      };
    end
  end

  // contexts

  op_e ctx_op[Contexts];
  logic [SlotW-1:0] ctx_slot[Contexts];
  logic [ColW-1:0] ctx_j[Contexts];
  logic [ColW-1:0] ctx_k[Contexts];
  logic [WaitW-1:0] ctx_omega_wait[Contexts];
  logic [WaitW-1:0] ctx_shift_wait[Contexts];
  logic [Contexts-1:0] ctx_diag;
  logic [Contexts-1:0] diag_ready;
  logic [Contexts-1:0] prod_ready;
  logic [Contexts-1:0] start;
  logic [SlotW-1:0] start_slot[Contexts];
  logic [Contexts-1:0] eligible;
  logic [ContextW-1:0] last_pick;
  logic [ContextW-1:0] pick;
  logic issue;

  // an idle context takes the oldest job whose rows for its group are in, one context a group
  always_comb begin
    logic [Groups-1:0] claimed;
    claimed = '0;
    for (int index = 0; index < Contexts; index++) begin
      start[index] = 1'b0;
      start_slot[index] = head_slot;
      for (int age = Slots - 1; age >= 0; age--) begin
        logic [SlotW-1:0] slot;
        slot = slot_after(head_slot, age);
        if (ctx_op[index] == OP_IDLE && !claimed[index/Ways]
            && slot_state[slot] == SLOT_ACTIVE && !slot_started[slot][index/Ways]
            && 32'(slot_rows[slot]) >= (index / Ways + 1) * Lanes) begin
          start[index] = 1'b1;
          start_slot[index] = slot;
        end
      end
      if (start[index]) claimed[index/Ways] = 1'b1;
    end
  end

  // With two contexts, the products of a column that need no new omega go ahead while the
  // diagonal of the column above waits for its shift. This takes the product latency off the
  // column chain, which alone would hold a job for over 200 cycles at 16 layers.
  always_comb begin
    for (int index = 0; index < Contexts; index++) begin
      diag_ready[index] = 1'b0;
      prod_ready[index] = 1'b0;
      if (Lookahead) begin
        diag_ready[index] = (ctx_op[index] == OP_DIAG || ctx_op[index] == OP_PROD && ctx_diag[index])
            && ctx_shift_wait[index] == '0;
        prod_ready[index] = ctx_op[index] == OP_PROD && (ctx_k[index] != ctx_j[index] + 1'b1
            || !ctx_diag[index] && ctx_omega_wait[index] == '0);
      end else begin
        case (ctx_op[index])
          OP_PROD: begin
            prod_ready[index] = ctx_k[index] != ctx_j[index] + 1'b1 || ctx_omega_wait[index] == '0;
          end
          OP_DIAG: diag_ready[index] = ctx_shift_wait[index] == '0;
          default: ;
        endcase
      end
    end
  end

  assign eligible = diag_ready | prod_ready;

  function automatic logic [SlotW:0] slot_age(logic [SlotW-1:0] slot);
    if (slot >= head_slot) return (SlotW + 1)'(slot - head_slot);
    return (SlotW + 1)'(32'(slot) + Slots - 32'(head_slot));
  endfunction

  // Groups take turns, those above the last pick first. The two contexts of a lone group serve
  // the older job first, which keeps the intervals between finished jobs even.
  always_comb begin
    logic [Contexts-1:0] above;
    logic [SlotW:0] best_age;
    for (int index = 0; index < Contexts; index++) begin
      above[index] = eligible[index] && index > int'(last_pick);
    end
    issue = eligible != '0;
    pick = '0;
    best_age = '1;
    if (Ways == 1) begin
      for (int index = Contexts - 1; index >= 0; index--) begin
        if (above == '0 ? eligible[index] : above[index]) begin
          pick = ContextW'(index);
        end
      end
    end else begin
      for (int index = 0; index < Contexts; index++) begin
        if (eligible[index] && slot_age(ctx_slot[index]) < best_age) begin
          best_age = slot_age(ctx_slot[index]);
          pick = ContextW'(index);
        end
      end
    end
  end

  logic [SlotW-1:0] pick_slot;
  logic [GroupIdxW-1:0] pick_group;
  logic [ColW-1:0] pick_j;
  logic [ColW-1:0] pick_k;
  logic pick_diag;
  logic pick_init;
  logic pick_last;

  assign pick_slot = ctx_slot[pick];
  assign pick_group = group_of(pick);
  assign pick_k = ctx_k[pick];

  // a diagonal waiting beside the product stream belongs to the column above it
  always_comb begin
    if (Lookahead) begin
      pick_diag = diag_ready[pick];
      pick_j = (pick_diag && ctx_op[pick] == OP_PROD) ? ctx_j[pick] + 1'b1 : ctx_j[pick];
    end else begin
      pick_diag = ctx_op[pick] == OP_DIAG;
      pick_j = ctx_j[pick];
    end
  end
  assign pick_init = !pick_diag && pick_k == pick_j;
  assign pick_last = !pick_diag && (pick_k == pick_j || pick_k == pick_j + 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_pick <= ContextW'(Contexts - 1);
      for (int index = 0; index < Contexts; index++) begin
        ctx_op[index] <= OP_IDLE;
        ctx_slot[index] <= '0;
        ctx_j[index] <= '0;
        ctx_k[index] <= '0;
        ctx_omega_wait[index] <= '0;
        ctx_shift_wait[index] <= '0;
      end
    end else begin
      for (int index = 0; index < Contexts; index++) begin
        if (ctx_omega_wait[index] != '0) begin
          ctx_omega_wait[index] <= ctx_omega_wait[index] - 1'b1;
        end
        if (ctx_shift_wait[index] != '0) begin
          ctx_shift_wait[index] <= ctx_shift_wait[index] - 1'b1;
        end
        if (start[index]) begin
          ctx_op[index] <= OP_PROD;
          ctx_slot[index] <= start_slot[index];
          ctx_j[index] <= slot_last[start_slot[index]];
          ctx_k[index] <= slot_last[start_slot[index]];
        end
      end
      if (issue) begin
        last_pick <= pick;
        if (pick_diag && Lookahead) begin
          ctx_omega_wait[pick] <= OmegaWait;
          if (ctx_op[pick] == OP_DIAG) ctx_op[pick] <= OP_IDLE;
        end else if (pick_diag) begin
          if (pick_j == '0) begin
            ctx_op[pick] <= OP_IDLE;
          end else begin
            ctx_op[pick] <= OP_PROD;
            ctx_j[pick] <= pick_j - 1'b1;
            ctx_k[pick] <= slot_last[pick_slot];
            ctx_omega_wait[pick] <= OmegaWait;
          end
        end else if (pick_last && Lookahead) begin
          ctx_shift_wait[pick] <= ShiftWait;
          if (pick_j == '0) begin
            ctx_op[pick] <= OP_DIAG;
          end else begin
            ctx_j[pick] <= pick_j - 1'b1;
            ctx_k[pick] <= slot_last[pick_slot];
          end
        end else if (pick_last) begin
          ctx_op[pick] <= OP_DIAG;
          ctx_shift_wait[pick] <= ShiftWait;
        end else begin
          ctx_k[pick] <= pick_k - 1'b1;
        end
      end
    end
  end

  // a diagonal is pending beside the product stream from a column's last product to its issue
  if (Lookahead) begin : g_diag_pending
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctx_diag <= '0;
      end else if (issue && pick_diag) begin
        ctx_diag[pick] <= 1'b0;
      end else if (issue && pick_last) begin
        ctx_diag[pick] <= 1'b1;
      end
    end
  end else begin : g_in_order
    assign ctx_diag = '0;
  end

  // slots

  logic finish;

  assign finish = issue && pick_diag && pick_j == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_slot   <= '0;
      handed_slot <= '0;
      for (int slot = 0; slot < Slots; slot++) begin
        slot_state[slot] <= SLOT_IDLE;
        slot_rows[slot] <= '0;
        slot_started[slot] <= '0;
        slot_done[slot] <= '0;
        slot_drain[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        for (int index = 0; index < Contexts; index++) begin
          if (start[index] && start_slot[index] == SlotW'(slot)) begin
            slot_started[slot][index/Ways] <= 1'b1;
          end
        end
        case (slot_state[slot])
          SLOT_ACTIVE: begin
            if (32'(slot_rows[slot]) == Ports && slot_done[slot] == '1) begin
              slot_state[slot] <= SLOT_DRAIN;
              slot_drain[slot] <= '0;
            end
          end
          SLOT_DRAIN: begin
            slot_drain[slot] <= slot_drain[slot] + 1'b1;
            if (32'(slot_drain[slot]) == Drain - 1) begin
              slot_state[slot] <= SLOT_HANDOFF;
            end
          end
          SLOT_HANDOFF: begin
            if (done_ready && head_slot == SlotW'(slot)) begin
              slot_state[slot] <= SLOT_IDLE;
              head_slot <= slot_next(head_slot);
              handed_slot <= SlotW'(slot);
            end
          end
          default: ;
        endcase
      end
      if (take_header) begin
        slot_state[cap_slot] <= SLOT_ACTIVE;
        slot_rows[cap_slot] <= '0;
        slot_started[cap_slot] <= header_singular ? '1 : '0;
        slot_done[cap_slot] <= header_singular ? '1 : '0;
      end
      if (take_q) begin
        slot_rows[cap_slot] <= slot_rows[cap_slot] + 1'b1;
      end
      if (finish) begin
        slot_done[pick_slot][pick_group] <= 1'b1;
      end
    end
  end

  // operands

  assign read_bank = pick_slot;
  assign read_x_column = pick_k;
  assign read_kappa_column = pick_j;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      read_port[lane] = PortW'(32'(pick_group) * Lanes + lane);
    end
  end

  logic [Lanes-1:0] omega_valid;
  // every lane returns the same slot, context and column, and lane 0's are used
  // verilator lint_off UNUSEDSIGNAL
  logic [Lanes-1:0][SlotW-1:0] omega_slot;
  logic [Lanes-1:0][ContextW-1:0] omega_context;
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
        y_re = YW'({1'b0, slot_u[pick_slot][pick_j]});
        y_im = '0;
      end else if (pick_init) begin
        y_re = '0;
        y_im = '0;
      end else begin
        y_re = YW'(rho_re[pick_slot][pick_j][pick_k]);
        y_im = YW'(rho_im[pick_slot][pick_j][pick_k]);
      end
    end

    ilm_prec_lane #(
        .Contexts(Contexts),
        .ColW    (ColW),
        .SlotW   (SlotW)
    ) u_lane (
        .clk              (clk),
        .rst_n            (rst_n),
        .issue_valid      (issue),
        .issue_diag       (pick_diag),
        .issue_first      (!pick_diag && pick_k == slot_last[pick_slot]),
        .issue_last       (pick_last),
        .issue_newest     (!pick_diag && !pick_init && pick_k == pick_j + 1'b1),
        .issue_slot       (pick_slot),
        .issue_kappa_shift(5'(27 - 32'(slot_info[pick_slot].lambda))),
        .issue_context    (pick),
        .issue_column     (pick_j),
        .issue_x_re       (x_re),
        .issue_x_im       (x_im),
        .issue_y_re       (y_re),
        .issue_y_im       (y_im),
        .issue_kappa_re   (QrW'(read_kappa[lane][XW-1:0])),
        .issue_kappa_im   (QrW'(read_kappa[lane][2*XW-1:XW])),
        .issue_shift      (slot_shift[pick_slot][pick_j]),
        .omega_valid      (omega_valid[lane]),
        .omega_slot       (omega_slot[lane]),
        .omega_context    (omega_context[lane]),
        .omega_column     (omega_column[lane]),
        .omega_re         (omega_re[lane]),
        .omega_im         (omega_im[lane]),
        .sat_count        (lane_sat[lane])
    );
  end

  // results back into the job buffer

  assign lane_write  = omega_valid[0];
  assign lane_bank   = omega_slot[0];
  assign lane_column = omega_column[0];

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_port[lane] = PortW'(32'(group_of(omega_context[0])) * Lanes + lane);
      lane_data[lane] = {omega_im[lane], omega_re[lane]};
    end
  end

  function automatic logic [XW-1:0] magnitude(logic [XW-1:0] value);
    return value[XW-1] ? XW'(-value) : value;
  endfunction

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < Slots; slot++) begin
      if (take_header && cap_slot == SlotW'(slot)) begin
        slot_or[slot] <= '0;
      end else if (omega_valid[0] && omega_slot[0] == SlotW'(slot)) begin
        logic [XW-1:0] bits;
        bits = slot_or[slot];
        for (int lane = 0; lane < Lanes; lane++) begin
          bits = bits | magnitude(omega_re[lane]) | magnitude(omega_im[lane]);
        end
        slot_or[slot] <= bits;
      end
    end
  end

  logic [SatIncW-1:0] sat_total;

  always_comb begin
    sat_total = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      sat_total = sat_total + SatIncW'(lane_sat[lane]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_inc <= '0;
    end else begin
      sat_inc <= sat_total;
    end
  end

  // handoff, oldest job first

  assign done_valid = slot_state[head_slot] == SLOT_HANDOFF;
  assign done_slot  = head_slot;

  // the buffer travels on done_slot, which has room for a third buffer
  always_comb begin
    done_job = slot_info[head_slot];
    done_job.omega_or = slot_or[head_slot];
  end

`ifndef SYNTHESIS
  logic            handed_any;
  logic [SeqW-1:0] handed_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      handed_any <= 1'b0;
      handed_seq <= '0;
    end else if (done_valid && done_ready) begin
      handed_any <= 1'b1;
      handed_seq <= done_job.job.seq;
    end
  end

  ilm_prec_solve_header_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_header |-> qr_word.kind == ILM_QRW_HEADER);
  ilm_prec_solve_body :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && cap_body |-> qr_word.kind != ILM_QRW_HEADER);
  ilm_prec_solve_r_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && qr_word.kind == ILM_QRW_R |-> 32'(qr_word.row) < 32'(slot_info[cap_slot].job.layers)
      && slot_rows[cap_slot] == '0);
  ilm_prec_solve_q_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_q |-> 32'(qr_word.row) == 32'(slot_rows[cap_slot]));
  ilm_prec_solve_q_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_q |-> qr_word.last == (32'(qr_word.row) == Ports - 1));
  ilm_prec_solve_layers :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_header |-> qr_word.header.job.layers >= 1 && 32'(qr_word.header.job.layers) <= Layers);
  ilm_prec_solve_lanes_agree :
  assert property (@(posedge clk) disable iff (!rst_n) omega_valid == '0 || omega_valid == '1);
  // jobs are handed on in the order they came, and a slot's sequence numbers restart at zero
  ilm_prec_solve_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && done_ready && handed_any |-> done_job.job.seq == handed_seq + 1'b1
      || done_job.job.seq == '0);
  ilm_prec_solve_group_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      finish |-> slot_state[pick_slot] == SLOT_ACTIVE);
  // two contexts of one group never hold the same job
  for (genvar first = 0; first < Contexts; first++) begin : g_context_check
    for (genvar second = first + 1; second < Contexts; second++) begin : g_other
      if (first / Ways == second / Ways) begin : g_same_group
        ilm_prec_solve_context_distinct :
        assert property (@(posedge clk) disable iff (!rst_n)
            ctx_op[first] != OP_IDLE && ctx_op[second] != OP_IDLE
            |-> ctx_slot[first] != ctx_slot[second]);
      end
    end
  end
  ilm_prec_solve_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      qr_valid && !qr_ready |=> qr_valid && $stable(
      qr_word
  ));
`endif

endmodule
