module ilm_chase_fill
  import ilm_pkg::*;
#(
    parameter int unsigned FeedbackWords = 8,
    parameter int unsigned RecordWords = 2,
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
    input  ilm_prefetch_t    prefetch,
    output ilm_cache_state_t cache_state,

    output logic        ws_req_valid,
    input  logic        ws_req_ready,
    output ilm_ws_req_t ws_req,
    input  logic        ws_rsp_valid,
    // the detector store's words sit in the low WordW bits of a wider combiner-store word
    /* verilator lint_off UNUSEDSIGNAL */
    input  WsRspT       ws_rsp,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic               arrive,
    input  logic [ GroupW-1:0] arrive_group,
    input  logic               arrive_next_valid,
    input  logic [ GroupW-1:0] arrive_next_group,
    output logic               arrive_entry,
    input  logic [Entries-1:0] hold,

    output logic start,
    output logic start_entry,

    output logic                  word_valid,
    output logic                  word_entry,
    output logic                  word_record,
    output logic [WordIndexW-1:0] word_index,
    output logic [     WordW-1:0] word_data
);

  // the record region is asked for as soon as the feedback region is granted, so the two streams
  // follow each other on the port without a turnaround
  typedef enum logic [1:0] {
    FillIdle,
    FillFeedback,
    FillRecord,
    FillWait
  } fill_state_e;

  fill_state_e                  fill_state;
  fill_state_e                  fill_state_step;
  fill_state_e                  fill_state_next;
  logic                         fill_entry;
  logic        [    GroupW-1:0] fill_group;
  logic                         fill_record;
  logic                         fill_record_step;
  logic                         fill_record_next;
  logic                         fill_discard;
  logic        [WordIndexW-1:0] fill_count;

  logic        [WordIndexW-1:0] region_words;
  logic                         region_done;
  // a completed fill needs no further action here, as its words were written as they came
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         done;
  /* verilator lint_on UNUSEDSIGNAL */

  assign region_words = fill_record ? WordIndexW'(RecordWords) : WordIndexW'(FeedbackWords);
  assign region_done  = ws_rsp_valid && ws_rsp.last;

  ilm_coef_entries #(
      .PrefetchReplaces(1'b1)
  ) u_entries (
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
      .busy             (hold),
      .fill_idle        (fill_state == FillIdle),
      .fill_running     (fill_state_step != FillIdle),
      .word_valid       (ws_rsp_valid),
      .region_done      (region_done),
      .region_words     (region_words),
      .fill_done        (region_done && fill_record),
      .start            (start),
      .start_entry      (start_entry),
      .fill_entry       (fill_entry),
      .fill_group       (fill_group),
      .fill_discard     (fill_discard),
      .fill_count       (fill_count),
      .filled           (done)
  );

  // requests, then response words with the feedback region first

  always_comb begin
    fill_state_step  = fill_state;
    fill_record_step = fill_record;

    case (fill_state)
      FillFeedback: begin
        if (ws_req_ready) begin
          fill_state_step = FillRecord;
        end
      end
      FillRecord: begin
        if (ws_req_ready) begin
          fill_state_step = FillWait;
        end
      end
      default: ;
    endcase

    if (region_done) begin
      if (!fill_record) begin
        fill_record_step = 1'b1;
      end else begin
        fill_state_step = FillIdle;
      end
    end
  end

  // kept apart from the step above, which the entries read before they decide on a start
  always_comb begin
    fill_state_next  = fill_state_step;
    fill_record_next = fill_record_step;
    if (start) begin
      fill_state_next  = FillFeedback;
      fill_record_next = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_state  <= FillIdle;
      fill_record <= 1'b0;
    end else begin
      fill_state  <= fill_state_next;
      fill_record <= fill_record_next;
    end
  end

  // words for the slot of the fill's entry

  assign word_valid = ws_rsp_valid && !fill_discard;
  assign word_entry = fill_entry;
  assign word_record = fill_record;
  assign word_index = ws_rsp.word;
  assign word_data = ws_rsp.data[WordW-1:0];

  // requests

  assign ws_req_valid = fill_state == FillFeedback || fill_state == FillRecord;
  assign ws_req.group = fill_group;
  assign ws_req.region = (fill_state == FillRecord) ? ILM_WS_RECORD : ILM_WS_FEEDBACK;

`ifndef SYNTHESIS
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

  ilm_chase_fill_rsp_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      ws_rsp_valid |-> fill_state == FillRecord || fill_state == FillWait);
  ilm_chase_fill_record_after :
  assert property (@(posedge clk) disable iff (!rst_n)
      ws_rsp_valid && fill_record |-> fill_state == FillWait);
  ilm_chase_fill_rsp_group :
  assert property (@(posedge clk) disable iff (!rst_n) ws_rsp_valid |-> ws_rsp.group == fill_group);
  ilm_chase_fill_rsp_word :
  assert property (@(posedge clk) disable iff (!rst_n) ws_rsp_valid |-> ws_rsp.word < region_words);
  ilm_chase_fill_rsp_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      ws_rsp_valid |-> ws_rsp.last == (fill_count + 1'b1 == region_words));
  ilm_chase_fill_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ws_req_valid && !ws_req_ready |=> ws_req_valid && $stable(
      ws_req
  ));
  ilm_chase_fill_no_held_start :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !hold[start_entry]);
`endif

endmodule
