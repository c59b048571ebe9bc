#include <algorithm>
#include <cmath>
#include <limits>

#include "ilm_model.h"

namespace ilm {

namespace {

constexpr double kInfinity = std::numeric_limits<double>::infinity();

// a stage with 1 - MSE below this is dead
constexpr double kUnbiasFloor = 1.0 / 256.0;

struct PostSort {
  int order[kMaxLayers] = {};  // sorted column of R at stage s
  double u[kMaxLayers][kMaxLayers] = {};
  cdouble theta[kMaxLayers][kMaxLayers] = {};  // [s] column s of Theta, indexed by sorted column
  cdouble upper[kMaxLayers][kMaxLayers] = {};  // U, [s][t]
};

// sorted QR of (R^-1)^H, least norm first, with an optional forced first column
PostSort post_sort(const cdouble inverse[kMaxLayers][kMaxLayers], int layers, int first) {
  PostSort out;
  cdouble column[kMaxLayers][kMaxLayers];
  double norm[kMaxLayers];
  int index[kMaxLayers];
  for (int j = 0; j < layers; ++j) {
    index[j] = j;
    norm[j] = 0;
    for (int m = 0; m < layers; ++m) {
      column[j][m] = std::conj(inverse[j][m]);
      norm[j] += std::norm(column[j][m]);
    }
  }

  for (int s = 0; s < layers; ++s) {
    int pick = s;
    if (s == 0 && first >= 0) {
      for (int j = 0; j < layers; ++j)
        if (index[j] == first) pick = j;
    } else {
      for (int j = s + 1; j < layers; ++j)
        if (norm[j] < norm[pick]) pick = j;
    }
    std::swap(index[s], index[pick]);
    std::swap(norm[s], norm[pick]);
    for (int m = 0; m < layers; ++m) std::swap(column[s][m], column[pick][m]);
    for (int t = 0; t < s; ++t) std::swap(out.upper[t][s], out.upper[t][pick]);

    double diag = std::sqrt(std::max(norm[s], 0.0));
    out.upper[s][s] = diag;
    for (int m = 0; m < layers; ++m) out.theta[s][m] = diag > 0 ? column[s][m] / diag : 0.0;
    for (int j = s + 1; j < layers; ++j) {
      cdouble dot = 0;
      for (int m = 0; m < layers; ++m) dot += std::conj(out.theta[s][m]) * column[j][m];
      out.upper[s][j] = dot;
      norm[j] = 0;
      for (int m = 0; m < layers; ++m) {
        column[j][m] -= dot * out.theta[s][m];
        norm[j] += std::norm(column[j][m]);
      }
    }
  }
  for (int s = 0; s < layers; ++s) out.order[s] = index[s];
  return out;
}

void invert_upper(const cdouble r[kMaxLayers][kMaxLayers], int layers, cdouble inverse[kMaxLayers][kMaxLayers]) {
  for (int i = 0; i < kMaxLayers; ++i)
    for (int j = 0; j < kMaxLayers; ++j) inverse[i][j] = 0.0;
  for (int j = 0; j < layers; ++j) {
    inverse[j][j] = r[j][j].real() > 0 ? 1.0 / r[j][j] : 0.0;
    for (int i = j - 1; i >= 0; --i) {
      cdouble acc = 0;
      for (int m = i + 1; m <= j; ++m) acc += r[i][m] * inverse[m][j];
      inverse[i][j] = r[i][i].real() > 0 ? -acc / r[i][i] : 0.0;
    }
  }
}

// least per-stage SNR times sigma^2, the list gain applied to stage 0
double least_snr(const PostSort& sort, int layers, double gain) {
  double least = kInfinity;
  for (int s = 0; s < layers; ++s) {
    double u2 = std::norm(sort.upper[s][s]);
    double snr = u2 > 0 ? 1.0 / u2 : kInfinity;
    if (s == 0) snr *= gain;
    least = std::min(least, snr);
  }
  return least;
}

}  // namespace

double list_gain(int mod_code, int list_size) {
  int q = std::min(list_size, 8);
  if (mod_code < 1 || mod_code > 4 || q <= 1) return 1.0;
  if (q == 2) return 2.0;
  if (q == 3) return 4.0;
  if (mod_code == kModQpsk) return kInfinity;
  return q == 8 ? 8.0 : 4.0;
}

OrderFloat order_float(const QrFloat& qr, const int* layer_code, int mode, int list_size,
                       int forced_list_layer) {
  OrderFloat out;
  out.mode = mode;
  out.layers = qr.layers;
  out.ports = qr.ports;
  out.list_size = list_size;
  int layers = qr.layers;
  out.filter.assign(size_t(layers) * qr.ports, 0.0);
  for (int s = 0; s < layers; ++s) out.perm[s] = qr.perm[s];

  if (mode == 0) {
    LmmseFloat lmmse = lmmse_float(qr, layer_code);
    out.filter = lmmse.filter;
    for (int n = 0; n < layers; ++n) {
      out.weight[n] = lmmse.weight[n];
      out.sinr[n] = lmmse.sinr[n];
    }
    return out;
  }
  if (qr.sigma == 0 || std::all_of(qr.h.begin(), qr.h.end(), [](cdouble v) { return v == 0.0; }))
    return out;

  cdouble inverse[kMaxLayers][kMaxLayers];
  invert_upper(qr.r, layers, inverse);

  // list layer by the least SNR of each choice, then BLAST order of the rest
  int first = -1;
  if (mode == 2 && list_size >= 2) {
    double best = -1;
    for (int i = 0; i < layers; ++i) {
      PostSort trial = post_sort(inverse, layers, i);
      double gain = list_gain(layer_code[qr.perm[i]], list_size);
      out.selection[i] = least_snr(trial, layers, gain);
      // a choice within rounding of an earlier one ties with it, as the lowest row wins ties
      if (out.selection[i] > best * (1 + 1e-9)) {
        best = out.selection[i];
        first = i;
      }
    }
  }
  if (mode == 2 && list_size >= 2 && forced_list_layer >= 0)
    for (int i = 0; i < layers; ++i)
      if (qr.perm[i] == forced_list_layer) first = i;
  PostSort sort = post_sort(inverse, layers, first);

  // L = U^-H, lower triangular; stage s sees x_s + sum over t < s of L_st / L_ss x_t
  cdouble upper_inverse[kMaxLayers][kMaxLayers];
  invert_upper(sort.upper, layers, upper_inverse);
  double sigma2 = qr.sigma * qr.sigma;
  double gain[kMaxLayers] = {};
  bool live[kMaxLayers] = {};
  for (int s = 0; s < layers; ++s) {
    int natural = qr.perm[sort.order[s]];
    out.perm[s] = natural;
    double u2 = std::norm(sort.upper[s][s]);
    double d2 = u2 > 0 ? 1.0 / u2 : kInfinity;
    out.d2[s] = d2;
    double energy = mod_energy(layer_code[natural]);
    double keep = d2 > 0 ? 1.0 - sigma2 / d2 : 0.0;
    live[s] = energy > 0 && keep >= kUnbiasFloor;
    if (!live[s]) continue;
    gain[s] = 1.0 / keep;
    out.energy[s] = keep / energy;
    out.sinr[natural] = (d2 - sigma2) / sigma2;
    out.weight[natural] = out.sinr[natural] / energy;

    double scale = std::sqrt(energy) * gain[s] / std::sqrt(d2);
    for (int p = 0; p < qr.ports; ++p) {
      cdouble acc = 0;
      for (int m = 0; m < layers; ++m) acc += std::conj(sort.theta[s][m]) * std::conj(qr.q1[p][m]);
      out.filter[size_t(natural) * qr.ports + p] = scale * acc;
    }
  }
  for (int s = 0; s < layers; ++s) {
    double energy_s = mod_energy(layer_code[out.perm[s]]);
    for (int t = 0; t < s; ++t) {
      if (!live[s] || !live[t]) continue;
      double energy_t = mod_energy(layer_code[out.perm[t]]);
      // L_st = conj(U^-1)_ts, and L_ss = 1/U_ss
      cdouble ratio = std::conj(upper_inverse[t][s]) * sort.upper[s][s].real();
      out.feedback[s][t] = ratio * gain[s] * std::sqrt(energy_s / energy_t);
    }
  }
  out.list_layer = out.perm[0];
  return out;
}

}  // namespace ilm
