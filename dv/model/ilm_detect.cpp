#include <algorithm>

#include "ilm_fixed.h"
#include "ilm_model.h"

namespace ilm {

namespace {

constexpr wide kCostHigh = (wide(1) << 26) - 1;
constexpr wide kCostLow = -(wide(1) << 26);

int part_bits(int code) { return code >= 1 && code <= 4 ? code : 1; }

int bit_of_level(int code, int level, int j) { return (qam_bits(code, cint(level, level)) >> (2 * j)) & 1; }

// one grid unit of z
constexpr wide kGrid = wide(1) << kZFraction;

int slice(wide v, int p) {
  wide top = (wide(1) << p) - 1;
  wide level = 2 * floor_shift(v + 2 * kGrid - 1, kZFraction + 1) - 1;
  return int(std::clamp(level, -top, top));
}

wide distance(cint u, cint x) {
  wide re = wide(u.real()) - kGrid * x.real();
  wide im = wide(u.imag()) - kGrid * x.imag();
  return re * re + im * im;
}

struct Candidate {
  cint point[kMaxLayers];
  cint u[kMaxLayers];
  wide cost;
  bool saturated;
};

// list detection of one vector; pre-clip LLRs in llr, natural layer order
void detect_list(const OrderResult& w, const int* layer_code, const cint* z, uint16_t llr_scale,
                 wide llr[kMaxLayers][8], bool carried[kMaxLayers][8], DetectTrace* trace,
                 int* detect_sats) {
  int layers = std::min({w.layers, w.lmax, kMaxLayers});
  int code[kMaxLayers];
  int p[kMaxLayers];
  for (int s = 0; s < layers; ++s) {
    code[s] = layer_code[w.perm[s] & (kMaxLayers - 1)];
    p[s] = part_bits(code[s]);
  }

  // q nearest points of stage 0
  int q = 1;
  if (w.mode == 2) q = w.list_size == 0 ? 1 : std::min(w.list_size, 8);
  int points = 1 << (2 * p[0]);
  q = std::min(q, points);
  cint u0 = z[w.perm[0] & (kMaxLayers - 1)];
  std::vector<std::pair<wide, cint>> near;
  int top = (1 << p[0]) - 1;
  for (int re = -top; re <= top; re += 2)
    for (int im = -top; im <= top; im += 2) near.push_back({distance(u0, cint(re, im)), cint(re, im)});
  std::stable_sort(near.begin(), near.end(), [](const auto& a, const auto& b) {
    if (a.first != b.first) return a.first < b.first;
    if (a.second.real() != b.second.real()) return a.second.real() < b.second.real();
    return a.second.imag() < b.second.imag();
  });

  Candidate cand[8];
  for (int k = 0; k < q; ++k) {
    Candidate& c = cand[k];
    c.cost = 0;
    c.saturated = false;
    for (int s = 0; s < layers; ++s) {
      cint u = u0;
      if (s == 0) {
        c.point[0] = near[size_t(k)].second;
      } else {
        wide sum_re = 0;
        wide sum_im = 0;
        for (int t = 0; t < s; ++t) {
          cint fb = w.feedback[s][t];
          cint x = c.point[t];
          sum_re += wide(fb.real()) * x.real() - wide(fb.imag()) * x.imag();
          sum_im += wide(fb.real()) * x.imag() + wide(fb.imag()) * x.real();
        }
        int h = 4 - w.feedback_shift;
        wide cancel[2] = {h >= 0 ? rnd(sum_re, h) : shl(sum_re, -h), h >= 0 ? rnd(sum_im, h) : shl(sum_im, -h)};
        cint zs = z[w.perm[s] & (kMaxLayers - 1)];
        wide parts[2] = {wide(zs.real()) - cancel[0], wide(zs.imag()) - cancel[1]};
        wide result[2];
        for (int i = 0; i < 2; ++i) {
          result[i] = sat(parts[i], kZBits);
          if (result[i] != parts[i]) c.saturated = true;
        }
        u = cint(int32_t(result[0]), int32_t(result[1]));
        c.point[s] = cint(slice(result[0], p[s]), slice(result[1], p[s]));
      }
      c.u[s] = u;
      int n = w.perm[s] & (kMaxLayers - 1);
      wide energy = wide(u.real()) * u.real() + wide(u.imag()) * u.imag();
      wide metric = rnd(wide(w.w_m[n]) * distance(u, c.point[s]), w.w_s[n] + 14) -
                    rnd(wide(w.v_m[s]) * energy, w.v_sh[s] + 14);
      wide sum = c.cost + metric;
      if (sum > kCostHigh || sum < kCostLow) c.saturated = true;
      c.cost = std::clamp(sum, kCostLow, kCostHigh);
    }
    if (c.saturated && detect_sats) ++*detect_sats;
  }

  int best = 0;
  for (int k = 1; k < q; ++k)
    if (cand[k].cost < cand[best].cost) best = k;

  wide scale = llr_scale & 0xfff;
  for (int n = 0; n < layers; ++n) {
    int s = -1;
    for (int t = 0; t < layers && s < 0; ++t)
      if ((w.perm[t] & (kMaxLayers - 1)) == n) s = t;
    if (s < 0 || code[s] < 1 || code[s] > 4) continue;
    for (int i = 0; i < 2 * p[s]; ++i) {
      int j = i / 2;
      bool found[2] = {};
      wide least[2] = {};
      for (int k = 0; k < q; ++k) {
        int level = i % 2 == 0 ? cand[k].point[s].real() : cand[k].point[s].imag();
        int bit = bit_of_level(code[s], level, j);
        if (!found[bit] || cand[k].cost < least[bit]) least[bit] = cand[k].cost;
        found[bit] = true;
      }
      carried[n][i] = true;
      if (found[0] && found[1]) {
        llr[n][i] = sat(rnd((least[1] - least[0]) * scale, 18), kPreClipBits);
        continue;
      }
      int a = i % 2 == 0 ? cand[best].point[s].real() : cand[best].point[s].imag();
      wide v = i % 2 == 0 ? cand[best].u[s].real() : cand[best].u[s].imag();
      int own = bit_of_level(code[s], a, j);
      wide counter = -1;
      int levels = (1 << p[s]) - 1;
      for (int other = -levels; other <= levels; other += 2) {
        if (bit_of_level(code[s], other, j) == own) continue;
        wide d = (v - kGrid * other) * (v - kGrid * other);
        if (counter < 0 || d < counter) counter = d;
      }
      wide delta = counter - (v - kGrid * a) * (v - kGrid * a);
      wide signed_delta = own == 0 ? delta : -delta;
      llr[n][i] = sat(rnd(signed_delta * w.w_m[n] * scale, 32 + w.w_s[n]), kPreClipBits);
    }
  }

  if (trace) {
    trace->candidates = q;
    for (int k = 0; k < q; ++k) {
      trace->cost[k] = double(cand[k].cost) / 1024.0;
      for (int s = 0; s < layers; ++s) trace->point[k][s] = cand[k].point[s];
    }
    for (int s = 0; s < layers; ++s) trace->decision[w.perm[s] & (kMaxLayers - 1)] = cand[best].point[s];
  }
}

}  // namespace

void detect_llrs(const OrderResult& w, const int* layer_code, const cint* z, bool erased,
                 uint16_t llr_scale, int8_t (&llr)[kMaxLayers][8], int* clips, int* detect_sats) {
  for (int n = 0; n < kMaxLayers; ++n)
    for (int i = 0; i < 8; ++i) llr[n][i] = 0;
  if (erased) return;

  if (w.mode != 1 && w.mode != 2) {
    for (int n = 0; n < w.layers; ++n) {
      int code = layer_code[n];
      if (code < 1 || code > 4) continue;
      layer_llrs(z[n], code, w.w_m[n], w.w_s[n], llr_scale, llr[n], clips);
    }
    return;
  }

  wide values[kMaxLayers][8] = {};
  bool carried[kMaxLayers][8] = {};
  detect_list(w, layer_code, z, llr_scale, values, carried, nullptr, detect_sats);
  for (int n = 0; n < kMaxLayers; ++n)
    for (int i = 0; i < 8; ++i) {
      if (!carried[n][i]) continue;
      wide clipped = sat(values[n][i], 8);
      if (clipped != values[n][i] && clips) ++*clips;
      llr[n][i] = int8_t(clipped);
    }
}

void detect_llrs(const OrderResult& w, const int* layer_code, const cint* z, bool erased,
                 uint16_t llr_scale, int8_t (&llr)[8][8], int* clips, int* detect_sats) {
  int8_t all[kMaxLayers][8];
  detect_llrs(w, layer_code, z, erased, llr_scale, all, clips, detect_sats);
  for (int n = 0; n < 8; ++n)
    for (int i = 0; i < 8; ++i) llr[n][i] = all[n][i];
}

void detect_trace(const OrderResult& w, const int* layer_code, const cint* z,
                  uint16_t llr_scale, DetectTrace* trace) {
  *trace = DetectTrace{};
  if (w.mode != 1 && w.mode != 2) {
    for (int n = 0; n < w.layers; ++n) {
      int code = layer_code[n];
      if (code < 1 || code > 4) continue;
      for (int i = 0; i < mod_bits(code); ++i) {
        int32_t t = i % 2 == 0 ? z[n].real() : z[n].imag();
        wide product = wide(pam_distance(t, code, i / 2)) * w.w_m[n] * (llr_scale & 0xfff);
        trace->llr[n][i] = double(sat(rnd(product, 32 + w.w_s[n]), kPreClipBits));
      }
      trace->decision[n] = cint(slice(z[n].real(), code), slice(z[n].imag(), code));
    }
    return;
  }
  wide values[kMaxLayers][8] = {};
  bool carried[kMaxLayers][8] = {};
  detect_list(w, layer_code, z, llr_scale, values, carried, trace, nullptr);
  for (int n = 0; n < kMaxLayers; ++n)
    for (int i = 0; i < 8; ++i) trace->llr[n][i] = double(values[n][i]);
}

}  // namespace ilm
