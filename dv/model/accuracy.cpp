#include <algorithm>
#include <atomic>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <limits>
#include <sstream>
#include <string>
#include <thread>

#include "ilm_chan.h"
#include "ilm_model.h"

using namespace ilm;

namespace {

constexpr double kLimitDb = 0.1;
constexpr double kRangeDb = 30.0;
constexpr double kAmplitude = 1500.0;
constexpr int kVectors = 4000;
constexpr int kSimulatedChannels = 40;

// the reference configuration unless the sweep file names another; threads from the command line
Config config = cfg_ref();
int threads = 2;

// the model's own 1/MSE - 1 must agree with the SINR formula on its filter
constexpr double kSelfCheckDb = 1e-3;

// below this the order unit zeroes the row by rule, with a margin for rounding either side
const double kDeadSinr = 1.1 * std::ldexp(1.0, -8) / (1 - std::ldexp(1.0, -8));

// rounding of y to integers and of z to its fraction bits, per complex sample
const double kSampleVar = 1.0 / 6.0;
const double kOutputVar = std::ldexp(1.0, -2 * kZFraction) / 6.0;

struct Sweep {
  double sigma_phi;
  double snr_db;
  int channels;
  uint64_t seed;
};

struct Draw {
  int channel;
  double sigma;
  bool in_range;
  int codes[kMaxLayers];
  std::vector<cdouble> h;
  QrJobIn in;
};

struct LayerResult {
  int code = 0;
  double sinr_float = 0;
  double sinr_fixed = 0;
  double sinr_model = 0;
  double sinr_weight = 0;
  double gain_error = 0;
  bool zeroed = false;
  bool simulated = false;
  double grid_measured_db = 0;
  double grid_expected_db = 0;
  bool z_clipped = false;
};

struct ChannelResult {
  std::vector<LayerResult> layers;
  long saturations = 0;
  long clipped = 0;
};

double to_db(double ratio) { return 10.0 * std::log10(ratio); }

struct RowResponse {
  cdouble gain;
  double interference;
  double row_energy;
};

RowResponse respond(const std::vector<cdouble>& filter, const std::vector<cdouble>& h, int ports,
                    int layers, int k) {
  RowResponse out{0.0, 0.0, 0.0};
  for (int j = 0; j < layers; ++j) {
    cdouble acc = 0;
    for (int p = 0; p < ports; ++p) acc += filter[size_t(k) * ports + p] * h[size_t(j) * ports + p];
    if (j == k)
      out.gain = acc;
    else
      out.interference += std::norm(acc);
  }
  for (int p = 0; p < ports; ++p) out.row_energy += std::norm(filter[size_t(k) * ports + p]);
  return out;
}

double unbiased_sinr(const RowResponse& row, double noise_var) {
  double disturbance = row.interference + noise_var * row.row_energy;
  if (disturbance <= 0) return std::numeric_limits<double>::infinity();
  return std::norm(row.gain) / disturbance;
}

// expected E|z - s|^2 for a grid point s of energy c_M
double grid_error(const RowResponse& row, double energy, double noise_var, double out_var) {
  return std::norm(row.gain - std::sqrt(energy)) + row.interference + noise_var * row.row_energy +
         out_var;
}

Draw draw_channel(const Sweep& sweep, int channel, Rng& rng) {
  Config cfg = config;
  Draw draw{};
  draw.channel = channel;
  Correlation corr{sweep.sigma_phi, 0.5, rng.uniform(0, 359) * 1.0};
  draw.h = uplink_channel(cfg.ports, cfg.layers, corr, rng);
  for (cdouble& v : draw.h) v *= kAmplitude;

  // programmed noise level and the matching estimate block
  double sigma = kAmplitude / std::pow(10.0, sweep.snr_db / 20.0);
  int exponent = int(std::ceil(std::log2(sigma))) - 15;
  uint16_t mant = uint16_t(std::min(65535.0, std::round(std::ldexp(sigma, -exponent))));
  draw.sigma = std::ldexp(double(mant), exponent);
  QuantizedPrb q = quantize_channel(draw.h, 0);
  double h_max = 0;
  for (size_t i = 0; i < draw.h.size(); ++i) {
    draw.h[i] = cdouble(q.h[i].real(), q.h[i].imag()) * std::ldexp(1.0, q.exponent);
    h_max = std::max({h_max, std::abs(draw.h[i].real()), std::abs(draw.h[i].imag())});
  }
  double ratio = draw.sigma / h_max;
  draw.in_range = ratio >= std::ldexp(1.0, -8) && ratio <= std::ldexp(1.0, 4);
  draw.in = QrJobIn{cfg, cfg.layers, {QrPrb{false, q.exponent, q.h}}, mant, exponent & 0x3f};

  for (int k = 0; k < cfg.layers; ++k) draw.codes[k] = 1 + rng.uniform(0, 3);
  return draw;
}

ChannelResult run_channel(const Draw& draw, bool simulate, uint64_t vector_seed) {
  int ports = draw.in.cfg.ports;
  int layers = draw.in.layers;
  const int* codes = draw.codes;
  ChannelResult result;
  result.layers.resize(layers);

  QrResult qr = qr_job(draw.in);
  OrderResult order = order_lmmse(qr, ports, layers, codes);
  LmmseFloat ref = lmmse_float(qr_job_float(draw.in), codes);
  result.saturations += qr.saturations + order.saturations;

  // stored coefficients as the combiner applies them
  std::vector<cdouble> fixed(order.filter.size());
  double scale = std::ldexp(1.0, order.filter_shift - 9);
  for (size_t i = 0; i < fixed.size(); ++i)
    fixed[i] = cdouble(order.filter[i].real(), order.filter[i].imag()) * scale;

  // exact per-layer SINR of both filters on H and sigma
  double noise_var = draw.sigma * draw.sigma;
  std::vector<RowResponse> row_fixed(layers), row_float(layers);
  for (int k = 0; k < layers; ++k) {
    LayerResult& layer = result.layers[k];
    row_fixed[k] = respond(fixed, draw.h, ports, layers, k);
    row_float[k] = respond(ref.filter, draw.h, ports, layers, k);
    layer.code = codes[k];
    layer.zeroed = row_fixed[k].row_energy == 0;
    layer.sinr_fixed = unbiased_sinr(row_fixed[k], noise_var);
    layer.sinr_float = unbiased_sinr(row_float[k], noise_var);
    layer.sinr_model = ref.sinr[k];
    layer.sinr_weight = std::ldexp(double(order.w_m[k]), -order.w_s[k]) * mod_energy(codes[k]);
    layer.gain_error = std::abs(row_float[k].gain) > 0
                           ? std::abs(row_fixed[k].gain) / std::abs(row_float[k].gain) - 1.0
                           : 0.0;
  }

  if (!simulate) return result;

  // grid-referenced measure on simulated vectors, from a stream of its own
  Rng rng(vector_seed);
  std::vector<double> error_fixed(layers, 0.0), error_float(layers, 0.0);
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
    std::vector<cint> y = receive(draw.h, ports, layers, x, draw.sigma, rng, &clipped);
    Lanes<cint> z = combine(order.filter, order.filter_shift, layers, ports, y.data(), &saturations);
    Lanes<cdouble> z_float = combine_float(ref.filter, layers, ports, y.data());
    for (int k = 0; k < layers; ++k) {
      cdouble s(grid[k].real(), grid[k].imag());
      error_fixed[k] += std::norm(cdouble(z[k].real(), z[k].imag()) * std::ldexp(1.0, -kZFraction) - s);
      error_float[k] += std::norm(z_float[k] - s);
      const int32_t z_top = (1 << (kZBits - 1)) - 1;
      for (int part : {z[k].real(), z[k].imag()})
        if (part == z_top || part == -z_top - 1) result.layers[k].z_clipped = true;
    }
  }
  result.saturations += saturations;
  result.clipped = clipped;

