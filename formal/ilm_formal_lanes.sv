`include "ilm_typedef.svh"

module ilm_formal_lanes
  import ilm_pkg::*;
  import ilm_formal_pkg::*;
(
    input  logic                                         clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input  logic                                         rst_n,
    // verilator lint_on SYNCASYNCNET
    // the stimulus is padded to whole 32-bit words for the simulation driver
    // verilator lint_off UNUSEDSIGNAL
    input  logic                 [LanesStimWords*32-1:0] stim_bits,
    // verilator lint_on UNUSEDSIGNAL
    output ilm_formal_activity_t                         activity
);

  `ILM_TYPEDEF_ALL(FormalRouteCfg)

  localparam int unsigned AxisW = axis_w(FormalRouteCfg);
  localparam int unsigned QrLaneW = qr_lane_w(FormalRouteCfg);
  localparam int unsigned LayerCntW = layer_cnt_w(FormalRouteCfg);
  localparam logic [QrLaneW-1:0] LastLane = QrLaneW'(FormalRouteCfg.qr_lanes - 1);

  ilm_formal_lanes_stim_t stim;

  assign stim = stim_bits[LanesStimW-1:0];

  // slot and allocation

  // The pending slot changes only while the walk is idle and stays so, as it does between swaps.
  // Random allocations rarely end a walk, so most are folded into a few PRBs and tags, while the
  // raw ones keep every value reachable. Layer counts are always legal, as the scheduler checks them.
  localparam logic [3:0] WalkIdle = 4'd0;

  ilm_slot_t                slot;
  ilm_slot_t                pending_slot;
  ilm_alloc_t               stim_alloc;
  ilm_alloc_t               pending_alloc;
  logic       [CeUserW-1:0] ce_user;

  always_comb begin
    slot = stim.slot;
    stim_alloc = stim.alloc;
    pending_alloc = stim_alloc;
    ce_user = stim.ce_user;
    pending_alloc.layers = LayerCntW'(1) + LayerCntW'(stim_alloc.layers[0]);
    if (!(&stim.raw)) begin
      slot.tag = TagW'(stim.slot.tag[0]);
      slot.alloc_count = 5'd1 + 5'(stim.slot.alloc_count[0]);
      slot.group_size = 3'd1 << stim.slot.group_size[1:0];
      pending_alloc.prb_start = PrbW'(stim_alloc.prb_start[1:0]);
      pending_alloc.prb_count = PrbW'(stim_alloc.prb_count[1:0]) + 1'b1;
      ce_user[8:0] = 9'(stim.ce_user[1:0]);
      ce_user[23:16] = 8'(stim.ce_user[16]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_slot <= '0;
    end else if (stim.slot_go && u_ce.state == WalkIdle && !u_ce.restart) begin
      pending_slot <= slot;
    end
  end

  // the lane rule reads only the lane and last bit of each beat
  // verilator lint_off UNUSEDSIGNAL
  logic                         s_axis_ce_tready;
  logic           [        4:0] pending_alloc_index;
  logic                         ce_first_beat;
  ilm_io_events_t               events;
  ilm_ce_beat_t                 ce_beat;
  // verilator lint_on UNUSEDSIGNAL
  logic                         ce_valid;
  logic                         ce_ready;
  logic           [QrLaneW-1:0] ce_lane;

  // estimate beats, held until taken

  logic                         ce_held;
  logic                         beat_valid;
  logic           [CeUserW-1:0] beat_user;
  logic                         beat_last;
  logic           [  AxisW-1:0] beat_data;
  logic           [CeUserW-1:0] held_user;
  logic                         held_last;
  logic           [  AxisW-1:0] held_data;

  assign beat_valid = ce_held || stim.ce_valid;
  assign beat_user  = ce_held ? held_user : ce_user;
  assign beat_last  = ce_held ? held_last : stim.ce_last;
  assign beat_data  = ce_held ? held_data : stim.ce_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_held <= 1'b0;
    end else begin
      ce_held <= beat_valid && !s_axis_ce_tready;
    end
  end

  always_ff @(posedge clk) begin
    held_user <= beat_user;
    held_last <= beat_last;
    held_data <= beat_data;
  end

  // the walk under proof

  assign ce_ready = stim.ready != '0;

  ilm_io_ce #(
      .Cfg    (FormalRouteCfg),
      .AllocT (ilm_alloc_t),
      .JobT   (ilm_job_t),
      .CeBeatT(ilm_ce_beat_t)
  ) u_ce (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axis_ce_tvalid   (beat_valid),
      .s_axis_ce_tready   (s_axis_ce_tready),
      .s_axis_ce_tdata    (beat_data),
      .s_axis_ce_tuser    (beat_user),
      .s_axis_ce_tlast    (beat_last),
      .pending_slot       (pending_slot),
      .pending_cfg        (stim.slot_cfg),
      .pending_alloc_index(pending_alloc_index),
      .pending_alloc      (pending_alloc),
      .ce_first_beat      (ce_first_beat),
      .ce_valid           (ce_valid),
      .ce_ready           (ce_ready),
      .ce_beat            (ce_beat),
      .ce_lane            (ce_lane),
      .events             (events)
  );

  // reference lane turn

  logic [QrLaneW-1:0] expected_lane;
  logic               job_end;

  assign job_end = ce_valid && ce_ready && ce_beat.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_lane <= '0;
    end else if (job_end) begin
      expected_lane <= (expected_lane == LastLane) ? '0 : expected_lane + 1'b1;
    end
  end

  // the lane that selects ce_ready follows the turn in every cycle, with or without a beat
  logic two_lanes_ok;

  assign two_lanes_ok = (!ce_valid || ce_beat.lane == expected_lane) && ce_lane == expected_lane;

  // A second walk with three lanes takes the same stream in lockstep, because its turn wraps
  // before the lane field does.
  function automatic ilm_cfg_t with_lanes(ilm_cfg_t cfg, int unsigned lanes);
    ilm_cfg_t changed;
    changed = cfg;
    changed.qr_lanes = lanes;
    return changed;
  endfunction

  localparam ilm_cfg_t ThreeLaneCfg = with_lanes(FormalRouteCfg, 3);

  logic three_lanes_ok;

  if (1) begin : g_three
    `ILM_TYPEDEF_ALL(ThreeLaneCfg)

    localparam int unsigned LaneW = qr_lane_w(ThreeLaneCfg);

    // only the lane and last bit of each beat are read
    // verilator lint_off UNUSEDSIGNAL
    logic                       tready;
    logic           [      4:0] alloc_index;
    logic                       first_beat;
    ilm_io_events_t             walk_events;
    ilm_ce_beat_t               beat;
    // verilator lint_on UNUSEDSIGNAL
    logic                       valid;
    logic           [LaneW-1:0] lane;
    logic           [LaneW-1:0] expected;

    ilm_io_ce #(
        .Cfg    (ThreeLaneCfg),
        .AllocT (ilm_alloc_t),
        .JobT   (ilm_job_t),
        .CeBeatT(ilm_ce_beat_t)
    ) u_ce (
        .clk                (clk),
        .rst_n              (rst_n),
        .s_axis_ce_tvalid   (beat_valid),
        .s_axis_ce_tready   (tready),
        .s_axis_ce_tdata    (beat_data),
        .s_axis_ce_tuser    (beat_user),
        .s_axis_ce_tlast    (beat_last),
        .pending_slot       (pending_slot),
        .pending_cfg        (stim.slot_cfg),
        .pending_alloc_index(alloc_index),
        .pending_alloc      (pending_alloc),
        .ce_first_beat      (first_beat),
        .ce_valid           (valid),
        .ce_ready           (ce_ready),
        .ce_beat            (beat),
        .ce_lane            (lane),
        .events             (walk_events)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        expected <= '0;
      end else if (valid && ce_ready && beat.last) begin
        expected <= (expected == LaneW'(2)) ? '0 : expected + 1'b1;
      end
    end

    assign three_lanes_ok = (!valid || beat.lane == expected) && lane == expected
        && valid == ce_valid && tready == s_axis_ce_tready;
  end

  logic turn_ok;

  assign turn_ok = two_lanes_ok && three_lanes_ok;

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

  ilm_formal_lanes_turn :
  assert property (@(posedge clk) !rst_n || turn_ok);
`else
  // commits count jobs, swaps and retires the jobs of lanes 0 and 1, reads the walks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      activity <= '0;
    end else begin
      activity.commits <= activity.commits + 16'(job_end && activity.commits != '1);
      activity.swaps <= activity.swaps + 16'(job_end && ce_beat.lane == '0 && activity.swaps != '1);
      activity.retires <= activity.retires
          + 16'(job_end && ce_beat.lane != '0 && activity.retires != '1);
      activity.reads <= activity.reads + 16'(u_ce.restart && activity.reads != '1);
    end
  end

  ilm_formal_lanes_turn :
  assert property (@(posedge clk) disable iff (!rst_n) turn_ok);
`endif

endmodule
