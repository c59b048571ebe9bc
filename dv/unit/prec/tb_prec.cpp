#include <verilated.h>
#include <verilated_cov.h>

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <type_traits>
#include <vector>

#include "Vilm_prec_tb.h"
#include "ilm_chan.h"
#include "ilm_downlink.h"
#include "ilm_model.h"

using ilm::cdouble;
using ilm::cint;

namespace {

#if defined(ILM_CFG_IMPL)
constexpr int kPorts = 8;
constexpr int kLayers = 4;
const char* const kConfigName = "impl";
#elif defined(ILM_CFG_WIDE)
constexpr int kPorts = 64;
constexpr int kLayers = 16;
const char* const kConfigName = "wide";
#else
constexpr int kPorts = 32;
constexpr int kLayers = 8;
const char* const kConfigName = "ref";
#endif
constexpr bool kWide = kLayers > 8;
// per-layer fields drawn for every job, which keeps the random draws of the smaller
// configurations what they were when their headers carried eight layers
constexpr int kFieldSlots = std::max(8, kLayers);

// field widths of the QR header and the downlink record
constexpr int kLayerW = kWide ? 4 : 3;
constexpr int kLayerCntW = kWide ? 5 : 4;

// weight store layout of one group, as ilm_pkg defines it
constexpr int kEntries = std::max(8, kPorts * kLayers / 32);
constexpr int kBeats = kPorts / kEntries;
constexpr int kCoefWords = kLayers * kBeats;
constexpr int kRowWords = (kLayers + 7) / 8;
constexpr int kPrecBase = kCoefWords + kLayers * kRowWords + kRowWords + 1;
constexpr int kJobWords = kCoefWords + 1;
constexpr int kDataWords = kEntries * 36 / 32;

constexpr int kJobCycleLimit = 200;
constexpr int kThroughputJobs = 32;
constexpr int kThroughputSkip = 4;
constexpr int kRandomJobs = 120;
constexpr int kDrainCycles = 300;
constexpr int kMessagesPerCase = 12;

using WordData = std::array<uint32_t, kDataWords>;

void put_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    int position = lsb + bit;
    uint32_t mask = 1u << (position % 32);
    if ((value >> bit) & 1u)
      words[position / 32] |= mask;
    else
      words[position / 32] &= ~mask;
  }
}

uint64_t get_bits(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    int position = lsb + bit;
    if ((words[position / 32] >> (position % 32)) & 1u) value |= uint64_t(1) << bit;
  }
  return value;
}

bool any_bits(const uint32_t* words, int lsb, int end) {
  for (int position = lsb; position < end; ++position)
    if ((words[position / 32] >> (position % 32)) & 1u) return true;
  return false;
}

int64_t sign_extend(uint64_t value, int width) {
  if (value & (uint64_t(1) << (width - 1))) return int64_t(value) - (int64_t(1) << width);
  return int64_t(value);
}

// a Verilator port of any width
template <typename T>
void put_port(T& port, int lsb, int width, uint64_t value) {
  if constexpr (std::is_integral_v<T>) {
    uint64_t bits = uint64_t(port);
    uint64_t mask = (width >= 64 ? ~uint64_t(0) : (uint64_t(1) << width) - 1) << lsb;
    port = T((bits & ~mask) | ((value << lsb) & mask));
  } else {
    put_bits(&port[0], lsb, width, value);
  }
}

template <typename T>
void zero_port(T& port) {
  if constexpr (std::is_integral_v<T>) {
    port = 0;
  } else {
    for (size_t n = 0; n < sizeof(T) / sizeof(uint32_t); ++n) port[n] = 0;
  }
}

std::string hex(const WordData& word) {
  std::string text;
  char part[12];
  for (int n = kDataWords - 1; n >= 0; --n) {
    std::snprintf(part, sizeof part, "%08x", word[size_t(n)]);
    text += part;
  }
  return text;
}

// jobs

struct QrWord {
  int kind = 0;
  int row = 0;
  cint data[kFieldSlots];
  bool last = false;
};

struct Job {
  ilm::QrJobIn in;
  ilm::QrResult qr{};
  int seq = 0;
  int group = 0;
  int tag = 0;
  int layer_ue[kFieldSlots] = {};
  int amp[kFieldSlots] = {};
  int perm_sent[kFieldSlots] = {};
  uint32_t inv_mant_sent[kFieldSlots] = {};
  int inv_exp_sent[kFieldSlots] = {};
  bool saturated_sent = false;
  std::vector<QrWord> words;
};

struct Expected {
  int seq = 0;
  int group = 0;
  int layers = 0;
  std::vector<WordData> data;  // precoder words, then the downlink record
  int saturations = 0;
  int precoder_shift = 0;
};

ilm::Config config() {
#if defined(ILM_CFG_IMPL)
  return ilm::cfg_impl();
#elif defined(ILM_CFG_WIDE)
  return ilm::cfg_wide();
#else
  return ilm::cfg_ref();
#endif
}

