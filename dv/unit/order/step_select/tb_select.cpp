#include <verilated.h>

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "../order_bench.h"
#include "Vilm_order_select_tb.h"
#include "ilm_chan.h"
#include "ilm_fixed.h"
#include "ilm_model.h"

using namespace order_bench;

namespace {

constexpr int kPiW = 31;
constexpr int kWatchdog = 5000;

// Schur recursion of every candidate on the traced Psi, written apart from the model. It sorts
// cases by the orders the candidates take and cross-checks the traced metrics.
struct Candidates {
  int order[8][8] = {};
  int64_t metric[8] = {};
};

wide clamp32(wide value) {
  const wide top = (wide(1) << 31) - 1;
  return std::max(-top - 1, std::min(top, value));
}

Candidates schur(const ilm::OrderTrace& trace) {
  Candidates out;
  const int n = trace.layers;
  for (int k = 0; k < n; ++k) {
    wide re[8][8] = {};
    wide im[8][8] = {};
    for (int i = 0; i < n; ++i)
      for (int j = i; j < n; ++j) {
        re[i][j] = re[j][i] = trace.psi[i][j][0];
        im[i][j] = trace.psi[i][j][1];
        im[j][i] = -wide(trace.psi[i][j][1]);
      }
    bool open[8] = {};
    for (int j = 0; j < n; ++j) open[j] = true;
    wide pi[8] = {};
    for (int u = 0; u < n; ++u) {
      int p = k;
      if (u > 0) {
        p = -1;
        for (int j = 0; j < n; ++j)
          if (open[j] && (p < 0 || re[j][j] < re[p][p])) p = j;
      }
      out.order[k][u] = p;
      open[p] = false;
      pi[u] = std::max(re[p][p], wide(1));
      int left = 0;
      for (int j = 0; j < n; ++j) left += open[j];
      if (left == 0) break;
      ilm::Rsqrt root = ilm::rsqrt(uint64_t(pi[u]));
      wide iota = ilm::rnd(wide(root.mant) * root.mant, 24);
      wide c_re[8] = {};
      wide c_im[8] = {};
      int shift[8] = {};
      for (int j = 0; j < n; ++j) {
        if (!open[j]) continue;
        wide x_re = re[p][j] * iota;
        wide x_im = im[p][j] * iota;
        int drop = std::max(0, bit_length(std::max(x_re < 0 ? -x_re : x_re, x_im < 0 ? -x_im : x_im)) - 22);
        c_re[j] = ilm::rnd(x_re, drop);
        c_im[j] = ilm::rnd(x_im, drop);
        shift[j] = std::max(0, 22 - 2 * root.exponent - drop);
      }
      wide next_re[8][8];
      wide next_im[8][8];
      for (int i = 0; i < n; ++i)
        for (int j = 0; j < n; ++j) {
          next_re[i][j] = re[i][j];
          next_im[i][j] = im[i][j];
        }
      for (int j = 0; j < n; ++j)
        for (int i = 0; i <= j; ++i) {
          if (!open[i] || !open[j]) continue;
          // W_ip c_j with W_ip = conj(W_pi)
          wide a_re = re[i][p];
          wide a_im = im[i][p];
          wide prod_re = a_re * c_re[j] - a_im * c_im[j];
          wide prod_im = a_re * c_im[j] + a_im * c_re[j];
          if (i < j) {
            next_re[i][j] = clamp32(re[i][j] - ilm::rnd(prod_re, shift[j]));
            next_im[i][j] = clamp32(im[i][j] - ilm::rnd(prod_im, shift[j]));
            next_re[j][i] = next_re[i][j];
            next_im[j][i] = -next_im[i][j];
          } else {
            next_re[j][j] = clamp32(re[j][j] - ilm::rnd(prod_re, shift[j]));
            next_im[j][j] = 0;
          }
        }
      for (int i = 0; i < n; ++i)
        for (int j = 0; j < n; ++j) {
          re[i][j] = next_re[i][j];
          im[i][j] = next_im[i][j];
        }
    }
    int code = trace.layer_code[trace.qr.perm[k] & 7];
    int q = std::min(trace.list_size, 8);
    int g = 0;
    if (code >= 1 && code <= 4 && q >= 2) g = q == 2 ? 1 : q == 3 ? 2 : code == 1 ? -1 : q == 8 ? 3 : 2;
    wide metric = g >= 0 ? ilm::floor_shift(pi[0], g) : 0;
    for (int u = 1; u < n; ++u) metric = std::max(metric, pi[u]);
    out.metric[k] = int64_t(metric);
  }
  return out;
}

// candidates a and b keep the rows other than a and b in different orders
bool orders_differ(const Candidates& c, int layers, int a, int b) {
  std::vector<int> first;
  std::vector<int> second;
  for (int u = 0; u < layers; ++u) {
    if (c.order[a][u] != b && c.order[a][u] != a) first.push_back(c.order[a][u]);
    if (c.order[b][u] != a && c.order[b][u] != b) second.push_back(c.order[b][u]);
  }
  return first != second;
}

int differing_pairs(const Candidates& c, int layers) {
  int pairs = 0;
  for (int a = 0; a < layers; ++a)
    for (int b = a + 1; b < layers; ++b) pairs += orders_differ(c, layers, a, b);
  return pairs;
}

// jobs

struct Job {
  ilm::QrResult qr{};
  int layers = 1;
  int mode = 0;
  int list_size = 0;
  int codes[8] = {};
  std::vector<uint32_t> fill;
  ilm::OrderTrace trace;
  bool selects = false;
};

int token_words(Vilm_order_select_tb& top) { return int(sizeof(top.tok_fill) / sizeof(top.tok_fill[0])); }

void finish_job(Job& job, ilm::Rng& rng, int fill_words) {
  job.list_size &= 15;
  for (int m = job.layers; m < 8; ++m) {
    job.qr.perm[m] = 0;
    job.qr.inv_r_mant[m] = 0;
    job.qr.inv_r_exp[m] = 0;
  }
  job.qr.q1.resize(size_t(kPorts));
  job.fill.resize(size_t(fill_words));
  for (uint32_t& word : job.fill) word = rng.bits(32);
  ilm::order_job(job.qr, kPorts, job.layers, job.codes, job.mode, job.list_size, &job.trace);
  job.selects = job.mode == 2 && job.list_size >= 2 && job.layers >= 2 && !job.trace.singular;
}

enum Channel { kUncorrelated, kKronecker, kCopied };

// a QR result of a random channel, as ilm_qr delivers it
Job channel_job(ilm::Rng& rng, int fill_words, int layers, int mode, int list_size, Channel channel,
                bool zero_sigma = false, double snr_db = -1) {
  ilm::QrJobIn in{config(), layers, {}, 0, 0};
  std::vector<cdouble> h;
  if (channel == kKronecker)
    h = ilm::uplink_channel(kPorts, layers, ilm::Correlation{2.0 + rng.uniform(0, 30), 0.5, double(rng.uniform(-60, 60))}, rng);
  else
    h = ilm::uncorrelated_channel(kPorts, layers, rng);
  if (channel == kCopied && layers > 1) {
    int from = rng.uniform(0, layers - 1);
    int to = (from + rng.uniform(1, layers - 1)) % layers;
    for (int p = 0; p < kPorts; ++p) h[size_t(to) * kPorts + p] = h[size_t(from) * kPorts + p];
  }
  for (cdouble& v : h) v *= 1000.0;
  ilm::QuantizedPrb q = ilm::quantize_channel(h, rng.uniform(0, 3));
  in.prbs.push_back(ilm::QrPrb{false, q.exponent, q.h});
  set_sigma_db(in, snr_db >= 0 ? snr_db : rng.uniform(-10, 40), zero_sigma);
  Job job;
  job.qr = ilm::qr_job(in);
  job.layers = layers;
  job.mode = mode;
  job.list_size = list_size;
  random_codes(job.codes, rng);
  finish_job(job, rng, fill_words);
  return job;
}

// random R and scales, which no channel gives, for large and saturated Psi and W
Job synthetic_job(ilm::Rng& rng, int fill_words, int layers, int list_size, int pattern) {
  Job job;
  job.layers = layers;
  job.mode = 2;
  job.list_size = list_size;
  ilm::QrResult& qr = job.qr;
  qr.exponent = int(sign_extend(rng.bits(8), 8));
  qr.sigma = (1u << 23) | rng.bits(23);
  shuffled_rows(qr.perm, layers, rng);
  for (int k = 0; k < 8; ++k) {
    qr.inv_r_mant[k] = (1u << 23) | rng.bits(23);
    qr.inv_r_exp[k] = pattern == 0 ? rng.uniform(14, 23) : pattern == 1 ? rng.uniform(-8, 23) : rng.uniform(0, 10);
  }
  const int32_t high = (1 << 23) - 1;
  for (int k = 0; k < 8; ++k)
    for (int j = 0; j < 8; ++j) {
      qr.r[k][j] = random_entry(rng);
      if (pattern == 2) qr.r[k][j] = cint(rng.uniform(0, 1) ? high : -high, rng.uniform(0, 1) ? high : -high);
    }
  qr.q1.assign(size_t(kPorts), {});
  for (int p = 0; p < kPorts; ++p)
    for (int m = 0; m < layers; ++m) qr.q1[size_t(p)][size_t(m)] = random_entry(rng);
  random_codes(job.codes, rng);
  finish_job(job, rng, fill_words);
  return job;
}

// bench

struct Timing {
  int layers;
  bool selects;
  int cycles;
};

class Bench {
 public:
  Bench() : top_(new Vilm_order_select_tb) {
    top_->clk = 0;
    top_->rst_n = 0;
    top_->in_valid = 0;
    top_->out_ready = 0;
    top_->psi_we = 0;
    top_->other_valid = 0;
    for (int n = 0; n < 4; ++n) tick();
    top_->rst_n = 1;
    tick();
  }

