module ilm_order_filter_msb #(
    parameter int unsigned W    = 33,
    parameter int unsigned MsbW = 6
) (
    input  logic signed [   W-1:0] first,
    input  logic signed [   W-1:0] second,
    output logic        [   W-1:0] magnitudes,
    input  logic        [   W-1:0] value,
    output logic        [MsbW-1:0] index
);

  // the OR of two magnitudes has the highest bit of the larger one
  assign magnitudes = (first[W-1] ? W'(-first) : W'(first))
      | (second[W-1] ? W'(-second) : W'(second));

  always_comb begin
    index = '0;
    for (int bit_index = 0; bit_index < W; bit_index++) begin
      if (value[bit_index]) begin
        index = MsbW'(bit_index);
      end
    end
  end

endmodule
