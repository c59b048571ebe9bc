#include <algorithm>
#include <array>
#include <cmath>

#include "ilm_fixed.h"
#include "ilm_model.h"

namespace ilm {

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

// shr(x, n) of the weight engine: rnd for n >= 0, a left shift otherwise
wide shr(wide x, int n) { return n >= 0 ? rnd(x, n) : shl(x, -n); }

struct WideC {
  wide re = 0;
  wide im = 0;
};

std::array<uint16_t, 1024> make_rsqrt_table() {
  std::array<uint16_t, 1024> table{};
  for (int i = 0; i < 1024; ++i) {
    double lo = i < 512 ? (i + 512) / 512.0 : i / 256.0;
    double hi = i < 512 ? (i + 513) / 512.0 : (i + 1) / 256.0;
    table[i] = uint16_t(std::floor(131072.0 / (std::sqrt(lo) + std::sqrt(hi)) + 0.5));
  }
  return table;
}

}  // namespace

Rsqrt rsqrt(uint64_t value) {
  static const std::array<uint16_t, 1024> table = make_rsqrt_table();
  if (value == 0) return Rsqrt{(1u << 24) - 1, 127};

  int t = (bitlen(wide(value)) - 1) & ~1;
  wide x_q = t >= 24 ? wide(value) >> (t - 24) : wide(value) << (24 - t);
  int index = x_q < (wide(1) << 25) ? int(x_q >> 15) - 512 : int(x_q >> 16);
  wide entry = table[index];

  wide s = rnd(entry * entry, 8);
  wide h = 3 * (wide(1) << 24) - rnd(x_q * s, 24);
  wide y = rnd(entry * h, 17);

  if (y >= (wide(1) << 24)) return Rsqrt{uint32_t(y >> 1), -t / 2};
  if (y < (wide(1) << 23)) return Rsqrt{uint32_t(2 * y), -2 - t / 2};
  return Rsqrt{uint32_t(y), -1 - t / 2};
}

