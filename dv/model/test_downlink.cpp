#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>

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

}  // namespace

int main() {
  struct Case {
    const char* name;
    std::function<void()> body;
  };
  std::vector<Case> cases = {
      {"qr_downlink_load", test_qr_downlink_load},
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
