`include "ilm_typedef.svh"

module ilm_sched_syn
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgImpl
) (
    clk,
    rst_n,
    commit_req,
    write_page,
    write_page_valid,
    page_clear,
    desc_rd_page,
    desc_rd_index,
    desc_rd_data,
    page_cfg,
    page_state,
    page_tag,
    next_tag,
    tag_load,
    tag_load_value,
    deadline,
    events,
    pending_slot,
    active_slot,
    pending_cfg,
    active_cfg,
    pending_alloc_index,
    pending_alloc,
    active_alloc_index,
    active_alloc,
    ue_totals,
    ce_first_beat,
    retire,
    retire_seq,
    active_done,
    swap,
    active_bank
);

  `ILM_TYPEDEF_ALL(Cfg)

  input logic clk;
  input logic rst_n;
  input logic commit_req;
  output logic [PageW-1:0] write_page;
  output logic write_page_valid;
  output logic [NumPages-1:0] page_clear;
  output logic [PageW-1:0] desc_rd_page;
  output logic [3:0] desc_rd_index;
  input ilm_desc_t desc_rd_data;
  input ilm_slot_cfg_t [NumPages-1:0] page_cfg;
  output ilm_page_e [NumPages-1:0] page_state;
  output logic [NumPages-1:0][TagW-1:0] page_tag;
  output logic [TagW-1:0] next_tag;
  input logic tag_load;
  input logic [TagW-1:0] tag_load_value;
  input logic [DeadlineW-1:0] deadline;
  output ilm_sched_events_t events;
  output ilm_slot_t pending_slot;
  output ilm_slot_t active_slot;
  output ilm_slot_cfg_t pending_cfg;
  output ilm_slot_cfg_t active_cfg;
  input logic [4:0] pending_alloc_index;
  output ilm_alloc_t pending_alloc;
  input logic [4:0] active_alloc_index;
  output ilm_alloc_t active_alloc;
  output ilm_ue_totals_t ue_totals;
  input logic ce_first_beat;
  input logic retire;
  input logic [SeqW-1:0] retire_seq;
  input logic active_done;
  output logic swap;
  output logic active_bank;

  ilm_sched #(
      .Cfg   (Cfg),
      .AllocT(ilm_alloc_t)
  ) u_sched (
      .clk                (clk),
      .rst_n              (rst_n),
      .commit_req         (commit_req),
      .write_page         (write_page),
      .write_page_valid   (write_page_valid),
      .page_clear         (page_clear),
      .desc_rd_page       (desc_rd_page),
      .desc_rd_index      (desc_rd_index),
      .desc_rd_data       (desc_rd_data),
      .page_cfg           (page_cfg),
      .page_state         (page_state),
      .page_tag           (page_tag),
      .next_tag           (next_tag),
      .tag_load           (tag_load),
      .tag_load_value     (tag_load_value),
      .deadline           (deadline),
      .events             (events),
      .pending_slot       (pending_slot),
      .active_slot        (active_slot),
      .pending_cfg        (pending_cfg),
      .active_cfg         (active_cfg),
      .pending_alloc_index(pending_alloc_index),
      .pending_alloc      (pending_alloc),
      .active_alloc_index (active_alloc_index),
      .active_alloc       (active_alloc),
      .ue_totals          (ue_totals),
      .ce_first_beat      (ce_first_beat),
      .retire             (retire),
      .retire_seq         (retire_seq),
      .active_done        (active_done),
      .swap               (swap),
      .active_bank        (active_bank)
  );

endmodule
