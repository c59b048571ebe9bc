#include <algorithm>
#include <cmath>
#include <limits>

#include "ilm_fixed.h"
#include "ilm_model.h"

namespace ilm {

Config cfg_ref() { return Config{32, 8, 273, 16, 2, 8, 1}; }
Config cfg_impl() { return Config{8, 4, 24, 16, 2, 4, 1}; }
Config cfg_wide() { return Config{64, 16, 273, 16, 4, 40, 2}; }

bool config_by_name(const std::string& name, Config& cfg) {
  if (name == "ref")
    cfg = cfg_ref();
  else if (name == "impl")
    cfg = cfg_impl();
  else if (name == "wide")
    cfg = cfg_wide();
  else
    return false;
  return true;
}

int ports_per_beat(const Config& cfg) { return std::max(8, cfg.ports / 4); }
int beats_per_vector(const Config& cfg) { return cfg.ports / ports_per_beat(cfg); }
int dl_layers_per_beat(const Config& cfg) { return std::max(8, cfg.layers); }
int llr_per_beat(const Config& cfg) { return std::max(16, 2 * cfg.layers); }

int mod_bits(int mod_code) {
  switch (mod_code) {
    case kModQpsk: return 2;
    case kModQam16: return 4;
    case kModQam64: return 6;
    case kModQam256: return 8;
    default: return 0;
  }
}

double mod_energy(int mod_code) {
  switch (mod_code) {
    case kModQpsk: return 2;
    case kModQam16: return 10;
    case kModQam64: return 42;
    case kModQam256: return 170;
    default: return 0;
  }
}

int group_size(int group_code) {
  switch (group_code) {
    case 0: return 1;
    case 1: return 2;
    case 2: return 4;
    default: return 0;
  }
}

// register packing

uint32_t desc_lo(const Descriptor& desc) {
  uint32_t word = 0;
  word |= uint32_t(desc.prb_start & 0x1ff);
  word |= uint32_t(desc.prb_count & 0x1ff) << 9;
  word |= uint32_t(desc.layers & 0xf) << 18;
  word |= uint32_t(desc.mode & 0x3) << 22;
  word |= uint32_t(desc.list_size & 0xf) << 24;
  word |= uint32_t(desc.dir & 0x1) << 28;
  word |= uint32_t(desc.valid ? 1 : 0) << 31;
  return word;
}

uint32_t desc_hi(const Descriptor& desc) {
  uint32_t word = 0;
  for (int k = 0; k < kUeMaxLayers; ++k) word |= uint32_t(desc.layer_code[k] & 0xf) << (4 * k);
  return word;
}

Descriptor desc_decode(uint32_t lo, uint32_t hi) {
  Descriptor desc;
  desc.prb_start = lo & 0x1ff;
  desc.prb_count = (lo >> 9) & 0x1ff;
  desc.layers = (lo >> 18) & 0xf;
  desc.mode = (lo >> 22) & 0x3;
  desc.list_size = (lo >> 24) & 0xf;
  desc.dir = (lo >> 28) & 0x1;
  desc.valid = (lo >> 31) & 0x1;
  for (int k = 0; k < kUeMaxLayers; ++k) desc.layer_code[k] = (hi >> (4 * k)) & 0xf;
  return desc;
}

uint32_t ce_tuser(int prb, int dir, int exponent, int tag) {
  return uint32_t(prb & 0x1ff) | uint32_t(dir & 1) << 9 | uint32_t(exponent & 0x3f) << 10 |
         uint32_t(tag & 0xff) << 16;
}

uint8_t rx_tuser(int symbol, bool sos) { return uint8_t((symbol & 0xf) | (sos ? 0x10 : 0)); }

// constellations of TS 38.211 Section 5.1

namespace {

int pam_level(const int* part_bits, int count) {
  if (count == 1) return 1 - 2 * part_bits[0];
  return (1 - 2 * part_bits[0]) * ((1 << (count - 1)) - pam_level(part_bits + 1, count - 1));
}

int pam_level_of_word(unsigned word, int count) {
  int part_bits[4];
  for (int i = 0; i < count; ++i) part_bits[i] = (word >> i) & 1;
  return pam_level(part_bits, count);
}

}  // namespace

cint qam_grid(int mod_code, unsigned bits) {
  int per_part = mod_bits(mod_code) / 2;
  unsigned real_word = 0;
  unsigned imag_word = 0;
  for (int i = 0; i < per_part; ++i) {
    real_word |= ((bits >> (2 * i)) & 1u) << i;
    imag_word |= ((bits >> (2 * i + 1)) & 1u) << i;
  }
  return cint(pam_level_of_word(real_word, per_part), pam_level_of_word(imag_word, per_part));
}

unsigned qam_bits(int mod_code, cint grid) {
  int per_part = mod_bits(mod_code) / 2;
  unsigned real_word = 0;
  unsigned imag_word = 0;
  for (unsigned word = 0; word < (1u << per_part); ++word) {
    if (pam_level_of_word(word, per_part) == grid.real()) real_word = word;
    if (pam_level_of_word(word, per_part) == grid.imag()) imag_word = word;
  }
  unsigned bits = 0;
  for (int i = 0; i < per_part; ++i) {
    bits |= ((real_word >> i) & 1u) << (2 * i);
    bits |= ((imag_word >> i) & 1u) << (2 * i + 1);
  }
  return bits;
}

// LMMSE LLRs

int64_t pam_distance(int32_t t, int mod_code, int bit_of_part) {
  int per_part = mod_bits(mod_code) / 2;
  int64_t best[2] = {std::numeric_limits<int64_t>::max(), std::numeric_limits<int64_t>::max()};
  for (unsigned word = 0; word < (1u << per_part); ++word) {
    int64_t level = int64_t(pam_level_of_word(word, per_part)) << 12;
    int64_t diff = int64_t(t) - level;
    int bit = (word >> bit_of_part) & 1;
    best[bit] = std::min(best[bit], diff * diff);
  }
  return best[1] - best[0];
}

void layer_llrs(cint z, int mod_code, uint16_t w_m, int w_s, uint16_t llr_scale, int8_t* out,
                int* clips) {
  int count = mod_bits(mod_code);
  for (int i = 0; i < count; ++i) {
    int32_t t = (i % 2 == 0) ? z.real() : z.imag();
    int64_t distance = pam_distance(t, mod_code, i / 2);
    wide product = wide(distance) * w_m * (llr_scale & 0xfff);
    wide pre_clip = sat(rnd(product, 32 + w_s), 24);
    wide clipped = sat(pre_clip, 8);
    if (clipped != pre_clip && clips) ++*clips;
    out[i] = int8_t(clipped);
  }
}

void layer_llrs_float(cdouble z, int mod_code, double weight, uint16_t llr_scale, double* out) {
  int count = mod_bits(mod_code);
  int per_part = count / 2;
  for (int i = 0; i < count; ++i) {
    double t = (i % 2 == 0) ? z.real() : z.imag();
    double best[2] = {std::numeric_limits<double>::infinity(),
                      std::numeric_limits<double>::infinity()};
    for (unsigned word = 0; word < (1u << per_part); ++word) {
      double diff = t - pam_level_of_word(word, per_part);
      int bit = (word >> (i / 2)) & 1;
      best[bit] = std::min(best[bit], diff * diff);
    }
    double distance = best[1] - best[0];
    out[i] = (distance == 0.0 || weight == 0.0) ? 0.0 : distance * weight * (llr_scale & 0xfff) / 256.0;
  }
}

int8_t llr_quantize(double llr) {
  if (std::isnan(llr)) return 0;
  double value = std::floor(llr + 0.5);
  return int8_t(std::clamp(value, -128.0, 127.0));
}

// combining

Lanes<cint> combine(const std::vector<cint>& filter, int filter_shift, int layers, int ports,
                    const cint* y, int* saturations) {
  Lanes<cint> z;
  for (int k = 0; k < layers; ++k) {
    wide acc_re = 0;
    wide acc_im = 0;
    for (int p = 0; p < ports; ++p) {
      cint f = filter[k * ports + p];
      acc_re += wide(f.real()) * y[p].real() - wide(f.imag()) * y[p].imag();
      acc_im += wide(f.real()) * y[p].imag() + wide(f.imag()) * y[p].real();
    }
    wide part[2] = {acc_re, acc_im};
    int32_t out[2];
    // z carries 12 fraction bits and F = f * 2^(s_F - 9)
    const int align = filter_shift + 3;
    for (int j = 0; j < 2; ++j) {
      wide value = align <= 0 ? rnd(part[j], -align) : shl(part[j], align);
      wide clipped = sat(value, kZBits);
      if (clipped != value && saturations) ++*saturations;
      out[j] = int32_t(clipped);
    }
    z[k] = cint(out[0], out[1]);
  }
  return z;
}

Lanes<cdouble> combine_float(const std::vector<cdouble>& filter, int layers, int ports,
                             const cint* y) {
  Lanes<cdouble> z;
  for (int k = 0; k < layers; ++k) {
    cdouble acc = 0;
    for (int p = 0; p < ports; ++p) acc += filter[k * ports + p] * cdouble(y[p].real(), y[p].imag());
    z[k] = acc;
  }
  return z;
}

// float64 weight engine

double sigma_value(uint16_t mant, int exp) { return std::ldexp(double(mant), sext(exp, 6)); }

std::vector<cdouble> group_average(const QrJobIn& job) {
  int ports = job.cfg.ports;
  int layers = job.layers;
  std::vector<cdouble> h(size_t(ports) * layers, 0.0);
  if (job.prbs.empty()) return h;
  for (const QrPrb& prb : job.prbs) {
    if (prb.zero) continue;
    double scale = std::ldexp(1.0, sext(prb.exponent, 6));
    double sign = job.dir == kDirDl ? -1.0 : 1.0;
    for (size_t i = 0; i < h.size() && i < prb.h.size(); ++i)
      h[i] += cdouble(prb.h[i].real(), sign * prb.h[i].imag()) * scale;
  }
  for (cdouble& value : h) value /= double(job.prbs.size());
  return h;
}

QrFloat sorted_qr(const std::vector<cdouble>& h, int ports, int layers, double sigma) {
  QrFloat out;
  out.ports = ports;
  out.layers = layers;
  out.sigma = sigma;
  out.h = h;
  int rows = ports + layers;

  // extended matrix [H; sigma I]
  std::vector<std::vector<cdouble>> column(layers, std::vector<cdouble>(rows, 0.0));
  for (int j = 0; j < layers; ++j) {
    for (int p = 0; p < ports; ++p) column[j][p] = h[size_t(j) * ports + p];
    column[j][ports + j] = sigma;
  }

  std::vector<double> norm(layers, 0.0);
  for (int j = 0; j < layers; ++j) {
    out.perm[j] = j;
    for (int i = 0; i < rows; ++i) norm[j] += std::norm(column[j][i]);
  }

  std::vector<std::vector<cdouble>> r(layers, std::vector<cdouble>(layers, 0.0));
  for (int k = 0; k < layers; ++k) {
    // least remaining norm, ties to the lowest position
    int pick = k;
    bool found = false;
    for (int j = k; j < layers; ++j) {
      if (norm[j] <= 0) continue;
      if (!found || norm[j] < norm[pick]) {
        pick = j;
        found = true;
      }
    }
    if (pick != k) {
      std::swap(column[pick], column[k]);
      std::swap(norm[pick], norm[k]);
      std::swap(out.perm[pick], out.perm[k]);
      for (int i = 0; i < k; ++i) std::swap(r[i][pick], r[i][k]);
    }

    // The downdated norm only picks the pivot. It loses digits to cancellation by the last
    // steps of 16 correlated layers, so the diagonal takes the column's own norm.
    double exact = 0;
    for (int i = 0; i < rows; ++i) exact += std::norm(column[k][i]);
    double diag = norm[k] > 0 ? std::sqrt(exact) : 0.0;
    r[k][k] = diag;
    for (int i = 0; i < rows; ++i) column[k][i] = diag > 0 ? column[k][i] / diag : 0.0;

    for (int j = k + 1; j < layers; ++j) {
      cdouble dot = 0;
      for (int i = 0; i < rows; ++i) dot += std::conj(column[k][i]) * column[j][i];
      r[k][j] = dot;
      for (int i = 0; i < rows; ++i) column[j][i] -= dot * column[k][i];
      norm[j] -= std::norm(dot);
    }
  }

  for (int k = 0; k < layers; ++k)
    for (int j = 0; j < layers; ++j) out.r[k][j] = r[k][j];
  out.q1.assign(ports, Lanes<cdouble>{});
  for (int p = 0; p < ports; ++p)
    for (int k = 0; k < layers; ++k) out.q1[p][k] = column[k][p];
  return out;
}

QrFloat qr_job_float(const QrJobIn& job) {
  return sorted_qr(group_average(job), job.cfg.ports, job.layers,
                   sigma_value(job.sigma_mant, job.sigma_exp));
}

namespace {

// inverse of the upper-triangular R by back substitution
void invert_upper(const cdouble r[kMaxLayers][kMaxLayers], int layers,
                  cdouble inverse[kMaxLayers][kMaxLayers]) {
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

void finish_lmmse(LmmseFloat& out, const int* layer_code) {
  for (int k = 0; k < out.layers; ++k) {
    double energy = mod_energy(layer_code[k]);
    double mse = out.mse[k];
    double gain = 0.0;
    if (mse < 1.0 && mse > 0.0) {
      out.sinr[k] = 1.0 / mse - 1.0;
      gain = std::sqrt(energy) / (1.0 - mse);
    } else if (mse <= 0.0) {
      out.sinr[k] = std::numeric_limits<double>::infinity();
      gain = std::sqrt(energy);
    } else {
      out.sinr[k] = 0.0;
    }
    out.weight[k] = energy > 0 ? out.sinr[k] / energy : 0.0;
    for (int p = 0; p < out.ports; ++p) out.filter[size_t(k) * out.ports + p] *= gain;
  }
}

bool all_zero(const std::vector<cdouble>& values) {
  return std::all_of(values.begin(), values.end(), [](cdouble v) { return v == 0.0; });
}

}  // namespace

LmmseFloat lmmse_float(const QrFloat& qr, const int* layer_code) {
  LmmseFloat out;
  out.layers = qr.layers;
  out.ports = qr.ports;
  out.filter.assign(size_t(qr.layers) * qr.ports, 0.0);
  if (all_zero(qr.h)) return out;

  cdouble inverse[kMaxLayers][kMaxLayers];
  invert_upper(qr.r, qr.layers, inverse);

  // sorted row k of R^-1 Q1^H goes to natural layer perm[k]
  for (int k = 0; k < qr.layers; ++k) {
    int layer = qr.perm[k];
    double row_norm = 0;
    for (int j = k; j < qr.layers; ++j) row_norm += std::norm(inverse[k][j]);
    out.mse[layer] = qr.sigma * qr.sigma * row_norm;
    for (int p = 0; p < qr.ports; ++p) {
      cdouble acc = 0;
      for (int j = k; j < qr.layers; ++j) acc += inverse[k][j] * std::conj(qr.q1[p][j]);
      out.filter[size_t(layer) * qr.ports + p] = acc;
    }
  }
  finish_lmmse(out, layer_code);
  return out;
}

LmmseFloat lmmse_direct(const std::vector<cdouble>& h, int ports, int layers, double sigma,
                        const int* layer_code) {
  LmmseFloat out;
  out.layers = layers;
  out.ports = ports;
  out.filter.assign(size_t(layers) * ports, 0.0);
  if (all_zero(h)) return out;

  // Gauss-Jordan on the Gram matrix H^H H + sigma^2 I, augmented by H^H
  int width = layers + ports;
  std::vector<std::vector<cdouble>> work(layers, std::vector<cdouble>(size_t(layers) + width, 0.0));
  for (int i = 0; i < layers; ++i) {
    for (int j = 0; j < layers; ++j) {
      cdouble acc = 0;
      for (int p = 0; p < ports; ++p) acc += std::conj(h[size_t(i) * ports + p]) * h[size_t(j) * ports + p];
      work[i][j] = acc + (i == j ? sigma * sigma : 0.0);
    }
    work[i][layers + i] = 1.0;
    for (int p = 0; p < ports; ++p) work[i][2 * layers + p] = std::conj(h[size_t(i) * ports + p]);
  }
  for (int c = 0; c < layers; ++c) {
    int pivot = c;
    for (int i = c + 1; i < layers; ++i)
      if (std::abs(work[i][c]) > std::abs(work[pivot][c])) pivot = i;
    std::swap(work[c], work[pivot]);
    cdouble inv = 1.0 / work[c][c];
    for (cdouble& v : work[c]) v *= inv;
    for (int i = 0; i < layers; ++i) {
      if (i == c) continue;
      cdouble factor = work[i][c];
      for (size_t j = 0; j < work[i].size(); ++j) work[i][j] -= factor * work[c][j];
    }
  }
  for (int k = 0; k < layers; ++k) {
    out.mse[k] = sigma * sigma * work[k][layers + k].real();
    for (int p = 0; p < ports; ++p) out.filter[size_t(k) * ports + p] = work[k][2 * layers + p];
  }
  finish_lmmse(out, layer_code);
  return out;
}

}  // namespace ilm
