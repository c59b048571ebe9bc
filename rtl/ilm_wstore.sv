module ilm_wstore
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter type WsWriteT,
    parameter type WsRspT
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic active_bank,

    input  logic    write_valid,
    output logic    write_ready,
    input  WsWriteT write,

    output logic            retire,
    output logic [SeqW-1:0] retire_seq,

    input  logic        [WsReaders-1:0] req_valid,
    output logic        [WsReaders-1:0] req_ready,
    input  ilm_ws_req_t [WsReaders-1:0] req,
    output logic        [WsReaders-1:0] rsp_valid,
    output WsRspT       [WsReaders-1:0] rsp
);

  localparam int unsigned WordIdxW = 7;
  localparam int unsigned Stride = ws_stride(Cfg);

  // record layout as the writers see it
  localparam int unsigned FilterWords = ws_filter_words(Cfg);
  localparam int unsigned FeedbackWords = ws_feedback_words(Cfg);
  localparam int unsigned PrecoderWords = ws_precoder_words(Cfg);
  localparam int unsigned FeedbackBase = ws_feedback_base(Cfg);
  localparam int unsigned RecordBase = ws_record_base(Cfg);
  localparam int unsigned PrecoderBase = ws_precoder_base(Cfg);

  localparam int unsigned RecordWords = ws_record_words(Cfg);

  // Each reader has a store of its own. The group record word goes to both, so the combiner
  // reads its filter and that word as one stream. Combiner words hold ws_entries coefficients
  // in macros of WordW bits side by side, detector words are WordW bits.
  localparam int unsigned GroupRecordWord = ws_group_record_word(Cfg);
  localparam int unsigned CombinerStride = FilterWords + 1 + PrecoderWords;
  localparam int unsigned DetectorStride = FeedbackWords + RecordWords;
  localparam int unsigned CombinerW = ws_word_w(Cfg);
  localparam int unsigned DataW = $bits(write.data);

  // a per-PRB group lasts 48 cycles, and each reader's words of one group must fit in 36
  localparam int unsigned GroupReadMax = 36;

  if (CombinerW % WordW != 0 || DataW != CombinerW) begin : g_bad_width
    $error("ilm_wstore: combiner words must be whole detector words, as wide as the write data");
  end
  if (FilterWords + 1 > GroupReadMax || PrecoderWords > GroupReadMax ||
      FeedbackWords + RecordWords > GroupReadMax) begin : g_bad_group_reads
    $error("ilm_wstore: a group's reads do not fit the 36 cycles of a reader");
  end
  if (Stride > 2 ** $bits(write.word)) begin : g_bad_stride
    $error("ilm_wstore: the write word index is too narrow for the group layout");
  end

  // first and last word of each region in its store
  localparam int unsigned Regions = 2 ** $bits(ilm_ws_region_e);
  localparam logic [Regions-1:0][WordIdxW-1:0] RegionOffset = '{
      ILM_WS_PRECODER: WordIdxW'(FilterWords + 1),
      ILM_WS_RECORD: WordIdxW'(FeedbackWords),
      default: '0
  };
  localparam logic [Regions-1:0][WordIdxW-1:0] RegionLast = '{
      ILM_WS_FILTER: WordIdxW'(FilterWords),
      ILM_WS_FEEDBACK: WordIdxW'(FeedbackWords - 1),
      ILM_WS_RECORD: WordIdxW'(RecordWords - 1),
      ILM_WS_PRECODER: WordIdxW'(PrecoderWords - 1)
  };

  // reader of each region
  localparam int unsigned ReaderW = $clog2(WsReaders);
  localparam logic [Regions-1:0][ReaderW-1:0] RegionReader = '{
      ILM_WS_FILTER: ReaderW'(WsReadSfa),
      ILM_WS_FEEDBACK: ReaderW'(WsReadChase),
      ILM_WS_RECORD: ReaderW'(WsReadChase),
      ILM_WS_PRECODER: ReaderW'(WsReadSfa)
  };

  // write path

  logic                               wr_valid;
  logic                               wr_bank;
  logic [WsReaders-1:0]               wr_store;
  logic [CombinerW-1:0]               wr_data;
  logic                               wr_last;
  logic [     SeqW-1:0]               wr_seq;
  logic [WsReaders-1:0]               write_store;
  logic [WsReaders-1:0][WordIdxW-1:0] write_offset;

  assign write_ready = 1'b1;

  // word of the writers' layout to word of each store
  always_comb begin
    int unsigned word;
    word = 32'(write.word);
    write_store = '0;
    write_offset = '0;
    if (word < FilterWords) begin
      write_store[WsReadSfa]  = 1'b1;
      write_offset[WsReadSfa] = WordIdxW'(word);
    end else if (word < RecordBase) begin
      write_store[WsReadChase]  = 1'b1;
      write_offset[WsReadChase] = WordIdxW'(word - FeedbackBase);
    end else if (word < PrecoderBase) begin
      write_store[WsReadChase]  = 1'b1;
      write_offset[WsReadChase] = WordIdxW'(FeedbackWords + word - RecordBase);
      if (word == RecordBase + GroupRecordWord) begin
        write_store[WsReadSfa]  = 1'b1;
        write_offset[WsReadSfa] = WordIdxW'(FilterWords);
      end
    end else begin
      write_store[WsReadSfa]  = 1'b1;
      write_offset[WsReadSfa] = WordIdxW'(FilterWords + 1 + word - PrecoderBase);
    end
  end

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
      wr_bank  <= !active_bank;
      wr_store <= write_store;
      wr_data  <= write.data;
      wr_seq   <= write.seq;
    end
  end

  // read ports, one per reader

  for (genvar port = 0; port < WsReaders; port++) begin : g_port
    localparam int unsigned PortStride = (port == WsReadSfa) ? CombinerStride : DetectorStride;
    localparam int unsigned Words = Cfg.prbs * PortStride;
    localparam int unsigned AddrW = $clog2(Words);
    localparam int unsigned Columns = ((port == WsReadSfa) ? CombinerW : WordW) / WordW;

    logic                          stream_busy;
    logic                          stream_ending;
    logic                          take;
    logic           [WordIdxW-1:0] st_word;
    logic           [WordIdxW-1:0] st_last_word;
    logic           [   AddrW-1:0] st_base;
    logic           [  GroupW-1:0] st_group;
    ilm_ws_region_e                st_region;
    logic           [   AddrW-1:0] rd_addr;
    logic           [   AddrW-1:0] wr_addr;

    // a new request starts in the cycle the previous one issues its last word
    assign stream_ending = stream_busy && st_word == st_last_word;
    assign take = req_valid[port] && (!stream_busy || stream_ending);
    assign req_ready[port] = take;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stream_busy <= 1'b0;
        st_word <= '0;
      end else begin
        if (take) begin
          stream_busy <= 1'b1;
          st_word <= '0;
        end else if (stream_ending) begin
          stream_busy <= 1'b0;
        end else if (stream_busy) begin
          st_word <= st_word + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (take) begin
        st_base <= AddrW'(req[port].group * AddrW'(PortStride))
            + AddrW'(RegionOffset[req[port].region]);
        st_last_word <= RegionLast[req[port].region];
        st_group <= req[port].group;
        st_region <= req[port].region;
      end
    end

    assign rd_addr = st_base + AddrW'(st_word);

    always_ff @(posedge clk) begin
      if (write_valid) begin
        wr_addr <= AddrW'(write.group * AddrW'(PortStride)) + AddrW'(write_offset[port]);
      end
    end

    // banks

    logic [1:0]                         bank_en;
    logic [1:0]                         bank_we;
    logic [1:0][  AddrW-1:0]            bank_addr;
    logic [1:0][Columns-1:0][WordW-1:0] bank_rdata;

    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      assign bank_we[bank]   = wr_valid && wr_store[port] && wr_bank == 1'(bank);
      assign bank_en[bank]   = bank_we[bank] || (stream_busy && active_bank == 1'(bank));
      assign bank_addr[bank] = bank_we[bank] ? wr_addr : rd_addr;

      for (genvar column = 0; column < Columns; column++) begin : g_column
        ilm_ram_sp #(
            .Words(Words),
            .Width(WordW)
        ) u_ram (
            .clk  (clk),
            .en   (bank_en[bank]),
            .we   (bank_we[bank]),
            .addr (bank_addr[bank]),
            .wdata(wr_data[column*WordW+:WordW]),
            .rdata(bank_rdata[bank][column])
        );
      end
    end

    // response

    logic                          out_valid;
    logic                          out_bank;
    logic           [  GroupW-1:0] out_group;
    logic           [WordIdxW-1:0] out_word;
    logic                          out_last;
    ilm_ws_region_e                out_region;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_valid <= 1'b0;
      end else begin
        out_valid <= stream_busy;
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

    assign rsp_valid[port] = out_valid;

    always_comb begin
      rsp[port] = '0;
      rsp[port].group = out_group;
      rsp[port].word = out_word;
      rsp[port].data = DataW'(bank_rdata[out_bank]);
      rsp[port].last = out_last;
    end

