#include <verilated.h>

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "../order_bench.h"
#include "Vilm_order_fill_tb.h"
#include "ilm_chan.h"
#include "ilm_model.h"

using namespace order_bench;

namespace {

constexpr int kWatchdog = 5000;

// jobs

struct Job {
  ilm::QrResult qr{};
  int layers = 1;
  int mode = 0;
  int list_size = 0;
  int seq = 0;
  int tag = 0;
  int dir = 0;
  int group = 0;
  int prb_count = 0;
  uint32_t layer_ue = 0;
  uint32_t layer_code = 0;
  int codes[8] = {};
  int sigma_mant = 0;
  int sigma_exp = 0;
  bool saturated = false;
  std::vector<QrWord> words;
  ilm::OrderTrace trace;
};

// header fields as sent, the noise in unused entries included; the trace sees the same values
void finish_job(Job& job, ilm::Rng& rng) {
  job.seq = int(rng.bits(9));
  job.tag = int(rng.bits(8));
  job.dir = int(rng.bits(1));
  job.group = int(rng.bits(9));
  job.prb_count = int(rng.bits(3));
  job.layer_ue = rng.bits(32);
  job.list_size = job.list_size & 15;
  job.sigma_mant = int(rng.bits(16));
  job.sigma_exp = int(rng.bits(6));
  job.saturated = rng.bits(1);
  job.layer_code = 0;
  for (int m = 0; m < 8; ++m) job.layer_code |= uint32_t(job.codes[m] & 15) << (4 * m);
  bool noisy = rng.uniform(0, 1);
  for (int m = job.layers; m < 8; ++m) {
    job.qr.perm[m] = noisy ? int(rng.bits(3)) : 0;
    job.qr.inv_r_mant[m] = noisy ? rng.bits(24) : 0;
    job.qr.inv_r_exp[m] = noisy ? 127 : 0;
  }
  job.qr.q1.resize(size_t(kPorts));

  job.words.clear();
  job.words.push_back(QrWord{});
  for (int k = 0; k < job.layers; ++k) {
    QrWord word;
    word.kind = 1;
    word.row = k;
    for (int m = 0; m < 8; ++m) {
      if (m < job.layers && m > k)
        word.data[m] = job.qr.r[k][m];
      else if (m == k || noisy)
        word.data[m] = noisy ? random_entry(rng) : job.qr.r[k][m];
    }
    job.words.push_back(word);
  }
  for (int p = 0; p < kPorts; ++p) {
    QrWord word;
    word.kind = 2;
    word.row = p;
    for (int m = 0; m < 8; ++m) {
      if (m < job.layers)
        word.data[m] = job.qr.q1[size_t(p)][size_t(m)];
      else if (noisy)
        word.data[m] = random_entry(rng);
    }
    job.words.push_back(word);
  }
  job.words.back().last = true;
  ilm::order_job(job.qr, kPorts, job.layers, job.codes, job.mode, job.list_size, &job.trace);
}

// a QR result of a random channel, as ilm_qr delivers it
Job channel_job(ilm::Rng& rng, int layers, int mode, int list_size, bool zero_sigma) {
  ilm::QrJobIn in{config(), layers, {}, 0, 0};
  std::vector<cdouble> h = rng.uniform(0, 1)
                               ? ilm::uplink_channel(kPorts, layers, ilm::Correlation{4.0 + rng.uniform(0, 16), 0.5, 30.0}, rng)
                               : ilm::uncorrelated_channel(kPorts, layers, rng);
  for (cdouble& v : h) v *= 1000.0;
  ilm::QuantizedPrb q = ilm::quantize_channel(h, rng.uniform(0, 3));
  in.prbs.push_back(ilm::QrPrb{false, q.exponent, q.h});
  set_sigma_db(in, rng.uniform(-10, 40), zero_sigma);
  Job job;
  job.qr = ilm::qr_job(in);
  job.layers = layers;
  job.mode = mode;
  job.list_size = list_size;
  random_codes(job.codes, rng);
  finish_job(job, rng);
  return job;
}

// full-scale and random 24-bit words, which no channel gives, for the exact Gram sums
Job synthetic_job(ilm::Rng& rng, int layers, int mode, int list_size, int pattern) {
  Job job;
  job.layers = layers;
  job.mode = mode;
  job.list_size = list_size;
  ilm::QrResult& qr = job.qr;
  qr.exponent = int(sign_extend(rng.bits(8), 8));
  qr.sigma = rng.uniform(0, 7) == 0 ? 0 : rng.bits(24);
  shuffled_rows(qr.perm, layers, rng);
  for (int k = 0; k < 8; ++k) {
    qr.inv_r_mant[k] = (1u << 23) | rng.bits(23);
    qr.inv_r_exp[k] = rng.uniform(-8, 23);
  }
  if (rng.uniform(0, 3) == 0) qr.inv_r_exp[rng.uniform(0, layers - 1)] = rng.uniform(0, 1) ? 127 : rng.uniform(24, 30);
  const int32_t low = -(1 << 23);
  const int32_t high = (1 << 23) - 1;
  auto entry = [&]() {
    switch (pattern) {
      case 0: return cint(low, low);
      case 1: return cint(high, low);
      case 2: return cint(rng.uniform(0, 1) ? low : high, rng.uniform(0, 1) ? low : high);
      default: return random_entry(rng);
    }
  };
  for (int k = 0; k < 8; ++k)
    for (int j = 0; j < 8; ++j) qr.r[k][j] = random_entry(rng);
  qr.q1.assign(size_t(kPorts), {});
  for (int p = 0; p < kPorts; ++p)
    for (int m = 0; m < layers; ++m) qr.q1[size_t(p)][size_t(m)] = entry();
  random_codes(job.codes, rng);
  finish_job(job, rng);
  return job;
}

// bench

class Bench {
 public:
  Bench() : top_(new Vilm_order_fill_tb) {
    top_->clk = 0;
    top_->rst_n = 0;
    top_->qr_valid = 0;
    top_->out_ready = 0;
    for (int n = 0; n < 4; ++n) tick();
    top_->rst_n = 1;
    tick();
  }

