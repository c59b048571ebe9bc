`include "ilm_typedef.svh"

module ilm_regs_syn
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgImpl
) (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq,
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
    pending_slot,
    active_slot,
    sched_events,
    io_events,
    count_inc,
    deadline,
    idle_timeout
);

  `ILM_TYPEDEF_ALL(Cfg)

  input logic clk;
  input logic rst_n;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [ApbAddrW-1:0] paddr;
  input logic [ApbDataW-1:0] pwdata;
  input logic [3:0] pstrb;
  input logic [2:0] pprot;
  output logic [ApbDataW-1:0] prdata;
  output logic pready;
  output logic pslverr;
  output logic irq;
  output logic commit_req;
  input logic [PageW-1:0] write_page;
  input logic write_page_valid;
  input logic [NumPages-1:0] page_clear;
  input logic [PageW-1:0] desc_rd_page;
  input logic [3:0] desc_rd_index;
  output ilm_desc_t desc_rd_data;
  output ilm_slot_cfg_t [NumPages-1:0] page_cfg;
  input ilm_page_e [NumPages-1:0] page_state;
  input logic [NumPages-1:0][TagW-1:0] page_tag;
  input logic [TagW-1:0] next_tag;
  output logic tag_load;
  output logic [TagW-1:0] tag_load_value;
  input ilm_slot_t pending_slot;
  input ilm_slot_t active_slot;
  input ilm_sched_events_t sched_events;
  input ilm_io_events_t io_events;
  input ilm_count_inc_t count_inc;
  output logic [DeadlineW-1:0] deadline;
  output logic [TimeoutW-1:0] idle_timeout;

  ilm_regs #(
      .Cfg      (Cfg),
      .CountIncT(ilm_count_inc_t)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .irq             (irq),
      .commit_req      (commit_req),
      .write_page      (write_page),
      .write_page_valid(write_page_valid),
      .page_clear      (page_clear),
      .desc_rd_page    (desc_rd_page),
      .desc_rd_index   (desc_rd_index),
      .desc_rd_data    (desc_rd_data),
      .page_cfg        (page_cfg),
      .page_state      (page_state),
      .page_tag        (page_tag),
      .next_tag        (next_tag),
      .tag_load        (tag_load),
      .tag_load_value  (tag_load_value),
      .pending_slot    (pending_slot),
      .active_slot     (active_slot),
      .sched_events    (sched_events),
      .io_events       (io_events),
      .count_inc       (count_inc),
      .deadline        (deadline),
      .idle_timeout    (idle_timeout)
  );

endmodule
