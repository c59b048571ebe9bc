module ilm_fifo #(
    parameter type T = logic [31:0],
    parameter int unsigned Depth = 4,
    localparam int unsigned CountW = $clog2(Depth + 1),
    localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              push_valid,
    output logic              push_ready,
    input  T                  push_data,
    output logic              pop_valid,
    input  logic              pop_ready,
    output T                  pop_data,
    output logic [CountW-1:0] count
);

  T entries[Depth];
  logic [PtrW-1:0] write_ptr;
  logic [PtrW-1:0] read_ptr;
  logic push;
  logic pop;

  assign push_ready = count != CountW'(Depth);
  assign pop_valid = count != '0;
  assign push = push_valid && push_ready;
  assign pop = pop_valid && pop_ready;
  assign pop_data = entries[read_ptr];

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      count <= '0;
    end else begin
      if (push) begin
        write_ptr <= next_ptr(write_ptr);
      end
      if (pop) begin
        read_ptr <= next_ptr(read_ptr);
      end
      count <= count + CountW'(push) - CountW'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entries[write_ptr] <= push_data;
    end
  end

`ifndef SYNTHESIS
  ilm_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid && !push_ready |=> count == CountW'(Depth) || pop);
  // a depth of 2^n - 1 fills the range of count, which makes this check constant
  /* verilator lint_off CMPCONST */
  ilm_fifo_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountW'(Depth));
  /* verilator lint_on CMPCONST */
  ilm_fifo_pop_stable :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid && !pop_ready |=> pop_valid && $stable(pop_data));
`endif

endmodule
