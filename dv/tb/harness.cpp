#include "harness.h"

#include <algorithm>
#include <cinttypes>
#include <climits>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <sstream>
#include <type_traits>

#include "Vilm_top.h"
#include "cover.h"
#include "ilm_regs.h"
#include "verilated.h"
#include "verilated_cov.h"

namespace tb {

namespace {

constexpr uint32_t kCounterBase = ILM_REG_SFA_SAT;
constexpr uint64_t kCounterMax = 0xffffffffull;
constexpr int kApbLongest = 64;

// assertions and reset checks start after two edges, because a reset held low from time zero
// shows the simulator no edge and reaches the flops behind the synchronizer only at the second one
constexpr uint64_t kSettleCycles = 2;

int signed_field(uint32_t value, int width) {
  uint32_t mask = (1u << width) - 1;
  uint32_t field = value & mask;
  return (field & (1u << (width - 1))) ? int(field) - (1 << width) : int(field);
}

std::string hex(uint64_t value) {
  char text[32];
  std::snprintf(text, sizeof text, "0x%" PRIx64, value);
  return text;
}

// splitmix64 of the test seed, folded into Verilator's seed range, where 0 would mean a new seed
int initial_seed(uint64_t seed) {
  uint64_t mixed = seed + 0x9e3779b97f4a7c15ull;
  mixed = (mixed ^ (mixed >> 30)) * 0xbf58476d1ce4e5b9ull;
  mixed = (mixed ^ (mixed >> 27)) * 0x94d049bb133111ebull;
  mixed ^= mixed >> 31;
  return int(mixed % uint64_t(INT_MAX)) + 1;
}

bool is_commit(uint32_t address, uint32_t data, bool write, uint8_t strobe) {
  return write && address == ILM_REG_CTRL && strobe == 0xf && (data & ILM_CTRL_COMMIT);
}

// the model's beat records are fixed arrays or vectors, so a vector is sized and an array checked
template <class T, class = void>
struct Resizable : std::false_type {};
template <class T>
struct Resizable<T, std::void_t<decltype(std::declval<T&>().resize(size_t(0)))>> : std::true_type {};

template <class C>
void size_to(C& items, size_t count) {
  if constexpr (Resizable<C>::value) items.resize(count);
}

template <class P>
constexpr int port_words() {
  return int(std::remove_reference_t<P>::Words);
}

constexpr int kCeWords = port_words<decltype(std::declval<Vilm_top&>().s_axis_ce_tdata)>();
constexpr int kRxWords = port_words<decltype(std::declval<Vilm_top&>().s_axis_rx_tdata)>();
constexpr int kDlWords = port_words<decltype(std::declval<Vilm_top&>().s_axis_dl_tdata)>();
constexpr int kTxWords = port_words<decltype(std::declval<Vilm_top&>().m_axis_tx_tdata)>();
constexpr int kLlrWords = port_words<decltype(std::declval<Vilm_top&>().m_axis_llr_tdata)>();
static_assert(kCeWords <= kBeatWords && kRxWords <= kBeatWords && kDlWords <= kBeatWords && kTxWords <= kBeatWords,
              "a stream port is wider than a harness beat");

}  // namespace

uint32_t pack_sample(ilm::cint value) {
  return (uint32_t(uint16_t(value.real()))) | (uint32_t(uint16_t(value.imag())) << 16);
}

ilm::cint unpack_sample(uint32_t word) {
  return ilm::cint(int16_t(word & 0xffff), int16_t(word >> 16));
}

Harness::Harness(uint64_t seed, std::string target, int argc, char** argv)
    : rng_(seed), seed_(seed), target_(std::move(target)) {
  context_ = std::make_unique<VerilatedContext>();
  context_->fatalOnError(false);

  // Initial flop values are random, from a seed derived from the test seed unless
  // +verilator+seed+N is given. Both seeds are set before the model is constructed, because its
  // constructor draws every initial value.
  context_->randReset(2);
  bool seed_given = false;
  if (argc > 0) {
    context_->commandArgs(argc, argv);
    for (int i = 1; i < argc; ++i)
      if (std::strncmp(argv[i], "+verilator+seed+", 16) == 0) seed_given = true;
  }
  if (!seed_given) context_->randSeed(initial_seed(seed));
  std::printf("initial flop values: +verilator+seed+%d +verilator+rand+reset+%d (%s)\n", context_->randSeed(),
              context_->randReset(), seed_given ? "from the command line" : "from +seed");
  context_->assertOn(false);
  ilm::set_cover_hook(cover_hit);
  top_ = std::make_unique<Vilm_top>(context_.get(), "ilm_top");
#if defined(ILM_TB_WIDE)
  config_ = ilm::cfg_wide();
#elif defined(ILM_TB_REFERENCE)
  config_ = ilm::cfg_ref();
#else
  config_ = ilm::cfg_impl();
#endif
  check_widths();
  model_ = std::make_unique<ilm::Model>(config_, ilm::Arith::BitAccurate);
  tx.random_stalls(0.5, 0, 0, 0);

  // rst_n starts high and falls, so the simulator sees the asynchronous reset edge
  top_->clk = 0;
  top_->rst_n = 1;
  top_->s_axis_ce_tvalid = 0;
  top_->s_axis_rx_tvalid = 0;
  top_->s_axis_dl_tvalid = 0;
  top_->m_axis_llr_tready = 0;
  top_->m_axis_tx_tready = 0;
  top_->psel = 0;
  top_->penable = 0;
  top_->eval();
  top_->rst_n = 0;
  top_->eval();
  reset_asserted_ = true;
  forget_state();
}

// the build's port widths, the model's configuration and the model's records must agree
void Harness::check_widths() {
  std::ostringstream text;
  auto expect = [&](const char* what, int seen, int wanted) {
    if (seen != wanted) text << " " << what << " " << seen << ", expected " << wanted << ";";
  };
  auto room = [&](const char* what, size_t held, int wanted) {
    if (held < size_t(wanted)) text << " " << what << " holds " << held << ", " << wanted << " needed;";
  };
  expect("s_axis_ce_tdata words", kCeWords, ports_per_beat());
  expect("s_axis_rx_tdata words", kRxWords, ports_per_beat());
  expect("m_axis_tx_tdata words", kTxWords, ports_per_beat());
  expect("s_axis_dl_tdata words", kDlWords, dl_layers_per_beat());
  expect("m_axis_llr_tdata words", kLlrWords, llr_per_beat() / 4);

  const int rx_values = std::max(ports_per_beat(), dl_layers_per_beat());
  ilm::RxBeat rx_probe{};
  size_to(rx_probe.data, size_t(rx_values));
  room("model RxBeat", rx_probe.data.size(), rx_values);
  ilm::TxBeat tx_probe{};
  size_to(tx_probe.data, size_t(ports_per_beat()));
  room("model TxBeat", tx_probe.data.size(), ports_per_beat());
  typename decltype(ilm::CeBlock::beats)::value_type ce_probe{};
  size_to(ce_probe, size_t(ports_per_beat()));
  room("model CeBlock beat", ce_probe.size(), ports_per_beat());
  ilm::LlrBeat llr_probe{};
  size_to(llr_probe.llr, size_t(llr_per_beat()));
  room("model LlrBeat", llr_probe.llr.size(), llr_per_beat());
  room("model LlrBeat keep bits", sizeof(llr_probe.keep) * 8, llr_per_beat());
  if (!text.str().empty()) fail("configuration mismatch:" + text.str());
}

Harness::~Harness() {
  top_->final();
#if VM_COVERAGE
  if (const char* file = std::getenv("ILM_COVERAGE_DAT")) context_->coveragep()->write(file);
#endif
}

void Harness::log(const std::string& line) {
  std::printf("[%8" PRIu64 "] %s\n", cycle_, line.c_str());
}

void Harness::fail(const std::string& reason) {
  throw Failure("cycle " + std::to_string(cycle_) + ": " + reason);
}

void Harness::figure(const std::string& name, double value, const std::string& unit,
                     const std::string& limit, bool met) {
  std::printf("figure %s = %.0f %s (%s, %s) [make %s]\n", name.c_str(), value, unit.c_str(),
              limit.c_str(), met ? "met" : "MISSED", target_.c_str());
}

// reset

void Harness::forget_state() {
  page_ = ilm::Page{};
  for (int n = 0; n < 16; ++n) desc_lo_[n] = desc_hi_[n] = 0;
  irq_enable_ = 0;
  idle_timeout_ = ILM_IDLE_TIMEOUT_RESET;
  idle_count_ = 0;
  dl_idle_count_ = 0;
  for (auto& base : counter_base_) base = 0;
  detect_sat_base_ = 0;
  ce_first_ = true;
  block_ends_.clear();
  irq_check_ = false;
  irq_seen_set_ = 0;
  irq_cleared_ = 0;
  llr_check_.reset();
  tx_check_.reset();
  bit_checks_.clear();
  for (auto& queue : seen_) queue.clear();
  tx_seen_.clear();
}

// the state of each input port when a reset lands, past the first reset of the run
void Harness::cover_reset() {
  if (released_at_ == 0) return;
  if (!ce_first_)
    cover_hit("reset_ce_mid_block");
  else if (model_->ce_expected())
    cover_hit("reset_ce_between_blocks");
  else
    cover_hit("reset_ce_idle");
  cover_hit((std::string("reset_rx_") + model_->rx_state()).c_str());
  cover_hit((std::string("reset_dl_") + model_->dl_state()).c_str());
}

void Harness::assert_reset() {
  cover_reset();

  // an access in flight is abandoned, as a bus master would on a reset of the block
  apb_state_ = ApbState::Idle;
  apb_request_ = false;
  reset_asserted_ = true;
  model_->reset();
  forget_state();
  for (int ue = 0; ue < 16; ++ue)
    if (!model_->llr(ue).empty()) fail("model: reset left expected LLR beats for UE " + std::to_string(ue));
}

void Harness::release_reset() {
  reset_asserted_ = false;
  released_at_ = cycle_;
}

void Harness::reset(int cycles) {
  assert_reset();
  run(cycles);
  release_reset();
  run(2);
}

// one clock cycle

void Harness::drive_source(Source& source, int port) {
  const bool valid = source.valid();
  static const Beat idle_beat{};
  const Beat& beat = valid ? source.beat() : idle_beat;
  switch (port) {
    case 0:
      top_->s_axis_ce_tvalid = valid;
      for (int i = 0; i < kCeWords; ++i) top_->s_axis_ce_tdata[i] = beat.data[i];
      top_->s_axis_ce_tuser = beat.user;
      top_->s_axis_ce_tlast = beat.last;
      break;
    case 1:
      top_->s_axis_rx_tvalid = valid;
      for (int i = 0; i < kRxWords; ++i) top_->s_axis_rx_tdata[i] = beat.data[i];
      top_->s_axis_rx_tuser = beat.user;
      top_->s_axis_rx_tlast = beat.last;
      break;
    default:
      top_->s_axis_dl_tvalid = valid;
      for (int i = 0; i < kDlWords; ++i) top_->s_axis_dl_tdata[i] = beat.data[i];
      top_->s_axis_dl_tuser = beat.user;
      top_->s_axis_dl_tlast = beat.last;
      break;
  }
}

static std::vector<uint32_t> payload_of(const Source& source, int words) {
  std::vector<uint32_t> payload;
  if (!source.valid()) return payload;
  const Beat& beat = source.beat();
  payload.assign(beat.data.begin(), beat.data.begin() + words);
  payload.push_back(beat.user);
  payload.push_back(beat.last);
  return payload;
}

void Harness::tick() {
  // drive inputs
  ce.prepare(cycle_);
  rx.prepare(cycle_);
  dl.prepare(cycle_);
  const bool llr_ready = llr.prepare(cycle_, rng_);
  const bool tx_ready = tx.prepare(cycle_, rng_);
  drive_source(ce, 0);
  drive_source(rx, 1);
  drive_source(dl, 2);
  top_->m_axis_llr_tready = llr_ready;
  top_->m_axis_tx_tready = tx_ready;

  if (apb_state_ == ApbState::Idle && apb_request_) {
    apb_state_ = ApbState::Setup;
    apb_request_ = false;
    apb_wait_ = 0;
  }
  top_->psel = apb_state_ != ApbState::Idle;
  top_->penable = apb_state_ == ApbState::Access;
  if (apb_state_ != ApbState::Idle) {
    top_->pwrite = apb_write_;
    top_->paddr = apb_address_;
    top_->pwdata = apb_write_ ? apb_wdata_ : uint32_t(rng_());
    top_->pstrb = apb_write_ ? apb_strobe_ : 0;
    top_->pprot = apb_prot_;
  }
  top_->rst_n = !reset_asserted_;
  top_->clk = 0;
  top_->eval();

  // sample outputs before the edge
  const bool quiet = cycle_ >= kSettleCycles && (reset_asserted_ || cycle_ < released_at_ + 2);
  const bool ce_ready = top_->s_axis_ce_tready;
  const bool rx_ready = top_->s_axis_rx_tready;
  const bool dl_ready = top_->s_axis_dl_tready;
  const bool llr_valid = top_->m_axis_llr_tvalid;
  const bool pready = top_->pready;
  irq_ = top_->irq;
  if (quiet && (ce_ready || rx_ready || dl_ready || pready || llr_valid || top_->m_axis_tx_tvalid || irq_)) {
    std::string names;
    if (ce_ready) names += " s_axis_ce_tready";
    if (rx_ready) names += " s_axis_rx_tready";
    if (dl_ready) names += " s_axis_dl_tready";
    if (pready) names += " pready";
    if (llr_valid) names += " m_axis_llr_tvalid";
    if (top_->m_axis_tx_tvalid) names += " m_axis_tx_tvalid";
    if (irq_) names += " irq";
    fail(std::string(reset_asserted_ ? "in reset:" : "in the two cycles after reset:") + names +
         " high");
  }

  // the stream readies are registered, so none can rise in the cycle where pready first can
  const bool first_served = !reset_asserted_ && cycle_ >= kSettleCycles && cycle_ == released_at_ + 2;
  if (first_served && (ce_ready || rx_ready || dl_ready)) {
    std::string names;
    if (ce_ready) names += " s_axis_ce_tready";
    if (rx_ready) names += " s_axis_rx_tready";
    if (dl_ready) names += " s_axis_dl_tready";
    fail("in the first cycle after the two quiet cycles:" + names + " high");
  }
  if (irq_enable_ == 0 && irq_ && cycle_ > irq_enable_written_ + 2)
    fail("irq high while IRQ_ENABLE is zero");

  std::string fault;
  if (!(fault = ce_check_.sample(ce.valid(), ce_ready, payload_of(ce, kCeWords))).empty()) fail(fault);
  if (!(fault = rx_check_.sample(rx.valid(), rx_ready, payload_of(rx, kRxWords))).empty()) fail(fault);
  if (!(fault = dl_check_.sample(dl.valid(), dl_ready, payload_of(dl, kDlWords))).empty()) fail(fault);

  std::vector<uint32_t> llr_payload;
  ilm::LlrBeat llr_beat{};
  if (llr_valid) {
    size_to(llr_beat.llr, size_t(4 * kLlrWords));
    for (int i = 0; i < kLlrWords; ++i) {
      uint32_t word = top_->m_axis_llr_tdata[i];
      llr_payload.push_back(word);
      for (int b = 0; b < 4; ++b) llr_beat.llr[size_t(4 * i + b)] = int8_t(word >> (8 * b));
    }
    llr_beat.keep = decltype(llr_beat.keep)(top_->m_axis_llr_tkeep);
    llr_beat.dest = top_->m_axis_llr_tdest;
    llr_beat.tag = top_->m_axis_llr_tuser;
    llr_beat.last = top_->m_axis_llr_tlast;
    llr_payload.push_back(llr_beat.keep);
    llr_payload.push_back(llr_beat.dest);
    llr_payload.push_back(llr_beat.tag);
    llr_payload.push_back(llr_beat.last);
  }
  if (cycle_ >= kSettleCycles && !(fault = llr_check_.sample(llr_valid, llr_ready, llr_payload)).empty()) fail(fault);

  const bool tx_valid = top_->m_axis_tx_tvalid;
  std::vector<uint32_t> tx_payload;
  ilm::TxBeat tx_beat{};
  if (tx_valid) {
    size_to(tx_beat.data, size_t(kTxWords));
    for (int i = 0; i < kTxWords; ++i) {
      tx_payload.push_back(top_->m_axis_tx_tdata[i]);
      tx_beat.data[size_t(i)] = unpack_sample(top_->m_axis_tx_tdata[i]);
    }
    tx_beat.tuser = uint8_t(top_->m_axis_tx_tuser);
    tx_beat.tlast = top_->m_axis_tx_tlast;
    tx_payload.push_back(tx_beat.tuser);
    tx_payload.push_back(tx_beat.tlast);
  }
  if (cycle_ >= kSettleCycles && !(fault = tx_check_.sample(tx_valid, tx_ready, tx_payload)).empty()) fail(fault);

  const bool settled = cycle_ >= kSettleCycles;
  const bool rx_valid = rx.valid();
  const bool dl_valid = dl.valid();
  const bool ce_fire = settled && ce.valid() && ce_ready;
  const bool rx_fire = settled && rx.valid() && rx_ready;
  const bool llr_fire = settled && llr_valid && llr_ready;
  const bool dl_fire = settled && dl.valid() && dl_ready;
  const bool tx_fire = settled && tx_valid && tx_ready;
  const Beat dl_beat = dl_fire ? dl.beat() : Beat{};
  const Beat ce_beat = ce_fire ? ce.beat() : Beat{};
  const Beat rx_beat = rx_fire ? rx.beat() : Beat{};
  if (ce_fire && ce_first_) {
    ce_block_beats_.clear();
    for (const Beat& beat : ce.queue()) {
      ce_block_beats_.push_back(beat);
      if (beat.last) break;
    }
    if (!ce_block_beats_.back().last) fail("test error: estimate block queued without its tlast beat");
  }

  bool apb_done = false;
  bool apb_error = false;
  uint32_t apb_rdata = 0;
  if (apb_state_ == ApbState::Access) {
    if (pready) {
      apb_done = true;
      apb_error = top_->pslverr;
      apb_rdata = top_->prdata;
    } else {
      ++apb_wait_;
      const bool commit_access = is_commit(apb_address_, apb_wdata_, apb_write_, apb_strobe_);
      if (!commit_access)
        fail("APB access to " + hex(apb_address_) + " not completed in its first access cycle");
      if (apb_wait_ > kApbLongest) fail("COMMIT held pready low for more than 64 cycles");
    }
  }

  if (irq_check_) {
    if (irq_ != irq_check_expected_ && irq_check_seen_ != irq_check_expected_)
      fail(irq_check_what_ + ": irq " + std::to_string(irq_) + " but IRQ_STATUS & IRQ_ENABLE " +
           (irq_check_expected_ ? "nonzero" : "zero"));
    irq_check_ = false;
  }

  if (settled && rx.valid() && !rx_ready && !reset_asserted_) ++rx_stall_cycles_;

  // clock edge
  top_->clk = 1;
  top_->eval();
  if (context_->gotError()) fail("RTL assertion failed");
  ++cycle_;
  if (cycle_ == kSettleCycles) context_->assertOn(true);

  // bookkeeping in acceptance order
  if (ce_fire) {
    ce_accepted(ce_beat);
    ce.complete(rng_);
    if (ce_monitor) ce_monitor();
  }
  // s_axis_dl ahead of s_axis_rx, so that the model's last framing cause of a cycle in which
  // both ports raise one is the receive port's, as FRAMING_INFO keeps it
  if (dl_fire) {
    dl_accepted(dl_beat);
    dl.complete(rng_);
  }
  if (rx_fire) {
    rx_accepted(rx_beat);
    rx.complete(rng_);
  }
  if (apb_state_ == ApbState::Setup) {
    apb_state_ = ApbState::Access;
  } else if (apb_done) {
    apb_state_ = ApbState::Idle;
    apb_complete(apb_error, apb_rdata);
  }
  if (llr_fire) {
    digest(cycle_);
    for (uint32_t word : llr_payload) digest(word);
    llr_accepted(llr_beat);
  }
  cover_widths(ce_fire, rx_fire, dl_fire, llr_fire, tx_fire);
  if (tx_fire) {
    digest(cycle_);
    for (uint32_t word : tx_payload) digest(word);
    tx_accepted(tx_beat);
  }

  // idle timeout of the data port, as the block counts it
  if (!reset_asserted_ && idle_timeout_ != 0 && rx_ready && !rx_valid) {
    if (++idle_count_ == idle_timeout_) {
      model_->rx_idle_timeout();
      idle_count_ = 0;
    }
  } else {
    idle_count_ = 0;
  }
  if (!reset_asserted_ && idle_timeout_ != 0 && dl_ready && !dl_valid) {
    if (++dl_idle_count_ == idle_timeout_) {
      model_->dl_idle_timeout();
      dl_idle_count_ = 0;
    }
  } else {
    dl_idle_count_ = 0;
  }

  for (int ue = 0; ue < 16; ++ue) match(ue);
  match_tx();

  // watchdog
  const bool waiting = (!ce.idle() && !ce.paused) || (!rx.idle() && !rx.paused) ||
                       (!dl.idle() && !dl.paused && model_->dl_open()) || apb_busy() ||
                       outstanding_beats() > 0;
  if (ce_fire || rx_fire || dl_fire || llr_fire || tx_fire || apb_done || !waiting || reset_asserted_)
    last_progress_ = cycle_;
  if (cycle_ - last_progress_ > watchdog_limit_) {
    std::ostringstream text;
    text << "watchdog: no progress for " << watchdog_limit_ << " cycles (ce queued " << ce.queued()
         << ", rx queued " << rx.queued() << ", dl queued " << dl.queued() << ", output beats outstanding "
         << outstanding_beats() << ")";
    fail(text.str());
  }
}

void Harness::digest(uint64_t value) {
  for (int i = 0; i < 8; ++i) {
    digest_ ^= (value >> (8 * i)) & 0xff;
    digest_ *= 0x100000001b3ull;
  }
  ++digest_items_;
}

void Harness::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles; ++i) tick();
}