  ~Bench() { top_->final(); }

  // runs the jobs through the step; in_gap and out_stall are the chances of an idle input cycle
  // and of a refused token, and period, when given, receives the cycles from each header to the
  // next for jobs that met no gap or stall
  void run(std::vector<Job>& jobs, double in_gap, double out_stall, ilm::Rng& rng, Checker& check,
           std::vector<std::pair<int, int>>* period) {
    size_t next_job = 0;
    size_t next_word = 0;
    size_t current = 0;
    bool presenting = false;
    uint64_t idle = 0;
    uint64_t last_header = 0;
    bool clean = true;
    int header_layers = 0;
    while (current < jobs.size()) {
      if (!presenting && next_job < jobs.size() && rng.uniform(0, 999) >= int(in_gap * 1000)) {
        present(jobs[next_job].words[next_word], jobs[next_job]);
        presenting = true;
      }
      top_->qr_valid = presenting;
      bool ready_out = rng.uniform(0, 999) >= int(out_stall * 1000);
      top_->out_ready = ready_out;
      top_->eval();

      // writes and hand-over of the job the step holds
      Job& job = jobs[current];
      if (top_->q_we || top_->r_we || top_->gram_we) watch_writes(job, current, check);
      if (top_->out_valid && !valid_seen_) {
        valid_seen_ = true;
        complete(job, current, check);
      }
      if (top_->out_valid && !ready_out) clean = false;
      if (top_->out_valid && top_->out_ready) {
        token(job, current, check);
        ++current;
        reset_job();
      }

      if (presenting && top_->qr_ready) {
        const QrWord& word = jobs[next_job].words[next_word];
        if (word.kind == 0) {
          if (period && next_job > 0 && clean)
            period->push_back({header_layers, int(cycle_ - last_header)});
          last_header = cycle_;
          header_layers = jobs[next_job].layers;
          clean = true;
        }
        presenting = false;
        if (++next_word == jobs[next_job].words.size()) {
          ++next_job;
          next_word = 0;
        }
        idle = 0;
      } else if (!presenting && next_job < jobs.size()) {
        clean = false;
      }
      if (++idle > kWatchdog) {
        check.fail("watchdog: no word taken for " + std::to_string(kWatchdog) + " cycles, job " +
                   std::to_string(current));
        return;
      }
      tick();
    }
  }

 private:
  void tick() {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    ++cycle_;
  }

