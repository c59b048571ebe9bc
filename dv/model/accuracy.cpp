#include <algorithm>
#include <cmath>
#include <cstdio>
#include <fstream>
#include <sstream>
#include <string>

#include "ilm_chan.h"
#include "ilm_model.h"

using namespace ilm;

namespace {

constexpr double kLimitDb = 0.1;
constexpr double kRangeDb = 30.0;
constexpr double kAmplitude = 1500.0;
constexpr int kVectors = 400;

struct Sweep {
  double sigma_phi;
  double snr_db;
  int channels;
  uint64_t seed;
};

struct Tally {
  double reported_db = 0;
  double measured_db = 0;
  double measured_unclipped_db = 0;
  long compared = 0;
  long above_range = 0;
  long dead = 0;
  long clipped = 0;
  long saturations = 0;
};

double to_db(double ratio) { return 10.0 * std::log10(ratio); }

void run_channel(const Sweep& sweep, Rng& rng, Tally& tally) {
  Config cfg = cfg_ref();
  int ports = cfg.ports;
  int layers = cfg.layers;
  Correlation corr{sweep.sigma_phi, 0.5, rng.uniform(0, 359) * 1.0};
  std::vector<cdouble> h = uplink_channel(ports, layers, corr, rng);
  for (cdouble& v : h) v *= kAmplitude;

  // programmed noise level and the matching estimate block
  double sigma = kAmplitude / std::pow(10.0, sweep.snr_db / 20.0);
  int exponent = int(std::ceil(std::log2(sigma))) - 15;
  uint16_t mant = uint16_t(std::min(65535.0, std::round(std::ldexp(sigma, -exponent))));
  sigma = std::ldexp(double(mant), exponent);
  QuantizedPrb q = quantize_channel(h, 0);
  for (size_t i = 0; i < h.size(); ++i) h[i] = cdouble(q.h[i].real(), q.h[i].imag()) * std::ldexp(1.0, q.exponent);
  QrJobIn in{cfg, layers, {QrPrb{false, q.exponent, q.h}}, mant, exponent & 0x3f};

  int codes[8];
  for (int k = 0; k < layers; ++k) codes[k] = 1 + rng.uniform(0, 3);

  QrResult qr = qr_job(in);
  OrderResult fixed = order_lmmse(qr, ports, layers, codes);
  LmmseFloat ref = lmmse_float(qr_job_float(in), codes);
  tally.saturations += qr.saturations + fixed.saturations;

  // measured output SINR of both filters on the same received vectors
  std::vector<double> error_fixed(layers, 0.0);
  std::vector<double> error_float(layers, 0.0);
  std::vector<bool> z_clipped(layers, false);
  int clipped = 0;
  int saturations = 0;
  for (int v = 0; v < kVectors; ++v) {
    std::vector<cdouble> x(layers);
    std::vector<cint> grid(layers);
    for (int k = 0; k < layers; ++k) {
      QamSymbols symbol = qam_symbols(codes[k], 1, rng);
      x[k] = symbol.value[0];
      grid[k] = symbol.grid[0];
    }
    std::vector<cint> y = receive(h, ports, layers, x, sigma, rng, &clipped);
    std::array<cint, 8> z = combine(fixed.filter, fixed.filter_shift, layers, ports, y.data(), &saturations);
    std::array<cdouble, 8> z_float = combine_float(ref.filter, layers, ports, y.data());
    for (int k = 0; k < layers; ++k) {
      cdouble s(grid[k].real(), grid[k].imag());
      error_fixed[k] += std::norm(cdouble(z[k].real(), z[k].imag()) / 512.0 - s);
      for (int part : {z[k].real(), z[k].imag()})
        if (part == 32767 || part == -32768) z_clipped[k] = true;
      error_float[k] += std::norm(z_float[k] - s);
    }
  }
  tally.clipped += clipped;
  tally.saturations += saturations;

  for (int k = 0; k < layers; ++k) {
    if (ref.sinr[k] > std::pow(10.0, kRangeDb / 10.0)) {
      ++tally.above_range;
      continue;
    }
    // rows the order unit zeroes by rule, with a margin for rounding either side
    if (ref.sinr[k] < 1.1 * std::ldexp(1.0, -8) / (1 - std::ldexp(1.0, -8))) {
      ++tally.dead;
      continue;
    }
    // reported is the SINR that the LLR weight stands for, measured the output SINR of z
    double reported = std::ldexp(double(fixed.w_m[k]), -fixed.w_s[k]) * mod_energy(codes[k]);
    double reported_db = reported > 0 ? std::abs(to_db(reported / ref.sinr[k])) : 1e9;
    double measured_db = std::abs(to_db(error_float[k] / error_fixed[k]));
    tally.reported_db = std::max(tally.reported_db, reported_db);
    tally.measured_db = std::max(tally.measured_db, measured_db);
    if (!z_clipped[k]) tally.measured_unclipped_db = std::max(tally.measured_unclipped_db, measured_db);
    ++tally.compared;
  }
}

}  // namespace

