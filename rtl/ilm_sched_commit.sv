module ilm_sched_commit
  import ilm_pkg::*;
#(
    parameter ilm_cfg_t Cfg = IlmCfgRef,
    parameter type AllocT
) (
    input logic clk,
    // verilator lint_off SYNCASYNCNET
    // the assertions use rst_n in disable iff, which Verilator takes for a synchronous use
    input logic rst_n,
    // verilator lint_on SYNCASYNCNET

    input  logic                         commit_req,
    input  logic          [   PageW-1:0] write_page,
    input  logic                         write_page_valid,
    output logic          [   PageW-1:0] desc_rd_page,
    output logic          [         3:0] desc_rd_index,
    input  ilm_desc_t                    desc_rd_data,
    input  ilm_slot_cfg_t [NumPages-1:0] page_cfg,

    output logic                      done,
    output ilm_commit_e               status,
    output logic        [  PageW-1:0] done_page,
    output logic                      malformed,
    output logic        [        3:0] mal_index,
    output ilm_mal_e                  mal_reason,
    output logic        [NumDesc-1:0] mal_mask,
    output logic                      busy,

    output logic [NumPages-1:0][4:0] alloc_count,
    output logic [NumPages-1:0][4:0] dl_alloc_count,
    output logic [NumPages-1:0][SeqW:0] job_count,
    output logic [NumPages-1:0][SeqW:0] dl_job_count,

    input  logic           [PageW-1:0] pending_page,
    input  logic           [      4:0] pending_index,
    output AllocT                      pending_alloc,
    input  logic           [PageW-1:0] active_page,
    input  logic           [      4:0] active_index,
    output AllocT                      active_alloc,
    output ilm_ue_totals_t             active_totals
);

  localparam int unsigned IndexW = 4;
  localparam int unsigned EndW = PrbW + 1;
  localparam int unsigned BitSumW = llr_total_w(Cfg);
  localparam int unsigned LayerCntW = layer_cnt_w(Cfg);
  localparam int unsigned CodeIndexW = $clog2(MaxUeLayers);
  localparam int unsigned SymBitsW = 8;
  localparam int unsigned PrbSymW = PrbW + SymBitsW;
  localparam int unsigned TotalW = 24;
  localparam int unsigned Layers = Cfg.layers;
  localparam logic [EndW-1:0] PrbCount = EndW'(Cfg.prbs);
  // a UE has at most eight layers, and a group at most the configuration's
  localparam int unsigned UeLayerMax = (Cfg.layers < MaxUeLayers) ? Cfg.layers : MaxUeLayers;
  localparam logic [LayerCntW:0] GroupLayerMax = (LayerCntW + 1)'(Cfg.layers);
  localparam logic [3:0] ListMax = 4'd8;
  localparam logic [1:0] GroupCodeReserved = 2'd3;
  localparam logic [1:0] ModeReserved = 2'd3;

  typedef enum logic [2:0] {
    CM_IDLE     = 3'd0,
    CM_START    = 3'd1,
    CM_CHECK    = 3'd2,
    CM_COMPARE  = 3'd3,
    CM_ORDER    = 3'd4,
    CM_SEQUENCE = 3'd5,
    CM_DONE     = 3'd7
  } commit_state_e;

  commit_state_e state;
  logic [PageW-1:0] page;
  logic overflow;
  logic [IndexW:0] issue_index;
  logic [IndexW:0] order_index;

  // page tables, rebuilt by every commit of their page
  // An entry keeps only what cannot be derived on the way out. The group range follows from the
  // PRB range and the page's group size, and layers above the configuration's count are zero.

  typedef struct packed {
    logic                       dir;
    logic [PrbW-1:0]            prb_start;
    logic [PrbW-1:0]            prb_count;
    logic [SeqW-1:0]            seq_first;
    logic [LayerCntW-1:0]       layers;
    logic [1:0]                 mode;
    logic [3:0]                 list_size;
    logic [Layers-1:0][UeW-1:0] layer_ue;
    logic [Layers-1:0][3:0]     layer_code;
    logic [BitSumW-1:0]         llr_total;
  } entry_t;

  entry_t [NumPages-1:0][NumDesc-1:0] alloc_table;
  logic [NumPages-1:0][NumDesc-1:0][IndexW-1:0] order_map;
  logic [NumPages-1:0][NumDesc-1:0] ue_active;
  logic [NumPages-1:0][NumDesc-1:0][TotalW-1:0] ue_total;

  // groups of the commit in progress, in creation order

  logic [NumDesc-1:0] build_valid;
  logic [4:0] build_count;
  logic [4:0] build_dl_count;
  logic [NumDesc-1:0] build_dir;
  logic [NumDesc-1:0][PrbW-1:0] build_start;
  logic [NumDesc-1:0][EndW-1:0] build_end;
  logic [NumDesc-1:0][1:0] build_mode;
  logic [NumDesc-1:0][3:0] build_list;
  logic [NumDesc-1:0][LayerCntW-1:0] build_layers;
  logic [NumDesc-1:0][BitSumW-1:0] build_bits;
  logic [NumDesc-1:0][GroupW-1:0] build_groups;
  logic [SeqW:0] job_total;
  logic [SeqW:0] dl_job_total;

  // slot configuration of the committed page

  logic [1:0] group_shift;
  logic [SymBitsW-1:0] prb_elements;
  logic [SymBitsW-1:0] map_elements;
  logic symmap_bad;
  logic group_bad;
  logic [NumSymbols-1:0][1:0] commit_map;
  logic [1:0] commit_group_code;

  assign commit_map = page_cfg[page].symbol_map;
  assign commit_group_code = page_cfg[page].group_code;

  always_comb begin
    logic seen_ul;
    logic [SymW-1:0] ul_count;
    seen_ul = 1'b0;
    ul_count = '0;
    symmap_bad = 1'b0;
    for (int s = 0; s < NumSymbols; s++) begin
      if (commit_map[s] == 2'd3) begin
        symmap_bad = 1'b1;
      end
      if (commit_map[s] == ILM_SYM_DL && seen_ul) begin
        symmap_bad = 1'b1;
      end
      if (commit_map[s] == ILM_SYM_UL) begin
        seen_ul  = 1'b1;
        ul_count = ul_count + 1'b1;
      end
    end
    map_elements = SymBitsW'(ul_count) * SymBitsW'(ScPerPrb);
    group_bad = commit_group_code == GroupCodeReserved;
  end

  // stage 1: descriptor read

  logic s1_live;
  logic [IndexW-1:0] s1_index;
  ilm_desc_t s1_desc;

  assign desc_rd_page  = page;
  assign desc_rd_index = issue_index[IndexW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_live  <= 1'b0;
      s1_index <= '0;
    end else begin
      s1_live  <= state == CM_CHECK;
      s1_index <= issue_index[IndexW-1:0];
    end
  end

  always_ff @(posedge clk) begin
    s1_desc <= desc_rd_data;
  end

  // stage 2: checks on the descriptor alone

  // verilator lint_off UNUSEDSIGNAL
  // the reserved descriptor bits are stored as zero and never read
  ilm_desc_w0_t s1_w0;
  // verilator lint_on UNUSEDSIGNAL
  ilm_mal_e s1_reason;
  logic [EndW-1:0] s1_end;
  logic [MaxUeLayers-1:0][3:0] s1_codes;
  logic [BitSumW-1:0] s1_bits;
  logic [PrbW-1:0] group_mask;

  assign s1_w0 = s1_desc.w0;
  assign s1_end = EndW'(s1_w0.prb_start) + EndW'(s1_w0.prb_count);
  assign group_mask = PrbW'((1 << group_shift) - 1);

  always_comb begin
    logic mod_bad;
    logic uplink;
    uplink   = s1_w0.dir == ILM_DIR_UL;
    mod_bad  = 1'b0;
    s1_bits  = '0;
    s1_codes = '0;
    for (int k = 0; k < MaxUeLayers; k++) begin
      if (k < Cfg.layers && DescLayersW'(k) < s1_w0.layers) begin
        s1_codes[k] = s1_desc.layer_code[k];
        if (uplink) begin
          s1_bits = s1_bits + BitSumW'(mod_bits(s1_desc.layer_code[k]));
          if (s1_desc.layer_code[k] < ILM_MOD_QPSK || s1_desc.layer_code[k] > ILM_MOD_QAM256) begin
            mod_bad = 1'b1;
          end
        end
      end
    end

    // every downlink amplitude code is legal, and a downlink descriptor carries no mode or list
    if (s1_w0.layers == '0 || s1_w0.layers > DescLayersW'(UeLayerMax)) begin
      s1_reason = ILM_MAL_LAYERS;
    end else if (mod_bad) begin
      s1_reason = ILM_MAL_MOD;
    end else if (uplink ? s1_w0.mode == ModeReserved : s1_w0.mode != '0) begin
      s1_reason = ILM_MAL_MODE;
    end else if (uplink ? s1_w0.list_size == '0 || s1_w0.list_size > ListMax
                        : s1_w0.list_size != '0) begin
      s1_reason = ILM_MAL_LIST;
    end else if (s1_w0.prb_count == '0 || s1_end > PrbCount) begin
      s1_reason = ILM_MAL_RANGE;
    end else if ((s1_w0.prb_start & group_mask) != '0 ||
                 ((s1_w0.prb_count & group_mask) != '0 && s1_end != PrbCount)) begin
      s1_reason = ILM_MAL_ALIGN;
    end else begin
      s1_reason = ILM_MAL_NONE;
    end
  end

  logic s2_take;
  logic [IndexW-1:0] s2_index;
  logic s2_dir;
  logic [PrbW-1:0] s2_start;
  logic [PrbW-1:0] s2_count;
  logic [LayerCntW-1:0] s2_layers;
  logic [1:0] s2_mode;
  logic [3:0] s2_list;
  ilm_mal_e s2_reason;
  logic [EndW-1:0] s2_end;
  logic [MaxUeLayers-1:0][3:0] s2_codes;
  logic [BitSumW-1:0] s2_bits;
  logic [GroupW-1:0] s2_group_count;
  logic [PrbSymW-1:0] s2_prb_symbols;
  logic s2_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_take  <= 1'b0;
      s2_last  <= 1'b0;
      s2_index <= '0;
    end else begin
      s2_take  <= s1_live && s1_w0.valid;
      s2_last  <= s1_live && s1_index == IndexW'(NumDesc - 1);
      s2_index <= s1_index;
    end
  end

  always_ff @(posedge clk) begin
    s2_dir <= s1_w0.dir;
    s2_start <= s1_w0.prb_start;
    s2_count <= s1_w0.prb_count;
    s2_layers <= LayerCntW'(s1_w0.layers);
    s2_mode <= s1_w0.mode;
    s2_list <= s1_w0.list_size;
    s2_reason <= s1_reason;
    s2_end <= s1_end;
    s2_codes <= s1_codes;
    s2_bits <= s1_bits;
    s2_group_count <= GroupW'((EndW'(s1_w0.prb_count) + EndW'(group_mask)) >> group_shift);
    s2_prb_symbols <= PrbSymW'(s1_w0.prb_count) * PrbSymW'(prb_elements);
  end

  // stage 3: checks against the groups built so far

  logic [NumDesc-1:0] same_range;
  logic [NumDesc-1:0] overlap;
  logic match_found;
  logic [IndexW-1:0] match;
  ilm_mal_e s2_final;
  logic s2_new_group;
  logic s2_merge;
  logic [LayerCntW-1:0] base_layers;
  logic [TotalW-1:0] s2_total;

  always_comb begin
    match_found = 1'b0;
    match = '0;
    for (int g = 0; g < NumDesc; g++) begin
      same_range[g] = build_valid[g] && build_dir[g] == s2_dir && build_start[g] == s2_start &&
          build_end[g] == s2_end;
      overlap[g] = build_valid[g] && build_dir[g] == s2_dir && EndW'(s2_start) < build_end[g] &&
          EndW'(build_start[g]) < s2_end;
      if (same_range[g]) begin
        match_found = 1'b1;
        match = IndexW'(g);
      end
    end
    base_layers = build_layers[match];

    if (s2_reason != ILM_MAL_NONE) begin
      s2_final = s2_reason;
    end else if ((overlap & ~same_range) != '0) begin
      s2_final = ILM_MAL_OVERLAP;
    end else if (match_found &&
                 (build_mode[match] != s2_mode || build_list[match] != s2_list)) begin
      s2_final = ILM_MAL_COSCHED;
    end else if (match_found &&
                 (LayerCntW + 1)'(base_layers) + (LayerCntW + 1)'(s2_layers) > GroupLayerMax) begin
      s2_final = ILM_MAL_LAYER_SUM;
    end else begin
      s2_final = ILM_MAL_NONE;
    end

    s2_new_group = s2_take && s2_final == ILM_MAL_NONE && !match_found;
    s2_merge = s2_take && s2_final == ILM_MAL_NONE && match_found;
    s2_total = TotalW'(s2_prb_symbols * PrbSymW'(s2_bits));
  end

  // group being written, and the layer slots this descriptor fills

  logic [IndexW-1:0] target;
  logic [LayerCntW-1:0] target_base;
  logic [Layers-1:0] slot_fill;
  logic [Layers-1:0][3:0] slot_code;

  assign target = s2_merge ? match : build_count[IndexW-1:0];
  assign target_base = s2_merge ? base_layers : '0;

  always_comb begin
    for (int k = 0; k < Layers; k++) begin
      slot_fill[k] = LayerCntW'(k) >= target_base && LayerCntW'(k) < target_base + s2_layers;
      slot_code[k] = s2_codes[CodeIndexW'(LayerCntW'(k)-target_base)];
    end
  end

  // job order, downlink groups first, then by PRB start
  // The page's order map is kept sorted as groups are created, so a new group is inserted at
  // the count of groups ahead of it. Keys are distinct because equal keys would overlap.

  logic [IndexW-1:0] order_group;
  logic [  IndexW:0] insert_at;

  assign order_group = order_map[page][order_index[IndexW-1:0]];

  always_comb begin
    insert_at = '0;
    for (int g = 0; g < NumDesc; g++) begin
      if (build_valid[g] &&
          {build_dir[g] == ILM_DIR_UL, build_start[g]} < {s2_dir == ILM_DIR_UL, s2_start}) begin
        insert_at = insert_at + 1'b1;
      end
    end
  end

  // control

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= CM_IDLE;
      page <= '0;
      overflow <= 1'b0;
      issue_index <= '0;
      order_index <= '0;
      group_shift <= '0;
      prb_elements <= '0;
      build_valid <= '0;
      build_count <= '0;
      build_dl_count <= '0;
      job_total <= '0;
      dl_job_total <= '0;
      status <= ILM_COMMIT_OK;
      malformed <= 1'b0;
      mal_index <= '0;
      mal_reason <= ILM_MAL_NONE;
      mal_mask <= '0;
    end else begin
      case (state)
        CM_IDLE: begin
          if (commit_req) begin
            state <= CM_START;
            page <= write_page;
            overflow <= !write_page_valid;
          end
        end

        CM_START: begin
          malformed <= 1'b0;
          mal_index <= '0;
          mal_reason <= ILM_MAL_NONE;
          mal_mask <= '0;
          issue_index <= '0;
          build_valid <= '0;
          build_count <= '0;
          build_dl_count <= '0;
          job_total <= '0;
          dl_job_total <= '0;
          group_shift <= commit_group_code;
          prb_elements <= map_elements;
          if (overflow) begin
            status <= ILM_COMMIT_OVERFLOW;
            state  <= CM_DONE;
          end else if (symmap_bad || group_bad) begin
            status <= ILM_COMMIT_REFUSED;
            malformed <= 1'b1;
            mal_reason <= symmap_bad ? ILM_MAL_SYMMAP : ILM_MAL_GROUP;
            state <= CM_DONE;
          end else begin
            status <= ILM_COMMIT_OK;
            state  <= CM_CHECK;
          end
        end

        CM_CHECK: begin
          issue_index <= issue_index + 1'b1;
          if (issue_index == (IndexW + 1)'(NumDesc - 1)) begin
            state <= CM_COMPARE;
          end
        end

        CM_COMPARE: begin
          if (s2_last) begin
            state <= CM_ORDER;
          end
        end

        CM_ORDER: begin
          order_index <= '0;
          state <= CM_SEQUENCE;
        end

        CM_SEQUENCE: begin
          order_index <= order_index + 1'b1;
          if (order_index < build_count) begin
            job_total <= job_total + (SeqW + 1)'(build_groups[order_group]);
          end
          if (order_index == (IndexW + 1)'(NumDesc - 1)) begin
            state <= CM_DONE;
          end
        end

        default: begin
          state <= CM_IDLE;
        end
      endcase

      if (s2_take && s2_final != ILM_MAL_NONE) begin
        malformed <= 1'b1;
        mal_mask[s2_index] <= 1'b1;
        if (!malformed) begin
          mal_index  <= s2_index;
          mal_reason <= s2_final;
        end
      end

      if (s2_new_group) begin
        build_valid[target] <= 1'b1;
        build_count <= build_count + 1'b1;
        if (s2_dir == ILM_DIR_DL) begin
          build_dl_count <= build_dl_count + 1'b1;
          dl_job_total   <= dl_job_total + (SeqW + 1)'(s2_group_count);
        end
      end
    end
  end

  assign done = state == CM_DONE;
  assign done_page = page;
  assign busy = state != CM_IDLE;

  // build arrays, not reset, qualified by build_valid

  always_ff @(posedge clk) begin
    if (s2_new_group) begin
      build_dir[target] <= s2_dir;
      build_start[target] <= s2_start;
      build_end[target] <= s2_end;
      build_mode[target] <= s2_mode;
      build_list[target] <= s2_list;
      build_groups[target] <= s2_group_count;
    end
    if (s2_new_group || s2_merge) begin
      build_layers[target] <= target_base + s2_layers;
      build_bits[target]   <= (s2_merge ? build_bits[target] : '0) + s2_bits;
    end
  end

  // page tables

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_count <= '0;
      dl_alloc_count <= '0;
      job_count <= '0;
      dl_job_count <= '0;
      ue_active <= '0;
    end else begin
      for (int p = 0; p < NumPages; p++) begin
        if (page == PageW'(p)) begin
          if (state == CM_CHECK && issue_index == '0) begin
            ue_active[p] <= '0;
          end
          if (s2_take && s2_final == ILM_MAL_NONE && s2_dir == ILM_DIR_UL) begin
            ue_active[p][s2_index] <= 1'b1;
          end
          if (state == CM_DONE && status == ILM_COMMIT_OK) begin
            alloc_count[p] <= build_count;
            dl_alloc_count[p] <= build_dl_count;
            job_count[p] <= job_total;
            dl_job_count[p] <= dl_job_total;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NumPages; p++) begin
      if (page == PageW'(p)) begin
        if (s2_take && s2_final == ILM_MAL_NONE) begin
          ue_total[p][s2_index] <= s2_total;
        end

        if (s2_new_group) begin
          alloc_table[p][target].dir <= s2_dir;
          alloc_table[p][target].prb_start <= s2_start;
          alloc_table[p][target].prb_count <= s2_count;
          alloc_table[p][target].mode <= s2_mode;
          alloc_table[p][target].list_size <= s2_list;
        end
        if (s2_new_group || s2_merge) begin
          alloc_table[p][target].layers <= target_base + s2_layers;
          alloc_table[p][target].llr_total <= (s2_merge ? build_bits[target] : '0) + s2_bits;
          for (int k = 0; k < Layers; k++) begin
            if (slot_fill[k]) begin
              alloc_table[p][target].layer_ue[k]   <= UeW'(s2_index);
              alloc_table[p][target].layer_code[k] <= slot_code[k];
            end else if (s2_new_group) begin
              alloc_table[p][target].layer_ue[k]   <= '0;
              alloc_table[p][target].layer_code[k] <= '0;
            end
          end
        end

        if (s2_new_group) begin
          for (int r = 1; r < NumDesc; r++) begin
            if ((IndexW + 1)'(r) > insert_at) begin
              order_map[p][r] <= order_map[p][r-1];
            end
          end
          order_map[p][insert_at[IndexW-1:0]] <= target;
        end

        if (state == CM_SEQUENCE && order_index < build_count) begin
          alloc_table[p][order_group].seq_first <= job_total[SeqW-1:0];
        end
      end
    end
  end

  // reads for the pending and active slots

  function automatic AllocT expand(entry_t entry, logic [1:0] shift);
    AllocT alloc;
    logic [PrbW-1:0] mask;
    mask = PrbW'((1 << shift) - 1);
    alloc = '0;
    alloc.valid = 1'b1;
    alloc.dir = entry.dir;
    alloc.prb_start = entry.prb_start;
    alloc.prb_count = entry.prb_count;
    alloc.group_first = GroupW'(entry.prb_start >> shift);
    alloc.group_count = GroupW'((EndW'(entry.prb_count) + EndW'(mask)) >> shift);
    alloc.seq_first = entry.seq_first;
    alloc.layers = entry.layers;
    alloc.mode = entry.mode;
    alloc.list_size = entry.list_size;
    for (int k = 0; k < Layers; k++) begin
      alloc.layer_ue[k]   = entry.layer_ue[k];
      alloc.layer_code[k] = entry.layer_code[k];
    end
    alloc.llr_total = entry.llr_total;
    return alloc;
  endfunction

  always_comb begin
    pending_alloc = '0;
    if (pending_index < alloc_count[pending_page]) begin
      pending_alloc = expand(
        alloc_table[pending_page][order_map[pending_page][pending_index[IndexW-1:0]]],
        page_cfg[pending_page].group_code
      );
    end
    active_alloc = '0;
    if (active_index < alloc_count[active_page]) begin
      active_alloc = expand(
        alloc_table[active_page][order_map[active_page][active_index[IndexW-1:0]]],
        page_cfg[active_page].group_code
      );
    end
    active_totals.active = ue_active[active_page];
    for (int n = 0; n < NumDesc; n++) begin
      active_totals.llr_total[n] = ue_active[active_page][n] ? ue_total[active_page][n] : '0;
    end
  end

`ifndef SYNTHESIS
  ilm_sched_commit_req_idle :
  assert property (@(posedge clk) disable iff (!rst_n) commit_req |-> state == CM_IDLE);
  ilm_sched_commit_groups_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) s2_take |-> $onehot0(same_range));
  ilm_sched_commit_layers_fit :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_merge |-> (LayerCntW + 1)'(base_layers) + (LayerCntW + 1)'(s2_layers) <= GroupLayerMax);
  logic [NumDesc-1:0] same_key;

  always_comb begin
    for (int g = 0; g < NumDesc; g++) begin
      same_key[g] = build_valid[g] && build_dir[g] == s2_dir && build_start[g] == s2_start;
    end
  end

  ilm_sched_commit_keys_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) s2_new_group |-> same_key == '0);
  ilm_sched_commit_group_count :
  assert property (@(posedge clk) disable iff (!rst_n) state == CM_ORDER |-> $countones(
      build_valid
  ) == int'(build_count));
  ilm_sched_commit_jobs_fit :
  assert property (@(posedge clk) disable iff (!rst_n)
      done && status == ILM_COMMIT_OK |-> dl_job_total <= (SeqW + 1)'(Cfg.prbs)
      && job_total - dl_job_total <= (SeqW + 1)'(Cfg.prbs));
  ilm_sched_commit_downlink_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == CM_SEQUENCE && order_index < build_count |->
      (build_dir[order_group] == ILM_DIR_DL) == (order_index < build_dl_count));
`endif

endmodule
