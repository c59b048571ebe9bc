#include "ilm_model.h"

#include <algorithm>
#include <sstream>

#include "ilm_fixed.h"

namespace ilm {

namespace {

CoverHook cover_hook = nullptr;
int cover_job_depth = 0;

struct CoverJob {
  CoverJob() { ++cover_job_depth; }
  ~CoverJob() { --cover_job_depth; }
};

const char* const kMalformedPoints[16] = {
    nullptr,           "malformed_layers", "malformed_mod",     "malformed_mode",
    "malformed_list",  "malformed_range",  "malformed_align",   "malformed_overlap",
    "malformed_cosched", "malformed_layer_sum", nullptr,        nullptr,
    nullptr,           nullptr,            "malformed_symmap",  "malformed_group"};

const char* const kFramingPoints[16] = {
    nullptr,           "framing_unmatched", "framing_stale",        "framing_missing",
    "framing_length",  "framing_no_sos",    "framing_early_sos",    "framing_index",
    "framing_short",   "framing_long",      "framing_timeout",      "framing_dl_no_sos",
    "framing_dl_early_sos", "framing_dl_index", "framing_dl_length", "framing_dl_timeout"};

const char* const kModeNames[3] = {"lmmse", "df", "chase"};
const char* const kModNames[5] = {"", "qpsk", "16qam", "64qam", "256qam"};

void cover_name(const std::string& name) { cover_point(name.c_str()); }

}  // namespace

void set_cover_hook(CoverHook hook) { cover_hook = hook; }

void cover_point(const char* name) {
  if (cover_hook && name) cover_hook(name);
}

void cover_job_point(const char* name) {
  if (cover_job_depth > 0) cover_point(name);
}

void cover_framing(int cause) { cover_point(kFramingPoints[cause & 15]); }

namespace {

struct WalkEntry {
  int dir;
  int prb;
  int job;
  int alloc;
};

struct SlotRun {
  SlotInfo info;
  std::vector<WalkEntry> walk;
  size_t walk_pos = 0;
  std::vector<std::vector<QrPrb>> job_prbs;
  std::vector<int> job_loaded;
  std::vector<GroupWeights> job_weights;
  std::vector<int> prb_alloc;  // uplink allocation of each PRB, -1 where none
  std::vector<bool> alloc_detected;
  bool held_by_jobs = false;
  bool held_by_uplink = false;
  bool held_by_downlink = false;

  bool walk_done() const { return walk_pos >= walk.size(); }
};

enum class RxMode { SymbolStart, InSymbol, Discard };

struct UePacker {
  std::vector<int8_t> residue;
  long emitted = 0;
};

}  // namespace

struct Model::State {
  Config cfg;
  Arith arith;
  int beats_per_vector;
  int vectors_per_symbol;

  // pages and slot queue
  int page_state[3] = {};
  int page_tag[3] = {};
  std::shared_ptr<SlotRun> page_slot[3];
  int write_page = 0;
  int last_tag = 0;
  bool last_tag_valid = false;
  int next_tag = 0;
  int pending = -1;
  int active = -1;
  std::deque<int> queued;
  std::map<int, std::shared_ptr<SlotRun>> history;

  // data port
  bool started = false;
  bool finished = false;
  size_t next_ul = 0;
  RxMode mode = RxMode::SymbolStart;
  int symbol = 0;
  int vector_index = 0;
  int beat_index = 0;
  std::vector<cint> vector_data;
  bool holding = false;
  bool holding_for_downlink = false;
  RxBeat held{};

  // outputs
  std::deque<LlrBeat> llr_out[16];
  std::deque<double> soft_out[16];
  UePacker packer[16];
  bool keep_soft = false;
  std::vector<FramingEvent> framing;
  std::vector<std::string> errors;
  uint64_t sfa_sat = 0;
  uint64_t llr_clip = 0;
  uint64_t weight_sat = 0;
  uint64_t detect_sat = 0;
  DlPort dl;

  State(const Config& config, Arith mode_arith)
      : cfg(config),
        arith(mode_arith),
        beats_per_vector(ilm::beats_per_vector(config)),
        vectors_per_symbol(config.prbs * kScPerPrb),
        dl(config, mode_arith, framing, errors) {
    clear();
  }

  void clear() {
    for (int p = 0; p < kNumPages; ++p) {
      page_state[p] = kPageFree;
      page_tag[p] = 0;
      page_slot[p].reset();
    }
    write_page = 0;
    last_tag = 0;
    last_tag_valid = false;
    next_tag = 0;
    pending = -1;
    active = -1;
    queued.clear();
    history.clear();
    started = false;
    finished = true;
    next_ul = 0;
    mode = RxMode::SymbolStart;
    holding = false;
    holding_for_downlink = false;
    for (int ue = 0; ue < 16; ++ue) {
      llr_out[ue].clear();
      soft_out[ue].clear();
      packer[ue] = UePacker{};
    }
    sfa_sat = 0;
    llr_clip = 0;
    weight_sat = 0;
    detect_sat = 0;
    dl.clear();
  }