void Harness::wait_until(const std::function<bool()>& done, uint64_t limit, const std::string& what) {
  const uint64_t start = cycle_;
  while (!done()) {
    if (cycle_ - start > limit) fail("timed out after " + std::to_string(limit) + " cycles waiting for " + what);
    tick();
  }
}

// apb master

void Harness::apb_start(uint32_t address, uint32_t data, bool write, uint8_t strobe, bool expect_error) {
  if (apb_busy()) fail("test error: APB access started while another is in progress");
  apb_request_ = true;
  apb_address_ = address;
  apb_wdata_ = data;
  apb_write_ = write;
  apb_strobe_ = strobe;
  apb_prot_ = uint8_t(uniform(0, 7));
  apb_expect_error_ = expect_error;
}

uint32_t Harness::read(uint32_t address, bool expect_error) {
  apb_start(address, 0, false, 0, expect_error);
  while (apb_busy()) tick();
  return apb_data_;
}

void Harness::write(uint32_t address, uint32_t data, uint8_t strobe, bool expect_error) {
  apb_start(address, data, true, strobe, expect_error);
  while (apb_busy()) tick();
}

void Harness::expect_register(uint32_t address, uint32_t expected, const std::string& what) {
  const uint32_t value = read(address);
  if (value != expected)
    fail(what + ": read " + hex(value) + " from " + hex(address) + ", expected " + hex(expected));
}

