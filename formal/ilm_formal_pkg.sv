package ilm_formal_pkg;

  import ilm_pkg::*;

  // four PRBs keep the job and group counters small while every group size still applies
  localparam ilm_cfg_t FormalCfg = '{
      ports: 8,
      layers: 2,
      prbs: 4,
      ues: 16,
      qr_lanes: 1,
      order_macs: 4,
      prec_macs: 2
  };

  localparam int unsigned FormalGroupW = 2;
  localparam int unsigned FormalWordW = 3;

  typedef struct packed {
    logic [2:0] valid_go;
    logic [1:0] group;
    logic [1:0] region;
  } ilm_formal_read_t;

  // free inputs of the environment, sampled once per cycle
  typedef struct packed {
    logic commit_go;
    logic [1:0] raw_desc;
    ilm_desc_t desc;
    logic [1:0] raw_cfg;
    ilm_slot_cfg_t slot_cfg;
    logic [NumSymbols-1:0] uplink_symbols;
    logic [1:0] first_beat_go;
    logic [1:0] write_go;
    logic write_last;
    logic [FormalGroupW-1:0] write_group;
    logic [FormalWordW-1:0] write_word;
    logic [WordW-1:0] write_data;
    ilm_formal_read_t [WsReaders-1:0] read;
    logic [2:0] finish_go;
  } ilm_formal_stim_t;

  localparam int unsigned StimW = $bits(ilm_formal_stim_t);
  localparam int unsigned StimWords = (StimW + 31) / 32;

  typedef struct packed {
    logic [15:0] commits;
    logic [15:0] swaps;
    logic [15:0] retires;
    logic [15:0] reads;
  } ilm_formal_activity_t;

endpackage