  void error(const std::string& text) { errors.push_back(text); }

  void raise(int cause, int tag) {
    cover_framing(cause);
    framing.push_back(FramingEvent{cause, tag});
  }

  SlotRun* active_slot() { return active >= 0 ? page_slot[active].get() : nullptr; }
  SlotRun* pending_slot() { return pending >= 0 ? page_slot[pending].get() : nullptr; }

  // commit

  CommitResult commit(const Page& page);
  void build_slot(SlotRun& run, const Page& page, const bool survive[16]);

  // estimate walk

  void ce_block(const CeBlock& block);
  void load_prb(SlotRun& run, size_t index, const QrPrb& prb);
  void fill_missing(SlotRun& run, size_t until);
  void end_walk(SlotRun& run);
  void finish_job(SlotRun& run, int job);

  // bank swap

  bool swap_ready() {
    SlotRun* next = pending_slot();
    return next && next->walk_done() && (active < 0 || (finished && dl.finished()));
  }
  void swap();
  void settle();
  bool force_swap();
  void dl_beat(const RxBeat& beat);

  // data port

  void rx_beat(const RxBeat& beat);
  void take_beat(const RxBeat& beat);
  void begin_symbol(int symbol_index);
  void complete_symbol();
  void close_slot(int cause);
  void vector_out(int symbol_index, int subcarrier, const cint* data);
  void zero_fill(int symbol_index);
  void push_llr(int ue, int8_t value, double soft);
  void finish_slot();
};

// commit

CommitResult Model::State::commit(const Page& page) {
  CommitResult result{kCommitOk, 0, 0, 0, kMalNone};
  if (write_page < 0) {
    result.status = kCommitOverflow;
    result.tag = -1;
    return result;
  }

  // whole-page checks
  uint32_t map = page.cfg.symbol_map;
  bool symmap_bad = false;
  int last_dl = -1;
  int first_ul = kNumSymbols;
  for (int s = 0; s < kNumSymbols; ++s) {
    int kind = (map >> (2 * s)) & 3;
    if (kind == 3) symmap_bad = true;
    if (kind == kSymDl) last_dl = s;
    if (kind == kSymUl) first_ul = std::min(first_ul, s);
  }
  if (first_ul < last_dl) symmap_bad = true;
  bool group_bad = group_size(page.cfg.group_code & 3) == 0;
  if (symmap_bad || group_bad) {
    result.status = kCommitRefused;
    result.tag = -1;
    result.first_reason = symmap_bad ? kMalSymmap : kMalGroup;
    cover_point(kMalformedPoints[result.first_reason]);
    return result;
  }

  // descriptor drops, in index order
  int lmax = cfg.layers;
  int ue_max = std::min(lmax, kUeMaxLayers);
  int prbs = cfg.prbs;
  int grp = group_size(page.cfg.group_code & 3);
  bool survive[16] = {};
  for (int n = 0; n < kNumDesc; ++n) {
    const Descriptor& d = page.desc[n];
    if (!d.valid) continue;
    int reason = kMalNone;
    bool ul = d.dir == kDirUl;
    int end = d.prb_start + d.prb_count;
    bool mod_bad = false;
    if (ul && d.layers >= 1 && d.layers <= ue_max)
      for (int k = 0; k < d.layers; ++k)
        if (d.layer_code[k] < 1 || d.layer_code[k] > 4) mod_bad = true;

    int same = -1;
    bool overlap = false;
    int layer_sum = d.layers;
    for (int m = 0; m < n; ++m) {
      const Descriptor& e = page.desc[m];
      if (!survive[m] || e.dir != d.dir) continue;
      int e_end = e.prb_start + e.prb_count;
      bool identical = e.prb_start == d.prb_start && e.prb_count == d.prb_count;
      if (identical) {
        if (same < 0) same = m;
        layer_sum += e.layers;
      } else if (d.prb_start < e_end && e.prb_start < end) {
        overlap = true;
      }
    }

    if (d.layers == 0 || d.layers > ue_max)
      reason = kMalLayers;
    else if (mod_bad)
      reason = kMalMod;
    else if (ul ? d.mode == 3 : d.mode != 0)
      reason = kMalMode;
    else if (ul ? d.list_size == 0 || d.list_size > 8 : d.list_size != 0)
      reason = kMalList;
    else if (d.prb_count == 0 || end > prbs)
      reason = kMalRange;
    else if (d.prb_start % grp != 0 || (d.prb_count % grp != 0 && end != prbs))
      reason = kMalAlign;
    else if (overlap)
      reason = kMalOverlap;
    else if (same >= 0 &&
             (page.desc[same].mode != d.mode || page.desc[same].list_size != d.list_size))
      reason = kMalCosched;
    else if (same >= 0 && layer_sum > lmax)
      reason = kMalLayerSum;

    if (reason == kMalNone) {
      survive[n] = true;
    } else {
      cover_point(kMalformedPoints[reason]);
      if (result.drop_mask == 0) {
        result.first_index = n;
        result.first_reason = reason;
      }
      result.drop_mask |= uint16_t(1u << n);
    }
  }

  // tag and page states
  int tag = next_tag;
  next_tag = (next_tag + 1) & 0xff;
  last_tag = tag;
  last_tag_valid = true;
  result.tag = tag;

  auto run = std::make_shared<SlotRun>();
  run->info.tag = tag;
  run->info.page = write_page;
  build_slot(*run, page, survive);

  int page_index = write_page;
  page_slot[page_index] = run;
  page_tag[page_index] = tag;
  history[tag] = run;
  if (pending < 0) {
    pending = page_index;
    page_state[page_index] = kPagePending;
  } else {
    queued.push_back(page_index);
    page_state[page_index] = kPageQueued;
  }

  write_page = -1;
  for (int p = 0; p < kNumPages; ++p) {
    if (page_state[p] == kPageFree) {
      write_page = p;
      break;
    }
  }

  settle();
  return result;
}

void Model::State::build_slot(SlotRun& run, const Page& page, const bool survive[16]) {
  SlotInfo& info = run.info;
  info.cfg = page.cfg;
  info.group_size = group_size(page.cfg.group_code & 3);
  int grp = info.group_size;

  for (int s = 0; s < kNumSymbols; ++s)
    if (((page.cfg.symbol_map >> (2 * s)) & 3) == kSymUl) info.ul_symbols.push_back(s);

  // allocation groups of identical ranges, layers by UE then own layer
  for (int n = 0; n < kNumDesc; ++n) {
    if (!survive[n]) continue;
    const Descriptor& d = page.desc[n];
    Alloc* owner = nullptr;
    for (Alloc& alloc : info.allocs)
      if (alloc.dir == d.dir && alloc.prb_start == d.prb_start && alloc.prb_count == d.prb_count)
        owner = &alloc;
    if (!owner) {
      Alloc alloc;
      alloc.dir = d.dir;
      alloc.prb_start = d.prb_start;
      alloc.prb_count = d.prb_count;
      alloc.mode = d.mode;
      alloc.list_size = d.list_size;
      alloc.group_first = d.prb_start / grp;
      alloc.group_count = (d.prb_count + grp - 1) / grp;
      info.allocs.push_back(alloc);
      owner = &info.allocs.back();
    }
    for (int k = 0; k < d.layers; ++k) {
      owner->layer_ue[owner->layers] = n;
      owner->layer_code[owner->layers] = d.layer_code[k];
      ++owner->layers;
    }
  }
  std::stable_sort(info.allocs.begin(), info.allocs.end(), [](const Alloc& a, const Alloc& b) {
    return a.dir != b.dir ? a.dir > b.dir : a.prb_start < b.prb_start;
  });

  // jobs: downlink groups, then uplink groups, each ascending
  run.prb_alloc.assign(cfg.prbs, -1);
  for (int dir : {int(kDirDl), int(kDirUl)}) {
    for (size_t a = 0; a < info.allocs.size(); ++a) {
      const Alloc& alloc = info.allocs[a];
      if (alloc.dir != dir) continue;
      for (int g = alloc.group_first; g < alloc.group_first + alloc.group_count; ++g) {
        Job job;
        job.seq = int(info.jobs.size());
        job.dir = dir;
        job.group = g;
        job.alloc = int(a);
        job.prb_first = g * grp;
        job.prb_count = std::min(grp, cfg.prbs - g * grp);
        for (int p = job.prb_first; p < job.prb_first + job.prb_count; ++p) {
          run.walk.push_back(WalkEntry{dir, p, job.seq, int(a)});
          if (dir == kDirUl) run.prb_alloc[p] = int(a);
        }
        info.jobs.push_back(job);
      }
    }
  }
  run.job_prbs.assign(info.jobs.size(), {});
  run.job_loaded.assign(info.jobs.size(), 0);
  run.job_weights.assign(info.jobs.size(), GroupWeights{});
  run.alloc_detected.assign(info.allocs.size(), false);

  long symbols = long(info.ul_symbols.size());
  for (const Alloc& alloc : info.allocs) {
    if (alloc.dir != kDirUl) continue;
    for (int k = 0; k < alloc.layers; ++k)
      info.llr_total[alloc.layer_ue[k]] +=
          long(mod_bits(alloc.layer_code[k])) * kScPerPrb * alloc.prb_count * symbols;
  }
}

// estimate walk

void Model::State::load_prb(SlotRun& run, size_t index, const QrPrb& prb) {
  const WalkEntry& entry = run.walk[index];
  run.job_prbs[entry.job].push_back(prb);
  if (int(run.job_prbs[entry.job].size()) == run.info.jobs[entry.job].prb_count)
    finish_job(run, entry.job);
}

void Model::State::fill_missing(SlotRun& run, size_t until) {
  bool any = false;
  while (run.walk_pos < until && run.walk_pos < run.walk.size()) {
    load_prb(run, run.walk_pos, QrPrb{true, 0, {}});
    ++run.walk_pos;
    any = true;
  }
  if (any) raise(kFrmCeMissing, run.info.tag);
}

// every caller ends the walk for a block with a newer tag, seen or proved by a later swap
void Model::State::end_walk(SlotRun& run) {
  if (!run.walk_done()) cover_point("ce_walk_cut_by_newer_tag");
  fill_missing(run, run.walk.size());
}

void Model::State::ce_block(const CeBlock& block) {
  int tag = block.tag & 0xff;

  // a newer tag ends the pending walk, and the block then waits for its own slot
  for (;;) {
    SlotRun* run = pending_slot();
    if (!run) {
      error("estimate block accepted with no slot pending");
      return;
    }
    int ahead = (tag - run->info.tag) & 0xff;
    if (ahead == 0) break;
    if (ahead >= 128) {
      if (run->walk_done()) error("estimate block accepted after the pending walk completed");
      raise(kFrmCeStale, run->info.tag);
      return;
    }
    end_walk(*run);
    settle();
    if (pending_slot() == run) {
      error("estimate block with a newer tag accepted while its slot could not be pending");
      return;
    }
  }

  SlotRun& run = *pending_slot();
  if (run.walk_done()) {
    error("estimate block accepted after the pending walk completed");
    return;
  }

  // position of the block in the walk
  int key_dir = block.dir & 1;
  int prb = block.prb & 0x1ff;
  auto key = [](int dir, int index) { return (dir == kDirDl ? 0 : 1) * 1024 + index; };
  int block_key = key(key_dir, prb);
  size_t position = run.walk.size();
  bool allocated = false;
  for (size_t i = 0; i < run.walk.size(); ++i) {
    int walk_key = key(run.walk[i].dir, run.walk[i].prb);
    if (walk_key >= block_key) {
      position = i;
      allocated = walk_key == block_key;
      break;
    }
  }

  if (position < run.walk_pos || !allocated) {
    if (position > run.walk_pos) fill_missing(run, position);
    raise(kFrmCeUnmatched, run.info.tag);
    if (run.walk_done()) settle();
    return;
  }
  if (position > run.walk_pos) fill_missing(run, position);

  // length check against the owning allocation
  const Alloc& alloc = run.info.allocs[run.walk[position].alloc];
  size_t expected = size_t(alloc.layers) * beats_per_vector;
  if (block.beats.size() != expected) raise(kFrmCeLength, run.info.tag);

  QrPrb loaded{false, sext(block.exponent, 6), {}};
  loaded.h.assign(size_t(alloc.layers) * cfg.ports, cint(0, 0));
  const int width = ports_per_beat(cfg);
  for (size_t b = 0; b < expected && b < block.beats.size(); ++b) {
    size_t column = b / beats_per_vector;
    size_t beat_in_column = b % beats_per_vector;
    for (int i = 0; i < width; ++i)
      loaded.h[column * cfg.ports + beat_in_column * width + i] = block.beats[b][i];
  }
  load_prb(run, position, loaded);
  run.walk_pos = position + 1;
  if (run.walk_done()) settle();
}

void Model::State::finish_job(SlotRun& run, int job_index) {
  const Job& job = run.info.jobs[job_index];
  const Alloc& alloc = run.info.allocs[job.alloc];
  GroupWeights& weights = run.job_weights[job_index];
  CoverJob cover_job;
  if (job.prb_count < run.info.group_size) cover_name("short_group_" + std::to_string(job.prb_count));
  weights.valid = true;
  weights.layers = alloc.layers;
  weights.ports = cfg.ports;
  for (int k = 0; k < kMaxLayers; ++k) weights.layer_code[k] = alloc.layer_code[k];

  QrJobIn in{cfg, alloc.layers, run.job_prbs[job_index], run.info.cfg.sigma_mant,
             run.info.cfg.sigma_exp};
  weights.zero = std::all_of(in.prbs.begin(), in.prbs.end(), [](const QrPrb& p) { return p.zero; });
  if (job.dir == kDirDl) {
    in.dir = kDirDl;
    in.sigma_mant = run.info.cfg.alpha_mant;
    in.sigma_exp = run.info.cfg.alpha_exp;
    weight_sat += downlink_job(in, alloc, run.info.cfg.power_limit, arith, weights);
    return;
  }

  weights.mode = alloc.mode;
  if (arith == Arith::Float64) {
    auto order = std::make_shared<OrderFloat>(
        order_float(qr_job_float(in), alloc.layer_code, alloc.mode, alloc.list_size));
    weights.filter_f = order->filter;
    for (int k = 0; k < alloc.layers; ++k) {
      weights.sinr[k] = order->sinr[k];
      weights.weight[k] = order->weight[k];
    }
    weights.order_f = order;
  } else {
    QrResult qr = qr_job(in);
    auto order = std::make_shared<OrderResult>(
        order_job(qr, cfg.ports, alloc.layers, alloc.layer_code, alloc.mode, alloc.list_size));
    weights.filter = order->filter;
    weights.filter_shift = order->filter_shift;
    for (int k = 0; k < kMaxLayers; ++k) {
      weights.w_m[k] = order->w_m[k];
      weights.w_s[k] = order->w_s[k];
    }
    weights.saturated = order->saturated;
    weight_sat += order->saturations + qr.saturations;
    weights.order = order;
  }
}

// bank swap

void Model::State::swap() {
  SlotRun* next = pending_slot();
  if (next->held_by_jobs) cover_point("swap_held_by_pending_jobs");
  if (next->held_by_uplink) cover_point("swap_held_by_uplink");
  if (next->held_by_downlink) cover_point("swap_held_by_downlink");
  if (active >= 0) {
    page_state[active] = kPageFree;
    page_slot[active].reset();
  }
  active = pending;
  page_state[active] = kPageActive;
  pending = -1;
  if (!queued.empty()) {
    pending = queued.front();
    queued.pop_front();
    page_state[pending] = kPagePending;
  }
  if (write_page < 0)
    for (int p = 0; p < kNumPages; ++p)
      if (page_state[p] == kPageFree) {
        write_page = p;
        break;
      }

  // the new slot discards until start of slot
  started = false;
  next_ul = 0;
  mode = RxMode::SymbolStart;
  SlotRun* run = active_slot();
  finished = run->info.ul_symbols.empty();
  for (int ue = 0; ue < 16; ++ue) packer[ue] = UePacker{};
  dl.begin(run->info, run->job_weights);
}

void Model::State::settle() {
  // the one condition that holds the swap back, if only one does
  if (SlotRun* next = pending_slot(); next && active >= 0) {
    const bool jobs = !next->walk_done();
    const bool uplink = !finished;
    const bool downlink = !dl.finished();
    if (jobs && !uplink && !downlink) next->held_by_jobs = true;
    if (!jobs && uplink && !downlink) next->held_by_uplink = true;
    if (!jobs && !uplink && downlink) next->held_by_downlink = true;
  }

  while (swap_ready()) {
    swap();
    if (holding && !finished) {
      holding = false;
      take_beat(held);
    }
  }

  // The model swaps once the pending slot's estimates are in, which can be before its jobs retire,
  // so a mixed slot's start of slot taken while its downlink part runs was held by a block that had
  // no slot active. It becomes the slot's first beat as soon as the downlink part has finished.
  if (holding_for_downlink && dl.finished()) {
    holding = false;
    holding_for_downlink = false;
    take_beat(held);
  }
}

// data port

// A beat accepted behind a held one, or after the slot finished, proves that the swap took
// place, so the pending walk must have been ended by a newer estimate block not yet accepted.
bool Model::State::force_swap() {
  while (holding || active < 0 || finished) {
    SlotRun* next = pending_slot();
    if (!next) return false;
    if (!dl.finished()) error("s_axis_rx beat accepted while the downlink part of the active slot runs");
    if (!next->walk_done()) end_walk(*next);
    swap();
    if (holding && !finished) {
      holding = false;
      take_beat(held);
    }
  }
  return true;
}

void Model::State::rx_beat(const RxBeat& beat) {
  bool sos = beat.tuser & 0x10;
  settle();

  if (holding_for_downlink) {
    error("s_axis_rx beat accepted behind a held start of slot while the downlink part runs");
    return;
  }

  if (holding) {
    if (!force_swap()) {
      error("data beat accepted behind a held start of slot with no slot to take it");
      return;
    }
  } else if (active < 0) {
    if (!sos) {
      raise(kFrmRxNoSos, -1);
    } else {
      holding = true;
      held = beat;
    }
    return;
  } else if (finished) {
    if (sos) {
      holding = true;
      held = beat;
      return;
    }
    if (!force_swap()) {
      error("data beat accepted after the last uplink symbol with no slot to take it");
      return;
    }
  }
  if (!dl.finished()) {
    if (sos && !started) {
      holding = true;
      holding_for_downlink = true;
      held = beat;
      return;
    }
    error("s_axis_rx beat accepted before the downlink part of its slot finished");
  }
  take_beat(beat);
  settle();
}

// the downlink port's beats, with the swaps they prove as for s_axis_rx
void Model::State::dl_beat(const RxBeat& beat) {
  settle();
  while (dl.needs_swap(beat)) {
    SlotRun* next = pending_slot();
    if (!next) {
      error("s_axis_dl beat accepted with no slot to take it");
      return;
    }
    if (!finished) error("s_axis_dl beat accepted while the uplink part of the active slot runs");
    if (!next->walk_done()) end_walk(*next);
    swap();
    if (holding && !finished) {
      holding = false;
      take_beat(held);
    }
  }
  dl.beat(beat);
  settle();
}

void Model::State::take_beat(const RxBeat& beat) {
  SlotRun& run = *active_slot();
  bool sos = beat.tuser & 0x10;
  int symbol_index = beat.tuser & 0xf;

  if (!started) {
    if (!sos) {
      raise(kFrmRxNoSos, run.info.tag);
      return;
    }
    started = true;
    mode = RxMode::SymbolStart;
  } else if (sos) {
    close_slot(kFrmRxEarlySos);
    holding = true;
    held = beat;
    settle();
    return;
  }

  if (mode == RxMode::SymbolStart) {
    const std::vector<int>& ul = run.info.ul_symbols;
    auto found = std::find(ul.begin(), ul.end(), symbol_index);
    size_t position = size_t(found - ul.begin());
    if (found == ul.end() || position < next_ul) {
      raise(kFrmRxIndex, run.info.tag);
      mode = beat.tlast ? RxMode::SymbolStart : RxMode::Discard;
      return;
    }
    while (next_ul < position) {
      raise(kFrmRxIndex, run.info.tag);
      zero_fill(ul[next_ul]);
      ++next_ul;
    }
    begin_symbol(symbol_index);
  } else if (mode == RxMode::Discard) {
    if (beat.tlast) mode = RxMode::SymbolStart;
    return;
  }

  // accumulate one beat of the current vector
  const int width = ports_per_beat(cfg);
  for (int i = 0; i < width; ++i) vector_data[size_t(beat_index) * width + i] = beat.data[i];
  ++beat_index;
  if (beat_index == beats_per_vector) {
    vector_out(symbol, vector_index, vector_data.data());
    ++vector_index;
    beat_index = 0;
  }

  if (vector_index == vectors_per_symbol) {
    bool last_symbol = next_ul + 1 == run.info.ul_symbols.size();
    if (!beat.tlast) raise(kFrmRxLong, run.info.tag);
    complete_symbol();
    if (!last_symbol) mode = beat.tlast ? RxMode::SymbolStart : RxMode::Discard;
  } else if (beat.tlast) {
    raise(kFrmRxShort, run.info.tag);
    complete_symbol();
  }
}

void Model::State::begin_symbol(int symbol_index) {
  mode = RxMode::InSymbol;
  symbol = symbol_index;
  vector_index = 0;
  beat_index = 0;
  vector_data.assign(size_t(cfg.ports), cint(0, 0));
}

// pads the current symbol with erased vectors, a cut vector included
void Model::State::complete_symbol() {
  while (vector_index < vectors_per_symbol) {
    vector_out(symbol, vector_index, nullptr);
    ++vector_index;
  }
  beat_index = 0;
  ++next_ul;
  mode = RxMode::SymbolStart;
  if (next_ul >= active_slot()->info.ul_symbols.size()) finish_slot();
}

void Model::State::close_slot(int cause) {
  SlotRun& run = *active_slot();
  raise(cause, run.info.tag);
  if (mode == RxMode::InSymbol && !finished) complete_symbol();
  while (!finished && next_ul < run.info.ul_symbols.size()) {
    zero_fill(run.info.ul_symbols[next_ul]);
    ++next_ul;
    if (next_ul >= run.info.ul_symbols.size()) finish_slot();
  }
}

void Model::State::zero_fill(int symbol_index) {
  for (int sc = 0; sc < vectors_per_symbol; ++sc) vector_out(symbol_index, sc, nullptr);
}

void Model::State::vector_out(int symbol_index, int subcarrier, const cint* data) {
  (void)symbol_index;
  SlotRun& run = *active_slot();
  int prb = subcarrier / kScPerPrb;
  int alloc_index = run.prb_alloc[prb];
  if (alloc_index < 0) return;
  const Alloc& alloc = run.info.allocs[alloc_index];
  int group = prb / run.info.group_size;
  const GroupWeights* weights = nullptr;
  for (size_t j = 0; j < run.info.jobs.size(); ++j)
    if (run.info.jobs[j].dir == kDirUl && run.info.jobs[j].group == group)
      weights = &run.job_weights[j];
  if (!weights || !weights->valid) {
    error("uplink vector of a group without weights");
    return;
  }

  if (data && !run.alloc_detected[alloc_index]) {
    run.alloc_detected[alloc_index] = true;
    const std::string mode = kModeNames[alloc.mode % 3];
    cover_name("mode_" + mode + "_layers_" + std::to_string(alloc.layers));
    for (int k = 0; k < alloc.layers; ++k) cover_name("mode_" + mode + "_" + kModNames[alloc.layer_code[k] % 5]);
    if (alloc.mode == 2) {
      const int list = alloc.list_size;
      cover_point(list == 1 ? "chase_list_one" : list < 5 ? "chase_list_two_to_four" : list < 8 ? "chase_list_five_to_seven" : "chase_list_eight");
    }
  }

  uint16_t scale = run.info.cfg.llr_scale;
  Lanes<cint> z;
  Lanes<cdouble> z_float;
  if (data) {
    if (arith == Arith::Float64) {
      z_float = combine_float(weights->filter_f, alloc.layers, cfg.ports, data);
    } else {
      int saturations = 0;
      z = combine(weights->filter, weights->filter_shift, alloc.layers, cfg.ports, data,
                  &saturations);
      sfa_sat += saturations;
    }
  }

  int8_t hard[kMaxLayers][8] = {};
  double soft[kMaxLayers][8] = {};
  if (data) {
    if (arith == Arith::Float64) {
      DetectTrace trace;
      detect_float(*weights->order_f, alloc.layer_code, z_float.data(), scale, &trace);
      for (int k = 0; k < alloc.layers; ++k)
        for (int i = 0; i < mod_bits(alloc.layer_code[k]); ++i) {
          soft[k][i] = trace.llr[k][i];
          hard[k][i] = llr_quantize(soft[k][i]);
          if (soft[k][i] >= 127.5 || soft[k][i] < -128.5) ++llr_clip;
        }
    } else {
      int clips = 0;
      int sats = 0;
      detect_llrs(*weights->order, alloc.layer_code, z.data(), false, scale, hard, &clips, &sats);
      llr_clip += clips;
      detect_sat += sats;
      for (int k = 0; k < alloc.layers; ++k)
        for (int i = 0; i < 8; ++i) soft[k][i] = hard[k][i];
    }
  }

  // each UE's layers in order, each symbol's bits in order
  for (int k = 0; k < alloc.layers; ++k)
    for (int i = 0; i < mod_bits(alloc.layer_code[k]); ++i) push_llr(alloc.layer_ue[k], hard[k][i], soft[k][i]);
}

void Model::State::push_llr(int ue, int8_t value, double soft) {
  SlotRun& run = *active_slot();
  UePacker& pack = packer[ue];
  pack.residue.push_back(value);
  if (keep_soft) soft_out[ue].push_back(soft);
  const int width = llr_per_beat(cfg);
  if (pack.residue.size() == size_t(width)) {
    LlrBeat out{};
    for (int j = 0; j < width; ++j) out.llr[j] = pack.residue[j];
    out.keep = uint32_t((uint64_t(1) << width) - 1);
    out.dest = ue;
    out.tag = run.info.tag;
    pack.emitted += width;
    out.last = pack.emitted == run.info.llr_total[ue];
    llr_out[ue].push_back(out);
    pack.residue.clear();
  }
}

void Model::State::finish_slot() {
  SlotRun& run = *active_slot();
  finished = true;
  for (int ue = 0; ue < 16; ++ue) {
    UePacker& pack = packer[ue];
    if (!pack.residue.empty()) {
      LlrBeat out{};
      for (size_t j = 0; j < pack.residue.size(); ++j) out.llr[j] = pack.residue[j];
      out.keep = uint32_t((uint64_t(1) << pack.residue.size()) - 1);
      out.dest = ue;
      out.tag = run.info.tag;
      out.last = true;
      pack.emitted += long(pack.residue.size());
      llr_out[ue].push_back(out);
      pack.residue.clear();
    }
    if (pack.emitted != run.info.llr_total[ue]) {
      std::ostringstream text;
      text << "UE " << ue << " of slot " << run.info.tag << " produced " << pack.emitted
           << " LLRs against " << run.info.llr_total[ue] << " committed";
      error(text.str());
    }
  }
}

// public interface

Model::Model(const Config& cfg, Arith arith) : state_(new State(cfg, arith)) {}
Model::~Model() = default;

CommitResult Model::commit(const Page& page) { return state_->commit(page); }
void Model::ce_block(const CeBlock& block) { state_->ce_block(block); }
void Model::set_next_tag(int tag) { state_->next_tag = tag & 0xff; }
int Model::next_tag() const { return state_->next_tag; }
void Model::rx_beat(const RxBeat& beat) { state_->rx_beat(beat); }

bool Model::rx_idle_timeout() {
  State& s = *state_;
  if (s.active < 0 || s.finished || s.holding) return false;
  s.close_slot(kFrmRxTimeout);
  s.settle();
  return true;
}

void Model::dl_beat(const RxBeat& beat) { state_->dl_beat(beat); }
std::deque<TxBeat>& Model::tx() { return state_->dl.tx(); }
uint64_t Model::tx_clip() const { return state_->dl.tx_clip(); }

bool Model::dl_open() const {
  const State& s = *state_;
  return !s.dl.holding() && (s.active < 0 || !s.dl.finished());
}

bool Model::dl_idle_timeout() {
  bool closed = state_->dl.idle_timeout();
  state_->settle();
  return closed;
}

void Model::reset() {
  state_->clear();
  state_->framing.clear();
  state_->errors.clear();
}

std::deque<LlrBeat>& Model::llr(int ue) { return state_->llr_out[ue & 15]; }
std::deque<double>& Model::soft(int ue) { return state_->soft_out[ue & 15]; }
void Model::keep_soft(bool on) { state_->keep_soft = on; }
const std::vector<FramingEvent>& Model::framing() const { return state_->framing; }
const std::vector<std::string>& Model::errors() const { return state_->errors; }
uint64_t Model::sfa_sat() const { return state_->sfa_sat; }
uint64_t Model::llr_clip() const { return state_->llr_clip; }
uint64_t Model::weight_sat() const { return state_->weight_sat; }
uint64_t Model::detect_sat() const { return state_->detect_sat; }

Status Model::status() const {
  const State& s = *state_;
  Status out{};
  for (int p = 0; p < kNumPages; ++p) {
    out.page_state[p] = s.page_state[p];
    out.page_tag[p] = s.page_tag[p];
  }
  out.write_page = s.write_page < 0 ? 0 : s.write_page;
  out.write_page_valid = s.write_page >= 0;
  out.active = s.active >= 0;
  out.pending = s.pending >= 0;
  out.active_tag = s.active >= 0 ? s.page_tag[s.active] : 0;
  out.pending_tag = s.pending >= 0 ? s.page_tag[s.pending] : 0;
  out.last_tag = s.last_tag;
  out.last_tag_valid = s.last_tag_valid;
  return out;
}

const SlotInfo* Model::slot(int tag) const {
  auto found = state_->history.find(tag & 0xff);
  return found == state_->history.end() ? nullptr : &found->second->info;
}

// Each job still in the weight engine after the last estimate beat takes at most 200 cycles of the
// two QR lanes (400 per job and lane) and 200 of the order unit or the precoder. The last job adds
// the fill of its lane's two buffers, the ten jobs that the order unit holds between capture and
// filter, and one job interval for its store write.
uint64_t retire_bound(const SlotInfo& slot) { return retire_bound(slot, cfg_ref()); }

// A lane's limit is 400 cycles a job up to 8 layers and 800 at 16 layers, shared by the
// configuration's lanes.
uint64_t retire_bound(const SlotInfo& slot, const Config& cfg) {
  const uint64_t lane_job_limit = cfg.layers > 8 ? 800 : 400;
  const uint64_t lanes = uint64_t(std::max(1, cfg.qr_lanes));
  constexpr uint64_t kJobLimit = 200;
  constexpr uint64_t kLaneBuffers = 2;
  constexpr uint64_t kOrderJobsHeld = 10;
  const uint64_t jobs = slot.jobs.size();
  return jobs * (lane_job_limit / lanes + kJobLimit) + kLaneBuffers * lane_job_limit +
         (kOrderJobsHeld + 1) * kJobLimit;
}

const GroupWeights* Model::weights(int tag, int group, int dir) const {
  auto found = state_->history.find(tag & 0xff);
  if (found == state_->history.end()) return nullptr;
  const SlotRun& run = *found->second;
  for (size_t j = 0; j < run.info.jobs.size(); ++j)
    if (run.info.jobs[j].dir == dir && run.info.jobs[j].group == group)
      return run.job_weights[j].valid ? &run.job_weights[j] : nullptr;
  return nullptr;
}

bool Model::ce_expected() const {
  const State& s = *state_;
  return s.pending >= 0 && !s.page_slot[s.pending]->walk_done();
}

const char* Model::rx_state() const {
  const State& s = *state_;
  if (s.holding) return "held";
  if (s.active < 0) return "idle";
  if (s.finished) return "finished";
  if (!s.started) return "wait_sos";
  if (s.mode == RxMode::InSymbol) return "in_symbol";
  if (s.mode == RxMode::Discard) return "discard";
  return "symbol_start";
}

const char* Model::dl_state() const { return state_->dl.state(); }

bool Model::rx_expected() const {
  const State& s = *state_;
  return s.active >= 0 && !s.finished && !s.holding;
}

}  // namespace ilm
