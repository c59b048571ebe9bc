`include "ilm_typedef.svh"

package ilm_order_bench_pkg;
  import ilm_pkg::*;

`ifdef ILM_CFG_WIDE
  localparam ilm_cfg_t BenchCfg = IlmCfgWide;
`elsif ILM_CFG_IMPL
  localparam ilm_cfg_t BenchCfg = IlmCfgImpl;
`else
  localparam ilm_cfg_t BenchCfg = IlmCfgRef;
`endif

  // the harnesses pack layer fields eight entries wide at the smaller configurations
  localparam int unsigned BenchLayers = max2(8, BenchCfg.layers);
  localparam int unsigned LayerW = layer_w(BenchCfg);
  localparam int unsigned LayerCntW = layer_cnt_w(BenchCfg);
  localparam int unsigned WeightIncW = weight_inc_w(BenchCfg);

  `ILM_TYPEDEF_ALL(BenchCfg)
endpackage
