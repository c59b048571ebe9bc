#include <verilated.h>
#include <verilated_cov.h>

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <fstream>
#include <memory>
#include <string>
#include <type_traits>
#include <vector>

#include "Vilm_qr_tb.h"
#include "ilm_chan.h"
#include "ilm_fixed.h"
#include "ilm_model.h"

using ilm::cdouble;
using ilm::cint;

namespace {

#if defined(ILM_QR_TB_WIDE)
}  // namespace

namespace ilm {
Config cfg_wide();
}  // namespace ilm

namespace {

constexpr int kPorts = 64;
constexpr int kLayers = 16;
constexpr int kLanes = 4;
constexpr int kJobCycleLimit = 800;
const char* const kConfigName = "wide";
ilm::Config bench_cfg() { return ilm::cfg_wide(); }
#elif defined(ILM_QR_TB_IMPL)
constexpr int kPorts = 8;
constexpr int kLayers = 4;
constexpr int kLanes = 2;
constexpr int kJobCycleLimit = 400;
const char* const kConfigName = "impl";
ilm::Config bench_cfg() { return ilm::cfg_impl(); }
#else
constexpr int kPorts = 32;
constexpr int kLayers = 8;
constexpr int kLanes = 2;
constexpr int kJobCycleLimit = 400;
const char* const kConfigName = "ref";
ilm::Config bench_cfg() { return ilm::cfg_ref(); }
#endif

// widths of the bench ports, as the package functions ports_per_beat and layer_w
constexpr int kBeatPorts = kPorts / 4 > 8 ? kPorts / 4 : 8;
constexpr int kLayerBits = kLayers > 8 ? 4 : 3;

constexpr int kRsqrtLatency = 10;
constexpr int kJobIntervalBudget = 200;
constexpr int kTimingJobs = 24;

struct TbJob {
  ilm::QrJobIn in;
  int dir = 0;
  // a short group's model input, formed by the bench's own averaging rule
  bool has_equivalent = false;
  ilm::QrJobIn equivalent;
  int seq = 0;
  int tag = 0;
  int group = 0;
  bool in_range = true;
  std::string label;
};

struct Stats {
  int errors = 0;
  long jobs_checked = 0;
  long downlink_checked = 0;
  long probes_checked = 0;
  long saturations_expected = 0;
  long saturations_seen = 0;
};

Stats stats;

void fail(const std::string& text) {
  if (stats.errors < 40) std::printf("ERROR: %s\n", text.c_str());
  ++stats.errors;
}

// bits of wide Verilator ports

template <typename W, typename std::enable_if<!std::is_integral<W>::value, int>::type = 0>
uint64_t field(const W& words, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    int position = lsb + bit;
    if ((words[position / 32] >> (position % 32)) & 1u) value |= uint64_t(1) << bit;
  }
  return value;
}

// a port of 64 bits or fewer is a plain integer
template <typename W, typename std::enable_if<std::is_integral<W>::value, int>::type = 0>
uint64_t field(W word, int lsb, int width) {
  uint64_t mask = width >= 64 ? ~uint64_t(0) : (uint64_t(1) << width) - 1;
  return (uint64_t(word) >> lsb) & mask;
}

int64_t signed_field(uint64_t value, int width) {
  if (value & (uint64_t(1) << (width - 1))) return int64_t(value) - (int64_t(1) << width);
  return int64_t(value);
}

// stimulus

ilm::QrPrb quantized_prb(const std::vector<cdouble>& h, int headroom) {
  ilm::QuantizedPrb q = ilm::quantize_channel(h, headroom);
  ilm::QrPrb prb;
  prb.zero = false;
  prb.exponent = q.exponent;
  prb.h = q.h;
  return prb;
}

std::vector<cdouble> perturbed(const std::vector<cdouble>& h, double amount, ilm::Rng& rng) {
  std::vector<cdouble> out = h;
  for (cdouble& value : out) value += amount * std::abs(value) * rng.complex_normal(1.0);
  return out;
}

double group_hmax(const ilm::QrJobIn& in) {
  std::vector<cdouble> h = ilm::group_average(in);
  double best = 0;
  for (const cdouble& value : h) best = std::max({best, std::abs(value.real()), std::abs(value.imag())});
  return best;
}

// sigma = ratio * h_max, as a 16-bit mantissa and 6-bit exponent
void set_sigma(ilm::QrJobIn& in, double ratio) {
  double hmax = group_hmax(in);
  if (hmax == 0) hmax = 1000.0;
  double sigma = ratio * hmax;
  int exponent = int(std::floor(std::log2(sigma))) - 15;
  exponent = std::clamp(exponent, -32, 31);
  long mant = std::lround(sigma / std::ldexp(1.0, exponent));
  mant = std::clamp(mant, 1L, 65535L);
  in.sigma_mant = uint16_t(mant);
  in.sigma_exp = exponent;
}

TbJob make_job(int layers, int group_size, const std::vector<cdouble>& h, double ratio,
               ilm::Rng& rng, const std::string& label, bool vary_prbs = true) {
  TbJob job;
  job.in.cfg = bench_cfg();
  job.in.layers = layers;
  for (int p = 0; p < group_size; ++p) {
    std::vector<cdouble> hp = vary_prbs ? perturbed(h, 0.05, rng) : h;
    for (cdouble& value : hp) value *= std::ldexp(1.0, rng.uniform(-3, 3));
    job.in.prbs.push_back(quantized_prb(hp, rng.uniform(0, 2)));
  }
  set_sigma(job.in, ratio);
  job.label = label;
  return job;
}

