module ilm_rst_sync (
    input  logic clk,
    input  logic rst_n_async,
    output logic rst_n_sync
);

  // the synchronizer flops carry the reset as data by design
  /* verilator lint_off SYNCASYNCNET */
  logic [1:0] stages;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      stages <= '0;
    end else begin
      stages <= {stages[0], 1'b1};
    end
  end

  assign rst_n_sync = stages[1];

endmodule
