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

// a named configuration, or one of the reference and implementation configurations at random
void dump_case(std::FILE* out, int id, Rng& rng, const Config* only) {
  Config cfg = only ? *only : rng.uniform(0, 1) ? cfg_ref() : cfg_impl();
  int layers = rng.uniform(1, cfg.layers);
  int prbs = 1 << rng.uniform(0, 2);
  double sigma_phi = rng.uniform(0, 1) ? 4.0 + rng.uniform(0, 26) : 0.0;
  std::vector<cdouble> h = sigma_phi > 0
                               ? uplink_channel(cfg.ports, layers, Correlation{sigma_phi, 0.5, 0.0}, rng)
                               : uncorrelated_channel(cfg.ports, layers, rng);
  double amplitude = std::sqrt(double(layers)) / cfg.ports * std::ldexp(1.0, rng.uniform(-3, 3));
  for (cdouble& v : h) v *= amplitude;

  QrJobIn in;
  in.cfg = cfg;
  in.layers = layers;
  in.dir = kDirDl;
  for (int n = 0; n < prbs; ++n) {
    QuantizedPrb q = quantize_channel(h, rng.uniform(0, 2));
    in.prbs.push_back(QrPrb{false, q.exponent, q.h});
  }
  std::vector<cdouble> average = group_average(in);
  double hmax = 0;
  for (cdouble v : average) hmax = std::max({hmax, std::abs(v.real()), std::abs(v.imag())});
  double level = hmax * std::exp2(rng.uniform(-80, 40) / 10.0);
  int exponent = int(std::ceil(std::log2(level))) - 15;
  in.sigma_exp = exponent & 0x3f;
  in.sigma_mant = uint16_t(std::min(65535.0, std::round(std::ldexp(level, -exponent))));

  int codes[kMaxLayers] = {};
  for (int k = 0; k < layers; ++k) codes[k] = rng.uniform(0, 15);
  PrecFloat open = prec_job_float(in, codes, 65535);
  double peak = *std::max_element(open.port_power.begin(), open.port_power.end());
  double limit = peak * std::exp2(rng.uniform(-30, 10) / 10.0);
  uint16_t power_limit = uint16_t(std::clamp(std::round(std::ldexp(limit, 16)), 0.0, 65535.0));

  QrResult qr = qr_job(in);
  PrecResult prec = prec_job(qr, cfg.ports, layers, codes, power_limit);

  std::fprintf(out, "case %d %d %d %d %u %.17g %u %d\n", id, cfg.ports, layers, qr.exponent, qr.sigma,
               sigma_value(in.sigma_mant, in.sigma_exp), unsigned(power_limit), prec.precoder_shift);
  std::fprintf(out, "perm");
  for (int k = 0; k < layers; ++k) std::fprintf(out, " %d", qr.perm[k]);
  std::fprintf(out, "\ncodes");
  for (int k = 0; k < layers; ++k) std::fprintf(out, " %d", codes[k]);
  std::fprintf(out, "\nh");
  for (cdouble v : average) std::fprintf(out, " %.17g %.17g", v.real(), v.imag());
  std::fprintf(out, "\nr");
  for (int k = 0; k < layers; ++k)
    for (int m = 0; m < layers; ++m) std::fprintf(out, " %d %d", qr.r[k][m].real(), qr.r[k][m].imag());
  std::fprintf(out, "\nq");
  for (int i = 0; i < cfg.ports; ++i)
    for (int k = 0; k < layers; ++k) std::fprintf(out, " %d %d", qr.q1[i][k].real(), qr.q1[i][k].imag());
  std::fprintf(out, "\nw");
  for (const cint& v : prec.w) std::fprintf(out, " %d %d", v.real(), v.imag());
  std::fprintf(out, "\nsaturations %d %d\nend\n", qr.saturations, prec.saturations);
}

}  // namespace

int main(int argc, char** argv) {
  if (argc != 3) {
    std::fprintf(stderr, "usage: prec_dump CASES OUT\n");
    return 2;
  }
  std::ifstream cases(argv[1]);
  if (!cases) {
    std::fprintf(stderr, "cannot read %s\n", argv[1]);
    return 2;
  }
  std::FILE* out = std::fopen(argv[2], "w");
  if (!out) {
    std::fprintf(stderr, "cannot write %s\n", argv[2]);
    return 2;
  }
  std::string line;
  int id = 0;
  int lineno = 0;
  while (std::getline(cases, line)) {
    ++lineno;
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::string kind;
    int count = 0;
    uint64_t seed = 0;
    fields >> kind >> count >> seed;
    if (!fields || kind != "random" || count <= 0) {
      std::fprintf(stderr, "%s:%d: cannot parse\n", argv[1], lineno);
      return 2;
    }
    std::string config;
    Config only{};
    const bool named = bool(fields >> config);
    if (named && !config_by_name(config, only)) {
      std::fprintf(stderr, "%s:%d: unknown configuration %s\n", argv[1], lineno, config.c_str());
      return 2;
    }
    Rng rng(seed);
    for (int n = 0; n < count; ++n) dump_case(out, id++, rng, named ? &only : nullptr);
  }
  std::fclose(out);
  std::printf("%d cases written to %s\n", id, argv[2]);
  return id > 0 ? 0 : 1;
}
