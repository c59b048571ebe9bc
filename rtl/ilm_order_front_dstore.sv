module ilm_order_front_dstore #(
    parameter  int unsigned Layers = 8,
    parameter  int unsigned Lanes  = 8,
    parameter  int unsigned PartW  = 24,
    localparam int unsigned EntryW = 2 * PartW,
    localparam int unsigned Chunks = (Layers + Lanes - 1) / Lanes,
    localparam int unsigned RowW   = $clog2(Layers),
    localparam int unsigned ChunkW = (Chunks > 1) ? $clog2(Chunks) : 1
) (
    input logic clk,

    input logic                          we,
    input logic [  RowW-1:0]             wrow,
    input logic [ChunkW-1:0]             wchunk,
    input logic [ Lanes-1:0][EntryW-1:0] wdata,
    input logic [ Lanes-1:0]             wlower,

    input  logic                          re,
    input  logic [  RowW-1:0]             rrow,
    input  logic [ChunkW-1:0]             rchunk,
    output logic [ Lanes-1:0][EntryW-1:0] rdata
);

  // D is kept for chunks at and right of the diagonal only, row after row
  function automatic int unsigned upper_base(int unsigned row);
    int unsigned base;
    base = 0;
    for (int unsigned r = 0; r < row; r++) begin
      base += Chunks - (r >> $clog2(Lanes));
    end
    return base;
  endfunction

  localparam int unsigned LaneShift = $clog2(Lanes);
  localparam int unsigned Words = upper_base(Layers);
  localparam int unsigned AddrW = $clog2(Words);

  function automatic logic [AddrW-1:0] upper_addr(logic [RowW-1:0] row, logic [ChunkW-1:0] chunk);
    logic [AddrW-1:0] base;
    base = '0;
    for (int r = 0; r < Layers; r++) begin
      if (RowW'(r) == row) begin
        base = AddrW'(upper_base(r));
      end
    end
    return base + AddrW'(chunk) - AddrW'({1'b0, row} >> LaneShift);
  endfunction

  function automatic logic [EntryW-1:0] conj(logic [EntryW-1:0] value);
    return {PartW'(-$signed(value[EntryW-1:PartW])), value[PartW-1:0]};
  endfunction

  // position of lane i in a chunk
  function automatic logic [RowW:0] position(logic [ChunkW-1:0] chunk, logic [RowW:0] lane);
    return (RowW + 1)'(chunk) * (RowW + 1)'(Lanes) + lane;
  endfunction

  // chunks left of the diagonal come from the lower banks alone, so any upper word will do
  function automatic logic [ChunkW-1:0] upper_chunk(logic [RowW-1:0] row, logic [ChunkW-1:0] chunk);
    logic [ChunkW-1:0] first;
    first = ChunkW'({1'b0, row} >> LaneShift);
    return (chunk > first) ? chunk : first;
  endfunction

  if (Lanes == 1) begin : g_direct
    // one entry a word, so the lower triangle is read from the upper one at the mirrored address
    logic [ AddrW-1:0] raddr;
    logic              mirror;
    logic              mirror_q;
    logic [EntryW-1:0] word;

    assign mirror = RowW'(rchunk) < rrow;
    assign raddr  = mirror ? upper_addr(RowW'(rchunk), ChunkW'(rrow)) : upper_addr(rrow, rchunk);

    ilm_ram_1r1w #(
        .Words(Words),
        .Width(EntryW)
    ) u_upper (
        .clk  (clk),
        .we   (we),
        .waddr(upper_addr(wrow, wchunk)),
        .wdata(wdata[0]),
        .re   (re),
        .raddr(raddr),
        .rdata(word)
    );

    always_ff @(posedge clk) begin
      if (re) begin
        mirror_q <= mirror;
      end
    end

    assign rdata[0] = mirror_q ? conj(word) : word;

    logic unused;
    assign unused = ^wlower;

  end else begin : g_skew
    // the lower triangle is kept conjugated in one bank per diagonal, element (j, b) in bank
    // (j + b) mod Layers at address j, so that a row reads and a row writes one entry a bank
    logic [Lanes*EntryW-1:0] upper_word;
    logic [EntryW-1:0] bank_rdata[Layers];
    logic [Layers-1:0] bank_we;
    logic [RowW-1:0] bank_waddr[Layers];
    logic [EntryW-1:0] bank_wdata[Layers];
    logic [RowW-1:0] rrow_q;
    logic [ChunkW-1:0] rchunk_q;

    ilm_ram_1r1w #(
        .Words(Words),
        .Width(Lanes * EntryW)
    ) u_upper (
        .clk  (clk),
        .we   (we),
        .waddr(upper_addr(wrow, wchunk)),
        .wdata(wdata),
        .re   (re),
        .raddr(upper_addr(rrow, upper_chunk(rrow, rchunk))),
        .rdata(upper_word)
    );

    always_comb begin
      for (int bank = 0; bank < Layers; bank++) begin
        bank_we[bank] = 1'b0;
        bank_waddr[bank] = '0;
        bank_wdata[bank] = '0;
      end
      for (int lane = 0; lane < Lanes; lane++) begin
        logic [RowW:0] target;
        logic [RowW:0] column;
        column = position(wchunk, (RowW + 1)'(lane));
        target = (RowW + 1)'(wrow) + column;
        if (target >= (RowW + 1)'(Layers)) begin
          target = target - (RowW + 1)'(Layers);
        end
        for (int bank = 0; bank < Layers; bank++) begin
          if (we && wlower[lane] && target == (RowW + 1)'(bank)) begin
            bank_we[bank] = 1'b1;
            bank_waddr[bank] = RowW'(column);
            bank_wdata[bank] = conj(wdata[lane]);
          end
        end
      end
    end

    for (genvar bank = 0; bank < Layers; bank++) begin : g_bank
      ilm_ram_1r1w #(
          .Words(Layers),
          .Width(EntryW)
      ) u_lower (
          .clk  (clk),
          .we   (bank_we[bank]),
          .waddr(bank_waddr[bank]),
          .wdata(bank_wdata[bank]),
          .re   (re),
          .raddr(rrow),
          .rdata(bank_rdata[bank])
      );
    end

    always_ff @(posedge clk) begin
      if (re) begin
        rrow_q   <= rrow;
        rchunk_q <= rchunk;
      end
    end

    always_comb begin
      for (int lane = 0; lane < Lanes; lane++) begin
        logic [RowW:0] column;
        logic [RowW:0] source;
        column = position(rchunk_q, (RowW + 1)'(lane));
        source = (RowW + 1)'(rrow_q) + column;
        if (source >= (RowW + 1)'(Layers)) begin
          source = source - (RowW + 1)'(Layers);
        end
        if (column >= (RowW + 1)'(rrow_q)) begin
          rdata[lane] = upper_word[lane*EntryW+:EntryW];
        end else begin
          rdata[lane] = bank_rdata[RowW'(source)];
        end
      end
    end
  end

endmodule
