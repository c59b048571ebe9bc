#include <algorithm>
#include <atomic>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <sstream>
#include <string>
#include <thread>
#include <vector>

#include "ilm_chan.h"
#include "ilm_model.h"

using namespace ilm;

namespace {

constexpr double kLimitDb = -45.0;

// the reference configuration unless the sweep file names another; threads from the command line
Config config = cfg_ref();
int threads = 2;

// POWER_LIMIT and the level of the layer symbols: a port at its limit sends half the power of
// one layer stream, at an rms of 8192 per complex symbol (12 dB below full scale)
constexpr uint16_t kPowerLimit = 32768;
constexpr double kSymbolRms = 8192.0;
constexpr uint16_t kDlScale = 32768;

// the strongest port of every group starts at least this far above the limit
constexpr double kOverLimit = 1.5;

struct Sweep {
  double sigma_phi;
  int alpha_log2;
  int group;
  int symbols;
  uint64_t seed;
};

struct Result {
  double error = 0;
  double energy = 0;
  double worst_group_db = -1e9;
  int worst_group = -1;
  int jobs = 0;
  int unscaled = 0;
  int out_of_range = 0;
  long saturations = 0;
  long clips = 0;
  double peak_margin = 1e9;  // strongest unscaled port power over the limit, least over groups
};

bool read_sweeps(const char* path, std::vector<Sweep>& sweeps) {
  std::ifstream input(path);
  if (!input) {
    std::fprintf(stderr, "cannot read %s\n", path);
    return false;
  }
  std::string line;
  int lineno = 0;
  while (std::getline(input, line)) {
    ++lineno;
    if (line.find_first_not_of(" \t\r") == std::string::npos || line[0] == '#') continue;
    std::istringstream fields(line);
    if (line.compare(0, 7, "config ") == 0) {
      std::string kind;
      std::string name;
      fields >> kind >> name;
      if (!config_by_name(name, config) || !sweeps.empty()) {
        std::fprintf(stderr, "%s:%d: unknown configuration, or not ahead of the sweeps\n", path, lineno);
        return false;
      }
      continue;
    }
    Sweep sweep{};
    std::string extra;
    fields >> sweep.sigma_phi >> sweep.alpha_log2 >> sweep.group >> sweep.symbols >> sweep.seed;
    bool group_ok = sweep.group == 1 || sweep.group == 2 || sweep.group == 4;
    if (!fields || !group_ok || sweep.symbols <= 0 || sweep.sigma_phi <= 0 || (fields >> extra)) {
      std::fprintf(stderr, "%s:%d: cannot parse\n", path, lineno);
      return false;
    }
    sweeps.push_back(sweep);
  }
  if (sweeps.empty()) {
    std::fprintf(stderr, "%s: no sweep points\n", path);
    return false;
  }
  return true;
}

double peak_power(const std::vector<cdouble>& w, int layers, int ports) {
  double peak = 0;
  for (int p = 0; p < ports; ++p) {
    double power = 0;
    for (int l = 0; l < layers; ++l) power += std::norm(w[size_t(l) * ports + p]);
    peak = std::max(peak, power);
  }
  return peak;
}

// a full carrier at full layers: one channel per PRB group, one ALPHA and POWER_LIMIT for the slot
Result run_sweep(const Sweep& sweep) {
  const Config cfg = config;
  const int ports = cfg.ports;
  const int layers = cfg.layers;
  const int groups = (cfg.prbs + sweep.group - 1) / sweep.group;
  Rng rng(sweep.seed);
  Result result;

  // channels at a nominal level, then one scale that puts every group's strongest port over the limit
  std::vector<std::vector<cdouble>> channel(groups);
  for (int g = 0; g < groups; ++g) {
    Correlation corr{sweep.sigma_phi, 0.5, double(rng.uniform(0, 359))};
    channel[g] = uplink_channel(ports, layers, corr, rng);
  }
  const double sqrt_alpha_nominal = std::ldexp(1.0, sweep.alpha_log2);
  int codes[kMaxLayers] = {};
  double least_peak = 1e300;
  for (int g = 0; g < groups; ++g) {
    PrecFloat open = rzf_float(channel[g], ports, layers, sqrt_alpha_nominal, codes, 1e300);
    least_peak = std::min(least_peak, peak_power(open.w, layers, ports));
  }
  // W scales as 1/h when sqrt(alpha) scales with h, so P as 1/h^2
  double limit = power_limit_value(kPowerLimit);
  double scale = std::sqrt(least_peak / (kOverLimit * limit));

  uint16_t alpha_mant = 0;
  int alpha_exp = 0;
  {
    double level = sqrt_alpha_nominal * scale;
    int exponent = int(std::floor(std::log2(level))) - 15;
    alpha_mant = uint16_t(std::min(65535.0, std::round(std::ldexp(level, -exponent))));
    alpha_exp = exponent & 0x3f;
  }

  for (int g = 0; g < groups; ++g) {
    int prbs = std::min(sweep.group, cfg.prbs - g * sweep.group);
    QrJobIn in;
    in.cfg = cfg;
    in.layers = layers;
    in.dir = kDirDl;
    in.sigma_mant = alpha_mant;
    in.sigma_exp = alpha_exp;
    std::vector<cdouble> h = channel[g];
    for (cdouble& v : h) v *= scale;
    for (int n = 0; n < prbs; ++n) {
      // the estimator reports H_dl^T, which the load conjugates to H_dl^H
      QuantizedPrb q = quantize_channel(h, 1);
      for (cint& v : q.h) v = std::conj(v);
      in.prbs.push_back(QrPrb{false, q.exponent, q.h});
    }

    double h_max = 0;
    for (cdouble v : group_average(in)) h_max = std::max({h_max, std::abs(v.real()), std::abs(v.imag())});
    double ratio = sigma_value(alpha_mant, alpha_exp) / h_max;
    if (ratio < std::ldexp(1.0, -8) || ratio > std::ldexp(1.0, 4)) ++result.out_of_range;

    PrecFloat ref = prec_job_float(in, codes, kPowerLimit);
    QrResult qr = qr_job(in);
    PrecResult fixed = prec_job(qr, ports, layers, codes, kPowerLimit);
    result.saturations += qr.saturations + fixed.saturations;
    ++result.jobs;
    if (ref.beta >= 1) ++result.unscaled;
    double peak = *std::max_element(ref.port_power.begin(), ref.port_power.end());
    result.peak_margin = std::min(result.peak_margin, peak / ref.limit);

    // port samples of every vector of the group, bit-accurate against S * 2^-15 * W_float d
    double error = 0;
    double energy = 0;
    std::vector<cint> d(static_cast<size_t>(layers));
    std::vector<cint> tx(ports);
    for (int symbol = 0; symbol < sweep.symbols; ++symbol)
      for (int sc = 0; sc < prbs * kScPerPrb; ++sc) {
        for (int l = 0; l < layers; ++l) {
          double part = kSymbolRms / std::sqrt(2.0);
          d[l] = cint(int32_t(std::clamp(std::round(rng.normal() * part), -32768.0, 32767.0)),
                      int32_t(std::clamp(std::round(rng.normal() * part), -32768.0, 32767.0)));
        }
        result.clips += precode(fixed.w, fixed.precoder_shift, layers, ports, d.data(), kDlScale, tx.data());
        for (int p = 0; p < ports; ++p) {
          cdouble want = 0;
          for (int l = 0; l < layers; ++l)
            want += ref.w[size_t(l) * ports + p] * cdouble(d[l].real(), d[l].imag());
          want *= std::ldexp(double(kDlScale), -15);
          error += std::norm(cdouble(tx[p].real(), tx[p].imag()) - want);
          energy += std::norm(want);
        }
      }
    double group_db = 10 * std::log10(error / energy);
    if (group_db > result.worst_group_db) {
      result.worst_group_db = group_db;
      result.worst_group = g;
    }
    result.error += error;
    result.energy += energy;
  }
  return result;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc != 2 && argc != 3) {
    std::fprintf(stderr, "usage: accuracy_dl SWEEPS [THREADS]\n");
    return 2;
  }
  if (argc == 3) threads = std::max(1, std::atoi(argv[2]));
  std::vector<Sweep> sweeps;
  if (!read_sweeps(argv[1], sweeps)) return 2;