// words as the QR route delivers them, from the job's QR result
void build_words(Job& job, bool fill_unused, ilm::Rng& rng) {
  const int layers = job.in.layers;
  auto noise = [&]() {
    return cint(int32_t(sign_extend(rng.bits(24), 24)), int32_t(sign_extend(rng.bits(24), 24)));
  };
  for (int m = 0; m < kFieldSlots; ++m) {
    bool used = m < layers;
    job.perm_sent[m] = used ? job.qr.perm[m] : (fill_unused ? int(rng.bits(kLayerW)) : 0);
    job.inv_mant_sent[m] = used ? job.qr.inv_r_mant[m] : (fill_unused ? rng.bits(24) : 0);
    job.inv_exp_sent[m] = used ? job.qr.inv_r_exp[m] : (fill_unused ? 127 : 0);
  }
  job.saturated_sent = fill_unused ? !job.qr.saturated : job.qr.saturated;

  job.words.clear();
  QrWord header;
  header.kind = 0;
  job.words.push_back(header);
  for (int k = 0; k < layers; ++k) {
    QrWord word;
    word.kind = 1;
    word.row = k;
    for (int m = 0; m < kFieldSlots; ++m) {
      if (m < layers && m >= k)
        word.data[m] = job.qr.r[k][m];
      else if (fill_unused)
        word.data[m] = noise();
      if (m == k && fill_unused) word.data[m] = noise();
    }
    job.words.push_back(word);
  }
  for (int p = 0; p < kPorts; ++p) {
    QrWord word;
    word.kind = 2;
    word.row = p;
    for (int m = 0; m < kFieldSlots; ++m) {
      if (m < layers)
        word.data[m] = job.qr.q1[size_t(p)][size_t(m)];
      else if (fill_unused)
        word.data[m] = noise();
    }
    job.words.push_back(word);
  }
  job.words.back().last = true;
}

ilm::QrResult sent_result(const Job& job) {
  ilm::QrResult qr = job.qr;
  for (int m = 0; m < kFieldSlots; ++m) {
    qr.perm[m] = job.perm_sent[m];
    qr.inv_r_mant[m] = job.inv_mant_sent[m];
    qr.inv_r_exp[m] = job.inv_exp_sent[m];
  }
  return qr;
}

// every word of the group's precoder region, from the model's precoder kernel
Expected expected_of(const Job& job, uint16_t power_limit) {
  const int layers = job.in.layers;
  ilm::PrecResult prec = ilm::prec_job(sent_result(job), kPorts, layers, job.amp, power_limit);

  Expected out;
  out.seq = job.seq & 0x1ff;
  out.group = job.group & 0x1ff;
  out.layers = layers;
  out.saturations = prec.saturations;
  out.precoder_shift = prec.precoder_shift;

  for (int n = 0; n < kLayers; ++n)
    for (int b = 0; b < kBeats; ++b) {
      WordData word{};
      for (int i = 0; i < kEntries; ++i) {
        cint w(0, 0);
        if (n < layers) w = prec.w[size_t(n) * kPorts + size_t(kEntries * b + i)];
        put_bits(word.data(), 36 * i, 18, uint64_t(w.real()) & 0x3ffff);
        put_bits(word.data(), 36 * i + 18, 18, uint64_t(w.imag()) & 0x3ffff);
      }
      out.data.push_back(word);
    }

  // ilm_dl_rec_t: valid, precoder_shift, layers from bit 0
  WordData record{};
  put_bits(record.data(), 0, 1, 1);
  put_bits(record.data(), 1, 8, uint64_t(prec.precoder_shift) & 0xff);
  put_bits(record.data(), 9, kLayerCntW, uint64_t(layers));
  out.data.push_back(record);
  return out;
}

double max_port_power(const Job& job) {
  ilm::PrecFloat f = ilm::prec_job_float(job.in, job.amp, 65535);
  double best = 0;
  for (double value : f.port_power) best = std::max(best, value);
  return best;
}

// stimulus

double uniform(ilm::Rng& rng) { return rng.bits(24) / double(1 << 24); }

double group_hmax(const ilm::QrJobIn& in) {
  double best = 0;
  for (const cdouble& value : ilm::group_average(in))
    best = std::max({best, std::abs(value.real()), std::abs(value.imag())});
  return best;
}

// ALPHA as sqrt(alpha) / h_max = ratio, 16-bit mantissa and 6-bit signed exponent
void set_alpha(ilm::QrJobIn& in, double ratio) {
  double hmax = group_hmax(in);
  if (hmax == 0) hmax = 1.0;
  double level = ratio * hmax;
  int exponent = std::clamp(int(std::floor(std::log2(level))) - 15, -32, 31);
  long mant = std::clamp(std::lround(level / std::ldexp(1.0, exponent)), 1L, 65535L);
  in.sigma_mant = uint16_t(mant);
  in.sigma_exp = exponent;
}

std::vector<cdouble> uncorrelated(int layers, ilm::Rng& rng) {
  return ilm::uncorrelated_channel(kPorts, layers, rng);
}

std::vector<cdouble> kronecker(int layers, double spread, ilm::Rng& rng) {
  ilm::Correlation corr;
  corr.sigma_phi_deg = spread;
  corr.mean_angle_deg = rng.uniform(-60, 60);
  return ilm::uplink_channel(kPorts, layers, corr, rng);
}

// PRBs of a group: the channel times 2^scale with small per-PRB changes and its own block exponent
void load_prbs(Job& job, const std::vector<cdouble>& h, int group_size, double scale,
               ilm::Rng& rng) {
  job.in.prbs.clear();
  for (int n = 0; n < group_size; ++n) {
    std::vector<cdouble> hp = h;
    for (cdouble& value : hp) value += 0.03 * std::abs(value) * rng.complex_normal(1.0);
    for (cdouble& value : hp) value *= std::ldexp(1.0, rng.uniform(-1, 1)) * std::exp2(scale);
    ilm::QuantizedPrb quantized = ilm::quantize_channel(hp, rng.uniform(0, 2));
    job.in.prbs.push_back({false, quantized.exponent, quantized.h});
  }
}

Job new_job(int layers, ilm::Rng& rng) {
  Job job;
  job.in.cfg = config();
  job.in.layers = layers;
  job.in.dir = ilm::kDirDl;
  for (int n = 0; n < kFieldSlots; ++n) {
    job.layer_ue[n] = int(rng.bits(4));
    job.amp[n] = int(rng.bits(4));
  }
  return job;
}

