#include <verilated.h>

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "../order_bench.h"
#include "Vilm_order_front_tb.h"
#include "ilm_chan.h"
#include "ilm_model.h"

using namespace order_bench;

namespace {

constexpr int kWatchdog = 4000;

uint64_t mask(int64_t value, int width) { return uint64_t(value) & ((uint64_t(1) << width) - 1); }

// jobs

struct Job {
  ilm::QrResult qr{};
  int layers = 1;
  int mode = 0;
  int list_size = 0;
  int codes[8] = {};
  cint r_rows[8][8];  // as the fill step writes them: entries at and below the diagonal are noise
  ilm::OrderTrace trace;
};

void finish_job(Job& job, ilm::Rng& rng) {
  for (int m = job.layers; m < 8; ++m) {
    job.qr.perm[m] = int(rng.bits(3));
    job.qr.inv_r_mant[m] = rng.bits(24);
    job.qr.inv_r_exp[m] = int(sign_extend(rng.bits(8), 8));
  }
  for (int k = 0; k < 8; ++k)
    for (int j = 0; j < 8; ++j)
      job.r_rows[k][j] = j >= job.layers ? cint(0, 0) : (j > k ? job.qr.r[k][j] : random_entry(rng));
  job.qr.q1.resize(size_t(kPorts));
  ilm::order_job(job.qr, kPorts, job.layers, job.codes, job.mode, job.list_size, &job.trace);
}

enum class Sigma { kInRange, kLow, kHigh, kZero, kTiny, kFull };

// a QR result of a random channel, as ilm_qr delivers it. kLow and kHigh put SIGMA at the ends of
// its range against the channel; kTiny and kFull replace sigma-hat by 1 and 2^24 - 1.
Job channel_job(ilm::Rng& rng, int layers, int mode, int list_size, Sigma sigma, bool zero = false) {
  ilm::QrJobIn in{config(), layers, {}, 0, 0};
  std::vector<cdouble> h =
      rng.uniform(0, 1) ? ilm::uplink_channel(kPorts, layers, ilm::Correlation{4.0 + rng.uniform(0, 26), 0.5, 30.0}, rng)
                        : ilm::uncorrelated_channel(kPorts, layers, rng);
  for (cdouble& v : h) v *= 1000.0;
  ilm::QuantizedPrb q = ilm::quantize_channel(h, rng.uniform(0, 3));
  in.prbs.push_back(ilm::QrPrb{zero, q.exponent, q.h});
  double ratio = std::ldexp(1.0, -8) * std::pow(2.0, 12.0 * rng.bits(16) / 65536.0);
  if (sigma == Sigma::kLow) ratio = std::ldexp(1.0, -8);
  if (sigma == Sigma::kHigh) ratio = std::ldexp(1.0, 4);
  set_sigma(in, ratio);
  if (sigma == Sigma::kZero) in.sigma_mant = 0;
  Job job;
  job.qr = ilm::qr_job(in);
  if (sigma == Sigma::kTiny) job.qr.sigma = 1;
  if (sigma == Sigma::kFull) job.qr.sigma = (1u << 24) - 1;
  job.layers = layers;
  job.mode = mode;
  job.list_size = list_size;
  random_codes(job.codes, rng);
  finish_job(job, rng);
  return job;
}

// random 24-bit R and Q words, which drive t, tau, zeta, D, the corrected rows and Psi into their
// clamps
Job synthetic_job(ilm::Rng& rng, int layers, int mode, int list_size, bool singular = false) {
  Job job;
  job.layers = layers;
  job.mode = mode;
  job.list_size = list_size;
  ilm::QrResult& qr = job.qr;
  qr.exponent = int(sign_extend(rng.bits(8), 8));
  qr.sigma = rng.uniform(0, 3) == 0 ? rng.bits(rng.uniform(1, 24)) : rng.bits(24);
  if (qr.sigma == 0) qr.sigma = 1;
  shuffled_rows(qr.perm, layers, rng);
  int shift = rng.uniform(0, 12);
  for (int k = 0; k < 8; ++k) {
    qr.inv_r_mant[k] = (1u << 23) | rng.bits(23);
    qr.inv_r_exp[k] = rng.uniform(-8, 23);
    for (int j = 0; j < 8; ++j) {
      cint value = random_entry(rng);
      qr.r[k][j] = cint(value.real() >> shift, value.imag() >> shift);
    }
  }
  // one f_k of 24 or more makes the job singular, as a zero r_kk does
  if (singular) qr.inv_r_exp[rng.uniform(0, layers - 1)] = rng.uniform(0, 1) ? 127 : rng.uniform(24, 30);
  qr.q1.assign(size_t(kPorts), {});
  for (int p = 0; p < kPorts; ++p)
    for (int m = 0; m < layers; ++m) qr.q1[size_t(p)][size_t(m)] = random_entry(rng);
  random_codes(job.codes, rng);
  finish_job(job, rng);
  return job;
}

// bench

struct Timing {
  int mode = 0;
  int layers = 0;
  long latency = 0;  // token taken to token offered
  long interval = 0;  // token taken to the step ready for the next one, with no output stall
};

bool lmmse_mode(int mode) { return mode != 1 && mode != 2; }

class Bench {
 public:
  explicit Bench(ilm::Rng& rng) : top_(new Vilm_order_front_tb) {
    for (int n = 0; n < int(top_->tok_bits.size()); ++n) top_->tok_bits[size_t(n)] = rng.bits(32);
    top_->clk = 0;
    top_->rst_n = 0;
    top_->in_valid = 0;
    top_->out_ready = 0;
    top_->r_we = 0;
    top_->gram_we = 0;
    for (int n = 0; n < 4; ++n) tick();
    top_->rst_n = 1;
    tick();
  }

