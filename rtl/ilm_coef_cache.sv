module ilm_coef_cache
  import ilm_pkg::*;
#(
    parameter int unsigned FilterWords = 0,
    parameter int unsigned PrecoderWords = 0,
    // an uplink fill is one stream of the filter words and then the group record, which ilm_sfa
    // takes as this word of the record region
    parameter int unsigned GroupRecordWord = 1,
    parameter int unsigned DataW = WordW,
    parameter type WsRspT,
    localparam int unsigned Entries = 2,
    localparam int unsigned WordIndexW = 7
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic             swap,
    // a cache that never serves the downlink leaves this open
    input  logic             dl = 1'b0,
    input  ilm_prefetch_t    prefetch,
    output ilm_cache_state_t cache_state,

    output logic        ws_req_valid,
    input  logic        ws_req_ready,
    output ilm_ws_req_t ws_req,
    input  logic        ws_rsp_valid,
    input  WsRspT       ws_rsp,

    input  logic               arrive,
    input  logic [ GroupW-1:0] arrive_group,
    input  logic               arrive_next_valid,
    input  logic [ GroupW-1:0] arrive_next_group,
    output logic               arrive_entry,
    input  logic [Entries-1:0] busy,

    output logic                  write_valid,
    output logic                  write_entry,
    output logic                  write_record,
    output logic [WordIndexW-1:0] write_word,
    output logic [     DataW-1:0] write_data
);

  typedef enum logic [1:0] {
    FillIdle,
    FillRequest,
    FillWait
  } fill_state_e;

  fill_state_e                  fill_state;
  fill_state_e                  fill_state_step;
  fill_state_e                  fill_state_next;
  logic                         fill_entry;
  logic        [    GroupW-1:0] fill_group;
  logic                         fill_dl;
  logic                         fill_dl_next;
  logic                         fill_discard;
  logic        [WordIndexW-1:0] fill_count;

  logic        [WordIndexW-1:0] region_words;
  logic                         region_done;
  logic                         rsp_record;
  logic                         start;
  logic                         start_entry;

  assign region_words = fill_dl ? WordIndexW'(PrecoderWords) : WordIndexW'(FilterWords + 1);
  assign region_done  = fill_state == FillWait && ws_rsp_valid && ws_rsp.last;
  assign rsp_record   = ws_rsp.word == region_words - 1'b1;

  // words are written out as they arrive, so the completion pulse is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic filled;
  /* verilator lint_on UNUSEDSIGNAL */

  ilm_coef_entries u_entries (
      .clk              (clk),
      .rst_n            (rst_n),
      .swap             (swap),
      .prefetch         (prefetch),
      .cache_state      (cache_state),
      .arrive           (arrive),
      .arrive_group     (arrive_group),
      .arrive_next_valid(arrive_next_valid),
      .arrive_next_group(arrive_next_group),
      .arrive_entry     (arrive_entry),
      .busy             (busy),
      .fill_idle        (fill_state == FillIdle),
      .fill_running     (fill_state_step != FillIdle),
      .word_valid       (fill_state == FillWait && ws_rsp_valid),
      .region_done      (region_done),
      .region_words     (region_words),
      .fill_done        (region_done),
      .start            (start),
      .start_entry      (start_entry),
      .fill_entry       (fill_entry),
      .fill_group       (fill_group),
      .fill_discard     (fill_discard),
      .fill_count       (fill_count),
      .filled           (filled)
  );

  // request, then the region's words

  always_comb begin
    fill_state_step = fill_state;
    fill_dl_next    = fill_dl;

    case (fill_state)
      FillRequest: begin
        if (ws_req_ready) begin
          fill_state_step = FillWait;
        end
      end
      FillWait: begin
        if (region_done) begin
          fill_state_step = FillIdle;
        end
      end
      default: ;
    endcase

    fill_state_next = fill_state_step;
    if (start) begin
      fill_state_next = FillRequest;
      fill_dl_next = dl;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_state <= FillIdle;
      fill_dl    <= 1'b0;
    end else begin
      fill_state <= fill_state_next;
      fill_dl    <= fill_dl_next;
    end
  end

  // outputs

  assign ws_req_valid = fill_state == FillRequest;
  assign ws_req.group = fill_group;
  assign ws_req.region = fill_dl ? ILM_WS_PRECODER : ILM_WS_FILTER;

  assign write_valid = fill_state == FillWait && ws_rsp_valid && !fill_discard;
  assign write_entry = fill_entry;
  // either record is the last word of its region
  assign write_record = rsp_record;
  assign write_word = (rsp_record && !fill_dl) ? WordIndexW'(GroupRecordWord) : ws_rsp.word;
  assign write_data = ws_rsp.data;

`ifndef SYNTHESIS
  localparam int unsigned UplinkWords = FilterWords + 1;
  localparam int unsigned EntryWords = UplinkWords > PrecoderWords ? UplinkWords : PrecoderWords;

  logic [Entries-1:0]                 entry_dl;
  logic [Entries-1:0][EntryWords-1:0] needed;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      needed[e] = entry_dl[e] ? EntryWords'((64'd1 << PrecoderWords) - 1)
                              : EntryWords'((64'd1 << UplinkWords) - 1);
    end
  end

  logic [Entries-1:0][EntryWords-1:0] received;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      received <= '0;
      entry_dl <= '0;
    end else begin
      if (start) begin
        received[start_entry] <= '0;
        entry_dl[start_entry] <= dl;
      end
      if (write_valid) begin
        received[write_entry][32'(ws_rsp.word)] <= 1'b1;
      end
    end
  end

  // refill bookkeeping and its rules
  ilm_refill_observer u_refill_observer (
      .clk              (clk),
      .rst_n            (rst_n),
      .swap             (swap),
      .prefetch         (prefetch),
      .cache_state      (cache_state),
      .ws_req_valid     (ws_req_valid),
      .ws_req_ready     (ws_req_ready),
      .ws_rsp_valid     (ws_rsp_valid),
      .ws_rsp_last      (ws_rsp.last),
      .arrive           (arrive),
      .arrive_group     (arrive_group),
      .arrive_next_valid(arrive_next_valid),
      .arrive_next_group(arrive_next_group)
  );

  ilm_coef_cache_rsp_pending :
  assert property (@(posedge clk) disable iff (!rst_n) ws_rsp_valid |-> fill_state == FillWait);
  ilm_coef_cache_rsp_group :
  assert property (@(posedge clk) disable iff (!rst_n) ws_rsp_valid |-> ws_rsp.group == fill_group);
  ilm_coef_cache_rsp_word :
  assert property (@(posedge clk) disable iff (!rst_n) ws_rsp_valid |-> ws_rsp.word < region_words);
  ilm_coef_cache_rsp_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      ws_rsp_valid |-> ws_rsp.last == (fill_count + 1'b1 == region_words));
  ilm_coef_cache_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ws_req_valid && !ws_req_ready |=> ws_req_valid && $stable(
      ws_req
  ));
  ilm_coef_cache_valid_complete_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      cache_state.valid[0] |-> (received[0] & needed[0]) == needed[0]);
  ilm_coef_cache_valid_complete_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      cache_state.valid[1] |-> (received[1] & needed[1]) == needed[1]);
  // the direction changes only with a flush, so no fill crosses it
  ilm_coef_cache_fill_direction :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> fill_dl == dl);
  ilm_coef_cache_dl_words :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !dl || PrecoderWords != 0);
  ilm_coef_cache_ul_words :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> dl || FilterWords != 0);
`endif

endmodule