  std::vector<Result> results(sweeps.size());
  std::atomic<size_t> next{0};
  auto worker = [&] {
    for (size_t i = next++; i < sweeps.size(); i = next++) results[i] = run_sweep(sweeps[i]);
  };
  std::vector<std::thread> pool;
  for (int t = 0; t < threads; ++t) pool.emplace_back(worker);
  for (std::thread& thread : pool) thread.join();

  const Config& cfg = config;
  std::printf("downlink precoded port EVM, bit-accurate model against the float64 RZF\n");
  std::printf("%d ports, %d layers, %d PRBs, POWER_LIMIT %u, every group's strongest port over the"
              " limit before scaling\n\n", cfg.ports, cfg.layers, cfg.prbs, unsigned(kPowerLimit));
  std::printf("%9s %6s %5s %7s %5s %9s %10s %11s %9s %6s %6s\n", "sigma_phi", "alpha", "group",
              "symbols", "jobs", "EVM dB", "worst grp", "least over", "unscaled", "sat", "clip");
  bool pass = true;
  double worst = -1e9;
  size_t worst_sweep = 0;
  int unscaled = 0;
  int out_of_range = 0;
  for (size_t s = 0; s < sweeps.size(); ++s) {
    const Result& r = results[s];
    double evm = 10 * std::log10(r.error / r.energy);
    std::printf("%9g %6d %5d %7d %5d %+9.2f %+10.2f %11.3f %9d %6ld %6ld\n", sweeps[s].sigma_phi,
                sweeps[s].alpha_log2, sweeps[s].group, sweeps[s].symbols, r.jobs, evm,
                r.worst_group_db, r.peak_margin, r.unscaled, r.saturations, r.clips);
    if (!(evm <= kLimitDb)) pass = false;
    if (evm > worst) {
      worst = evm;
      worst_sweep = s;
    }
    unscaled += r.unscaled;
    out_of_range += r.out_of_range;
  }
  // a group left unscaled or outside the ALPHA range is not at the full-load point the limit names
  if (unscaled || out_of_range) pass = false;
  std::printf("\ngroups not scaled by beta %d, groups outside the ALPHA range %d\n", unscaled, out_of_range);
  std::printf("worst carrier EVM %+.2f dB (sigma_phi %g, alpha 2^%d, group %d)\n", worst,
              sweeps[worst_sweep].sigma_phi, sweeps[worst_sweep].alpha_log2, sweeps[worst_sweep].group);
  std::printf("specification limit %.0f dB: %s\n", kLimitDb, pass ? "met" : "MISSED");
  return pass ? 0 : 1;
}