  for (int k = 0; k < layers; ++k) {
    double energy = mod_energy(codes[k]);
    double noisy = noise_var + kSampleVar;
    LayerResult& layer = result.layers[k];
    layer.simulated = true;
    layer.grid_measured_db = to_db(error_float[k] / error_fixed[k]);
    layer.grid_expected_db = to_db(grid_error(row_float[k], energy, noisy, 0.0) /
                                   grid_error(row_fixed[k], energy, noisy, kOutputVar));
  }
  return result;
}

struct Worst {
  double value = 0;
  std::string where;

  void update(double candidate, const std::string& at) {
    if (std::abs(candidate) > std::abs(value) || where.empty()) {
      value = candidate;
      where = at;
    }
  }

  const char* place() const { return where.empty() ? "(no layers)" : where.c_str(); }
};

struct Tally {
  long compared = 0;
  long over_limit = 0;
  long simulated = 0;
  long above_range = 0;
  long dead = 0;
  long zeroed = 0;
  long invalid = 0;
  long off_range_channels = 0;
  long saturations = 0;
  long clipped = 0;
  long z_clipped = 0;
  Worst deviation;
  Worst above;
  Worst weight;
  Worst gain_error;
  Worst grid;
  Worst sampling;
  double sampling_sq = 0;
  long sampling_count = 0;
  double self_check_db = 0;