  ~Bench() { top_->final(); }

  Vilm_order_select_tb& top() { return *top_; }

  // runs the jobs through the step. in_gap and out_stall are the chances of an idle input cycle
  // and of a refused token, other the chance that the second rsqrt requester asks in a cycle.
  // timing, when given, receives the cycles from each accepted token to the next for jobs
  // that met no gap or stall.
  void run(std::vector<Job>& jobs, double in_gap, double out_stall, double other, ilm::Rng& rng,
           Checker& check, std::vector<Timing>* timing) {
    size_t written = 0;   // jobs whose Psi is in its slot
    size_t offered = 0;   // jobs accepted by the step
    size_t finished = 0;  // jobs that left the step
    int write_row = 0;
    bool presenting = false;
    uint64_t idle = 0;
    uint64_t last_accept = 0;
    bool clean = false;
    int sat = 0;
    int reads = 0;
    while (finished < jobs.size()) {
      // Psi of the next job into its slot once the job two ahead of it has left
      top_->psi_we = 0;
      if (written < jobs.size() && written < finished + kPsiSlots) {
        Job& job = jobs[written];
        if (!job.trace.psi_valid || job.layers < 2) {
          ++written;
        } else {
          write_psi(job, int(written % kPsiSlots), write_row);
          if (++write_row == job.layers) {
            write_row = 0;
            ++written;
          }
        }
      }
      if (!presenting && offered < written && rng.uniform(0, 999) >= int(in_gap * 1000)) {
        present(jobs[offered]);
        presenting = true;
      }
      top_->in_valid = presenting;
      bool ready_out = rng.uniform(0, 999) >= int(out_stall * 1000);
      top_->out_ready = ready_out;
      if (!other_held_) {
        other_held_ = rng.uniform(0, 999) < int(other * 1000);
        top_->other_value = (uint64_t(rng.bits(32)) << 8) | rng.bits(8);
      }
      top_->other_valid = other_held_;
      top_->eval();

      sat += top_->sat_inc;
      reads += top_->psi_read;
      if (top_->other_valid && top_->other_ready) other_held_ = false;
      if (finished < offered && top_->out_valid && !ready_out) clean = false;
      if (top_->out_valid && top_->out_ready) {
        if (finished >= offered) {
          check.fail("token offered with no job in the step");
        } else {
          result(jobs[finished], finished, sat, reads, check);
          sat = 0;
          reads = 0;
          ++finished;
        }
        idle = 0;
      }
      if (presenting && top_->in_ready) {
        if (timing && offered > 0 && clean)
          timing->push_back({jobs[offered - 1].layers, jobs[offered - 1].selects, int(cycle_ - last_accept)});
        last_accept = cycle_;
        clean = true;
        presenting = false;
        ++offered;
      } else if (!presenting && offered < jobs.size() && top_->in_ready) {
        clean = false;
      }
      if (++idle > kWatchdog) {
        check.fail("watchdog: no token out for " + std::to_string(kWatchdog) + " cycles, job " +
                   std::to_string(finished));
        return;
      }
      tick();
    }
    // nothing may be counted after the last job
    for (int n = 0; n < 40; ++n) {
      top_->in_valid = 0;
      top_->other_valid = 0;
      top_->eval();
      if (top_->sat_inc) check.fail("saturations counted with no job in the step");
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

  void write_psi(const Job& job, int slot, int row) {
    top_->psi_we = 1;
    top_->psi_waddr = uint32_t(slot * kLayers + row);
    uint32_t* data = top_->psi_wdata.data();
    for (size_t n = 0; n < sizeof(top_->psi_wdata) / sizeof(uint32_t); ++n) data[n] = 0;
    for (int j = row; j < job.layers; ++j) {
      put_bits(data, j * 2 * kPsiW, kPsiW, uint64_t(job.trace.psi[row][j][0]) & 0xffffffffu);
      put_bits(data, j * 2 * kPsiW + kPsiW, kPsiW, uint64_t(job.trace.psi[row][j][1]) & 0xffffffffu);
    }
  }

  void present(const Job& job) {
    uint32_t codes = 0;
    uint32_t perm = 0;
    for (int m = 0; m < 8; ++m) {
      codes |= uint32_t(job.codes[m] & 15) << (4 * m);
      perm |= uint32_t(job.qr.perm[m] & 7) << (3 * m);
    }
    for (size_t n = 0; n < job.fill.size(); ++n) top_->tok_fill[n] = job.fill[n];
    top_->tok_layers = job.layers;
    top_->tok_mode = job.mode;
    top_->tok_list_size = job.list_size;
    top_->tok_layer_code = codes;
    top_->tok_perm = perm;
    top_->tok_singular = job.trace.singular;
  }

  void result(const Job& job, size_t index, int sat, int reads, Checker& check) {
    char name[96];
    std::snprintf(name, sizeof name, "job %zu (L=%d mode %d q=%d): ", index, job.layers, job.mode, job.list_size);
    if (bool(top_->out_first_valid) != job.selects)
      check.fail(std::string(name) + "first_valid " + std::to_string(int(top_->out_first_valid)));
    if (job.selects && int(top_->out_first) != job.trace.first)
      check.fail(std::string(name) + "first " + std::to_string(int(top_->out_first)) + ", trace " +
                 std::to_string(job.trace.first));
    if (!job.selects && top_->out_first != 0) check.fail(std::string(name) + "first set without a selection");
    if (!top_->out_rest_same) check.fail(std::string(name) + "token fields of other steps changed");
    if (sat != job.trace.sat_select)
      check.fail(std::string(name) + "saturations " + std::to_string(sat) + ", trace " +
                 std::to_string(job.trace.sat_select));
    if (reads != (job.selects ? job.layers : 0))
      check.fail(std::string(name) + std::to_string(reads) + " Psi rows read");
    if (job.selects)
      for (int k = 0; k < job.layers; ++k) {
        int64_t metric = int64_t(get_bits(top_->cand_metric.data(), k * kPiW, kPiW));
        if (metric != job.trace.metric[k])
          check.fail(std::string(name) + "candidate " + std::to_string(k) + " metric " + std::to_string(metric) +
                     ", trace " + std::to_string(job.trace.metric[k]));
      }
  }

  std::unique_ptr<Vilm_order_select_tb> top_;
  uint64_t cycle_ = 0;
  bool other_held_ = false;
};

struct Case {
  std::string name;
  double in_gap;
  double out_stall;
  double other;
  std::function<std::vector<Job>(ilm::Rng&, int)> jobs;
  // 1 measures the job period against the limit, 2 only reports it
  int timed;
  // a property the case's jobs must show, so that it cannot pass without its point
  std::function<std::string(const std::vector<Job>&)> needs;
};

Channel any_channel(ilm::Rng& rng) { return Channel(rng.uniform(0, 2)); }

std::vector<Job> mixed_jobs(ilm::Rng& rng, int fill, int count) {
  std::vector<Job> jobs;
  for (int n = 0; n < count; ++n)
    jobs.push_back(channel_job(rng, fill, rng.uniform(1, kLayers), rng.uniform(0, 3), rng.uniform(0, 15),
                               any_channel(rng), rng.uniform(0, 15) == 0));
  return jobs;
}

int ties(const Job& job) {
  if (!job.selects) return 0;
  int64_t best = job.trace.metric[job.trace.first];
  int count = 0;
  for (int k = 0; k < job.layers; ++k) count += k != job.trace.first && job.trace.metric[k] == best;
  return count;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const uint64_t seed = parse_arguments(argc, argv).seed;
  int fill = 0;
  int lanes = 0;
  {
    Bench probe;
    fill = token_words(probe.top());
    lanes = probe.top().select_lanes;
  }
  std::printf("order select step test, %s configuration (%d ports, %d layers, %d selection lanes), seed %llu\n",
              kConfigName, kPorts, kLayers, lanes, (unsigned long long)seed);

  std::vector<Case> cases;
  auto none = [](const std::vector<Job>&) { return std::string(); };

  // every list size at every layer count, codes drawn per layer
  cases.push_back({"list-sizes", 0.2, 0.3, 0.2,
                   [](ilm::Rng& rng, int fill) {
                     std::vector<Job> jobs;
                     for (int layers = 1; layers <= kLayers; ++layers)
                       for (int q = 0; q <= 9; ++q)
                         jobs.push_back(channel_job(rng, fill, layers, 2, q == 9 ? rng.uniform(9, 15) : q, any_channel(rng)));
                     return jobs;
                   },
                   0, none});

  // one code on every layer, then mixes, invalid codes among them
  cases.push_back({"modulation-mix", 0.1, 0.2, 0.2,
                   [](ilm::Rng& rng, int fill) {
                     std::vector<Job> jobs;
                     for (int code = 0; code <= 5; ++code)
                       for (int q : {2, 3, 4, 7, 8}) {
                         Job job = channel_job(rng, fill, kLayers, 2, q, any_channel(rng));
                         for (int m = 0; m < 8; ++m) job.codes[m] = code == 5 ? rng.uniform(5, 15) : code;
                         finish_job(job, rng, fill);
                         jobs.push_back(job);
                       }
                     for (int n = 0; n < 24; ++n) {
                       Job job = channel_job(rng, fill, rng.uniform(2, kLayers), 2, rng.uniform(2, 8), any_channel(rng));
                       for (int m = 0; m < 8; ++m) job.codes[m] = rng.uniform(0, 5) == 0 ? rng.uniform(0, 15) : rng.uniform(1, 4);
                       finish_job(job, rng, fill);
                       jobs.push_back(job);
                     }
                     return jobs;
                   },
                   0, none});

  // jobs the step passes on: other modes, list size 0 or 1, one layer, singular
  cases.push_back({"pass-through", 0.2, 0.3, 0.2,
                   [](ilm::Rng& rng, int fill) {
                     std::vector<Job> jobs;
                     for (int layers = 1; layers <= kLayers; ++layers) {
                       for (int mode = 0; mode < 4; ++mode)
                         jobs.push_back(channel_job(rng, fill, layers, mode, mode == 2 ? rng.uniform(0, 1) : rng.uniform(0, 15),
                                                    any_channel(rng)));
                       jobs.push_back(channel_job(rng, fill, layers, 2, rng.uniform(2, 8), any_channel(rng), true));
                       jobs.push_back(channel_job(rng, fill, layers, 2, rng.uniform(2, 8), any_channel(rng)));
                     }
                     return jobs;
                   },
                   0, none});

  // Chase at the full layer count, the jobs of a search whose candidates disagree most on the order
  // of the other rows. All pairs disagreeing is too rare to search for (none in 6,000 channels at 8
  // layers, and never more than 4 of 6 pairs at 4 layers), so the case asks for two thirds of them.
  cases.push_back({"distinct-orders", 0.1, 0.2, 0.2,
                   [](ilm::Rng& rng, int fill) {
                     std::vector<std::pair<int, Job>> found;
                     for (int attempt = 0; attempt < 2000; ++attempt) {
                       Job job = channel_job(rng, fill, kLayers, 2, rng.uniform(2, 8), rng.uniform(0, 1) ? kKronecker : kUncorrelated,
                                             false, rng.uniform(0, 30));
                       if (!job.selects) continue;
                       found.push_back({differing_pairs(schur(job.trace), kLayers), job});
                       std::stable_sort(found.begin(), found.end(),
                                        [](const auto& a, const auto& b) { return a.first > b.first; });
                       if (found.size() > 6) found.pop_back();
                     }
                     std::vector<Job> jobs;
                     for (auto& entry : found) jobs.push_back(entry.second);
                     return jobs;
                   },
                   0,
                   [](const std::vector<Job>& jobs) {
                     const int pairs = kLayers * (kLayers - 1) / 2;
                     for (const Job& job : jobs)
                       if (3 * differing_pairs(schur(job.trace), kLayers) < 2 * pairs)
                         return std::string("a job has fewer than two thirds of its candidate pairs in different orders");
                     return jobs.empty() ? std::string("no job found") : std::string();
                   }});

  // equal metrics, so that k* is the lowest of the tied candidates
  cases.push_back({"tied-scores", 0.1, 0.2, 0.2,
                   [](ilm::Rng& rng, int fill) {
                     std::vector<Job> jobs;
                     for (int attempt = 0; attempt < 3000 && jobs.size() < 12; ++attempt) {
                       int layers = rng.uniform(2, kLayers);
                       Job job = attempt % 2 ? channel_job(rng, fill, layers, 2, rng.uniform(2, 8), kCopied, false, rng.uniform(30, 60))
                                             : synthetic_job(rng, fill, layers, rng.uniform(2, 8), 2);
                       if (ties(job) > 0) jobs.push_back(job);
                     }
                     return jobs;
                   },
                   0,
                   [](const std::vector<Job>& jobs) {
                     return jobs.size() < 4 ? std::string("fewer than 4 jobs with tied metrics") : std::string();
                   }});

  // Psi and W far beyond any channel, with saturations of W
  cases.push_back({"saturation", 0.1, 0.2, 0.2,
                   [](ilm::Rng& rng, int fill) {
                     std::vector<Job> jobs;
                     for (int pattern = 0; pattern < 3; ++pattern)
                       for (int layers = 2; layers <= kLayers; ++layers)
                         for (int n = 0; n < 2; ++n) jobs.push_back(synthetic_job(rng, fill, layers, rng.uniform(2, 8), pattern));
                     return jobs;
                   },
                   0,
                   [](const std::vector<Job>& jobs) {
                     for (const Job& job : jobs)
                       if (job.selects && job.trace.sat_select > 0) return std::string();
                     return std::string("no job saturates W");
                   }});

  cases.push_back({"stalls", 0.6, 0.8, 0.6, [](ilm::Rng& rng, int fill) { return mixed_jobs(rng, fill, 40); }, 0, none});

  // a busy second rsqrt requester, every job a selection
  cases.push_back({"rsqrt-contention", 0.0, 0.0, 0.9,
                   [](ilm::Rng& rng, int fill) {
                     std::vector<Job> jobs;
                     for (int n = 0; n < 3; ++n)
                       for (int layers = 2; layers <= kLayers; ++layers)
                         jobs.push_back(channel_job(rng, fill, layers, 2, rng.uniform(2, 8), any_channel(rng)));
                     return jobs;
                   },
                   2, none});

  cases.push_back({"back-to-back", 0.0, 0.0, 0.0,
                   [](ilm::Rng& rng, int fill) {
                     std::vector<Job> jobs;
                     for (int n = 0; n < 3; ++n)
                       for (int layers = 1; layers <= kLayers; ++layers) {
                         jobs.push_back(channel_job(rng, fill, layers, 2, rng.uniform(2, 8), any_channel(rng)));
                         jobs.push_back(channel_job(rng, fill, layers, 2, rng.uniform(2, 8), any_channel(rng)));
                       }
                     return jobs;
                   },
                   1, none});

  int passed = 0;
  int failed = 0;
  for (const Case& c : cases) {
    ilm::Rng rng(seed * 1000003u + std::hash<std::string>()(c.name));
    std::vector<Job> jobs = c.jobs(rng, fill);
    Checker check;
    std::string missing = c.needs(jobs);
    if (!missing.empty()) check.fail(missing);
    for (const Job& job : jobs)
      if (job.selects) {
        Candidates own = schur(job.trace);
        for (int k = 0; k < job.layers; ++k)
          if (own.metric[k] != job.trace.metric[k]) {
            check.fail("bench recursion and trace differ in a metric");
            break;
          }
      }
    std::vector<Timing> timing;
    Bench bench;
    bench.run(jobs, c.in_gap, c.out_stall, c.other, rng, check, c.timed ? &timing : nullptr);
    int selections = 0;
    int tied = 0;
    int saturated = 0;
    int least_pairs = kLayers * (kLayers - 1) / 2;
    for (const Job& job : jobs) {
      if (job.selects && job.layers == kLayers) least_pairs = std::min(least_pairs, differing_pairs(schur(job.trace), kLayers));
      selections += job.selects;
      tied += ties(job) > 0;
      saturated += job.selects && job.trace.sat_select > 0;
    }
    if (c.timed) {
      // cycles from one accepted token to the next, selections only, against the limit
      int worst[9] = {};
      int least[9] = {};
      for (const Timing& t : timing)
        if (t.selects) {
          worst[t.layers] = std::max(worst[t.layers], t.cycles);
          least[t.layers] = least[t.layers] ? std::min(least[t.layers], t.cycles) : t.cycles;
        }
      // without a second requester the period depends on the layer count alone
      if (c.other == 0)
        for (int layers = 2; layers <= kLayers; ++layers)
          if (least[layers] != worst[layers])
            check.fail(std::to_string(layers) + " layers: periods from " + std::to_string(least[layers]) + " to " +
                       std::to_string(worst[layers]) + " cycles");
      std::string figure;
      for (int layers = 2; layers <= kLayers; ++layers) {
        if (worst[layers] == 0) check.fail("no job period measured at " + std::to_string(layers) + " layers");
        if (c.timed == 1 && worst[layers] > kJobCycleLimit)
          check.fail(std::to_string(layers) + " layers: " + std::to_string(worst[layers]) + " cycles per job");
        figure += " L" + std::to_string(layers) + "=" + std::to_string(worst[layers]);
      }
      std::printf("figure %s selection cycles per job, worst%s (%s)\n", c.name.c_str(), figure.c_str(),
                  c.timed == 1 ? ("limit " + std::to_string(kJobCycleLimit)).c_str() : "not checked");
    }
    if (check.errors == 0) {
      std::printf("PASS %s (%zu jobs, %d selections, %d with tied metrics, %d saturating W", c.name.c_str(),
                  jobs.size(), selections, tied, saturated);
      if (c.name == "distinct-orders")
        std::printf(", at least %d of %d candidate pairs in different orders", least_pairs, kLayers * (kLayers - 1) / 2);
      std::printf(")\n");
      ++passed;
    } else {
      check.print_fail(c.name);
      ++failed;
    }
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
