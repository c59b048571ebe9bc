#include <algorithm>

#include "ilm_fixed.h"
#include "ilm_model.h"

namespace ilm {

namespace {

struct ModConst {
  int64_t big_k;
  int small_k;
  int64_t big_v;
  int small_v;
};

ModConst mod_const(int code) {
  switch (code) {
    case kModQpsk: return {11863283, 23, 8388608, 24};
    case kModQam16: return {13263554, 22, 13421773, 27};
    case kModQam64: return {13591098, 21, 12782641, 29};
    default: return {13671758, 20, 12632257, 31};
  }
}

struct WideC {
  wide re = 0;
  wide im = 0;
};

int leading_zeros24(uint32_t value) {
  int count = 0;
  for (int bit = 23; bit >= 0 && !((value >> bit) & 1u); --bit) ++count;
  return count;
}

int floor_log2(wide value) {
  int result = -1;
  while (value > 0) {
    value >>= 1;
    ++result;
  }
  return result;
}

wide abs_wide(wide value) { return value < 0 ? -value : value; }

}  // namespace

OrderResult order_lmmse(const QrResult& qr, int ports, int layers, const int layer_code[8]) {
  OrderResult out{};
  out.layers = layers;
  out.filter.assign(size_t(layers) * ports, cint(0, 0));
  int count = 0;

  for (int k = 0; k < layers; ++k)
    if (qr.inv_r_exp[k] >= 24) return out;

  // triangular inverse, one scale per row
  WideC t[8][8];
  for (int k = 0; k < layers; ++k) {
    t[k][k].re = rnd(wide(qr.inv_r_mant[k]), 5);
    for (int j = k + 1; j < layers; ++j) {
      WideC acc;
      for (int m = k; m < j; ++m) {
        wide rho_re = qr.r[m][j].real();
        wide rho_im = qr.r[m][j].imag();
        acc.re += t[k][m].re * rho_re - t[k][m].im * rho_im;
        acc.im += t[k][m].re * rho_im + t[k][m].im * rho_re;
      }
      wide parts[2] = {rnd(acc.re, 19), rnd(acc.im, 19)};
      wide u = qr.inv_r_mant[j];
      int shift = 23 - qr.inv_r_exp[j];
      wide result[2];
      for (int i = 0; i < 2; ++i) {
        wide product = -(parts[i] * u);
        wide value = shift >= 0 ? rnd(product, shift) : shl(product, -shift);
        result[i] = sat(value, 32);
        if (result[i] != value) ++count;
      }
      t[k][j].re = result[0];
      t[k][j].im = result[1];
    }
  }

  // row normalization to 24 bits
  WideC tau[8][8];
  int h[8] = {};
  for (int k = 0; k < layers; ++k) {
    int n = 12;
    for (; n > 0; --n) {
      bool fits = true;
      for (int j = k; j < layers; ++j) {
        wide parts[2] = {t[k][j].re << n, t[k][j].im << n};
        for (wide part : parts)
          if (part < -(wide(1) << 31) || part >= (wide(1) << 31)) fits = false;
      }
      if (fits) break;
    }
    for (int j = k; j < layers; ++j) {
      wide parts[2] = {rnd(t[k][j].re << n, 8), rnd(t[k][j].im << n, 8)};
      wide result[2];
      for (int i = 0; i < 2; ++i) {
        result[i] = sat(parts[i], 24);
        if (result[i] != parts[i]) ++count;
      }
      tau[k][j].re = result[0];
      tau[k][j].im = result[1];
    }
    h[k] = qr.inv_r_exp[k] - 10 - n;
    out.inverse_exp[k] = h[k];
    for (int j = k; j < layers; ++j) out.inverse[k][j] = cint(int32_t(tau[k][j].re), int32_t(tau[k][j].im));
  }

  // MSE, dead rows and weights
  const wide one32 = wide(1) << 32;
  int lambda = qr.sigma > 0 ? leading_zeros24(qr.sigma) : 0;
  wide normalized = wide(qr.sigma) << lambda;
  wide q = rnd(normalized * normalized, 24);
  bool live[8] = {};
  wide d[8] = {};
  uint16_t w_m[8] = {};
  int w_s[8] = {};
  for (int k = 0; k < layers; ++k) {
    int code = layer_code[qr.perm[k] & 7];
    wide norm = 0;
    for (int j = k; j < layers; ++j) norm += tau[k][j].re * tau[k][j].re + tau[k][j].im * tau[k][j].im;
    wide n_tilde = rnd(norm, 19);
    wide mu = 0;
    if (qr.sigma > 0) {
      int shift = 2 * lambda - 2 * h[k] - 29;
      wide product = q * n_tilde;
      mu = shift >= 0 ? rnd(product, shift) : shl(product, -shift);
      mu = std::min(mu, one32);
    }
    d[k] = one32 - mu;
    live[k] = code >= 1 && code <= 4 && d[k] >= (wide(1) << 24);
    if (!live[k]) continue;

    ModConst mc = mod_const(code);
    Rsqrt a = rsqrt(uint64_t(mu));
    wide p1 = rnd(wide(a.mant) * a.mant, 24);
    wide p2 = rnd(p1 * mc.big_v, 24);
    wide p3 = d[k] * p2;
    int x = 2 * a.exponent + 2 - mc.small_v;
    auto weight_at = [&](int s) {
      int shift = -(x + s);
      return shift >= 0 ? rnd(p3, shift) : shl(p3, -shift);
    };
    const wide limit = wide(1) << 16;
    if (weight_at(0) >= limit) {
      w_m[k] = 0xffff;
      w_s[k] = 0;
      ++count;
    } else {
      int s = 63;
      while (s > 0 && weight_at(s) >= limit) --s;
      w_m[k] = uint16_t(weight_at(s));
      w_s[k] = s;
    }
  }

  // rows of s T, 22 fraction bits
  WideC zeta[8][8];
  for (int j = 0; j < layers; ++j) {
    int shift = 1 - h[j];
    for (int a = j; a < layers; ++a) {
      wide parts[2] = {wide(qr.sigma) * tau[j][a].re, wide(qr.sigma) * tau[j][a].im};
      wide result[2];
      for (int i = 0; i < 2; ++i) {
        wide value = shift >= 0 ? rnd(parts[i], shift) : shl(parts[i], -shift);
        result[i] = sat(value, 24);
        if (result[i] != value) ++count;
      }
      zeta[j][a].re = result[0];
      zeta[j][a].im = result[1];
    }
  }

  // deviation from orthogonality, 24 fraction bits
  WideC dev[8][8];
  const wide dev_limit = (wide(1) << 23) - 1;
  for (int a = 0; a < layers; ++a) {
    for (int b = a; b < layers; ++b) {
      WideC gram;
      for (int p = 0; p < ports; ++p) {
        wide are = qr.q1[p][a].real();
        wide aim = qr.q1[p][a].imag();
        wide bre = qr.q1[p][b].real();
        wide bim = qr.q1[p][b].imag();
        gram.re += are * bre + aim * bim;
        gram.im += are * bim - aim * bre;
      }
      WideC noise;
      for (int j = 0; j <= a; ++j) {
        noise.re += zeta[j][a].re * zeta[j][b].re + zeta[j][a].im * zeta[j][b].im;
        noise.im += zeta[j][a].re * zeta[j][b].im - zeta[j][a].im * zeta[j][b].re;
      }
      wide e[2] = {gram.re + 4 * noise.re, gram.im + 4 * noise.im};
      if (a == b) e[0] -= wide(1) << 46;
      wide result[2];
      for (int i = 0; i < 2; ++i) {
        wide value = rnd(e[i], 22);
        result[i] = std::clamp(value, -dev_limit, dev_limit);
        if (result[i] != value) ++count;
      }
      dev[a][b].re = result[0];
      dev[a][b].im = result[1];
      dev[b][a].re = result[0];
      dev[b][a].im = -result[1];
    }
  }

  // corrected rows tau (I - D), every row below L
  WideC corrected[8][8];
  for (int k = 0; k < layers; ++k) {
    for (int b = 0; b < layers; ++b) {
      WideC x;
      for (int j = k; j < layers; ++j) {
        x.re += tau[k][j].re * dev[j][b].re - tau[k][j].im * dev[j][b].im;
        x.im += tau[k][j].re * dev[j][b].im + tau[k][j].im * dev[j][b].re;
      }
      wide parts[2] = {tau[k][b].re - rnd(x.re, 24), tau[k][b].im - rnd(x.im, 24)};
      wide result[2];
      for (int i = 0; i < 2; ++i) {
        result[i] = sat(parts[i], 24);
        if (result[i] != parts[i]) ++count;
      }
      corrected[k][b].re = result[0];
      corrected[k][b].im = result[1];
    }
  }

  // unbiased filter rows
  wide phi[8][32][2] = {};
  int c[8] = {};
  wide row_max[8] = {};
  for (int k = 0; k < layers; ++k) {
    if (!live[k]) continue;
    ModConst mc = mod_const(layer_code[qr.perm[k] & 7]);
    Rsqrt b = rsqrt(uint64_t(d[k]));
    wide g1 = rnd(wide(b.mant) * b.mant, 24);
    wide g = rnd(g1 * mc.big_k, 24);
    c[k] = 2 * b.exponent + 54 - mc.small_k - qr.exponent + h[k];
    for (int p = 0; p < ports; ++p) {
      WideC acc;
      for (int j = 0; j < layers; ++j) {
        wide kre = qr.q1[p][j].real();
        wide kim = qr.q1[p][j].imag();
        acc.re += corrected[k][j].re * kre + corrected[k][j].im * kim;
        acc.im += corrected[k][j].im * kre - corrected[k][j].re * kim;
      }
      wide v[2] = {rnd(acc.re, 23), rnd(acc.im, 23)};
      for (int i = 0; i < 2; ++i) {
        phi[k][p][i] = rnd(v[i] * g, 20);
        row_max[k] = std::max(row_max[k], abs_wide(phi[k][p][i]));
      }
    }
  }

  // filter shift and coefficients
  bool any = false;
  int top = 0;
  for (int k = 0; k < layers; ++k) {
    if (!live[k] || row_max[k] == 0) continue;
    int candidate = floor_log2(row_max[k]) + c[k];
    top = any ? std::max(top, candidate) : candidate;
    any = true;
  }
  int shift_f = 0;
  if (any) {
    shift_f = top - 7;
    if (shift_f < -128 || shift_f > 127) {
      shift_f = std::clamp(shift_f, -128, 127);
      ++count;
    }
  }
  out.filter_shift = shift_f;

  std::vector<cint> sorted_filter(size_t(layers) * ports, cint(0, 0));
  for (int k = 0; k < layers; ++k) {
    if (!live[k]) continue;
    int shift = shift_f - 9 - c[k];
    for (int p = 0; p < ports; ++p) {
      int32_t parts[2];
      for (int i = 0; i < 2; ++i) {
        wide value = shift >= 0 ? rnd(phi[k][p][i], shift) : shl(phi[k][p][i], -shift);
        wide clipped = sat(value, 18);
        if (clipped != value) ++count;
        parts[i] = int32_t(clipped);
      }
      sorted_filter[size_t(k) * ports + p] = cint(parts[0], parts[1]);
    }
  }

  // sorted rows back to natural layers
  for (int n = 0; n < layers; ++n) {
    int row = -1;
    for (int k = 0; k < layers; ++k)
      if ((qr.perm[k] & 7) == n) {
        row = k;
        break;
      }
    if (row < 0) continue;
    for (int p = 0; p < ports; ++p)
      out.filter[size_t(n) * ports + p] = sorted_filter[size_t(row) * ports + p];
    out.w_m[n] = w_m[row];
    out.w_s[n] = w_s[row];
  }
  out.saturations = count;
  out.saturated = count > 0;
  return out;
}

}  // namespace ilm