ilm::QrJobIn with_dir(const ilm::QrJobIn& job_in, int dir) {
  ilm::QrJobIn in = job_in;
  in.dir = dir ? ilm::kDirDl : ilm::kDirUl;
  return in;
}

bool same_result(const ilm::QrResult& a, const ilm::QrResult& b, int layers) {
  if (a.exponent != b.exponent || a.sigma != b.sigma || a.q1 != b.q1) return false;
  for (int m = 0; m < layers; ++m) {
    if (a.perm[m] != b.perm[m] || a.inv_r_mant[m] != b.inv_r_mant[m] ||
        a.inv_r_exp[m] != b.inv_r_exp[m])
      return false;
    for (int k = 0; k < layers; ++k)
      if (a.r[k][m] != b.r[k][m]) return false;
  }
  return true;
}

// A group of 3 PRBs accumulates v = rnd(699051 u, 14) per block. With the three blocks at one
// exponent e, the sum x equals 32 (a1 + a2 + a3) + b, which a 4-PRB group with three blocks at e
// and a fourth at e - 5 accumulates exactly, with the same g = 2. The model's result for that
// group cross-checks its own 3-PRB rule.
void make_equivalent(TbJob& job) {
  const ilm::QrJobIn& in = job.in;
  ilm::QrJobIn eq = in;
  eq.prbs.assign(4, ilm::QrPrb{});
  for (int p = 0; p < 4; ++p) {
    eq.prbs[size_t(p)].zero = false;
    eq.prbs[size_t(p)].exponent = p < 3 ? in.prbs[0].exponent : in.prbs[0].exponent - 5;
    eq.prbs[size_t(p)].h.assign(in.prbs[0].h.size(), cint(0, 0));
  }
  auto rnd14 = [](int64_t value) { return (value + (int64_t(1) << 13)) >> 14; };
  for (size_t n = 0; n < in.prbs[0].h.size(); ++n) {
    int64_t x[2] = {0, 0};
    for (const ilm::QrPrb& prb : in.prbs) {
      cint u = job.dir ? std::conj(prb.h[n]) : prb.h[n];
      x[0] += rnd14(int64_t(u.real()) * 699051);
      x[1] += rnd14(int64_t(u.imag()) * 699051);
    }
    int parts[4][2];
    for (int i = 0; i < 2; ++i) {
      int64_t a = (x[i] + 16) >> 5;
      int64_t b = x[i] - 32 * a;
      int64_t third = a / 3;
      parts[0][i] = int(third);
      parts[1][i] = int(third);
      parts[2][i] = int(a - 2 * third);
      parts[3][i] = int(b);
    }
    // conjugated back, since the model conjugates a downlink job on load
    for (int p = 0; p < 4; ++p) {
      cint value(parts[p][0], parts[p][1]);
      eq.prbs[size_t(p)].h[n] = job.dir ? std::conj(value) : value;
    }
  }
  job.equivalent = eq;
  job.has_equivalent = true;
}

// three PRBs at one exponent, parts below 24,000 so that the equivalent group fits 16 bits
TbJob short_group_job(int layers, const std::vector<cdouble>& h, double ratio, int dir,
                      ilm::Rng& rng) {
  TbJob job;
  job.in.cfg = bench_cfg();
  job.in.layers = layers;
  job.dir = dir;
  ilm::QrPrb first = quantized_prb(h, 1);
  double scale = std::ldexp(1.0, -first.exponent);
  for (int p = 0; p < 3; ++p) {
    std::vector<cdouble> hp = perturbed(h, 0.05, rng);
    ilm::QrPrb prb;
    prb.zero = false;
    prb.exponent = first.exponent;
    for (const cdouble& value : hp)
      prb.h.push_back(cint(int(std::clamp(std::round(value.real() * scale), -24000.0, 24000.0)),
                           int(std::clamp(std::round(value.imag() * scale), -24000.0, 24000.0))));
    job.in.prbs.push_back(prb);
  }
  set_sigma(job.in, ratio);
  job.label = dir ? "short-group-dl" : "short-group";
  make_equivalent(job);
  return job;
}

// Working entries equal the estimates when sigma sets the exponent 21 above a block exponent of
// 0, so the norms are exact sums of squares. Columns `odd` < `even` have norms one unit apart, the
// lower index the larger. Column `low` is orthogonal to every other column, so its step leaves
// them unchanged. With `first` set it holds the least norm and the pair meets after the first
// step, otherwise the pair holds the two least norms and meets in the load path.
TbJob one_apart_job(int low, int odd, int even, bool first, const std::string& label) {
  TbJob job;
  job.in.cfg = bench_cfg();
  job.in.layers = kLayers;
  ilm::QrPrb prb;
  prb.zero = false;
  prb.exponent = 0;
  prb.h.assign(size_t(kPorts) * kLayers, cint(0, 0));
  auto at = [&](int column, int port) -> cint& { return prb.h[size_t(column) * kPorts + port]; };
  int next_port = 5;
  for (int column = 0; column < kLayers; ++column) {
    if (column == low) {
      at(column, 0) = cint(first ? 90 : 150, 0);
    } else if (column == even) {
      at(column, 2) = cint(100, 0);
    } else if (column == odd) {
      at(column, 3) = cint(0, 100);
      at(column, 4) = cint(1, 0);
    } else {
      at(column, next_port++) = cint(200 + column, -3);
    }
  }
  job.in.prbs.push_back(prb);
  // sigma = 40000 * 2^5, so E = 21, the shift to the working format is 5 and s_w is even
  job.in.sigma_mant = 40000;
  job.in.sigma_exp = 5;
  job.in_range = false;
  job.label = label;
  return job;
}