  void present(const QrWord& word, const Job& job) {
    bool header = word.kind == 0;
    top_->qr_kind = word.kind;
    top_->qr_row = word.row;
    top_->qr_last = word.last;
    for (int m = 0; m < 8; ++m) {
      put_bits(top_->qr_data.data(), 48 * m, 24, uint64_t(uint32_t(word.data[m].real())) & 0xffffff);
      put_bits(top_->qr_data.data(), 48 * m + 24, 24, uint64_t(uint32_t(word.data[m].imag())) & 0xffffff);
    }
    uint32_t perm = 0;
    uint64_t inv_exp = 0;
    for (int m = 0; m < 8; ++m) {
      perm |= uint32_t(job.qr.perm[m] & 7) << (3 * m);
      inv_exp |= uint64_t(job.qr.inv_r_exp[m] & 0xff) << (8 * m);
      put_bits(top_->head_inv_mant.data(), 24 * m, 24, header ? job.qr.inv_r_mant[m] : 0);
    }
    top_->job_seq = header ? job.seq : 0;
    top_->job_tag = header ? job.tag : 0;
    top_->job_dir = header ? job.dir : 0;
    top_->job_group = header ? job.group : 0;
    top_->job_prb_count = header ? job.prb_count : 0;
    top_->job_layers = header ? job.layers : 0;
    top_->job_mode = header ? job.mode : 0;
    top_->job_list_size = header ? job.list_size : 0;
    top_->job_layer_ue = header ? job.layer_ue : 0;
    top_->job_layer_code = header ? job.layer_code : 0;
    top_->job_sigma_mant = header ? job.sigma_mant : 0;
    top_->job_sigma_exp = header ? job.sigma_exp : 0;
    top_->head_exponent = header ? job.qr.exponent & 0xff : 0;
    top_->head_perm = header ? perm : 0;
    top_->head_sigma = header ? job.qr.sigma : 0;
    top_->head_inv_exp = header ? inv_exp : 0;
    top_->head_saturated = header ? job.saturated : 0;
  }

  void reset_job() {
    r_seen_.assign(size_t(kLayers), false);
    gram_seen_.assign(size_t(kLayers), false);
    q_seen_.assign(size_t(kPorts), false);
    valid_seen_ = false;
  }

  // one RAM word against the expected entries, 2 * width bits each
  static bool word_equal(const uint32_t* words, int width, const std::vector<int64_t>& want) {
    for (size_t j = 0; j < want.size(); ++j) {
      int64_t got = sign_extend(get_bits(words, int(j) * width, width), width);
      if (got != want[j]) return false;
    }
    return true;
  }

  void watch_writes(const Job& job, size_t index, Checker& check) {
    if (r_seen_.empty()) reset_job();
    const int r_slot = int(index % kRSlots);
    const int q_slot = int(index % kQSlots);
    if (valid_seen_) check.fail("job " + std::to_string(index) + ": RAM write after the token was offered");
    if (top_->r_we) {
      int address = int(top_->r_waddr);
      int row = address - r_slot * kLayers;
      if (row < 0 || row >= job.layers) {
        check.fail("job " + std::to_string(index) + ": r write to address " + std::to_string(address));
      } else {
        std::vector<int64_t> want;
        const QrWord& word = job.words[size_t(1 + row)];
        for (int m = 0; m < kLayers; ++m) {
          want.push_back(m < job.layers ? word.data[m].real() : 0);
          want.push_back(m < job.layers ? word.data[m].imag() : 0);
        }
        if (r_seen_[size_t(row)]) check.fail(where(index, "r", row) + " written twice");
        r_seen_[size_t(row)] = true;
        if (!word_equal(top_->r_wdata.data(), kQrW, want)) check.fail(where(index, "r", row) + " data differs");
      }
    }
    if (top_->q_we) {
      int address = int(top_->q_waddr);
      int row = address - q_slot * kPorts;
      if (row < 0 || row >= kPorts) {
        check.fail("job " + std::to_string(index) + ": q write to address " + std::to_string(address));
      } else {
        std::vector<int64_t> want;
        for (int m = 0; m < kLayers; ++m) {
          want.push_back(m < job.layers ? job.trace.qr.q1[size_t(row)][size_t(m)].real() : 0);
          want.push_back(m < job.layers ? job.trace.qr.q1[size_t(row)][size_t(m)].imag() : 0);
        }
        if (q_seen_[size_t(row)]) check.fail(where(index, "q", row) + " written twice");
        q_seen_[size_t(row)] = true;
        if (!word_equal(top_->q_wdata.data(), kQrW, want)) check.fail(where(index, "q", row) + " data differs");
      }
    }
    if (top_->gram_we) {
      int address = int(top_->gram_waddr);
      int row = address - r_slot * kLayers;
      if (row < 0 || row >= job.layers) {
        check.fail("job " + std::to_string(index) + ": gram write to address " + std::to_string(address));
      } else {
        std::vector<int64_t> want;
        for (int b = 0; b < kLayers; ++b) {
          bool used = b >= row && b < job.layers;
          want.push_back(used ? job.trace.gram[row][b][0] : 0);
          want.push_back(used ? job.trace.gram[row][b][1] : 0);
        }
        if (gram_seen_[size_t(row)]) check.fail(where(index, "gram", row) + " written twice");
        gram_seen_[size_t(row)] = true;
        if (!word_equal(top_->gram_wdata.data(), kGramW, want)) {
          char text[200];
          std::snprintf(text, sizeof text, " data differs (G_%d%d re want %lld got %lld)", row, row,
                        (long long)want[size_t(2 * row)],
                        (long long)sign_extend(get_bits(top_->gram_wdata.data(), 2 * row * kGramW, kGramW), kGramW));
          check.fail(where(index, "gram", row) + text);
        }
      }
    }
  }

