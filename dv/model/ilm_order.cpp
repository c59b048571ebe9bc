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

struct Front {
  WideC t[kMaxLayers][kMaxLayers];
  WideC tau[kMaxLayers][kMaxLayers];
  int h[kMaxLayers] = {};
  WideC zeta[kMaxLayers][kMaxLayers];
  WideC dev[kMaxLayers][kMaxLayers];
  cint inverse[kMaxLayers][kMaxLayers] = {};
  int inverse_exp[kMaxLayers] = {};
  int count = 0;
};

// triangular inverse, normalized rows, rows of s T and the orthogonality correction, shared by
// every mode
void order_front(const QrResult& qr, int ports, int layers, Front& f) {
  int& count = f.count;
  // triangular inverse, one scale per row
  auto& t = f.t;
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
  auto& tau = f.tau;
  auto& h = f.h;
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
    f.inverse_exp[k] = h[k];
    for (int j = k; j < layers; ++j) f.inverse[k][j] = cint(int32_t(tau[k][j].re), int32_t(tau[k][j].im));
  }

  // rows of s T, 22 fraction bits
  auto& zeta = f.zeta;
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
  auto& dev = f.dev;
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

}

void trace_matrix(const WideC (&from)[kMaxLayers][kMaxLayers], int64_t (&to)[kMaxLayers][kMaxLayers][2]) {
  for (int i = 0; i < kMaxLayers; ++i)
    for (int j = 0; j < kMaxLayers; ++j) {
      to[i][j][0] = int64_t(from[i][j].re);
      to[i][j][1] = int64_t(from[i][j].im);
    }
}

// inputs and the exact Gram matrix, which the fill step forms for every job
void trace_inputs(OrderTrace* trace, const QrResult& qr, int ports, int layers, const int* layer_code,
                  int mode, int list_size, bool singular) {
  *trace = OrderTrace{};
  trace->qr = qr;
  trace->ports = ports;
  trace->layers = layers;
  for (int k = 0; k < layers; ++k) trace->layer_code[k] = layer_code[k];
  trace->mode = mode;
  trace->list_size = list_size;
  trace->singular = singular;
  for (int a = 0; a < layers; ++a)
    for (int b = a; b < layers; ++b)
      for (int p = 0; p < ports; ++p) {
        int64_t are = qr.q1[p][a].real();
        int64_t aim = qr.q1[p][a].imag();
        int64_t bre = qr.q1[p][b].real();
        int64_t bim = qr.q1[p][b].imag();
        trace->gram[a][b][0] += are * bre + aim * bim;
        trace->gram[a][b][1] += are * bim - aim * bre;
      }
  for (int k = 0; k < layers; ++k) trace->row_layer[k] = qr.perm[k] & (kMaxLayers - 1);
}

void trace_front(OrderTrace* trace, const Front& f, int layers) {
  trace_matrix(f.t, trace->t);
  trace_matrix(f.tau, trace->tau);
  trace_matrix(f.zeta, trace->zeta);
  trace_matrix(f.dev, trace->dev);
  for (int k = 0; k < layers; ++k) trace->h[k] = f.h[k];
  trace->sat_front = f.count;
}

}  // namespace

