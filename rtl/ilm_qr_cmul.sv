module ilm_qr_cmul
  import ilm_pkg::*;
#(
    localparam int unsigned AW = QrW,
    localparam int unsigned BW = QrW + 1,
    localparam int unsigned PW = AW + BW + 1
) (
    input  logic                 clk,
    input  logic signed [AW-1:0] a_re,
    input  logic signed [AW-1:0] a_im,
    input  logic                 conj_a,
    input  logic signed [BW-1:0] b_re,
    input  logic signed [BW-1:0] b_im,
    output logic signed [PW-1:0] p_re,
    output logic signed [PW-1:0] p_im
);

  localparam int unsigned LowW = 12;
  localparam int unsigned HighW = BW - LowW;
  localparam int unsigned PartW = AW + LowW + 1;

  // partial products, split on b
  logic signed [PartW-1:0] rr_low;
  logic signed [PartW-1:0] rr_high;
  logic signed [PartW-1:0] ii_low;
  logic signed [PartW-1:0] ii_high;
  logic signed [PartW-1:0] ri_low;
  logic signed [PartW-1:0] ri_high;
  logic signed [PartW-1:0] ir_low;
  logic signed [PartW-1:0] ir_high;
  logic                    conj_1;

  function automatic logic signed [PartW-1:0] times_low(logic signed [AW-1:0] a,
                                                        logic [LowW-1:0] b_low);
    return PartW'(a) * PartW'($signed({1'b0, b_low}));
  endfunction

  function automatic logic signed [PartW-1:0] times_high(logic signed [AW-1:0] a,
                                                         logic signed [HighW-1:0] b_high);
    return PartW'(a) * PartW'(b_high);
  endfunction

  always_ff @(posedge clk) begin
    rr_low  <= times_low(a_re, b_re[LowW-1:0]);
    rr_high <= times_high(a_re, b_re[BW-1:LowW]);
    ii_low  <= times_low(a_im, b_im[LowW-1:0]);
    ii_high <= times_high(a_im, b_im[BW-1:LowW]);
    ri_low  <= times_low(a_re, b_im[LowW-1:0]);
    ri_high <= times_high(a_re, b_im[BW-1:LowW]);
    ir_low  <= times_low(a_im, b_re[LowW-1:0]);
    ir_high <= times_high(a_im, b_re[BW-1:LowW]);
    conj_1  <= conj_a;
  end

  // combine: conj(a) b = (ar br + ai bi) + j (ar bi - ai br)
  logic signed [PW-1:0] rr;
  logic signed [PW-1:0] ii;
  logic signed [PW-1:0] ri;
  logic signed [PW-1:0] ir;

  assign rr = (PW'(rr_high) <<< LowW) + PW'(rr_low);
  assign ii = (PW'(ii_high) <<< LowW) + PW'(ii_low);
  assign ri = (PW'(ri_high) <<< LowW) + PW'(ri_low);
  assign ir = (PW'(ir_high) <<< LowW) + PW'(ir_low);

  always_ff @(posedge clk) begin
    p_re <= conj_1 ? rr + ii : rr - ii;
    p_im <= conj_1 ? ri - ir : ri + ir;
  end

endmodule