  // every row is in its RAM before the token is offered
  void complete(const Job& job, size_t index, Checker& check) {
    if (r_seen_.empty()) reset_job();
    for (int k = 0; k < job.layers; ++k) {
      if (!r_seen_[size_t(k)]) check.fail(where(index, "r", k) + " not written before the token");
      if (!gram_seen_[size_t(k)]) check.fail(where(index, "gram", k) + " not written before the token");
    }
    for (int p = 0; p < kPorts; ++p)
      if (!q_seen_[size_t(p)]) check.fail(where(index, "q", p) + " not written before the token");
  }

  void token(const Job& job, size_t index, Checker& check) {
    std::string name = "job " + std::to_string(index) + " token ";
    uint32_t perm = 0;
    uint64_t inv_exp = 0;
    // the token holds the configuration's layers, so fields of higher entries are not carried
    const uint32_t entry_mask = kLayers >= 8 ? 0xffffffffu : (1u << (4 * kLayers)) - 1;
    for (int m = 0; m < std::min(8, kLayers); ++m) perm |= uint32_t(job.qr.perm[m] & 7) << (3 * m);
    for (int m = 0; m < job.layers; ++m) inv_exp |= uint64_t(job.qr.inv_r_exp[m] & 0xff) << (8 * m);
    if (int(top_->tok_seq) != job.seq || int(top_->tok_tag) != job.tag || int(top_->tok_dir) != job.dir ||
        int(top_->tok_group) != job.group || int(top_->tok_prb_count) != job.prb_count ||
        int(top_->tok_layers) != job.layers || int(top_->tok_mode) != job.mode ||
        int(top_->tok_list_size) != job.list_size || uint32_t(top_->tok_layer_ue) != (job.layer_ue & entry_mask) ||
        uint32_t(top_->tok_layer_code) != (job.layer_code & entry_mask) || int(top_->tok_sigma_mant) != job.sigma_mant ||
        int(top_->tok_sigma_exp) != job.sigma_exp)
      check.fail(name + "job fields differ");
    if (int(top_->tok_exponent) != (job.qr.exponent & 0xff)) check.fail(name + "exponent differs");
    if (uint32_t(top_->tok_perm) != perm) check.fail(name + "perm differs");
    if (uint32_t(top_->tok_sigma) != job.qr.sigma) check.fail(name + "sigma differs");
    if (uint64_t(top_->tok_inv_exp) != inv_exp) check.fail(name + "inv_r_exp differs");
    for (int m = 0; m < 8; ++m)
      if (get_bits(top_->tok_inv_mant.data(), 24 * m, 24) != (m < job.layers ? job.qr.inv_r_mant[m] : 0))
        check.fail(name + "inv_r_mant[" + std::to_string(m) + "] differs");
    if (bool(top_->tok_singular) != job.trace.singular)
      check.fail(name + "singular " + std::to_string(int(top_->tok_singular)) + ", trace " +
                 std::to_string(int(job.trace.singular)));
    if (!top_->tok_rest_zero) check.fail(name + "has fields of later steps set");
  }