double in_range_ratio(ilm::Rng& rng) { return std::ldexp(1.0, -8) * std::pow(2.0, 12.0 * uniform(rng)); }

Job channel_job(int layers, const std::vector<cdouble>& h, double ratio, double scale,
                ilm::Rng& rng) {
  Job job = new_job(layers, rng);
  load_prbs(job, h, 1 << rng.uniform(0, 2), scale, rng);
  set_alpha(job.in, ratio);
  return job;
}

// channel gains from about 1/4 to 4 in units of y, so port powers straddle the limits below
double random_scale(ilm::Rng& rng) { return -2.0 + 4.0 * uniform(rng); }

void finish(Job& job, ilm::Rng& rng, bool fill_unused = false) {
  job.qr = ilm::qr_job(job.in);
  build_words(job, fill_unused, rng);
}

// bench

struct CaseResult {
  int errors = 0;
  std::string first;
  std::vector<long> last_cycles;
  long jobs_checked = 0;
  long saturations = 0;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed * 6364136223846793005ull + 1442695040888963407ull) {
    context_ = std::make_unique<VerilatedContext>();
    context_->randReset(2);
    context_->randSeed(int(seed & 0x7fffffff));
    top_ = std::make_unique<Vilm_prec_tb>(context_.get());
  }

  ~Bench() {
    top_->final();
#if VM_COVERAGE
    if (const char* file = std::getenv("ILM_COVERAGE_DAT")) context_->coveragep()->write(file);
#endif
  }

  void reset(int cycles) {
    idle_inputs();
    top_->clk = 0;
    top_->rst_n = 1;
    top_->eval();
    top_->rst_n = 0;
    top_->eval();
    for (int n = 0; n < cycles; ++n) {
      idle_inputs();
      top_->clk = 0;
      top_->eval();
      if (top_->ws_valid) error("ws_write_valid high during reset");
      if (top_->qr_ready) error("qr_ready high during reset");
      top_->clk = 1;
      top_->eval();
      ++cycle_;
    }
    top_->clk = 0;
    top_->rst_n = 1;
    top_->eval();
    stream_.clear();
    stream_pos_ = 0;
    holding_ = false;
    expected_.clear();
    received_ = 0;
    held_valid_ = false;
  }

  void start_case() { result_ = CaseResult{}; }
  const CaseResult& result() const { return result_; }

  // runs one case's jobs under one power limit, checks every write and the saturation total
  void run(std::vector<Job>& jobs, uint16_t power_limit, double gap, double stall,
           long abort_after = -1) {
    sat_seen_ = 0;
    long sat_expected = 0;
    top_->power_limit = power_limit;
    for (Job& job : jobs) {
      for (const QrWord& word : job.words) stream_.push_back({&job, &word});
      expected_.push_back(expected_of(job, power_limit));
      sat_expected += expected_.back().saturations;
    }

    long watchdog = long(jobs.size()) * 2500 + 2000;
    long start = cycle_;
    while (!expected_.empty() || stream_pos_ < stream_.size()) {
      if (abort_after >= 0 && cycle_ - start >= abort_after) return;
      if (cycle_ - start > watchdog) {
        error("watchdog: " + std::to_string(expected_.size()) + " of " +
              std::to_string(jobs.size()) + " jobs not written after " +
              std::to_string(cycle_ - start) + " cycles, " + std::to_string(stream_pos_) + " of " +
              std::to_string(stream_.size()) + " words taken");
        return;
      }
      step(gap, stall);
    }

    // stray writes and late increments
    for (int n = 0; n < kDrainCycles; ++n) step(0.0, stall);
    if (sat_seen_ != sat_expected)
      error("sat_inc total " + std::to_string(sat_seen_) + ", model " + std::to_string(sat_expected));
    result_.saturations += sat_seen_;
    stream_.clear();
    stream_pos_ = 0;
  }

  void error(const std::string& text) {
    if (result_.errors < kMessagesPerCase) std::printf("  error: %s\n", text.c_str());
    if (result_.errors == 0) result_.first = text;
    ++result_.errors;
  }

 private:
  struct Item {
    const Job* job;
    const QrWord* word;
  };

  void idle_inputs() {
    top_->qr_valid = 0;
    top_->ws_ready = 0;
  }

  void drive(const Item& item) {
    const Job& job = *item.job;
    const QrWord& word = *item.word;
    bool header = word.kind == 0;
    top_->qr_kind = word.kind;
    top_->qr_row = word.row;
    top_->qr_last = word.last;
    zero_port(top_->qr_data);
    for (int m = 0; m < kLayers; ++m) {
      put_port(top_->qr_data, 48 * m, 24, uint64_t(uint32_t(word.data[m].real())) & 0xffffff);
      put_port(top_->qr_data, 48 * m + 24, 24, uint64_t(uint32_t(word.data[m].imag())) & 0xffffff);
    }

    // header fields only on the header word, as the lane sends them
    zero_port(top_->job_layer_ue);
    zero_port(top_->job_layer_code);
    zero_port(top_->head_perm);
    zero_port(top_->head_inv_mant);
    zero_port(top_->head_inv_exp);
    if (header) {
      for (int m = 0; m < kLayers; ++m) {
        put_port(top_->job_layer_ue, 4 * m, 4, uint64_t(job.layer_ue[m] & 0xf));
        put_port(top_->job_layer_code, 4 * m, 4, uint64_t(job.amp[m] & 0xf));
        put_port(top_->head_perm, kLayerW * m, kLayerW, uint64_t(job.perm_sent[m]));
        put_port(top_->head_inv_exp, 8 * m, 8, uint64_t(job.inv_exp_sent[m] & 0xff));
        put_port(top_->head_inv_mant, 24 * m, 24, job.inv_mant_sent[m]);
      }
    }
    top_->job_seq = header ? job.seq & 0x1ff : 0;
    top_->job_tag = header ? job.tag & 0xff : 0;
    top_->job_dir = header ? 1 : 0;
    top_->job_group = header ? job.group & 0x1ff : 0;
    top_->job_prb_count = header ? int(job.in.prbs.size()) : 0;
    top_->job_layers = header ? job.in.layers : 0;
    top_->job_mode = 0;
    top_->job_list_size = 0;
    top_->job_sigma_mant = header ? job.in.sigma_mant : 0;
    top_->job_sigma_exp = header ? job.in.sigma_exp & 0x3f : 0;
    top_->head_exponent = header ? job.qr.exponent & 0xff : 0;
    top_->head_sigma = header ? job.qr.sigma : 0;
    top_->head_saturated = header ? job.saturated_sent : 0;
  }

  void step(double gap, double stall) {
    top_->clk = 0;
    if (!holding_ && stream_pos_ < stream_.size() && uniform(rng_) >= gap) holding_ = true;
    top_->qr_valid = holding_;
    if (holding_) drive(stream_[stream_pos_]);
    top_->ws_ready = uniform(rng_) >= stall;
    top_->eval();

    bool qr_fire = top_->qr_valid && top_->qr_ready;
    check_hold();
    if (top_->ws_valid && top_->ws_ready) take_write();
    sat_seen_ += top_->sat_inc;

    top_->clk = 1;
    top_->eval();
    ++cycle_;

    if (qr_fire) {
      ++stream_pos_;
      holding_ = false;
    }
  }

  // a write offered and not taken must stay offered, unchanged
  void check_hold() {
    bool valid = top_->ws_valid;
    WordData data;
    for (int n = 0; n < kDataWords; ++n) data[size_t(n)] = top_->ws_data[n];
    if (held_valid_) {
      if (!valid)
        error("ws_write_valid dropped before ws_write_ready");
      else if (top_->ws_seq != held_seq_ || top_->ws_group != held_group_ ||
               top_->ws_word != held_word_ || top_->ws_last != held_last_ || data != held_data_)
        error("ws_write changed while waiting for ws_write_ready");
    }
    held_valid_ = valid && !top_->ws_ready;
    held_seq_ = top_->ws_seq;
    held_group_ = top_->ws_group;
    held_word_ = top_->ws_word;
    held_last_ = top_->ws_last;
    held_data_ = data;
  }

  // words of a job arrive in increasing order, the record last
  void take_write() {
    int seq = top_->ws_seq;
    int group = top_->ws_group;
    int offset = top_->ws_word;
    bool last = top_->ws_last;
    WordData data;
    for (int n = 0; n < kDataWords; ++n) data[size_t(n)] = top_->ws_data[n];

    if (expected_.empty()) {
      error("write with no job outstanding: seq " + std::to_string(seq) + " word " +
            std::to_string(offset));
      return;
    }
    const Expected& want = expected_.front();
    std::string name = "seq " + std::to_string(want.seq) + " (L=" + std::to_string(want.layers) +
                       ")";
    if (seq != want.seq || group != want.group)
      error(name + ": write carries seq " + std::to_string(seq) + " group " +
            std::to_string(group) + ", expected group " + std::to_string(want.group));
    int index = received_;
    if (offset != kPrecBase + index) {
      error(name + ": write " + std::to_string(index) + " at word offset " +
            std::to_string(offset) + ", expected " + std::to_string(kPrecBase + index));
    } else if (data != want.data[size_t(index)]) {
      error(name + ": word " + std::to_string(offset) + " " + describe(want, index, data));
    }
    ++received_;
    bool final_word = received_ == kJobWords;
    if (last != final_word)
      error(name + ": last " + std::to_string(last) + " on write " + std::to_string(received_) +
            " of " + std::to_string(kJobWords));
    if (final_word || last) {
      result_.last_cycles.push_back(cycle_);
      ++result_.jobs_checked;
      expected_.pop_front();
      received_ = 0;
    }
  }

  std::string describe(const Expected& want, int index, const WordData& seen) {
    const WordData& model = want.data[size_t(index)];
    if (index < kCoefWords) {
      for (int i = 0; i < kEntries; ++i)
        for (int part = 0; part < 2; ++part) {
          int lsb = 36 * i + 18 * part;
          int64_t a = sign_extend(get_bits(seen.data(), lsb, 18), 18);
          int64_t b = sign_extend(get_bits(model.data(), lsb, 18), 18);
          if (a != b)
            return "layer " + std::to_string(index / kBeats) + " port " +
                   std::to_string(kEntries * (index % kBeats) + i) + (part ? " im" : " re") + ": seen " +
                   std::to_string(a) + ", model " + std::to_string(b) + " (precoder shift " +
                   std::to_string(want.precoder_shift) + ")";
        }
    }
    if (index == kCoefWords) {
      char text[200];
      std::snprintf(text, sizeof text,
                    "downlink record: seen valid %u shift %lld layers %u rsvd %s, model shift %lld "
                    "layers %d",
                    unsigned(get_bits(seen.data(), 0, 1)),
                    (long long)sign_extend(get_bits(seen.data(), 1, 8), 8),
                    unsigned(get_bits(seen.data(), 9, kLayerCntW)),
                    any_bits(seen.data(), 9 + kLayerCntW, kDataWords * 32) ? "nonzero" : "0",
                    (long long)want.precoder_shift, want.layers);
      return text;
    }
    return "seen " + hex(seen) + ", model " + hex(model);
  }

  ilm::Rng rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vilm_prec_tb> top_;
  long cycle_ = 0;
  std::vector<Item> stream_;
  size_t stream_pos_ = 0;
  bool holding_ = false;
  std::deque<Expected> expected_;
  int received_ = 0;
  long sat_seen_ = 0;
  CaseResult result_;

  bool held_valid_ = false;
  uint32_t held_seq_ = 0;
  uint32_t held_group_ = 0;
  uint32_t held_word_ = 0;
  bool held_last_ = false;
  WordData held_data_{};
};

