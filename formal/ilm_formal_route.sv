module ilm_formal_route
  import ilm_pkg::*;
  import ilm_formal_pkg::*;
#(
    parameter int unsigned Lanes = 2
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    // the stimulus is padded to whole 32-bit words for the simulation driver
    // verilator lint_off UNUSEDSIGNAL
    input  logic                 [RouteStimWords*32-1:0] stim_bits,
    // verilator lint_on UNUSEDSIGNAL
    output ilm_formal_activity_t                         activity
);

  // job numbers of the jobs queued in the lanes must stay distinct
  localparam int unsigned Depth = (2 * Lanes < (1 << FormalNumberW)) ? 2 : 1;
  localparam int unsigned Skid = 2;
  localparam int unsigned LaneW = (Lanes > 1) ? $clog2(Lanes) : 1;

  function automatic ilm_cfg_t lane_cfg(int unsigned lanes);
    ilm_cfg_t cfg;
    cfg = FormalRouteCfg;
    cfg.qr_lanes = lanes;
    return cfg;
  endfunction

  localparam ilm_cfg_t Cfg = lane_cfg(Lanes);

  function automatic logic [LaneW-1:0] lane_after(logic [LaneW-1:0] lane, int unsigned steps);
    return LaneW'((int'(lane) + steps) % Lanes);
  endfunction

  typedef logic [FormalNumberW-1:0] number_t;

  typedef struct packed {
    logic [TagW-1:0]         tag;
    logic [SeqW-1:0]         seq;
    logic                    dir;
    logic [FormalIndexW-1:0] words;
    number_t                 number;
  } job_t;

  ilm_formal_route_stim_t stim;
  logic [Lanes-1:0] lane_go;

  assign stim = stim_bits[RouteStimW-1:0];

  // lanes past the second take their go bits from the padding of the stimulus
  if (Lanes > 2) begin : g_go_extra
    assign lane_go = {stim_bits[RouteStimW+:Lanes-2], stim.lane_go};
  end else begin : g_go
    assign lane_go = stim.lane_go[Lanes-1:0];
  end

  // dispatcher: jobs in sequence order, to the lanes in turn from lane 0, as ilm_io assigns them

  logic [TagW-1:0] tag;
  logic [SeqW-1:0] seq;
  logic [LaneW-1:0] next_lane;
  number_t dispatched;
  logic dispatch;
  logic new_slot;
  job_t new_job;

  job_t [Lanes-1:0][1:0] queue;
  logic [Lanes-1:0][1:0] count;
  logic [Lanes-1:0][FormalIndexW-1:0] emit_index;
  logic [Lanes-1:0] offering;

  // a new slot about once in 16 cycles, so that slots hold several jobs
  assign new_slot = stim.new_slot == '1;
  assign dispatch = stim.dispatch_go && !new_slot && count[next_lane] < 2'(Depth);
  assign new_job  = '{tag: tag, seq: seq, dir: stim.dir, words: stim.words, number: dispatched};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag <= '0;
      seq <= '0;
      next_lane <= '0;
      dispatched <= '0;
    end else if (new_slot) begin
      tag <= tag + 1'b1;
      seq <= '0;
    end else if (dispatch) begin
      seq <= seq + 1'b1;
      next_lane <= lane_after(next_lane, 1);
      dispatched <= dispatched + 1'b1;
    end
  end

  // lanes: each finishes its own jobs in order, offers a word at any time and holds it until taken

  logic [Lanes-1:0] lane_valid;
  logic [Lanes-1:0] lane_ready;
  ilm_formal_word_t [Lanes-1:0] lane_word;
  logic [Lanes-1:0] lane_take;
  logic [Lanes-1:0] lane_last;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    job_t head;
    logic push;
    logic pop;

    assign head = queue[lane][0];
    assign lane_valid[lane] = (count[lane] != '0) && (offering[lane] || lane_go[lane]);
    assign lane_take[lane] = lane_valid[lane] && lane_ready[lane];
    assign lane_last[lane] = emit_index[lane] == head.words;
    assign push = dispatch && (next_lane == LaneW'(lane));
    assign pop = lane_take[lane] && lane_last[lane];

    always_comb begin
      lane_word[lane] = '0;
      lane_word[lane].kind = (emit_index[lane] == '0) ? ILM_QRW_HEADER : ILM_QRW_R;
      if (emit_index[lane] == '0) begin
        lane_word[lane].header.job = '{seq: head.seq, tag: head.tag, dir: head.dir};
      end
      lane_word[lane].number = head.number;
      lane_word[lane].index = emit_index[lane];
      lane_word[lane].dir = head.dir;
      lane_word[lane].last = lane_last[lane];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count[lane] <= '0;
        emit_index[lane] <= '0;
        offering[lane] <= 1'b0;
      end else begin
        offering[lane] <= lane_valid[lane] && !lane_ready[lane];
        count[lane] <= count[lane] + 2'(push) - 2'(pop);
        if (lane_take[lane]) begin
          emit_index[lane] <= lane_last[lane] ? '0 : emit_index[lane] + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (pop) begin
        queue[lane][0] <= queue[lane][1];
      end
      if (push) begin
        queue[lane][int'(count[lane])-int'(pop)] <= new_job;
      end
    end
  end

  // the route under proof

  logic ul_valid;
  logic ul_ready;
  ilm_formal_word_t ul_word;
  logic dl_valid;
  logic dl_ready;
  ilm_formal_word_t dl_word;

  assign ul_ready = stim.ul_ready != '0;
  assign dl_ready = stim.dl_ready != '0;

  ilm_qr_route #(
      .Cfg    (Cfg),
      .QrWordT(ilm_formal_word_t)
  ) u_route (
      .clk       (clk),
      .rst_n     (rst_n),
      .lane_valid(lane_valid),
      .lane_ready(lane_ready),
      .lane_word (lane_word),
      .ul_valid  (ul_valid),
      .ul_ready  (ul_ready),
      .ul_word   (ul_word),
      .dl_valid  (dl_valid),
      .dl_ready  (dl_ready),
      .dl_word   (dl_word)
  );

  // reference: the job and word the route must take next, and each port's words in flight

  number_t taken_number;
  logic [FormalIndexW-1:0] taken_index;
  logic [LaneW-1:0] taken_lane;
  logic take;
  ilm_formal_word_t take_word;

  assign take = |lane_take;

  always_comb begin
    take_word = '0;
    for (int lane = Lanes - 1; lane >= 0; lane--) begin
      if (lane_take[lane]) take_word = lane_word[lane];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_number <= '0;
      taken_index  <= '0;
      taken_lane   <= '0;
    end else if (take) begin
      taken_number <= taken_number + number_t'(take_word.last);
      taken_index  <= take_word.last ? '0 : taken_index + 1'b1;
      if (take_word.last) taken_lane <= lane_after(taken_lane, 1);
    end
  end

  ilm_formal_word_t [1:0][Skid-1:0] ghost;
  logic [1:0][1:0] ghost_count;
  logic [1:0] port_fire;

  assign port_fire = {dl_valid && dl_ready, ul_valid && ul_ready};

  for (genvar port = 0; port < 2; port++) begin : g_ghost
    logic push;
    assign push = take && (take_word.dir == 1'(port));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ghost_count[port] <= '0;
      end else begin
        ghost_count[port] <= ghost_count[port] + 2'(push) - 2'(port_fire[port]);
      end
    end

    always_ff @(posedge clk) begin
      if (port_fire[port]) begin
        ghost[port][0] <= ghost[port][1];
      end
      if (push) begin
        ghost[port][int'(ghost_count[port])-int'(port_fire[port])] <= take_word;
      end
    end
  end

  // properties

  logic take_order_ok;
  logic ul_order_ok;
  logic dl_order_ok;
  logic held_ok;
  logic lanes_ok;
  logic route_ok;
  logic skids_ok;

  // jobs leave the lanes whole, one word at a time and in dispatch order
  assign take_order_ok = (lane_take & (lane_take - 1'b1)) == '0
      && (!take || (take_word.number == taken_number && take_word.index == taken_index));

  // each port delivers exactly the words routed to it, in the order taken
  assign ul_order_ok = !port_fire[0] || (ghost_count[0] != '0 && ul_word == ghost[0][0]);
  assign dl_order_ok = !port_fire[1] || (ghost_count[1] != '0 && dl_word == ghost[1][0]);
  assign held_ok = ghost_count[0] <= 2'(Skid) && ghost_count[1] <= 2'(Skid)
      && ul_valid == (ghost_count[0] != '0) && dl_valid == (ghost_count[1] != '0);

  // lemmas: the lane models against the reference, where lane l holds the jobs that are
  // (l - taken_lane) mod Lanes and every further Lanes jobs behind the next one to be taken
  always_comb begin
    number_t queued;
    queued   = dispatched - taken_number;
    lanes_ok = int'(taken_lane) < Lanes && next_lane == lane_after(taken_lane, int'(queued));
    for (int lane = 0; lane < Lanes; lane++) begin
      int unsigned ahead;
      int unsigned expected;
      ahead = (lane + Lanes - int'(taken_lane)) % Lanes;
      expected = (int'(queued) > ahead) ? (int'(queued) - ahead + Lanes - 1) / Lanes : 0;
      lanes_ok &= int'(count[lane]) == expected && count[lane] <= 2'(Depth);
      lanes_ok &= emit_index[lane] == ((lane == int'(taken_lane)) ? taken_index : '0);
      if (count[lane] != '0) begin
        lanes_ok &= queue[lane][0].number == taken_number + number_t'(ahead);
        lanes_ok &= emit_index[lane] <= queue[lane][0].words;
      end
      if (count[lane] == 2'd2) begin
        lanes_ok &= queue[lane][1].number == queue[lane][0].number + number_t'(Lanes);
      end
      if (count[lane] == '0) lanes_ok &= !offering[lane] && emit_index[lane] == '0;
    end
  end

  // lemmas: the route's turn and direction, and its skids against the ghosts
  assign route_ok = u_route.turn == taken_lane
      && (taken_index == '0 || (count[taken_lane] != '0
          && u_route.job_dir == queue[taken_lane][0].dir));

  always_comb begin
    skids_ok = 1'b1;
    for (int port = 0; port < 2; port++) begin
      logic out_valid;
      logic spare_valid;
      ilm_formal_word_t out_data;
      ilm_formal_word_t spare_data;
      if (port == 0) begin
        out_valid = u_route.u_ul.out_valid;
        spare_valid = u_route.u_ul.spare_valid;
        out_data = u_route.u_ul.out_data;
        spare_data = u_route.u_ul.spare_data;
      end else begin
        out_valid = u_route.u_dl.out_valid;
        spare_valid = u_route.u_dl.spare_valid;
        out_data = u_route.u_dl.out_data;
        spare_data = u_route.u_dl.spare_data;
      end
      skids_ok &= ghost_count[port] == 2'(out_valid) + 2'(spare_valid);
      skids_ok &= !spare_valid || out_valid;
      skids_ok &= !out_valid || out_data == ghost[port][0];
      skids_ok &= !spare_valid || spare_data == ghost[port][1];
    end
  end

`ifdef FORMAL
  assign activity = '0;

  // the solver starts from any register values, so the first step is held in reset
  logic formal_started = 1'b0;

  always_ff @(posedge clk) begin
    formal_started <= 1'b1;
  end

  always_comb begin
    if (!formal_started) begin
      assume (!rst_n);
    end
  end

  ilm_formal_route_take_order :
  assert property (@(posedge clk) !rst_n || take_order_ok);
  ilm_formal_route_ul_order :
  assert property (@(posedge clk) !rst_n || ul_order_ok);
  ilm_formal_route_dl_order :
  assert property (@(posedge clk) !rst_n || dl_order_ok);
  ilm_formal_route_held :
  assert property (@(posedge clk) !rst_n || held_ok);
  ilm_formal_route_lanes :
  assert property (@(posedge clk) !rst_n || lanes_ok);
  ilm_formal_route_turn :
  assert property (@(posedge clk) !rst_n || route_ok);
  ilm_formal_route_skids :
  assert property (@(posedge clk) !rst_n || skids_ok);
`else
  // commits count jobs taken from the lanes, swaps slots, retires uplink and reads downlink jobs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      activity <= '0;
    end else begin
      activity.commits <= activity.commits + 16'(take && take_word.last && activity.commits != '1);
      activity.swaps <= activity.swaps + 16'(new_slot && activity.swaps != '1);
      activity.retires <= activity.retires
          + 16'(port_fire[0] && ul_word.last && activity.retires != '1);
      activity.reads <= activity.reads + 16'(port_fire[1] && dl_word.last && activity.reads != '1);
    end
  end

  ilm_formal_route_take_order :
  assert property (@(posedge clk) disable iff (!rst_n) take_order_ok);
  ilm_formal_route_ul_order :
  assert property (@(posedge clk) disable iff (!rst_n) ul_order_ok);
  ilm_formal_route_dl_order :
  assert property (@(posedge clk) disable iff (!rst_n) dl_order_ok);
  ilm_formal_route_held :
  assert property (@(posedge clk) disable iff (!rst_n) held_ok);
  ilm_formal_route_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) lanes_ok);
  ilm_formal_route_turn :
  assert property (@(posedge clk) disable iff (!rst_n) route_ok);
  ilm_formal_route_skids :
  assert property (@(posedge clk) disable iff (!rst_n) skids_ok);
`endif

endmodule
