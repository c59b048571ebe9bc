package ilm_pkg;

  // configuration

  typedef struct packed {
    int unsigned ports;
    int unsigned layers;
    int unsigned prbs;
    int unsigned ues;
    int unsigned qr_lanes;
    int unsigned qr_lane_macs;
    int unsigned order_fill_lanes;
    int unsigned order_front_lanes;
    int unsigned order_select_lanes;
    int unsigned order_sort_lanes;
    int unsigned order_filter_lanes;
    int unsigned order_rsqrt_units;
    int unsigned prec_macs;
  } ilm_cfg_t;

  localparam ilm_cfg_t IlmCfgRef = '{
      ports: 32,
      layers: 8,
      prbs: 273,
      ues: 16,
      qr_lanes: 2,
      qr_lane_macs: 8,
      order_fill_lanes: 8,
      order_front_lanes: 8,
      order_select_lanes: 16,
      order_sort_lanes: 8,
      order_filter_lanes: 16,
      order_rsqrt_units: 1,
      prec_macs: 8
  };
  // each build leaves the other settings unused, as ILM_CFG_IMPL, ILM_CFG_WIDE or the flow's top
  // parameter selects one
  /* verilator lint_off UNUSEDPARAM */
  localparam ilm_cfg_t IlmCfgImpl = '{
      ports: 8,
      layers: 4,
      prbs: 24,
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

  localparam ilm_cfg_t IlmCfgWide = '{
      ports: 64,
      layers: 16,
      prbs: 273,
      ues: 16,
      qr_lanes: 4,
      qr_lane_macs: 40,
      order_fill_lanes: 32,
      order_front_lanes: 16,
      order_select_lanes: 64,
      order_sort_lanes: 32,
      order_filter_lanes: 128,
      order_rsqrt_units: 2,
      prec_macs: 64
  };
  /* verilator lint_on UNUSEDPARAM */

  // register fields and the descriptor format only, never a datapath size
  localparam int unsigned MaxPorts = 64;
  localparam int unsigned MaxLayers = 16;
  localparam int unsigned MaxUes = 16;
  localparam int unsigned MaxUeLayers = 8;
  localparam int unsigned MaxQrLanes = 4;
  localparam int unsigned NumDesc = 16;
  localparam int unsigned NumPages = 3;
  localparam int unsigned NumSymbols = 14;
  localparam int unsigned ScPerPrb = 12;
  localparam int unsigned MinPortsPerBeat = 8;
  localparam int unsigned MinDlLayersPerBeat = 8;
  localparam int unsigned MinLlrPerBeat = 16;
  localparam int unsigned WordEntries = 8;
  localparam int unsigned VectorPeriod = 4;
  localparam int unsigned MaxBitsPerSymbol = 8;

  localparam int unsigned PrbW = 9;
  localparam int unsigned GroupW = 9;
  localparam int unsigned SeqW = 9;
  localparam int unsigned TagW = 8;
  localparam int unsigned UeW = 4;
  localparam int unsigned MinLayerW = 3;
  localparam int unsigned MinLayerCntW = 4;
  localparam int unsigned SymW = 4;
  localparam int unsigned ScW = 12;
  localparam int unsigned PageW = 2;

  localparam int unsigned SampleW = 16;
  localparam int unsigned CoefW = 18;
  localparam int unsigned QrW = 24;
  localparam int unsigned LlrW = 8;
  localparam int unsigned LlrScaleW = 12;
  localparam int unsigned DlScaleW = 16;
  localparam int unsigned ZPartW = 19;
  localparam int unsigned ZFracW = 12;
  localparam int unsigned WeightMantW = 16;
  localparam int unsigned WeightShiftW = 6;
  localparam int unsigned EnergyWeightW = WeightMantW + WeightShiftW;
  localparam int unsigned ExpW = 8;
  localparam int unsigned CeExpW = 6;
  // detector-store word, eight complex coefficients
  localparam int unsigned WordW = WordEntries * 2 * CoefW;

  localparam int unsigned RxUserW = 8;
  localparam int unsigned CeUserW = 24;
  localparam int unsigned LlrUserW = 8;
  localparam int unsigned TxUserW = 8;

  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned CounterW = 32;
  localparam int unsigned DeadlineW = 24;
  localparam int unsigned TimeoutW = 24;

  // slot settings and layer records
  localparam int unsigned SlotMantW = 16;
  localparam int unsigned PowerLimitW = 16;
  localparam int unsigned LlrTotalW = 24;
  localparam int unsigned OmegaW = 32;

  // register fields, named as in include/ilm_regs.h
  localparam int unsigned IdMinorShift = 0;
  localparam int unsigned IdMinorW = 4;
  localparam int unsigned IdMajorShift = 4;
  localparam int unsigned IdMajorW = 4;
  localparam int unsigned IdNameShift = 8;
  localparam int unsigned IdNameW = 24;
  localparam logic [IdNameW-1:0] IdName = "ILM";
  localparam logic [IdMajorW-1:0] IdMajor = IdMajorW'(1);
  localparam logic [IdMinorW-1:0] IdMinor = IdMinorW'(0);
  localparam logic [ApbDataW-1:0] IdValue =
      ApbDataW'(IdName) << IdNameShift |
      ApbDataW'(IdMajor) << IdMajorShift |
      ApbDataW'(IdMinor) << IdMinorShift;

  localparam int unsigned ConfigPortsShift = 0;
  localparam int unsigned ConfigPortsW = 8;
  localparam int unsigned ConfigLayersShift = 8;
  localparam int unsigned ConfigLayersW = 5;
  localparam int unsigned ConfigPrbsShift = 13;
  localparam int unsigned ConfigPrbsW = 9;
  localparam int unsigned ConfigUesShift = 22;
  localparam int unsigned ConfigUesW = 5;
  localparam int unsigned ConfigQrLanesShift = 27;
  localparam int unsigned ConfigQrLanesW = 3;

  localparam int unsigned CtrlCommitShift = 0;

  localparam int unsigned StatusPageStateW = 2;
  localparam int unsigned StatusWritePageShift = 6;
  localparam int unsigned StatusWritePageValidShift = 8;
  localparam int unsigned StatusActiveValidShift = 9;
  localparam int unsigned StatusPendingValidShift = 10;
  localparam int unsigned StatusActiveTagShift = 16;
  localparam int unsigned StatusPendingTagShift = 24;

  localparam int unsigned MalInfoIndexShift = 0;
  localparam int unsigned MalInfoIndexW = 4;
  localparam int unsigned MalInfoReasonShift = 4;
  localparam int unsigned MalInfoReasonW = 4;
  localparam int unsigned MalInfoDroppedShift = 16;

  localparam int unsigned LastTagTagShift = 0;
  localparam int unsigned LastTagValidShift = 8;

  localparam int unsigned SymbolKindW = 2;
  localparam int unsigned GroupSizeW = 2;

  localparam int unsigned SlotExpW = 6;
  localparam int unsigned SigmaMantShift = 0;
  localparam int unsigned SigmaExpShift = 16;
  localparam int unsigned AlphaMantShift = 0;
  localparam int unsigned AlphaExpShift = 16;

  localparam int unsigned DescPrbStartShift = 0;
  localparam int unsigned DescPrbCountShift = 9;
  localparam int unsigned DescLayersShift = 18;
  localparam int unsigned DescLayersW = 4;
  localparam int unsigned DescModeShift = 22;
  localparam int unsigned DescModeW = 2;
  localparam int unsigned DescListSizeShift = 24;
  localparam int unsigned DescListSizeW = 4;
  localparam int unsigned DescDirShift = 28;
  localparam int unsigned DescValidShift = 31;
  localparam int unsigned DescCodeW = 4;

  // each derived size reads only some fields of the configuration
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned max2(int unsigned a, int unsigned b);
    return (a > b) ? a : b;
  endfunction

  // index widths, never narrower than those of 8 ports and layers
  function automatic int unsigned layer_w(ilm_cfg_t cfg);
    return max2(MinLayerW, $clog2(cfg.layers));
  endfunction

  function automatic int unsigned layer_cnt_w(ilm_cfg_t cfg);
    return max2(MinLayerCntW, $clog2(cfg.layers + 1));
  endfunction

  function automatic int unsigned qr_lane_w(ilm_cfg_t cfg);
    return max2(1, $clog2(cfg.qr_lanes));
  endfunction

  function automatic int unsigned qr_row_w(ilm_cfg_t cfg);
    return max2(6, $clog2(cfg.ports + cfg.layers));
  endfunction

  // ports: a vector is four beats of ports / 4 (one beat at 8 ports), a downlink vector one beat
  function automatic int unsigned ports_per_beat(ilm_cfg_t cfg);
    return max2(MinPortsPerBeat, cfg.ports / VectorPeriod);
  endfunction

  function automatic int unsigned beats_per_vector(ilm_cfg_t cfg);
    return cfg.ports / ports_per_beat(cfg);
  endfunction

  function automatic int unsigned dl_layers_per_beat(ilm_cfg_t cfg);
    return max2(MinDlLayersPerBeat, cfg.layers);
  endfunction

  // entries of an internal sample beat, which carries receive ports or downlink layers
  function automatic int unsigned beat_entries(ilm_cfg_t cfg);
    return max2(ports_per_beat(cfg), dl_layers_per_beat(cfg));
  endfunction

  function automatic int unsigned axis_w(ilm_cfg_t cfg);
    return ports_per_beat(cfg) * 2 * SampleW;
  endfunction

  function automatic int unsigned dl_axis_w(ilm_cfg_t cfg);
    return dl_layers_per_beat(cfg) * 2 * SampleW;
  endfunction

  function automatic int unsigned llr_per_beat(ilm_cfg_t cfg);
    return max2(MinLlrPerBeat, 2 * cfg.layers);
  endfunction

  function automatic int unsigned llr_axis_w(ilm_cfg_t cfg);
    return llr_per_beat(cfg) * LlrW;
  endfunction

  // LLRs of one vector of an allocation group
  function automatic int unsigned llr_total_w(ilm_cfg_t cfg);
    return max2(7, $clog2(MaxBitsPerSymbol * cfg.layers + 1));
  endfunction

  function automatic int unsigned sfa_macs(ilm_cfg_t cfg);
    return cfg.ports * cfg.layers / 4;
  endfunction

  function automatic int unsigned vectors_per_symbol(ilm_cfg_t cfg);
    return cfg.prbs * ScPerPrb;
  endfunction

  function automatic int unsigned extended_rows(ilm_cfg_t cfg);
    return cfg.ports + cfg.layers;
  endfunction

  // weight store layout per PRB group, in the writers' word numbering
  // combiner-store words carry ws_entries complex coefficients, detector-store words eight
  function automatic int unsigned ws_entries(ilm_cfg_t cfg);
    return max2(WordEntries, cfg.ports * cfg.layers / 32);
  endfunction

  function automatic int unsigned ws_word_w(ilm_cfg_t cfg);
    return ws_entries(cfg) * 2 * CoefW;
  endfunction

  function automatic int unsigned ws_filter_words(ilm_cfg_t cfg);
    return cfg.layers * cfg.ports / ws_entries(cfg);
  endfunction

  // detector-store words of one feedback row and of the per-layer records
  function automatic int unsigned ws_row_words(ilm_cfg_t cfg);
    return (cfg.layers + WordEntries - 1) / WordEntries;
  endfunction

  function automatic int unsigned ws_feedback_words(ilm_cfg_t cfg);
    return cfg.layers * ws_row_words(cfg);
  endfunction

  // layer records, then the group record, which goes to both stores
  function automatic int unsigned ws_record_words(ilm_cfg_t cfg);
    return ws_row_words(cfg) + 1;
  endfunction

  function automatic int unsigned ws_group_record_word(ilm_cfg_t cfg);
    return ws_row_words(cfg);
  endfunction

  // precoder coefficients, then one downlink record word
  function automatic int unsigned ws_precoder_words(ilm_cfg_t cfg);
    return cfg.layers * cfg.ports / ws_entries(cfg) + 1;
  endfunction

  function automatic int unsigned ws_feedback_base(ilm_cfg_t cfg);
    return ws_filter_words(cfg);
  endfunction

  function automatic int unsigned ws_record_base(ilm_cfg_t cfg);
    return ws_filter_words(cfg) + ws_feedback_words(cfg);
  endfunction

  function automatic int unsigned ws_precoder_base(ilm_cfg_t cfg);
    return ws_record_base(cfg) + ws_record_words(cfg);
  endfunction

  function automatic int unsigned ws_dl_record_word(ilm_cfg_t cfg);
    return ws_precoder_base(cfg) + ws_precoder_words(cfg) - 1;
  endfunction

  function automatic int unsigned ws_stride(ilm_cfg_t cfg);
    return ws_precoder_base(cfg) + ws_precoder_words(cfg);
  endfunction

  function automatic int unsigned ws_words(ilm_cfg_t cfg);
    return cfg.prbs * ws_stride(cfg);
  endfunction

  // saturation flags that can be raised in one cycle, which size the WEIGHT_SAT increment
  function automatic int unsigned qr_lane_sat_flags(ilm_cfg_t cfg);
    // clipped parts of every bank, two R parts, C and the rsqrt exponent
    return 2 * cfg.qr_lane_macs + 4;
  endfunction

  // each step of the order unit raises at most two flags per lane and four of its own a cycle
  function automatic int unsigned order_step_sat_flags(int unsigned lanes);
    return 2 * lanes + 4;
  endfunction

  function automatic int unsigned order_sat_flags(ilm_cfg_t cfg);
    return order_step_sat_flags(cfg.order_front_lanes) + order_step_sat_flags(cfg.order_select_lanes)
        + order_step_sat_flags(2 * cfg.order_sort_lanes) + order_step_sat_flags(cfg.order_filter_lanes);
  endfunction

  function automatic int unsigned prec_sat_flags(ilm_cfg_t cfg);
    // two parts per solver lane, then every part of a coefficient beat and the shift
    return 2 * cfg.prec_macs + 2 * ws_entries(cfg) + 1;
  endfunction

  function automatic int unsigned weight_sat_flags(ilm_cfg_t cfg);
    return cfg.qr_lanes * qr_lane_sat_flags(cfg) + order_sat_flags(cfg) + prec_sat_flags(cfg);
  endfunction

  // The WEIGHT_SAT increment keeps the reference width at the smaller configurations, so their
  // counters do not change.
  function automatic int unsigned weight_inc_w(ilm_cfg_t cfg);
    return max2($clog2(weight_sat_flags(IlmCfgRef) + 1), $clog2(weight_sat_flags(cfg) + 1));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // field codes

  typedef enum logic {
    ILM_DIR_UL = 1'b0,
    ILM_DIR_DL = 1'b1
  } ilm_dir_e;

  typedef enum logic [1:0] {
    ILM_MODE_LMMSE = 2'd0,
    ILM_MODE_DF    = 2'd1,
    ILM_MODE_CHASE = 2'd2
  } ilm_mode_e;

  typedef enum logic [3:0] {
    ILM_MOD_NONE   = 4'd0,
    ILM_MOD_QPSK   = 4'd1,
    ILM_MOD_QAM16  = 4'd2,
    ILM_MOD_QAM64  = 4'd3,
    ILM_MOD_QAM256 = 4'd4
  } ilm_mod_e;

  typedef enum logic [1:0] {
    ILM_SYM_NONE = 2'd0,
    ILM_SYM_DL   = 2'd1,
    ILM_SYM_UL   = 2'd2
  } ilm_sym_e;

  typedef enum logic [1:0] {
    ILM_PAGE_FREE    = 2'd0,
    ILM_PAGE_QUEUED  = 2'd1,
    ILM_PAGE_PENDING = 2'd2,
    ILM_PAGE_ACTIVE  = 2'd3
  } ilm_page_e;

  typedef enum logic [3:0] {
    ILM_MAL_NONE      = 4'd0,
    ILM_MAL_LAYERS    = 4'd1,
    ILM_MAL_MOD       = 4'd2,
    ILM_MAL_MODE      = 4'd3,
    ILM_MAL_LIST      = 4'd4,
    ILM_MAL_RANGE     = 4'd5,
    ILM_MAL_ALIGN     = 4'd6,
    ILM_MAL_OVERLAP   = 4'd7,
    ILM_MAL_COSCHED   = 4'd8,
    ILM_MAL_LAYER_SUM = 4'd9,
    ILM_MAL_SYMMAP    = 4'd14,
    ILM_MAL_GROUP     = 4'd15
  } ilm_mal_e;

  typedef enum logic [3:0] {
    ILM_FRM_NONE        = 4'd0,
    ILM_FRM_CE_UNMATCHED = 4'd1,
    ILM_FRM_CE_STALE    = 4'd2,
    ILM_FRM_CE_MISSING  = 4'd3,
    ILM_FRM_CE_LENGTH   = 4'd4,
    ILM_FRM_RX_NO_SOS   = 4'd5,
    ILM_FRM_RX_EARLY_SOS = 4'd6,
    ILM_FRM_RX_INDEX    = 4'd7,
    ILM_FRM_RX_SHORT    = 4'd8,
    ILM_FRM_RX_LONG     = 4'd9,
    ILM_FRM_RX_TIMEOUT  = 4'd10,
    ILM_FRM_DL_NO_SOS   = 4'd11,
    ILM_FRM_DL_EARLY_SOS = 4'd12,
    ILM_FRM_DL_INDEX    = 4'd13,
    ILM_FRM_DL_LENGTH   = 4'd14,
    ILM_FRM_DL_TIMEOUT  = 4'd15
  } ilm_frm_e;

  localparam int unsigned IrqLateJob = 0;
  localparam int unsigned IrqOverflow = 1;
  localparam int unsigned IrqMalformed = 2;
  localparam int unsigned IrqFraming = 3;
  localparam int unsigned IrqW = 4;

  // descriptor page contents, as software writes them

  typedef struct packed {
    logic                     valid;
    logic [1:0]               rsvd;
    logic                     dir;
    logic [DescListSizeW-1:0] list_size;
    logic [DescModeW-1:0]     mode;
    logic [DescLayersW-1:0]   layers;
    logic [PrbW-1:0]          prb_count;
    logic [PrbW-1:0]          prb_start;
  } ilm_desc_w0_t;

  typedef struct packed {
    ilm_desc_w0_t                        w0;
    logic [MaxUeLayers-1:0][DescCodeW-1:0] layer_code;
  } ilm_desc_t;

  typedef struct packed {
    logic [NumSymbols-1:0][SymbolKindW-1:0] symbol_map;
    logic [GroupSizeW-1:0]  group_code;
    logic [SlotMantW-1:0]   sigma_mant;
    logic [SlotExpW-1:0]    sigma_exp;
    logic [SlotMantW-1:0]   alpha_mant;
    logic [SlotExpW-1:0]    alpha_exp;
    logic [LlrScaleW-1:0]   llr_scale;
    logic [DlScaleW-1:0]    dl_scale;
    logic [PowerLimitW-1:0] power_limit;
  } ilm_slot_cfg_t;

  localparam logic [LlrScaleW-1:0] LlrScaleReset = LlrScaleW'(256);
  localparam logic [DlScaleW-1:0] DlScaleReset = DlScaleW'(32768);
  localparam logic [PowerLimitW-1:0] PowerLimitReset = '1;
  localparam ilm_slot_cfg_t SlotCfgReset = '{
      symbol_map: '0,
      group_code: '0,
      sigma_mant: '0,
      sigma_exp: '0,
      alpha_mant: '0,
      alpha_exp: '0,
      llr_scale: LlrScaleReset,
      dl_scale: DlScaleReset,
      power_limit: PowerLimitReset
  };
  localparam logic [DeadlineW-1:0] DeadlineReset = DeadlineW'(64000);
  localparam logic [TimeoutW-1:0] IdleTimeoutReset = TimeoutW'(368640);

  // allocation group: the co-scheduled descriptors of one PRB range

  typedef struct packed {
    logic                 valid;
    logic [TagW-1:0]      tag;
    logic [PageW-1:0]     page;
    logic [4:0]           alloc_count;
    logic [4:0]           ul_alloc_first;
    logic [SeqW:0]        job_count;
    logic [SeqW:0]        dl_job_count;
    logic [2:0]           group_size;
    logic [NumSymbols-1:0][1:0] symbol_map;
  } ilm_slot_t;

  typedef struct packed {
    logic [MaxUes-1:0]             active;
    logic [MaxUes-1:0][LlrTotalW-1:0] llr_total;
  } ilm_ue_totals_t;

  // estimate path: ilm_io to a QR lane

  // QR result: ilm_qr to ilm_order and ilm_prec

  typedef enum logic [1:0] {
    ILM_QRW_HEADER = 2'd0,
    ILM_QRW_R      = 2'd1,
    ILM_QRW_Q      = 2'd2
  } ilm_qr_word_e;

  // order unit: the job token passed from step to step, and the rows the steps share

  localparam int unsigned OrderSteps = 5;
  localparam int unsigned OrderQSlots = OrderSteps;
  localparam int unsigned OrderRSlots = 2;
  localparam int unsigned OrderRowSlots = 3;
  localparam int unsigned OrderPsiSlots = 2;
  localparam int unsigned OrderStageSlots = 2;
  localparam int unsigned OrderHW = 10;
  localparam int unsigned OrderMuW = 33;
  localparam int unsigned OrderGainW = 25;
  localparam int unsigned OrderRowExpW = 11;
  localparam int unsigned OrderPsiW = 32;
  localparam int unsigned OrderXiW = 32;

  // word widths of the shared row RAMs, entry j of a word at [j*2*W +: 2*W], real part low
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned order_gram_w(ilm_cfg_t cfg);
    return 2 * QrW + 1 + $clog2(cfg.ports);
  endfunction

  function automatic int unsigned order_q_word_w(ilm_cfg_t cfg);
    return cfg.layers * 2 * QrW;
  endfunction

  function automatic int unsigned order_gram_word_w(ilm_cfg_t cfg);
    return cfg.layers * 2 * order_gram_w(cfg);
  endfunction

  function automatic int unsigned order_psi_word_w(ilm_cfg_t cfg);
    return cfg.layers * 2 * OrderPsiW;
  endfunction

  function automatic int unsigned order_xi_word_w(ilm_cfg_t cfg);
    return cfg.layers * 2 * OrderXiW;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // precoder: a solved job, handed from the back-substitution to the scaling section

  // weight store

  typedef enum logic [1:0] {
    ILM_WS_FILTER   = 2'd0,
    ILM_WS_FEEDBACK = 2'd1,
    ILM_WS_RECORD   = 2'd2,
    ILM_WS_PRECODER = 2'd3
  } ilm_ws_region_e;

  localparam int unsigned WsReaders = 2;
  localparam int unsigned WsReadSfa = 0;
  localparam int unsigned WsReadChase = 1;

  typedef struct packed {
    logic [GroupW-1:0] group;
    ilm_ws_region_e    region;
  } ilm_ws_req_t;

  typedef struct packed {
    logic [WeightMantW-1:0]  weight_mant;
    logic [WeightShiftW-1:0] weight_shift;
    logic [UeW-1:0] ue;
    logic [3:0]  mod_code;
    logic [5:0]  rsvd;
  } ilm_layer_rec_t;

  // datapath

  typedef struct packed {
    logic                  dir;
    logic [TagW-1:0]       slot_tag;
    logic [SymW-1:0]       symbol;
    logic [ScW-1:0]        sc;
    logic [GroupW-1:0]     group;
    logic [GroupW-1:0]     next_group;
    logic                  next_valid;
    logic [3:0]            alloc;
    logic                  erased;
    logic                  unallocated;
    logic                  first_of_group;
    logic                  last_of_symbol;
    logic                  last_of_slot;
  } ilm_vec_tag_t;

  // list detection: candidates in stage order, levels as 5-bit odd integers, real part low

  localparam int unsigned LevelW = 5;
  localparam int unsigned CostW = 27;
  localparam int unsigned CostFracW = 10;
  localparam int unsigned MaxCands = 8;
  localparam int unsigned CandLanes = 2;

  // group terms that ilm_llr needs, handed over with each vector

  typedef struct packed {
    logic              valid;
    logic [GroupW-1:0] group;
  } ilm_prefetch_t;

  typedef struct packed {
    logic [1:0]                   valid;
    logic [1:0][GroupW-1:0]       group;
  } ilm_cache_state_t;

  // status and events toward ilm_regs

  typedef enum logic [1:0] {
    ILM_COMMIT_OK       = 2'd0,
    ILM_COMMIT_OVERFLOW = 2'd1,
    ILM_COMMIT_REFUSED  = 2'd2
  } ilm_commit_e;

  typedef struct packed {
    logic               commit_done;
    ilm_commit_e        commit_status;
    logic [TagW-1:0]    commit_tag;
    logic               late;
    logic [TagW-1:0]    late_tag;
    logic               malformed;
    logic [3:0]         mal_index;
    ilm_mal_e           mal_reason;
    logic [NumDesc-1:0] mal_mask;
  } ilm_sched_events_t;

  typedef struct packed {
    logic     framing;
    ilm_frm_e cause;
  } ilm_io_events_t;

  localparam int unsigned IncW = 7;

  // the precoder's own increment, never narrower than the other units'
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned prec_inc_w(ilm_cfg_t cfg);
    return max2(IncW, $clog2(prec_sat_flags(cfg) + 1));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // reciprocal square root, shared by the QR lanes and used inside ilm_order

  localparam int unsigned RsqrtInW = 56;
  localparam int unsigned RsqrtTagW = 4;

  typedef struct packed {
    logic [RsqrtInW-1:0]  value;
    logic [RsqrtTagW-1:0] tag;
  } ilm_rsqrt_req_t;

  typedef struct packed {
    logic [QrW-1:0]         mant;
    logic signed [ExpW-1:0] exponent;
    logic [RsqrtTagW-1:0]   tag;
  } ilm_rsqrt_rsp_t;

  function automatic int unsigned mod_bits(logic [3:0] code);
    case (code)
      ILM_MOD_QPSK: return 2;
      ILM_MOD_QAM16: return 4;
      ILM_MOD_QAM64: return 6;
      ILM_MOD_QAM256: return 8;
      default: return 0;
    endcase
  endfunction

endpackage