std::vector<cdouble> gaussian(int layers, double scale, ilm::Rng& rng) {
  std::vector<cdouble> h = ilm::uncorrelated_channel(kPorts, layers, rng);
  for (cdouble& value : h) value *= scale;
  return h;
}

std::vector<TbJob> directed_jobs(ilm::Rng& rng) {
  std::vector<TbJob> jobs;
  const int groups[3] = {1, 2, 4};

  // every layer count and group size on uncorrelated channels
  for (int layers = 1; layers <= kLayers; ++layers)
    for (int g : groups)
      jobs.push_back(make_job(layers, g, gaussian(layers, 1.0, rng),
                              std::ldexp(1.0, rng.uniform(-6, 2)), rng, "random"));

  // correlated channels at 4 and 10 degrees
  for (double spread : {4.0, 10.0})
    for (int rep = 0; rep < 3; ++rep) {
      ilm::Correlation corr;
      corr.sigma_phi_deg = spread;
      corr.mean_angle_deg = rng.uniform(-60, 60);
      jobs.push_back(make_job(kLayers, groups[rep], ilm::uplink_channel(kPorts, kLayers, corr, rng),
                              std::ldexp(1.0, rng.uniform(-7, 0)), rng, "kronecker"));
    }

  // tied column norms: rotated copies of one column, exact in every PRB
  for (int rep = 0; rep < 3; ++rep) {
    std::vector<cdouble> base = gaussian(1, 1.0, rng);
    std::vector<cdouble> h(size_t(kPorts) * kLayers);
    for (int j = 0; j < kLayers; ++j)
      for (int i = 0; i < kPorts; ++i)
        h[size_t(j) * kPorts + i] = base[size_t((i + j) % kPorts)] * std::pow(cdouble(0, 1), j);
    jobs.push_back(make_job(kLayers, groups[rep], h, std::ldexp(1.0, rng.uniform(-8, 0)), rng,
                            "tied", false));
  }

  // rank-deficient: two users with one channel, sigma at the low end
  for (int rep = 0; rep < 4; ++rep) {
    std::vector<cdouble> h = gaussian(kLayers, 1.0, rng);
    int a = rng.uniform(0, kLayers - 1);
    int b = (a + 1 + rng.uniform(0, kLayers - 2)) % kLayers;
    for (int i = 0; i < kPorts; ++i) h[size_t(b) * kPorts + i] = h[size_t(a) * kPorts + i];
    jobs.push_back(make_job(kLayers, groups[rep % 3], h, rep < 2 ? std::ldexp(1.0, -8) : 0.01, rng,
                            "identical", false));
  }

  // both ends of the sigma range
  for (double ratio : {std::ldexp(1.0, -8), std::ldexp(1.0, 4)})
    for (int rep = 0; rep < 3; ++rep)
      jobs.push_back(make_job(kLayers, groups[rep], gaussian(kLayers, 1.0, rng), ratio, rng,
                              ratio < 1 ? "sigma-low" : "sigma-high"));

  // full-scale estimates, random signs, one pair identical
  for (int rep = 0; rep < 3; ++rep) {
    TbJob job;
    job.in.cfg = bench_cfg();
    job.in.layers = kLayers;
    for (int p = 0; p < groups[rep]; ++p) {
      ilm::QrPrb prb;
      prb.zero = false;
      prb.exponent = rng.uniform(-4, 4);
      for (int n = 0; n < kPorts * kLayers; ++n) {
        int re = rng.bits(1) ? 32767 : -32768;
        int im = rng.bits(1) ? 32767 : -32768;
        prb.h.push_back(cint(re, im));
      }
      if (rep == 2)
        for (int i = 0; i < kPorts; ++i) prb.h[size_t(kPorts) + i] = prb.h[i];
      job.in.prbs.push_back(prb);
    }
    set_sigma(job.in, std::ldexp(1.0, rng.uniform(-8, 0)));
    job.label = "full-scale";
    jobs.push_back(job);
  }

  // zero estimates: the whole group, and one PRB of a group
  for (int g : groups) {
    TbJob job = make_job(kLayers, g, gaussian(kLayers, 1.0, rng), 0.1, rng, "zero");
    for (ilm::QrPrb& prb : job.in.prbs) prb.zero = true;
    job.in.sigma_mant = uint16_t(rng.uniform(1, 65535));
    job.in.sigma_exp = rng.uniform(-10, 10);
    jobs.push_back(job);
  }
  for (int g : {2, 4}) {
    TbJob job = make_job(kLayers, g, gaussian(kLayers, 1.0, rng), 0.05, rng, "zero-prb");
    job.in.prbs[size_t(rng.uniform(0, g - 1))].zero = true;
    set_sigma(job.in, 0.05);
    jobs.push_back(job);
  }

  // block exponents at both ends of their range
  for (int e : {-32, 31}) {
    TbJob job = make_job(kLayers, 2, gaussian(kLayers, 1.0, rng), 0.1, rng, "exponent-edge");
    job.in.prbs[0].exponent = e;
    set_sigma(job.in, 0.1);
    job.in.sigma_exp = std::clamp(job.in.sigma_exp, -32, 31);
    jobs.push_back(job);
  }

  // outside the range: no noise level, a zero column, so a pivot norm is zero
  {
    TbJob job = make_job(kLayers, 1, gaussian(kLayers, 1.0, rng), 0.1, rng, "sigma-zero");
    for (int i = 0; i < kPorts; ++i) job.in.prbs[0].h[size_t(kPorts) + i] = cint(0, 0);
    job.in.sigma_mant = 0;
    job.in.sigma_exp = 0;
    job.in_range = false;
    jobs.push_back(job);
  }

  // downlink jobs: conjugated estimates, sqrt(alpha) in the sigma fields
  for (int g : groups) {
    TbJob job = make_job(kLayers, g, gaussian(kLayers, 1.0, rng),
                         std::ldexp(1.0, rng.uniform(-6, 2)), rng, "downlink");
    job.dir = 1;
    jobs.push_back(job);
  }
  {
    int layers = rng.uniform(1, kLayers);
    TbJob job = make_job(layers, 2, gaussian(layers, 1.0, rng), 0.05, rng, "downlink-zero-prb");
    job.in.prbs[1].zero = true;
    job.dir = 1;
    jobs.push_back(job);
  }

  // a short last group of 3 PRBs, uplink and downlink
  for (int dir = 0; dir < 2; ++dir)
    for (int rep = 0; rep < 2; ++rep) {
      int layers = rep ? kLayers : rng.uniform(1, kLayers);
      jobs.push_back(short_group_job(layers, gaussian(layers, 1.0, rng),
                                     std::ldexp(1.0, rng.uniform(-6, 2)), dir, rng));
    }

  // initial norms one unit apart, and norms one unit apart after the first step
  jobs.push_back(one_apart_job(2, 0, 1, false, "one-apart-load"));
  jobs.push_back(one_apart_job(0, 1, 2, true, "one-apart-step"));
  return jobs;
}