int main(int argc, char** argv) {
  if (argc != 2) {
    std::fprintf(stderr, "usage: accuracy SWEEPS\n");
    return 2;
  }
  std::ifstream input(argv[1]);
  if (!input) {
    std::fprintf(stderr, "cannot read %s\n", argv[1]);
    return 2;
  }
  std::vector<Sweep> sweeps;
  std::string line;
  int lineno = 0;
  while (std::getline(input, line)) {
    ++lineno;
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    Sweep sweep{};
    fields >> sweep.sigma_phi >> sweep.snr_db >> sweep.channels >> sweep.seed;
    if (!fields || sweep.channels <= 0) {
      std::fprintf(stderr, "%s:%d: cannot parse\n", argv[1], lineno);
      return 2;
    }
    sweeps.push_back(sweep);
  }

  std::printf("32 ports, 8 layers, Kronecker channels with circular-array correlation\n");
  std::printf("%9s %8s %9s %9s %10s %10s %8s\n", "sigma_phi", "SNR dB", "layers", "> 30 dB",
              "reported", "measured", "clipped");
  Tally total;
  for (const Sweep& sweep : sweeps) {
    Rng rng(sweep.seed);
    Tally tally;
    for (int c = 0; c < sweep.channels; ++c) run_channel(sweep, rng, tally);
    std::printf("%9.1f %8.1f %9ld %9ld %10.4f %10.4f %8ld\n", sweep.sigma_phi, sweep.snr_db,
                tally.compared, tally.above_range, tally.reported_db, tally.measured_db, tally.clipped);
    total.reported_db = std::max(total.reported_db, tally.reported_db);
    total.measured_db = std::max(total.measured_db, tally.measured_db);
    total.measured_unclipped_db = std::max(total.measured_unclipped_db, tally.measured_unclipped_db);
    total.compared += tally.compared;
    total.above_range += tally.above_range;
    total.dead += tally.dead;
    total.clipped += tally.clipped;
    total.saturations += tally.saturations;
  }

  double worst = std::max(total.reported_db, total.measured_db);
  std::printf("layers compared %ld, above %.0f dB %ld, below the dead-row SINR %ld\n", total.compared,
              kRangeDb, total.above_range, total.dead);
  std::printf("saturations in the weight engine and combiner %ld, clipped samples %ld\n",
              total.saturations, total.clipped);
  std::printf("measured error on layers whose combiner output never saturated %.4f dB\n",
              total.measured_unclipped_db);
  std::printf("worst per-layer SINR error %.4f dB (reported %.4f, measured %.4f), limit %.1f dB\n",
              worst, total.reported_db, total.measured_db, kLimitDb);
  bool pass = total.compared > 0 && worst <= kLimitDb;
  std::printf("accuracy: %s\n", pass ? "pass" : "FAIL");
  return pass ? 0 : 1;
}