`ifndef SYNTHESIS
    logic                rsp_open;
    logic [WordIdxW-1:0] rsp_word;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rsp_open <= 1'b0;
        rsp_word <= '0;
      end else if (out_valid) begin
        rsp_open <= !out_last;
        rsp_word <= out_word;
      end
    end

    // the banks must not swap in the middle of a read stream
    ilm_wstore_read_one_bank :
    assert property (@(posedge clk) disable iff (!rst_n) stream_busy && !stream_ending |=> $stable(
        active_bank
    ));
    ilm_wstore_bank_port_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_valid && wr_store[port] && stream_busy |-> wr_bank != active_bank);
    ilm_wstore_req_group_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        take |-> req[port].group < GroupW'(Cfg.prbs));
    ilm_wstore_req_region :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[port] |-> RegionReader[req[port].region] == ReaderW'(port));
    // a request waits only for the stream in progress on its own port
    ilm_wstore_req_wait_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[port] && !req_ready[port] |-> stream_busy && !stream_ending);
    ilm_wstore_req_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[port] && !req_ready[port] |=> req_valid[port] && $stable(
        req[port]
    ));
    ilm_wstore_rsp_first :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid && !rsp_open |-> out_word == '0);
    ilm_wstore_rsp_next :
    assert property (@(posedge clk) disable iff (!rst_n)
        rsp_open |-> out_valid && out_word == rsp_word + 1'b1);
    ilm_wstore_rsp_complete :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid |-> out_last == (out_word == RegionLast[out_region]));

    // cycles this port spends on one group, a record stream counting with its feedback
    logic                        group_open;
    logic           [GroupW-1:0] group_last;
    ilm_ws_region_e              group_region;
    logic           [       6:0] group_cycles;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_open   <= 1'b0;
        group_last   <= '0;
        group_region <= ILM_WS_FILTER;
        group_cycles <= '0;
      end else begin
        if (take) begin
          group_open   <= 1'b1;
          group_last   <= req[port].group;
          group_region <= req[port].region;
        end
        if (take && !(group_open && req[port].group == group_last &&
                      group_region == ILM_WS_FEEDBACK && req[port].region == ILM_WS_RECORD)) begin
          group_cycles <= '0;
        end else if (stream_busy) begin
          group_cycles <= group_cycles + 1'b1;
        end
      end
    end

    ilm_wstore_group_read_cycles :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(group_cycles) <= GroupReadMax);
`endif
  end

`ifndef SYNTHESIS
  logic            seen_retire;
  logic [SeqW-1:0] prev_retire_seq;
  logic            write_open;
  logic [SeqW-1:0] write_open_seq;
  logic            seen_job;
  logic [SeqW-1:0] last_job_seq;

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
    end else if (retire) begin
      seen_retire <= 1'b1;
      prev_retire_seq <= retire_seq;
    end
  end

  ilm_wstore_write_pending_bank :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> wr_bank != active_bank);
  ilm_wstore_write_stored :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> write_store != '0);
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
      write_valid |-> write.group < GroupW'(Cfg.prbs) && 32'(write.word) < Stride);
  ilm_wstore_grant_granted :
  assert property (@(posedge clk) disable iff (!rst_n) (req_ready & ~req_valid) == '0);
  ilm_wstore_write_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid && !write_ready |=> write_valid && $stable(
      write
  ));
`endif

endmodule