  ~Bench() { top_->final(); }

  // in_gap and out_stall are the chances of an idle input cycle and of a refused token
  void run(std::vector<Job>& jobs, double in_gap, double out_stall, ilm::Rng& rng, Checker& check,
           std::vector<Timing>* timing) {
    size_t loaded = 0;      // jobs whose R and Gram rows are in their slot
    size_t offered = 0;     // jobs whose token was taken
    size_t current = 0;     // job in the step, or the next to come
    int load_row = 0;
    bool holding = false;   // the step holds job `current`
    long taken_at = 0;
    long offered_at = -1;
    bool stalled = false;
    long idle = 0;
    int holder = -1;
    while (current < jobs.size()) {
      // rows of the next job go to its slot once the job two before it has left
      top_->r_we = 0;
      top_->gram_we = 0;
      if (loaded < jobs.size() && loaded <= offered && loaded < current + 2) {
        write_rows(jobs[loaded], loaded, load_row);
        if (++load_row == jobs[loaded].layers) {
          load_row = 0;
          ++loaded;
        }
      }
      bool present = offered < loaded && offered == current && !holding &&
                     rng.uniform(0, 999) >= int(in_gap * 1000);
      if (present) set_token(jobs[offered]);
      top_->in_valid = present;
      bool ready_out = rng.uniform(0, 999) >= int(out_stall * 1000);
      top_->out_ready = ready_out;
      top_->eval();

      // saturations are registered, so the count seen now belongs to the job held a cycle ago
      if (holder >= 0) sat_seen_[size_t(holder)] += long(top_->sat_inc);
      else if (top_->sat_inc) check.fail("saturation counted with no job in the step");

      if (holding) {
        Job& job = jobs[current];
        if (top_->row_we || top_->psi_we) watch_writes(job, current, check);
        if (top_->out_valid && offered_at < 0) {
          offered_at = cycle_;
          complete(job, current, check);
        }
        if (top_->out_valid && !ready_out) stalled = true;
        if (top_->out_valid && ready_out) {
          token(job, current, check);
          if (timing && !stalled)
            timing->push_back({job.mode, job.layers, offered_at - taken_at, cycle_ + 1 - taken_at});
          holding = false;
          ++current;
          idle = 0;
        }
      } else if (top_->row_we || top_->psi_we || top_->out_valid) {
        check.fail("write or token with no job in the step");
      }
      holder = holding ? int(current) : -1;
      if (present && top_->in_ready) {
        holding = true;
        holder = int(current);
        ++offered;
        taken_at = cycle_;
        offered_at = -1;
        stalled = false;
        rows_seen_.assign(size_t(kLayers), 0);
        psi_seen_.assign(size_t(kLayers), 0);
        sat_seen_.resize(jobs.size(), 0);
      }
      if (++idle > kWatchdog) {
        check.fail("watchdog: job " + std::to_string(current) + " not done after " + std::to_string(kWatchdog) +
                   " cycles");
        return;
      }
      tick();
    }
    // a late increment would show here
    top_->in_valid = 0;
    top_->r_we = 0;
    top_->gram_we = 0;
    for (int n = 0; n < 4; ++n) {
      top_->eval();
      if (holder >= 0) sat_seen_[size_t(holder)] += long(top_->sat_inc);
      holder = -1;
      tick();
    }
    for (size_t n = 0; n < jobs.size(); ++n)
      if (sat_seen_[n] != jobs[n].trace.sat_front)
        check.fail("job " + std::to_string(n) + ": " + std::to_string(sat_seen_[n]) + " saturations, trace " +
                   std::to_string(jobs[n].trace.sat_front));
  }