void Harness::apb_complete(bool error, uint32_t data) {
  const uint32_t address = apb_address_;
  if (error != apb_expect_error_)
    fail(std::string(apb_write_ ? "write to " : "read of ") + hex(address) + (error ? " returned" : " did not return") +
         " PSLVERR");
  apb_data_ = data;
  if (!apb_write_) {
    digest(uint64_t(address) << 32 | data);
    if (address == ILM_REG_IRQ_STATUS) {
      cover_irq_read(data);
      irq_check_ = true;
      irq_check_expected_ = (data & irq_enable_) != 0;
      irq_check_seen_ = irq_;
      irq_check_what_ = "IRQ_STATUS read " + hex(data);
    }
    return;
  }
  if (apb_strobe_ != 0xf || apb_expect_error_) return;

  if (is_commit(address, apb_wdata_, true, apb_strobe_)) {
    last_commit_ = model_->commit(page_);
    if (last_commit_.status == ilm::kCommitOk) {
      page_ = ilm::Page{};
      for (int n = 0; n < 16; ++n) desc_lo_[n] = desc_hi_[n] = 0;
    }
    return;
  }
  if (address >= ILM_REG_PAGE_FIRST && address <= ILM_REG_PAGE_LAST) {
    page_write(address, apb_wdata_);
    return;
  }
  switch (address) {
    case ILM_REG_IRQ_STATUS:
      irq_cleared_ |= apb_wdata_ & irq_seen_set_;
      break;
    case ILM_REG_IRQ_ENABLE:
      irq_enable_ = apb_wdata_ & ILM_IRQ_ALL;
      irq_enable_written_ = cycle_;
      break;
    case ILM_REG_NEXT_TAG:
      model_->set_next_tag(int(apb_wdata_ & ILM_NEXT_TAG_MASK));
      break;
    case ILM_REG_IDLE_TIMEOUT:
      idle_timeout_ = apb_wdata_ & ILM_IDLE_TIMEOUT_MASK;
      idle_count_ = 0;
      dl_idle_count_ = 0;
      break;
    case ILM_REG_SFA_SAT:
      counter_base_[0] = model_->sfa_sat();
      break;
    case ILM_REG_LLR_CLIP:
      counter_base_[1] = model_->llr_clip();
      break;
    case ILM_REG_TX_CLIP:
      counter_base_[2] = model_->tx_clip();
      break;
    case ILM_REG_WEIGHT_SAT:
      counter_base_[3] = model_->weight_sat();
      break;
    case ILM_REG_DETECT_SAT:
      detect_sat_base_ = model_->detect_sat();
      break;
    default:
      break;
  }
}