std::vector<TbJob> random_jobs(int count, ilm::Rng& rng) {
  std::vector<TbJob> jobs;
  for (int n = 0; n < count; ++n) {
    int layers = rng.uniform(1, kLayers);
    int g = 1 << rng.uniform(0, 2);
    std::vector<cdouble> h;
    if (rng.bits(1)) {
      ilm::Correlation corr;
      corr.sigma_phi_deg = 4.0 + rng.uniform(0, 20);
      corr.mean_angle_deg = rng.uniform(-80, 80);
      h = ilm::uplink_channel(kPorts, layers, corr, rng);
    } else {
      h = gaussian(layers, 1.0, rng);
    }
    double ratio = std::ldexp(1.0, -8) * std::pow(2.0, 12.0 * (rng.bits(16) / 65536.0));
    jobs.push_back(make_job(layers, g, h, ratio, rng, "random"));
    jobs.back().dir = rng.bits(2) == 0 ? 1 : 0;
  }
  return jobs;
}

// bench

struct Timing {
  std::vector<long> lane[kLanes];  // header cycles at each lane's result port
  std::vector<long> route;    // header cycles at the route's outputs
};

struct Beat {
  int lane = 0;
  bool header = false;
  int prb = 0;
  int column = 0;
  int beat = 0;
  bool zero = false;
  int exponent = 0;
  cint data[kBeatPorts];
  bool last = false;
  const TbJob* job = nullptr;
};

std::vector<Beat> beats_of(const TbJob& job, int lane) {
  std::vector<Beat> beats;
  Beat header;
  header.lane = lane;
  header.header = true;
  header.job = &job;
  beats.push_back(header);
  int per_column = kPorts / kBeatPorts;
  for (size_t p = 0; p < job.in.prbs.size(); ++p) {
    const ilm::QrPrb& prb = job.in.prbs[p];
    for (int c = 0; c < job.in.layers; ++c)
      for (int b = 0; b < per_column; ++b) {
        Beat beat;
        beat.lane = lane;
        beat.prb = int(p);
        beat.column = c;
        beat.beat = b;
        beat.zero = prb.zero;
        beat.exponent = prb.exponent;
        for (int i = 0; i < kBeatPorts; ++i) {
          size_t n = size_t(c) * kPorts + size_t(b) * kBeatPorts + i;
          beat.data[i] = n < prb.h.size() ? prb.h[n] : cint(0, 0);
        }
        beat.job = &job;
        beats.push_back(beat);
      }
  }
  beats.back().last = true;
  return beats;
}

struct Received {
  int kind;
  int row;
  bool last;
  cint data[kLayers];
  int dir;
  int seq, tag, group, layers, prb_count, sigma_mant, sigma_exp;
  int exponent;
  int perm[kLayers];
  uint32_t sigma;
  uint32_t inv_mant[kLayers];
  int inv_exp[kLayers];
  bool saturated;
};