// cases

enum class Limit { Mixed, Scaled, Unscaled, Zero, Full };

struct Case {
  std::string name;
  double gap;
  double stall;
  Limit limit;
  std::function<std::vector<Job>(ilm::Rng&)> jobs;
  std::function<void(const std::vector<Job>&, uint16_t, const CaseResult&, Bench&)> extra;
};

// POWER_LIMIT in units of 2^-16 from the jobs' own port powers before beta: Scaled puts every
// job's strongest port over the limit, Unscaled none, Mixed about half
uint16_t choose_limit(const std::vector<Job>& jobs, Limit limit) {
  if (limit == Limit::Zero) return 0;
  if (limit == Limit::Full) return 65535;
  std::vector<double> peaks;
  for (const Job& job : jobs) peaks.push_back(max_port_power(job) * 65536.0);
  std::sort(peaks.begin(), peaks.end());
  double value = 65535;
  if (limit == Limit::Scaled) value = peaks.front() * 0.5;
  if (limit == Limit::Unscaled) value = peaks.back() * 2.0;
  if (limit == Limit::Mixed) value = peaks[peaks.size() / 2];
  return uint16_t(std::clamp(std::lround(value), 1L, 65535L));
}

std::vector<Job> layer_count_jobs(int layers, ilm::Rng& rng) {
  std::vector<Job> jobs;
  for (int n = 0; n < 4; ++n) {
    Job job = channel_job(layers, uncorrelated(layers, rng), in_range_ratio(rng), random_scale(rng), rng);
    finish(job, rng);
    jobs.push_back(job);
  }
  return jobs;
}