void Harness::page_write(uint32_t address, uint32_t data) {
  ilm::SlotConfig& cfg = page_.cfg;
  switch (address) {
    case ILM_REG_SYMBOL_MAP:
      cfg.symbol_map = data & ILM_SYMBOL_MAP_MASK_ALL;
      return;
    case ILM_REG_GROUP_SIZE:
      cfg.group_code = int(data & ILM_GROUP_SIZE_MASK);
      return;
    case ILM_REG_SIGMA:
      cfg.sigma_mant = uint16_t(data & ILM_SIGMA_MANT_MASK);
      cfg.sigma_exp = signed_field(data >> ILM_SIGMA_EXP_SHIFT, 6);
      return;
    case ILM_REG_ALPHA:
      cfg.alpha_mant = uint16_t(data & ILM_ALPHA_MANT_MASK);
      cfg.alpha_exp = signed_field(data >> ILM_ALPHA_EXP_SHIFT, 6);
      return;
    case ILM_REG_LLR_SCALE:
      cfg.llr_scale = uint16_t(data & ILM_LLR_SCALE_MASK);
      return;
    case ILM_REG_DL_SCALE:
      cfg.dl_scale = uint16_t(data & ILM_DL_SCALE_MASK);
      return;
    case ILM_REG_POWER_LIMIT:
      cfg.power_limit = uint16_t(data & ILM_POWER_LIMIT_MASK);
      return;
    default:
      break;
  }
  if (address >= ILM_REG_DESC_BASE) {
    const int n = int((address - ILM_REG_DESC_BASE) / ILM_REG_DESC_STRIDE);
    if (address & 4)
      desc_hi_[n] = data;
    else
      desc_lo_[n] = data & ILM_DESC_LO_MASK;
    page_.desc[n] = ilm::desc_decode(desc_lo_[n], desc_hi_[n]);
  }
}