  void merge(const Tally& other) {
    compared += other.compared;
    over_limit += other.over_limit;
    simulated += other.simulated;
    above_range += other.above_range;
    dead += other.dead;
    zeroed += other.zeroed;
    invalid += other.invalid;
    off_range_channels += other.off_range_channels;
    saturations += other.saturations;
    clipped += other.clipped;
    z_clipped += other.z_clipped;
    auto take = [](Worst& mine, const Worst& theirs) {
      if (!theirs.where.empty()) mine.update(theirs.value, theirs.where);
    };
    take(deviation, other.deviation);
    take(above, other.above);
    take(weight, other.weight);
    take(gain_error, other.gain_error);
    take(grid, other.grid);
    take(sampling, other.sampling);
    sampling_sq += other.sampling_sq;
    sampling_count += other.sampling_count;
    self_check_db = std::max(self_check_db, other.self_check_db);
  }
};

void add_channel(const Sweep& sweep, const Draw& draw, const ChannelResult& result, Tally& tally) {
  tally.saturations += result.saturations;
  tally.clipped += result.clipped;
  if (!draw.in_range) {
    ++tally.off_range_channels;
    return;
  }
  for (size_t k = 0; k < result.layers.size(); ++k) {
    const LayerResult& layer = result.layers[k];
    char where[128];
    std::snprintf(where, sizeof where,
                  "sigma_phi %g, SNR %g dB, channel %d, layer %zu, code %d, SINR %.1f dB",
                  sweep.sigma_phi, sweep.snr_db, draw.channel, k, layer.code,
                  to_db(layer.sinr_float));
    if (layer.sinr_float < kDeadSinr) {
      ++tally.dead;
      continue;
    }
    if (layer.zeroed) {
      ++tally.zeroed;
      continue;
    }
    double deviation = to_db(layer.sinr_fixed / layer.sinr_float);
    double self_check = std::abs(to_db(layer.sinr_float / layer.sinr_model));
    if (!std::isfinite(deviation) || !std::isfinite(self_check)) {
      ++tally.invalid;
      continue;
    }
    if (layer.sinr_float > std::pow(10.0, kRangeDb / 10.0)) {
      ++tally.above_range;
      tally.above.update(deviation, where);
      continue;
    }
    ++tally.compared;
    if (std::abs(deviation) > kLimitDb) ++tally.over_limit;
    tally.deviation.update(deviation, where);
    tally.self_check_db = std::max(tally.self_check_db, self_check);
    tally.weight.update(layer.sinr_weight > 0 ? to_db(layer.sinr_weight / layer.sinr_model)
                                                  : -std::numeric_limits<double>::infinity(),
                        where);
    tally.gain_error.update(layer.gain_error, where);
    if (!layer.simulated) continue;
    ++tally.simulated;
    tally.grid.update(layer.grid_measured_db, where);
    if (layer.z_clipped) {
      ++tally.z_clipped;
      continue;
    }
    double sampling = layer.grid_measured_db - layer.grid_expected_db;
    tally.sampling.update(sampling, where);
    tally.sampling_sq += sampling * sampling;
    ++tally.sampling_count;
  }
}

// uncoded BER of the bit-accurate model against the float64 model of the same mode