// every amplitude code on some layer, full layer count
std::vector<Job> amplitude_jobs(ilm::Rng& rng) {
  std::vector<Job> jobs;
  for (int first = 0; first < 16; first += kLayers) {
    Job job = channel_job(kLayers, uncorrelated(kLayers, rng), in_range_ratio(rng), 0.0, rng);
    for (int m = 0; m < kLayers; ++m) job.amp[m] = (first + m) & 15;
    finish(job, rng);
    jobs.push_back(job);
  }
  return jobs;
}

std::vector<Job> kronecker_jobs(double spread, ilm::Rng& rng) {
  std::vector<Job> jobs;
  for (int n = 0; n < 4; ++n) {
    Job job = channel_job(kLayers, kronecker(kLayers, spread, rng), in_range_ratio(rng),
                          random_scale(rng), rng);
    finish(job, rng);
    jobs.push_back(job);
  }
  return jobs;
}

// strong channels: every port far below the full limit
std::vector<Job> strong_jobs(ilm::Rng& rng) {
  std::vector<Job> jobs;
  for (int n = 0; n < 4; ++n) {
    int layers = n == 0 ? kLayers : rng.uniform(1, kLayers);
    Job job = channel_job(layers, uncorrelated(layers, rng), in_range_ratio(rng), 6.0, rng);
    finish(job, rng);
    jobs.push_back(job);
  }
  return jobs;
}

std::vector<Job> zero_jobs(bool alpha_zero, ilm::Rng& rng) {
  std::vector<Job> jobs;
  for (int layers : {kLayers, 1, rng.uniform(1, kLayers)}) {
    Job job = channel_job(layers, uncorrelated(layers, rng), 0.1, 0.0, rng);
    for (ilm::QrPrb& prb : job.in.prbs) prb.zero = true;
    job.in.sigma_mant = alpha_zero ? 0 : uint16_t(rng.uniform(1, 65535));
    job.in.sigma_exp = alpha_zero ? 0 : rng.uniform(-20, 20);
    finish(job, rng);
    jobs.push_back(job);
  }
  return jobs;
}

std::vector<Job> alpha_zero_jobs(ilm::Rng& rng) {
  std::vector<Job> jobs;
  for (int layers : {kLayers, rng.uniform(1, kLayers), 1}) {
    Job job = channel_job(layers, uncorrelated(layers, rng), 0.1, random_scale(rng), rng);
    job.in.sigma_mant = 0;
    job.in.sigma_exp = 0;
    finish(job, rng);
    jobs.push_back(job);
  }
  return jobs;
}

std::vector<Job> alpha_jobs(double ratio, ilm::Rng& rng) {
  std::vector<Job> jobs;
  for (int n = 0; n < 4; ++n) {
    int layers = n < 2 ? kLayers : rng.uniform(1, kLayers);
    std::vector<cdouble> h = n % 2 ? kronecker(layers, 4.0 + 10.0 * n, rng) : uncorrelated(layers, rng);
    Job job = channel_job(layers, h, ratio, random_scale(rng), rng);
    finish(job, rng);
    jobs.push_back(job);
  }
  return jobs;
}

// two UEs on one channel: a column copied exactly into another layer in every PRB
Job identical_job(int layers, double ratio, ilm::Rng& rng) {
  Job job = new_job(layers, rng);
  std::vector<cdouble> h = uncorrelated(layers, rng);
  int from = rng.uniform(0, layers - 1);
  int to = (from + 1 + rng.uniform(0, layers - 2)) % layers;
  for (int i = 0; i < kPorts; ++i) h[size_t(to) * kPorts + i] = h[size_t(from) * kPorts + i];
  ilm::QuantizedPrb quantized = ilm::quantize_channel(h, 0);
  int copies = 1 << rng.uniform(0, 2);
  for (int n = 0; n < copies; ++n) job.in.prbs.push_back({false, quantized.exponent, quantized.h});
  set_alpha(job.in, ratio);
  return job;
}