ilm::CommitResult Harness::commit() {
  write(ILM_REG_CTRL, ILM_CTRL_COMMIT);
  return last_commit_;
}

// A bit counts as cleared by W1C only when it was read set, a 1 was written to it and the next
// read shows it clear.
void Harness::cover_irq_read(uint32_t status) {
  static const char* const names[4] = {"late_job", "overflow", "malformed", "framing"};
  for (int b = 0; b < 4; ++b) {
    const uint32_t bit = 1u << b;
    const std::string name = names[b];
    if (status & bit) {
      if ((irq_enable_ & bit) && irq_) cover_hit(("irq_" + name + "_raised").c_str());
      if (!(irq_enable_ & bit)) cover_hit(("irq_" + name + "_masked").c_str());
      irq_seen_set_ |= bit;
    } else if (irq_cleared_ & bit) {
      cover_hit(("irq_" + name + "_cleared").c_str());
      irq_seen_set_ &= ~bit;
    }
    irq_cleared_ &= ~bit;
  }
}

void Harness::expect_irq(uint32_t expected, const std::string& what) {
  const uint32_t value = read(ILM_REG_IRQ_STATUS);
  if (value != expected) fail(what + ": IRQ_STATUS " + hex(value) + ", expected " + hex(expected));
}

// stream acceptance

