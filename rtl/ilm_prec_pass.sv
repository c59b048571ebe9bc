module ilm_prec_pass
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter int unsigned PowerW = 55,
    localparam int unsigned Ports = Cfg.ports,
    localparam int unsigned Layers = Cfg.layers,
    localparam int unsigned ColW = (Layers > 1) ? $clog2(Layers) : 1,
    localparam int unsigned Entries = ws_entries(Cfg),
    localparam int unsigned Blocks = Ports / Entries,
    localparam int unsigned BlockW = (Blocks > 1) ? $clog2(Blocks) : 1,
    localparam int unsigned PortW = $clog2(Ports),
    localparam int unsigned EntryW = 64,
    localparam int unsigned CoefScaleW = 29,
    localparam int unsigned TW = 26,
    localparam int unsigned ExpoW = 12,
    localparam int unsigned PipeDepth = 5,
    localparam int unsigned SatW = $clog2(2 * Entries + 1)
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // disable iff in the assertions counts as a synchronous use of rst_n
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    // new job: clears the port powers and the maxima
    input logic clear,

    input logic                                     issue,
    input logic                                     issue_write,
    input logic                                     issue_record,
    input logic                                     issue_live,
    input logic        [      ColW-1:0]             issue_layer,
    input logic        [    BlockW-1:0]             issue_block,
    input logic        [           4:0]             issue_gain,
    input logic        [CoefScaleW-1:0]             issue_scale,
    input logic        [           3:0]             z_shift,
    input logic signed [     ExpoW-1:0]             coef_shift,
    input logic        [   Entries-1:0][EntryW-1:0] read_data,

    // port powers are scanned a block a cycle
    input  logic                 scan,
    input  logic [   BlockW-1:0] scan_block,
    output logic [   PowerW-1:0] power_max,
    output logic [       TW-1:0] column_max,
    output logic [PipeDepth-1:0] pipe_valid,

    output logic                       push_valid,
    output logic                       push_record,
    output logic [           ColW-1:0] push_layer,
    output logic [         BlockW-1:0] push_block,
    output logic [Entries*2*CoefW-1:0] push_word,
    output logic [           SatW-1:0] push_sat
);

  localparam int unsigned XW = 32;
  localparam int unsigned NuW = 23;
  localparam int unsigned MulAW = 27;
  localparam int unsigned MulBW = 30;
  localparam int unsigned MulPW = MulAW + MulBW;
  localparam int unsigned Parts = 2 * Entries;
  localparam int unsigned Quarter = Entries / 4;
  localparam int unsigned WideW = MulPW + 19;

  // the largest port power, through a three-stage tree

  logic [PowerW-1:0] power[Ports];
  logic [PowerW-1:0] power_4[4];
  logic [PowerW-1:0] power_2[2];
  logic [1:0] scan_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_valid <= '0;
    end else begin
      scan_valid <= {scan_valid[0], scan};
    end
  end

  always_ff @(posedge clk) begin
    for (int quarter = 0; quarter < 4; quarter++) begin
      logic [PowerW-1:0] best;
      best = power[PortW'(32'(scan_block)*Entries+quarter*Quarter)];
      for (int port = 1; port < Quarter; port++) begin
        logic [PowerW-1:0] value;
        value = power[PortW'(32'(scan_block)*Entries+quarter*Quarter+port)];
        if (value > best) best = value;
      end
      power_4[quarter] <= best;
    end
    for (int pair = 0; pair < 2; pair++) begin
      power_2[pair] <= (power_4[2*pair+1] > power_4[2*pair]) ? power_4[2*pair+1] : power_4[2*pair];
    end
    if (clear) begin
      power_max <= '0;
    end else if (scan_valid[1]) begin
      logic [PowerW-1:0] best;
      best = (power_2[1] > power_2[0]) ? power_2[1] : power_2[0];
      if (best > power_max) power_max <= best;
    end
  end

  // read, nu, operands, two product stages, sum or round, accumulate or pack

  typedef struct packed {
    logic              write;
    logic              record;
    logic              live;
    logic [ColW-1:0]   layer;
    logic [BlockW-1:0] block;
  } pass_tag_t;

  pass_tag_t tag_d[PipeDepth];
  logic signed [NuW-1:0] nu_1[Parts];
  logic [4:0] gain_1;
  logic [CoefScaleW-1:0] scale_1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid <= '0;
    end else begin
      pipe_valid <= {pipe_valid[PipeDepth-2:0], issue};
    end
  end

  always_ff @(posedge clk) begin
    tag_d[0].write  <= issue_write;
    tag_d[0].record <= issue_record;
    tag_d[0].live   <= issue_live;
    tag_d[0].layer  <= issue_layer;
    tag_d[0].block  <= issue_block;
    for (int stage = 1; stage < PipeDepth; stage++) begin
      tag_d[stage] <= tag_d[stage-1];
    end
    gain_1  <= issue_gain;
    scale_1 <= issue_scale;
    for (int part = 0; part < Parts; part++) begin
      logic signed [XW-1:0] omega;
      omega = read_data[part/2][(part%2)*XW+:XW];
      if (z_shift == '0) begin
        nu_1[part] <= NuW'(omega);
      end else begin
        nu_1[part] <= NuW'(((XW + 1)'(omega) + ((XW + 1)'(1) <<< (z_shift - 1'b1))) >>> z_shift);
      end
    end
  end

  logic signed [MulAW-1:0] mul_a_2[Parts];
  logic signed [MulBW-1:0] mul_b_2[Parts];
  logic [TW-1:0] magnitude_2[Parts];

  always_ff @(posedge clk) begin
    for (int part = 0; part < Parts; part++) begin
      logic [TW-1:0] t;
      t = TW'(nu_1[part][NuW-1] ? -32'(nu_1[part]) : 32'(nu_1[part])) * TW'(gain_1);
      if (!tag_d[0].live) begin
        t = '0;
      end
      magnitude_2[part] <= t;
      if (tag_d[0].write) begin
        mul_a_2[part] <= MulAW'(nu_1[part]);
        mul_b_2[part] <= tag_d[0].live ? MulBW'(scale_1) : '0;
      end else begin
        mul_a_2[part] <= MulAW'(t);
        mul_b_2[part] <= MulBW'(t);
      end
    end
  end

  logic signed [MulPW-1:0] product_4[Parts];

  for (genvar part = 0; part < Parts; part++) begin : g_mult
    ilm_prec_mult #(
        .AW(MulAW),
        .BW(MulBW)
    ) u_mult (
        .clk(clk),
        .a  (mul_a_2[part]),
        .b  (mul_b_2[part]),
        .p  (product_4[part])
    );
  end

  // column maximum of g |nu|, over two stages
  logic [TW-1:0] quarter_max_3[4];

  always_ff @(posedge clk) begin
    for (int quarter = 0; quarter < 4; quarter++) begin
      logic [TW-1:0] best;
      best = '0;
      for (int part = quarter * Parts / 4; part < (quarter + 1) * Parts / 4; part++) begin
        if (magnitude_2[part] > best) best = magnitude_2[part];
      end
      quarter_max_3[quarter] <= best;
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      column_max <= '0;
    end else if (pipe_valid[2] && !tag_d[2].write) begin
      logic [TW-1:0] best;
      best = column_max;
      for (int quarter = 0; quarter < 4; quarter++) begin
        if (quarter_max_3[quarter] > best) best = quarter_max_3[quarter];
      end
      column_max <= best;
    end
  end

  logic signed [MulPW:0] sum_5[Parts];

  always_ff @(posedge clk) begin
    for (int part = 0; part < Parts; part++) begin
      if (!tag_d[3].write) begin
        if (part % 2 == 0) begin
          sum_5[part] <= (MulPW + 1)'(product_4[part]) + (MulPW + 1)'(product_4[part+1]);
        end
      end else if (coef_shift >= 1) begin
        sum_5[part] <= (MulPW + 1)'(product_4[part]) + ((MulPW + 1)'(1) <<< (coef_shift - 1));
      end else begin
        sum_5[part] <= (MulPW + 1)'(product_4[part]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      for (int port = 0; port < Ports; port++) power[port] <= '0;
    end else if (pipe_valid[4] && !tag_d[4].write) begin
      for (int port = 0; port < Entries; port++) begin
        logic [PortW-1:0] index;
        index = PortW'(32'(tag_d[4].block) * Entries + port);
        power[index] <= power[index] + PowerW'(sum_5[2*port]);
      end
    end
  end

  // shift, saturate and pack

  always_comb begin
    push_word = '0;
    push_sat  = '0;
    for (int part = 0; part < Parts; part++) begin
      logic signed [WideW-1:0] wide;
      logic signed [CoefW-1:0] coef;
      if (coef_shift >= 0) begin
        wide = WideW'(sum_5[part]) >>> coef_shift;
      end else begin
        wide = WideW'(sum_5[part]) <<< (-coef_shift);
      end
      if (&wide[WideW-1:CoefW-1] || ~|wide[WideW-1:CoefW-1]) begin
        coef = CoefW'(wide);
      end else begin
        coef = {wide[WideW-1], {(CoefW - 1) {!wide[WideW-1]}}};
        push_sat = push_sat + 1'b1;
      end
      push_word[part*CoefW+:CoefW] = coef;
    end
  end

  assign push_valid  = pipe_valid[4] && tag_d[4].write;
  assign push_record = tag_d[4].record;
  assign push_layer  = tag_d[4].layer;
  assign push_block  = tag_d[4].block;

`ifndef SYNTHESIS
  ilm_prec_pass_clear_empty :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> pipe_valid == '0);
  // the maximum is taken only once every product of the power pass has been added
  ilm_prec_pass_scan_settled :
  assert property (@(posedge clk) disable iff (!rst_n) scan |-> pipe_valid == '0);
`endif

endmodule
