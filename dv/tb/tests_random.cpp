#include <algorithm>
#include <cmath>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <functional>
#include <iterator>
#include <sstream>
#include <string>
#include <vector>

#include "common.h"
#include "downlink.h"

using namespace tb;

namespace {

constexpr const char* kTestName = "random_traffic";
constexpr const char* kFaultsName = "random_faults";
constexpr int kDefaultSlots = 8;

// Each QR step waits for the reciprocal square root, which answers 10 cycles after its request, so no
// job retires within 10 cycles of its last estimate beat and a DEADLINE this tight makes every slot
// with estimates late.
constexpr int kTightDeadline = 8;

// cycles kept between the deadline count and either side of a slot's retirement window
constexpr uint64_t kLateMargin = 8;

constexpr uint64_t kWatchdog = 100000;

// The faults mode moves tags this far ahead at the start and after every reset, so the rest of an
// estimate block cut by reset carries a tag that is STALE against tag 0 of the first commit after it.
constexpr int kTagLead = 130;

// s_axis_dl causes of FRAMING_INFO
constexpr int kDlEarlySos = ILM_FRM_DL_EARLY_SOS;
constexpr int kDlIndex = ILM_FRM_DL_INDEX;
constexpr int kDlLength = ILM_FRM_DL_LENGTH;
constexpr int kDlTimeout = ILM_FRM_DL_TIMEOUT;

enum class ResetKind { DataMid, EstimateMid, RxSos, DlSos };

std::vector<std::string> command_line() {
  std::ifstream file("/proc/self/cmdline", std::ios::binary);
  const std::string text((std::istreambuf_iterator<char>(file)), std::istreambuf_iterator<char>());
  std::vector<std::string> args;
  size_t start = 0;
  for (size_t i = 0; i < text.size(); ++i)
    if (text[i] == '\0') {
      args.push_back(text.substr(start, i - start));
      start = i + 1;
    }
  return args;
}

std::string plusarg(const std::string& name) {
  const std::string prefix = "+" + name + "=";
  for (const std::string& arg : command_line())
    if (arg.rfind(prefix, 0) == 0) return arg.substr(prefix.size());
  return "";
}

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

enum class Kind { Uplink, Downlink, Mixed, Special, JobsOnly, Empty };

const char* kind_name(Kind kind) {
  switch (kind) {
    case Kind::Uplink: return "uplink";
    case Kind::Downlink: return "downlink";
    case Kind::Mixed: return "mixed";
    case Kind::Special: return "special";
    case Kind::JobsOnly: return "jobs only";
    default: return "empty";
  }
}

struct Style {
  bool tight = false;
  bool timed = false;
  uint32_t deadline = ILM_DEADLINE_MASK;
  uint32_t idle_timeout = ILM_IDLE_TIMEOUT_RESET;
  uint32_t irq_enable = ILM_IRQ_ALL;
  double pause_chance = 0.3;
  double reset_chance = 0.15;
  double read_chance = 0.02;
};

enum class Fault { Short, Long, Swap, RepeatedSos, Gap };

// estimate timing of one slot, in push order
struct Timed {
  int tag = -1;
  size_t beats = 0;
  size_t taken = 0;
  uint64_t bound = 0;
  uint64_t first = 0;
  uint64_t last = 0;
  uint64_t earliest = 0;
  bool late = false;
  bool held = false;
  bool settled = false;
  uint64_t release = 0;
};

struct DeadlineWrite {
  uint64_t start;
  uint64_t end;
  uint32_t value;
};

struct Planned {
  Slot ul;
  DlSlot dl;
  std::vector<std::vector<Beat>> blocks;
  size_t ce_beats = 0;
  bool check_bits = false;
  bool malformed = false;
  uint32_t mal_info = 0;
};

class Traffic {
 public:
  Traffic(Harness& h, bool faults) : h_(h), faults_(faults), deadline_rng_(h.seed() ^ 0x5dead11eull) {
    h_.ce_monitor = [this] { follow_estimates(); };
  }
  ~Traffic() { h_.ce_monitor = nullptr; }
  Traffic(const Traffic&) = delete;
  Traffic& operator=(const Traffic&) = delete;
  void run(int slots);

 private:
  // setup
  void program_globals();
  void draw_backpressure();
  int batch(int count, int first);
  void setup(Kind kind, uint32_t symbol_map, bool downlink, bool uplink, int index, bool recovery = false);
  Planned plan(Kind kind, uint32_t symbol_map, bool downlink, bool uplink);
  void allocate(std::vector<int>& ues, int direction, int group, SlotSpec& ul, DlSpec& dl, bool& plain);
  uint32_t add_malformed(std::vector<int>& ues, int group, SlotSpec& spec);
  uint32_t draw_symbols(int first, int last, int kind);
  void lead_tags();
  void add_fault(std::vector<Packet>& packets, bool downlink, size_t accepted_before);
  void recover_held();

  // the cycle loop
  void step();
  void wait_for(const std::function<bool()>& done, uint64_t limit, const std::string& what);
  uint32_t read(uint32_t address, bool expect_error = false);
  void wait_write_page();
  void try_overflow();
  void start_read();
  void finish_read();
  bool reset_allowed();
  void reset_now();
  void pause_data();
  int deadline_draw(int low, int high) { return std::uniform_int_distribution<int>(low, high)(deadline_rng_); }

  // deadline steering
  int add_timed(size_t beats);
  void follow_estimates();
  void steer_deadline();
  void write_deadline(uint32_t value, bool restore);
  void restart_deadline_log();
  bool deadline_settled() const;
  void deadline_range(uint64_t cycle, uint32_t& low, uint32_t& high) const;
  bool certainly_late(const Timed& slot) const;
  bool certainly_on_time(const Timed& slot, uint64_t next) const;
  void expect_late(const std::string& what);

  // checks at quiet points
  size_t drain_batch();
  void check_registers(const std::string& what);
  void check_framing_info(const std::string& what);
  uint32_t model_status_word(uint32_t& mask);

  Harness& h_;
  bool faults_;
  Style style_;

  // faults mode
  ResetKind reset_kind_ = ResetKind::DataMid;
  uint64_t sos_hold_ = 0;
  uint64_t offered_since_[2] = {};
  bool offered_[2] = {};
  bool gap_injected_ = false;
  std::vector<int> expected_causes_;

  // The deadline steering draws from its own stream, so that a seed draws its slots as it did
  // before the steering was added.
  std::mt19937_64 deadline_rng_;
  std::vector<size_t> block_sizes_;
  size_t gap_at_[2] = {SIZE_MAX, SIZE_MAX};
  uint64_t gap_cycles_[2] = {};
  uint64_t gap_end_[2] = {};

  // batch
  size_t batch_ce_beats_ = 0;
  size_t batch_data_beats_ = 0;
  bool reset_armed_ = false;
  size_t reset_after_ = 0;
  bool cut_ = false;

  // estimate pause
  size_t pause_at_ = SIZE_MAX;
  uint64_t pause_cycles_ = 0;
  uint64_t resume_at_ = 0;

  // register read in flight
  bool reading_ = false;
  uint32_t read_address_ = 0;
  uint32_t read_expected_ = 0;
  int read_kind_ = 0;
  uint64_t reads_ = 0;
  bool page_read_allowed_ = false;

  // expected registers since the last check
  size_t framing_mark_ = 0;
  uint32_t framing_info_ = 0;
  bool overflow_ = false;
  bool late_ = false;
  uint32_t late_tag_ = 0;
  uint32_t mal_info_ = 0;
  uint64_t counter_base_[5] = {};