class Bench {
 public:
  Bench(uint64_t seed, const std::string& dump_path)
      : rng_(seed), dump_(dump_path) {
    context_ = std::make_unique<VerilatedContext>();
    context_->randReset(2);
    context_->randSeed(int(seed & 0x7fffffff));
    top_ = std::make_unique<Vilm_qr_tb>(context_.get());
    if (!dump_) fail("cannot open dump file " + dump_path);
  }

  ~Bench() {
    top_->final();
#if VM_COVERAGE
    if (const char* file = std::getenv("ILM_COVERAGE_DAT")) context_->coveragep()->write(file);
#endif
  }

  void reset(int cycles) {
    // a falling edge, so the asynchronous reset acts before the first clock
    idle_inputs();
    top_->rst_n = 1;
    top_->eval();
    top_->rst_n = 0;
    top_->eval();
    for (int n = 0; n < cycles; ++n) {
      idle_inputs();
      top_->clk = 0;
      top_->eval();
      if (top_->ce_ready) fail("ce_ready high during reset");
      if (top_->ul_valid || top_->dl_valid) fail("result valid high during reset");
      top_->clk = 1;
      top_->eval();
    }
    top_->rst_n = 1;
    for (int port = 0; port < 2; ++port) {
      expected_[port].clear();
      words_[port].clear();
    }
    next_lane_ = 0;
    probes_.clear();
    stream_.clear();
    stream_pos_ = 0;
    sat_seen_ = 0;
    sat_expected_ = 0;
  }

  // runs jobs through the lane, then checks every result
  // jobs go to the lanes in turn from reset, as ilm_io assigns them
  void run(const std::vector<TbJob>& jobs, double gap, double stall, bool probe,
           Timing* timing = nullptr, long abort_after = -1) {
    for (const TbJob& job : jobs) {
      std::vector<Beat> beats = beats_of(job, next_lane_);
      next_lane_ = (next_lane_ + 1) % kLanes;
      stream_.insert(stream_.end(), beats.begin(), beats.end());
      expected_[job.dir].push_back(&job);
    }
    long watchdog = long(jobs.size()) * 3000 + 5000;
    long start = cycle_;
    while (!expected_[0].empty() || !expected_[1].empty() || stream_pos_ < stream_.size() ||
           !probes_.empty()) {
      if (abort_after >= 0 && cycle_ - start >= abort_after) return;
      if (cycle_ - start > watchdog) {
        fail("watchdog: " + std::to_string(expected_[0].size() + expected_[1].size()) +
             " results missing after " + std::to_string(cycle_ - start) + " cycles");
        return;
      }
      step(gap, stall, probe && cycle_ - start < watchdog / 2, timing);
    }
  }

  void finish_counts() {
    if (sat_seen_ != sat_expected_)
      fail("sat_inc total " + std::to_string(sat_seen_) + ", model counts " +
           std::to_string(sat_expected_));
    stats.saturations_expected += sat_expected_;
    stats.saturations_seen += sat_seen_;
  }

  long cycle() const { return cycle_; }

 private:
  void idle_inputs() {
    top_->ce_valid = 0;
    top_->probe_valid = 0;
    top_->ul_ready = 0;
    top_->dl_ready = 0;
  }

  double uniform() { return rng_.bits(24) / double(1 << 24); }

  void drive_beat(const Beat& beat) {
    const TbJob& job = *beat.job;
    top_->ce_lane = beat.lane;
    top_->ce_header = beat.header;
    top_->ce_seq = job.seq & 0x1ff;
    top_->ce_tag = job.tag & 0xff;
    top_->ce_dir = job.dir;
    top_->ce_group = job.group & 0x1ff;
    top_->ce_prb_count = int(job.in.prbs.size());
    top_->ce_layers = job.in.layers;
    top_->ce_sigma_mant = job.in.sigma_mant;
    top_->ce_sigma_exp = job.in.sigma_exp & 0x3f;
    top_->ce_prb = beat.prb;
    top_->ce_column = beat.column;
    top_->ce_beat_index = beat.beat;
    top_->ce_zero = beat.zero;
    top_->ce_exponent = beat.exponent & 0x3f;
    for (int i = 0; i < kBeatPorts; ++i) {
      uint32_t re = uint32_t(beat.header ? 0 : beat.data[i].real()) & 0xffff;
      uint32_t im = uint32_t(beat.header ? 0 : beat.data[i].imag()) & 0xffff;
      top_->ce_data[i] = re | (im << 16);
    }
    top_->ce_last = beat.last;
  }

  uint64_t probe_value() {
    switch (rng_.uniform(0, 5)) {
      case 0: return 0;
      case 1: return uint64_t(1) << rng_.uniform(0, 55);
      case 2: return (uint64_t(1) << rng_.uniform(1, 56)) - 1;
      default: {
        int bits = rng_.uniform(1, 56);
        uint64_t value = (uint64_t(rng_.bits(32)) << 32) | rng_.bits(32);
        value &= (bits == 64) ? ~uint64_t(0) : ((uint64_t(1) << bits) - 1);
        return value | (uint64_t(1) << (bits - 1));
      }
    }
  }

