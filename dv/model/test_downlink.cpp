#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>

#include "ilm_downlink.h"
#include "ilm_fixed.h"
#include "test_support.h"

using namespace ilm;
using namespace ilm::test;

namespace {

QrJobIn dl_qr_in(const Config& cfg, int layers, int prbs, Rng& rng) {
  std::vector<cdouble> h = uplink_channel(cfg.ports, layers, Correlation{4.0, 0.5, 10.0}, rng);
  double scale = std::ldexp(1.0, rng.uniform(-4, 12));
  for (cdouble& v : h) v *= scale;
  QrJobIn in;
  in.cfg = cfg;
  in.layers = layers;
  in.dir = kDirDl;
  for (int n = 0; n < prbs; ++n) {
    QuantizedPrb q = quantize_channel(h, rng.uniform(0, 3));
    in.prbs.push_back(QrPrb{false, q.exponent, q.h});
  }
  double hmax = 0;
  for (cdouble v : group_average(in)) hmax = std::max({hmax, std::abs(v.real()), std::abs(v.imag())});
  double level = hmax * std::ldexp(1.0, rng.uniform(-8, 2));
  int exponent = int(std::ceil(std::log2(level))) - 15;
  in.sigma_exp = exponent & 0x3f;
  in.sigma_mant = uint16_t(std::min(65535.0, std::round(std::ldexp(level, -exponent))));
  return in;
}

// a downlink job is an uplink job on the conjugated estimates, bit for bit
void test_qr_downlink_load() {
  Rng rng(41);
  for (const Config& cfg : {cfg_ref(), cfg_impl()})
    for (int trial = 0; trial < 40; ++trial) {
      int layers = 1 + rng.uniform(0, cfg.layers - 1);
      QrJobIn dl = dl_qr_in(cfg, layers, 1 << rng.uniform(0, 2), rng);
      QrJobIn ul = dl;
      ul.dir = kDirUl;
      for (QrPrb& prb : ul.prbs)
        for (cint& v : prb.h) v = std::conj(v);

      QrResult a = qr_job(dl);
      QrResult b = qr_job(ul);
      ILM_CHECK(a.exponent == b.exponent && a.sigma == b.sigma && a.saturations == b.saturations);
      for (int k = 0; k < layers; ++k) {
        ILM_CHECK(a.perm[k] == b.perm[k]);
        ILM_CHECK(a.inv_r_mant[k] == b.inv_r_mant[k] && a.inv_r_exp[k] == b.inv_r_exp[k]);
        for (int m = 0; m < layers; ++m) ILM_CHECK(a.r[k][m] == b.r[k][m]);
      }
      for (int i = 0; i < cfg.ports; ++i) ILM_CHECK(a.q1[i] == b.q1[i]);

      // float twin: conj(H) averaged, and the inserted level is the header's
      std::vector<cdouble> hd = group_average(dl);
      std::vector<cdouble> hu = group_average(ul);
      double worst = 0;
      for (size_t n = 0; n < hd.size(); ++n) worst = std::max(worst, std::abs(hd[n] - hu[n]));
      ILM_CHECK(worst == 0);
      QrFloat f = qr_job_float(dl);
      ILM_CHECK(f.sigma == sigma_value(dl.sigma_mant, dl.sigma_exp));
      ILM_CHECK(std::abs(hd[0] - std::conj(hu[0])) > 0 || hd[0].imag() == 0);
    }

  // the conjugate is taken on load: one entry with an imaginary part flips it
  Config cfg = cfg_impl();
  QrJobIn in;
  in.cfg = cfg;
  in.layers = 1;
  in.sigma_mant = 1 << 12;
  in.sigma_exp = 0;
  std::vector<cint> h(cfg.ports, cint(0, 0));
  h[0] = cint(1000, 3000);
  in.prbs.push_back(QrPrb{false, 0, h});
  in.dir = kDirUl;
  QrResult up = qr_job(in);
  in.dir = kDirDl;
  QrResult down = qr_job(in);
  ILM_CHECK(up.q1[0][0].imag() > 0 && down.q1[0][0] == std::conj(up.q1[0][0]));
  ILM_CHECK(group_average(in)[0] == cdouble(1000, -3000));
}


// W = h (h^H h + alpha I)^-1 three ways: the solve, the QR route Q1 R^-H, and its defining equation
void test_rzf_float() {
  Rng rng(42);
  double worst_qr = 0;
  double worst_equation = 0;
  double worst_limit = 0;
  int limited = 0;
  for (int trial = 0; trial < 60; ++trial) {
    Config cfg = trial % 2 ? cfg_ref() : cfg_impl();
    int layers = 1 + rng.uniform(0, cfg.layers - 1);
    std::vector<cdouble> h = uplink_channel(cfg.ports, layers, Correlation{4.0 + trial, 0.5, 0}, rng);
    double sqrt_alpha = std::ldexp(1.0, rng.uniform(-6, 2));
    int codes[8] = {};
    for (int l = 0; l < layers; ++l) codes[l] = rng.uniform(0, 15);
    PrecFloat plain = rzf_float(h, cfg.ports, layers, sqrt_alpha, codes, 1e300);
    ILM_CHECK(plain.beta == 1.0);

    QrFloat qr = sorted_qr(h, cfg.ports, layers, sqrt_alpha);
    // X = R^-H, lower triangular, so X R^H = I by forward substitution
    cdouble x[8][8] = {};
    for (int i = 0; i < layers; ++i) {
      for (int j = 0; j <= i; ++j) {
        cdouble acc = i == j ? 1.0 : 0.0;
        for (int m = j; m < i; ++m) acc -= std::conj(qr.r[m][i]) * x[m][j];
        x[i][j] = acc / std::conj(qr.r[i][i]);
      }
    }
    for (int k = 0; k < layers; ++k)
      for (int p = 0; p < cfg.ports; ++p) {
        cdouble acc = 0;
        for (int m = k; m < layers; ++m) acc += qr.q1[p][m] * x[m][k];
        int l = qr.perm[k];
        cdouble direct = plain.w[size_t(l) * cfg.ports + p] / layer_amplitude(codes[l]);
        worst_qr = std::max(worst_qr, std::abs(acc - direct) * sqrt_alpha);
      }

    // (h^H h + alpha I) W^H = h^H with the amplitudes taken out
    for (int a = 0; a < layers; ++a)
      for (int p = 0; p < cfg.ports; ++p) {
        cdouble acc = sqrt_alpha * sqrt_alpha * std::conj(plain.w[size_t(a) * cfg.ports + p]) /
                      layer_amplitude(codes[a]);
        for (int b = 0; b < layers; ++b) {
          cdouble gab = 0;
          for (int q = 0; q < cfg.ports; ++q)
            gab += std::conj(h[size_t(a) * cfg.ports + q]) * h[size_t(b) * cfg.ports + q];
          acc += gab * std::conj(plain.w[size_t(b) * cfg.ports + p]) / layer_amplitude(codes[b]);
        }
        worst_equation = std::max(worst_equation, std::abs(acc - std::conj(h[size_t(a) * cfg.ports + p])));
      }

    // a limit below the peak brings the peak port exactly to it and scales every entry alike
    double peak = *std::max_element(plain.port_power.begin(), plain.port_power.end());
    double limit = peak * (0.2 + 0.7 * (trial % 5) / 4.0);
    PrecFloat capped = rzf_float(h, cfg.ports, layers, sqrt_alpha, codes, limit);
    if (capped.beta < 1) ++limited;
    double top = 0;
    for (int p = 0; p < cfg.ports; ++p) {
      double power = 0;
      for (int l = 0; l < layers; ++l) power += std::norm(capped.w[size_t(l) * cfg.ports + p]);
      top = std::max(top, power);
    }
    worst_limit = std::max(worst_limit, std::abs(top / std::min(limit, peak) - 1));
    for (size_t n = 0; n < capped.w.size(); ++n)
      ILM_CHECK(std::abs(capped.w[n] - plain.w[n] * capped.beta) <= 1e-12 * std::abs(plain.w[n]) + 1e-300);
  }
  std::printf("  QR route %.2e, normal equations %.2e, peak port against the limit %.2e, %d limited\n",
              worst_qr, worst_equation, worst_limit, limited);
  ILM_CHECK(worst_qr < 1e-9);
  ILM_CHECK(worst_equation < 1e-9);
  ILM_CHECK(worst_limit < 1e-12);
  ILM_CHECK(limited > 30);
}

}  // namespace

int main() {
  struct Case {
    const char* name;
    std::function<void()> body;
  };
  std::vector<Case> cases = {
      {"qr_downlink_load", test_qr_downlink_load},
      {"rzf_float", test_rzf_float},
  };
  int failed_cases = 0;
  for (const Case& c : cases) {
    int before = failures();
    c.body();
    bool ok = failures() == before;
    std::printf("%-24s %s\n", c.name, ok ? "pass" : "FAIL");
    if (!ok) ++failed_cases;
  }
  std::printf("%zu cases, %d failed\n", cases.size(), failed_cases);
  return failed_cases ? 1 : 0;
}