  // DEADLINE is kept clear of each slot's retirement window, from the slot's first estimate beat
  // to the model's bound after its last one
  std::vector<Timed> timed_;
  std::deque<int> ce_owner_;  // index into timed_ of each queued estimate beat, -1 for none
  size_t ce_seen_ = 0;
  bool foreign_ = false;
  uint64_t foreign_at_ = 0;
  uint32_t deadline_high_ = ILM_DEADLINE_MASK;
  uint32_t deadline_base_ = ILM_DEADLINE_MASK;
  std::vector<DeadlineWrite> deadline_log_;
  bool deadline_busy_ = false;
  bool restore_busy_ = false;
  bool late_hold_ = false;
};

// globals

void Traffic::program_globals() {
  h_.write(ILM_REG_IRQ_ENABLE, style_.irq_enable);
  h_.write(ILM_REG_DEADLINE, style_.deadline);
  h_.write(ILM_REG_IDLE_TIMEOUT, style_.idle_timeout);
}

void Traffic::draw_backpressure() {
  for (Sink* sink : {&h_.llr, &h_.tx}) {
    if (h_.uniform(0, 3) == 0)
      sink->always_ready();
    else
      sink->random_stalls(0.3 + 0.7 * h_.unit(), 0.003 * h_.unit(), 5, h_.uniform(5, 800));
  }
  h_.ce.set_gaps(0.3 * h_.unit(), h_.uniform(1, 6));
  h_.rx.set_gaps(0.2 * h_.unit(), h_.uniform(1, 4));
  h_.dl.set_gaps(0.2 * h_.unit(), h_.uniform(1, 4));
}

// slot contents

uint32_t Traffic::draw_symbols(int first, int last, int kind) {
  uint8_t kinds[ILM_NUM_SYMBOLS] = {};
  const int span = last - first;
  if (span <= 0) return 0;
  const int count = std::min(span, h_.unit() < 0.15 ? h_.uniform(5, 14) : h_.uniform(1, 4));
  std::vector<int> symbols;
  for (int s = first; s < last; ++s) symbols.push_back(s);
  std::shuffle(symbols.begin(), symbols.end(), h_.rng());
  for (int n = 0; n < count; ++n) kinds[symbols[size_t(n)]] = uint8_t(kind);
  return ilm_symbol_map(kinds);
}

// allocation groups over the carrier in whole PRB groups, with gaps, co-scheduled UEs sharing a range
void Traffic::allocate(std::vector<int>& ues, int direction, int group, SlotSpec& ul, DlSpec& dl, bool& plain) {
  const ilm::Config& cfg = h_.config();
  const int spread = h_.uniform(1, 3);
  int prb = 0;
  while (prb < cfg.prbs && !ues.empty()) {
    const int groups_left = (cfg.prbs - prb + group - 1) / group;
    const int count = std::min(cfg.prbs - prb, group * h_.uniform(1, std::max(1, groups_left / spread)));
    if (h_.uniform(0, 3) == 0) {
      prb += count;
      continue;
    }
    const int mode = h_.uniform(0, 2);
    const int list_size = h_.uniform(1, 8);
    int remaining = h_.uniform(1, cfg.layers);
    int first_ue = -1;
    int first_layers = 0;
    while (remaining > 0 && !ues.empty()) {
      const int layers = h_.uniform(1, remaining);
      const int ue = ues.back();
      ues.pop_back();
      if (direction == ILM_DIR_UL) {
        ilm::Descriptor desc = uplink_ue(prb, count, layers, 1, mode, list_size);
        for (int k = 0; k < layers; ++k) desc.layer_code[k] = h_.uniform(1, 4);
        add_ue(ul, ue, desc);

        // two users with one channel
        if (first_ue >= 0 && first_ue < ue && first_layers == layers && h_.unit() < 0.05) {
          ul.same_channel.push_back({ue, first_ue});
          plain = false;
        }
      } else {
        ilm::Descriptor desc = downlink_ue(prb, count, layers);
        for (int k = 0; k < layers; ++k) desc.layer_code[k] = h_.uniform(0, 15);
        dl.descriptors.push_back({ue, desc});
      }
      if (first_ue < 0) {
        first_ue = ue;
        first_layers = layers;
      }
      remaining -= layers;
    }
    prb += count;
  }
}

// one descriptor dropped at commit for a rule that looks at the descriptor alone
uint32_t Traffic::add_malformed(std::vector<int>& ues, int group, SlotSpec& spec) {
  const ilm::Config& cfg = h_.config();
  const int ue = ues.back();
  ues.pop_back();
  const int start = group * h_.uniform(0, (cfg.prbs - 1) / group);
  ilm::Descriptor desc = uplink_ue(start, group, h_.uniform(1, cfg.layers), h_.uniform(1, 4), h_.uniform(0, 2),
                                   h_.uniform(1, 8));
  const bool downlink = h_.uniform(0, 1) == 1;
  if (downlink) desc = downlink_ue(start, group, desc.layers, h_.uniform(0, 15));
  int reason = 0;
  switch (h_.uniform(0, 4)) {
    case 0:
      desc.layers = h_.uniform(0, 1) ? 0 : h_.uniform(cfg.layers + 1, 15);
      reason = ILM_MAL_LAYERS;
      break;
    case 1:
      if (downlink) {
        desc.mode = h_.uniform(1, 3);
        reason = ILM_MAL_MODE;
      } else {
        desc.layer_code[h_.uniform(0, desc.layers - 1)] = h_.uniform(0, 1) ? 0 : h_.uniform(5, 15);
        reason = ILM_MAL_MOD;
      }
      break;
    case 2:
      if (downlink)
        desc.mode = h_.uniform(1, 3);
      else
        desc.mode = 3;
      reason = ILM_MAL_MODE;
      break;
    case 3:
      desc.list_size = downlink ? h_.uniform(1, 15) : (h_.uniform(0, 1) ? 0 : h_.uniform(9, 15));
      reason = ILM_MAL_LIST;
      break;
    default:
      if (h_.uniform(0, 1)) {
        desc.prb_count = 0;
      } else {
        desc.prb_start = group * h_.uniform(0, (cfg.prbs - 1) / group);
        desc.prb_count = cfg.prbs - desc.prb_start + group * h_.uniform(1, 4);
      }
      reason = ILM_MAL_RANGE;
      break;
  }
  add_ue(spec, ue, desc);
  spec.expect_drop_mask = uint16_t(1u << ue);
  spec.expect_first_reason = reason;
  return uint32_t(ue) | uint32_t(reason) << ILM_MAL_INFO_REASON_SHIFT | (1u << ue) << ILM_MAL_INFO_DROPPED_SHIFT;
}

Planned Traffic::plan(Kind kind, uint32_t symbol_map, bool downlink, bool uplink) {
  const int group_code = h_.uniform(0, 2);
  const int group = 1 << group_code;
  SlotSpec spec = spec_with(symbol_map, group_code);
  spec.snr_db = h_.unit() < 0.7 ? 30 + 14 * h_.unit() : -10 + 56 * h_.unit();
  spec.amplitude = 400 * std::pow(30.0, h_.unit());
  spec.angle_spread_deg = 4 + 56 * h_.unit();
  // a channel per PRB only where each PRB is its own group, or the group average fits none of them
  spec.spread = group_code == 0      ? ChannelSpread(h_.uniform(0, 2))
                : h_.uniform(0, 1) ? ChannelSpread::Group
                                   : ChannelSpread::Allocation;
  spec.llr_scale = uint16_t(h_.unit() < 0.3 ? 256 : std::lround(8 * std::pow(4095 / 8.0, h_.unit())));
  spec.full_scale = h_.unit() < 0.03;
  spec.tied_norms = h_.unit() < 0.03;
  spec.max_ber = 0.2;

  DlSpec dl;
  dl.port_power = 0.05 + 0.45 * h_.unit();
  dl.angle_spread_deg = 4 + 56 * h_.unit();
  dl.alpha_ratio = 0.01 * std::pow(200.0, h_.unit());
  dl.dl_scale = uint16_t(h_.uniform(2048, 65535));
  dl.power_limit = uint16_t(h_.uniform(2000, 65535));
  dl.symbol_rms = 300 * std::pow(40.0, h_.unit());
  dl.spread = spec.spread;

  std::vector<int> ues;
  for (int ue = 0; ue < 16; ++ue) ues.push_back(ue);
  std::shuffle(ues.begin(), ues.end(), h_.rng());
  Planned planned;
  if (h_.unit() < 0.08) {
    planned.mal_info = add_malformed(ues, group, spec);
    planned.malformed = true;
  }

  // allocations also come without symbols of their direction, whose weights are then never applied
  bool plain = true;
  if (kind != Kind::Empty) {
    const bool both = kind == Kind::JobsOnly || h_.unit() < 0.1;
    const bool with_downlink = downlink || (both && h_.uniform(0, 1));
    const bool with_uplink = uplink || (both && h_.uniform(0, 1));
    if (with_downlink && h_.unit() < 0.95) allocate(ues, ILM_DIR_DL, group, spec, dl, plain);
    if (with_uplink && h_.unit() < 0.95) allocate(ues, ILM_DIR_UL, group, spec, dl, plain);
  }

  planned.ul = plan_slot(h_, spec);
  planned.dl = plan_downlink(h_, dl, symbol_map, group_code);
  planned.check_bits = uplink && plain && spec.snr_db >= 36 && spec.angle_spread_deg >= 20 &&
                       spec.llr_scale >= 128 && !spec.full_scale && !spec.tied_norms;
  return planned;
}

// one framing fault in a slot's symbols of one direction, with the cause the interface gives it
void Traffic::add_fault(std::vector<Packet>& packets, bool downlink, size_t accepted_before) {
  const int port = downlink ? 1 : 0;
  std::vector<Fault> choices = {Fault::Short};
  if (packets.size() >= 2) {
    choices.push_back(Fault::Long);
    choices.push_back(Fault::RepeatedSos);
    if (packets.size() >= 3) choices.push_back(Fault::Swap);
    if (style_.idle_timeout != 0 && gap_at_[port] == SIZE_MAX) choices.push_back(Fault::Gap);
  }
  const Fault fault = choices[size_t(h_.uniform(0, int(choices.size()) - 1))];
  switch (fault) {
    case Fault::Short: {
      std::vector<Beat>& beats = packets[size_t(h_.uniform(0, int(packets.size()) - 1))].beats;
      beats.resize(size_t(h_.uniform(1, int(beats.size()) - 1)));
      beats.back().last = true;
      expected_causes_.push_back(downlink ? kDlLength : int(ILM_FRM_RX_SHORT));
      break;
    }
    case Fault::Long: {
      // never the last symbol, whose extra beats could meet tready low after the symbol is complete
      std::vector<Beat>& beats = packets[size_t(h_.uniform(0, int(packets.size()) - 2))].beats;
      beats.back().last = false;
      const int extra = h_.uniform(1, 3 * h_.beats_per_vector());
      for (int n = 0; n < extra; ++n) {
        Beat beat = beats[size_t(n) % beats.size()];
        beat.user &= ~0x10u;
        beat.last = n == extra - 1;
        beats.push_back(beat);
      }
      expected_causes_.push_back(downlink ? kDlLength : int(ILM_FRM_RX_LONG));
      break;
    }
    case Fault::Swap: {
      // the last symbol stays last, or the earlier one would wait behind a finished slot
      const int first = h_.uniform(0, int(packets.size()) - 3);
      const int second = h_.uniform(first + 1, int(packets.size()) - 2);
      std::swap(packets[size_t(first)], packets[size_t(second)]);
      for (Packet& packet : packets) packet.beats.front().user &= ~0x10u;
      packets.front().beats.front().user |= 0x10u;
      expected_causes_.push_back(downlink ? kDlIndex : int(ILM_FRM_RX_INDEX));
      break;
    }
    case Fault::RepeatedSos:
      packets[size_t(h_.uniform(1, int(packets.size()) - 1))].beats.front().user |= 0x10u;
      expected_causes_.push_back(downlink ? kDlEarlySos : int(ILM_FRM_RX_EARLY_SOS));
      break;
    case Fault::Gap: {
      const int before = h_.uniform(1, int(packets.size()) - 1);
      size_t beats = accepted_before + (downlink ? h_.dl_accepts().size() : h_.rx_accepts().size());
      for (int n = 0; n < before; ++n) beats += packets[size_t(n)].beats.size();
      gap_at_[port] = beats;
      gap_cycles_[port] = style_.idle_timeout + uint64_t(h_.uniform(1, 3000));
      gap_injected_ = true;
      expected_causes_.push_back(downlink ? kDlTimeout : int(ILM_FRM_RX_TIMEOUT));
      break;
    }
  }
}

// one processing slot: plan, program, commit, queue its estimates and data
void Traffic::setup(Kind kind, uint32_t symbol_map, bool downlink, bool uplink, int index, bool recovery) {
  wait_write_page();
  page_read_allowed_ = false;
  Planned p = plan(kind, symbol_map, downlink, uplink);

  // estimates offered before the commit wait at the port until their slot is pending
  const int timing = h_.uniform(0, 9);
  const ilm::Status status = h_.model().status();
  const int predicted = status.last_tag_valid ? (status.last_tag + 1) & 0xff : 0;
  const bool early = timing < 2;
  const uint64_t delay = timing >= 2 && timing < 4 ? uint64_t(h_.uniform(100, 5000)) : 0;
  int owner = -1;
  auto push_blocks = [&] {
    for (const auto& block : downlink_blocks(h_, p.dl)) p.blocks.push_back(block);
    for (const auto& block : estimate_blocks(h_, p.ul)) p.blocks.push_back(block);
    const uint64_t release = h_.cycle() + delay;
    size_t beats = 0;
    for (const auto& block : p.blocks) beats += block.size();
    if (beats > 0) owner = add_timed(beats);
    for (auto& block : p.blocks) {
      block_sizes_.push_back(block.size());
      for (Beat& beat : block) {
        beat.not_before = release;
        h_.ce.push(beat);
        ce_owner_.push_back(owner);
        ++p.ce_beats;
      }
    }
  };
  if (early) {
    p.ul.tag = predicted;
    p.dl.tag = predicted;
    push_blocks();
  }

  program_downlink(h_, p.dl);
  program_slot(h_, p.ul);

  // write page read back before the commit
  if (h_.unit() < 0.3) {
    const ilm::Page& page = h_.write_page();
    const int n = h_.uniform(0, 15);
    h_.expect_register(ILM_REG_DESC_LO(n), ilm::desc_lo(page.desc[n]), "DESC_LO of the write page");
    h_.expect_register(ILM_REG_DESC_HI(n), ilm::desc_hi(page.desc[n]), "DESC_HI of the write page");
    h_.expect_register(ILM_REG_SIGMA, ilm_sigma(page.cfg.sigma_mant, page.cfg.sigma_exp), "SIGMA of the write page");
    h_.expect_register(ILM_REG_ALPHA, ilm_sigma(page.cfg.alpha_mant, page.cfg.alpha_exp), "ALPHA of the write page");
    h_.expect_register(ILM_REG_POWER_LIMIT, page.cfg.power_limit, "POWER_LIMIT of the write page");
  }
  commit_slot(h_, p.ul);
  p.dl.tag = p.ul.tag;
  if (early && p.ul.tag != predicted)
    h_.fail("test error: slot tag " + std::to_string(p.ul.tag) + ", estimates were sent as " + std::to_string(predicted));
  page_read_allowed_ = false;
  if (p.malformed) mal_info_ = p.mal_info;
  if (!early) push_blocks();
  if (owner >= 0) {
    timed_[size_t(owner)].tag = p.ul.tag;
    timed_[size_t(owner)].bound = ilm::retire_bound(*h_.model().slot(p.ul.tag));
  }

  // the pause falls between two blocks of this slot
  if (pause_at_ == SIZE_MAX && p.blocks.size() >= 2 && h_.unit() < style_.pause_chance) {
    const int before = h_.uniform(1, int(p.blocks.size()) - 1);
    size_t beats = batch_ce_beats_;
    for (int b = 0; b < before; ++b) beats += p.blocks[size_t(b)].size();
    pause_at_ = beats;
    pause_cycles_ = uint64_t(h_.uniform(100, 6000));
  }
  batch_ce_beats_ += p.ce_beats;

  // data of both directions, sometimes long after the commit
  const uint64_t data_delay = h_.unit() < 0.25 ? uint64_t(h_.uniform(100, 6000)) : 0;
  const uint64_t release = h_.cycle() + data_delay;
  std::vector<Packet> dl_packets = layer_packets(h_, p.dl);
  std::vector<Packet> ul_packets = symbol_packets(h_, p.ul);

  // A recovery slot sends no symbols of its own. It starts with the held start of slot, if the port
  // holds one, takes what is queued behind it by index, and is closed by the idle timeout.
  std::string fault_text;
  if (recovery) {
    dl_packets.clear();
    ul_packets.clear();
    p.check_bits = false;
    fault_text = ", recovery of a held start of slot";
  } else if (faults_) {
    const size_t before = expected_causes_.size();
    if (!dl_packets.empty() && h_.unit() < 0.3) add_fault(dl_packets, true, h_.dl.queued());
    if (!ul_packets.empty() && h_.unit() < 0.3) add_fault(ul_packets, false, h_.rx.queued());
    for (size_t i = before; i < expected_causes_.size(); ++i)
      fault_text += ", fault cause " + std::to_string(expected_causes_[i]);
    // zero-filled symbols, held starts of slot and idle timeouts reach later slots, so the bits sent
    // are not compared in this mode; every LLR is still compared with the model
    p.check_bits = false;
  }
  for (Packet& packet : dl_packets)
    for (Beat& beat : packet.beats) {
      beat.not_before = release;
      h_.dl.push(beat);
      ++batch_data_beats_;
    }
  for (Packet& packet : ul_packets)
    for (Beat& beat : packet.beats) {
      beat.not_before = release;
      h_.rx.push(beat);
      ++batch_data_beats_;
    }
  if (p.check_bits) expect_slot_bits(h_, p.ul);

  std::ostringstream text;
  text << "slot " << index << " (tag " << p.ul.tag << "): " << kind_name(kind) << ", map " << hex(symbol_map)
       << ", group code " << p.ul.spec.group_code << ", " << p.ul.allocations.size() << " uplink and "
       << p.dl.allocations.size() << " downlink groups, " << p.blocks.size() << " estimate blocks"
       << (early ? " sent before the commit" : delay ? " delayed" : "") << (data_delay ? ", data delayed" : "")
       << (p.malformed ? ", one malformed descriptor" : "") << (p.check_bits ? ", bits checked" : "") << fault_text;
  h_.log(text.str());
  std::ostringstream detail;
  const ilm::SlotConfig& cfg = h_.model().slot(p.ul.tag)->cfg;
  detail << "  SIGMA " << hex(ilm_sigma(cfg.sigma_mant, cfg.sigma_exp)) << ", ALPHA "
         << hex(ilm_sigma(cfg.alpha_mant, cfg.alpha_exp)) << ", LLR_SCALE " << cfg.llr_scale << ", DL_SCALE "
         << cfg.dl_scale << ", POWER_LIMIT " << cfg.power_limit;
  for (const ilm::Alloc& alloc : h_.model().slot(p.ul.tag)->allocs) {
    detail << "; " << (alloc.dir == ILM_DIR_UL ? "UL" : "DL") << " PRB " << alloc.prb_start << "+" << alloc.prb_count
           << " mode " << alloc.mode << " list " << alloc.list_size << " codes";
    for (int k = 0; k < alloc.layers; ++k) detail << " " << alloc.layer_code[k];
  }
  h_.log(detail.str());
}

// one batch of slots committed back to back, then drained and checked
int Traffic::batch(int count, int first) {
  follow_estimates();
  h_.clear_accepts();
  ce_seen_ = 0;
  batch_ce_beats_ = 0;
  batch_data_beats_ = 0;
  pause_at_ = SIZE_MAX;
  cut_ = false;
  expected_causes_.clear();
  block_sizes_.clear();
  gap_injected_ = false;
  for (int port = 0; port < 2; ++port) {
    gap_at_[port] = SIZE_MAX;
    offered_[port] = false;
  }
  const size_t framing_start = h_.model().framing().size();
  draw_backpressure();

  int used = 0;
  while (used < count) {
    const int draw = h_.uniform(0, 19);
    Kind kind = draw < 7 ? Kind::Uplink
                : draw < 11 ? Kind::Downlink
                : draw < 14 ? Kind::Mixed
                : draw < 17 ? Kind::Special
                : draw < 19 ? Kind::JobsOnly
                            : Kind::Empty;
    if (kind == Kind::Special && used + 2 > count) kind = Kind::Mixed;
    const int split = h_.uniform(1, 13);
    switch (kind) {
      case Kind::Uplink:
        setup(kind, draw_symbols(0, 14, ILM_SYM_UL), false, true, first + used);
        break;
      case Kind::Downlink:
        setup(kind, draw_symbols(0, 14, ILM_SYM_DL), true, false, first + used);
        break;
      case Kind::Mixed:
        setup(kind, draw_symbols(0, split, ILM_SYM_DL) | draw_symbols(split, 14, ILM_SYM_UL), true, true,
              first + used);
        break;
      case Kind::Special:
        setup(kind, draw_symbols(0, split, ILM_SYM_DL), true, false, first + used);
        ++used;
        setup(kind, draw_symbols(split, 14, ILM_SYM_UL), false, true, first + used);
        break;
      default:
        setup(kind, 0, false, false, first + used);
        break;
    }
    ++used;
  }

  reset_armed_ = h_.unit() < style_.reset_chance && batch_data_beats_ > 0;
  reset_after_ = reset_armed_ ? size_t(h_.uniform(0, int(batch_data_beats_) - 1)) : 0;
  reset_kind_ = ResetKind::DataMid;
  if (faults_ && reset_armed_) {
    const int draw = h_.uniform(0, 3);
    const size_t block = block_sizes_.empty() ? 0 : size_t(h_.uniform(0, int(block_sizes_.size()) - 1));
    if (draw == 1 && !block_sizes_.empty() && block_sizes_[block] >= 2) {
      reset_kind_ = ResetKind::EstimateMid;
      reset_after_ = size_t(h_.uniform(1, int(block_sizes_[block]) - 1));
      for (size_t b = 0; b < block; ++b) reset_after_ += block_sizes_[b];
    } else if (draw >= 2) {
      reset_kind_ = draw == 2 ? ResetKind::RxSos : ResetKind::DlSos;
      sos_hold_ = h_.unit() < 0.5 ? 0 : uint64_t(h_.uniform(1, 500));
    }
  }
  const size_t framing_end = drain_batch();
  if (reset_armed_) h_.log("the planned reset found no moment of its kind");
  reset_armed_ = false;

  // Every injected fault shows its cause, unless a reset or an idle timeout cut in. An injected gap
  // closes its slot, so only its timeout is looked for then. After an early start of slot the later
  // symbols of its port can be discarded by index, which hides their own faults.
  const auto& framing = h_.model().framing();
  bool timeout = false;
  bool early_sos[2] = {};
  for (size_t i = framing_start; i < framing_end; ++i)
    timeout |= framing[i].cause == int(ILM_FRM_RX_TIMEOUT) || framing[i].cause == kDlTimeout;
  for (size_t i = framing_start; i < framing.size(); ++i) {
    early_sos[0] |= framing[i].cause == int(ILM_FRM_RX_EARLY_SOS);
    early_sos[1] |= framing[i].cause == kDlEarlySos;
  }
  if (!cut_ && (!timeout || gap_injected_) && framing_end >= framing_start)
    for (int cause : expected_causes_) {
      if (gap_injected_ && cause != int(ILM_FRM_RX_TIMEOUT) && cause != kDlTimeout) continue;
      const int port = cause >= 11 ? 1 : 0;
      if (early_sos[port] && cause != int(ILM_FRM_RX_EARLY_SOS) && cause != kDlEarlySos) continue;
      bool found = false;
      // a held start of slot carries the later symbols of its port into the recovery slot
      for (size_t i = framing_start; i < framing.size(); ++i) found |= framing[i].cause == cause;
      if (!found) h_.fail("model: no FRAMING cause " + std::to_string(cause) + " for the injected fault");
    }
  check_registers("after slot " + std::to_string(first + used - 1) + (cut_ ? ", cut by reset" : ""));
  return used;
}

// the cycle loop

void Traffic::step() {
  if (pause_at_ != SIZE_MAX && h_.ce_accepts().size() >= pause_at_) {
    h_.ce.paused = true;
    resume_at_ = h_.cycle() + pause_cycles_;
    pause_at_ = SIZE_MAX;
    h_.log("s_axis_ce paused for " + std::to_string(pause_cycles_) + " cycles");
  }
  if (h_.ce.paused && !late_hold_ && h_.cycle() >= resume_at_) h_.ce.paused = false;
  if (faults_) pause_data();
  steer_deadline();
  if (!h_.model().errors().empty()) h_.fail("model reported: " + h_.model().errors().front());
  if (reading_ && !h_.apb_busy()) finish_read();
  if (reset_allowed()) reset_now();
  if (!reading_ && !h_.apb_busy() && h_.unit() < style_.read_chance) start_read();
  h_.tick();
}

// The harness counts a register access as progress, so the random reads would hide a hang from its
// watchdog. This one counts only stream transfers.
void Traffic::wait_for(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  const uint64_t start = h_.cycle();
  uint64_t last_progress = start;
  size_t transfers = 0;
  while (!done()) {
    const size_t now = h_.ce_accepts().size() + h_.rx_accepts().size() + h_.dl_accepts().size() +
                       size_t(h_.llr_beats() + h_.tx_beats());
    if (now != transfers || h_.ce.paused) {
      transfers = now;
      last_progress = h_.cycle();
    }
    const bool hung = h_.cycle() - last_progress > kWatchdog;
    if (hung || h_.cycle() - start > limit) {
      std::ostringstream text;
      text << (hung ? "watchdog: no stream transfer for " + std::to_string(kWatchdog) + " cycles"
                    : "timed out after " + std::to_string(limit) + " cycles")
           << " waiting for " << what << " (ce " << h_.ce.queued() << ", rx " << h_.rx.queued() << ", dl "
           << h_.dl.queued() << " beats queued, output beats expected:";
      for (int ue = 0; ue < 16; ++ue)
        if (!h_.model().llr(ue).empty()) text << " UE " << ue << " " << h_.model().llr(ue).size();
      if (!h_.model().tx().empty()) text << " m_axis_tx " << h_.model().tx().size();
      text << ", " << h_.llr_beats() << " m_axis_llr and " << h_.tx_beats() << " m_axis_tx beats seen)";
      h_.fail(text.str());
    }
    step();
  }
}

// A DEADLINE write that waits for the bus goes ahead of the read, because a slot held for its
// deadline stops the swap that a loop of reads may be waiting for.
uint32_t Traffic::read(uint32_t address, bool expect_error) {
  wait_for([&] { return !reading_ && !h_.apb_busy(); }, 1000, "the bus");
  steer_deadline();
  wait_for([&] { return !reading_ && !h_.apb_busy(); }, 1000, "the bus");
  h_.apb_start(address, 0, false, 0, expect_error);
  wait_for([&] { return !h_.apb_busy(); }, 1000, "a register read");
  return h_.apb_data();
}

void Traffic::wait_write_page() {
  const uint64_t start = h_.cycle();
  while (!(read(ILM_REG_STATUS) & ILM_STATUS_WRITE_PAGE_VALID)) {
    try_overflow();
    if (h_.cycle() - start > 2000000) h_.fail("no write page within 2000000 cycles");
  }
}

// With the estimate port paused in the pending slot's walk, neither the block nor the model can
// swap, so a commit here must meet no write page in both. The faults mode also commits while the
// next estimate beat is held back by its release cycle, which stops the walk in the same way.
void Traffic::try_overflow() {
  const bool held_back = h_.ce.paused || (faults_ && !h_.ce.idle() && !h_.ce.valid() &&
                                          h_.ce.beat().not_before > h_.cycle() + 200);
  if (overflow_ || !held_back || !h_.model().ce_expected() || h_.model().status().write_page_valid) return;
  if (h_.unit() < 0.5) return;
  h_.write(ILM_REG_LLR_SCALE, uint32_t(h_.uniform(0, 4095)), 0xf, true);
  h_.expect_register(ILM_REG_DESC_LO(h_.uniform(0, 15)), 0, "DESC_LO read with no write page");
  const ilm::CommitResult result = h_.commit();
  if (result.status != ilm::kCommitOverflow) h_.fail("model: commit with no write page is not OVERFLOW");
  overflow_ = true;
  page_read_allowed_ = false;
  h_.log(std::string("COMMIT with every page committed, estimates ") +
         (h_.ce.paused ? "paused" : "not yet released"));
}

// registers whose value the test knows while traffic runs
void Traffic::start_read() {
  const ilm::Config& cfg = h_.config();
  read_kind_ = h_.uniform(0, 11);
  bool error = false;
  switch (read_kind_) {
    case 0:
      read_address_ = ILM_REG_ID;
      read_expected_ = ILM_ID_VALUE;
      break;
    case 1:
      read_address_ = ILM_REG_CONFIG;
      read_expected_ = ilm_config(uint32_t(cfg.ports), uint32_t(cfg.layers), uint32_t(cfg.prbs), uint32_t(cfg.ues),
                              uint32_t(cfg.qr_lanes));
      break;
    case 2:
      read_address_ = ILM_REG_CTRL;
      read_expected_ = 0;
      break;
    case 3:
      read_address_ = ILM_REG_IRQ_ENABLE;
      read_expected_ = style_.irq_enable;
      break;
    case 4:
      read_address_ = h_.uniform(0, 1) ? ILM_REG_DEADLINE : ILM_REG_IDLE_TIMEOUT;
      read_expected_ = read_address_ == ILM_REG_DEADLINE ? style_.deadline : style_.idle_timeout;
      break;
    case 5: {
      const ilm::Status status = h_.model().status();
      read_address_ = ILM_REG_LAST_TAG;
      read_expected_ = status.last_tag_valid ? uint32_t(status.last_tag) | ILM_LAST_TAG_VALID : 0;
      break;
    }
    case 6: {
      const uint32_t gaps[3][2] = {{0x04C, 0x07C}, {0x09C, 0x0FC}, {0x180, 0xFFC}};
      const auto& gap = gaps[h_.uniform(0, 2)];
      read_address_ = gap[0] + 4 * uint32_t(h_.uniform(0, int(gap[1] - gap[0]) / 4));
      read_expected_ = 0;
      error = true;
      break;
    }
    case 7:
      read_address_ = ILM_REG_IRQ_STATUS;
      break;
    case 8: {
      const uint32_t counters[5] = {ILM_REG_SFA_SAT, ILM_REG_LLR_CLIP, ILM_REG_TX_CLIP, ILM_REG_WEIGHT_SAT,
                                    ILM_REG_DETECT_SAT};
      read_address_ = counters[h_.uniform(0, 4)];
      break;
    }
    case 9:
    case 10:
      if (page_read_allowed_) {
        const uint32_t page_registers[7] = {ILM_REG_SYMBOL_MAP, ILM_REG_GROUP_SIZE, ILM_REG_SIGMA, ILM_REG_ALPHA,
                                            ILM_REG_LLR_SCALE, ILM_REG_DL_SCALE, ILM_REG_POWER_LIMIT};
        const ilm::Page& page = h_.write_page();
        const int choice = h_.uniform(0, 8);
        if (choice < 7) {
          read_address_ = page_registers[choice];
          const ilm::SlotConfig& c = page.cfg;
          const uint32_t values[7] = {c.symbol_map, uint32_t(c.group_code), ilm_sigma(c.sigma_mant, c.sigma_exp),
                                      ilm_sigma(c.alpha_mant, c.alpha_exp), c.llr_scale, c.dl_scale, c.power_limit};
          read_expected_ = values[choice];
        } else {
          const int n = h_.uniform(0, 15);
          const bool high = choice == 8;
          read_address_ = high ? ILM_REG_DESC_HI(n) : ILM_REG_DESC_LO(n);
          read_expected_ = high ? ilm::desc_hi(page.desc[n]) : ilm::desc_lo(page.desc[n]);
        }
        break;
      }
      read_kind_ = 11;
      [[fallthrough]];
    default:
      read_address_ = ILM_REG_STATUS;
      break;
  }
  h_.apb_start(read_address_, 0, false, 0, error);
  reading_ = true;
  ++reads_;
}

void Traffic::finish_read() {
  reading_ = false;
  const uint32_t value = h_.apb_data();
  const std::string what = "read of " + hex(read_address_) + " during traffic";
  switch (read_kind_) {
    case 7:
      return;
    case 8: {
      // the block counts after the model, which counts as each beat is accepted
      const uint64_t model[5] = {h_.model().sfa_sat(), h_.model().llr_clip(), h_.model().tx_clip(),
                                 h_.model().weight_sat(), h_.model().detect_sat()};
      const uint32_t counters[5] = {ILM_REG_SFA_SAT, ILM_REG_LLR_CLIP, ILM_REG_TX_CLIP, ILM_REG_WEIGHT_SAT,
                                    ILM_REG_DETECT_SAT};
      for (int i = 0; i < 5; ++i)
        if (counters[i] == read_address_ && value > model[i] - counter_base_[i])
          h_.fail(what + ": " + std::to_string(value) + ", above the model's " +
                  std::to_string(model[i] - counter_base_[i]));
      return;
    }
    case 11: {
      int states[3];
      int free_pages = 0;
      int active = 0;
      int pending = 0;
      int queued = 0;
      for (int p = 0; p < 3; ++p) {
        states[p] = int(ilm_page_state(value, uint32_t(p)));
        free_pages += states[p] == ILM_PAGE_FREE;
        active += states[p] == ILM_PAGE_ACTIVE;
        pending += states[p] == ILM_PAGE_PENDING;
        queued += states[p] == ILM_PAGE_QUEUED;
      }
      const bool write_valid = value & ILM_STATUS_WRITE_PAGE_VALID;
      const int write_page = int((value & ILM_STATUS_WRITE_PAGE_MASK) >> ILM_STATUS_WRITE_PAGE_SHIFT);
      const ilm::Status model = h_.model().status();
      int model_free = 0;
      for (int p = 0; p < 3; ++p) model_free += model.page_state[p] == ILM_PAGE_FREE;
      std::string fault;
      if (active > 1 || pending > 1 || (queued && !pending)) fault = "page states that cannot occur";
      if (write_valid != (free_pages > 0)) fault = "write page valid bit against the free pages";
      if (write_valid && (write_page > 2 || states[write_page] != ILM_PAGE_FREE)) fault = "write page not FREE";
      if (bool(value & ILM_STATUS_ACTIVE_VALID) != (active == 1)) fault = "ACTIVE bit against the page states";
      if (bool(value & ILM_STATUS_PENDING_VALID) != (pending == 1)) fault = "PENDING bit against the page states";

      // the block swaps no earlier than the model, which swaps as soon as the conditions are known
      if (free_pages > model_free) fault = "more free pages than the model has";
      if (!fault.empty()) h_.fail(what + ": STATUS " + hex(value) + ", " + fault);
      page_read_allowed_ = write_valid;
      return;
    }
    default:
      if (value != read_expected_) h_.fail(what + ": " + hex(value) + ", expected " + hex(read_expected_));
      return;
  }
}

// idle gaps of the data ports, and how long each has offered a start of slot
void Traffic::pause_data() {
  Source* sources[2] = {&h_.rx, &h_.dl};
  const size_t accepted[2] = {h_.rx_accepts().size(), h_.dl_accepts().size()};
  for (int port = 0; port < 2; ++port) {
    Source& source = *sources[port];
    if (gap_at_[port] != SIZE_MAX && accepted[port] >= gap_at_[port]) {
      source.paused = true;
      gap_end_[port] = h_.cycle() + gap_cycles_[port];
      gap_at_[port] = SIZE_MAX;
      h_.log(source.name() + " idle for " + std::to_string(gap_cycles_[port]) + " cycles");
    }
    if (source.paused && h_.cycle() >= gap_end_[port]) source.paused = false;
    const bool sos = source.valid() && (source.beat().user & 0x10);
    if (sos && !offered_[port]) offered_since_[port] = h_.cycle();
    offered_[port] = sos;
  }
}

// reset

// The plain stream resets mid-traffic with the estimate port idle and no start of slot on offer at
// a data port. The faults mode also resets in an estimate block and with a start of slot offered.
bool Traffic::reset_allowed() {
  if (!reset_armed_ || reading_ || h_.apb_busy()) return false;
  switch (reset_kind_) {
    case ResetKind::EstimateMid:
      return h_.ce_accepts().size() == reset_after_ && !h_.ce.idle();
    case ResetKind::RxSos:
    case ResetKind::DlSos: {
      const int port = reset_kind_ == ResetKind::RxSos ? 0 : 1;
      return offered_[port] && h_.cycle() - offered_since_[port] >= sos_hold_;
    }
    default:
      break;
  }
  if (!h_.ce.idle()) return false;
  if (h_.rx_accepts().size() + h_.dl_accepts().size() < reset_after_) return false;
  if (h_.rx.idle() && h_.dl.idle()) return false;
  for (Source* source : {&h_.rx, &h_.dl})
    if (source->valid() && (source->beat().user & 0x10)) return false;
  return true;
}

// the upstream sources are not reset: a source in mid-packet finishes it, and drops what follows
void keep_current_packet(Source& source) {
  if (!source.valid()) {
    source.clear();
    return;
  }
  std::vector<Beat> rest;
  for (const Beat& beat : source.queue()) {
    rest.push_back(beat);
    if (beat.last) break;
  }
  source.clear();
  for (Beat& beat : rest) {
    beat.not_before = 0;
    source.push(beat);
  }
}

void Traffic::reset_now() {
  reset_armed_ = false;
  cut_ = true;
  const char* kinds[4] = {"mid-traffic", "in an estimate block", "with a start of slot at s_axis_rx",
                          "with a start of slot at s_axis_dl"};
  h_.log(std::string("reset ") + kinds[int(reset_kind_)] + ", " + std::to_string(h_.rx.queued()) +
         " s_axis_rx and " + std::to_string(h_.dl.queued()) + " s_axis_dl beats queued");
  follow_estimates();
  h_.assert_reset();
  keep_current_packet(h_.rx);
  keep_current_packet(h_.dl);
  keep_current_packet(h_.ce);
  ce_owner_.assign(h_.ce.queued(), -1);
  timed_.clear();
  foreign_ = false;
  late_hold_ = false;
  if (style_.timed) style_.deadline = deadline_high_;
  h_.ce.paused = false;
  pause_at_ = SIZE_MAX;
  for (int port = 0; port < 2; ++port) gap_at_[port] = SIZE_MAX;
  h_.rx.paused = false;
  h_.dl.paused = false;
  h_.run(uint64_t(h_.uniform(1, 6)));
  h_.release_reset();
  h_.run(2);
  program_globals();
  restart_deadline_log();
  framing_mark_ = 0;
  framing_info_ = 0;
  overflow_ = false;
  late_ = false;
  late_tag_ = 0;
  mal_info_ = 0;
  for (auto& base : counter_base_) base = 0;
  page_read_allowed_ = false;
  if (faults_) lead_tags();
}

// deadline steering

int Traffic::add_timed(size_t beats) {
  Timed slot;
  slot.beats = beats;
  slot.late = style_.timed && deadline_draw(0, 1) == 1;
  timed_.push_back(slot);
  return int(timed_.size()) - 1;
}

// A discarded block taken while a slot is pending may start its count, so the slot's count is also
// taken from the first such beat since the previous slot for the on-time side. The port is held
// from the first beat of a slot meant to be late, in the cycle it is taken.
void Traffic::follow_estimates() {
  const std::vector<uint64_t>& accepts = h_.ce_accepts();
  for (; ce_seen_ < accepts.size(); ++ce_seen_) {
    int owner = -1;
    if (!ce_owner_.empty()) {
      owner = ce_owner_.front();
      ce_owner_.pop_front();
    }
    const uint64_t at = accepts[ce_seen_];
    if (owner < 0) {
      if (!foreign_) foreign_at_ = at;
      foreign_ = true;
      continue;
    }
    Timed& slot = timed_[size_t(owner)];
    if (slot.taken == 0) {
      slot.first = at;
      slot.earliest = foreign_ ? foreign_at_ : at;
      foreign_ = false;
      if (slot.late && slot.beats >= 2) {
        late_hold_ = true;
        h_.ce.paused = true;
      } else {
        slot.late = false;
      }
    }
    slot.last = at;
    ++slot.taken;
  }
}

void Traffic::write_deadline(uint32_t value, bool restore) {
  h_.apb_start(ILM_REG_DEADLINE, value, true, 0xf, false);
  deadline_log_.push_back({h_.cycle(), UINT64_MAX, value});
  style_.deadline = value;
  deadline_busy_ = true;
  restore_busy_ = restore;
}

void Traffic::restart_deadline_log() {
  deadline_log_.clear();
  deadline_base_ = style_.deadline;
  deadline_busy_ = false;
  restore_busy_ = false;
}

// A slot meant to be late gets a DEADLINE a little above its running count, and the estimate port
// stays held until the count has passed it, so that its last estimate beat comes after the deadline.
// Every other slot gets a DEADLINE beyond the model's bound once its last beat is taken. Each value
// is written above the running count.
void Traffic::steer_deadline() {
  follow_estimates();
  if (deadline_busy_ && !h_.apb_busy()) {
    deadline_busy_ = false;
    deadline_log_.back().end = h_.cycle();
    if (restore_busy_) {
      late_hold_ = false;
      if (h_.cycle() >= resume_at_) h_.ce.paused = false;
    }
  }
  if (!style_.timed) return;
  for (Timed& slot : timed_) {
    if (slot.taken == 0 || slot.settled) continue;
    const bool free = !reading_ && !h_.apb_busy();
    const uint64_t count = h_.cycle() - slot.first;
    if (slot.held) {
      if (free && h_.cycle() >= slot.release) {
        write_deadline(deadline_high_, true);
        slot.settled = true;
      }
      return;
    }
    const size_t left = slot.beats - slot.taken;
    if (slot.late && free) {
      const uint32_t value = uint32_t(count) + uint32_t(deadline_draw(20, 3000));
      write_deadline(value, false);
      slot.held = true;
      slot.release = slot.first + value + kLateMargin + uint64_t(deadline_draw(50, 800));
      h_.log("DEADLINE written to " + std::to_string(value) + " at count " + std::to_string(count) +
             " of the slot with tag " + std::to_string(slot.tag) + ", estimates held for it");
      return;
    }
    if (!slot.late && left == 0 && free) {
      const uint64_t value = (slot.last - slot.earliest) + slot.bound + kLateMargin + uint64_t(deadline_draw(0, 3000));
      write_deadline(uint32_t(std::min<uint64_t>(value, deadline_high_)), false);
      slot.settled = true;
    }
    return;
  }
}

bool Traffic::deadline_settled() const {
  if (deadline_busy_ || late_hold_) return false;
  if (!style_.timed) return true;
  for (const Timed& slot : timed_)
    if (!slot.settled) return false;
  return true;
}

// While a write is under way either value may be in force.
void Traffic::deadline_range(uint64_t cycle, uint32_t& low, uint32_t& high) const {
  uint32_t value = deadline_base_;
  low = high = value;
  for (const DeadlineWrite& write : deadline_log_) {
    if (cycle < write.start) break;
    if (cycle <= write.end) {
      low = std::min(value, write.value);
      high = std::max(value, write.value);
      return;
    }
    value = write.value;
    low = high = value;
  }
}

// The last job retires after the last estimate beat, so a count above DEADLINE before that beat
// makes the slot late. Checked at the last cycle of each stretch of one DEADLINE range.
bool Traffic::certainly_late(const Timed& slot) const {
  if (slot.last < slot.first + kLateMargin) return false;
  const uint64_t end = slot.last - kLateMargin;
  std::vector<uint64_t> points = {end};
  for (const DeadlineWrite& write : deadline_log_) {
    if (write.start > slot.first && write.start - 1 <= end) points.push_back(write.start - 1);
    if (write.end >= slot.first && write.end <= end) points.push_back(write.end);
  }
  for (uint64_t cycle : points) {
    uint32_t low = 0;
    uint32_t high = 0;
    deadline_range(cycle, low, high);
    if (cycle - slot.first >= uint64_t(high) + kLateMargin) return true;
  }
  return false;
}

// The next slot takes estimates only once this one's jobs have retired, which ends the window early.
bool Traffic::certainly_on_time(const Timed& slot, uint64_t next) const {
  const uint64_t end = std::min(slot.last + slot.bound, next - 1);
  std::vector<uint64_t> points = {end};
  for (const DeadlineWrite& write : deadline_log_) {
    if (write.start > slot.earliest && write.start - 1 <= end) points.push_back(write.start - 1);
    if (write.end >= slot.earliest && write.end <= end) points.push_back(write.end);
  }
  for (uint64_t cycle : points) {
    uint32_t low = 0;
    uint32_t high = 0;
    deadline_range(cycle, low, high);
    if (cycle - slot.earliest + kLateMargin > uint64_t(low)) return false;
  }
  return true;
}

// Every slot with estimates is either late for certain or on time for certain, and the block must
// agree on each. LATE_TAG then names the last late slot.
void Traffic::expect_late(const std::string& what) {
  wait_for([&] { return deadline_settled() && !reading_ && !h_.apb_busy(); }, 400000, "the DEADLINE writes");
  follow_estimates();
  if (!ce_owner_.empty()) h_.fail("test error: " + what + " with estimate beats still queued");
  for (size_t i = 0; i < timed_.size(); ++i) {
    const Timed& slot = timed_[i];
    if (slot.taken == 0) continue;
    const uint64_t next = i + 1 < timed_.size() && timed_[i + 1].taken > 0 ? timed_[i + 1].earliest : UINT64_MAX;
    if (slot.taken != slot.beats) h_.fail("test error: slot with tag " + std::to_string(slot.tag) + " lost estimate beats");
    const bool late = style_.tight || certainly_late(slot);
    if (late) {
      late_ = true;
      late_tag_ = uint32_t(slot.tag);
    } else if (!certainly_on_time(slot, next)) {
      h_.fail("test error: slot with tag " + std::to_string(slot.tag) +
              " is neither certainly late nor certainly on time (estimates from cycle " + std::to_string(slot.first) +
              " to " + std::to_string(slot.last) + ", bound " + std::to_string(slot.bound) + ")");
    }
    if (style_.timed)
      h_.log("slot with tag " + std::to_string(slot.tag) + (late ? " late" : " on time") + ": estimates over " +
             std::to_string(slot.last - slot.first) + " cycles, retirement bound " + std::to_string(slot.bound));
  }
  timed_.clear();
  restart_deadline_log();
}

// checks

size_t Traffic::drain_batch() {
  size_t framing_end = SIZE_MAX;
  // a start of slot still held at the end of a batch of the faults mode is taken by a recovery slot
  auto rx_held = [&] {
    return faults_ && !h_.rx.idle() && !h_.model().rx_expected() && !h_.model().status().pending;
  };
  for (int round = 0;; ++round) {
    wait_for(
        [&] {
          if (!h_.ce.idle() || !(h_.rx.idle() || rx_held()) || !(h_.dl.idle() || !h_.model().dl_open()) ||
              h_.outstanding_beats() != 0 || h_.apb_busy() || reading_)
            return false;

          // symbols lost to a fault leave a slot open until its idle timeout
          const ilm::Status status = h_.model().status();
          return !faults_ || (!status.pending && !h_.model().rx_expected() && !(status.active && h_.model().dl_open()));
        },
        4000000, "every queued beat taken and every expected output beat");
    if (!faults_ || (h_.rx.idle() && h_.dl.idle())) break;
    if (round == 0) framing_end = h_.model().framing().size();
    if (round == 4) h_.fail("a held start of slot was still queued after four recovery slots");
    recover_held();
  }
  h_.drain(100000);
  return std::min(framing_end, h_.model().framing().size());
}

// every symbol of one direction, so that the held symbol and what follows it find their place
void Traffic::recover_held() {
  const bool uplink = !h_.rx.idle();
  uint8_t kinds[ILM_NUM_SYMBOLS] = {};
  for (uint8_t& kind : kinds) kind = uint8_t(uplink ? ILM_SYM_UL : ILM_SYM_DL);
  h_.log(std::string("recovery slot for the start of slot held at ") + (uplink ? "s_axis_rx" : "s_axis_dl"));
  setup(uplink ? Kind::Uplink : Kind::Downlink, ilm_symbol_map(kinds), !uplink, uplink, -1, true);
}

// Empty commits move the tag on. The first slot has one uplink job and no symbols, so it stays
// PENDING until its estimates arrive behind the rest of a cut block, which is then STALE.
void Traffic::lead_tags() {
  // The rest of a symbol cut by reset is discarded before an empty slot can hold it back. A port
  // may also have taken a start of slot into its hold, so the wait ends when both ports go quiet.
  size_t taken = SIZE_MAX;
  uint64_t quiet_since = h_.cycle();
  wait_for(
      [&] {
        const size_t now = h_.rx_accepts().size() + h_.dl_accepts().size();
        if (now != taken) {
          taken = now;
          quiet_since = h_.cycle();
        }
        return h_.cycle() - quiet_since >= 2000;
      },
      400000, "the rest of the cut symbols");
  SlotSpec spec = spec_with(0, 0);
  add_ue(spec, 0, uplink_ue(0, 1, 1, 1));
  Slot first = plan_slot(h_, spec);
  wait_write_page();
  program_slot(h_, first);
  commit_slot(h_, first);
  const std::vector<std::vector<Beat>> blocks = estimate_blocks(h_, first);
  size_t beats = 0;
  for (const auto& block : blocks) beats += block.size();
  const int owner = add_timed(beats);
  timed_[size_t(owner)].tag = first.tag;
  timed_[size_t(owner)].bound = ilm::retire_bound(*h_.model().slot(first.tag));
  for (const auto& block : blocks)
    for (const Beat& beat : block) {
      h_.ce.push(beat);
      ce_owner_.push_back(owner);
    }
  wait_for([&] { return h_.ce.idle(); }, 200000, "the rest of the cut estimate block");
  for (int n = 1; n < kTagLead; ++n) {
    wait_write_page();
    if (h_.commit().status != ilm::kCommitOk) h_.fail("model: empty commit to move the tag on was not taken");
  }
  page_read_allowed_ = false;
}

uint32_t Traffic::model_status_word(uint32_t& mask) {
  const ilm::Status s = h_.model().status();
  uint32_t word = uint32_t(s.page_state[0]) | uint32_t(s.page_state[1]) << 2 | uint32_t(s.page_state[2]) << 4;
  mask = 0x3f | ILM_STATUS_WRITE_PAGE_VALID | ILM_STATUS_ACTIVE_VALID | ILM_STATUS_PENDING_VALID;
  if (s.write_page_valid) {
    word |= (uint32_t(s.write_page) << ILM_STATUS_WRITE_PAGE_SHIFT) | ILM_STATUS_WRITE_PAGE_VALID;
    mask |= ILM_STATUS_WRITE_PAGE_MASK;
  }
  if (s.active) {
    word |= ILM_STATUS_ACTIVE_VALID | (uint32_t(s.active_tag) << ILM_STATUS_ACTIVE_TAG_SHIFT);
    mask |= ILM_STATUS_ACTIVE_TAG_MASK;
  }
  if (s.pending) {
    word |= ILM_STATUS_PENDING_VALID | (uint32_t(s.pending_tag) << ILM_STATUS_PENDING_TAG_SHIFT);
    mask |= ILM_STATUS_PENDING_TAG_MASK;
  }
  return word;
}

// The order in which the block records events of different ports a few cycles apart is not
// specified, so where the last events since the previous check come from several ports, the last
// cause of any of them is accepted.
void Traffic::check_framing_info(const std::string& what) {
  const auto& framing = h_.model().framing();
  const uint32_t seen = h_.read(ILM_REG_FRAMING_INFO);
  if (framing.size() == framing_mark_) {
    if (seen != framing_info_)
      h_.fail(what + ": FRAMING_INFO " + std::to_string(seen) + " with no framing event since it read " +
              std::to_string(framing_info_));
    return;
  }
  auto port = [](int cause) { return cause <= 4 ? 0 : cause <= 10 ? 1 : 2; };
  std::vector<int> allowed = {framing.back().cause};
  bool seen_port[3] = {};
  seen_port[port(framing.back().cause)] = true;
  for (size_t i = framing.size() - 1; i-- > framing_mark_;) {
    const int cause = framing[i].cause;
    if (!seen_port[port(cause)]) {
      seen_port[port(cause)] = true;
      allowed.push_back(cause);
    }
  }
  if (std::find(allowed.begin(), allowed.end(), int(seen)) == allowed.end()) {
    std::string list;
    for (int cause : allowed) list += " " + std::to_string(cause);
    h_.fail(what + ": FRAMING_INFO " + std::to_string(seen) + ", expected one of" + list);
  }
  framing_info_ = seen;
}

void Traffic::check_registers(const std::string& what) {
  // the swap of a slot without symbols waits only for its jobs, well inside the weight budget
  uint32_t mask = 0;
  uint32_t expected = model_status_word(mask);
  uint32_t seen = 0;
  const uint64_t start = h_.cycle();
  while (((seen = read(ILM_REG_STATUS)) & mask) != expected) {
    if (h_.cycle() - start > 64000)
      h_.fail(what + ": STATUS " + hex(seen) + ", expected " + hex(expected) + " in the fields " + hex(mask));
    expected = model_status_word(mask);
  }

  const ilm::Status s = h_.model().status();
  const uint32_t tags = read(ILM_REG_PAGE_TAGS);
  for (int p = 0; p < 3; ++p)
    if (s.page_state[p] != ILM_PAGE_FREE && int((tags >> (8 * p)) & 0xff) != s.page_tag[p])
      h_.fail(what + ": PAGE_TAGS " + hex(tags) + ", page " + std::to_string(p) + " holds tag " +
              std::to_string(s.page_tag[p]));
  h_.expect_register(ILM_REG_LAST_TAG, s.last_tag_valid ? uint32_t(s.last_tag) | ILM_LAST_TAG_VALID : 0,
                     what + ", LAST_TAG");

  expect_late(what);
  const auto& framing = h_.model().framing();
  uint32_t irq = 0;
  if (late_) irq |= ILM_IRQ_LATE_JOB;
  if (overflow_) irq |= ILM_IRQ_OVERFLOW;
  if (framing.size() > framing_mark_) irq |= ILM_IRQ_FRAMING;
  const uint32_t irq_seen = h_.read(ILM_REG_IRQ_STATUS);
  if (irq_seen != irq) h_.fail(what + ": IRQ_STATUS " + hex(irq_seen) + ", expected " + hex(irq));
  check_framing_info(what);
  h_.expect_register(ILM_REG_LATE_TAG, late_tag_, what + ", LATE_TAG");
  h_.expect_register(ILM_REG_MAL_INFO, mal_info_, what + ", MAL_INFO");
  h_.check_counters();

  h_.clear_irq(ILM_IRQ_ALL);
  h_.expect_irq(0, what + ", after clearing");
  framing_mark_ = framing.size();
  late_ = false;
  overflow_ = false;

  // counters cleared now and then while nothing is in flight
  if (h_.unit() < 0.2) {
    const uint32_t counters[5] = {ILM_REG_SFA_SAT, ILM_REG_LLR_CLIP, ILM_REG_TX_CLIP, ILM_REG_WEIGHT_SAT,
                                  ILM_REG_DETECT_SAT};
    const uint64_t model[5] = {h_.model().sfa_sat(), h_.model().llr_clip(), h_.model().tx_clip(),
                               h_.model().weight_sat(), h_.model().detect_sat()};
    for (int i = 0; i < 5; ++i) {
      h_.write(counters[i], uint32_t(h_.rng()()));
      counter_base_[i] = model[i];
    }
    h_.check_counters();
  }
}

void Traffic::run(int slots) {
  style_.tight = h_.unit() < 0.3;
  style_.deadline = style_.tight ? uint32_t(h_.uniform(1, kTightDeadline)) : ILM_DEADLINE_MASK;
  const int timeout = h_.uniform(0, 2);
  style_.idle_timeout = timeout == 0 ? 0 : timeout == 1 ? ILM_IDLE_TIMEOUT_RESET : uint32_t(h_.uniform(30000, 200000));

  // The idle timeout lies above the longest data delay, so that mainly the injected gaps reach it.
  // It is never off in this mode, because it closes the recovery slots.
  if (!style_.tight && deadline_draw(0, 1) == 1) {
    style_.timed = true;
    deadline_high_ = uint32_t(deadline_draw(400000, int(ILM_DEADLINE_MASK)));
    style_.deadline = deadline_high_;
  }
  if (faults_) {
    style_.idle_timeout = uint32_t(h_.uniform(7000, 20000));
    style_.reset_chance = 0.35;
  }
  style_.irq_enable = uint32_t(h_.uniform(0, 15));
  style_.read_chance = 0.005 + 0.03 * h_.unit();
  h_.log("DEADLINE " + std::to_string(style_.deadline) + ", IDLE_TIMEOUT " + std::to_string(style_.idle_timeout) +
         ", IRQ_ENABLE " + hex(style_.irq_enable) + ", " + std::to_string(slots) + " slots");
  program_globals();
  restart_deadline_log();
  if (faults_) lead_tags();

  int done = 0;
  while (done < slots) done += batch(std::min(h_.uniform(1, 3), slots - done), done);
  h_.finish(400000);
  check_registers("at the end");
  std::ostringstream text;
  text << reads_ << " register reads during traffic; model counts SFA_SAT " << h_.model().sfa_sat() << ", LLR_CLIP "
       << h_.model().llr_clip() << ", TX_CLIP " << h_.model().tx_clip() << ", WEIGHT_SAT " << h_.model().weight_sat()
       << ", DETECT_SAT " << h_.model().detect_sat() << " since the last reset";
  h_.log(text.str());
}

void random_traffic(Harness& h) {
  const std::string name = plusarg("test");
  std::string slots_text = plusarg("slots");
  const size_t prefix = std::string(name.rfind(kFaultsName, 0) == 0 ? kFaultsName : kTestName).size();
  if (slots_text.empty() && name.size() > prefix + 1) slots_text = name.substr(prefix + 1);
  const int slots = slots_text.empty() ? kDefaultSlots : std::atoi(slots_text.c_str());
  if (slots < 1) h.fail("test error: slot count '" + slots_text + "' in the name or in +slots");
  try {
    Traffic(h, name.rfind(kFaultsName, 0) == 0).run(slots);
  } catch (const Failure&) {
    // the model's framing events and the block's registers help sort a failure, though reading the
    // registers runs the clock on and can meet the next mismatch first
    std::string causes = "model framing causes and tags:";
    for (const ilm::FramingEvent& event : h.model().framing())
      causes += " " + std::to_string(event.cause) + "/" + std::to_string(event.tag);
    h.log(causes);
    try {
      while (h.apb_busy()) h.tick();
      h.log("IRQ_STATUS " + hex(h.read(ILM_REG_IRQ_STATUS)) + ", FRAMING_INFO " +
            std::to_string(h.read(ILM_REG_FRAMING_INFO)) + ", STATUS " + hex(h.read(ILM_REG_STATUS)));
    } catch (const Failure&) {
    }
    throw;
  }
}

// The case list gives a name and a seed only, so its random cases carry the slot count in the name
// (random_traffic_N or random_traffic_N_label) and are registered under the name they are run as.
struct RandomRegistration {
  RandomRegistration() {
    test_registry()[kTestName] = random_traffic;
    const std::string name = plusarg("test");
    test_registry()[kFaultsName] = random_traffic;
    for (const char* prefix : {kTestName, kFaultsName})
      if (name.rfind(std::string(prefix) + "_", 0) == 0) test_registry()[name] = random_traffic;
  }
};

const RandomRegistration random_registration;

}  // namespace
