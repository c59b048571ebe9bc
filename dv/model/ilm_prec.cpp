#include <algorithm>
#include <cmath>

#include "ilm_downlink.h"
#include "ilm_fixed.h"

namespace ilm {

double layer_amplitude(int amp_code) { return (16 - (amp_code & 15)) / 16.0; }

double power_limit_value(uint16_t power_limit) { return std::ldexp(double(power_limit), -16); }

namespace {

int bitlen(wide value) {
  int bits = 0;
  while (value > 0) {
    value >>= 1;
    ++bits;
  }
  return bits;
}

wide abs_wide(wide value) { return value < 0 ? -value : value; }

wide shr(wide x, int n) { return n >= 0 ? rnd(x, n) : shl(x, -n); }

struct WideC {
  wide re = 0;
  wide im = 0;
};

// saturates both parts, counting each clamped one
WideC sat_count(WideC x, int width, int& count) {
  wide re = sat(x.re, width);
  wide im = sat(x.im, width);
  count += (re != x.re) + (im != x.im);
  return WideC{re, im};
}

// solves G x = b for Hermitian positive definite G (n x n, row-major), b in place
void cholesky_solve(std::vector<cdouble> g, int n, std::vector<cdouble>& b) {
  for (int j = 0; j < n; ++j) {
    double diag = g[size_t(j) * n + j].real();
    for (int k = 0; k < j; ++k) diag -= std::norm(g[size_t(j) * n + k]);
    diag = std::sqrt(std::max(diag, 0.0));
    g[size_t(j) * n + j] = diag;
    for (int i = j + 1; i < n; ++i) {
      cdouble acc = g[size_t(i) * n + j];
      for (int k = 0; k < j; ++k) acc -= g[size_t(i) * n + k] * std::conj(g[size_t(j) * n + k]);
      g[size_t(i) * n + j] = diag > 0 ? acc / diag : 0.0;
    }
  }
  for (int i = 0; i < n; ++i) {
    cdouble acc = b[i];
    for (int k = 0; k < i; ++k) acc -= g[size_t(i) * n + k] * b[k];
    double diag = g[size_t(i) * n + i].real();
    b[i] = diag > 0 ? acc / diag : 0.0;
  }
  for (int i = n - 1; i >= 0; --i) {
    cdouble acc = b[i];
    for (int k = i + 1; k < n; ++k) acc -= std::conj(g[size_t(k) * n + i]) * b[k];
    double diag = g[size_t(i) * n + i].real();
    b[i] = diag > 0 ? acc / diag : 0.0;
  }
}

}  // namespace

PrecFloat rzf_float(const std::vector<cdouble>& h, int ports, int layers, double sqrt_alpha,
                    const int* amp_code, double limit) {
  PrecFloat out;
  out.ports = ports;
  out.layers = layers;
  out.w.assign(size_t(layers) * ports, 0.0);
  out.port_power.assign(ports, 0.0);
  out.limit = limit;

  // G = h^H h + alpha I
  std::vector<cdouble> g(size_t(layers) * layers, 0.0);
  for (int a = 0; a < layers; ++a)
    for (int b = 0; b < layers; ++b) {
      cdouble acc = 0;
      for (int p = 0; p < ports; ++p)
        acc += std::conj(h[size_t(a) * ports + p]) * h[size_t(b) * ports + p];
      g[size_t(a) * layers + b] = acc + (a == b ? sqrt_alpha * sqrt_alpha : 0.0);
    }

  // W^H = G^-1 h^H, one solve per port
  for (int p = 0; p < ports; ++p) {
    std::vector<cdouble> column(layers);
    for (int l = 0; l < layers; ++l) column[l] = std::conj(h[size_t(l) * ports + p]);
    cholesky_solve(g, layers, column);
    for (int l = 0; l < layers; ++l)
      out.w[size_t(l) * ports + p] = std::conj(column[l]) * layer_amplitude(amp_code[l]);
  }

  double peak = 0;
  for (int p = 0; p < ports; ++p) {
    for (int l = 0; l < layers; ++l) out.port_power[p] += std::norm(out.w[size_t(l) * ports + p]);
    peak = std::max(peak, out.port_power[p]);
  }
  out.beta = peak > out.limit ? std::sqrt(out.limit / peak) : 1.0;
  for (cdouble& value : out.w) value *= out.beta;
  return out;
}

PrecResult prec_job(const QrResult& qr, int ports, int layers, const int* amp_code,
                    uint16_t power_limit) {
  PrecResult out;
  out.layers = layers;
  out.ports = ports;
  out.w.assign(size_t(layers) * ports, cint(0, 0));

  for (int j = 0; j < layers; ++j)
    if (qr.inv_r_exp[j] >= 24) return out;

  // back-substitution of every port row, sorted columns
  int count = 0;
  int lambda = 24 - bitlen(wide(qr.sigma & 0xffffff));
  std::vector<std::vector<WideC>> omega(ports, std::vector<WideC>(layers));
  for (int p = 0; p < ports; ++p)
    for (int j = layers - 1; j >= 0; --j) {
      const cint& kappa = qr.q1[p][j];
      WideC a{wide(kappa.real()) << (27 - lambda), wide(kappa.imag()) << (27 - lambda)};
      for (int k = j + 1; k < layers; ++k) {
        const WideC& w = omega[p][k];
        const cint& rho = qr.r[j][k];
        a.re -= w.re * rho.real() + w.im * rho.imag();
        a.im -= w.im * rho.real() - w.re * rho.imag();
      }
      int shift = 18 - qr.inv_r_exp[j];
      a = sat_count(WideC{shr(a.re, shift), shr(a.im, shift)}, 32, count);
      wide u = qr.inv_r_mant[j];
      omega[p][j] = sat_count(WideC{rnd(a.re * u, 24), rnd(a.im * u, 24)}, 32, count);
    }

  // natural order and block scale
  int source[kMaxLayers];
  for (int n = 0; n < kMaxLayers; ++n) {
    source[n] = -1;
    for (int k = 0; k < layers && n < layers; ++k)
      if (qr.perm[k] == n) {
        source[n] = k;
        break;
      }
  }
  wide largest = 0;
  for (int p = 0; p < ports; ++p)
    for (int k = 0; k < layers; ++k)
      largest = std::max({largest, abs_wide(omega[p][k].re), abs_wide(omega[p][k].im)});
  int z = std::max(0, bitlen(largest) - 21);
  for (auto& row : omega)
    for (WideC& value : row) value = WideC{rnd(value.re, z), rnd(value.im, z)};
  const auto& nu = omega;
  int d_exp = z + lambda - 35 - qr.exponent;

  // port power and column maxima
  wide gain[kMaxLayers] = {};
  for (int n = 0; n < layers; ++n) gain[n] = 16 - (amp_code[n] & 15);
  wide power_max = 0;
  for (int m = 0; m < ports; ++m) {
    wide power = 0;
    for (int n = 0; n < layers; ++n) {
      if (source[n] < 0) continue;
      const WideC& v = nu[m][source[n]];
      power += gain[n] * gain[n] * (v.re * v.re + v.im * v.im);
    }
    power_max = std::max(power_max, power);
  }
  wide y = 0;
  for (int n = 0; n < layers; ++n) {
    if (source[n] < 0) continue;
    wide column = 0;
    for (int p = 0; p < ports; ++p)
      column = std::max({column, abs_wide(nu[p][source[n]].re), abs_wide(nu[p][source[n]].im)});
    y = std::max(y, gain[n] * column);
  }

  // beta
  wide pl = power_limit;
  int t = 2 * d_exp + 16;
  wide threshold = t <= 0 ? shl(pl, -t) : floor_shift(pl, t);
  wide beta_m = wide(1) << 23;
  int f_exp = d_exp - 23;
  if (power_max > threshold) {
    int v = std::max(0, bitlen(power_max) - 40);
    v += v & 1;
    wide reduced = rnd(power_max, v);
    Rsqrt root = rsqrt(uint64_t(pl * reduced));
    wide b = pl * wide(root.mant);
    int r = std::max(0, bitlen(b) - 24);
    beta_m = rnd(b, r);
    f_exp = r + root.exponent - 31 - v / 2;
    int s = f_exp - d_exp;
    bool above_one = s >= 0 ? shl(beta_m, s) > 1 : beta_m > shl(1, -s);
    if (above_one) {
      beta_m = wide(1) << 23;
      f_exp = d_exp - 23;
    }
  }

  // precoder shift and coefficients
  wide x = y * beta_m;
  int shift_w = 0;
  if (x > 0) {
    int unclamped = bitlen(x) + f_exp;
    shift_w = std::clamp(unclamped, -128, 127);
    if (shift_w != unclamped) ++count;
  }
  for (int n = 0; n < layers; ++n) {
    if (source[n] < 0) continue;
    wide c = gain[n] * beta_m;
    for (int p = 0; p < ports; ++p) {
      const WideC& v = nu[p][source[n]];
      int shift = shift_w - 17 - f_exp;
      WideC w = sat_count(WideC{shr(v.re * c, shift), shr(v.im * c, shift)}, 18, count);
      out.w[size_t(n) * ports + p] = cint(int32_t(w.re), int32_t(w.im));
    }
  }
  out.precoder_shift = shift_w;
  out.saturations = count;
  out.saturated = count > 0;
  return out;
}

PrecFloat prec_job_float(const QrJobIn& job, const int* amp_code, uint16_t power_limit) {
  return rzf_float(group_average(job), job.cfg.ports, job.layers,
                   sigma_value(job.sigma_mant, job.sigma_exp), amp_code,
                   power_limit_value(power_limit));
}

std::vector<cdouble> prec_weights(const PrecResult& prec) {
  std::vector<cdouble> out(prec.w.size());
  double scale = std::ldexp(1.0, prec.precoder_shift - 17);
  for (size_t n = 0; n < prec.w.size(); ++n)
    out[n] = cdouble(prec.w[n].real(), prec.w[n].imag()) * scale;
  return out;
}

}  // namespace ilm
