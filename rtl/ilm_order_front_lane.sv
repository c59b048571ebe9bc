module ilm_order_front_lane #(
    parameter  int unsigned AW = 32,
    parameter  int unsigned BW = 24,
    localparam int unsigned PW = AW + BW + 1
) (
    input  logic                 clk,
    input  logic signed [AW-1:0] a_re,
    input  logic signed [AW-1:0] a_im,
    input  logic signed [BW-1:0] b_re,
    input  logic signed [BW-1:0] b_im,
    output logic signed [PW-1:0] rr,
    output logic signed [PW-1:0] ii,
    output logic signed [PW-1:0] ri,
    output logic signed [PW-1:0] ir
);

  localparam int unsigned SliceW = (AW + 1) / 2;

  ilm_order_front_mult #(
      .AW    (AW),
      .BW    (BW),
      .KW    (2),
      .SliceW(SliceW)
  ) u_rr (
      .clk(clk),
      .a  (a_re),
      .b  (b_re),
      .k  ('0),
      .p  (rr)
  );

  ilm_order_front_mult #(
      .AW    (AW),
      .BW    (BW),
      .KW    (2),
      .SliceW(SliceW)
  ) u_ii (
      .clk(clk),
      .a  (a_im),
      .b  (b_im),
      .k  ('0),
      .p  (ii)
  );

  ilm_order_front_mult #(
      .AW    (AW),
      .BW    (BW),
      .KW    (2),
      .SliceW(SliceW)
  ) u_ri (
      .clk(clk),
      .a  (a_re),
      .b  (b_im),
      .k  ('0),
      .p  (ri)
  );

  ilm_order_front_mult #(
      .AW    (AW),
      .BW    (BW),
      .KW    (2),
      .SliceW(SliceW)
  ) u_ir (
      .clk(clk),
      .a  (a_im),
      .b  (b_re),
      .k  ('0),
      .p  (ir)
  );

endmodule
