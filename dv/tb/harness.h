#pragma once

#include <algorithm>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <utility>
#include <vector>

#include "axis.h"
#include "ilm_model.h"

class Vilm_top;
class VerilatedContext;

namespace tb {

struct Failure : std::runtime_error {
  using std::runtime_error::runtime_error;
};

class Harness {
 public:
  // argv may carry +verilator+seed+N and +verilator+rand+reset+N for the initial flop values
  Harness(uint64_t seed, std::string target, int argc = 0, char** argv = nullptr);
  ~Harness();

  const ilm::Config& config() const { return config_; }
  bool reference() const { return config_.ports == 32; }
  bool wide() const { return config_.ports == 64; }
  ilm::Model& model() { return *model_; }
  std::mt19937_64& rng() { return rng_; }
  int uniform(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }
  double unit() { return std::uniform_real_distribution<double>(0, 1)(rng_); }
  uint64_t seed() const { return seed_; }
  const std::string& target() const { return target_; }
  int ports_per_beat() const { return std::max(8, config_.ports / 4); }
  int beats_per_vector() const { return config_.ports / ports_per_beat(); }
  int dl_layers_per_beat() const { return std::max(8, config_.layers); }
  int llr_per_beat() const { return std::max(16, 2 * config_.layers); }

  // clock and reset
  void tick();
  void run(uint64_t cycles);
  void wait_until(const std::function<bool()>& done, uint64_t limit, const std::string& what);
  uint64_t cycle() const { return cycle_; }
  void assert_reset();
  void release_reset();
  void reset(int cycles);
  void set_watchdog(uint64_t cycles) { watchdog_limit_ = cycles; }

  // apb
  void apb_start(uint32_t address, uint32_t data, bool write, uint8_t strobe, bool expect_error);
  bool apb_busy() const { return apb_state_ != ApbState::Idle || apb_request_; }
  uint32_t apb_data() const { return apb_data_; }
  uint32_t read(uint32_t address, bool expect_error = false);
  void write(uint32_t address, uint32_t data, uint8_t strobe = 0xf, bool expect_error = false);
  void expect_register(uint32_t address, uint32_t expected, const std::string& what);
  ilm::CommitResult commit();
  const ilm::Page& write_page() const { return page_; }

  // interrupts
  void expect_irq(uint32_t expected, const std::string& what);
  void clear_irq(uint32_t bits) { write(0x010, bits); }

  // streams
  Source ce{"s_axis_ce"};
  Source rx{"s_axis_rx"};
  Source dl{"s_axis_dl"};
  Sink llr;
  Sink tx;
  const std::vector<uint64_t>& ce_accepts() const { return ce_accepts_; }
  const std::vector<uint64_t>& dl_accepts() const { return dl_accepts_; }
  const std::vector<uint64_t>& rx_accepts() const { return rx_accepts_; }
  uint64_t rx_stall_cycles() const { return rx_stall_cycles_; }
  void clear_accepts() {
    ce_accepts_.clear();
    rx_accepts_.clear();
    dl_accepts_.clear();
    rx_stall_cycles_ = 0;
  }

  // scoreboard
  void expect_bits(int tag, int ue, std::vector<uint8_t> bits, double max_ber);
  size_t outstanding_beats();
  std::function<void(const ilm::LlrBeat&)> llr_monitor;
  std::function<void()> ce_monitor;  // after each accepted estimate beat, within the cycle
  uint64_t llr_beats() const { return llr_beats_; }
  uint64_t tx_beats() const { return tx_beats_; }
  void drain(uint64_t limit);
  void check_counters();
  void finish(uint64_t limit = 400000);

  void figure(const std::string& name, double value, const std::string& unit,
              const std::string& limit, bool met);
  [[noreturn]] void fail(const std::string& reason);
  void log(const std::string& line);

 private:
  enum class ApbState { Idle, Setup, Access };

  struct BitCheck {
    std::vector<uint8_t> bits;
    size_t position = 0;
    size_t errors = 0;
    size_t zeros = 0;
    double max_ber = 0;
  };

