#include <algorithm>
#include <cmath>

#include "ilm_downlink.h"
#include "ilm_fixed.h"

namespace ilm {

double layer_amplitude(int amp_code) { return (16 - (amp_code & 15)) / 16.0; }

namespace {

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
                    const int amp_code[8], double limit) {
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

std::vector<cdouble> prec_weights(const PrecResult& prec) {
  std::vector<cdouble> out(prec.w.size());
  double scale = std::ldexp(1.0, prec.precoder_shift - 17);
  for (size_t n = 0; n < prec.w.size(); ++n)
    out[n] = cdouble(prec.w[n].real(), prec.w[n].imag()) * scale;
  return out;
}

}  // namespace ilm
