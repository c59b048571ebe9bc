#include <algorithm>
#include <cmath>
#include <cstdio>
#include <fstream>
#include <sstream>
#include <string>

#include "ilm_chan.h"
#include "ilm_fixed.h"
#include "ilm_model.h"

using namespace ilm;

namespace {

struct CaseSpec {
  Config cfg;
  int layers;
  int prbs;
  double sigma_log2;
  double sigma_phi;
  uint64_t seed;
};

void dump_case(std::FILE* out, int id, const CaseSpec& spec) {
  Rng rng(spec.seed);
  Config cfg = spec.cfg;
  std::vector<cdouble> h = spec.sigma_phi > 0
                               ? uplink_channel(cfg.ports, spec.layers, Correlation{spec.sigma_phi, 0.5, 30.0}, rng)
                               : uncorrelated_channel(cfg.ports, spec.layers, rng);
  double amplitude = std::ldexp(1.0, rng.uniform(4, 12));
  for (cdouble& v : h) v *= amplitude;

  QrJobIn in;
  in.cfg = cfg;
  in.layers = spec.layers;
  for (int n = 0; n < spec.prbs; ++n) {
    QuantizedPrb q = quantize_channel(h, rng.uniform(0, 2));
    in.prbs.push_back(QrPrb{false, q.exponent, q.h});
  }
  std::vector<cdouble> average = group_average(in);
  double hmax = 0;
  for (cdouble v : average) hmax = std::max({hmax, std::abs(v.real()), std::abs(v.imag())});
  double sigma = hmax * std::exp2(spec.sigma_log2);
  int exponent = int(std::ceil(std::log2(sigma))) - 15;
  in.sigma_exp = exponent & 0x3f;
  in.sigma_mant = uint16_t(std::min(65535.0, std::round(std::ldexp(sigma, -exponent))));

  int codes[kMaxLayers];
  for (int k = 0; k < 8; ++k) codes[k] = 1 + rng.uniform(0, 3);
  for (int k = 8; k < kMaxLayers; ++k) codes[k] = k < spec.layers ? 1 + rng.uniform(0, 3) : 0;

  QrResult qr = qr_job(in);
  OrderResult order = order_lmmse(qr, cfg.ports, spec.layers, codes);
  LmmseFloat ref = lmmse_float(qr_job_float(in), codes);

  int layers = spec.layers;
  std::fprintf(out, "case %d %d %d %d %u %.17g\n", id, cfg.ports, layers, qr.exponent, qr.sigma,
               sigma_value(in.sigma_mant, in.sigma_exp));
  std::fprintf(out, "perm");
  for (int k = 0; k < layers; ++k) std::fprintf(out, " %d", qr.perm[k]);
  std::fprintf(out, "\ncodes");
  for (int k = 0; k < layers; ++k) std::fprintf(out, " %d", codes[k]);
  std::fprintf(out, "\nh");
  for (cdouble v : average) std::fprintf(out, " %.17g %.17g", v.real(), v.imag());
  std::fprintf(out, "\nr");
  for (int k = 0; k < layers; ++k)
    for (int m = 0; m < layers; ++m) std::fprintf(out, " %d %d", qr.r[k][m].real(), qr.r[k][m].imag());
  std::fprintf(out, "\ninvr");
  for (int k = 0; k < layers; ++k) std::fprintf(out, " %u %d", qr.inv_r_mant[k], qr.inv_r_exp[k]);
  std::fprintf(out, "\nq");
  for (int i = 0; i < cfg.ports; ++i)
    for (int k = 0; k < layers; ++k) std::fprintf(out, " %d %d", qr.q1[i][k].real(), qr.q1[i][k].imag());
  std::fprintf(out, "\ntau");
  for (int k = 0; k < layers; ++k)
    for (int m = 0; m < layers; ++m)
      std::fprintf(out, " %d %d", m >= k ? order.inverse[k][m].real() : 0, m >= k ? order.inverse[k][m].imag() : 0);
  std::fprintf(out, "\ntauexp");
  for (int k = 0; k < layers; ++k) std::fprintf(out, " %d", order.inverse_exp[k]);
  std::fprintf(out, "\nsinr_float");
  for (int k = 0; k < layers; ++k) std::fprintf(out, " %.17g", ref.sinr[k]);
  std::fprintf(out, "\nsinr_fixed");
  for (int k = 0; k < layers; ++k)
    std::fprintf(out, " %.17g", std::ldexp(double(order.w_m[k]), -order.w_s[k]) * mod_energy(codes[k]));
  std::fprintf(out, "\nsaturations %d %d\nend\n", qr.saturations, order.saturations);
}

}  // namespace

int main(int argc, char** argv) {
  if (argc != 3) {
    std::fprintf(stderr, "usage: model_dump CASES OUT\n");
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

  // constellation tables, b(i) in bit i
  for (int code = 1; code <= 4; ++code)
    for (unsigned bits = 0; bits < (1u << mod_bits(code)); ++bits) {
      cint grid = qam_grid(code, bits);
      std::fprintf(out, "qam %d %u %d %d\n", code, bits, grid.real(), grid.imag());
    }

  std::string line;
  int id = 0;
  int lineno = 0;
  while (std::getline(cases, line)) {
    ++lineno;
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::string kind;
    fields >> kind;
    if (kind == "case") {
      std::string config;
      CaseSpec spec{};
      fields >> config >> spec.layers >> spec.prbs >> spec.sigma_log2 >> spec.sigma_phi >> spec.seed;
      if (!fields || !config_by_name(config, spec.cfg)) {
        std::fprintf(stderr, "%s:%d: cannot parse\n", argv[1], lineno);
        return 2;
      }
      dump_case(out, id++, spec);
    } else if (kind == "random") {
      int count = 0;
      uint64_t seed = 0;
      fields >> count >> seed;
      if (!fields) {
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
      for (int n = 0; n < count; ++n) {
        CaseSpec spec{};
        if (named)
          spec.cfg = only;
        else
          spec.cfg = rng.uniform(0, 1) ? cfg_ref() : cfg_impl();
        spec.layers = rng.uniform(1, spec.cfg.layers);
        spec.prbs = 1 << rng.uniform(0, 2);
        spec.sigma_log2 = rng.uniform(-80, 40) / 10.0;
        spec.sigma_phi = rng.uniform(0, 1) ? 4.0 + rng.uniform(0, 16) : 0.0;
        spec.seed = seed * 1000003u + uint64_t(n);
        dump_case(out, id++, spec);
      }
    } else {
      std::fprintf(stderr, "%s:%d: unknown line\n", argv[1], lineno);
      return 2;
    }
  }
  std::fclose(out);
  std::printf("%d cases written to %s\n", id, argv[2]);
  return id > 0 ? 0 : 1;
}