  void check_widths();
  void drive_source(Source& source, int port);
  void apb_complete(bool error, uint32_t data);
  void ce_accepted(const Beat& beat);
  void rx_accepted(const Beat& beat);
  void llr_accepted(const ilm::LlrBeat& beat);
  void dl_accepted(const Beat& beat);
  void tx_accepted(const ilm::TxBeat& beat);
  void match(int ue);
  void match_tx();
  void digest(uint64_t value);
  void cover_irq_read(uint32_t status);
  void cover_reset();
  void cover_widths(bool ce_fire, bool rx_fire, bool dl_fire, bool llr_fire, bool tx_fire);
  void cover_lanes(const Beat& beat);
  void page_write(uint32_t address, uint32_t data);
  void forget_state();

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vilm_top> top_;
  std::unique_ptr<ilm::Model> model_;
  ilm::Config config_;
  std::mt19937_64 rng_;
  uint64_t seed_;
  std::string target_;
  uint64_t cycle_ = 0;

  bool reset_asserted_ = false;
  uint64_t released_at_ = 0;

  // apb master
  ApbState apb_state_ = ApbState::Idle;
  bool apb_request_ = false;
  uint32_t apb_address_ = 0;
  uint32_t apb_wdata_ = 0;
  bool apb_write_ = false;
  uint8_t apb_strobe_ = 0;
  uint8_t apb_prot_ = 0;
  bool apb_expect_error_ = false;
  uint32_t apb_data_ = 0;
  int apb_wait_ = 0;

  // shadows of what software wrote
  ilm::Page page_;
  uint32_t desc_lo_[16] = {};
  uint32_t desc_hi_[16] = {};
  uint32_t irq_enable_ = 0;
  uint64_t irq_enable_written_ = 0;
  uint32_t idle_timeout_ = 368640;
  uint64_t idle_count_ = 0;
  uint64_t dl_idle_count_ = 0;
  ilm::CommitResult last_commit_{};
  uint64_t counter_base_[4] = {};
  uint64_t detect_sat_base_ = 0;

  // irq monitor
  bool irq_ = false;
  bool irq_check_ = false;
  bool irq_check_expected_ = false;
  bool irq_check_seen_ = false;
  std::string irq_check_what_;

  // estimate blocks as the block frames them
  bool ce_first_ = true;
  std::vector<Beat> ce_block_beats_;

  // port widths seen in a transfer, and the ends of the last four estimate blocks
  unsigned widths_seen_ = 0;
  struct BlockEnd {
    uint64_t cycle;
    uint32_t header;
  };
  std::deque<BlockEnd> block_ends_;
  uint32_t block_header_ = 0;

  std::vector<uint64_t> ce_accepts_;
  std::vector<uint64_t> rx_accepts_;
  std::vector<uint64_t> dl_accepts_;
  uint64_t rx_stall_cycles_ = 0;

  StreamCheck ce_check_{"s_axis_ce"};
  StreamCheck rx_check_{"s_axis_rx"};
  StreamCheck dl_check_{"s_axis_dl"};
  StreamCheck llr_check_{"m_axis_llr"};
  StreamCheck tx_check_{"m_axis_tx"};

  std::map<std::pair<int, int>, BitCheck> bit_checks_;
  std::vector<BitCheck> bit_done_;
  std::map<int, uint64_t> llr_count_;
  std::deque<ilm::LlrBeat> seen_[16];
  uint64_t llr_beats_ = 0;
  std::deque<ilm::TxBeat> tx_seen_;
  uint64_t tx_beats_ = 0;
  uint64_t tx_matched_ = 0;

  uint64_t watchdog_limit_ = 100000;
  uint64_t last_progress_ = 0;

  // IRQ_STATUS bits seen set, and those a W1C was written to since
  uint32_t irq_seen_set_ = 0;
  uint32_t irq_cleared_ = 0;

  // every output transfer and APB read, to compare runs from different initial flop values
  uint64_t digest_ = 0xcbf29ce484222325ull;
  uint64_t digest_items_ = 0;
};

// helpers shared by the tests

uint32_t pack_sample(ilm::cint value);
ilm::cint unpack_sample(uint32_t word);

}  // namespace tb
