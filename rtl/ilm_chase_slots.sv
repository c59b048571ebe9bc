module ilm_chase_slots
  import ilm_pkg::*;
#(
    parameter int unsigned Slots = 3,
    parameter int unsigned SlotHold = 48,
    localparam int unsigned SlotW = $clog2(Slots),
    localparam int unsigned Entries = 2
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input logic swap,
    input logic start,
    input logic start_entry,
    input logic arrive,
    input logic arrive_open,
    input logic arrive_entry,
    input logic word_valid,
    input logic word_entry,

    output logic [Entries-1:0]            hold,
    output logic [  SlotW-1:0]            arrive_slot,
    output logic [Entries-1:0][SlotW-1:0] entry_slot
);

  localparam int unsigned DrainW = $clog2(SlotHold + 1);

  logic [  Slots-1:0][DrainW-1:0] drain;
  logic [Entries-1:0]             bound;
  logic [Entries-1:0][ SlotW-1:0] pick;
  logic                           open;
  logic [  SlotW-1:0]             open_slot;

  // A fill writes into a slot that no vector in flight reads and that the other entry does not
  // hold, so the entry it replaces keeps its own slot until its last vector has left the stages.
  // The group still arriving keeps its slot too, because its entry can be handed to the group
  // after next before its last vector gets here.
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      logic found;
      found   = 1'b0;
      pick[e] = '0;
      for (int s = Slots - 1; s >= 0; s--) begin
        if (drain[s] == '0 && !(bound[1-e] && entry_slot[1-e] == SlotW'(s))
            && !(open && open_slot == SlotW'(s))) begin
          found   = 1'b1;
          pick[e] = SlotW'(s);
        end
      end
      hold[e] = !found;
    end
  end

  // later vectors of a group stay in the slot its first vector found
  assign arrive_slot = arrive_open ? entry_slot[arrive_entry] : open_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open <= 1'b0;
      open_slot <= '0;
    end else if (swap) begin
      open <= 1'b0;
    end else if (arrive && arrive_open) begin
      open <= 1'b1;
      open_slot <= arrive_slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound <= '0;
      entry_slot <= '0;
    end else begin
      if (swap) begin
        bound <= '0;
      end
      if (start) begin
        bound[start_entry] <= 1'b1;
        entry_slot[start_entry] <= pick[start_entry];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if (arrive && arrive_slot == SlotW'(s)) begin
          drain[s] <= DrainW'(SlotHold);
        end else if (drain[s] != '0) begin
          drain[s] <= drain[s] - 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  ilm_chase_slots_arrive_bound :
  assert property (@(posedge clk) disable iff (!rst_n) arrive && arrive_open |-> bound[arrive_entry]);
  ilm_chase_slots_arrive_open :
  assert property (@(posedge clk) disable iff (!rst_n) arrive && !arrive_open |-> open);
  ilm_chase_slots_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      word_valid |-> bound[word_entry] && drain[entry_slot[word_entry]] == '0
      && !(open && open_slot == entry_slot[word_entry]));
  ilm_chase_slots_wait :
  cover property (@(posedge clk) disable iff (!rst_n) hold != '0);
  ilm_chase_slots_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      bound[0] && bound[1] |-> entry_slot[0] != entry_slot[1]);
`endif

endmodule