 private:
  void tick() {
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    ++cycle_;
  }

  void write_rows(const Job& job, size_t index, int row) {
    const int slot = int(index % kRSlots);
    top_->r_we = 1;
    top_->r_waddr = uint32_t(slot * kLayers + row);
    top_->gram_we = 1;
    top_->gram_waddr = uint32_t(slot * kLayers + row);
    for (int m = 0; m < kLayers; ++m) {
      cint entry = job.r_rows[row][m];
      put_bits(top_->r_wdata.data(), 48 * m, 24, mask(entry.real(), 24));
      put_bits(top_->r_wdata.data(), 48 * m + 24, 24, mask(entry.imag(), 24));
      bool used = m >= row && m < job.layers;
      put_bits(top_->gram_wdata.data(), 2 * kGramW * m, kGramW, used ? mask(job.trace.gram[row][m][0], kGramW) : 0);
      put_bits(top_->gram_wdata.data(), 2 * kGramW * m + kGramW, kGramW,
               used ? mask(job.trace.gram[row][m][1], kGramW) : 0);
    }
  }

  void set_token(const Job& job) {
    top_->tok_layers = uint32_t(job.layers);
    top_->tok_mode = uint32_t(job.mode);
    top_->tok_list_size = uint32_t(job.list_size);
    top_->tok_sigma = job.qr.sigma;
    top_->tok_singular = job.trace.singular;
    uint64_t inv_exp = 0;
    for (int m = 0; m < 8; ++m) {
      inv_exp |= mask(job.qr.inv_r_exp[m], 8) << (8 * m);
      put_bits(top_->tok_inv_mant.data(), 24 * m, 24, job.qr.inv_r_mant[m]);
    }
    top_->tok_inv_exp = inv_exp;
  }

  void watch_writes(const Job& job, size_t index, Checker& check) {
    if (offered_seen()) check.fail("job " + std::to_string(index) + ": RAM write after the token was offered");
    if (top_->row_we) {
      int row = int(top_->row_waddr) - int(index % kRowSlots) * kLayers;
      if (job.trace.singular || row < 0 || row >= job.layers) {
        check.fail("job " + std::to_string(index) + ": row write to address " + std::to_string(top_->row_waddr));
      } else {
        if (rows_seen_[size_t(row)]++) check.fail(where(index, "row", row) + " written twice");
        ++row_writes;
        for (int b = 0; b < kLayers; ++b)
          for (int part = 0; part < 2; ++part) {
            int64_t want = b < job.layers ? job.trace.corrected[row][b][part] : 0;
            int64_t got = sign_extend(get_bits(top_->row_wdata.data(), 48 * b + 24 * part, 24), 24);
            if (got != want) {
              check.fail(where(index, "row", row) + " entry " + std::to_string(b) + (part ? " im" : " re") +
                         " is " + std::to_string(got) + ", trace " + std::to_string(want) + " (" +
                         (lmmse_mode(job.mode) ? "tau'" : "omega") + ")");
              return;
            }
          }
      }
    }
    if (top_->psi_we) {
      int row = int(top_->psi_waddr) - int(index % kPsiSlots) * kLayers;
      if (!job.trace.psi_valid || row < 0 || row >= job.layers) {
        check.fail("job " + std::to_string(index) + ": psi write to address " + std::to_string(top_->psi_waddr));
      } else {
        if (psi_seen_[size_t(row)]++) check.fail(where(index, "psi", row) + " written twice");
        ++psi_writes;
        for (int j = 0; j < kLayers; ++j)
          for (int part = 0; part < 2; ++part) {
            int64_t want = (j >= row && j < job.layers) ? job.trace.psi[row][j][part] : 0;
            int64_t got = sign_extend(get_bits(top_->psi_wdata.data(), 64 * j + 32 * part, 32), 32);
            if (got != want) {
              check.fail(where(index, "psi", row) + " entry " + std::to_string(j) + (part ? " im" : " re") +
                         " is " + std::to_string(got) + ", trace " + std::to_string(want));
              return;
            }
          }
      }
    }
  }

