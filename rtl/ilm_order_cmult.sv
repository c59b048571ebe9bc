module ilm_order_cmult #(
    parameter  int unsigned AW = 24,
    parameter  int unsigned BW = 24,
    localparam int unsigned PW = AW + BW
) (
    input  logic          clk,
    input  logic [AW-1:0] a_re,
    input  logic [AW-1:0] a_im,
    input  logic [BW-1:0] b_re,
    input  logic [BW-1:0] b_im,
    output logic [PW-1:0] p_rr,
    output logic [PW-1:0] p_ii,
    output logic [PW-1:0] p_ri,
    output logic [PW-1:0] p_ir
);

  // the four partial products, combined by the caller as its conjugation needs

  ilm_order_mult #(
      .AW(AW),
      .BW(BW)
  ) u_rr (
      .clk(clk),
      .a  (a_re),
      .b  (b_re),
      .p  (p_rr)
  );

  ilm_order_mult #(
      .AW(AW),
      .BW(BW)
  ) u_ii (
      .clk(clk),
      .a  (a_im),
      .b  (b_im),
      .p  (p_ii)
  );

  ilm_order_mult #(
      .AW(AW),
      .BW(BW)
  ) u_ri (
      .clk(clk),
      .a  (a_re),
      .b  (b_im),
      .p  (p_ri)
  );

  ilm_order_mult #(
      .AW(AW),
      .BW(BW)
  ) u_ir (
      .clk(clk),
      .a  (a_im),
      .b  (b_re),
      .p  (p_ir)
  );

endmodule
