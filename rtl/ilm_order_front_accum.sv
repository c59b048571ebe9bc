module ilm_order_front_accum #(
    parameter  int unsigned Layers   = 8,
    parameter  int unsigned Lanes    = 8,
    parameter  int unsigned AW       = 32,
    parameter  int unsigned BW       = 24,
    parameter  int unsigned AccW     = 60,
    parameter  int unsigned AccWords = 16,
    // bits kept of each stored sum, the rest being its sign
    parameter  int unsigned StoreW   = 60,
    parameter  int unsigned EntryW   = 48,
    localparam int unsigned Chunks   = (Layers + Lanes - 1) / Lanes,
    localparam int unsigned RowW     = $clog2(Layers),
    localparam int unsigned ChunkW   = (Chunks > 1) ? $clog2(Chunks) : 1,
    localparam int unsigned AccAddrW = $clog2(AccWords)
) (
    input logic clk,
    input logic rst_n,

    input logic [Lanes-1:0][3*AW:0] opa,
    input logic [Lanes-1:0][3*BW:0] opb,

    // stage 3 reads the accumulator RAM and picks the start of each sum for stage 4
    input logic                s3_valid,
    input logic                s3_read,
    input logic [AccAddrW-1:0] s3_addr,
    input logic                s3_inv,
    input logic                s3_zeta,
    input logic [    AccW-1:0] s3_half,
    input logic                s3_noise,
    input logic                s3_correct,
    input logic                s3_norm,
    input logic [    RowW-1:0] s3_row,
    input logic [  ChunkW-1:0] s3_chunk,
    input logic                s3_first,
    input logic                s3_rmw,

    input logic                s4_valid,
    input logic                s4_correct,
    input logic [    RowW-1:0] s4_col,
    input logic [  ChunkW-1:0] s4_chunk,
    input logic                s4_first,
    input logic                s4_write,
    input logic [AccAddrW-1:0] s4_addr,
    input logic [  EntryW-1:0] s4_scalar,

    output logic signed [Lanes-1:0][  AccW-1:0] acc_re,
    output logic signed [Lanes-1:0][  AccW-1:0] acc_im,
    output logic        [Lanes-1:0][EntryW-1:0] own
);

  localparam int unsigned ProdW = AW + BW + 1;

  typedef logic signed [AccW-1:0] acc_t;

  function automatic logic [RowW:0] position(logic [ChunkW-1:0] chunk, logic [RowW:0] lane);
    return (RowW + 1)'(chunk) * (RowW + 1)'(Lanes) + lane;
  endfunction

  // lane products, two stages

  logic signed [ProdW-1:0] prod_re[Lanes];
  logic signed [ProdW-1:0] prod_im[Lanes];

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    ilm_order_front_lane #(
        .AW(AW),
        .BW(BW)
    ) u_lane (
        .clk  (clk),
        .a_re ($signed(opa[lane][AW-1:0])),
        .a_im ($signed(opa[lane][2*AW-1:AW])),
        .a_sum($signed(opa[lane][3*AW:2*AW])),
        .b_re ($signed(opb[lane][BW-1:0])),
        .b_im ($signed(opb[lane][2*BW-1:BW])),
        .b_sum($signed(opb[lane][3*BW:2*BW])),
        .p_re (prod_re[lane]),
        .p_im (prod_im[lane])
    );
  end

  // inverse rows (address k) and H (from address L) keep their partial sums here between steps
  logic                      acc_we;
  logic [Lanes*2*StoreW-1:0] acc_wdata;
  logic [Lanes*2*StoreW-1:0] acc_rdata;

  ilm_ram_1r1w #(
      .Words(AccWords),
      .Width(Lanes * 2 * StoreW)
  ) u_acc (
      .clk  (clk),
      .we   (acc_we),
      .waddr(s4_addr),
      .wdata(acc_wdata),
      .re   (s3_read),
      .raddr(s3_addr),
      .rdata(acc_rdata)
  );

  // The start of each sum is picked a stage early, so that stage 4 holds a select and the
  // adder only: the init value, the sum read from the RAM, or the lane's own register. A sum
  // written in the cycle of its read comes from the register instead.
  logic use_init;
  logic use_ram;
  acc_t init_re  [Lanes];
  acc_t init_im  [Lanes];
  acc_t sum_re   [Lanes];
  acc_t sum_im   [Lanes];

  assign acc_we = s4_valid && s4_write;

  always_ff @(posedge clk) begin
    use_init <= s3_first;
    use_ram  <= s3_rmw && !s3_first && !(acc_we && s4_addr == s3_addr);
    for (int lane = 0; lane < Lanes; lane++) begin
      logic diagonal;
      diagonal = position(s3_chunk, (RowW + 1)'(lane)) == (RowW + 1)'(s3_row);
      // each init carries the rounding half of its result: rnd(A, 19) of t, that of zeta,
      // rnd(e, 22) of D as 4 (H + 2^19) with the 2^46 of -I on the diagonal, rnd(x, 24) of the
      // corrected rows, rnd(N, 19) of the norms and rnd(Psi, 14)
      init_re[lane] <= '0;
      init_im[lane] <= '0;
      if (s3_inv) begin
        init_re[lane] <= AccW'(1 << 18);
        init_im[lane] <= AccW'(1 << 18);
      end else if (s3_zeta) begin
        init_re[lane] <= s3_half;
        init_im[lane] <= s3_half;
      end else if (s3_noise) begin
        init_re[lane] <= AccW'(1 << 19) - (diagonal ? AccW'(64'd1 << 44) : '0);
        init_im[lane] <= AccW'(1 << 19);
      end else if (s3_correct) begin
        init_re[lane] <= AccW'(1 << 23);
        init_im[lane] <= AccW'(1 << 23);
      end else if (lane == 0) begin
        init_re[lane] <= s3_norm ? AccW'(1 << 18) : AccW'(1 << 13);
        init_im[lane] <= s3_norm ? '0 : AccW'(1 << 13);
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      acc_t prev_re;
      acc_t prev_im;
      if (use_init) begin
        prev_re = init_re[lane];
        prev_im = init_im[lane];
      end else if (use_ram) begin
        prev_re = AccW'($signed(acc_rdata[lane*2*StoreW+:StoreW]));
        prev_im = AccW'($signed(acc_rdata[lane*2*StoreW+StoreW+:StoreW]));
      end else begin
        prev_re = acc_re[lane];
        prev_im = acc_im[lane];
      end
      sum_re[lane] = prev_re + AccW'(prod_re[lane]);
      sum_im[lane] = prev_im + AccW'(prod_im[lane]);
      acc_wdata[lane*2*StoreW+:2*StoreW] = {StoreW'(sum_im[lane]), StoreW'(sum_re[lane])};
    end
  end

  always_ff @(posedge clk) begin
    if (s4_valid) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        acc_re[lane] <= sum_re[lane];
        acc_im[lane] <= sum_im[lane];
      end
    end
  end

  // each lane keeps the entry of v at its own column for v - rnd(x, 24)
  always_ff @(posedge clk) begin
    if (s4_valid && s4_correct) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (position(s4_chunk, (RowW + 1)'(lane)) == (RowW + 1)'(s4_col)) begin
          own[lane] <= s4_scalar;
        end else if (s4_first) begin
          own[lane] <= '0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // assertions

  ilm_order_front_accum_read :
  assert property (@(posedge clk) disable iff (!rst_n) s3_read |-> s3_valid && s3_rmw && !s3_first);
`endif

endmodule
