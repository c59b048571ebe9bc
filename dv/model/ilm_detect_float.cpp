#include <algorithm>
#include <cmath>
#include <limits>

#include "ilm_model.h"

namespace ilm {

namespace {

constexpr double kInfinity = std::numeric_limits<double>::infinity();

int pam_levels(int mod_code) { return 1 << (mod_bits(mod_code) / 2); }

double slice_part(double t, int mod_code) {
  int top = pam_levels(mod_code) - 1;
  double level = 2.0 * std::ceil(t / 2.0) - 1.0;
  return std::clamp(level, double(-top), double(top));
}

// squared distance to the nearest level whose bit of the part differs from that of level
double counter_distance(double t, int level, int mod_code, int bit_of_part) {
  unsigned own = qam_bits(mod_code, cint(level, level));
  int own_bit = (own >> (2 * bit_of_part)) & 1;
  double best = kInfinity;
  for (int other = -(pam_levels(mod_code) - 1); other < pam_levels(mod_code); other += 2) {
    unsigned bits = qam_bits(mod_code, cint(other, other));
    if (int((bits >> (2 * bit_of_part)) & 1) != own_bit) best = std::min(best, (t - other) * (t - other));
  }
  return best;
}

struct Stages {
  int layers = 0;
  int stage_code[kMaxLayers] = {};
  double weight[kMaxLayers] = {};
  cdouble z[kMaxLayers] = {};
};

Stages stages_of(const OrderFloat& w, const int* layer_code, const cdouble* z) {
  Stages out;
  out.layers = w.layers;
  for (int s = 0; s < w.layers; ++s) {
    int natural = w.perm[s];
    out.stage_code[s] = layer_code[natural];
    out.weight[s] = w.weight[natural];
    out.z[s] = z[natural];
  }
  return out;
}

// costs and LLRs of a candidate list whose stage-0 points, or every point, are given
void score(const OrderFloat& w, const Stages& st, uint16_t llr_scale, bool slice_later,
           DetectTrace* trace) {
  int layers = st.layers;
  cdouble u[8][kMaxLayers] = {};
  for (int c = 0; c < trace->candidates; ++c) {
    double cost = 0;
    for (int s = 0; s < layers; ++s) {
      cdouble value = st.z[s];
      for (int t = 0; t < s; ++t)
        value -= w.feedback[s][t] * cdouble(trace->point[c][t].real(), trace->point[c][t].imag());
      u[c][s] = value;
      if (s > 0 && slice_later)
        trace->point[c][s] = cint(int(slice_part(value.real(), st.stage_code[s])),
                                  int(slice_part(value.imag(), st.stage_code[s])));
      cdouble point(trace->point[c][s].real(), trace->point[c][s].imag());
      cost += st.weight[s] * std::norm(value - point) - w.energy[s] * std::norm(value);
    }
    trace->cost[c] = cost;
  }

  int best = 0;
  for (int c = 1; c < trace->candidates; ++c)
    if (trace->cost[c] < trace->cost[best]) best = c;

  double scale = double(llr_scale & 0xfff) / 256.0;
  for (int s = 0; s < layers; ++s) {
    int natural = w.perm[s];
    int code = st.stage_code[s];
    trace->decision[natural] = trace->point[best][s];
    for (int i = 0; i < mod_bits(code); ++i) {
      double least[2] = {kInfinity, kInfinity};
      for (int c = 0; c < trace->candidates; ++c) {
        int bit = (qam_bits(code, trace->point[c][s]) >> i) & 1;
        least[bit] = std::min(least[bit], trace->cost[c]);
      }
      double llr;
      if (least[0] < kInfinity && least[1] < kInfinity) {
        llr = least[1] - least[0];
      } else {
        double t = i % 2 == 0 ? u[best][s].real() : u[best][s].imag();
        int level = i % 2 == 0 ? trace->point[best][s].real() : trace->point[best][s].imag();
        double change = st.weight[s] * (counter_distance(t, level, code, i / 2) - (t - level) * (t - level));
        llr = least[0] < kInfinity ? change : -change;
      }
      trace->llr[natural][i] = llr * scale;
    }
  }
}

}  // namespace

void detect_float(const OrderFloat& w, const int* layer_code, const cdouble* z,
                  uint16_t llr_scale, DetectTrace* trace) {
  *trace = DetectTrace{};
  if (w.mode == 0) {
    for (int n = 0; n < w.layers; ++n) {
      int code = layer_code[n];
      layer_llrs_float(z[n], code, w.weight[n], llr_scale, trace->llr[n]);
      trace->decision[n] = cint(int(slice_part(z[n].real(), code)), int(slice_part(z[n].imag(), code)));
    }
    return;
  }

  Stages st = stages_of(w, layer_code, z);
  int code = st.stage_code[0];
  int points = 1 << mod_bits(code);
  int q = w.mode == 2 ? std::min(std::clamp(w.list_size, 1, 8), points) : 1;

  // q nearest points of the list layer, nearest first
  struct Near {
    double distance;
    cint point;
  };
  std::vector<Near> near;
  for (unsigned bits = 0; bits < unsigned(points); ++bits) {
    cint point = qam_grid(code, bits);
    near.push_back({std::norm(st.z[0] - cdouble(point.real(), point.imag())), point});
  }
  std::stable_sort(near.begin(), near.end(), [](const Near& a, const Near& b) {
    if (a.distance != b.distance) return a.distance < b.distance;
    if (a.point.real() != b.point.real()) return a.point.real() < b.point.real();
    return a.point.imag() < b.point.imag();
  });
  trace->candidates = q;
  for (int c = 0; c < q; ++c) trace->point[c][0] = near[size_t(c)].point;
  score(w, st, llr_scale, true, trace);
}

void detect_float_list(const OrderFloat& w, const int* layer_code, const cdouble* z,
                       uint16_t llr_scale, const DetectTrace& list, DetectTrace* trace) {
  *trace = DetectTrace{};
  trace->candidates = list.candidates;
  for (int c = 0; c < list.candidates; ++c)
    for (int s = 0; s < w.layers; ++s) trace->point[c][s] = list.point[c][s];
  score(w, stages_of(w, layer_code, z), llr_scale, false, trace);
}

}  // namespace ilm