  std::unique_ptr<Vilm_order_fill_tb> top_;
  uint64_t cycle_ = 0;
  std::vector<bool> r_seen_;
  std::vector<bool> q_seen_;
  std::vector<bool> gram_seen_;
  bool valid_seen_ = false;
};

struct Case {
  std::string name;
  double in_gap;
  double out_stall;
  std::function<std::vector<Job>(ilm::Rng&)> jobs;
  bool timed;
};

std::vector<Job> mixed_jobs(ilm::Rng& rng, int count) {
  std::vector<Job> jobs;
  for (int n = 0; n < count; ++n)
    jobs.push_back(channel_job(rng, rng.uniform(1, kLayers), rng.uniform(0, 3), rng.uniform(0, 15), false));
  return jobs;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const uint64_t seed = parse_arguments(argc, argv).seed;
  std::printf("order fill step test, %s configuration (%d ports, %d layers), seed %llu\n", kConfigName, kPorts,
              kLayers, (unsigned long long)seed);

  std::vector<Case> cases;
  for (int mode = 0; mode < 4; ++mode)
    cases.push_back({"mode-" + std::to_string(mode), 0.2, 0.3,
                     [mode](ilm::Rng& rng) {
                       std::vector<Job> jobs;
                       for (int layers = 1; layers <= kLayers; ++layers)
                         for (int n = 0; n < 3; ++n)
                           jobs.push_back(channel_job(rng, layers, mode, rng.uniform(0, 15), false));
                       return jobs;
                     },
                     false});
  cases.push_back({"chase-list-1", 0.2, 0.3,
                   [](ilm::Rng& rng) {
                     std::vector<Job> jobs;
                     for (int layers = 1; layers <= kLayers; ++layers)
                       jobs.push_back(channel_job(rng, layers, 2, 1, false));
                     return jobs;
                   },
                   false});
  cases.push_back({"singular-sigma", 0.2, 0.3,
                   [](ilm::Rng& rng) {
                     std::vector<Job> jobs;
                     for (int n = 0; n < 12; ++n)
                       jobs.push_back(channel_job(rng, rng.uniform(1, kLayers), n % 4, rng.uniform(0, 15), true));
                     return jobs;
                   },
                   false});
  cases.push_back({"full-scale", 0.1, 0.2,
                   [](ilm::Rng& rng) {
                     std::vector<Job> jobs;
                     for (int pattern = 0; pattern < 4; ++pattern)
                       for (int layers = 1; layers <= kLayers; ++layers)
                         jobs.push_back(synthetic_job(rng, layers, rng.uniform(0, 3), rng.uniform(0, 15), pattern));
                     return jobs;
                   },
                   false});
  cases.push_back({"stalls", 0.6, 0.8, [](ilm::Rng& rng) { return mixed_jobs(rng, 16); }, false});
  cases.push_back({"back-to-back", 0.0, 0.0,
                   [](ilm::Rng& rng) {
                     std::vector<Job> jobs;
                     for (int n = 0; n < 3; ++n)
                       for (int layers = 1; layers <= kLayers; ++layers)
                         jobs.push_back(channel_job(rng, layers, rng.uniform(0, 3), rng.uniform(0, 15), false));
                     return jobs;
                   },
                   true});

  int passed = 0;
  int failed = 0;
  for (const Case& c : cases) {
    ilm::Rng rng(seed * 1000003u + std::hash<std::string>()(c.name));
    std::vector<Job> jobs = c.jobs(rng);
    Checker check;
    std::vector<std::pair<int, int>> period;
    Bench bench;
    bench.run(jobs, c.in_gap, c.out_stall, rng, check, c.timed ? &period : nullptr);
    std::string figure;
    if (c.timed) {
      // cycles from a header to the next, by layer count of the first job, against the limit
      int worst[9] = {};
      for (auto [layers, cycles] : period) worst[layers] = std::max(worst[layers], cycles);
      if (period.empty()) check.fail("no job period measured");
      for (int layers = 1; layers <= kLayers; ++layers) {
        if (worst[layers] == 0) check.fail("no period measured at " + std::to_string(layers) + " layers");
        if (worst[layers] > kJobCycleLimit)
          check.fail(std::to_string(layers) + " layers: " + std::to_string(worst[layers]) + " cycles per job");
        figure += " L" + std::to_string(layers) + "=" + std::to_string(worst[layers]);
      }
      std::printf("figure %s job cycles%s (limit %d)\n", c.name.c_str(), figure.c_str(), kJobCycleLimit);
    }
    if (check.errors == 0) {
      std::printf("PASS %s (%zu jobs)\n", c.name.c_str(), jobs.size());
      ++passed;
    } else {
      check.print_fail(c.name);
      ++failed;
    }
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
