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

struct DetectSpec {
  Config cfg;
  int layers = 1;
  int mode = 1;
  int list_size = 1;
  int codes[kMaxLayers] = {};
  double snr_db = 20;
  double sigma_phi = 0;
  int vectors = 1;
  uint64_t seed = 0;
  bool same_columns = false;
};

void print_complex(std::FILE* out, const char* key, const cdouble* values, size_t count) {
  std::fprintf(out, "%s", key);
  for (size_t i = 0; i < count; ++i) std::fprintf(out, " %.17g %.17g", values[i].real(), values[i].imag());
  std::fprintf(out, "\n");
}

void dump_detect(std::FILE* out, int& id, const DetectSpec& spec) {
  Rng rng(spec.seed);
  const Config& cfg = spec.cfg;
  int ports = cfg.ports;
  int layers = spec.layers;
  std::vector<cdouble> h = spec.sigma_phi > 0
                               ? uplink_channel(ports, layers, Correlation{spec.sigma_phi, 0.5, 30.0}, rng)
                               : uncorrelated_channel(ports, layers, rng);
  if (spec.same_columns && layers > 1)
    for (int p = 0; p < ports; ++p) h[size_t(ports) + p] = h[size_t(p)];
  double amplitude = 1500.0 / std::sqrt(double(layers));
  for (cdouble& v : h) v *= amplitude;

  QrJobIn in;
  in.cfg = cfg;
  in.layers = layers;
  QuantizedPrb q = quantize_channel(h, 1);
  in.prbs.push_back(QrPrb{false, q.exponent, q.h});
  double sigma_target = amplitude * std::pow(10.0, -spec.snr_db / 20.0);
  int exponent = int(std::ceil(std::log2(sigma_target))) - 15;
  in.sigma_exp = exponent & 0x3f;
  in.sigma_mant = uint16_t(std::min(65535.0, std::round(std::ldexp(sigma_target, -exponent))));
  double sigma = sigma_value(in.sigma_mant, in.sigma_exp);

  QrFloat qf = qr_job_float(in);
  std::vector<std::vector<cint>> received;
  for (int v = 0; v < spec.vectors; ++v) {
    std::vector<cdouble> x(layers);
    for (int k = 0; k < layers; ++k) x[k] = qam_symbols(spec.codes[k], 1, rng).value[0];
    received.push_back(receive(qf.h, ports, layers, x, sigma, rng, nullptr));
  }

  OrderFloat of = order_float(qf, spec.codes, spec.mode, spec.list_size);
  OrderResult ob = order_job(qr_job(in), ports, layers, spec.codes, spec.mode, spec.list_size);

  for (int fixed = 0; fixed < 2; ++fixed) {
    std::fprintf(out, "detect %d %d %d %d %d %.17g %d\n", id++, ports, layers, spec.mode, spec.list_size, sigma,
                 fixed);
    std::fprintf(out, "codes");
    for (int k = 0; k < layers; ++k) std::fprintf(out, " %d", spec.codes[k]);
    print_complex(out, "\nh", qf.h.data(), qf.h.size());
    const int* perm = fixed ? ob.perm : of.perm;
    std::fprintf(out, "perm");
    for (int s = 0; s < layers; ++s) std::fprintf(out, " %d", perm[s]);
    std::fprintf(out, "\nlist_layer %d\n", fixed ? ob.list_layer : of.list_layer);
    std::vector<cdouble> filter = of.filter;
    cdouble feedback[kMaxLayers][kMaxLayers];
    double weight[kMaxLayers];
    for (int s = 0; s < kMaxLayers; ++s) {
      weight[s] = of.weight[s];
      for (int t = 0; t < kMaxLayers; ++t) feedback[s][t] = of.feedback[s][t];
    }
    if (fixed) {
      for (size_t i = 0; i < filter.size(); ++i)
        filter[i] = cdouble(std::ldexp(ob.filter[i].real(), ob.filter_shift - 9),
                            std::ldexp(ob.filter[i].imag(), ob.filter_shift - 9));
      for (int s = 0; s < kMaxLayers; ++s) {
        weight[s] = std::ldexp(double(ob.w_m[s]), -ob.w_s[s]);
        for (int t = 0; t < kMaxLayers; ++t)
          feedback[s][t] = cdouble(std::ldexp(ob.feedback[s][t].real(), ob.feedback_shift - 16),
                                   std::ldexp(ob.feedback[s][t].imag(), ob.feedback_shift - 16));
      }
      std::fprintf(out, "raw %d", ob.feedback_shift);
      for (int s = 0; s < layers; ++s)
        std::fprintf(out, " %u %d %u %d", unsigned(ob.w_m[perm[s]]), ob.w_s[perm[s]], unsigned(ob.v_m[s]), ob.v_sh[s]);
      for (int s = 0; s < layers; ++s)
        for (int t = 0; t < layers; ++t) std::fprintf(out, " %d %d", ob.feedback[s][t].real(), ob.feedback[s][t].imag());
      std::fprintf(out, "\n");
    } else {
      std::fprintf(out, "selection");
      for (int s = 0; s < layers; ++s) std::fprintf(out, " %.17g", of.selection[s]);
      std::fprintf(out, "\nd2");
      for (int s = 0; s < layers; ++s) std::fprintf(out, " %.17g", of.d2[s]);
      std::fprintf(out, "\nenergy");
      for (int s = 0; s < layers; ++s) std::fprintf(out, " %.17g", of.energy[s]);
      std::fprintf(out, "\n");
    }
    print_complex(out, "filter", filter.data(), filter.size());
    std::fprintf(out, "feedback");
    for (int s = 0; s < layers; ++s)
      for (int t = 0; t < layers; ++t) std::fprintf(out, " %.17g %.17g", feedback[s][t].real(), feedback[s][t].imag());
    std::fprintf(out, "\nweight");
    for (int k = 0; k < layers; ++k) std::fprintf(out, " %.17g", weight[k]);
    std::fprintf(out, "\n");

    for (const std::vector<cint>& y : received) {
      DetectTrace trace;
      std::fprintf(out, "vec");
      for (cint value : y) std::fprintf(out, " %d %d", value.real(), value.imag());
      std::fprintf(out, "\n");
      if (fixed) {
        Lanes<cint> z = combine(ob.filter, ob.filter_shift, layers, ports, y.data(), nullptr);
        detect_trace(ob, spec.codes, z.data(), 256, &trace);
        std::fprintf(out, "z");
        for (int k = 0; k < layers; ++k) std::fprintf(out, " %d %d", z[k].real(), z[k].imag());
      } else {
        Lanes<cdouble> z = combine_float(of.filter, layers, ports, y.data());
        detect_float(of, spec.codes, z.data(), 256, &trace);
        print_complex(out, "z", z.data(), size_t(layers));
      }
      std::fprintf(out, "%sdec", fixed ? "\n" : "");
      for (int k = 0; k < layers; ++k) std::fprintf(out, " %d %d", trace.decision[k].real(), trace.decision[k].imag());
      std::fprintf(out, "\n");
      for (int c = 0; c < trace.candidates; ++c) {
        std::fprintf(out, "cand %.17g", trace.cost[c]);
        for (int s = 0; s < layers; ++s) std::fprintf(out, " %d %d", trace.point[c][s].real(), trace.point[c][s].imag());
        std::fprintf(out, "\n");
      }
      std::fprintf(out, "llr");
      for (int k = 0; k < layers; ++k)
        for (int i = 0; i < mod_bits(spec.codes[k]); ++i) std::fprintf(out, " %.17g", trace.llr[k][i]);
      std::fprintf(out, "\n");
    }
    std::fprintf(out, "end\n");
  }
}