  void step(double gap, double stall, bool probe, Timing* timing) {
    top_->clk = 0;
    bool offer = stream_pos_ < stream_.size() && uniform() >= gap;
    top_->ce_valid = offer;
    if (offer) drive_beat(stream_[stream_pos_]);
    top_->ul_ready = uniform() >= stall;
    top_->dl_ready = uniform() >= stall;
    if (!probe_hold_ && probe && rng_.bits(3) == 0) {
      probe_hold_ = true;
      probe_value_ = probe_value();
      probe_tag_ = rng_.bits(4);
    }
    top_->probe_valid = probe_hold_;
    top_->probe_value = probe_value_;
    top_->probe_tag = probe_tag_;
    top_->eval();

    bool ce_fire = top_->ce_valid && top_->ce_ready;
    bool fire[2] = {top_->ul_valid && top_->ul_ready, top_->dl_valid && top_->dl_ready};
    bool probe_fire = top_->probe_valid && top_->probe_ready;
    if (top_->probe_rsp_valid) check_probe();
    if (timing) {
      for (int lane = 0; lane < kLanes; ++lane)
        if ((top_->lane_header >> lane) & 1) timing->lane[lane].push_back(cycle_);
    }
    for (int port = 0; port < 2; ++port) {
      if (!fire[port]) continue;
      top_->result_dl = port;
      top_->eval();
      take_word(port, timing);
    }
    sat_seen_ += top_->sat_inc;

    top_->clk = 1;
    top_->eval();
    ++cycle_;

    if (ce_fire) ++stream_pos_;
    if (probe_fire) {
      probes_.push_back({cycle_ - 1, probe_value_, probe_tag_});
      probe_hold_ = false;
    }
  }

  void check_probe() {
    if (probes_.empty()) {
      fail("rsqrt response with no request outstanding");
      return;
    }
    Probe probe = probes_.front();
    probes_.pop_front();
    if (cycle_ - probe.accepted != kRsqrtLatency)
      fail("rsqrt latency " + std::to_string(cycle_ - probe.accepted));
    if (int(top_->rsp_tag) != probe.tag) fail("rsqrt tag mismatch");
    ilm::Rsqrt expect = ilm::rsqrt(probe.value);
    int exponent = int(signed_field(top_->rsp_exponent, 8));
    if (top_->rsp_mant != expect.mant || exponent != expect.exponent) {
      char text[200];
      std::snprintf(text, sizeof text, "rsqrt(%llu): model %u e %d, seen %u e %d",
                    (unsigned long long)probe.value, expect.mant, expect.exponent,
                    top_->rsp_mant, exponent);
      fail(text);
    }
    if (probe.value == 0) {
      if (top_->rsp_mant != (1u << 24) - 1 || exponent != 127) fail("rsqrt(0) result");
    } else {
      if (top_->rsp_mant < (1u << 23) || top_->rsp_mant >= (1u << 24)) fail("rsqrt mantissa range");
      double error = std::ldexp(double(top_->rsp_mant), exponent - 23) *
                         std::sqrt(double(probe.value)) - 1.0;
      if (std::abs(error) >= std::ldexp(1.0, -21))
        fail("rsqrt error " + std::to_string(error) + " at " + std::to_string(probe.value));
    }
    ++stats.probes_checked;
  }

  void take_word(int port, Timing* timing) {
    Received word{};
    word.kind = top_->result_kind;
    word.row = top_->result_row;
    word.last = top_->result_last;
    for (int m = 0; m < kLayers; ++m) {
      word.data[m] = cint(int32_t(signed_field(field(top_->result_data, 48 * m, 24), 24)),
                          int32_t(signed_field(field(top_->result_data, 48 * m + 24, 24), 24)));
      word.perm[m] = int(field(top_->result_perm, kLayerBits * m, kLayerBits));
      word.inv_mant[m] = uint32_t(field(top_->result_inv_mant, 24 * m, 24));
      word.inv_exp[m] = int(signed_field(field(top_->result_inv_exp, 8 * m, 8), 8));
    }
    word.dir = top_->result_dir;
    word.seq = top_->result_seq;
    word.tag = top_->result_tag;
    word.group = top_->result_group;
    word.layers = top_->result_layers;
    word.prb_count = top_->result_prb_count;
    word.sigma_mant = top_->result_sigma_mant;
    word.sigma_exp = top_->result_sigma_exp;
    word.exponent = int(signed_field(top_->result_exponent, 8));
    word.sigma = top_->result_sigma;
    word.saturated = top_->result_saturated;
    if (word.kind == 0 && timing) timing->route.push_back(cycle_);
    words_[port].push_back(word);
    if (word.last) {
      check_job(port);
      words_[port].clear();
    }
  }

