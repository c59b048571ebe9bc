module ilm_order_front_mult #(
    parameter  int unsigned AW     = 32,
    parameter  int unsigned BW     = 24,
    parameter  int unsigned KW     = 2,
    parameter  int unsigned SliceW = 16,
    localparam int unsigned PW     = ((AW + BW > KW) ? AW + BW : KW) + 1,
    localparam int unsigned Slices = (AW + SliceW - 1) / SliceW
) (
    input  logic                 clk,
    input  logic signed [AW-1:0] a,
    input  logic signed [BW-1:0] b,
    input  logic signed [KW-1:0] k,
    output logic signed [PW-1:0] p
);

  localparam int unsigned TopW = AW - (Slices - 1) * SliceW;
  localparam int unsigned PartW = SliceW + 1 + BW;

  // slices of a, the lower ones unsigned, keep each first-stage product narrow
  logic signed [PartW-1:0] part [Slices];
  logic signed [   KW-1:0] k_q;

  always_ff @(posedge clk) begin
    for (int slice = 0; slice < Slices; slice++) begin
      if (slice == Slices - 1) begin
        part[slice] <= PartW'($signed(a[AW-1-:TopW])) * PartW'(b);
      end else begin
        part[slice] <= PartW'($signed({1'b0, a[slice*SliceW+:SliceW]})) * PartW'(b);
      end
    end
    k_q <= k;
  end

  always_ff @(posedge clk) begin
    logic signed [PW-1:0] sum;
    sum = PW'(k_q);
    for (int slice = 0; slice < Slices; slice++) begin
      sum = sum + (PW'(part[slice]) <<< (slice * SliceW));
    end
    p <= sum;
  end

endmodule