void Harness::cover_widths(bool ce_fire, bool rx_fire, bool dl_fire, bool llr_fire, bool tx_fire) {
  const bool fired[5] = {ce_fire, rx_fire, dl_fire, llr_fire, tx_fire};
  const char* const ports[5] = {"ce", "rx", "dl", "llr", "tx"};
  const int bits[5] = {32 * kCeWords, 32 * kRxWords, 32 * kDlWords, 32 * kLlrWords, 32 * kTxWords};
  for (int p = 0; p < 5; ++p) {
    if (!fired[p] || (widths_seen_ >> p) & 1) continue;
    widths_seen_ |= 1u << p;
    cover_hit(("port_" + std::string(ports[p]) + "_" + std::to_string(bits[p])).c_str());
  }
}

// Four consecutive one-PRB jobs whose blocks end within one lane's job time at 80 x 16 (800 cycles) overlap
// in the QR lanes, which take jobs in turn.
void Harness::cover_lanes(const Beat& beat) {
  if (ce_first_) block_header_ = beat.user;
  if (!beat.last || config_.qr_lanes != 4) return;
  block_ends_.push_back({cycle_, block_header_});
  if (block_ends_.size() > 4) block_ends_.pop_front();
  if (block_ends_.size() < 4 || cycle_ - block_ends_.front().cycle > 800) return;
  const uint32_t header = block_ends_.front().header;
  const ilm::SlotInfo* slot = model_->slot(int((header >> 16) & 0xff));
  if (!slot || slot->group_size != 1) return;
  for (size_t k = 1; k < 4; ++k) {
    const uint32_t next = block_ends_[k].header;
    if ((next & 0xff0200u) != (header & 0xff0200u) || (next & 0x1ff) != (header & 0x1ff) + k) return;
  }
  cover_hit("qr_four_lanes_in_turn");
}