std::vector<Job> identical_jobs(ilm::Rng& rng) {
  std::vector<Job> jobs;
  for (double ratio : {std::ldexp(1.0, -8), std::ldexp(1.0, -8), 0.01, 0.25}) {
    Job job = identical_job(kLayers, ratio, rng);
    finish(job, rng);
    jobs.push_back(job);
  }
  Job two = identical_job(2, std::ldexp(1.0, -8), rng);
  finish(two, rng);
  jobs.push_back(two);
  return jobs;
}

std::vector<Job> full_scale_jobs(ilm::Rng& rng) {
  std::vector<Job> jobs;
  for (int n = 0; n < 4; ++n) {
    Job job = new_job(kLayers, rng);
    int copies = 1 << (n % 3);
    for (int p = 0; p < copies; ++p) {
      ilm::QrPrb prb{false, rng.uniform(-20, 4), {}};
      for (int e = 0; e < kPorts * kLayers; ++e)
        prb.h.push_back(cint(rng.bits(1) ? 32767 : -32768, rng.bits(1) ? 32767 : -32768));
      if (n == 3)
        for (int i = 0; i < kPorts; ++i) prb.h[size_t(kPorts) + i] = prb.h[size_t(i)];
      job.in.prbs.push_back(prb);
    }
    set_alpha(job.in, n == 0 ? std::ldexp(1.0, 4) : std::ldexp(1.0, -8 + 2 * n));
    finish(job, rng);
    jobs.push_back(job);
  }
  return jobs;
}

// entries the unit must ignore carry noise: below the diagonal, the diagonal, columns and
// header slots at or above L (inv_r_exp there is 127), and the saturated flag
std::vector<Job> unused_field_jobs(ilm::Rng& rng) {
  std::vector<Job> jobs;
  for (int layers : {kLayers, 1, rng.uniform(1, kLayers), rng.uniform(1, kLayers)}) {
    Job job = channel_job(layers, uncorrelated(layers, rng), in_range_ratio(rng), random_scale(rng), rng);
    finish(job, rng, true);
    jobs.push_back(job);
  }
  return jobs;
}

// exponents the lane cannot produce push the precoder shift to the ends of its range. Only the
// low end can clamp it, with beta = 1 and small layer amplitudes, so candidates at 127 are drawn
// until the model counts a saturation.
std::vector<Job> exponent_jobs(ilm::Rng& rng) {
  std::vector<Job> jobs;
  for (int exponent : {127, 127, -128, -100, 100}) {
    Job job;
    for (int attempt = 0; attempt < 64; ++attempt) {
      job = channel_job(kLayers, uncorrelated(kLayers, rng), in_range_ratio(rng), 3.0, rng);
      for (int m = 0; m < kFieldSlots; ++m) job.amp[m] = exponent == 127 ? 15 : int(rng.bits(4));
      job.qr = ilm::qr_job(job.in);
      job.qr.exponent = exponent;
      build_words(job, false, rng);
      if (exponent != 127 || expected_of(job, 65535).saturations > 0) break;
    }
    jobs.push_back(job);
  }
  return jobs;
}

// QR results that no channel gives, built so the rounding and clamp points saturate. With
// 1/r = 2^f, sigma = 1 and kappa = 8388600 on port 0, nu is 2^20 - 1 and the largest coefficient
// rounds up to 2^17. With f = 23, a is kappa * 2^32 and clamps, and so does omega.
std::vector<Job> crafted_jobs(ilm::Rng& rng) {
  std::vector<Job> jobs;
  for (int exponent : {0, 23}) {
    Job job = new_job(1, rng);
    job.amp[0] = 0;
    job.qr.exponent = 20;
    job.qr.sigma = 1u << 23;
    job.qr.saturated = false;
    job.qr.saturations = 0;
    for (int m = 0; m < ilm::kMaxLayers; ++m) {
      job.qr.perm[m] = 0;
      job.qr.inv_r_mant[m] = 0;
      job.qr.inv_r_exp[m] = 0;
      for (int k = 0; k < ilm::kMaxLayers; ++k) job.qr.r[m][k] = cint(0, 0);
    }
    job.qr.inv_r_mant[0] = 1u << 23;
    job.qr.inv_r_exp[0] = exponent;
    job.qr.r[0][0] = cint(1 << 19, 0);
    job.qr.q1.assign(size_t(kPorts), ilm::Lanes<cint>{});
    job.qr.q1[0][0] = cint(8388600, -int32_t(rng.bits(20)));
    for (int p = 1; p < kPorts; ++p)
      job.qr.q1[size_t(p)][0] = cint(int32_t(rng.bits(22)) - (1 << 21), int32_t(rng.bits(22)) - (1 << 21));
    build_words(job, false, rng);
    jobs.push_back(job);
  }
  return jobs;
}

Job random_job(ilm::Rng& rng) {
  int layers = rng.uniform(1, kLayers);
  std::vector<cdouble> h;
  switch (rng.uniform(0, 2)) {
    case 0: h = uncorrelated(layers, rng); break;
    case 1: h = kronecker(layers, 4.0, rng); break;
    default: h = kronecker(layers, 4.0 + rng.uniform(0, 40), rng); break;
  }
  Job job = channel_job(layers, h, in_range_ratio(rng), random_scale(rng), rng);
  finish(job, rng);
  return job;
}

