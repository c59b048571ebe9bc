module ilm_chase_fill
  import ilm_pkg::*;
#(
    parameter int unsigned FeedbackWords = MaxLayers,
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
    input  ilm_ws_rsp_t ws_rsp,

    input  logic               arrive,
    input  logic [ GroupW-1:0] arrive_group,
    input  logic               arrive_next_valid,
    input  logic [ GroupW-1:0] arrive_next_group,
    output logic               arrive_entry,
    input  logic [Entries-1:0] hold,

    output logic [Entries-1:0][FeedbackWords-1:0][WordW-1:0] feedback,
    output logic [Entries-1:0][WsRecordWords-1:0][WordW-1:0] record,
    output logic                                             publish,
    output logic                                             publish_entry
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
  logic                         fill_record_next;
  logic                         fill_discard;
  logic        [WordIndexW-1:0] fill_count;

  logic        [WordIndexW-1:0] region_words;
  logic                         region_done;
  logic                         start;
  logic                         start_entry;
  logic                         done;

  assign region_words = fill_record ? WordIndexW'(WsRecordWords) : WordIndexW'(FeedbackWords);
  assign region_done  = ws_rsp_valid && ws_rsp.last;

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
    fill_record_next = fill_record;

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
        fill_record_next = 1'b1;
      end else begin
        fill_state_step = FillIdle;
      end
    end

    fill_state_next = fill_state_step;
    if (start) begin
      fill_state_next  = FillFeedback;
      fill_record_next = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_state <= FillIdle;
      fill_record <= 1'b0;
      publish <= 1'b0;
      publish_entry <= 1'b0;
    end else begin
      fill_state <= fill_state_next;
      fill_record <= fill_record_next;
      publish <= done;
      publish_entry <= fill_entry;
    end
  end

  // entry contents

  logic write_valid;

  assign write_valid = ws_rsp_valid && !fill_discard;

  always_ff @(posedge clk) begin
    if (write_valid) begin
      for (int w = 0; w < FeedbackWords; w++) begin
        if (!fill_record && ws_rsp.word == WordIndexW'(w)) begin
          feedback[fill_entry][w] <= ws_rsp.data;
        end
      end
      for (int w = 0; w < WsRecordWords; w++) begin
        if (fill_record && ws_rsp.word == WordIndexW'(w)) begin
          record[fill_entry][w] <= ws_rsp.data;
        end
      end
    end
  end

  // outputs

  assign ws_req_valid  = fill_state == FillFeedback || fill_state == FillRecord;
  assign ws_req.group  = fill_group;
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
  ilm_chase_fill_no_held_write :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> !hold[fill_entry]);
  ilm_chase_fill_no_held_start :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !hold[start_entry]);
`endif

endmodule
