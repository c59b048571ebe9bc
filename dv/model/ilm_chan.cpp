#include "ilm_chan.h"

#include <algorithm>
#include <cmath>

namespace ilm {

cdouble Rng::complex_normal(double variance) {
  double scale = std::sqrt(variance / 2.0);
  double re = normal() * scale;
  double im = normal() * scale;
  return cdouble(re, im);
}

uint32_t Rng::bits(int count) {
  uint64_t value = engine_();
  return count >= 32 ? uint32_t(value) : uint32_t(value & ((uint64_t(1) << count) - 1));
}

int Rng::uniform(int low, int high) {
  std::uniform_int_distribution<int> pick(low, high);
  return pick(engine_);
}

std::vector<cdouble> circular_correlation(int n, const Correlation& corr) {
  const double pi = std::acos(-1.0);
  double sigma_phi = corr.sigma_phi_deg * pi / 180.0;
  double mean_angle = corr.mean_angle_deg * pi / 180.0;
  std::vector<cdouble> r(size_t(n) * n, 0.0);
  for (int k1 = 1; k1 <= n; ++k1) {
    for (int k2 = 1; k2 <= n; ++k2) {
      if (k1 == k2 || n == 1) {
        r[size_t(k1 - 1) * n + (k2 - 1)] = 1.0;
        continue;
      }
      double theta = 2.0 * pi * corr.d_lambda * std::sin(pi * (k1 - k2) / n) / std::sin(pi / n);
      double angle = mean_angle + pi * (k1 + k2 - 2) / n;
      double magnitude = std::exp(-sigma_phi * sigma_phi * theta * theta *
                                  std::sin(angle) * std::sin(angle) / 2.0);
      double phase = -(1.0 - sigma_phi * sigma_phi / 2.0) * theta * std::cos(angle);
      r[size_t(k1 - 1) * n + (k2 - 1)] = std::polar(magnitude, phase);
    }
  }
  return r;
}

namespace {

// Jacobi eigen-decomposition of a real symmetric matrix, row-major
void jacobi(std::vector<double>& a, int n, std::vector<double>& vectors) {
  vectors.assign(size_t(n) * n, 0.0);
  for (int i = 0; i < n; ++i) vectors[size_t(i) * n + i] = 1.0;
  for (int sweep = 0; sweep < 100; ++sweep) {
    double off = 0;
    for (int i = 0; i < n; ++i)
      for (int j = i + 1; j < n; ++j) off += a[size_t(i) * n + j] * a[size_t(i) * n + j];
    if (off < 1e-26) break;
    for (int p = 0; p < n; ++p) {
      for (int q = p + 1; q < n; ++q) {
        double apq = a[size_t(p) * n + q];
        if (std::abs(apq) < 1e-300) continue;
        double app = a[size_t(p) * n + p];
        double aqq = a[size_t(q) * n + q];
        double theta = (aqq - app) / (2.0 * apq);
        double t = (theta >= 0 ? 1.0 : -1.0) / (std::abs(theta) + std::sqrt(theta * theta + 1.0));
        double c = 1.0 / std::sqrt(t * t + 1.0);
        double s = t * c;
        for (int k = 0; k < n; ++k) {
          double akp = a[size_t(k) * n + p];
          double akq = a[size_t(k) * n + q];
          a[size_t(k) * n + p] = c * akp - s * akq;
          a[size_t(k) * n + q] = s * akp + c * akq;
        }
        for (int k = 0; k < n; ++k) {
          double apk = a[size_t(p) * n + k];
          double aqk = a[size_t(q) * n + k];
          a[size_t(p) * n + k] = c * apk - s * aqk;
          a[size_t(q) * n + k] = s * apk + c * aqk;
        }
        for (int k = 0; k < n; ++k) {
          double vkp = vectors[size_t(k) * n + p];
          double vkq = vectors[size_t(k) * n + q];
          vectors[size_t(k) * n + p] = c * vkp - s * vkq;
          vectors[size_t(k) * n + q] = s * vkp + c * vkq;
        }
      }
    }
  }
}

// PSD square root of a Hermitian matrix through its real embedding [[A, -B], [B, A]];
// eigenvalues of the approximate correlation that fall below zero are clamped
std::vector<cdouble> hermitian_sqrt(const std::vector<cdouble>& r, int n) {
  int m = 2 * n;
  std::vector<double> a(size_t(m) * m);
  for (int i = 0; i < n; ++i) {
    for (int j = 0; j < n; ++j) {
      cdouble v = r[size_t(i) * n + j];
      a[size_t(i) * m + j] = v.real();
      a[size_t(i) * m + n + j] = -v.imag();
      a[size_t(n + i) * m + j] = v.imag();
      a[size_t(n + i) * m + n + j] = v.real();
    }
  }
  std::vector<double> vectors;
  jacobi(a, m, vectors);
  std::vector<double> root(size_t(m) * m, 0.0);
  for (int e = 0; e < m; ++e) {
    double lambda = std::sqrt(std::max(a[size_t(e) * m + e], 0.0));
    for (int i = 0; i < m; ++i)
      for (int j = 0; j < m; ++j)
        root[size_t(i) * m + j] += vectors[size_t(i) * m + e] * lambda * vectors[size_t(j) * m + e];
  }
  std::vector<cdouble> out(size_t(n) * n);
  for (int i = 0; i < n; ++i)
    for (int j = 0; j < n; ++j)
      out[size_t(i) * n + j] = cdouble(root[size_t(i) * m + j], root[size_t(n + i) * m + j]);
  return out;
}

}  // namespace

std::vector<cdouble> kronecker_channel(int rows, int cols, const Correlation& corr, Rng& rng) {
  std::vector<cdouble> root = hermitian_sqrt(circular_correlation(cols, corr), cols);
  std::vector<cdouble> white(size_t(rows) * cols);
  for (cdouble& v : white) v = rng.complex_normal(1.0);
  std::vector<cdouble> h(size_t(rows) * cols, 0.0);
  for (int i = 0; i < rows; ++i)
    for (int j = 0; j < cols; ++j) {
      cdouble acc = 0;
      for (int m = 0; m < cols; ++m) acc += white[size_t(i) * cols + m] * root[size_t(m) * cols + j];
      h[size_t(j) * rows + i] = acc;
    }
  return h;
}

std::vector<cdouble> uplink_channel(int ports, int layers, const Correlation& corr, Rng& rng) {
  std::vector<cdouble> downlink = kronecker_channel(layers, ports, corr, rng);
  std::vector<cdouble> h(size_t(ports) * layers);
  for (int p = 0; p < ports; ++p)
    for (int l = 0; l < layers; ++l) h[size_t(l) * ports + p] = downlink[size_t(p) * layers + l];
  return h;
}

std::vector<cdouble> uncorrelated_channel(int ports, int layers, Rng& rng) {
  std::vector<cdouble> h(size_t(ports) * layers);
  for (cdouble& v : h) v = rng.complex_normal(1.0);
  return h;
}

QuantizedPrb quantize_channel(const std::vector<cdouble>& h, int headroom_bits) {
  double largest = 0;
  for (cdouble v : h) largest = std::max({largest, std::abs(v.real()), std::abs(v.imag())});
  QuantizedPrb out{0, std::vector<cint>(h.size(), cint(0, 0))};
  if (largest == 0) return out;
  double limit = std::ldexp(1.0, 15 - headroom_bits) - 1.0;
  int exponent = -32;
  while (exponent < 31 && largest * std::ldexp(1.0, -exponent) > limit) ++exponent;
  out.exponent = exponent;
  double scale = std::ldexp(1.0, -exponent);
  for (size_t i = 0; i < h.size(); ++i) {
    double re = std::clamp(std::round(h[i].real() * scale), -32768.0, 32767.0);
    double im = std::clamp(std::round(h[i].imag() * scale), -32768.0, 32767.0);
    out.h[i] = cint(int32_t(re), int32_t(im));
  }
  return out;
}

QamSymbols qam_symbols(int mod_code, int count, Rng& rng) {
  QamSymbols out;
  double scale = 1.0 / std::sqrt(mod_energy(mod_code));
  for (int i = 0; i < count; ++i) {
    unsigned bits = rng.bits(mod_bits(mod_code));
    cint grid = qam_grid(mod_code, bits);
    out.bits.push_back(bits);
    out.grid.push_back(grid);
    out.value.push_back(cdouble(grid.real(), grid.imag()) * scale);
  }
  return out;
}

std::vector<cint> receive(const std::vector<cdouble>& h, int ports, int layers,
                          const std::vector<cdouble>& x, double sigma, Rng& rng, int* clipped) {
  std::vector<cint> y(ports);
  for (int p = 0; p < ports; ++p) {
    cdouble acc = rng.complex_normal(sigma * sigma);
    for (int l = 0; l < layers; ++l) acc += h[size_t(l) * ports + p] * x[l];
    double parts[2] = {std::round(acc.real()), std::round(acc.imag())};
    for (double& part : parts) {
      double limited = std::clamp(part, -32768.0, 32767.0);
      if (limited != part && clipped) ++*clipped;
      part = limited;
    }
    y[p] = cint(int32_t(parts[0]), int32_t(parts[1]));
  }
  return y;
}

}  // namespace ilm