bool parse_codes(const std::string& text, int layers, Rng& rng, int* codes) {
  if (text == "r") {
    for (int k = 0; k < layers; ++k) codes[k] = rng.uniform(1, 4);
    return true;
  }
  std::istringstream list(text);
  std::string item;
  int k = 0;
  while (std::getline(list, item, ',') && k < kMaxLayers) codes[k++] = std::stoi(item);
  for (; k < layers && k > 0; ++k) codes[k] = codes[k - 1];
  return k >= layers;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc != 3) {
    std::fprintf(stderr, "usage: detect_dump CASES OUT\n");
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
    fields >> kind;
    if (kind == "detect" || kind == "same") {
      std::string config;
      std::string codes;
      DetectSpec spec;
      fields >> config >> spec.layers >> spec.mode >> spec.list_size >> codes >> spec.snr_db >> spec.sigma_phi >>
          spec.vectors >> spec.seed;
      Rng code_rng(spec.seed ^ 0x5bd1e995u);
      if (!fields || !config_by_name(config, spec.cfg) || spec.layers < 1 || spec.layers > spec.cfg.layers ||
          !parse_codes(codes, spec.layers, code_rng, spec.codes)) {
        std::fprintf(stderr, "%s:%d: cannot parse\n", argv[1], lineno);
        return 2;
      }
      spec.same_columns = kind == "same";
      dump_detect(out, id, spec);
    } else if (kind == "random") {
      int count = 0;
      int vectors = 0;
      uint64_t seed = 0;
      fields >> count >> vectors >> seed;
      if (!fields) {
        std::fprintf(stderr, "%s:%d: cannot parse\n", argv[1], lineno);
        return 2;
      }
      Rng rng(seed);
      for (int n = 0; n < count; ++n) {
        DetectSpec spec;
        spec.cfg = rng.uniform(0, 1) ? cfg_ref() : cfg_impl();
        spec.layers = rng.uniform(1, spec.cfg.layers);
        spec.mode = rng.uniform(1, 2);
        spec.list_size = rng.uniform(1, 8);
        for (int k = 0; k < spec.layers; ++k) spec.codes[k] = rng.uniform(1, 4);
        spec.snr_db = rng.uniform(0, 30);
        spec.sigma_phi = rng.uniform(0, 1) ? 4.0 + rng.uniform(0, 16) : 0.0;
        spec.vectors = vectors;
        spec.seed = seed * 1000003u + uint64_t(n);
        dump_detect(out, id, spec);
      }
    } else {
      std::fprintf(stderr, "%s:%d: unknown line\n", argv[1], lineno);
      return 2;
    }
  }
  std::fclose(out);
  std::printf("%d detection cases written to %s\n", id, argv[2]);
  return id > 0 ? 0 : 1;
}
