module ilm_qr_norm2
  import ilm_pkg::*;
#(
    localparam int unsigned NW = 2 * QrW
) (
    input  logic             clk,
    input  logic [2*QrW-1:0] value,
    output logic [   NW-1:0] norm
);

  localparam int unsigned HalfW = QrW / 2;

  logic [1:0][QrW-1:0] magnitude;
  logic [1:0][2*HalfW-1:0] high_high;
  logic [1:0][2*HalfW-1:0] high_low;
  logic [1:0][2*HalfW-1:0] low_low;

  always_comb begin
    for (int part = 0; part < 2; part++) begin
      logic signed [QrW-1:0] signed_part;
      signed_part = value[part*QrW+:QrW];
      magnitude[part] = signed_part[QrW-1] ? QrW'(-signed_part) : QrW'(signed_part);
    end
  end

  // |x|^2 = hh 2^24 + 2 hl 2^12 + ll on 12-bit halves
  always_ff @(posedge clk) begin
    for (int part = 0; part < 2; part++) begin
      high_high[part] <= magnitude[part][QrW-1:HalfW] * magnitude[part][QrW-1:HalfW];
      high_low[part]  <= magnitude[part][QrW-1:HalfW] * magnitude[part][HalfW-1:0];
      low_low[part]   <= magnitude[part][HalfW-1:0] * magnitude[part][HalfW-1:0];
    end
  end

  always_ff @(posedge clk) begin
    norm <= (NW'(high_high[0]) << (2 * HalfW)) + (NW'(high_low[0]) << (HalfW + 1)) + NW'(low_low[0])
          + (NW'(high_high[1]) << (2 * HalfW)) + (NW'(high_low[1]) << (HalfW + 1)) + NW'(low_low[1]);
  end

endmodule
