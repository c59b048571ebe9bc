module ilm_rsqrt
  import ilm_pkg::*;
#(
    parameter int unsigned Requesters = 1,
    parameter type ReqT = ilm_rsqrt_req_t,
    parameter type RspT = ilm_rsqrt_rsp_t,
    localparam int unsigned RequesterW = (Requesters > 1) ? $clog2(Requesters) : 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [Requesters-1:0] req_valid,
    output logic [Requesters-1:0] req_ready,
    input  ReqT  [Requesters-1:0] req,
    output logic [Requesters-1:0] rsp_valid,
    output RspT                   rsp
);

  localparam int unsigned Stages = 10;
  localparam int unsigned BitW = $clog2(RsqrtInW + 1);
  localparam int unsigned XW = 26;
  localparam int unsigned TableW = 16;
  localparam int unsigned IndexW = 10;
  localparam int unsigned SquareW = 25;
  localparam int unsigned HalfW = 5;
  localparam int unsigned ProductW = XW + SquareW;
  localparam int unsigned NewtonW = 26;
  localparam int unsigned YW = 26;
  localparam logic [ProductW-1:0] ProductHalf = ProductW'(1) << 23;
  localparam logic [NewtonW-1:0] Three = NewtonW'(3) << 24;
  localparam logic [QrW-1:0] ZeroMant = '1;
  localparam logic signed [ExpW-1:0] ZeroExp = 8'sd127;

  typedef logic [RsqrtTagW-1:0] tag_t;

  // round-robin grant

  logic [RequesterW-1:0] last_grant;
  logic [Requesters-1:0] grant;
  logic [RequesterW-1:0] grant_index;

  // requests above the last grant first, then from the bottom
  always_comb begin
    logic [Requesters-1:0] above;
    for (int requester = 0; requester < Requesters; requester++) begin
      above[requester] = req_valid[requester] && requester > int'(last_grant);
    end
    grant = '0;
    grant_index = '0;
    for (int requester = Requesters - 1; requester >= 0; requester--) begin
      if (above == '0 ? req_valid[requester] : above[requester]) begin
        grant = '0;
        grant[requester] = 1'b1;
        grant_index = RequesterW'(requester);
      end
    end
  end

  assign req_ready = grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_grant <= RequesterW'(Requesters - 1);
    end else if (|req_valid) begin
      last_grant <= grant_index;
    end
  end

  // stage valid bits and per-request side data

  logic [Stages-1:0] valid;
  tag_t [Stages-1:0] tag;
  logic [Stages-1:0][RequesterW-1:0] owner;
  logic [Stages-1:1] zero;
  logic [Stages-1:1][HalfW-1:0] half_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[Stages-2:0], |req_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag[0]   <= req[grant_index].tag;
    owner[0] <= grant_index;
    for (int stage = 1; stage < Stages; stage++) begin
      tag[stage]   <= tag[stage-1];
      owner[stage] <= owner[stage-1];
    end
    for (int stage = 2; stage < Stages; stage++) begin
      zero[stage] <= zero[stage-1];
      half_shift[stage] <= half_shift[stage-1];
    end
  end

  // accept

  logic [RsqrtInW-1:0] value_0;

  always_ff @(posedge clk) begin
    value_0 <= req[grant_index].value;
  end

  // normalize to [1, 4) with an even shift

  logic [BitW-1:0] bit_length;
  logic [BitW-1:0] even_shift;
  logic [  XW-1:0] x_1;

  always_comb begin
    bit_length = '0;
    for (int position = 0; position < RsqrtInW; position++) begin
      if (value_0[position]) bit_length = BitW'(position + 1);
    end
    even_shift = (bit_length == '0) ? '0 : ((bit_length - 1'b1) & ~BitW'(1));
  end

  always_ff @(posedge clk) begin
    x_1 <= XW'({value_0, 24'd0} >> even_shift);
    zero[1] <= (bit_length == '0);
    half_shift[1] <= HalfW'(even_shift >> 1);
  end

  // seed

  logic [IndexW-1:0] index;
  logic [TableW-1:0] seed;
  logic [TableW-1:0] seed_2;
  logic [XW-1:0] x_2;

  assign index = x_1[XW-1] ? {1'b1, x_1[24:16]} : {1'b0, x_1[23:15]};

  ilm_rsqrt_table u_table (
      .index(index),
      .value(seed)
  );

  always_ff @(posedge clk) begin
    seed_2 <= seed;
    x_2 <= x_1;
  end

  // newton step: y = T (3 - x T^2) / 2

  logic [2*TableW-1:0] seed_square;
  logic [SquareW-1:0] square_3;
  logic [TableW-1:0] seed_3;
  logic [XW-1:0] x_3;

  assign seed_square = seed_2 * seed_2;

  always_ff @(posedge clk) begin
    square_3 <= SquareW'((seed_square + 32'd128) >> 8);
    seed_3 <= seed_2;
    x_3 <= x_2;
  end

  logic [ProductW-1:0] product_low_4;
  logic [ProductW-1:0] product_high_4;
  logic [  TableW-1:0] seed_4;
  logic [ProductW-1:0] product_5;
  logic [  TableW-1:0] seed_5;
  logic [ NewtonW-1:0] newton_6;
  logic [  TableW-1:0] seed_6;

  always_ff @(posedge clk) begin
    product_low_4 <= ProductW'(x_3) * ProductW'(square_3[12:0]);
    product_high_4 <= (ProductW'(x_3) * ProductW'(square_3[SquareW-1:13])) << 13;
    seed_4 <= seed_3;
    product_5 <= product_low_4 + product_high_4 + ProductHalf;
    seed_5 <= seed_4;
    newton_6 <= Three - NewtonW'(product_5 >> 24);
    seed_6 <= seed_5;
  end

  localparam int unsigned SplitW = 13;
  localparam int unsigned YProductW = TableW + NewtonW;

  logic [YProductW-1:0] y_low_7;
  logic [YProductW-1:0] y_high_7;
  logic [YW-1:0] y_8;

  always_ff @(posedge clk) begin
    y_low_7 <= YProductW'(seed_6) * YProductW'(newton_6[SplitW-1:0]);
    y_high_7 <= (YProductW'(seed_6) * YProductW'(newton_6[NewtonW-1:SplitW])) << SplitW;
    y_8 <= YW'((y_low_7 + y_high_7 + YProductW'(1 << 16)) >> 17);
  end

  // renormalize the mantissa to [2^23, 2^24)

  RspT result;

  always_ff @(posedge clk) begin
    result.tag <= tag[Stages-2];
    if (zero[Stages-2]) begin
      result.mant <= ZeroMant;
      result.exponent <= ZeroExp;
    end else if (y_8[24]) begin
      result.mant <= y_8[24:1];
      result.exponent <= -ExpW'(half_shift[Stages-2]);
    end else if (!y_8[23]) begin
      result.mant <= {y_8[22:0], 1'b0};
      result.exponent <= -ExpW'(half_shift[Stages-2]) - ExpW'(2);
    end else begin
      result.mant <= y_8[23:0];
      result.exponent <= -ExpW'(half_shift[Stages-2]) - ExpW'(1);
    end
  end

  assign rsp = result;

  always_comb begin
    rsp_valid = '0;
    rsp_valid[owner[Stages-1]] = valid[Stages-1];
  end

`ifndef SYNTHESIS
  ilm_rsqrt_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req_ready));
  ilm_rsqrt_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (req_ready & ~req_valid) == '0);
  ilm_rsqrt_grant_any :
  assert property (@(posedge clk) disable iff (!rst_n) |req_valid |-> |req_ready);
  ilm_rsqrt_rsp_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rsp_valid));
  ilm_rsqrt_mant_range :
  assert property (@(posedge clk) disable iff (!rst_n) |rsp_valid |-> rsp.mant[QrW-1]);
  ilm_rsqrt_y_range :
  assert property (@(posedge clk) disable iff (!rst_n) valid[Stages-2] && !zero[Stages-2] |-> y_8 < YW'(1 << 25));
`endif

endmodule