// weak channels and moderate regularization, so that every job has a port well above 2^-16
std::vector<Job> scaled_jobs(ilm::Rng& rng) {
  std::vector<Job> jobs;
  for (int n = 0; n < 6; ++n) {
    int layers = n == 0 ? kLayers : rng.uniform(1, kLayers);
    double ratio = std::ldexp(1.0, -8) * std::pow(2.0, 7.0 * uniform(rng));
    Job job = channel_job(layers, kronecker(layers, 4.0 + rng.uniform(0, 40), rng), ratio, -1.0, rng);
    finish(job, rng);
    jobs.push_back(job);
  }
  return jobs;
}

// uncorrelated channels of gain 1 to 4, so that twice the strongest port stays within 16 bits
std::vector<Job> unscaled_jobs(ilm::Rng& rng) {
  std::vector<Job> jobs;
  for (int n = 0; n < 6; ++n) {
    int layers = n == 0 ? kLayers : rng.uniform(1, kLayers);
    Job job = channel_job(layers, uncorrelated(layers, rng), in_range_ratio(rng), 2.0 * uniform(rng), rng);
    finish(job, rng);
    jobs.push_back(job);
  }
  return jobs;
}

std::vector<Job> random_jobs(int count, ilm::Rng& rng) {
  std::vector<Job> jobs;
  for (int n = 0; n < count; ++n) jobs.push_back(random_job(rng));
  return jobs;
}

std::vector<Job> throughput_jobs(ilm::Rng& rng) {
  std::vector<Job> jobs;
  for (int n = 0; n < kThroughputJobs; ++n) {
    Job job = channel_job(kLayers, uncorrelated(kLayers, rng), in_range_ratio(rng), random_scale(rng), rng);
    finish(job, rng);
    jobs.push_back(job);
  }
  return jobs;
}

void number(std::vector<Job>& jobs, int& seq, ilm::Rng& rng) {
  for (Job& job : jobs) {
    job.seq = seq & 0x1ff;
    job.tag = rng.uniform(0, 255);
    job.group = rng.uniform(0, config().prbs - 1);
    ++seq;
  }
}

int scaled_count(const std::vector<Job>& jobs, uint16_t power_limit) {
  int count = 0;
  for (const Job& job : jobs)
    if (max_port_power(job) * 65536.0 > power_limit) ++count;
  return count;
}

// the case must contain the beta regime it was built for, as the float model sees it
void expect_scaled(const std::vector<Job>& jobs, uint16_t limit, const CaseResult&, Bench& bench) {
  if (scaled_count(jobs, limit) != int(jobs.size()))
    bench.error("a job of a case built with every port power over the limit is not over it");
}

void expect_unscaled(const std::vector<Job>& jobs, uint16_t limit, const CaseResult&, Bench& bench) {
  if (scaled_count(jobs, limit) != 0) bench.error("a job of a case built for beta = 1 is over the limit");
}

void expect_both(const std::vector<Job>& jobs, uint16_t limit, const CaseResult&, Bench& bench) {
  int count = scaled_count(jobs, limit);
  if (count == 0 || count == int(jobs.size()))
    bench.error("a mixed case has " + std::to_string(count) + " of " + std::to_string(jobs.size()) +
                " jobs over the limit");
}

void expect_zero(const std::vector<Job>& jobs, uint16_t limit, const CaseResult&, Bench& bench) {
  for (const Job& job : jobs) {
    ilm::PrecResult prec = ilm::prec_job(sent_result(job), kPorts, job.in.layers, job.amp, limit);
    for (const cint& w : prec.w)
      if (w != cint(0, 0)) bench.error("model gives a nonzero coefficient where every one is zero");
  }
}