constexpr double kBerTarget = 1e-3;
constexpr double kBerLimitDb = 0.25;
constexpr double kLlrLsb = 2.0;
constexpr double kLlrShare = 0.99;

// the LLR figure is taken around the BER target, where the LLRs matter to the decoder
constexpr double kLlrBerLow = 1e-4;
constexpr double kLlrBerHigh = 1e-2;
constexpr double kBerAmplitude = 2000.0;
constexpr uint16_t kLlrScale = 256;

struct BerSweep {
  int mode = 0;
  int code = 0;
  int layers = 0;
  int list_size = 1;
  double sigma_phi = 4;
  double spacing = 0.5;
  double snr_start = 0;
  double snr_step = 1;
  int points = 1;
  int channels = 1;
  int vectors = 1;
  uint64_t seed = 0;
};

struct BerPoint {
  double snr_db = 0;
  long bits = 0;
  long errors_fixed = 0;
  long errors_float = 0;
  long llrs = 0;
  long llrs_close = 0;
  long llrs_in_range = 0;
  long llrs_in_range_close = 0;
  long reordered = 0;
  double largest_llr = 0;  // largest pre-clip magnitude
};

int hard_bits(int code, cint point) { return int(qam_bits(code, point)); }

BerPoint run_ber_point(const BerSweep& sweep, double snr_db, uint64_t seed) {
  Config cfg = config;
  int ports = cfg.ports;
  int layers = sweep.layers;
  int codes[kMaxLayers];
  for (int k = 0; k < kMaxLayers; ++k) codes[k] = sweep.code;
  BerPoint point;
  point.snr_db = snr_db;
  Rng rng(seed);
  for (int c = 0; c < sweep.channels; ++c) {
    Correlation corr{sweep.sigma_phi, sweep.spacing, rng.uniform(0, 359) * 1.0};
    std::vector<cdouble> h = uplink_channel(ports, layers, corr, rng);
    for (cdouble& v : h) v *= kBerAmplitude / std::sqrt(double(layers));
    QuantizedPrb q = quantize_channel(h, 1);
    for (size_t i = 0; i < h.size(); ++i)
      h[i] = cdouble(q.h[i].real(), q.h[i].imag()) * std::ldexp(1.0, q.exponent);
    double sigma_target = kBerAmplitude / std::sqrt(double(layers)) * std::pow(10.0, -snr_db / 20.0);
    int exponent = int(std::ceil(std::log2(sigma_target))) - 15;
    uint16_t mant = uint16_t(std::min(65535.0, std::round(std::ldexp(sigma_target, -exponent))));
    double sigma = std::ldexp(double(mant), exponent);
    QrJobIn in{cfg, layers, {QrPrb{false, q.exponent, q.h}}, mant, exponent & 0x3f};

    QrResult qr = qr_job(in);
    OrderResult fixed = order_job(qr, ports, layers, codes, sweep.mode, sweep.list_size);
    OrderFloat ref = order_float(qr_job_float(in), codes, sweep.mode, sweep.list_size);
    bool same_order = true;
    for (int s = 0; s < layers; ++s) same_order = same_order && (sweep.mode == 0 || fixed.perm[s] == ref.perm[s]);
    if (!same_order) ++point.reordered;

    // a list layer tied within rounding is scored in the bit-accurate model's order
    OrderFloat scored = same_order ? ref
                                   : order_float(qr_job_float(in), codes, sweep.mode, sweep.list_size, fixed.perm[0]);

    for (int v = 0; v < sweep.vectors; ++v) {
      std::vector<cdouble> x(layers);
      std::vector<unsigned> sent(layers);
      for (int k = 0; k < layers; ++k) {
        QamSymbols symbol = qam_symbols(codes[k], 1, rng);
        x[k] = symbol.value[0];
        sent[k] = symbol.bits[0];
      }
      std::vector<cint> y = receive(h, ports, layers, x, sigma, rng, nullptr);
      Lanes<cint> z = combine(fixed.filter, fixed.filter_shift, layers, ports, y.data(), nullptr);
      Lanes<cdouble> z_float = combine_float(ref.filter, layers, ports, y.data());
      DetectTrace trace_fixed;
      DetectTrace trace_float;
      detect_trace(fixed, codes, z.data(), kLlrScale, &trace_fixed);
      detect_float(ref, codes, z_float.data(), kLlrScale, &trace_float);

      // float max-log values of the bit-accurate candidate list, in the float model's stage order
      DetectTrace same_list;
      if (sweep.mode == 0) {
        same_list = trace_float;
      } else {
        Lanes<cdouble> z_scored = combine_float(scored.filter, layers, ports, y.data());
        DetectTrace list = trace_fixed;
        for (int k = 0; k < trace_fixed.candidates; ++k)
          for (int s = 0; s < layers; ++s)
            for (int t = 0; t < layers; ++t)
              if (scored.perm[s] == fixed.perm[t]) list.point[k][s] = trace_fixed.point[k][t];
        detect_float_list(scored, codes, z_scored.data(), kLlrScale, list, &same_list);
      }

      for (int k = 0; k < layers; ++k) {
        int count = mod_bits(codes[k]);
        unsigned got_fixed = unsigned(hard_bits(codes[k], trace_fixed.decision[k]));
        unsigned got_float = unsigned(hard_bits(codes[k], trace_float.decision[k]));
        point.errors_fixed += __builtin_popcount((got_fixed ^ sent[k]) & ((1u << count) - 1));
        point.errors_float += __builtin_popcount((got_float ^ sent[k]) & ((1u << count) - 1));
        point.bits += count;
        for (int i = 0; i < count; ++i) {
          ++point.llrs;
          point.largest_llr = std::max(point.largest_llr, std::abs(trace_fixed.llr[k][i]));
          bool near = std::abs(trace_fixed.llr[k][i] - same_list.llr[k][i]) <= kLlrLsb;
          point.llrs_close += near;
          if (std::abs(same_list.llr[k][i]) <= 127.5) {
            ++point.llrs_in_range;
            point.llrs_in_range_close += near;
          }
        }
      }
    }
  }
  return point;
}

