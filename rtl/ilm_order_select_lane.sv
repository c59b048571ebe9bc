module ilm_order_select_lane #(
    parameter  int unsigned AW       = 32,
    parameter  int unsigned BW       = 26,
    parameter  int unsigned ShiftW   = 6,
    // single products beside the pair sums, the odd one of each pair negated on request
    parameter  bit          Singles  = 1'b1,
    localparam int unsigned ProductW = AW + BW,
    localparam int unsigned SumW     = ProductW + 2
) (
    input logic clk,

    input logic [3:0][    AW-1:0] a,
    input logic [3:0][    BW-1:0] b,
    input logic [1:0]             negate,
    input logic [1:0][ShiftW-1:0] shift,

    output logic [1:0][    SumW-1:0] pair,
    output logic [3:0][ProductW-1:0] single
);

  localparam int unsigned SliceW = 13;
  localparam int unsigned HighW = BW - SliceW;
  localparam int unsigned LowPartW = AW + SliceW + 1;
  localparam int unsigned HighPartW = AW + HighW;

  // b is cut in two so that each first-stage product is about 32 x 13
  logic signed [ LowPartW-1:0] low      [4];
  logic signed [HighPartW-1:0] high     [4];
  logic        [          1:0] negate_1;
  logic        [   ShiftW-1:0] shift_1  [2];

  always_ff @(posedge clk) begin
    for (int q = 0; q < 4; q++) begin
      low[q]  <= LowPartW'($signed(a[q])) * LowPartW'($signed({1'b0, b[q][SliceW-1:0]}));
      high[q] <= HighPartW'($signed(a[q])) * HighPartW'($signed(b[q][BW-1:SliceW]));
    end
    negate_1 <= negate;
    for (int h = 0; h < 2; h++) begin
      shift_1[h] <= shift[h];
    end
  end

  // Pair h is product 2h plus or minus product 2h+1 plus the rounding half of its shift. The
  // negation inverts both partial products of the odd one and adds two, so that each sum stays one
  // adder tree.
  logic signed [ProductW-1:0] product  [4];
  logic signed [    SumW-1:0] pair_next[2];

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      logic signed [ProductW-1:0] mask;
      mask = negate_1[h] ? '1 : '0;
      product[2*h] = ProductW'(low[2*h]) + (ProductW'(high[2*h]) <<< SliceW);
      product[2*h+1] = (ProductW'(low[2*h+1]) ^ mask) + ((ProductW'(high[2*h+1]) <<< SliceW) ^ mask)
          + (negate_1[h] ? ProductW'(2) : ProductW'(0));
    end
    for (int h = 0; h < 2; h++) begin
      logic signed [SumW-1:0] half;
      logic signed [SumW-1:0] mask;
      half = (shift_1[h] == '0) ? '0 : SumW'(1) <<< (shift_1[h] - 1'b1);
      mask = negate_1[h] ? '1 : '0;
      pair_next[h] = SumW'(low[2*h]) + (SumW'(high[2*h]) <<< SliceW)
          + (SumW'(low[2*h+1]) ^ mask) + ((SumW'(high[2*h+1]) <<< SliceW) ^ mask)
          + (negate_1[h] ? SumW'(2) : SumW'(0)) + half;
    end
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < 2; h++) begin
      pair[h] <= pair_next[h];
    end
  end

  if (Singles) begin : g_single
    always_ff @(posedge clk) begin
      for (int q = 0; q < 4; q++) begin
        single[q] <= product[q];
      end
    end
  end else begin : g_no_single
    // verilator lint_off UNUSEDSIGNAL
    // the products only feed the singles, which this lane leaves out
    logic signed [ProductW-1:0] unused[4];
    // verilator lint_on UNUSEDSIGNAL
    assign unused = product;
    assign single = '0;
  end

endmodule