void Harness::ce_accepted(const Beat& beat) {
  ce_accepts_.push_back(cycle_);
  cover_lanes(beat);
  if (ce_first_) {
    ilm::CeBlock block;
    block.prb = int(beat.user & 0x1ff);
    block.dir = int((beat.user >> 9) & 1);
    block.exponent = signed_field(beat.user >> 10, 6);
    block.tag = int((beat.user >> 16) & 0xff);
    for (const Beat& part : ce_block_beats_) {
      typename decltype(block.beats)::value_type values{};
      size_to(values, size_t(ports_per_beat()));
      for (int i = 0; i < ports_per_beat(); ++i) values[size_t(i)] = unpack_sample(part.data[size_t(i)]);
      block.beats.push_back(values);
    }
    model_->ce_block(block);
  }
  ce_first_ = beat.last;
}

void Harness::rx_accepted(const Beat& beat) {
  rx_accepts_.push_back(cycle_);
  ilm::RxBeat item{};
  size_to(item.data, size_t(ports_per_beat()));
  for (int i = 0; i < ports_per_beat(); ++i) item.data[size_t(i)] = unpack_sample(beat.data[size_t(i)]);
  item.tuser = uint8_t(beat.user);
  item.tlast = beat.last;
  model_->rx_beat(item);
}

void Harness::dl_accepted(const Beat& beat) {
  dl_accepts_.push_back(cycle_);
  ilm::RxBeat item{};
  size_to(item.data, size_t(dl_layers_per_beat()));
  for (int i = 0; i < dl_layers_per_beat(); ++i) item.data[size_t(i)] = unpack_sample(beat.data[size_t(i)]);
  item.tuser = uint8_t(beat.user);
  item.tlast = beat.last;
  model_->dl_beat(item);
}

void Harness::tx_accepted(const ilm::TxBeat& beat) {
  ++tx_beats_;
  if (tx_seen_.empty() && model_->tx().empty())
    log("m_axis_tx beat (tuser " + std::to_string(beat.tuser) + ") ahead of the model's expectation");
  tx_seen_.push_back(beat);
  if (tx_seen_.size() > 100000) fail("100000 m_axis_tx beats with no expected beat");
}

// compared in order, like the LLR beats
void Harness::match_tx() {
  auto& queue = model_->tx();
  while (!queue.empty() && !tx_seen_.empty()) {
    const ilm::TxBeat beat = tx_seen_.front();
    tx_seen_.pop_front();
    const ilm::TxBeat expected = queue.front();
    queue.pop_front();
    const uint64_t index = tx_matched_++;
    std::ostringstream text;
    text << "m_axis_tx beat " << index;
    if (beat.tuser != expected.tuser || beat.tlast != expected.tlast) {
      text << ": tuser " << hex(beat.tuser) << " tlast " << beat.tlast << ", expected tuser "
           << hex(expected.tuser) << " tlast " << expected.tlast;
      fail(text.str());
    }
    for (int i = 0; i < ports_per_beat(); ++i)
      if (beat.data[size_t(i)] != expected.data[size_t(i)]) {
        text << " (tuser " << hex(beat.tuser) << "): sample " << i << " is (" << beat.data[i].real() << ", "
             << beat.data[i].imag() << "), expected (" << expected.data[i].real() << ", "
             << expected.data[i].imag() << ")";
        fail(text.str());
      }
  }
}

void Harness::llr_accepted(const ilm::LlrBeat& beat) {
  ++llr_beats_;
  if (llr_monitor) llr_monitor(beat);
  if (seen_[beat.dest].empty() && model_->llr(beat.dest).empty())
    log("m_axis_llr beat for UE " + std::to_string(beat.dest) + " (tuser " + std::to_string(beat.tag) +
        ") ahead of the model's expectation");
  seen_[beat.dest].push_back(beat);
  if (seen_[beat.dest].size() > 100000) fail("UE " + std::to_string(beat.dest) + ": 100000 LLR beats with no expected beat");
}

