package ilm_formal_pkg;

  import ilm_pkg::*;

  // four PRBs keep the job and group counters small while every group size still applies
  localparam ilm_cfg_t FormalCfg = '{
      ports: 8,
      layers: 2,
      prbs: 4,
      ues: 16,
      qr_lanes: 1,
      qr_lane_macs: 2,
      order_fill_lanes: 1,
      order_front_lanes: 1,
      order_select_lanes: 1,
      order_sort_lanes: 1,
      order_filter_lanes: 1,
      order_rsqrt_units: 1,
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

  // the route proof: two lane models and a job dispatcher

  localparam ilm_cfg_t FormalRouteCfg = '{
      ports: 8,
      layers: 2,
      prbs: 4,
      ues: 16,
      qr_lanes: 2,
      qr_lane_macs: 2,
      order_fill_lanes: 1,
      order_front_lanes: 1,
      order_select_lanes: 1,
      order_sort_lanes: 1,
      order_filter_lanes: 1,
      order_rsqrt_units: 1,
      prec_macs: 2
  };

  localparam int unsigned FormalNumberW = 3;
  localparam int unsigned FormalIndexW = 2;

  // the field names that ilm_qr_route reads, and a job number and word index for the checks
  typedef struct packed {
    logic [SeqW-1:0] seq;
    logic [TagW-1:0] tag;
    logic            dir;
  } ilm_formal_job_t;

  typedef struct packed {ilm_formal_job_t job;} ilm_formal_header_t;

  typedef struct packed {
    ilm_qr_word_e             kind;
    ilm_formal_header_t       header;
    logic [FormalNumberW-1:0] number;
    logic [FormalIndexW-1:0]  index;
    logic                     dir;
    logic                     last;
  } ilm_formal_word_t;

  typedef struct packed {
    logic       dispatch_go;
    logic [3:0] new_slot;
    logic       dir;
    logic [1:0] words;
    logic [1:0] lane_go;
    logic [1:0] ul_ready;
    logic [1:0] dl_ready;
  } ilm_formal_route_stim_t;

  localparam int unsigned RouteStimW = $bits(ilm_formal_route_stim_t);
  localparam int unsigned RouteStimWords = (RouteStimW + 31) / 32;

  // Bits of the configuration-sized structs that two stimuli carry as raw bits, since this
  // package cannot declare those structs for two configurations. The benches assign them to
  // their own structs, so a width that differs fails their lint.
  function automatic int unsigned formal_job_w(ilm_cfg_t cfg);
    return SeqW + TagW + 1 + GroupW + 3 + layer_cnt_w(cfg) + 2 + 4 + cfg.layers * (UeW + 4) +
        SlotMantW + 6;
  endfunction

  function automatic int unsigned formal_alloc_w(ilm_cfg_t cfg);
    return 2 + 2 * PrbW + 2 * GroupW + SeqW + layer_cnt_w(cfg) + 2 + 4 + cfg.layers * (UeW + 4) +
        llr_total_w(cfg);
  endfunction

  function automatic int unsigned formal_qr_word_w(ilm_cfg_t cfg);
    return 2 + qr_row_w(cfg) + cfg.layers * 2 * QrW + formal_job_w(cfg) + ExpW +
        cfg.layers * (layer_w(cfg) + QrW + ExpW) + QrW + 1 + 1;
  endfunction

  // the lane proof: the estimate walk of ilm_io_ce with free ports

  typedef struct packed {
    logic [1:0]                                raw;
    logic                                      slot_go;
    logic                                      ce_valid;
    logic [CeUserW-1:0]                        ce_user;
    logic                                      ce_last;
    logic [axis_w(FormalRouteCfg)-1:0]         ce_data;
    ilm_slot_t                                 slot;
    ilm_slot_cfg_t                             slot_cfg;
    logic [formal_alloc_w(FormalRouteCfg)-1:0] alloc;
    logic [1:0]                                ready;
  } ilm_formal_lanes_stim_t;

  localparam int unsigned LanesStimW = $bits(ilm_formal_lanes_stim_t);
  localparam int unsigned LanesStimWords = (LanesStimW + 31) / 32;

  // the write-order proof: ilm_order at the smallest size it builds, 8 ports and 4 layers

  localparam ilm_cfg_t FormalOrderCfg = '{
      ports: 8,
      layers: 4,
      prbs: 4,
      ues: 16,
      qr_lanes: 2,
      qr_lane_macs: 4,
      order_fill_lanes: 1,
      order_front_lanes: 1,
      order_select_lanes: 1,
      order_sort_lanes: 1,
      order_filter_lanes: 1,
      order_rsqrt_units: 1,
      prec_macs: 4
  };

  typedef struct packed {
    logic                                        offer;
    logic [1:0]                                  ready;
    logic [1:0]                                  layers;
    logic [1:0]                                  mode;
    logic [2:0]                                  list_size;
    logic [1:0]                                  perm;
    logic [formal_qr_word_w(FormalOrderCfg)-1:0] word;
  } ilm_formal_write_stim_t;

  localparam int unsigned WriteStimW = $bits(ilm_formal_write_stim_t);
  localparam int unsigned WriteStimWords = (WriteStimW + 31) / 32;

  // the refill proofs: both coefficient caches with small regions, and the framing walk

  localparam int unsigned FormalFilterWords = 2;
  localparam int unsigned FormalPrecoderWords = 2;
  localparam int unsigned FormalFeedbackWords = 2;

  // the entry states of ilm_coef_entries, which the lemmas read through the hierarchy
  localparam logic [1:0] EntryFreeCode = 2'd0;
  localparam logic [1:0] EntryWantedCode = 2'd1;
  localparam logic [1:0] EntryLoadingCode = 2'd2;
  localparam logic [1:0] EntryValidCode = 2'd3;

  // the fill states of ilm_coef_cache and ilm_chase_fill
  localparam logic [1:0] FillIdleCode = 2'd0;
  localparam logic [1:0] CacheWaitCode = 2'd2;
  localparam logic [1:0] ChaseFeedbackCode = 2'd1;
  localparam logic [1:0] ChaseWaitCode = 2'd3;

  typedef struct packed {
    logic              flush;
    logic              prefetch_go;
    logic              arrive_go;
    logic              pick;
    logic              next_valid;
    logic [GroupW-1:0] next_group;
    logic [GroupW-1:0] group;
    logic [1:0]        busy;
    logic              ready;
    logic              rsp_go;
    logic              last;
    logic [6:0]        word;
  } ilm_formal_fill_stim_t;

  // the walk at four PRBs, with a table of four allocations

  localparam int unsigned FormalAllocs = 4;

  // two beats per uplink vector
  localparam ilm_cfg_t FormalWideCfg = '{
      ports: 16,
      layers: 2,
      prbs: 4,
      ues: 16,
      qr_lanes: 1,
      qr_lane_macs: 2,
      order_fill_lanes: 1,
      order_front_lanes: 1,
      order_select_lanes: 1,
      order_sort_lanes: 1,
      order_filter_lanes: 1,
      order_rsqrt_units: 1,
      prec_macs: 2
  };
  localparam int unsigned FormalDataDepth = 4;
  localparam int unsigned FormalTagDepth = 3;

  typedef struct packed {
    logic [1:0] start;
    logic [2:0] count;
  } ilm_formal_span_t;

  typedef struct packed {
    logic                                swap;
    logic                                slot_start;
    logic                                wait_turn;
    logic [2:0]                          alloc_count;
    logic [2:0]                          ul_alloc_first;
    logic [2:0]                          group_size;
    logic [NumSymbols-1:0][1:0]          symbol_map;
    ilm_formal_span_t [FormalAllocs-1:0] spans;
    logic                                valid;
    logic [RxUserW-1:0]                  user;
    logic                                last;
    logic [1:0]                          timeout;
    logic                                data_pop;
    logic                                tag_pop;
  } ilm_formal_walk_stim_t;

  typedef struct packed {
    logic [15:0] commits;
    logic [15:0] swaps;
    logic [15:0] retires;
    logic [15:0] reads;
  } ilm_formal_activity_t;

endpackage