// SNR where the BER falls through the target, by log-linear interpolation
bool crossing(const std::vector<BerPoint>& points, bool fixed, double* snr) {
  for (size_t i = 1; i < points.size(); ++i) {
    auto ber = [&](const BerPoint& p) {
      return double(fixed ? p.errors_fixed : p.errors_float) / double(std::max(1L, p.bits));
    };
    double a = ber(points[i - 1]);
    double b = ber(points[i]);
    if (a >= kBerTarget && b < kBerTarget && b > 0) {
      double fa = std::log10(a) - std::log10(kBerTarget);
      double fb = std::log10(b) - std::log10(kBerTarget);
      *snr = points[i - 1].snr_db + (points[i].snr_db - points[i - 1].snr_db) * fa / (fa - fb);
      return true;
    }
  }
  return false;
}

bool parse_ber(std::istringstream& fields, BerSweep& sweep) {
  std::string mode;
  std::string mod;
  fields >> mode >> mod >> sweep.layers >> sweep.list_size >> sweep.sigma_phi >> sweep.spacing >> sweep.snr_start >>
      sweep.snr_step >> sweep.points >> sweep.channels >> sweep.vectors >> sweep.seed;
  sweep.mode = mode == "lmmse" ? 0 : mode == "df" ? 1 : mode == "chase" ? 2 : -1;
  sweep.code = mod == "qpsk" ? 1 : mod == "16qam" ? 2 : mod == "64qam" ? 3 : mod == "256qam" ? 4 : 0;
  std::string extra;
  return bool(fields) && sweep.mode >= 0 && sweep.code > 0 && sweep.layers >= 1 && sweep.layers <= config.layers &&
         sweep.points >= 2 && sweep.channels > 0 && sweep.vectors > 0 && !(fields >> extra);
}

// a miss that dv/tests/known_issues.txt lists under target accuracy is reported but not counted
std::string known_issues_path;

bool known_issue(const std::string& name) {
  std::ifstream input(known_issues_path);
  std::string target, test;
  for (std::string line; std::getline(input, line);) {
    std::istringstream fields(line);
    if (fields >> target >> test && target == "accuracy" && test == name) return true;
  }
  return false;
}

