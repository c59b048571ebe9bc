// verilator lint_off UNUSEDSIGNAL
// the environment reads only the handshake fields of the scheduler and response structs
module ilm_formal_env
  import ilm_pkg::*;
  import ilm_formal_pkg::*;
#(
    parameter type WsWriteT,
    parameter type WsRspT
) (
    input logic             clk,
    input logic             rst_n,
    input ilm_formal_stim_t stim,

    output logic                             commit_req,
    output ilm_desc_t                        desc_rd_data,
    output ilm_slot_cfg_t     [NumPages-1:0] page_cfg,
    input  ilm_sched_events_t                events,

    input ilm_slot_t pending_slot,
    input ilm_slot_t active_slot,
    input logic      swap,

    output logic ce_first_beat,
    output logic active_done,

    output logic    write_valid,
    input  logic    write_ready,
    output WsWriteT write,

    output logic        [WsReaders-1:0] req_valid,
    input  logic        [WsReaders-1:0] req_ready,
    output ilm_ws_req_t [WsReaders-1:0] req,
    input  logic        [WsReaders-1:0] rsp_valid,
    input  WsRspT       [WsReaders-1:0] rsp
);
  // verilator lint_on UNUSEDSIGNAL

  // descriptors and slot configuration

  // without the raw bits nearly every random descriptor is malformed, so most
  // descriptors are folded into the legal ranges and the raw ones keep every code reachable
  always_comb begin
    desc_rd_data = stim.desc;
    if (!(&stim.raw_desc)) begin
      desc_rd_data.w0.rsvd = '0;
      desc_rd_data.w0.dir = ILM_DIR_UL;
      desc_rd_data.w0.layers = 4'd1 + 4'(stim.desc.w0.layers[0]);
      desc_rd_data.w0.mode = {1'b0, stim.desc.w0.mode[0]};
      desc_rd_data.w0.list_size = 4'd1 + 4'(stim.desc.w0.list_size[2:0]);
      desc_rd_data.w0.prb_start = PrbW'(stim.desc.w0.prb_start[1:0]);
      desc_rd_data.w0.prb_count = PrbW'(stim.desc.w0.prb_count[1:0]) + 1'b1;
      for (int k = 0; k < MaxUeLayers; k++) begin
        desc_rd_data.layer_code[k] = 4'd1 + 4'(stim.desc.layer_code[k][1:0]);
      end
    end
  end

  ilm_slot_cfg_t slot_cfg;

  always_comb begin
    slot_cfg = stim.slot_cfg;
    if (!(&stim.raw_cfg)) begin
      for (int s = 0; s < NumSymbols; s++) begin
        slot_cfg.symbol_map[s] = stim.uplink_symbols[s] ? ILM_SYM_UL : ILM_SYM_NONE;
      end
      if (stim.slot_cfg.group_code == 2'd3) begin
        slot_cfg.group_code = 2'd0;
      end
    end
  end

  assign page_cfg = {NumPages{slot_cfg}};

  // commit requests as ilm_regs issues them

  typedef enum logic [1:0] {
    CommitIdle,
    CommitWait,
    CommitFinish
  } commit_state_e;

  commit_state_e commit_state;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_state <= CommitIdle;
      commit_req   <= 1'b0;
    end else begin
      commit_req <= 1'b0;
      case (commit_state)
        CommitIdle: begin
          if (stim.commit_go) begin
            commit_state <= CommitWait;
            commit_req   <= 1'b1;
          end
        end
        CommitWait: begin
          if (events.commit_done) begin
            commit_state <= CommitFinish;
          end
        end
        default: commit_state <= CommitIdle;
      endcase
    end
  end

  // first accepted estimate beat, once per pending slot with jobs

  logic first_seen;

  assign ce_first_beat = &stim.first_beat_go && pending_slot.valid &&
      pending_slot.job_count != '0 && !first_seen && !swap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_seen <= 1'b0;
    end else if (swap) begin
      first_seen <= 1'b0;
    end else if (ce_first_beat) begin
      first_seen <= 1'b1;
    end
  end

  // result writes of the pending slot's jobs, in sequence order

  logic    [SeqW:0] emitted;
  logic             write_held;
  WsWriteT          held_write;
  WsWriteT          fresh_write;

  always_comb begin
    fresh_write.seq   = emitted[SeqW-1:0];
    fresh_write.group = GroupW'(stim.write_group);
    fresh_write.word  = 7'(stim.write_word);
    fresh_write.data  = stim.write_data;
    fresh_write.last  = stim.write_last;
  end

  assign write_valid = write_held ||
      (|stim.write_go && pending_slot.valid && emitted < pending_slot.job_count);
  assign write = write_held ? held_write : fresh_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emitted <= '0;
      write_held <= 1'b0;
      held_write <= '0;
    end else begin
      write_held <= write_valid && !write_ready;
      held_write <= write;
      if (swap) begin
        emitted <= '0;
      end else if (write_valid && write_ready && write.last) begin
        emitted <= emitted + 1'b1;
      end
    end
  end

  // coefficient refills while the active slot runs, each reader asking for its own regions

  function automatic ilm_ws_region_e port_region(int unsigned port, logic pick);
    if (port == WsReadSfa) begin
      return pick ? ILM_WS_PRECODER : ILM_WS_FILTER;
    end
    return pick ? ILM_WS_RECORD : ILM_WS_FEEDBACK;
  endfunction

  logic                             running;
  logic        [WsReaders-1:0]      read_held;
  ilm_ws_req_t [WsReaders-1:0]      held_req;
  logic        [WsReaders-1:0][1:0] streams_open;
  logic                             finish;

  assign running = active_slot.valid && !active_done;

  always_comb begin
    for (int r = 0; r < WsReaders; r++) begin
      req_valid[r]  = read_held[r] || (running && &stim.read[r].valid_go);
      req[r].group  = read_held[r] ? held_req[r].group : GroupW'(stim.read[r].group);
      req[r].region = read_held[r] ? held_req[r].region : port_region(r, stim.read[r].region[0]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_held <= '0;
      held_req <= '0;
      streams_open <= '0;
    end else begin
      read_held <= req_valid & ~req_ready;
      held_req  <= req;
      for (int r = 0; r < WsReaders; r++) begin
        streams_open[r] <= streams_open[r] + 2'(req_valid[r] && req_ready[r])
            - 2'(rsp_valid[r] && rsp[r].last);
      end
    end
  end

  // datapath drain, as ilm_io reports it

  // the slot finishes only once every refill has been answered, because its last vector
  // has then left the combiner
  assign finish = &stim.finish_go && !active_done && req_valid == '0 && streams_open == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_done <= 1'b1;
    end else if (swap) begin
      active_done <= 1'b0;
    end else if (finish) begin
      active_done <= 1'b1;
    end
  end

endmodule