// beats are compared per UE in order once both sides have one, because the block may act on a
// beat before accepting it (a held start of slot, a block with a newer tag)
void Harness::match(int ue) {
  auto& queue = model_->llr(ue);
  while (!queue.empty() && !seen_[ue].empty()) {
    const ilm::LlrBeat beat = seen_[ue].front();
    seen_[ue].pop_front();
    const ilm::LlrBeat expected = queue.front();
    queue.pop_front();
    const uint64_t index = llr_count_[ue]++;
    std::ostringstream text;
    text << "m_axis_llr beat " << index << " of UE " << ue << " (tuser " << beat.tag << ")";
    if (beat.keep != expected.keep || beat.tag != expected.tag || beat.last != expected.last) {
      text << ": tkeep " << hex(beat.keep) << " tuser " << beat.tag << " tlast " << beat.last
           << ", expected tkeep " << hex(expected.keep) << " tuser " << expected.tag << " tlast "
           << expected.last;
      fail(text.str());
    }
    for (int j = 0; j < llr_per_beat(); ++j) {
      if (!((uint64_t(beat.keep) >> j) & 1)) continue;
      if (beat.llr[size_t(j)] != expected.llr[size_t(j)]) {
        text << ": LLR " << j << " is " << int(beat.llr[j]) << ", expected " << int(expected.llr[j]);
        fail(text.str());
      }
    }

    auto found = bit_checks_.find({beat.tag, ue});
    if (found == bit_checks_.end()) continue;
    BitCheck& check = found->second;
    for (int j = 0; j < llr_per_beat(); ++j) {
      if (!((uint64_t(beat.keep) >> j) & 1)) continue;
      if (check.position >= check.bits.size()) fail(text.str() + ": more LLRs than the UE was sent bits");
      const uint8_t decided = beat.llr[size_t(j)] < 0 ? 1 : 0;
      if (beat.llr[size_t(j)] == 0)
        ++check.zeros;
      else if (decided != check.bits[check.position])
        ++check.errors;
      ++check.position;
    }
    if (beat.last) {
      if (check.position != check.bits.size())
        fail(text.str() + ": tlast after " + std::to_string(check.position) + " LLRs, the UE was sent " +
             std::to_string(check.bits.size()) + " bits");
      bit_done_.push_back(check);
      bit_checks_.erase(found);
    }
  }
}

// scoreboard

void Harness::expect_bits(int tag, int ue, std::vector<uint8_t> bits, double max_ber) {
  BitCheck check;
  check.bits = std::move(bits);
  check.max_ber = max_ber;
  bit_checks_[{tag, ue}] = std::move(check);
}

size_t Harness::outstanding_beats() {
  size_t total = 0;
  for (int ue = 0; ue < 16; ++ue) total += model_->llr(ue).size();
  return total + model_->tx().size();
}

void Harness::drain(uint64_t limit) {
  wait_until([&] { return ce.idle() && rx.idle() && (dl.idle() || !model_->dl_open()) && outstanding_beats() == 0 &&
                          !apb_busy(); },
             limit, "every queued beat accepted and every expected output beat");
  run(256);
}

void Harness::check_counters() {
  const uint64_t model_value[4] = {model_->sfa_sat(), model_->llr_clip(), model_->tx_clip(), model_->weight_sat()};
  const char* names[4] = {"SFA_SAT", "LLR_CLIP", "TX_CLIP", "WEIGHT_SAT"};
  const char* points[4] = {"counter_sfa_sat", "counter_llr_clip", "counter_tx_clip", "counter_weight_sat"};
  for (int i = 0; i < 4; ++i) {
    uint64_t expected = model_value[i] - counter_base_[i];
    if (expected > kCounterMax) expected = kCounterMax;
    expect_register(kCounterBase + 4 * i, uint32_t(expected), names[i]);
    if (expected > 0) cover_hit(points[i]);
  }
  const uint64_t detect = std::min<uint64_t>(model_->detect_sat() - detect_sat_base_, kCounterMax);
  expect_register(ILM_REG_DETECT_SAT, uint32_t(detect), "DETECT_SAT");
  if (detect > 0) cover_hit("counter_detect_sat");
}

void Harness::finish(uint64_t limit) {
  drain(limit);
  if (!model_->errors().empty()) fail("model reported: " + model_->errors().front());
  for (int ue = 0; ue < 16; ++ue)
    if (!seen_[ue].empty())
      fail("UE " + std::to_string(ue) + ": " + std::to_string(seen_[ue].size()) +
           " m_axis_llr beats arrived that the model does not expect (first tuser " +
           std::to_string(seen_[ue].front().tag) + ")");
  if (!tx_seen_.empty())
    fail(std::to_string(tx_seen_.size()) + " m_axis_tx beats arrived that the model does not expect (first tuser " +
         std::to_string(tx_seen_.front().tuser) + ")");
  if (!bit_checks_.empty()) {
    auto& item = *bit_checks_.begin();
    fail("UE " + std::to_string(item.first.second) + " of slot " + std::to_string(item.first.first) +
         " got " + std::to_string(item.second.position) + " of " + std::to_string(item.second.bits.size()) +
         " LLRs");
  }
  // a sanity bound on the stimulus and the model, far looser than any accuracy target
  for (const BitCheck& check : bit_done_) {
    const size_t decided = check.bits.size() - check.zeros;
    const double ber = decided == 0 ? 1.0 : double(check.errors) / double(decided);
    std::ostringstream text;
    text << check.bits.size() << " LLRs: " << check.zeros << " zero, bit error ratio " << ber
         << " of the others against the bits sent";
    log(text.str());
    if (ber > check.max_ber || check.zeros * 2 > check.bits.size())
      fail(text.str() + ", above " + std::to_string(check.max_ber) + " or more than half zero");
  }
  bit_done_.clear();
  check_counters();
  log(std::to_string(llr_beats_) + " m_axis_llr beats compared with the model");
  if (tx_beats_) log(std::to_string(tx_beats_) + " m_axis_tx beats compared with the model");
  std::printf("output digest %s over %" PRIu64 " transfers and reads, cycle %" PRIu64 "\n", hex(digest_).c_str(),
              digest_items_, cycle_);
}

}  // namespace tb
