module ilm_order_mult #(
    parameter int unsigned AW      = 24,
    parameter int unsigned BW      = 24,
    parameter bit          ASigned = 1'b0,
    parameter bit          BSigned = 1'b0,
    parameter int unsigned PW      = AW + BW,
    parameter int unsigned DropW   = 0,
    parameter int unsigned SliceW  = 12
) (
    input  logic                clk,
    input  logic [      AW-1:0] a,
    input  logic [      BW-1:0] b,
    input  logic [      PW-1:0] addend,
    output logic [PW-DropW-1:0] p
);

  localparam int unsigned Slices = (BW + SliceW - 1) / SliceW;
  localparam int unsigned TopW = BW - (Slices - 1) * SliceW;
  localparam int unsigned AExtW = AW + 1;
  localparam int unsigned PartW = AExtW + SliceW + 1;

  // b is cut into slices so that each first-stage product stays narrow
  logic signed [AExtW-1:0] a_ext;
  logic signed [ SliceW:0] slice_value[Slices];

  if (ASigned) begin : g_a_signed
    assign a_ext = $signed({a[AW-1], a});
  end else begin : g_a_unsigned
    assign a_ext = $signed({1'b0, a});
  end

  for (genvar slice = 0; slice < Slices - 1; slice++) begin : g_low
    assign slice_value[slice] = $signed({1'b0, b[slice*SliceW+:SliceW]});
  end

  if (BSigned) begin : g_b_signed
    assign slice_value[Slices-1] = (SliceW + 1)'($signed(b[BW-1-:TopW]));
  end else begin : g_b_unsigned
    assign slice_value[Slices-1] = (SliceW + 1)'($signed({1'b0, b[BW-1-:TopW]}));
  end

  logic signed [PartW-1:0] part     [Slices];
  logic        [   PW-1:0] addend_1;

  always_ff @(posedge clk) begin
    for (int slice = 0; slice < Slices; slice++) begin
      part[slice] <= PartW'(a_ext) * PartW'(slice_value[slice]);
    end
    addend_1 <= addend;
  end

  logic [PW-1:0] sum;

  always_comb begin
    sum = addend_1;
    for (int slice = 0; slice < Slices; slice++) begin
      sum = sum + (PW'(part[slice]) << (slice * SliceW));
    end
  end

  // the bits below DropW only carry into the kept ones
  always_ff @(posedge clk) begin
    p <= sum[PW-1:DropW];
  end

endmodule
