module ilm_wstore
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic active_bank,

    input  logic          write_valid,
    output logic          write_ready,
    input  ilm_ws_write_t write,

    output logic            retire,
    output logic [SeqW-1:0] retire_seq,

    input  logic        [WsReaders-1:0] req_valid,
    output logic        [WsReaders-1:0] req_ready,
    input  ilm_ws_req_t [WsReaders-1:0] req,
    output logic        [WsReaders-1:0] rsp_valid,
    output ilm_ws_rsp_t                 rsp
);

  localparam int unsigned Words = ws_words(Cfg);
  localparam int unsigned AddrW = $clog2(Words);
  localparam int unsigned Stride = ws_stride(Cfg);
  localparam int unsigned WordIdxW = 7;
  localparam int unsigned ReaderW = $clog2(WsReaders);

  function automatic logic [AddrW-1:0] region_base(ilm_ws_region_e region);
    case (region)
      ILM_WS_FEEDBACK: return AddrW'(ws_feedback_base(Cfg));
      ILM_WS_RECORD: return AddrW'(ws_record_base(Cfg));
      ILM_WS_PRECODER: return AddrW'(ws_precoder_base(Cfg));
      default: return '0;
    endcase
  endfunction

  function automatic logic [WordIdxW-1:0] region_last(ilm_ws_region_e region);
    case (region)
      ILM_WS_FEEDBACK: return WordIdxW'(ws_feedback_words(Cfg) - 1);
      ILM_WS_RECORD: return WordIdxW'(WsRecordWords - 1);
      ILM_WS_PRECODER: return WordIdxW'(ws_precoder_words(Cfg) - 1);
      default: return WordIdxW'(ws_filter_words(Cfg) - 1);
    endcase
  endfunction

  function automatic logic [AddrW-1:0] group_base(logic [GroupW-1:0] group);
    return AddrW'(group * AddrW'(Stride));
  endfunction

  // write path

  logic             wr_valid;
  logic             wr_bank;
  logic [AddrW-1:0] wr_addr;
  logic [WordW-1:0] wr_data;
  logic             wr_last;
  logic [ SeqW-1:0] wr_seq;

  assign write_ready = 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid <= 1'b0;
      wr_last <= 1'b0;
      retire <= 1'b0;
      retire_seq <= '0;
    end else begin
      wr_valid <= write_valid;
      wr_last  <= write_valid && write.last;
      retire   <= wr_valid && wr_last;
      if (wr_valid && wr_last) begin
        retire_seq <= wr_seq;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid) begin
      wr_bank <= !active_bank;
      wr_addr <= group_base(write.group) + AddrW'(write.word);
      wr_data <= write.data;
      wr_seq  <= write.seq;
    end
  end

  // read arbitration

  logic [  ReaderW-1:0] rr_next;
  logic [  ReaderW-1:0] grant_index;
  logic                 grant_any;
  logic [WsReaders-1:0] grant_readers;
  logic                 stream_busy;
  logic                 stream_ending;
  logic                 take;

  always_comb begin
    grant_any   = 1'b0;
    grant_index = '0;
    for (int offset = WsReaders - 1; offset >= 0; offset--) begin
      logic [ReaderW-1:0] candidate;
      candidate = ReaderW'((int'(rr_next) + offset) % WsReaders);
      if (req_valid[candidate]) begin
        grant_any   = 1'b1;
        grant_index = candidate;
      end
    end
  end

  // a reader waiting for the record region of the granted group joins the grant, so the
  // combiner and the list detector take the two record words from one read
  always_comb begin
    for (int reader = 0; reader < WsReaders; reader++) begin
      grant_readers[reader] = ReaderW'(reader) == grant_index || (req_valid[reader]
          && req[grant_index].region == ILM_WS_RECORD && req[reader].region == ILM_WS_RECORD
          && req[reader].group == req[grant_index].group);
    end
  end

  // a new request starts in the cycle the previous one issues its last word
  assign take = grant_any && (!stream_busy || stream_ending);

  assign req_ready = take ? grant_readers : '0;

  // read stream

  logic           [  ReaderW-1:0] st_reader;
  logic           [WsReaders-1:0] st_readers;
  logic           [    AddrW-1:0] st_base;
  logic           [ WordIdxW-1:0] st_word;
  logic           [ WordIdxW-1:0] st_last_word;
  logic           [   GroupW-1:0] st_group;
  ilm_ws_region_e                 st_region;

  assign stream_ending = stream_busy && st_word == st_last_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_busy <= 1'b0;
      rr_next <= '0;
      st_word <= '0;
      st_reader <= '0;
      st_readers <= '0;
    end else begin
      if (take) begin
        stream_busy <= 1'b1;
        st_word <= '0;
        st_reader <= grant_index;
        st_readers <= grant_readers;
        rr_next <= (grant_index == ReaderW'(WsReaders - 1)) ? '0 : grant_index + 1'b1;
      end else if (stream_ending) begin
        stream_busy <= 1'b0;
      end else if (stream_busy) begin
        st_word <= st_word + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      st_base <= group_base(req[grant_index].group) + region_base(req[grant_index].region);
      st_last_word <= region_last(req[grant_index].region);
      st_group <= req[grant_index].group;
      st_region <= req[grant_index].region;
    end
  end

  // banks

  logic [      1:0]            bank_en;
  logic [      1:0]            bank_we;
  logic [      1:0][AddrW-1:0] bank_addr;
  logic [      1:0][WordW-1:0] bank_rdata;
  logic [AddrW-1:0]            rd_addr;

  assign rd_addr = st_base + AddrW'(st_word);

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    assign bank_we[bank]   = wr_valid && wr_bank == 1'(bank);
    assign bank_en[bank]   = bank_we[bank] || (stream_busy && active_bank == 1'(bank));
    assign bank_addr[bank] = bank_we[bank] ? wr_addr : rd_addr;

    ilm_ram_sp #(
        .Words(Words),
        .Width(WordW)
    ) u_ram (
        .clk  (clk),
        .en   (bank_en[bank]),
        .we   (bank_we[bank]),
        .addr (bank_addr[bank]),
        .wdata(wr_data),
        .rdata(bank_rdata[bank])
    );
  end

  // response

  logic                           out_valid;
  logic                           out_bank;
  logic           [  ReaderW-1:0] out_reader;
  logic           [WsReaders-1:0] out_readers;
  logic           [   GroupW-1:0] out_group;
  logic           [ WordIdxW-1:0] out_word;
  logic                           out_last;
  ilm_ws_region_e                 out_region;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid   <= 1'b0;
      out_reader  <= '0;
      out_readers <= '0;
    end else begin
      out_valid   <= stream_busy;
      out_reader  <= st_reader;
      out_readers <= st_readers;
    end
  end

  always_ff @(posedge clk) begin
    if (stream_busy) begin
      out_bank   <= active_bank;
      out_group  <= st_group;
      out_word   <= st_word;
      out_last   <= stream_ending;
      out_region <= st_region;
    end
  end

  always_comb begin
    rsp_valid = out_valid ? out_readers : '0;
    rsp.group = out_group;
    rsp.word  = out_word;
    rsp.data  = bank_rdata[out_bank];
    rsp.last  = out_last;
  end

`ifndef SYNTHESIS
  logic                 seen_retire;
  logic [     SeqW-1:0] prev_retire_seq;
  logic                 rsp_open;
  logic [WsReaders-1:0] rsp_readers;
  logic [ WordIdxW-1:0] rsp_word;

  logic                 write_open;
  logic [     SeqW-1:0] write_open_seq;
  logic                 seen_job;
  logic [     SeqW-1:0] last_job_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_open <= 1'b0;
      write_open_seq <= '0;
      seen_job <= 1'b0;
      last_job_seq <= '0;
    end else if (write_valid && write_ready) begin
      write_open <= !write.last;
      write_open_seq <= write.seq;
      if (write.last) begin
        seen_job <= 1'b1;
        last_job_seq <= write.seq;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_retire <= 1'b0;
      prev_retire_seq <= '0;
      rsp_open <= 1'b0;
      rsp_readers <= '0;
      rsp_word <= '0;
    end else begin
      if (retire) begin
        seen_retire <= 1'b1;
        prev_retire_seq <= retire_seq;
      end
      if (out_valid) begin
        rsp_open <= !out_last;
        rsp_readers <= out_readers;
        rsp_word <= out_word;
      end
    end
  end

  ilm_wstore_write_pending_bank :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> wr_bank != active_bank);
  // the banks must not swap in the middle of a read stream
  ilm_wstore_read_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) stream_busy && !stream_ending |=> $stable(
      active_bank
  ));
  ilm_wstore_bank_port_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && stream_busy |-> wr_bank != active_bank);
  // a slot's sequence numbers may restart at zero
  ilm_wstore_retire_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire && seen_retire |-> retire_seq == prev_retire_seq + 1'b1 || retire_seq == '0);
  ilm_wstore_write_job_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid && !write.last |=> !write_valid || write.seq == $past(
      write.seq
  ));
  ilm_wstore_write_no_interleave :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid && write_open |-> write.seq == write_open_seq);
  // a slot's sequence numbers may restart at zero
  ilm_wstore_write_seq_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid && !write_open && seen_job |-> write.seq == last_job_seq + 1'b1 || write.seq == '0);
  ilm_wstore_write_group_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid |-> write.group < GroupW'(Cfg.prbs) && write.word < 7'(Stride));
  ilm_wstore_req_group_range :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> req[grant_index].group < GroupW'(Cfg.prbs));
  ilm_wstore_grant_granted :
  assert property (@(posedge clk) disable iff (!rst_n) (req_ready & ~req_valid) == '0);
  ilm_wstore_grant_one_region :
  assert property (@(posedge clk) disable iff (!rst_n) take && !$onehot(
      grant_readers
  ) |-> req[grant_index].region == ILM_WS_RECORD);
  // only a record region is shared, so every other stream goes to exactly one reader
  ilm_wstore_rsp_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_region != ILM_WS_RECORD |-> $onehot(
      rsp_valid
  ));
  ilm_wstore_rsp_reader :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> rsp_valid[out_reader]);
  ilm_wstore_record_shared :
  cover property (@(posedge clk) disable iff (!rst_n) take && !$onehot(grant_readers));
  ilm_wstore_rsp_first :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !rsp_open |-> out_word == '0);
  ilm_wstore_rsp_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_open |-> out_valid && out_readers == rsp_readers && out_word == rsp_word + 1'b1);
  ilm_wstore_rsp_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_last == (out_word == region_last(
      out_region
  )));
  ilm_wstore_write_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid && !write_ready |=> write_valid && $stable(
      write
  ));

  for (genvar reader = 0; reader < WsReaders; reader++) begin : g_req_check
    ilm_wstore_grant_same_record :
    assert property (@(posedge clk) disable iff (!rst_n)
        take && grant_readers[reader] |-> req[reader].region == req[grant_index].region
        && req[reader].group == req[grant_index].group);
    ilm_wstore_req_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[reader] && !req_ready[reader] |=> req_valid[reader] && $stable(
        req[reader]
    ));
  end
`endif

endmodule