  bool offered_seen() const { return offered_flag_; }

  // every row is in its RAM before the token is offered
  void complete(const Job& job, size_t index, Checker& check) {
    offered_flag_ = true;
    for (int k = 0; k < job.layers && !job.trace.singular; ++k) {
      if (!rows_seen_[size_t(k)]) check.fail(where(index, "row", k) + " not written before the token");
      if (job.trace.psi_valid && !psi_seen_[size_t(k)])
        check.fail(where(index, "psi", k) + " not written before the token");
    }
  }

  void token(const Job& job, size_t index, Checker& check) {
    offered_flag_ = false;
    std::string name = "job " + std::to_string(index) + " token ";
    bool lmmse = lmmse_mode(job.mode);
    for (int k = 0; k < 8; ++k) {
      int64_t h = sign_extend(get_bits(top_->out_row_h.data(), kHW * k, kHW), kHW);
      int64_t want_h = (k < job.layers && !job.trace.singular) ? job.trace.h[k] : 0;
      if (h != want_h)
        check.fail(name + "row_h[" + std::to_string(k) + "] " + std::to_string(h) + ", trace " + std::to_string(want_h));
      int64_t mu = int64_t(get_bits(top_->out_row_mu.data(), kMuW * k, kMuW));
      int64_t want_mu = (k < job.layers && lmmse && !job.trace.singular) ? job.trace.row_mu[k] : 0;
      if (mu != want_mu)
        check.fail(name + "row_mu[" + std::to_string(k) + "] " + std::to_string(mu) + ", trace " +
                   std::to_string(want_mu));
    }
    if (!top_->out_rest_same) check.fail(name + "changed a field the front does not own");
  }

  std::unique_ptr<Vilm_order_front_tb> top_;
  long cycle_ = 0;
  std::vector<int> rows_seen_;
  std::vector<int> psi_seen_;
  std::vector<long> sat_seen_;
  bool offered_flag_ = false;

 public:
  long row_writes = 0;
  long psi_writes = 0;
};

struct Case {
  std::string name;
  double in_gap;
  double out_stall;
  std::function<std::vector<Job>(ilm::Rng&)> jobs;
  bool timed;
};

int random_mode(ilm::Rng& rng) { return rng.uniform(0, 9) == 0 ? 3 : rng.uniform(0, 2); }

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const uint64_t seed = parse_arguments(argc, argv).seed;
  std::printf("order front step test, %s configuration (%d ports, %d layers), seed %llu\n", kConfigName, kPorts,
              kLayers, (unsigned long long)seed);

