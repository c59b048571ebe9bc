module ilm_regs
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter type CountIncT
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // rst_n gates pready, and the assertions use it in disable iff
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic                psel,
    input  logic                penable,
    input  logic                pwrite,
    input  logic [ApbAddrW-1:0] paddr,
    input  logic [ApbDataW-1:0] pwdata,
    input  logic [         3:0] pstrb,
    // verilator lint_off UNUSEDSIGNAL
    // pprot is ignored, every access is served alike
    input  logic [         2:0] pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic [ApbDataW-1:0] prdata,
    output logic                pready,
    output logic                pslverr,
    output logic                irq,

    output logic                                        commit_req,
    input  logic              [    PageW-1:0]           write_page,
    input  logic                                        write_page_valid,
    input  logic              [ NumPages-1:0]           page_clear,
    input  logic              [    PageW-1:0]           desc_rd_page,
    input  logic              [          3:0]           desc_rd_index,
    output ilm_desc_t                                   desc_rd_data,
    output ilm_slot_cfg_t     [ NumPages-1:0]           page_cfg,
    input  ilm_page_e         [ NumPages-1:0]           page_state,
    input  logic              [ NumPages-1:0][TagW-1:0] page_tag,
    input  logic              [     TagW-1:0]           next_tag,
    output logic                                        tag_load,
    output logic              [     TagW-1:0]           tag_load_value,
    // verilator lint_off UNUSEDSIGNAL
    // only valid and tag of the slots are shown in STATUS
    input  ilm_slot_t                                   pending_slot,
    input  ilm_slot_t                                   active_slot,
    // verilator lint_on UNUSEDSIGNAL
    input  ilm_sched_events_t                           sched_events,
    input  ilm_io_events_t                              io_events,
    input  CountIncT                                    count_inc,
    output logic              [DeadlineW-1:0]           deadline,
    output logic              [ TimeoutW-1:0]           idle_timeout
);

  // address map

  localparam logic [ApbAddrW-1:0] AddrId = 12'h000;
  localparam logic [ApbAddrW-1:0] AddrConfig = 12'h004;
  localparam logic [ApbAddrW-1:0] AddrCtrl = 12'h008;
  localparam logic [ApbAddrW-1:0] AddrStatus = 12'h00C;
  localparam logic [ApbAddrW-1:0] AddrIrqStatus = 12'h010;
  localparam logic [ApbAddrW-1:0] AddrIrqEnable = 12'h014;
  localparam logic [ApbAddrW-1:0] AddrDeadline = 12'h018;
  localparam logic [ApbAddrW-1:0] AddrIdleTimeout = 12'h01C;
  localparam logic [ApbAddrW-1:0] AddrMalInfo = 12'h020;
  localparam logic [ApbAddrW-1:0] AddrLateTag = 12'h024;
  localparam logic [ApbAddrW-1:0] AddrLastTag = 12'h028;
  localparam logic [ApbAddrW-1:0] AddrFramingInfo = 12'h02C;
  localparam logic [ApbAddrW-1:0] AddrSfaSat = 12'h030;
  localparam logic [ApbAddrW-1:0] AddrLlrClip = 12'h034;
  localparam logic [ApbAddrW-1:0] AddrTxClip = 12'h038;
  localparam logic [ApbAddrW-1:0] AddrWeightSat = 12'h03C;
  localparam logic [ApbAddrW-1:0] AddrPageTags = 12'h040;
  localparam logic [ApbAddrW-1:0] AddrDetectSat = 12'h044;
  localparam logic [ApbAddrW-1:0] AddrNextTag = 12'h048;
  localparam logic [ApbAddrW-1:0] AddrSymbolMap = 12'h080;
  localparam logic [ApbAddrW-1:0] AddrGroupSize = 12'h084;
  localparam logic [ApbAddrW-1:0] AddrSigma = 12'h088;
  localparam logic [ApbAddrW-1:0] AddrAlpha = 12'h08C;
  localparam logic [ApbAddrW-1:0] AddrLlrScale = 12'h090;
  localparam logic [ApbAddrW-1:0] AddrDlScale = 12'h094;
  localparam logic [ApbAddrW-1:0] AddrPowerLimit = 12'h098;
  localparam logic [ApbAddrW-1:0] AddrDescBase = 12'h100;

  // descriptor word address: block, index, high word, byte offset
  localparam int unsigned ByteOffsetW = $clog2(ApbDataW / 8);
  localparam int unsigned DescHighShift = 2;
  localparam int unsigned DescIndexShift = 3;
  localparam int unsigned DescIndexW = $clog2(NumDesc);
  localparam int unsigned DescBlockShift = DescIndexShift + DescIndexW;

  localparam logic [ApbDataW-1:0] ConfigValue =
      ApbDataW'(ConfigPortsW'(Cfg.ports)) << ConfigPortsShift |
      ApbDataW'(ConfigLayersW'(Cfg.layers)) << ConfigLayersShift |
      ApbDataW'(ConfigPrbsW'(Cfg.prbs)) << ConfigPrbsShift |
      ApbDataW'(ConfigUesW'(Cfg.ues)) << ConfigUesShift |
      ApbDataW'(ConfigQrLanesW'(Cfg.qr_lanes)) << ConfigQrLanesShift;
  localparam logic [3:0] FullStrobe = 4'b1111;
  localparam int unsigned WeightIncW = weight_inc_w(Cfg);

  // the CONFIG fields are sized for the package maxima
  if (Cfg.ports > MaxPorts || Cfg.layers > MaxLayers || Cfg.ues > MaxUes ||
      Cfg.qr_lanes > MaxQrLanes || Cfg.prbs >= 2 ** ConfigPrbsW || MaxPorts >= 2 ** ConfigPortsW ||
      MaxLayers >= 2 ** ConfigLayersW || MaxUes >= 2 ** ConfigUesW ||
      MaxQrLanes >= 2 ** ConfigQrLanesW) begin : g_bad_config
    $error("ilm_regs: the configuration does not fit the CONFIG fields");
  end

  typedef enum logic [1:0] {
    COMMIT_IDLE,
    COMMIT_WAIT,
    COMMIT_FINISH
  } commit_state_e;

  // register state

  commit_state_e                             commit_state;
  logic          [    IrqW-1:0]              irq_status;
  logic          [    IrqW-1:0]              irq_enable;
  logic          [         3:0]              mal_index;
  ilm_mal_e                                  mal_reason;
  logic          [ NumDesc-1:0]              mal_mask;
  logic          [    TagW-1:0]              late_tag;
  logic          [    TagW-1:0]              last_tag;
  logic                                      last_tag_valid;
  ilm_frm_e                                  framing_cause;
  logic          [CounterW-1:0]              sfa_sat;
  logic          [CounterW-1:0]              llr_clip;
  logic          [CounterW-1:0]              tx_clip;
  logic          [CounterW-1:0]              weight_sat;
  logic          [CounterW-1:0]              detect_sat;
  ilm_desc_t     [NumPages-1:0][NumDesc-1:0] desc;
  ilm_slot_cfg_t [NumPages-1:0]              slot_cfg;

  assign page_cfg = slot_cfg;
  assign desc_rd_data = desc[desc_rd_page][desc_rd_index];

  // decode

  logic access;
  logic read_access;
  logic full_strobe;
  logic page_addr;
  logic desc_addr;
  logic mapped;
  logic commit_hit;
  logic error;
  logic write_en;
  logic [DescIndexW-1:0] desc_index;
  logic desc_high;
  ilm_desc_t write_desc;
  ilm_slot_cfg_t write_cfg;

  assign access = psel && penable;
  assign read_access = psel && !pwrite;
  assign full_strobe = pstrb == FullStrobe;
  assign desc_addr = paddr[ApbAddrW-1:DescBlockShift] == AddrDescBase[ApbAddrW-1:DescBlockShift] &&
      paddr[ByteOffsetW-1:0] == '0;
  assign desc_index = paddr[DescIndexShift+:DescIndexW];
  assign desc_high = paddr[DescHighShift];
  assign commit_hit = access && pwrite && full_strobe && paddr == AddrCtrl &&
      pwdata[CtrlCommitShift];

  always_comb begin
    page_addr = desc_addr;
    mapped = desc_addr;
    case (paddr)
      AddrSymbolMap, AddrGroupSize, AddrSigma, AddrAlpha, AddrLlrScale, AddrDlScale,
          AddrPowerLimit: begin
        page_addr = 1'b1;
        mapped = 1'b1;
      end
      AddrId, AddrConfig, AddrCtrl, AddrStatus, AddrIrqStatus, AddrIrqEnable, AddrDeadline,
          AddrIdleTimeout, AddrMalInfo, AddrLateTag, AddrLastTag, AddrFramingInfo, AddrSfaSat,
          AddrLlrClip, AddrTxClip, AddrWeightSat, AddrPageTags, AddrDetectSat, AddrNextTag: begin
        mapped = 1'b1;
      end
      default: ;
    endcase
  end

  assign error = !mapped || (pwrite && (!full_strobe || (page_addr && !write_page_valid)));

  // handshake

  // a COMMIT write is held until the scheduler answers, and a commit is issued only once
  // per transfer because the state leaves IDLE as commit_req is raised.
  // pready is gated by the synchronized reset itself rather than by a flop behind it, so that
  // an access phase in the first cycle out of reset completes even when its setup phase did not.
  assign pready = rst_n && !(commit_hit && commit_state != COMMIT_FINISH);
  assign pslverr = access && pready && error;
  assign write_en = access && pready && pwrite && !error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_state <= COMMIT_IDLE;
      commit_req   <= 1'b0;
    end else begin
      commit_req <= 1'b0;
      case (commit_state)
        COMMIT_IDLE: begin
          if (commit_hit) begin
            commit_state <= COMMIT_WAIT;
            commit_req   <= 1'b1;
          end
        end
        COMMIT_WAIT: begin
          if (sched_events.commit_done) begin
            commit_state <= COMMIT_FINISH;
          end
        end
        default: commit_state <= COMMIT_IDLE;
      endcase
    end
  end

  // read mux

  logic [ApbDataW-1:0] status_word;
  logic [ApbDataW-1:0] mal_info_word;
  logic [ApbDataW-1:0] last_tag_word;
  logic [ApbDataW-1:0] page_tags_word;
  logic [ApbDataW-1:0] sigma_word;
  logic [ApbDataW-1:0] alpha_word;
  logic [ApbDataW-1:0] desc_lo_word;
  logic [ApbDataW-1:0] desc_hi_word;
  logic [ApbDataW-1:0] read_data;
  ilm_desc_t read_desc;
  ilm_slot_cfg_t read_cfg;

  assign read_desc = desc[write_page][desc_index];
  assign read_cfg  = slot_cfg[write_page];

  always_comb begin
    status_word = '0;
    for (int p = 0; p < NumPages; p++) begin
      status_word[StatusPageStateW*p+:StatusPageStateW] = page_state[p];
    end
    status_word[StatusWritePageShift+:PageW] = write_page;
    status_word[StatusWritePageValidShift] = write_page_valid;
    status_word[StatusActiveValidShift] = active_slot.valid;
    status_word[StatusPendingValidShift] = pending_slot.valid;
    status_word[StatusActiveTagShift+:TagW] = active_slot.valid ? active_slot.tag : '0;
    status_word[StatusPendingTagShift+:TagW] = pending_slot.valid ? pending_slot.tag : '0;
  end

  always_comb begin
    mal_info_word = '0;
    mal_info_word[MalInfoIndexShift+:MalInfoIndexW] = mal_index;
    mal_info_word[MalInfoReasonShift+:MalInfoReasonW] = mal_reason;
    mal_info_word[MalInfoDroppedShift+:NumDesc] = mal_mask;

    last_tag_word = '0;
    last_tag_word[LastTagTagShift+:TagW] = last_tag;
    last_tag_word[LastTagValidShift] = last_tag_valid;

    page_tags_word = '0;
    for (int p = 0; p < NumPages; p++) begin
      page_tags_word[TagW*p+:TagW] = page_tag[p];
    end

    sigma_word = '0;
    sigma_word[SigmaMantShift+:SlotMantW] = read_cfg.sigma_mant;
    sigma_word[SigmaExpShift+:SlotExpW] = read_cfg.sigma_exp;

    alpha_word = '0;
    alpha_word[AlphaMantShift+:SlotMantW] = read_cfg.alpha_mant;
    alpha_word[AlphaExpShift+:SlotExpW] = read_cfg.alpha_exp;
  end

  always_comb begin
    desc_lo_word = '0;
    desc_lo_word[DescPrbStartShift+:PrbW] = read_desc.w0.prb_start;
    desc_lo_word[DescPrbCountShift+:PrbW] = read_desc.w0.prb_count;
    desc_lo_word[DescLayersShift+:DescLayersW] = read_desc.w0.layers;
    desc_lo_word[DescModeShift+:DescModeW] = read_desc.w0.mode;
    desc_lo_word[DescListSizeShift+:DescListSizeW] = read_desc.w0.list_size;
    desc_lo_word[DescDirShift] = read_desc.w0.dir;
    desc_lo_word[DescValidShift] = read_desc.w0.valid;

    desc_hi_word = '0;
    for (int k = 0; k < MaxUeLayers; k++) begin
      desc_hi_word[DescCodeW*k+:DescCodeW] = read_desc.layer_code[k];
    end
  end

  always_comb begin
    read_data = '0;
    if (desc_addr) begin
      read_data = desc_high ? desc_hi_word : desc_lo_word;
    end
    case (paddr)
      AddrId: read_data = IdValue;
      AddrConfig: read_data = ConfigValue;
      AddrStatus: read_data = status_word;
      AddrIrqStatus: read_data = ApbDataW'(irq_status);
      AddrIrqEnable: read_data = ApbDataW'(irq_enable);
      AddrDeadline: read_data = ApbDataW'(deadline);
      AddrIdleTimeout: read_data = ApbDataW'(idle_timeout);
      AddrMalInfo: read_data = mal_info_word;
      AddrLateTag: read_data = ApbDataW'(late_tag);
      AddrLastTag: read_data = last_tag_word;
      AddrFramingInfo: read_data = ApbDataW'(framing_cause);
      AddrSfaSat: read_data = sfa_sat;
      AddrLlrClip: read_data = llr_clip;
      AddrTxClip: read_data = tx_clip;
      AddrWeightSat: read_data = weight_sat;
      AddrPageTags: read_data = page_tags_word;
      AddrDetectSat: read_data = detect_sat;
      AddrNextTag: read_data = ApbDataW'(next_tag);
      AddrSymbolMap: read_data = ApbDataW'(read_cfg.symbol_map);
      AddrGroupSize: read_data = ApbDataW'(read_cfg.group_code);
      AddrSigma: read_data = sigma_word;
      AddrAlpha: read_data = alpha_word;
      AddrLlrScale: read_data = ApbDataW'(read_cfg.llr_scale);
      AddrDlScale: read_data = ApbDataW'(read_cfg.dl_scale);
      AddrPowerLimit: read_data = ApbDataW'(read_cfg.power_limit);
      default: ;
    endcase
    if (page_addr && !write_page_valid) begin
      read_data = '0;
    end
  end

  assign prdata = (read_access && !error) ? read_data : '0;

  // descriptor pages

  always_comb begin
    write_desc = read_desc;
    if (desc_high) begin
      for (int k = 0; k < MaxUeLayers; k++) begin
        write_desc.layer_code[k] = pwdata[DescCodeW*k+:DescCodeW];
      end
    end else begin
      write_desc.w0.prb_start = pwdata[DescPrbStartShift+:PrbW];
      write_desc.w0.prb_count = pwdata[DescPrbCountShift+:PrbW];
      write_desc.w0.layers = pwdata[DescLayersShift+:DescLayersW];
      write_desc.w0.mode = pwdata[DescModeShift+:DescModeW];
      write_desc.w0.list_size = pwdata[DescListSizeShift+:DescListSizeW];
      write_desc.w0.dir = pwdata[DescDirShift];
      write_desc.w0.valid = pwdata[DescValidShift];
      write_desc.w0.rsvd = '0;
    end
  end

  always_comb begin
    write_cfg = read_cfg;
    case (paddr)
      AddrSymbolMap: write_cfg.symbol_map = pwdata[SymbolKindW*NumSymbols-1:0];
      AddrGroupSize: write_cfg.group_code = pwdata[GroupSizeW-1:0];
      AddrSigma: begin
        write_cfg.sigma_mant = pwdata[SigmaMantShift+:SlotMantW];
        write_cfg.sigma_exp  = pwdata[SigmaExpShift+:SlotExpW];
      end
      AddrAlpha: begin
        write_cfg.alpha_mant = pwdata[AlphaMantShift+:SlotMantW];
        write_cfg.alpha_exp  = pwdata[AlphaExpShift+:SlotExpW];
      end
      AddrLlrScale: write_cfg.llr_scale = pwdata[LlrScaleW-1:0];
      AddrDlScale: write_cfg.dl_scale = pwdata[DlScaleW-1:0];
      AddrPowerLimit: write_cfg.power_limit = pwdata[PowerLimitW-1:0];
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc <= '0;
      slot_cfg <= {NumPages{SlotCfgReset}};
    end else begin
      for (int p = 0; p < NumPages; p++) begin
        if (page_clear[p]) begin
          desc[p] <= '0;
          slot_cfg[p] <= SlotCfgReset;
        end else if (write_en && page_addr && write_page == PageW'(p)) begin
          if (desc_addr) begin
            desc[p][desc_index] <= write_desc;
          end else begin
            slot_cfg[p] <= write_cfg;
          end
        end
      end
    end
  end

  // control registers

  logic write_irq_status;
  logic write_irq_enable;
  logic write_deadline;
  logic write_idle_timeout;
  logic [IrqW-1:0] irq_raise;
  logic mal_event;

  assign write_irq_status = write_en && paddr == AddrIrqStatus;
  assign write_irq_enable = write_en && paddr == AddrIrqEnable;
  assign write_deadline = write_en && paddr == AddrDeadline;
  assign write_idle_timeout = write_en && paddr == AddrIdleTimeout;
  assign tag_load = write_en && paddr == AddrNextTag;
  assign tag_load_value = pwdata[TagW-1:0];

  assign mal_event = sched_events.commit_done &&
      (sched_events.malformed || sched_events.commit_status == ILM_COMMIT_REFUSED);

  always_comb begin
    irq_raise = '0;
    irq_raise[IrqLateJob] = sched_events.late;
    irq_raise[IrqOverflow] = sched_events.commit_done &&
        sched_events.commit_status == ILM_COMMIT_OVERFLOW;
    irq_raise[IrqMalformed] = mal_event;
    irq_raise[IrqFraming] = io_events.framing;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
      deadline <= DeadlineReset;
      idle_timeout <= IdleTimeoutReset;
      mal_index <= '0;
      mal_reason <= ILM_MAL_NONE;
      mal_mask <= '0;
      late_tag <= '0;
      last_tag <= '0;
      last_tag_valid <= 1'b0;
      framing_cause <= ILM_FRM_NONE;
    end else begin
      irq_status <= (irq_status & ~(write_irq_status ? pwdata[IrqW-1:0] : '0)) | irq_raise;
      if (write_irq_enable) begin
        irq_enable <= pwdata[IrqW-1:0];
      end
      if (write_deadline) begin
        deadline <= pwdata[DeadlineW-1:0];
      end
      if (write_idle_timeout) begin
        idle_timeout <= pwdata[TimeoutW-1:0];
      end
      if (mal_event) begin
        mal_index  <= sched_events.mal_index;
        mal_reason <= sched_events.mal_reason;
        mal_mask   <= sched_events.mal_mask;
      end
      if (sched_events.late) begin
        late_tag <= sched_events.late_tag;
      end
      if (sched_events.commit_done && sched_events.commit_status == ILM_COMMIT_OK) begin
        last_tag <= sched_events.commit_tag;
        last_tag_valid <= 1'b1;
      end
      if (io_events.framing) begin
        framing_cause <= io_events.cause;
      end
    end
  end

  assign irq = |(irq_status & irq_enable);

  // saturating counters, with WEIGHT_SAT's increment the widest

  function automatic logic [CounterW-1:0] counter_next(logic [CounterW-1:0] value,
                                                       logic [WeightIncW-1:0] inc, logic clear);
    logic [CounterW:0] sum;
    sum = {1'b0, value} + (CounterW + 1)'(inc);
    if (clear) begin
      return CounterW'(inc);
    end
    return sum[CounterW] ? '1 : sum[CounterW-1:0];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sfa_sat <= '0;
      llr_clip <= '0;
      tx_clip <= '0;
      weight_sat <= '0;
      detect_sat <= '0;
    end else begin
      sfa_sat <= counter_next(
          sfa_sat, WeightIncW'(count_inc.sfa_sat), write_en && paddr == AddrSfaSat
      );
      llr_clip <= counter_next(
          llr_clip, WeightIncW'(count_inc.llr_clip), write_en && paddr == AddrLlrClip
      );
      tx_clip <= counter_next(
          tx_clip, WeightIncW'(count_inc.tx_clip), write_en && paddr == AddrTxClip
      );
      weight_sat <= counter_next(
          weight_sat, count_inc.weight_sat, write_en && paddr == AddrWeightSat
      );
      detect_sat <= counter_next(
          detect_sat, WeightIncW'(count_inc.detect_sat), write_en && paddr == AddrDetectSat
      );
    end
  end

`ifndef SYNTHESIS
  logic [6:0] commit_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_wait <= '0;
    end else if (commit_state == COMMIT_WAIT && !sched_events.commit_done) begin
      commit_wait <= commit_wait + 1'b1;
    end else begin
      commit_wait <= '0;
    end
  end

  ilm_regs_enable_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      penable
  ) |-> psel && $past(
      psel && !penable
  ));
  ilm_regs_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);
  ilm_regs_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));
  ilm_regs_commit_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) commit_req |=> !commit_req);
  ilm_regs_commit_answered :
  assert property (@(posedge clk) disable iff (!rst_n) commit_wait <= 7'd64);
  ilm_regs_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_events.commit_done |-> commit_state == COMMIT_WAIT);
  ilm_regs_only_commit_waits :
  assert property (@(posedge clk) disable iff (!rst_n) access && !pready |-> commit_hit);
  ilm_regs_error_needs_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> access && pready);
  ilm_regs_clear_not_write_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_page_valid |-> !page_clear[write_page]);
  ilm_regs_sfa_sat_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(write_en && paddr == AddrSfaSat) |=> sfa_sat >= $past(
      sfa_sat
  ));
  ilm_regs_llr_clip_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(write_en && paddr == AddrLlrClip) |=> llr_clip >= $past(
      llr_clip
  ));
  ilm_regs_tx_clip_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(write_en && paddr == AddrTxClip) |=> tx_clip >= $past(
      tx_clip
  ));
  ilm_regs_weight_sat_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(write_en && paddr == AddrWeightSat) |=> weight_sat >= $past(
      weight_sat
  ));
  ilm_regs_detect_sat_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(write_en && paddr == AddrDetectSat) |=> detect_sat >= $past(
      detect_sat
  ));
`endif

endmodule