bool run_ber(const std::vector<BerSweep>& sweeps) {
  static const char* mode_names[] = {"LMMSE", "DF", "Chase"};
  static const char* mod_names[] = {"", "QPSK", "16QAM", "64QAM", "256QAM"};
  std::vector<std::vector<BerPoint>> results(sweeps.size());
  std::vector<std::pair<size_t, int>> tasks;
  for (size_t i = 0; i < sweeps.size(); ++i) {
    results[i].resize(size_t(sweeps[i].points));
    for (int p = 0; p < sweeps[i].points; ++p) tasks.push_back({i, p});
  }
  std::atomic<size_t> next{0};
  auto worker = [&] {
    for (size_t t = next++; t < tasks.size(); t = next++) {
      const BerSweep& sweep = sweeps[tasks[t].first];
      int p = tasks[t].second;
      results[tasks[t].first][size_t(p)] =
          run_ber_point(sweep, sweep.snr_start + p * sweep.snr_step, sweep.seed);
    }
  };
  std::vector<std::thread> pool;
  for (int t = 0; t < threads; ++t) pool.emplace_back(worker);
  for (std::thread& thread : pool) thread.join();

  std::printf("\nuncoded BER at %.0e of the bit-accurate model against the float64 model of the same mode,\n",
              kBerTarget);
  std::printf("%d ports, per-port SNR of each layer, the same channels and noise at every SNR of a sweep and for\n",
              config.ports);
  std::printf("both models, LLR_SCALE %u, vectors per SNR point\n\n", kLlrScale);
  std::printf("%-6s %-7s %6s %4s %9s %7s %9s %10s %10s %9s %8s %10s\n", "mode", "mod", "layers", "q", "sigma_phi",
              "d/lambda", "vectors", "float dB", "fixed dB", "loss dB", "limit", "LLR <=2");
  bool pass = true;
  long llrs = 0;
  long close = 0;
  long llrs_all = 0;
  long close_all = 0;
  double largest_llr = 0;
  for (size_t i = 0; i < sweeps.size(); ++i) {
    const BerSweep& sweep = sweeps[i];
    double snr_fixed = 0;
    double snr_float = 0;
    bool found = crossing(results[i], true, &snr_fixed) && crossing(results[i], false, &snr_float);
    long sweep_llrs = 0;
    long sweep_close = 0;
    long reordered = 0;
    for (const BerPoint& point : results[i]) {
      double ber = double(point.errors_float) / double(std::max(1L, point.bits));
      if (ber >= kLlrBerLow && ber <= kLlrBerHigh) {
        sweep_llrs += point.llrs;
        sweep_close += point.llrs_close;
      }
      llrs_all += point.llrs;
      close_all += point.llrs_close;
      largest_llr = std::max(largest_llr, point.largest_llr);
      reordered += point.reordered;
    }
    llrs += sweep_llrs;
    close += sweep_close;
    double loss = snr_fixed - snr_float;
    bool met = found && loss <= kBerLimitDb;
    pass = pass && met;
    std::printf("%-6s %-7s %6d %4d %9g %7g %9ld ", mode_names[sweep.mode], mod_names[sweep.code], sweep.layers,
                sweep.mode == 2 ? sweep.list_size : 1, sweep.sigma_phi, sweep.spacing,
                long(sweep.channels) * sweep.vectors);
    if (found)
      std::printf("%10.2f %10.2f %+9.3f %8.2f", snr_float, snr_fixed, loss, kBerLimitDb);
    else
      std::printf("%10s %10s %9s %8.2f", "-", "-", "-", kBerLimitDb);
    if (sweep_llrs)
      std::printf(" %9.4f", double(sweep_close) / double(sweep_llrs));
    else
      std::printf(" %9s", "-");
    std::printf("%s\n", met ? "" : "  FAIL");
    if (!found) std::printf("  BER does not cross %.0e inside the swept SNRs, so the point is not measured\n", kBerTarget);
    if (reordered)
      std::printf("  %ld channels with a list layer tied within rounding, LLRs scored in the bit-accurate order\n",
                  reordered);
    for (const BerPoint& point : results[i])
      std::printf("  SNR %5.1f dB: BER float %.3e, fixed %.3e, %ld bits; LLRs within 2 LSB %.4f, %.4f of the %ld in the 8-bit range\n",
                  point.snr_db, double(point.errors_float) / double(point.bits),
                  double(point.errors_fixed) / double(point.bits), point.bits,
                  double(point.llrs_close) / double(point.llrs),
                  double(point.llrs_in_range_close) / double(std::max(1L, point.llrs_in_range)), point.llrs_in_range);
  }
  double share = double(close) / double(std::max(1L, llrs));
  std::printf("\nLLRs before clipping within %.0f LSB of the float64 max-log values of the same candidate list,\n",
              kLlrLsb);
  std::printf("at the SNR points whose float64 BER lies between %.0e and %.0e:\n", kLlrBerLow, kLlrBerHigh);
  std::printf("%.4f of %ld (specification limit %.2f)\n", share, llrs, kLlrShare);
  std::printf("information only, at every SNR point of the sweeps: %.4f of %ld\n",
              double(close_all) / double(std::max(1L, llrs_all)), llrs_all);
  std::printf("largest pre-clip LLR magnitude at every SNR point of the sweeps: %.0f (24-bit word up to %d)\n",
              largest_llr, (1 << (kPreClipBits - 1)) - 1);
  bool llr_pass = llrs > 0 && share >= kLlrShare;
  if (!llr_pass && known_issue("llr_pre_clip")) {
    std::printf("LLR accuracy: FAIL, listed as a known issue and not counted\n");
    llr_pass = true;
  }
  pass = pass && llr_pass;
  std::printf("BER and LLR accuracy: %s\n", pass ? "pass" : "FAIL");
  return pass;
}