OrderResult order_lmmse(const QrResult& qr, int ports, int layers, const int* layer_code,
                        OrderTrace* trace) {
  OrderResult out{};
  out.mode = 0;
  out.layers = layers;
  out.lmax = std::max(kUeMaxLayers, layers);
  for (int k = 0; k < kMaxLayers; ++k) out.perm[k] = qr.perm[k] & (kMaxLayers - 1);
  out.filter.assign(size_t(layers) * ports, cint(0, 0));

  bool singular = false;
  for (int k = 0; k < layers; ++k)
    if (qr.inv_r_exp[k] >= 24) singular = true;
  if (trace) trace_inputs(trace, qr, ports, layers, layer_code, 0, 0, singular);
  if (singular) return out;

  Front f;
  order_front(qr, ports, layers, f);
  int count = f.count;
  if (trace) trace_front(trace, f, layers);
  auto& tau = f.tau;
  auto& h = f.h;
  auto& dev = f.dev;
  for (int k = 0; k < kMaxLayers; ++k) {
    out.inverse_exp[k] = f.inverse_exp[k];
    for (int j = 0; j < kMaxLayers; ++j) out.inverse[k][j] = f.inverse[k][j];
  }

  // MSE, dead rows and weights
  int weights_start = count;
  const wide one32 = wide(1) << 32;
  int lambda = qr.sigma > 0 ? leading_zeros24(qr.sigma) : 0;
  wide normalized = wide(qr.sigma) << lambda;
  wide q = rnd(normalized * normalized, 24);
  bool live[kMaxLayers] = {};
  wide d[kMaxLayers] = {};
  uint16_t w_m[kMaxLayers] = {};
  int w_s[kMaxLayers] = {};
  for (int k = 0; k < layers; ++k) {
    int code = layer_code[qr.perm[k] & (kMaxLayers - 1)];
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
    if (trace) {
      trace->row_mu[k] = int64_t(mu);
      trace->row_live[k] = live[k];
    }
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

  if (trace) {
    trace->sat_sort = count - weights_start;
    for (int k = 0; k < layers; ++k) {
      trace->w_mant[k] = w_m[k];
      trace->w_shift[k] = w_s[k];
    }
  }

  // corrected rows tau (I - D), every row below L
  int corrected_start = count;
  WideC corrected[kMaxLayers][kMaxLayers];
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

  int filter_start = count;
  if (trace) {
    trace->sat_front += count - corrected_start;
    trace_matrix(corrected, trace->corrected);
    trace_matrix(corrected, trace->stage_omega);
  }

  // unbiased filter rows
  wide phi[kMaxLayers][kMaxPorts][2] = {};
  int c[kMaxLayers] = {};
  wide row_max[kMaxLayers] = {};
  for (int k = 0; k < layers; ++k) {
    if (!live[k]) continue;
    ModConst mc = mod_const(layer_code[qr.perm[k] & (kMaxLayers - 1)]);
    Rsqrt b = rsqrt(uint64_t(d[k]));
    wide g1 = rnd(wide(b.mant) * b.mant, 24);
    wide g = rnd(g1 * mc.big_k, 24);
    c[k] = 2 * b.exponent + 54 - mc.small_k - qr.exponent + h[k];
    if (trace) {
      trace->row_gain[k] = int64_t(g);
      trace->row_exp[k] = c[k];
    }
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
        if (trace) trace->filter[k][p][i] = parts[i];
      }
      sorted_filter[size_t(k) * ports + p] = cint(parts[0], parts[1]);
    }
  }
  if (trace) {
    for (int k = 0; k < layers; ++k)
      for (int p = 0; p < ports; ++p)
        for (int i = 0; i < 2; ++i) trace->phi[k][p][i] = int64_t(phi[k][p][i]);
    trace->filter_shift = shift_f;
    trace->sat_filter = count - filter_start;
  }

  // sorted rows back to natural layers
  for (int n = 0; n < layers; ++n) {
    int row = -1;
    for (int k = 0; k < layers; ++k)
      if ((qr.perm[k] & (kMaxLayers - 1)) == n) {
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

namespace {

int bitlen(wide value) {
  int bits = 0;
  while (value > 0) {
    value >>= 1;
    ++bits;
  }
  return bits;
}

// 1/sqrt(c_M) as J_M * 2^-j_M
void inverse_root(int code, int64_t* big_j, int* small_j) {
  switch (code) {
    case kModQpsk: *big_j = 11863283; *small_j = 24; break;
    case kModQam16: *big_j = 10610843; *small_j = 25; break;
    case kModQam64: *big_j = 10355123; *small_j = 26; break;
    default: *big_j = 10294030; *small_j = 27; break;
  }
}

// list gain exponent, -1 for an unbounded gain
int gain_exponent(int code, int list_size) {
  int q = std::min(list_size, 8);
  if (code < 1 || code > 4 || q <= 1) return 0;
  if (q == 2) return 1;
  if (q == 3) return 2;
  if (code == kModQpsk) return -1;
  return q == 8 ? 3 : 2;
}

WideC cmul(const WideC& a, const WideC& b) {
  return WideC{a.re * b.re - a.im * b.im, a.re * b.im + a.im * b.re};
}

WideC cmul_conj(const WideC& a, const WideC& b) {
  return WideC{a.re * b.re + a.im * b.im, a.im * b.re - a.re * b.im};
}

wide shr(wide x, int n) { return n >= 0 ? rnd(x, n) : shl(x, -n); }

struct Projection {
  WideC c;
  int shift;
  bool clamped;
};

// c * 2^-shift approximates value / norm, where (m, e) = rsqrt(norm)
Projection projection(const WideC& value, const Rsqrt& root) {
  wide iota = rnd(wide(root.mant) * root.mant, 24);
  WideC x{value.re * iota, value.im * iota};
  int beta = bitlen(std::max(abs_wide(x.re), abs_wide(x.im)));
  int drop = std::max(0, beta - 22);
  Projection out{WideC{rnd(x.re, drop), rnd(x.im, drop)}, 22 - 2 * root.exponent - drop, false};
  if (out.shift < 0) {
    out.shift = 0;
    out.clamped = true;
  }
  return out;
}

// list-layer selection on the MSE matrix, Schur complement per candidate
int select_list_row(const WideC omega[kMaxLayers][kMaxLayers], int layers, const int* perm, const int* layer_code,
                    int list_size, int& count, OrderTrace* trace) {
  int psi_start = count;
  WideC psi[kMaxLayers][kMaxLayers];
  for (int i = 0; i < layers; ++i)
    for (int j = i; j < layers; ++j) {
      WideC acc;
      for (int b = 0; b < layers; ++b) {
        WideC term = cmul_conj(omega[i][b], omega[j][b]);
        acc.re += term.re;
        acc.im += term.im;
      }
      wide parts[2] = {rnd(acc.re, 14), rnd(acc.im, 14)};
      wide result[2];
      for (int n = 0; n < 2; ++n) {
        result[n] = sat(parts[n], 32);
        if (result[n] != parts[n]) ++count;
      }
      psi[i][j] = WideC{result[0], result[1]};
      psi[j][i] = WideC{result[0], -result[1]};
    }
  int schur_start = count;
  if (trace) {
    trace->psi_valid = true;
    for (int i = 0; i < layers; ++i)
      for (int j = i; j < layers; ++j) {
        trace->psi[i][j][0] = int64_t(psi[i][j].re);
        trace->psi[i][j][1] = int64_t(psi[i][j].im);
      }
  }

  int best = 0;
  wide best_metric = 0;
  wide metrics[kMaxLayers] = {};
  for (int k = 0; k < layers; ++k) {
    WideC w[kMaxLayers][kMaxLayers];
    for (int i = 0; i < layers; ++i)
      for (int j = 0; j < layers; ++j) w[i][j] = psi[i][j];
    bool left[kMaxLayers] = {};
    for (int j = 0; j < layers; ++j) left[j] = true;
    wide pi[kMaxLayers] = {};
    for (int u = 0; u < layers; ++u) {
      int p = k;
      if (u > 0) {
        p = -1;
        for (int j = 0; j < layers; ++j)
          if (left[j] && (p < 0 || w[j][j].re < w[p][p].re)) p = j;
      }
      left[p] = false;
      pi[u] = std::max(w[p][p].re, wide(1));
      bool any = false;
      for (int j = 0; j < layers; ++j) any = any || left[j];
      if (!any) break;

      Rsqrt root = rsqrt(uint64_t(pi[u]));
      Projection c[kMaxLayers];
      for (int j = 0; j < layers; ++j)
        if (left[j]) c[j] = projection(w[p][j], root);
      WideC next[kMaxLayers][kMaxLayers];
      for (int i = 0; i < layers; ++i)
        for (int j = 0; j < layers; ++j) next[i][j] = w[i][j];
      for (int j = 0; j < layers; ++j) {
        if (!left[j]) continue;
        for (int i = 0; i <= j; ++i) {
          if (!left[i]) continue;
          if (i < j) {
            WideC product = cmul(w[i][p], c[j].c);
            wide parts[2] = {w[i][j].re - rnd(product.re, c[j].shift), w[i][j].im - rnd(product.im, c[j].shift)};
            wide result[2];
            for (int n = 0; n < 2; ++n) {
              result[n] = sat(parts[n], 32);
              if (result[n] != parts[n]) ++count;
            }
            next[i][j] = WideC{result[0], result[1]};
            next[j][i] = WideC{result[0], -result[1]};
          } else {
            WideC product = cmul(w[j][p], c[j].c);
            wide part = w[j][j].re - rnd(product.re, c[j].shift);
            wide result = sat(part, 32);
            if (result != part) ++count;
            next[j][j] = WideC{result, 0};
          }
        }
      }
      for (int i = 0; i < layers; ++i)
        for (int j = 0; j < layers; ++j) w[i][j] = next[i][j];
    }

    int g = gain_exponent(layer_code[perm[k] & (kMaxLayers - 1)], list_size);
    wide metric = 0;
    if (g >= 0) metric = floor_shift(pi[0], g);
    for (int u = 1; u < layers; ++u) metric = std::max(metric, pi[u]);
    metrics[k] = metric;
    if (k == 0 || metric < best_metric) {
      best = k;
      best_metric = metric;
    }
  }
  for (int k = 0; k < layers; ++k)
    if (k != best && metrics[k] == best_metric) cover_job_point("tie_selection");
  if (trace) {
    trace->sat_front += schur_start - psi_start;
    trace->sat_select = count - schur_start;
    for (int k = 0; k < layers; ++k) trace->metric[k] = int64_t(metrics[k]);
  }
  return best;
}

}  // namespace

OrderResult order_job(const QrResult& qr, int ports, int layers, const int* layer_code, int mode,
                      int list_size, OrderTrace* trace) {
  if (mode != 1 && mode != 2) {
    OrderResult lmmse = order_lmmse(qr, ports, layers, layer_code, trace);
    lmmse.list_size = list_size;
    if (trace) {
      trace->mode = mode;
      trace->list_size = list_size;
    }
    return lmmse;
  }

  OrderResult out{};
  out.mode = mode;
  out.list_size = list_size;
  out.layers = layers;
  out.lmax = std::max(kUeMaxLayers, layers);
  for (int k = 0; k < kMaxLayers; ++k) out.perm[k] = k < layers ? qr.perm[k] & (kMaxLayers - 1) : 0;
  out.list_layer = out.perm[0];
  out.filter.assign(size_t(layers) * ports, cint(0, 0));

  bool singular = qr.sigma == 0;
  for (int k = 0; k < layers; ++k)
    if (qr.inv_r_exp[k] >= 24) singular = true;
  if (trace) trace_inputs(trace, qr, ports, layers, layer_code, mode, list_size, singular);
  if (singular) return out;

  Front f;
  order_front(qr, ports, layers, f);
  int count = f.count;
  if (trace) trace_front(trace, f, layers);
  for (int k = 0; k < kMaxLayers; ++k) {
    out.inverse_exp[k] = f.inverse_exp[k];
    for (int j = 0; j < kMaxLayers; ++j) out.inverse[k][j] = f.inverse[k][j];
  }

  // corrected rows of s R^-1, 22 fraction bits
  WideC omega[kMaxLayers][kMaxLayers];
  for (int k = 0; k < layers; ++k)
    for (int b = 0; b < layers; ++b) {
      WideC y;
      for (int j = k; j < layers; ++j) {
        WideC term = cmul(f.zeta[k][j], f.dev[j][b]);
        y.re += term.re;
        y.im += term.im;
      }
      wide zeta_re = b >= k ? f.zeta[k][b].re : 0;
      wide zeta_im = b >= k ? f.zeta[k][b].im : 0;
      wide parts[2] = {zeta_re - rnd(y.re, 24), zeta_im - rnd(y.im, 24)};
      wide result[2];
      for (int n = 0; n < 2; ++n) {
        result[n] = sat(parts[n], 24);
        if (result[n] != parts[n]) ++count;
      }
      omega[k][b] = WideC{result[0], result[1]};
    }

  if (trace) {
    trace->sat_front = count;
    trace_matrix(omega, trace->corrected);
  }
  int first = -1;
  if (mode == 2 && list_size >= 2 && layers > 0)
    first = select_list_row(omega, layers, qr.perm, layer_code, list_size, count, trace);
  if (trace) trace->first = first;
  int sort_start = count;

  // post-sort, least remaining norm first
  WideC xi[kMaxLayers][kMaxLayers];
  for (int j = 0; j < layers; ++j) xi[j][j].re = wide(1) << 16;
  bool left[kMaxLayers] = {};
  for (int j = 0; j < layers; ++j) left[j] = true;
  int pivot[kMaxLayers] = {};
  wide mu[kMaxLayers] = {};
  WideC omega_stage[kMaxLayers][kMaxLayers];
  WideC xi_stage[kMaxLayers][kMaxLayers];
  for (int s = 0; s < layers; ++s) {
    wide norm[kMaxLayers] = {};
    for (int j = 0; j < layers; ++j)
      if (left[j])
        for (int b = 0; b < layers; ++b) norm[j] += omega[j][b].re * omega[j][b].re + omega[j][b].im * omega[j][b].im;
    int p = -1;
    if (s == 0 && first >= 0) {
      p = first;
    } else {
      for (int j = 0; j < layers; ++j)
        if (left[j] && (p < 0 || norm[j] < norm[p])) p = j;
      for (int j = 0; j < layers; ++j)
        if (left[j] && j != p && norm[j] == norm[p]) cover_job_point("tie_post_sort");
    }
    left[p] = false;
    pivot[s] = p;
    mu[s] = std::min(wide(1) << 32, rnd(norm[p], 12));
    for (int b = 0; b < layers; ++b) {
      omega_stage[s][b] = omega[p][b];
      xi_stage[s][b] = xi[p][b];
    }

    bool any = false;
    for (int j = 0; j < layers; ++j) any = any || left[j];
    if (!any || norm[p] == 0) continue;
    Rsqrt root = rsqrt(uint64_t(norm[p]));
    for (int j = 0; j < layers; ++j) {
      if (!left[j]) continue;
      WideC d;
      for (int b = 0; b < layers; ++b) {
        WideC term = cmul_conj(omega[j][b], omega[p][b]);
        d.re += term.re;
        d.im += term.im;
      }
      Projection c = projection(d, root);
      if (c.clamped) ++count;
      for (int b = 0; b < layers; ++b) {
        WideC po = cmul(omega[p][b], c.c);
        WideC px = cmul(xi[p][b], c.c);
        wide parts[4] = {omega[j][b].re - rnd(po.re, c.shift), omega[j][b].im - rnd(po.im, c.shift),
                         xi[j][b].re - rnd(px.re, c.shift), xi[j][b].im - rnd(px.im, c.shift)};
        wide result[4];
        for (int n = 0; n < 4; ++n) {
          result[n] = sat(parts[n], n < 2 ? 24 : 32);
          if (result[n] != parts[n]) ++count;
        }
        omega[j][b] = WideC{result[0], result[1]};
        xi[j][b] = WideC{result[2], result[3]};
      }
    }
  }
  int order[kMaxLayers] = {};
  for (int s = 0; s < layers; ++s) {
    order[s] = qr.perm[pivot[s]] & (kMaxLayers - 1);
    out.perm[s] = order[s];
  }
  if (trace) {
    trace_matrix(omega_stage, trace->stage_omega);
    trace_matrix(xi_stage, trace->stage_xi);
    for (int s = 0; s < layers; ++s) {
      trace->pivot[s] = pivot[s];
      trace->stage_mu[s] = int64_t(mu[s]);
      trace->row_layer[s] = order[s];
    }
  }
  out.list_layer = order[0];

  // stages: weights and unbiased gains
  const wide one32 = wide(1) << 32;
  bool live[kMaxLayers] = {};
  wide gain[kMaxLayers] = {};
  int gain_exp[kMaxLayers] = {};
  uint16_t w_m[kMaxLayers] = {};
  int w_s[kMaxLayers] = {};
  for (int s = 0; s < layers; ++s) {
    int code = layer_code[order[s]];
    wide d = one32 - mu[s];
    live[s] = code >= 1 && code <= 4 && d >= (wide(1) << 24);
    if (!live[s]) continue;
    ModConst mc = mod_const(code);
    Rsqrt a = rsqrt(uint64_t(mu[s]));
    wide p1 = rnd(wide(a.mant) * a.mant, 24);
    wide p2 = rnd(p1 * mc.big_v, 24);
    wide p3 = d * p2;
    int x = 2 * a.exponent + 2 - mc.small_v;
    auto weight_at = [&](int shift_s) { return shr(p3, -(x + shift_s)); };
    const wide limit = wide(1) << 16;
    if (weight_at(0) >= limit) {
      w_m[s] = 0xffff;
      w_s[s] = 0;
      ++count;
    } else {
      int shift_s = 63;
      while (shift_s > 0 && weight_at(shift_s) >= limit) --shift_s;
      w_m[s] = uint16_t(weight_at(shift_s));
      w_s[s] = shift_s;
    }
    Rsqrt b = rsqrt(uint64_t(d));
    wide g1 = rnd(wide(b.mant) * b.mant, 24);
    gain[s] = rnd(g1 * mc.big_k, 24);
    gain_exp[s] = b.exponent;

    // energy weight (1 - MSE) / c_M
    wide e = d * mc.big_v;
    int shift_v = 63;
    while (shift_v > 0 && shr(e, 32 + mc.small_v - shift_v) >= limit) --shift_v;
    out.v_m[s] = uint16_t(shr(e, 32 + mc.small_v - shift_v));
    out.v_sh[s] = shift_v;
  }
  int filter_start = count;
  if (trace) {
    trace->sat_sort = count - sort_start;
    for (int s = 0; s < layers; ++s) {
      trace->row_live[s] = live[s];
      trace->w_mant[s] = w_m[s];
      trace->w_shift[s] = w_s[s];
      trace->v_mant[s] = out.v_m[s];
      trace->v_shift[s] = out.v_sh[s];
      trace->fb_gain[s] = int64_t(gain[s]);
      trace->fb_exp[s] = gain_exp[s];
    }
  }

  // filter rows of the live stages
  Rsqrt noise = rsqrt(uint64_t(wide(qr.sigma) * qr.sigma));
  wide phi[kMaxLayers][kMaxPorts][2] = {};
  int c_exp[kMaxLayers] = {};
  wide row_max[kMaxLayers] = {};
  for (int s = 0; s < layers; ++s) {
    if (!live[s]) continue;
    ModConst mc = mod_const(layer_code[order[s]]);
    wide big_g = rnd(gain[s] * noise.mant, 24);
    c_exp[s] = 2 * gain_exp[s] + 56 - mc.small_k - qr.exponent + noise.exponent;
    if (trace) {
      trace->row_gain[s] = int64_t(big_g);
      trace->row_exp[s] = c_exp[s];
    }
    for (int p = 0; p < ports; ++p) {
      WideC acc;
      for (int j = 0; j < layers; ++j) {
        WideC kappa{wide(qr.q1[p][j].real()), wide(qr.q1[p][j].imag())};
        WideC term = cmul_conj(omega_stage[s][j], kappa);
        acc.re += term.re;
        acc.im += term.im;
      }
      wide v[2] = {rnd(acc.re, 23), rnd(acc.im, 23)};
      for (int n = 0; n < 2; ++n) {
        phi[s][p][n] = rnd(v[n] * big_g, 20);
        row_max[s] = std::max(row_max[s], abs_wide(phi[s][p][n]));
      }
    }
  }
  bool any = false;
  int top = 0;
  for (int s = 0; s < layers; ++s) {
    if (!live[s] || row_max[s] == 0) continue;
    int candidate = floor_log2(row_max[s]) + c_exp[s];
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
  for (int s = 0; s < layers; ++s) {
    int n = order[s];
    out.w_m[n] = w_m[s];
    out.w_s[n] = w_s[s];
    if (!live[s]) continue;
    for (int p = 0; p < ports; ++p) {
      int32_t parts[2];
      for (int i = 0; i < 2; ++i) {
        wide value = shr(phi[s][p][i], shift_f - 9 - c_exp[s]);
        wide clipped = sat(value, 18);
        if (clipped != value) ++count;
        parts[i] = int32_t(clipped);
        if (trace) trace->filter[s][p][i] = parts[i];
      }
      out.filter[size_t(n) * ports + p] = cint(parts[0], parts[1]);
    }
  }

  // feedback terms between live stages
  WideC eta[kMaxLayers][kMaxLayers];
  int e_exp[kMaxLayers][kMaxLayers] = {};
  bool any_b = false;
  int top_b = 0;
  for (int s = 0; s < layers; ++s) {
    if (!live[s]) continue;
    ModConst ms = mod_const(layer_code[order[s]]);
    for (int t = 0; t < s; ++t) {
      if (!live[t]) continue;
      int64_t big_j = 0;
      int small_j = 0;
      inverse_root(layer_code[order[t]], &big_j, &small_j);
      const WideC& chi = xi_stage[s][pivot[t]];
      wide a[2] = {rnd(chi.re * gain[s], 24), rnd(chi.im * gain[s], 24)};
      eta[s][t] = WideC{rnd(a[0] * big_j, 24), rnd(a[1] * big_j, 24)};
      e_exp[s][t] = 2 * gain_exp[s] + 66 - ms.small_k - small_j;
      wide largest = std::max(abs_wide(eta[s][t].re), abs_wide(eta[s][t].im));
      if (largest == 0) continue;
      int candidate = floor_log2(largest) + e_exp[s][t];
      top_b = any_b ? std::max(top_b, candidate) : candidate;
      any_b = true;
    }
  }
  int shift_b = 0;
  if (any_b) {
    shift_b = top_b;
    if (shift_b < -128 || shift_b > 127) {
      shift_b = std::clamp(shift_b, -128, 127);
      ++count;
    }
  }
  out.feedback_shift = shift_b;
  for (int s = 0; s < layers; ++s) {
    if (!live[s]) continue;
    for (int t = 0; t < s; ++t) {
      if (!live[t]) continue;
      wide parts[2] = {eta[s][t].re, eta[s][t].im};
      int32_t result[2];
      for (int i = 0; i < 2; ++i) {
        wide value = shr(parts[i], shift_b - 16 - e_exp[s][t]);
        wide clipped = sat(value, 18);
        if (clipped != value) ++count;
        result[i] = int32_t(clipped);
      }
      out.feedback[s][t] = cint(result[0], result[1]);
    }
  }
  if (trace) {
    for (int s = 0; s < layers; ++s) {
      for (int p = 0; p < ports; ++p)
        for (int i = 0; i < 2; ++i) trace->phi[s][p][i] = int64_t(phi[s][p][i]);
      for (int t = 0; t < s; ++t) {
        trace->eta[s][t][0] = int64_t(eta[s][t].re);
        trace->eta[s][t][1] = int64_t(eta[s][t].im);
        trace->eta_exp[s][t] = e_exp[s][t];
        trace->feedback[s][t][0] = out.feedback[s][t].real();
        trace->feedback[s][t][1] = out.feedback[s][t].imag();
      }
    }
    trace->filter_shift = shift_f;
    trace->feedback_shift = shift_b;
    trace->sat_filter = count - filter_start;
  }

  out.saturations = count;
  out.saturated = count > 0;
  return out;
}

}  // namespace ilm