  // each port releases its own jobs in sequence order
  void check_job(int port) {
    std::vector<Received>& words = words_[port];
    const char* port_name = port ? "downlink" : "uplink";
    if (expected_[port].empty()) {
      fail(std::string("result on the ") + port_name + " port with no job outstanding there");
      return;
    }
    const TbJob& job = *expected_[port].front();
    expected_[port].pop_front();
    const int layers = job.in.layers;
    ilm::QrResult model = ilm::qr_job(with_dir(job.in, job.dir));
    sat_expected_ += model.saturations;
    std::string name = "job " + std::to_string(job.seq) + " (" + job.label + ", L=" +
                       std::to_string(layers) + ", G=" + std::to_string(job.in.prbs.size()) + ")";
    if (job.has_equivalent &&
        !same_result(model, ilm::qr_job(with_dir(job.equivalent, job.dir)), layers))
      fail(name + ": the model's 3-PRB average differs from the bench's equivalent 4-PRB group");
    size_t want = size_t(1 + layers + kPorts);
    if (words.size() != want) {
      fail(name + ": " + std::to_string(words.size()) + " words, expected " +
           std::to_string(want));
      return;
    }
    int before = stats.errors;
    const Received& head = words[0];
    if (head.dir != job.dir) fail(name + ": header direction");
    if (head.kind != 0 || head.row != 0) fail(name + ": first word is not a header");
    if (head.seq != (job.seq & 0x1ff) || head.tag != (job.tag & 0xff) ||
        head.group != (job.group & 0x1ff) || head.layers != layers ||
        head.prb_count != int(job.in.prbs.size()) || head.sigma_mant != job.in.sigma_mant ||
        head.sigma_exp != (job.in.sigma_exp & 0x3f))
      fail(name + ": header job fields");
    if (head.exponent != model.exponent)
      fail(name + ": exponent " + std::to_string(head.exponent) + ", model " +
           std::to_string(model.exponent));
    if (head.sigma != model.sigma)
      fail(name + ": sigma " + std::to_string(head.sigma) + ", model " + std::to_string(model.sigma));
    if (head.saturated != model.saturated) fail(name + ": saturated flag");
    for (int m = 0; m < kLayers; ++m) {
      bool used = m < layers;
      int perm = used ? model.perm[m] : 0;
      uint32_t mant = used ? model.inv_r_mant[m] : 0;
      int exp = used ? model.inv_r_exp[m] : 0;
      if (head.perm[m] != perm || head.inv_mant[m] != mant || head.inv_exp[m] != exp) {
        fail(name + ": header position " + std::to_string(m) + ": perm " +
             std::to_string(head.perm[m]) + "/" + std::to_string(perm) + " inv " +
             std::to_string(head.inv_mant[m]) + "/" + std::to_string(mant) + " exp " +
             std::to_string(head.inv_exp[m]) + "/" + std::to_string(exp));
      }
    }
    for (size_t n = 1; n < words.size(); ++n) {
      const Received& word = words[n];
      if (word.last != (n + 1 == words.size())) fail(name + ": last flag");
      bool is_r = n <= size_t(layers);
      int row = is_r ? int(n) - 1 : int(n) - 1 - layers;
      if (word.kind != (is_r ? 1 : 2) || word.row != row) {
        fail(name + ": word " + std::to_string(n) + " kind/row");
        continue;
      }
      for (int m = 0; m < kLayers; ++m) {
        cint want_value(0, 0);
        if (m < layers) {
          if (is_r && m >= row) want_value = model.r[row][m];
          if (!is_r) want_value = model.q1[size_t(row)][m];
        }
        if (word.data[m] != want_value) {
          fail(name + ": " + (is_r ? "R" : "Q") + " row " + std::to_string(row) + " entry " +
               std::to_string(m) + ": seen (" + std::to_string(word.data[m].real()) + "," +
               std::to_string(word.data[m].imag()) + "), model (" +
               std::to_string(want_value.real()) + "," + std::to_string(want_value.imag()) + ")");
        }
      }
    }
    if (stats.errors != before) fail(name + ": mismatch against the model, sigma " +
                                     std::to_string(job.in.sigma_mant) + "*2^" +
                                     std::to_string(job.in.sigma_exp));
    ++stats.jobs_checked;
    if (job.dir) ++stats.downlink_checked;
    dump(job, words);
  }

  void dump(const TbJob& job, const std::vector<Received>& words) {
    const Received& head = words[0];
    int layers = job.in.layers;
    dump_ << "job " << job.seq << ' ' << kPorts << ' ' << layers << ' ' << job.in.prbs.size()
          << ' ' << job.in.sigma_mant << ' ' << job.in.sigma_exp << ' ' << (job.in_range ? 1 : 0)
          << ' ' << job.label << ' ' << job.dir << '\n';
    for (const ilm::QrPrb& prb : job.in.prbs) {
      dump_ << "prb " << (prb.zero ? 1 : 0) << ' ' << prb.exponent;
      for (const cint& value : prb.h) dump_ << ' ' << value.real() << ' ' << value.imag();
      dump_ << '\n';
    }
    dump_ << "head " << head.exponent << ' ' << head.sigma;
    for (int m = 0; m < layers; ++m)
      dump_ << ' ' << head.perm[m] << ' ' << head.inv_mant[m] << ' ' << head.inv_exp[m];
    dump_ << '\n';
    for (size_t n = 1; n < words.size(); ++n) {
      dump_ << (n <= size_t(layers) ? "r" : "q");
      for (int m = 0; m < layers; ++m)
        dump_ << ' ' << words[n].data[m].real() << ' ' << words[n].data[m].imag();
      dump_ << '\n';
    }
  }

  struct Probe {
    long accepted;
    uint64_t value;
    int tag;
  };