bool read_sweeps(const char* path, std::vector<Sweep>& sweeps, std::vector<BerSweep>& ber) {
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
      if (!config_by_name(name, config) || !sweeps.empty() || !ber.empty()) {
        std::fprintf(stderr, "%s:%d: unknown configuration, or not ahead of the sweeps\n", path, lineno);
        return false;
      }
      continue;
    }
    if (line.compare(0, 4, "ber ") == 0) {
      std::string kind;
      fields >> kind;
      BerSweep sweep;
      if (!parse_ber(fields, sweep)) {
        std::fprintf(stderr, "%s:%d: cannot parse\n", path, lineno);
        return false;
      }
      ber.push_back(sweep);
      continue;
    }
    Sweep sweep{};
    std::string extra;
    fields >> sweep.sigma_phi >> sweep.snr_db >> sweep.channels >> sweep.seed;
    if (!fields || sweep.channels <= 0 || sweep.sigma_phi <= 0 || (fields >> extra)) {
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

}  // namespace

int main(int argc, char** argv) {
  if (argc >= 3) known_issues_path = argv[2];
  if (argc == 4) threads = std::max(1, std::atoi(argv[3]));
  if (argc < 2 || argc > 4) {
    std::fprintf(stderr, "usage: accuracy SWEEPS [KNOWN_ISSUES [THREADS]]\n");
    return 2;
  }
  std::vector<Sweep> sweeps;
  std::vector<BerSweep> ber;
  if (!read_sweeps(argv[1], sweeps, ber)) return 2;
  if (ber.empty()) {
    std::fprintf(stderr, "%s: no BER sweeps\n", argv[1]);
    return 2;
  }

  // one sweep per task, largest first, each drawing its channels from its own seed
  std::vector<size_t> order(sweeps.size());
  for (size_t s = 0; s < order.size(); ++s) order[s] = s;
  std::stable_sort(order.begin(), order.end(),
                   [&](size_t a, size_t b) { return sweeps[a].channels > sweeps[b].channels; });
  std::vector<Tally> tallies(sweeps.size());
  std::atomic<size_t> next{0};
  auto worker = [&] {
    for (size_t i = next++; i < order.size(); i = next++) {
      const Sweep& sweep = sweeps[order[i]];
      Rng rng(sweep.seed);
      for (int c = 0; c < sweep.channels; ++c) {
        Draw draw = draw_channel(sweep, c, rng);
        uint64_t vector_seed = sweep.seed * 0x9e3779b97f4a7c15ull + uint64_t(c) + 1;
        ChannelResult result = run_channel(draw, c < kSimulatedChannels, vector_seed);
        add_channel(sweep, draw, result, tallies[order[i]]);
      }
    }
  };
  std::vector<std::thread> pool;
  for (int t = 0; t < threads; ++t) pool.emplace_back(worker);
  for (std::thread& thread : pool) thread.join();

  const Config& cfg = config;
  std::printf("%d ports, %d layers, Kronecker channels with circular-array correlation\n",
              cfg.ports, cfg.layers);
  std::printf("unbiased per-layer SINR of the stored filter against the float64 filter,\n");
  std::printf("exact on H and sigma\n\n");
  std::printf("%9s %7s %8s %8s %6s %8s %10s %10s %10s\n", "sigma_phi", "SNR dB", "channels",
              "layers", "> 0.1", "> 30 dB", "worst dB", "> 30 dB", "grid dB");
  Tally total;
  for (size_t s = 0; s < sweeps.size(); ++s) {
    const Tally& tally = tallies[s];
    std::printf("%9g %7g %8d %8ld %6ld %8ld %+10.4f %+10.4f %+10.4f\n", sweeps[s].sigma_phi,
                sweeps[s].snr_db, sweeps[s].channels, tally.compared, tally.over_limit,
                tally.above_range, tally.deviation.value, tally.above.value, tally.grid.value);
    total.merge(tally);
  }

  std::printf("\nlayers compared %ld, over the limit %ld, above %.0f dB %ld", total.compared,
              total.over_limit, kRangeDb, total.above_range);
  std::printf(", below the dead-row SINR %ld\n", total.dead);
  std::printf("channels outside the SIGMA programming range, not compared: %ld\n",
              total.off_range_channels);
  std::printf("weight engine and combiner saturations %ld, clipped received samples %ld\n",
              total.saturations, total.clipped);
  std::printf("float64 SINR formula against the model's 1/MSE - 1, largest difference %.2e dB",
              total.self_check_db);
  std::printf(" (limit %.0e dB)\n", kSelfCheckDb);
  std::printf("rows zeroed by the order unit above the dead-row SINR %ld", total.zeroed);
  std::printf(", layers with a non-finite SINR %ld\n", total.invalid);

  std::printf("\ninformation only, not part of the pass criterion:\n");
  std::printf("  deviation above %.0f dB: %+.4f dB at %s\n", kRangeDb, total.above.value,
              total.above.place());
  std::printf("  filter gain error |F h_k| / |F_float h_k| - 1: %+.2e at %s\n",
              total.gain_error.value, total.gain_error.place());
  std::printf("  grid-referenced c_M / E|z - s|^2, %d vectors on each of the first %d channels",
              kVectors, kSimulatedChannels);
  std::printf(" of a point,\n  %ld layers: %+.4f dB at %s\n", total.simulated, total.grid.value,
              total.grid.place());
  double sampling_rms = std::sqrt(total.sampling_sq / std::max(1L, total.sampling_count));
  std::printf("  its sampling error against the analytic value on %ld layers: rms %.4f dB,\n",
              total.sampling_count, sampling_rms);
  std::printf("  worst %+.4f dB at %s\n", total.sampling.value, total.sampling.place());
  std::printf("  layers with a saturated combiner output, left out of the sampling error: %ld\n",
              total.z_clipped);

  std::printf("\nSINR of the LLR weight against the float64 SINR: %+.4f dB at %s\n",
              total.weight.value, total.weight.place());
  std::printf("worst per-layer SINR deviation up to %.0f dB: %+.4f dB at %s\n", kRangeDb,
              total.deviation.value, total.deviation.place());
  std::printf("specification limit %.1f dB\n", kLimitDb);

  bool pass = total.compared > 0 && std::abs(total.deviation.value) <= kLimitDb &&
              std::abs(total.weight.value) <= kLimitDb && total.zeroed == 0 && total.invalid == 0 &&
              total.self_check_db <= kSelfCheckDb;
  std::printf("SINR accuracy: %s\n", pass ? "pass" : "FAIL");
  bool ber_pass = run_ber(ber);
  pass = pass && ber_pass;
  std::printf("accuracy: %s\n", pass ? "pass" : "FAIL");
  return pass ? 0 : 1;
}