void expect_saturation(const std::vector<Job>&, uint16_t, const CaseResult& result, Bench& bench) {
  if (result.saturations == 0) bench.error("no saturation counted in a case built to saturate");
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  std::string only;
  for (int n = 1; n < argc; ++n) {
    std::string arg = argv[n];
    if (arg.rfind("--seed=", 0) == 0) seed = std::stoull(arg.substr(7));
    if (arg.rfind("--case=", 0) == 0) only = arg.substr(7);
  }
  std::printf("precoder unit test, %s configuration (%d ports, %d layers), seed %llu\n", kConfigName,
              kPorts, kLayers, (unsigned long long)seed);

  std::vector<Case> cases;
  for (int layers = 1; layers <= kLayers; ++layers)
    cases.push_back({"layers-" + std::to_string(layers), 0.3, 0.3, Limit::Mixed,
                     [layers](ilm::Rng& rng) { return layer_count_jobs(layers, rng); }, expect_both});
  cases.push_back({"amplitude-codes", 0.2, 0.4, Limit::Mixed, amplitude_jobs, nullptr});
  cases.push_back({"beta-scaled", 0.2, 0.4, Limit::Scaled, scaled_jobs, expect_scaled});
  cases.push_back({"beta-one", 0.2, 0.4, Limit::Unscaled, unscaled_jobs, expect_unscaled});
  cases.push_back({"beta-one-full-limit", 0.2, 0.4, Limit::Full, strong_jobs, expect_unscaled});
  cases.push_back({"power-limit-zero", 0.2, 0.4, Limit::Zero,
                   [](ilm::Rng& rng) { return random_jobs(3, rng); }, expect_zero});
  for (int spread : {4, 10, 30})
    cases.push_back({"kronecker-" + std::to_string(spread) + "deg", 0.3, 0.3, Limit::Mixed,
                     [spread](ilm::Rng& rng) { return kronecker_jobs(spread, rng); }, nullptr});
  cases.push_back({"zero-estimates", 0.3, 0.3, Limit::Mixed,
                   [](ilm::Rng& rng) { return zero_jobs(false, rng); }, expect_zero});
  cases.push_back({"zero-estimates-alpha-zero", 0.3, 0.3, Limit::Mixed,
                   [](ilm::Rng& rng) { return zero_jobs(true, rng); }, expect_zero});
  cases.push_back({"alpha-zero", 0.3, 0.3, Limit::Mixed, alpha_zero_jobs, nullptr});
  cases.push_back({"identical-channels", 0.3, 0.3, Limit::Mixed, identical_jobs, nullptr});
  cases.push_back({"alpha-low-end", 0.3, 0.3, Limit::Mixed,
                   [](ilm::Rng& rng) { return alpha_jobs(std::ldexp(1.0, -8), rng); }, nullptr});
  cases.push_back({"alpha-high-end", 0.3, 0.3, Limit::Mixed,
                   [](ilm::Rng& rng) { return alpha_jobs(std::ldexp(1.0, 4), rng); }, nullptr});
  cases.push_back({"alpha-below-range", 0.3, 0.3, Limit::Mixed,
                   [](ilm::Rng& rng) { return alpha_jobs(std::ldexp(1.0, -16), rng); }, nullptr});
  cases.push_back({"full-scale", 0.3, 0.3, Limit::Mixed, full_scale_jobs, nullptr});
  cases.push_back({"unused-fields", 0.3, 0.3, Limit::Mixed, unused_field_jobs, nullptr});
  cases.push_back({"exponent-extremes", 0.3, 0.3, Limit::Full, exponent_jobs, expect_saturation});
  cases.push_back({"crafted-saturation", 0.3, 0.3, Limit::Full, crafted_jobs, expect_saturation});
  cases.push_back({"back-to-back", 0.0, 0.0, Limit::Mixed,
                   [](ilm::Rng& rng) { return random_jobs(16, rng); }, nullptr});
  cases.push_back({"back-to-back-backpressure", 0.0, 0.8, Limit::Mixed,
                   [](ilm::Rng& rng) { return random_jobs(12, rng); }, nullptr});
  cases.push_back({"random", 0.2, 0.5, Limit::Mixed,
                   [](ilm::Rng& rng) { return random_jobs(kRandomJobs, rng); }, nullptr});

  ilm::Rng rng(seed * 7919 + 101);
  Bench bench(seed);
  bench.reset(5);
  int seq = int(rng.bits(9));
  int passed = 0;
  int failed = 0;

  auto report = [&](const std::string& name, const CaseResult& result, uint16_t limit) {
    if (result.errors == 0) {
      std::printf("PASS %s (%ld jobs, POWER_LIMIT %u, %ld saturations)\n", name.c_str(),
                  result.jobs_checked, unsigned(limit), result.saturations);
      ++passed;
    } else {
      std::printf("FAIL %s: %s (%d errors)\n", name.c_str(), result.first.c_str(), result.errors);
      ++failed;
      bench.reset(3);
    }
  };

  for (Case& test : cases) {
    std::vector<Job> jobs = test.jobs(rng);
    if (!only.empty() && test.name != only) continue;
    number(jobs, seq, rng);
    uint16_t limit = choose_limit(jobs, test.limit);
    bench.start_case();
    bench.run(jobs, limit, test.gap, test.stall);
    const CaseResult& result = bench.result();
    if (result.jobs_checked != long(jobs.size()) && result.errors == 0)
      bench.error("only " + std::to_string(result.jobs_checked) + " jobs checked");
    if (test.extra && result.errors == 0) test.extra(jobs, limit, result, bench);
    report(test.name, bench.result(), limit);
  }

  // reset in mid-traffic, then a fresh stream
  if (only.empty() || only == "reset-recovery") {
    std::vector<Job> doomed = random_jobs(4, rng);
    number(doomed, seq, rng);
    bench.start_case();
    bench.run(doomed, 2000, 0.1, 0.3, 300);
    bench.reset(2);
    std::vector<Job> after = random_jobs(6, rng);
    number(after, seq, rng);
    uint16_t limit = choose_limit(after, Limit::Mixed);
    long before = bench.result().jobs_checked;
    bench.run(after, limit, 0.1, 0.3);
    if (bench.result().jobs_checked - before != long(after.size()) && bench.result().errors == 0)
      bench.error("jobs after the reset were not all written");
    report("reset-recovery", bench.result(), limit);
  }

  // sustained rate at the full layer count, no gaps and no backpressure
  if (only.empty() || only == "throughput") {
    std::vector<Job> jobs = throughput_jobs(rng);
    number(jobs, seq, rng);
    uint16_t limit = choose_limit(jobs, Limit::Mixed);
    bench.start_case();
    bench.run(jobs, limit, 0.0, 0.0);
    const CaseResult& result = bench.result();
    const std::vector<long>& lasts = result.last_cycles;
    if (lasts.size() == size_t(kThroughputJobs)) {
      long worst = 0;
      for (size_t n = kThroughputSkip + 1; n < lasts.size(); ++n)
        worst = std::max(worst, lasts[n] - lasts[n - 1]);
      double sustained = double(lasts.back() - lasts[kThroughputSkip]) /
                         double(kThroughputJobs - 1 - kThroughputSkip);
      std::printf("figure cycles per job at L=%d: sustained %.1f, worst interval %ld\n", kLayers,
                  sustained, worst);
      if (worst > kJobCycleLimit)
        bench.error("worst interval " + std::to_string(worst) +
                    " cycles per job exceeds the specification's limit of " +
                    std::to_string(kJobCycleLimit));
    } else if (result.errors == 0) {
      bench.error("throughput run ended with " + std::to_string(lasts.size()) + " jobs");
    }
    report("throughput", bench.result(), limit);
  }

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 && passed > 0 ? 0 : 1;
}