  std::vector<Case> cases;
  const char* mode_names[] = {"lmmse", "df", "chase", "mode-3"};
  for (int mode = 0; mode < 4; ++mode)
    cases.push_back({std::string("channels-") + mode_names[mode], 0.2, 0.3,
                     [mode](ilm::Rng& rng) {
                       std::vector<Job> jobs;
                       for (int layers = 1; layers <= kLayers; ++layers)
                         for (int n = 0; n < 4; ++n)
                           jobs.push_back(channel_job(rng, layers, mode, rng.uniform(0, 15), Sigma::kInRange));
                       return jobs;
                     },
                     false});
  cases.push_back({"chase-list-0-1", 0.2, 0.3,
                   [](ilm::Rng& rng) {
                     std::vector<Job> jobs;
                     for (int layers = 1; layers <= kLayers; ++layers)
                       jobs.push_back(channel_job(rng, layers, 2, rng.uniform(0, 1), Sigma::kInRange));
                     return jobs;
                   },
                   false});
  const std::pair<const char*, Sigma> sigmas[] = {
      {"sigma-low-end", Sigma::kLow}, {"sigma-high-end", Sigma::kHigh}, {"sigma-hat-1", Sigma::kTiny},
      {"sigma-hat-full", Sigma::kFull}};
  for (auto [name, sigma] : sigmas)
    cases.push_back({name, 0.2, 0.3,
                     [sigma = sigma](ilm::Rng& rng) {
                       std::vector<Job> jobs;
                       for (int n = 0; n < 24; ++n)
                         jobs.push_back(channel_job(rng, rng.uniform(1, kLayers), random_mode(rng),
                                                    rng.uniform(0, 15), sigma));
                       return jobs;
                     },
                     false});
  cases.push_back({"singular", 0.2, 0.3,
                   [](ilm::Rng& rng) {
                     std::vector<Job> jobs;
                     for (int n = 0; n < 32; ++n) {
                       int kind = n % 4;
                       int mode = kind == 1 ? rng.uniform(1, 2) : random_mode(rng);
                       if (kind == 3)
                         jobs.push_back(synthetic_job(rng, rng.uniform(1, kLayers), mode, rng.uniform(0, 15), true));
                       else
                         jobs.push_back(channel_job(rng, rng.uniform(1, kLayers), mode, rng.uniform(0, 15),
                                                    kind == 1 ? Sigma::kZero : Sigma::kInRange, kind == 0));
                     }
                     return jobs;
                   },
                   false});
  cases.push_back({"sigma-zero-lmmse", 0.2, 0.3,
                   [](ilm::Rng& rng) {
                     std::vector<Job> jobs;
                     for (int n = 0; n < 12; ++n)
                       jobs.push_back(channel_job(rng, rng.uniform(1, kLayers), n % 2 ? 0 : 3, 0, Sigma::kZero));
                     return jobs;
                   },
                   false});
  cases.push_back({"synthetic-clamps", 0.2, 0.3,
                   [](ilm::Rng& rng) {
                     std::vector<Job> jobs;
                     for (int n = 0; n < 48; ++n)
                       jobs.push_back(synthetic_job(rng, rng.uniform(1, kLayers), random_mode(rng), rng.uniform(0, 15)));
                     return jobs;
                   },
                   false});
  cases.push_back({"stalls", 0.6, 0.8,
                   [](ilm::Rng& rng) {
                     std::vector<Job> jobs;
                     for (int n = 0; n < 16; ++n)
                       jobs.push_back(channel_job(rng, rng.uniform(1, kLayers), random_mode(rng), rng.uniform(0, 15),
                                                  Sigma::kInRange));
                     return jobs;
                   },
                   false});
  cases.push_back({"back-to-back", 0.0, 0.0,
                   [](ilm::Rng& rng) {
                     std::vector<Job> jobs;
                     for (int mode = 0; mode < 3; ++mode)
                       for (int layers = 1; layers <= kLayers; ++layers)
                         for (int n = 0; n < 3; ++n) {
                           int list = mode == 2 ? 8 : 1;
                           jobs.push_back(n == 2 ? synthetic_job(rng, layers, mode, list)
                                                 : channel_job(rng, layers, mode, list, Sigma::kInRange));
                         }
                     return jobs;
                   },
                   true});

  int passed = 0;
  int failed = 0;
  for (const Case& c : cases) {
    ilm::Rng rng(seed * 1000003u + std::hash<std::string>()(c.name));
    std::vector<Job> jobs = c.jobs(rng);
    Checker check;
    std::vector<Timing> timing;
    Bench bench(rng);
    bench.run(jobs, c.in_gap, c.out_stall, rng, check, c.timed ? &timing : nullptr);
    long saturations = 0;
    int singular = 0;
    for (const Job& job : jobs) {
      saturations += job.trace.sat_front;
      singular += job.trace.singular;
    }
    if (c.timed) {
      // cycles from the token taken to the step ready for the next, by program and layer count
      const char* programs[] = {"lmmse", "df", "chase-q8"};
      for (int program = 0; program < 3; ++program) {
        std::string figure;
        for (int layers = 1; layers <= kLayers; ++layers) {
          long worst = -1;
          long least = 1 << 30;
          for (const Timing& t : timing)
            if (t.mode == program && t.layers == layers) {
              worst = std::max(worst, t.interval);
              least = std::min(least, t.interval);
            }
          if (worst < 0) {
            check.fail(std::string("no interval measured for ") + programs[program] + " at " +
                       std::to_string(layers) + " layers");
            continue;
          }
          if (worst != least) check.fail(std::string(programs[program]) + " interval depends on the data");
          if (worst > kJobCycleLimit)
            check.fail(std::string(programs[program]) + " at " + std::to_string(layers) + " layers: " +
                       std::to_string(worst) + " cycles per job");
          figure += " L" + std::to_string(layers) + "=" + std::to_string(worst);
        }
        std::printf("figure front job interval %s%s (limit %d)\n", programs[program], figure.c_str(),
                    kJobCycleLimit);
      }
    }
    if (check.errors == 0) {
      std::printf("PASS %s (%zu jobs, %d singular, %ld row and %ld psi writes, %ld saturations)\n", c.name.c_str(),
                  jobs.size(), singular, bench.row_writes, bench.psi_writes, saturations);
      ++passed;
    } else {
      check.print_fail(c.name);
      ++failed;
    }
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