  ilm::Rng rng_;
  std::ofstream dump_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vilm_qr_tb> top_;
  long cycle_ = 0;
  std::vector<Beat> stream_;
  size_t stream_pos_ = 0;
  std::deque<const TbJob*> expected_[2];
  std::vector<Received> words_[2];
  int next_lane_ = 0;
  std::deque<Probe> probes_;
  bool probe_hold_ = false;
  uint64_t probe_value_ = 0;
  int probe_tag_ = 0;
  long sat_seen_ = 0;
  long sat_expected_ = 0;
};

// each run is one slot: a new tag, sequence numbers from zero
void number(std::vector<TbJob>& jobs, int& tag) {
  int seq = 0;
  for (TbJob& job : jobs) {
    job.seq = seq;
    job.tag = tag & 0xff;
    job.group = seq % 273;
    ++seq;
  }
  tag += 7;
}

struct Interval {
  double mean = 0;
  long worst = 0;
  int count = 0;
};

// intervals between result headers, skipping the pipeline fill
Interval intervals(const std::vector<long>& cycles, size_t skip) {
  Interval out;
  for (size_t n = skip + 1; n < cycles.size(); ++n) {
    long interval = cycles[n] - cycles[n - 1];
    out.worst = std::max(out.worst, interval);
    out.mean += double(interval);
    ++out.count;
  }
  if (out.count > 0) out.mean /= out.count;
  return out;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  int random_count = 60;
  std::string dump_path = "qr_dump.txt";
  for (int n = 1; n < argc; ++n) {
    std::string arg = argv[n];
    if (arg.rfind("--seed=", 0) == 0) seed = std::stoull(arg.substr(7));
    if (arg.rfind("--random=", 0) == 0) random_count = std::stoi(arg.substr(9));
    if (arg.rfind("--dump=", 0) == 0) dump_path = arg.substr(7);
  }
  std::printf("qr unit test, %s configuration, seed %llu\n", kConfigName,
              (unsigned long long)seed);

  ilm::Rng rng(seed * 7919 + 17);
  int tag = int(seed * 13);
  Bench bench(seed, dump_path);

  // directed cases with input gaps and result backpressure
  std::vector<TbJob> directed = directed_jobs(rng);
  number(directed, tag);
  bench.reset(5);
  bench.run(directed, 0.3, 0.3, true);
  bench.finish_counts();
  std::printf("directed: %zu jobs\n", directed.size());

  // random jobs, heavier backpressure
  std::vector<TbJob> random = random_jobs(random_count, rng);
  number(random, tag);
  bench.reset(3);
  bench.run(random, 0.2, 0.6, true);
  bench.finish_counts();
  std::printf("random: %zu jobs\n", random.size());

  // reset in mid-traffic, then a fresh stream must come out right
  std::vector<TbJob> doomed = random_jobs(6, rng);
  number(doomed, tag);
  bench.reset(2);
  bench.run(doomed, 0.1, 0.2, true, nullptr, 700);
  std::vector<TbJob> after = random_jobs(6, rng);
  number(after, tag);
  bench.reset(1);
  bench.run(after, 0.1, 0.2, true);
  bench.finish_counts();
  std::printf("reset in mid-traffic: %zu jobs after reset\n", after.size());

  // throughput at the full layer count, back to back with no gaps or stalls
  std::vector<TbJob> timing;
  for (int n = 0; n < kTimingJobs; ++n)
    timing.push_back(make_job(kLayers, 1, gaussian(kLayers, 1.0, rng),
                              std::ldexp(1.0, rng.uniform(-8, 0)), rng, "timing"));
  number(timing, tag);
  bench.reset(2);
  Timing measured;
  bench.run(timing, 0.0, 0.0, false, &measured);
  bench.finish_counts();
  for (int lane = 0; lane < kLanes; ++lane) {
    Interval lane_interval = intervals(measured.lane[lane], 1);
    std::printf("lane %d cycles per job at L=%d: mean %.1f, worst %ld (%d intervals)\n", lane,
                kLayers, lane_interval.mean, lane_interval.worst, lane_interval.count);
    if (lane_interval.count < kTimingJobs / kLanes - 3) fail("too few results to measure a lane");
#ifndef ILM_QR_TB_IMPL
    if (lane_interval.worst > kJobCycleLimit)
      fail("cycles per job " + std::to_string(lane_interval.worst) +
           " exceed the specification's limit of " + std::to_string(kJobCycleLimit));
#endif
  }
  Interval sustained = intervals(measured.route, 3);
  std::printf("%d-lane job interval at L=%d: mean %.1f, worst %ld (%d intervals)\n", kLanes,
              kLayers, sustained.mean, sustained.worst, sustained.count);
  if (sustained.count < kTimingJobs - 5) fail("too few results to measure the lanes");
#ifndef ILM_QR_TB_IMPL
  if (sustained.mean > kJobIntervalBudget)
    fail("job interval above the budget of " + std::to_string(kJobIntervalBudget));
#endif

  std::printf("jobs checked against the model: %ld (%ld downlink), rsqrt probes checked: %ld, "
              "saturations %ld\n",
              stats.jobs_checked, stats.downlink_checked, stats.probes_checked,
              stats.saturations_seen);
  if (stats.jobs_checked == 0) fail("no job checked");
  if (stats.probes_checked == 0) fail("no rsqrt probe checked");
  if (stats.errors) {
    std::printf("FAIL: %d errors\n", stats.errors);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