QrResult qr_job(const QrJobIn& job) {
  const int ports = job.cfg.ports;
  const int layers = job.layers;
  const int rows = ports + layers;
  int count = 0;

  QrResult out{};
  out.q1.assign(ports, Lanes<cint>{});

  // load and average, 5 fraction bits below the largest block exponent
  std::vector<WideC> acc(size_t(ports) * layers);
  int e_acc = -32;
  wide k_n = job.prbs.size() == 3 ? 699051 : wide(1) << 19;
  for (const QrPrb& prb : job.prbs) {
    if (prb.zero) continue;
    int e = sext(prb.exponent, 6);
    for (size_t n = 0; n < acc.size(); ++n) {
      cint u = n < prb.h.size() ? prb.h[n] : cint(0, 0);
      if (job.dir == kDirDl) u = std::conj(u);
      wide u_parts[2] = {rnd(k_n * u.real(), 14), rnd(k_n * u.imag(), 14)};
      wide* acc_parts[2] = {&acc[n].re, &acc[n].im};
      for (int i = 0; i < 2; ++i) {
        if (e >= e_acc)
          *acc_parts[i] = rnd(*acc_parts[i], e - e_acc) + u_parts[i];
        else
          *acc_parts[i] = *acc_parts[i] + rnd(u_parts[i], e_acc - e);
      }
    }
    e_acc = std::max(e_acc, e);
  }
  size_t prb_count = job.prbs.size();
  int g = prb_count >= 3 ? 2 : (prb_count == 2 ? 1 : 0);

  // exponent and working matrix
  wide m_h = 0;
  for (const WideC& value : acc) m_h = std::max({m_h, abs_wide(value.re), abs_wide(value.im)});
  int sigma_exp = sext(job.sigma_exp, 6);
  wide m_sigma = job.sigma_mant;
  bool have_h = m_h > 0;
  bool have_sigma = m_sigma > 0;
  int t_h = e_acc - 5 - g + bitlen(m_h);
  int t_sigma = sigma_exp + bitlen(m_sigma);
  int exponent = 0;
  if (have_h && have_sigma)
    exponent = std::max(t_h, t_sigma);
  else if (have_h)
    exponent = t_h;
  else if (have_sigma)
    exponent = t_sigma;

  std::vector<std::vector<WideC>> w(layers, std::vector<WideC>(rows));
  for (int j = 0; j < layers; ++j)
    for (int i = 0; i < ports; ++i) {
      const WideC& a = acc[size_t(j) * ports + i];
      int shift = exponent - e_acc + 5 + g - 21;
      w[j][i].re = shr(a.re, shift);
      w[j][i].im = shr(a.im, shift);
    }
  wide sigma_w = shr(m_sigma, exponent - sigma_exp - 21);
  for (int j = 0; j < layers; ++j) w[j][ports + j].re = sigma_w;

  auto column_norm = [&](int j) {
    wide norm = 0;
    for (int i = 0; i < rows; ++i) norm += w[j][i].re * w[j][i].re + w[j][i].im * w[j][i].im;
    return norm;
  };
  std::vector<wide> norm(layers);
  for (int j = 0; j < layers; ++j) norm[j] = column_norm(j);

  // sorted modified Gram-Schmidt on natural columns
  std::vector<bool> taken(layers, false);
  WideC r_nat[kMaxLayers][kMaxLayers];
  for (int k = 0; k < layers; ++k) {
    int p = -1;
    for (int j = 0; j < layers; ++j)
      if (!taken[j] && (p < 0 || norm[j] < norm[p])) p = j;
    taken[p] = true;
    out.perm[k] = p;
    for (int j = 0; j < layers && have_h; ++j)
      if (!taken[j] && norm[j] == norm[p])
        cover_job_point(job.dir == kDirDl ? "tie_qr_sort_dl" : "tie_qr_sort_ul");

    Rsqrt root = rsqrt(uint64_t(norm[p]));
    out.inv_r_mant[k] = root.mant;
    wide inv_exp = sat(wide(root.exponent) + 21, 8);
    if (inv_exp != wide(root.exponent) + 21) ++count;
    out.inv_r_exp[k] = int(inv_exp);
    if (norm[p] == 0) continue;

    int e_k = root.exponent;
    wide m_k = root.mant;
    wide diag = sat(rnd(norm[p] * m_k, 25 - e_k), 24);
    if (diag != rnd(norm[p] * m_k, 25 - e_k)) ++count;
    r_nat[k][p].re = diag;
    wide mu = rnd(m_k * m_k, 24);

    for (int j = 0; j < layers; ++j) {
      if (taken[j]) continue;
      WideC d;
      for (int i = 0; i < rows; ++i) {
        d.re += w[p][i].re * w[j][i].re + w[p][i].im * w[j][i].im;
        d.im += w[p][i].re * w[j][i].im - w[p][i].im * w[j][i].re;
      }
      wide parts[2] = {rnd(d.re * m_k, 25 - e_k), rnd(d.im * m_k, 25 - e_k)};
      for (int i = 0; i < 2; ++i) {
        wide clipped = sat(parts[i], 24);
        if (clipped != parts[i]) ++count;
        parts[i] = clipped;
      }
      r_nat[k][j] = WideC{parts[0], parts[1]};

      WideC x{d.re * mu, d.im * mu};
      int b = bitlen(std::max(abs_wide(x.re), abs_wide(x.im)));
      int drop = std::max(0, b - 22);
      WideC c{rnd(x.re, drop), rnd(x.im, drop)};
      int s = 22 - 2 * e_k - drop;
      if (s < 0) {
        s = 0;
        ++count;
      }
      for (int i = 0; i < rows; ++i) {
        WideC product{w[p][i].re * c.re - w[p][i].im * c.im, w[p][i].re * c.im + w[p][i].im * c.re};
        wide next[2] = {w[j][i].re - rnd(product.re, s), w[j][i].im - rnd(product.im, s)};
        for (int part = 0; part < 2; ++part) {
          wide clipped = sat(next[part], 24);
          if (clipped != next[part]) ++count;
          next[part] = clipped;
        }
        w[j][i].re = next[0];
        w[j][i].im = next[1];
      }
      norm[j] = column_norm(j);
    }

    for (int i = 0; i < ports; ++i) {
      wide parts[2] = {rnd(w[p][i].re * m_k, -e_k), rnd(w[p][i].im * m_k, -e_k)};
      for (int part = 0; part < 2; ++part) {
        wide clipped = sat(parts[part], 24);
        if (clipped != parts[part]) ++count;
        parts[part] = clipped;
      }
      out.q1[i][k] = cint(int32_t(parts[0]), int32_t(parts[1]));
    }
  }

  // R rows in sorted column order: r_kk at k, r_k,perm[m] at m > k
  for (int k = 0; k < layers; ++k)
    for (int m = k; m < layers; ++m) {
      const WideC& entry = r_nat[k][out.perm[m]];
      out.r[k][m] = cint(int32_t(entry.re), int32_t(entry.im));
    }

  out.exponent = exponent;
  out.sigma = uint32_t(4 * sigma_w);
  out.saturations = count;
  out.saturated = count > 0;
  return out;
}

}  // namespace ilm
