module ilm_order_filter_mult #(
    parameter  int unsigned AW     = 24,
    parameter  int unsigned BW     = 24,
    parameter  int unsigned SliceW = 12,
    localparam int unsigned PW     = AW + BW
) (
    input  logic                 clk,
    input  logic signed [AW-1:0] a,
    input  logic signed [BW-1:0] b,
    output logic signed [PW-1:0] p
);

  localparam int unsigned Slices = (AW + SliceW - 1) / SliceW;
  localparam int unsigned TopW = AW - (Slices - 1) * SliceW;
  localparam int unsigned PartW = SliceW + 1 + BW;

  // a is cut into slices so that each first-stage product stays narrow
  logic signed [PartW-1:0] part[Slices];

  always_ff @(posedge clk) begin
    for (int slice = 0; slice < Slices; slice++) begin
      if (slice == Slices - 1) begin
        part[slice] <= PartW'($signed(a[AW-1-:TopW])) * PartW'(b);
      end else begin
        part[slice] <= PartW'($signed({1'b0, a[slice*SliceW+:SliceW]})) * PartW'(b);
      end
    end
  end

  logic signed [PW-1:0] p_next;

  always_comb begin
    logic signed [PW-1:0] sum;
    sum = '0;
    for (int slice = 0; slice < Slices; slice++) begin
      sum = sum + (PW'(part[slice]) <<< (slice * SliceW));
    end
    p_next = sum;
  end

  always_ff @(posedge clk) begin
    p <= p_next;
  end

endmodule
