#include <verilated.h>

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <type_traits>
#include <vector>

#include "../order_bench.h"
#include "Vilm_order_filter_tb.h"
#include "ilm_chan.h"
#include "ilm_fixed.h"
#include "ilm_model.h"

using namespace order_bench;

namespace {

#ifdef ILM_CFG_IMPL
constexpr int kLanes = 1;
#else
constexpr int kLanes = 16;
#endif

constexpr int kSatLimit = 2 * kLanes + 4;
constexpr int kThroughputJobs = 24;
constexpr int kThroughputSkip = 3;

// layout of the step's own phi and eta RAMs, which the bench reads on their write ports
constexpr int kCols = kLanes < kLayers ? kLanes : kLayers;
constexpr int kRows = kLanes / kCols;
constexpr int kGroup = kLanes < 8 ? kLanes : 8;
constexpr int kPortGroups = kPorts / kGroup;
constexpr int kPhiSlotWords = (kLayers + kRows - 1) / kRows * kPortGroups;
// stage s keeps ceil(s / kGroup) words of its terms t < s, one stage after the other
constexpr int eta_base(int stage) {
  int base = 0;
  for (int s = 1; s < stage; ++s) base += (s + kGroup - 1) / kGroup;
  return base;
}
constexpr int kEtaSlotWords = eta_base(kLayers);
constexpr int kValueW = 33;
constexpr int kValueWordW = kGroup * 2 * kValueW;

const char* const kModeNames[] = {"lmmse", "df", "chase", "mode3"};

// one job as the sort step hands it over: the token's row view and the rows of its RAM slots

struct StepJob {
  std::string origin;
  int seq = 0;
  int group = 0;
  int layers = 1;
  int mode = 0;
  int list_size = 0;
  int layer_ue[8] = {};
  int layer_code[8] = {};
  int perm[8] = {};
  bool singular = false;
  int pivot[8] = {};
  bool row_live[8] = {};
  int row_layer[8] = {};
  int64_t row_gain[8] = {};
  int row_exp[8] = {};
  int w_mant[8] = {};
  int w_shift[8] = {};
  int v_mant[8] = {};
  int v_shift[8] = {};
  int64_t fb_gain[8] = {};
  int fb_exp[8] = {};
  int64_t stage[8][8][2] = {};
  int64_t xi[8][8][2] = {};
  int64_t q[32][8][2] = {};

  // expected result
  int64_t phi[8][32][2] = {};
  int64_t eta[8][8][2] = {};
  std::vector<StoreWord> words;
  std::vector<int> offsets;
  int saturations = 0;
  bool clamp_f = false;
  bool clamp_b = false;
  int coef_sats = 0;
  int term_sats = 0;
  int dead_rows = 0;
};

// filter step from its own inputs, written from the numerics specification. On every job built
// from the model it must agree with the model's trace and words before it is trusted for a job
// whose token has been altered.

struct StepResult {
  int64_t phi[8][32][2] = {};
  int filter_shift = 0;
  int feedback_shift = 0;
  int64_t eta[8][8][2] = {};
  int eta_exp[8][8] = {};
  int filter[8][32][2] = {};
  int feedback[8][8][2] = {};
  int saturations = 0;
  bool clamp_f = false;
  bool clamp_b = false;
  int coef_sats = 0;
  int term_sats = 0;
  bool any_f = false;
  bool any_b = false;
  int raw_f = 0;  // shifts before the clamp
  int raw_b = 0;
  std::vector<StoreWord> words;
  std::vector<int> offsets;
};

int floor_log2(wide value) { return bit_length(value) - 1; }
int small_k(int code) { return code == 1 ? 23 : code == 2 ? 22 : code == 3 ? 21 : 20; }
int small_j(int code) { return code == 1 ? 24 : code == 2 ? 25 : code == 3 ? 26 : 27; }
int64_t big_j(int code) {
  return code == 1 ? 11863283 : code == 2 ? 10610843 : code == 3 ? 10355123 : 10294030;
}

void pack_coef(StoreWord& word, int field, wide re, wide im) {
  put_bits(word.data(), 36 * field, 18, uint64_t(int64_t(re)) & 0x3ffff);
  put_bits(word.data(), 36 * field + 18, 18, uint64_t(int64_t(im)) & 0x3ffff);
}

StepResult step_reference(const StepJob& job) {
  StepResult out;
  const int layers = job.layers;
  const bool detect = job.mode == kDf || job.mode == kChase;
  bool live[8] = {};
  for (int r = 0; r < layers; ++r) live[r] = job.row_live[r];

  wide row_max[8] = {};
  for (int r = 0; r < layers; ++r) {
    if (!live[r]) continue;
    for (int p = 0; p < kPorts; ++p) {
      wide acc_re = 0;
      wide acc_im = 0;
      for (int j = 0; j < layers; ++j) {
        wide a_re = job.stage[r][j][0], a_im = job.stage[r][j][1];
        wide k_re = job.q[p][j][0], k_im = job.q[p][j][1];
        acc_re += a_re * k_re + a_im * k_im;
        acc_im += a_im * k_re - a_re * k_im;
      }
      wide v[2] = {ilm::rnd(acc_re, 23), ilm::rnd(acc_im, 23)};
      for (int i = 0; i < 2; ++i) {
        wide phi = ilm::rnd(v[i] * wide(job.row_gain[r]), 20);
        out.phi[r][p][i] = int64_t(phi);
        row_max[r] = std::max(row_max[r], magnitude(phi));
      }
    }
  }
  bool any = false;
  int top = 0;
  for (int r = 0; r < layers; ++r) {
    if (!live[r] || row_max[r] == 0) continue;
    int candidate = floor_log2(row_max[r]) + job.row_exp[r];
    top = any ? std::max(top, candidate) : candidate;
    any = true;
  }
  out.any_f = any;
  out.raw_f = top - 7;
  if (any) {
    out.filter_shift = top - 7;
    if (out.filter_shift < -128 || out.filter_shift > 127) {
      out.filter_shift = std::clamp(out.filter_shift, -128, 127);
      out.clamp_f = true;
      ++out.saturations;
    }
  }
  for (int r = 0; r < layers; ++r) {
    if (!live[r]) continue;
    for (int p = 0; p < kPorts; ++p)
      for (int i = 0; i < 2; ++i) {
        wide value = shift_right(out.phi[r][p][i], out.filter_shift - 9 - job.row_exp[r]);
        wide clipped = ilm::sat(value, 18);
        if (clipped != value) ++out.coef_sats;
        out.filter[r][p][i] = int(clipped);
      }
  }

  // feedback terms
  bool any_b = false;
  int top_b = 0;
  if (detect) {
    for (int s = 0; s < layers; ++s) {
      if (!live[s]) continue;
      int code_s = job.layer_code[job.row_layer[s]];
      for (int t = 0; t < s; ++t) {
        if (!live[t]) continue;
        int code_t = job.layer_code[job.row_layer[t]];
        wide m = 0;
        for (int i = 0; i < 2; ++i) {
          wide chi = job.xi[s][job.pivot[t]][i];
          wide a = ilm::rnd(chi * wide(job.fb_gain[s]), 24);
          wide eta = ilm::rnd(a * wide(big_j(code_t)), 24);
          out.eta[s][t][i] = int64_t(eta);
          m = std::max(m, magnitude(eta));
        }
        out.eta_exp[s][t] = 2 * job.fb_exp[s] + 66 - small_k(code_s) - small_j(code_t);
        if (m == 0) continue;
        int candidate = floor_log2(m) + out.eta_exp[s][t];
        top_b = any_b ? std::max(top_b, candidate) : candidate;
        any_b = true;
      }
    }
    out.any_b = any_b;
    out.raw_b = top_b;
    if (any_b) {
      out.feedback_shift = top_b;
      if (top_b < -128 || top_b > 127) {
        out.feedback_shift = std::clamp(top_b, -128, 127);
        out.clamp_b = true;
        ++out.saturations;
      }
    }
    for (int s = 0; s < layers; ++s)
      for (int t = 0; t < s; ++t) {
        if (!live[s] || !live[t]) continue;
        for (int i = 0; i < 2; ++i) {
          wide value = shift_right(out.eta[s][t][i], out.feedback_shift - 16 - out.eta_exp[s][t]);
          wide clipped = ilm::sat(value, 18);
          if (clipped != value) ++out.term_sats;
          out.feedback[s][t][i] = int(clipped);
        }
      }
  }
  out.saturations += out.coef_sats + out.term_sats;

  // words
  int source[8];
  for (int n = 0; n < 8; ++n) {
    source[n] = -1;
    for (int r = 0; r < layers; ++r)
      if (job.row_layer[r] == n) {
        source[n] = r;
        break;
      }
  }
  for (int n = 0; n < kLayers; ++n)
    for (int b = 0; b < kBlocks; ++b) {
      StoreWord word{};
      int r = source[n];
      if (r >= 0 && live[r])
        for (int i = 0; i < 8; ++i)
          pack_coef(word, i, out.filter[r][8 * b + i][0], out.filter[r][8 * b + i][1]);
      out.offsets.push_back(n * kBlocks + b);
      out.words.push_back(word);
    }
  if (detect)
    for (int s = 0; s < kLayers; ++s) {
      StoreWord word{};
      if (s < layers) {
        for (int t = 0; t < s; ++t) pack_coef(word, t, out.feedback[s][t][0], out.feedback[s][t][1]);
        if (live[s])
          put_bits(word.data(), 36 * s, 22,
                   uint64_t(job.v_mant[s] & 0xffff) | (uint64_t(job.v_shift[s] & 0x3f) << 16));
      }
      out.offsets.push_back(kFeedbackBase + s);
      out.words.push_back(word);
    }
  StoreWord layer_records{};
  for (int n = 0; n < std::min(layers, kLayers); ++n) {
    int r = source[n];
    bool weight = r >= 0 && live[r];
    uint64_t record = (uint64_t(weight ? job.w_mant[r] : 0) << 20) |
                      (uint64_t(weight ? job.w_shift[r] & 0x3f : 0) << 14) |
                      (uint64_t(job.layer_ue[n] & 0xf) << 10) | (uint64_t(job.layer_code[n] & 0xf) << 6);
    put_bits(layer_records.data(), 36 * n, 36, record);
  }
  out.offsets.push_back(kRecordBase);
  out.words.push_back(layer_records);
  StoreWord group{};
  put_bits(group.data(), 0, 1, 1);
  put_bits(group.data(), 1, 8, uint64_t(out.filter_shift) & 0xff);
  put_bits(group.data(), 9, 2, detect ? uint64_t(job.mode) : 0);
  put_bits(group.data(), 11, 4, uint64_t(layers));
  put_bits(group.data(), 15, 4, uint64_t(job.list_size & 0xf));
  put_bits(group.data(), 19, 3, detect ? uint64_t(job.row_layer[0] & 7) : 0);
  for (int m = 0; m < kLayers; ++m)
    put_bits(group.data(), 22 + 3 * m, 3,
             detect ? (m < layers ? uint64_t(job.row_layer[m] & 7) : 0) : uint64_t(job.perm[m] & 7));
  put_bits(group.data(), kFeedbackShiftBit, 8, detect ? uint64_t(out.feedback_shift) & 0xff : 0);
  out.offsets.push_back(kGroupRecordWord);
  out.words.push_back(group);
  return out;
}

// words of the model's result, packed as the weight store holds them
std::vector<StoreWord> model_words(const ilm::OrderResult& order, const StepJob& job) {
  const int layers = job.layers;
  const bool detect = job.mode == kDf || job.mode == kChase;
  std::vector<StoreWord> words;
  for (int n = 0; n < kLayers; ++n)
    for (int b = 0; b < kBlocks; ++b) {
      StoreWord word{};
      for (int i = 0; i < 8; ++i) {
        cint f(0, 0);
        if (n < layers) f = order.filter[size_t(n) * kPorts + size_t(8 * b + i)];
        pack_coef(word, i, f.real(), f.imag());
      }
      words.push_back(word);
    }
  if (detect)
    for (int s = 0; s < kLayers; ++s) {
      StoreWord word{};
      if (s < layers) {
        for (int t = 0; t < s; ++t) pack_coef(word, t, order.feedback[s][t].real(), order.feedback[s][t].imag());
        put_bits(word.data(), 36 * s, 22,
                 uint64_t(order.v_m[s] & 0xffff) | (uint64_t(order.v_sh[s] & 0x3f) << 16));
      }
      words.push_back(word);
    }
  StoreWord layer_records{};
  for (int n = 0; n < std::min(layers, kLayers); ++n) {
    uint64_t record = (uint64_t(order.w_m[n]) << 20) | (uint64_t(order.w_s[n] & 0x3f) << 14) |
                      (uint64_t(job.layer_ue[n] & 0xf) << 10) | (uint64_t(job.layer_code[n] & 0xf) << 6);
    put_bits(layer_records.data(), 36 * n, 36, record);
  }
  words.push_back(layer_records);
  StoreWord group{};
  put_bits(group.data(), 0, 1, 1);
  put_bits(group.data(), 1, 8, uint64_t(order.filter_shift) & 0xff);
  put_bits(group.data(), 9, 2, detect ? uint64_t(job.mode) : 0);
  put_bits(group.data(), 11, 4, uint64_t(layers));
  put_bits(group.data(), 15, 4, uint64_t(job.list_size & 0xf));
  put_bits(group.data(), 19, 3, detect ? uint64_t(order.list_layer & 7) : 0);
  for (int m = 0; m < kLayers; ++m)
    put_bits(group.data(), 22 + 3 * m, 3, uint64_t(detect ? order.perm[m] & 7 : job.perm[m] & 7));
  put_bits(group.data(), kFeedbackShiftBit, 8, detect ? uint64_t(order.feedback_shift) & 0xff : 0);
  words.push_back(group);
  return words;
}

void take_reference(StepJob& job, const StepResult& ref) {
  for (int r = 0; r < 8; ++r) {
    for (int p = 0; p < 32; ++p)
      for (int i = 0; i < 2; ++i) job.phi[r][p][i] = ref.phi[r][p][i];
    for (int t = 0; t < 8; ++t)
      for (int i = 0; i < 2; ++i) job.eta[r][t][i] = ref.eta[r][t][i];
  }
  job.words = ref.words;
  job.offsets = ref.offsets;
  job.saturations = ref.saturations;
  job.clamp_f = ref.clamp_f;
  job.clamp_b = ref.clamp_b;
  job.coef_sats = ref.coef_sats;
  job.term_sats = ref.term_sats;
  job.dead_rows = 0;
  for (int r = 0; r < job.layers; ++r)
    if (!job.row_live[r]) ++job.dead_rows;
}

// model jobs

struct Source {
  ilm::QrJobIn in;
  int mode = 0;
  int list_size = 1;
  int layer_ue[8] = {};
  int layer_code[8] = {};
  int perm_above[8] = {};  // perm slots at or above L as the QR lane sends them
  int exponent_override = 1000;
};

Source new_source(int layers, int mode, ilm::Rng& rng, int kind = -1, double ratio = -1) {
  Source src;
  src.in.cfg = config();
  src.in.layers = layers;
  src.mode = mode;
  src.list_size = rng.uniform(0, 15);
  for (int n = 0; n < 8; ++n) {
    src.layer_ue[n] = int(rng.bits(4));
    src.layer_code[n] = n < layers ? rng.uniform(1, 4) : int(rng.bits(4));
    src.perm_above[n] = int(rng.bits(3));
  }
  std::vector<cdouble> h = channel(layers, kind < 0 ? rng.uniform(0, 2) : kind, rng);
  int copies = 1 << rng.uniform(0, 2);
  for (int n = 0; n < copies; ++n) {
    std::vector<cdouble> hp = h;
    for (cdouble& value : hp) value += 0.03 * std::abs(value) * rng.complex_normal(1.0);
    ilm::QuantizedPrb quantized = ilm::quantize_channel(hp, rng.uniform(0, 2));
    src.in.prbs.push_back({false, quantized.exponent, quantized.h});
  }
  set_sigma(src.in, ratio < 0 ? in_range_ratio(rng) : ratio);
  return src;
}

ErrorLog checks;

// a job from the model's trace, with the step reference checked against the model
StepJob model_job(const Source& src, ilm::Rng& rng) {
  ilm::QrResult qr = ilm::qr_job(src.in);
  if (src.exponent_override != 1000) qr.exponent = src.exponent_override;
  const int layers = src.in.layers;
  for (int m = layers; m < 8; ++m) qr.perm[m] = src.perm_above[m];
  ilm::OrderTrace trace;
  ilm::OrderResult order =
      ilm::order_job(qr, kPorts, layers, src.layer_code, src.mode, src.list_size, &trace);

  StepJob job;
  job.layers = layers;
  job.mode = src.mode;
  job.list_size = src.list_size;
  job.singular = trace.singular;
  for (int n = 0; n < 8; ++n) {
    job.layer_ue[n] = src.layer_ue[n];
    job.layer_code[n] = src.layer_code[n];
    job.perm[n] = qr.perm[n] & 7;
  }
  for (int r = 0; r < layers; ++r) {
    job.pivot[r] = trace.pivot[r];
    job.row_live[r] = trace.row_live[r];
    job.row_layer[r] = trace.row_layer[r];
    job.row_gain[r] = trace.row_gain[r];
    job.row_exp[r] = trace.row_exp[r];
    job.w_mant[r] = trace.w_mant[r];
    job.w_shift[r] = trace.w_shift[r];
    job.v_mant[r] = trace.v_mant[r];
    job.v_shift[r] = trace.v_shift[r];
    job.fb_gain[r] = trace.fb_gain[r];
    job.fb_exp[r] = trace.fb_exp[r];
    for (int j = 0; j < layers; ++j)
      for (int i = 0; i < 2; ++i) {
        job.stage[r][j][i] = trace.stage_omega[r][j][i];
        job.xi[r][j][i] = trace.stage_xi[r][j][i];
      }
  }
  for (int p = 0; p < kPorts; ++p)
    for (int j = 0; j < layers; ++j) {
      job.q[p][j][0] = qr.q1[size_t(p)][size_t(j)].real();
      job.q[p][j][1] = qr.q1[size_t(p)][size_t(j)].imag();
    }
  (void)rng;

  StepResult ref = step_reference(job);
  std::string where = "model job (mode " + std::to_string(src.mode) + ", L " + std::to_string(layers) + ")";
  bool agree = ref.filter_shift == trace.filter_shift && ref.saturations == trace.sat_filter &&
               (job.mode == kDf || job.mode == kChase ? ref.feedback_shift == trace.feedback_shift : true);
  for (int r = 0; r < layers && agree; ++r) {
    if (!job.row_live[r]) continue;
    for (int p = 0; p < kPorts; ++p)
      for (int i = 0; i < 2; ++i)
        agree = agree && ref.phi[r][p][i] == trace.phi[r][p][i] && ref.filter[r][p][i] == trace.filter[r][p][i];
  }
  for (int s = 0; s < layers && agree && (job.mode == kDf || job.mode == kChase); ++s)
    for (int t = 0; t < s; ++t) {
      if (!job.row_live[s] || !job.row_live[t]) continue;
      for (int i = 0; i < 2; ++i)
        agree = agree && ref.eta[s][t][i] == trace.eta[s][t][i] &&
                ref.feedback[s][t][i] == trace.feedback[s][t][i];
      agree = agree && ref.eta_exp[s][t] == trace.eta_exp[s][t];
    }
  if (!agree) checks.error("step reference disagrees with the model's trace for a " + where);
  std::vector<StoreWord> words = model_words(order, job);
  if (words != ref.words) checks.error("step reference words differ from the model's for a " + where);
  int total_sat = trace.sat_front + trace.sat_select + trace.sat_sort + trace.sat_filter;
  if (total_sat != order.saturations)
    checks.error("trace saturations by step do not add up to the model's total for a " + where);
  take_reference(job, ref);
  job.origin = where;
  return job;
}

// Noise where the filter must not look: token fields of dead rows and of rows at or above L,
// stage, xi and Q1 entries at or above L, stage and xi rows at or above L. The words and
// counts stay those of the clean job.
void add_noise(StepJob& job, ilm::Rng& rng) {
  auto noise = [&](int bits) { return int64_t(ilm::sext(int(rng.bits(bits)), bits)); };
  for (int r = 0; r < 8; ++r) {
    bool beyond = r >= job.layers;
    if (!beyond && job.row_live[r]) continue;
    job.row_gain[r] = int64_t(rng.bits(24));
    job.row_exp[r] = int(noise(11));
    job.w_mant[r] = int(rng.bits(16));
    job.w_shift[r] = int(rng.bits(6));
    job.v_mant[r] = int(rng.bits(16));
    job.v_shift[r] = int(rng.bits(6));
    job.fb_gain[r] = int64_t(rng.bits(24));
    job.fb_exp[r] = int(noise(8));
    if (beyond) {
      job.row_live[r] = rng.bits(1);
      job.row_layer[r] = int(rng.bits(3));
      job.pivot[r] = int(rng.bits(3));
    }
  }
  for (int r = 0; r < 8; ++r)
    for (int j = 0; j < 8; ++j) {
      if (r < job.layers && j < job.layers) continue;
      for (int i = 0; i < 2; ++i) {
        job.stage[r][j][i] = noise(kQrW);
        job.xi[r][j][i] = int64_t(int32_t(rng.bits(32)));
      }
    }
  for (int p = 0; p < kPorts; ++p)
    for (int j = job.layers; j < 8; ++j)
      for (int i = 0; i < 2; ++i) job.q[p][j][i] = noise(kQrW);
  if (job.mode != kDf && job.mode != kChase)
    for (int r = 0; r < job.layers; ++r)
      for (int j = 0; j < job.layers; ++j)
        for (int i = 0; i < 2; ++i) job.xi[r][j][i] = int64_t(int32_t(rng.bits(32)));
  if (job.singular)
    for (int r = 0; r < job.layers; ++r)
      for (int j = 0; j < job.layers; ++j)
        for (int i = 0; i < 2; ++i) {
          job.stage[r][j][i] = noise(kQrW);
          job.xi[r][j][i] = int64_t(int32_t(rng.bits(32)));
        }
}

// bench

struct CaseResult {
  long jobs = 0;
  long saturations = 0;
  long clamps_f = 0;
  long clamps_b = 0;
  long coef_sats = 0;
  long term_sats = 0;
  long dead_rows = 0;
  long singular = 0;
  std::vector<long> accepts;
};

class Bench {
 public:
  explicit Bench(uint64_t seed) : rng_(seed * 2862933555777941757ull + 3037000493ull) {
    context_ = std::make_unique<VerilatedContext>();
    context_->randReset(2);
    context_->randSeed(int(seed & 0x7fffffff));
    top_ = std::make_unique<Vilm_order_filter_tb>(context_.get());
  }

  ~Bench() { top_->final(); }

  void reset(int cycles) {
    idle();
    top_->clk = 0;
    top_->rst_n = 1;
    top_->eval();
    top_->rst_n = 0;
    top_->eval();
    for (int n = 0; n < cycles; ++n) {
      idle();
      top_->clk = 0;
      top_->eval();
      if (top_->ws_valid) checks.error("ws_write_valid high during reset");
      top_->clk = 1;
      top_->eval();
      ++cycle_;
    }
    top_->clk = 0;
    top_->rst_n = 1;
    top_->eval();
    stage_slot_ = 0;
    q_slot_ = 0;
    jobs_.clear();
    next_write_ = 0;
    writing_ = false;
    presented_ = -1;
    accepted_ = 0;
    computing_ = nullptr;
    expected_.clear();
    sat_.clear();
    accepts_.clear();
    held_ = false;
    ready_to_present_ = false;
  }

  // feeds the jobs, checks every word and each job's saturations
  CaseResult run(std::vector<StepJob>& jobs, double gap, double stall, long abort_after = -1) {
    CaseResult result;
    size_t base = jobs_.size();
    for (StepJob& job : jobs) jobs_.push_back(&job);
    long start = cycle_;
    long watchdog = long(jobs.size()) * 1200 + 1000;
    while (accepted_ < jobs_.size() || !expected_.empty()) {
      if (abort_after >= 0 && cycle_ - start >= abort_after) return result;
      if (cycle_ - start > watchdog) {
        checks.error("watchdog: " + std::to_string(jobs_.size() - accepted_) + " jobs not taken and " +
                     std::to_string(expected_.size()) + " words missing after " +
                     std::to_string(cycle_ - start) + " cycles");
        return result;
      }
      step(gap, stall);
    }
    // late saturation counts, then each job's total
    for (int n = 0; n < 60; ++n) step(0.0, stall);
    if (top_->ws_valid) checks.error("a write is offered after the last job");
    computing_ = nullptr;
    for (size_t n = base; n < jobs_.size(); ++n) {
      const StepJob& job = *jobs_[n];
      long seen = n < sat_.size() ? sat_[n] : -1;
      if (seen != job.saturations)
        checks.error("seq " + std::to_string(job.seq) + " (" + job.origin + "): " + std::to_string(seen) +
                     " saturations counted, expected " + std::to_string(job.saturations));
      result.saturations += seen;
      result.clamps_f += job.clamp_f;
      result.clamps_b += job.clamp_b;
      result.coef_sats += job.coef_sats;
      result.term_sats += job.term_sats;
      result.dead_rows += job.dead_rows;
      result.singular += job.singular;
    }
    result.jobs = long(jobs.size());
    result.accepts = accepts_;
    accepts_.clear();
    return result;
  }

  long cycle() const { return cycle_; }

 private:
  void idle() {
    top_->in_valid = 0;
    top_->ws_ready = 0;
    top_->stage_we = 0;
    top_->xi_we = 0;
    top_->q_we = 0;
  }

  void drive_token(const StepJob& job) {
    top_->tok_seq = job.seq & 0x1ff;
    top_->tok_group = job.group & 0x1ff;
    top_->tok_layers = job.layers;
    top_->tok_mode = job.mode;
    top_->tok_list_size = job.list_size & 0xf;
    uint32_t ue = 0, code = 0, perm = 0, pivot = 0, layer = 0, live = 0;
    Bits gain(200), fb_gain(200), row_exp(88), w_mant(128), v_mant(128), w_shift(48), v_shift(48),
        fb_exp(64);
    for (int m = 0; m < 8; ++m) {
      ue |= uint32_t(job.layer_ue[m] & 0xf) << (4 * m);
      code |= uint32_t(job.layer_code[m] & 0xf) << (4 * m);
      perm |= uint32_t(job.perm[m] & 7) << (3 * m);
      pivot |= uint32_t(job.pivot[m] & 7) << (3 * m);
      layer |= uint32_t(job.row_layer[m] & 7) << (3 * m);
      live |= uint32_t(job.row_live[m] ? 1 : 0) << m;
      gain.put(25 * m, 25, uint64_t(job.row_gain[m]));
      fb_gain.put(25 * m, 25, uint64_t(job.fb_gain[m]));
      row_exp.put(11 * m, 11, uint64_t(int64_t(job.row_exp[m])));
      w_mant.put(16 * m, 16, uint64_t(job.w_mant[m]));
      v_mant.put(16 * m, 16, uint64_t(job.v_mant[m]));
      w_shift.put(6 * m, 6, uint64_t(job.w_shift[m]));
      v_shift.put(6 * m, 6, uint64_t(job.v_shift[m]));
      fb_exp.put(8 * m, 8, uint64_t(int64_t(job.fb_exp[m])));
    }
    top_->tok_layer_ue = ue;
    top_->tok_layer_code = code;
    top_->tok_perm = perm;
    top_->tok_singular = job.singular;
    top_->tok_pivot = pivot;
    top_->tok_row_live = live;
    top_->tok_row_layer = layer;
    drive(top_->tok_row_gain, gain);
    drive(top_->tok_fb_gain, fb_gain);
    drive(top_->tok_row_exp, row_exp);
    drive(top_->tok_w_mant, w_mant);
    drive(top_->tok_v_mant, v_mant);
    drive(top_->tok_w_shift, w_shift);
    drive(top_->tok_v_shift, v_shift);
    drive(top_->tok_fb_exp, fb_exp);
    Bits junk(1024);
    for (int n = 0; n < 32; ++n) junk.words[size_t(n)] = rng_.bits(32);
    drive(top_->tok_junk, junk);
  }

  // rows of the job being written, one word per RAM and cycle, as the writing steps do
  void drive_writes() {
    top_->stage_we = 0;
    top_->xi_we = 0;
    top_->q_we = 0;
    if (!writing_) return;
    const StepJob& job = *jobs_[next_write_];
    if (write_row_ < kLayers) {
      Bits row(kLayers * 2 * kQrW), xi(kLayers * 2 * kXiW);
      for (int j = 0; j < kLayers; ++j)
        for (int i = 0; i < 2; ++i) {
          row.put((2 * j + i) * kQrW, kQrW, uint64_t(job.stage[write_row_][j][i]));
          xi.put((2 * j + i) * kXiW, kXiW, uint64_t(job.xi[write_row_][j][i]));
        }
      top_->stage_we = 1;
      top_->stage_waddr = stage_slot_ * kLayers + write_row_;
      drive(top_->stage_wdata, row);
      top_->xi_we = 1;
      top_->xi_waddr = stage_slot_ * kLayers + write_row_;
      drive(top_->xi_wdata, xi);
    }
    if (write_row_ < kPorts) {
      Bits q(kLayers * 2 * kQrW);
      for (int j = 0; j < kLayers; ++j)
        for (int i = 0; i < 2; ++i) q.put((2 * j + i) * kQrW, kQrW, uint64_t(job.q[write_row_][j][i]));
      top_->q_we = 1;
      top_->q_waddr = q_slot_ * kPorts + write_row_;
      drive(top_->q_wdata, q);
    }
  }

  void step(double gap, double stall) {
    top_->clk = 0;
    // a job's rows are written once the job before it has been taken, so that its slots are free
    if (!writing_ && presented_ < 0 && next_write_ < jobs_.size() && next_write_ <= accepted_) {
      writing_ = true;
      write_row_ = 0;
    }
    drive_writes();
    if (presented_ < 0 && ready_to_present_ && uniform(rng_) >= gap) presented_ = long(next_write_ - 1);
    top_->in_valid = presented_ >= 0;
    if (presented_ >= 0) drive_token(*jobs_[size_t(presented_)]);
    top_->ws_ready = uniform(rng_) >= stall;
    top_->eval();

    bool take = top_->in_valid && top_->in_ready;
    check_hold();
    check_values();
    if (top_->ws_valid && top_->ws_ready) check_write();
    if (top_->sat_inc > kSatLimit)
      checks.error("sat_inc " + std::to_string(top_->sat_inc) + " above the step's bound of " +
                   std::to_string(kSatLimit));
    // a job's counts come between its own hand-over to the output and the next one
    if (sat_.empty()) {
      if (top_->sat_inc != 0) checks.error("saturations counted before any job reached the output");
    } else {
      sat_.back() += top_->sat_inc;
    }
    if (top_->out_start) sat_.push_back(0);

    top_->clk = 1;
    top_->eval();
    ++cycle_;

    if (writing_) {
      ++write_row_;
      if (write_row_ >= std::max(kLayers, kPorts)) {
        writing_ = false;
        ready_to_present_ = true;
        stage_slot_ = (stage_slot_ + 1) % kStageSlots;
        q_slot_ = (q_slot_ + 1) % kQSlots;
        ++next_write_;
      }
    }
    if (take) {
      const StepJob& job = *jobs_[size_t(presented_)];
      for (size_t n = 0; n < job.words.size(); ++n) expected_.push_back({&job, n});
      accepts_.push_back(cycle_);
      computing_ = &job;
      presented_ = -1;
      ready_to_present_ = false;
      ++accepted_;
    }
  }

  void check_hold() {
    if (held_) {
      if (!top_->ws_valid) {
        checks.error("ws_write_valid dropped without ws_write_ready");
      } else {
        StoreWord data;
        for (int n = 0; n < kDataWords; ++n) data[size_t(n)] = top_->ws_data[n];
        if (data != held_data_ || top_->ws_word != held_word_ || top_->ws_seq != held_seq_ ||
            bool(top_->ws_last) != held_last_)
          checks.error("a write changed while it waited for ws_write_ready");
      }
    }
    held_ = top_->ws_valid && !top_->ws_ready;
    if (held_) {
      for (int n = 0; n < kDataWords; ++n) held_data_[size_t(n)] = top_->ws_data[n];
      held_word_ = top_->ws_word;
      held_seq_ = top_->ws_seq;
      held_last_ = top_->ws_last;
    }
  }

  // phi of every live row and eta of every live pair, as written into the step's own RAMs by the
  // job in its compute, which is the job taken last
  void check_values() {
    if (computing_ == nullptr) return;
    const StepJob& job = *computing_;
    const bool detect = job.mode == kDf || job.mode == kChase;
    for (int bank = 0; bank < kRows; ++bank) {
      if (!((top_->phi_we >> bank) & 1)) continue;
      int address = int(top_->phi_waddr) % kPhiSlotWords;
      int row = address / kPortGroups * kRows + bank;
      for (int f = 0; f < kGroup; ++f) {
        int port = address % kPortGroups * kGroup + f;
        if (row >= job.layers || !job.row_live[row]) continue;
        for (int i = 0; i < 2; ++i) {
          int lsb = bank * kValueWordW + (2 * f + i) * kValueW;
          int64_t value = int64_t(get_bits(&top_->phi_wdata[0], lsb, kValueW) << 31) >> 31;
          if (value != job.phi[row][port][i])
            checks.error("seq " + std::to_string(job.seq) + " (" + job.origin + "): phi row " + std::to_string(row) +
                         " port " + std::to_string(port) + " part " + std::to_string(i) + " is " +
                         std::to_string(value) + ", expected " + std::to_string(job.phi[row][port][i]));
        }
      }
    }
    if (top_->eta_we && detect) {
      int address = int(top_->eta_waddr) % kEtaSlotWords;
      int stage = 1;
      while (eta_base(stage + 1) <= address) ++stage;
      for (int f = 0; f < kGroup; ++f) {
        int term = (address - eta_base(stage)) * kGroup + f;
        if (term >= stage || stage >= job.layers || !job.row_live[stage] || !job.row_live[term]) continue;
        for (int i = 0; i < 2; ++i) {
          int64_t value = int64_t(get_bits(&top_->eta_wdata[0], (2 * f + i) * kValueW, kValueW) << 31) >> 31;
          if (value != job.eta[stage][term][i])
            checks.error("seq " + std::to_string(job.seq) + " (" + job.origin + "): eta " + std::to_string(stage) +
                         "," + std::to_string(term) + " part " + std::to_string(i) + " is " +
                         std::to_string(value) + ", expected " + std::to_string(job.eta[stage][term][i]));
        }
      }
    }
  }

  void check_write() {
    StoreWord data;
    for (int n = 0; n < kDataWords; ++n) data[size_t(n)] = top_->ws_data[n];
    if (expected_.empty()) {
      checks.error("unexpected write of word " + std::to_string(top_->ws_word));
      return;
    }
    auto [job, index] = expected_.front();
    expected_.pop_front();
    int offset = job->offsets[index];
    bool last = index + 1 == job->words.size();
    std::string where = "seq " + std::to_string(job->seq) + " (" + job->origin + ") word " + std::to_string(offset);
    if (int(top_->ws_seq) != (job->seq & 0x1ff) || int(top_->ws_group) != (job->group & 0x1ff))
      checks.error(where + ": seq/group " + std::to_string(top_->ws_seq) + "/" + std::to_string(top_->ws_group));
    if (int(top_->ws_word) != offset)
      checks.error(where + ": written as word " + std::to_string(top_->ws_word));
    if (bool(top_->ws_last) != last) checks.error(where + ": last flag " + std::to_string(top_->ws_last));
    if (data != job->words[index])
      checks.error(where + ": data " + hex(data) + ", expected " + hex(job->words[index]));
  }

  ilm::Rng rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vilm_order_filter_tb> top_;
  long cycle_ = 0;
  std::vector<StepJob*> jobs_;
  size_t next_write_ = 0;
  bool writing_ = false;
  bool ready_to_present_ = false;
  int write_row_ = 0;
  int stage_slot_ = 0;
  int q_slot_ = 0;
  long presented_ = -1;
  size_t accepted_ = 0;
  const StepJob* computing_ = nullptr;
  std::deque<std::pair<const StepJob*, size_t>> expected_;
  std::vector<long> sat_;
  std::vector<long> accepts_;
  bool held_ = false;
  StoreWord held_data_{};
  uint32_t held_word_ = 0;
  uint32_t held_seq_ = 0;
  bool held_last_ = false;
};

// cases

struct Case {
  std::string name;
  double gap;
  double stall;
  std::function<std::vector<StepJob>(ilm::Rng&)> jobs;
  // what a case built for a corner must have reached
  std::function<std::string(const CaseResult&)> reached;
};

std::vector<StepJob> sources_to_jobs(const std::vector<Source>& sources, ilm::Rng& rng) {
  std::vector<StepJob> jobs;
  for (const Source& src : sources) jobs.push_back(model_job(src, rng));
  return jobs;
}

std::vector<StepJob> layer_jobs(int mode, int layers, int count, ilm::Rng& rng) {
  std::vector<Source> sources;
  for (int n = 0; n < count; ++n) sources.push_back(new_source(layers, mode, rng));
  return sources_to_jobs(sources, rng);
}

std::vector<StepJob> list_jobs(int code, int list_size, ilm::Rng& rng) {
  std::vector<Source> sources;
  for (int n = 0; n < 3; ++n) {
    int layers = n == 0 ? kLayers : rng.uniform(1, kLayers);
    Source src = new_source(layers, kChase, rng);
    src.list_size = list_size;
    for (int m = 0; m < layers; ++m) src.layer_code[m] = code;
    sources.push_back(src);
  }
  return sources_to_jobs(sources, rng);
}

// codes that are not 1 to 4, and noise far above the channel, make dead rows
std::vector<StepJob> dead_row_jobs(ilm::Rng& rng) {
  std::vector<Source> sources;
  for (int mode : {kLmmse, kDf, kChase, kSpare})
    for (int n = 0; n < 2; ++n) {
      Source src = new_source(kLayers, mode, rng, -1, n == 0 ? -1 : std::ldexp(1.0, 3));
      if (n == 0)
        for (int m = 0; m < kLayers; ++m)
          if (rng.bits(1) || m == 0) src.layer_code[m] = rng.bits(1) ? 0 : rng.uniform(5, 15);
      sources.push_back(src);
    }
  return sources_to_jobs(sources, rng);
}

std::vector<StepJob> singular_jobs(ilm::Rng& rng) {
  std::vector<Source> sources;
  for (int mode : {kLmmse, kDf, kChase, kSpare})
    for (int layers : {kLayers, 1, rng.uniform(1, kLayers)}) {
      Source src = new_source(layers, mode, rng);
      for (ilm::QrPrb& prb : src.in.prbs) prb.zero = true;
      sources.push_back(src);
    }
  // SIGMA 0 makes a job singular in the detection modes, and with zero estimates in every mode
  for (int mode : {kLmmse, kDf, kChase, kSpare})
    for (bool zero : {false, true}) {
      if (!zero && (mode == kLmmse || mode == kSpare)) continue;
      Source src = new_source(zero ? rng.uniform(1, kLayers) : kLayers, mode, rng);
      src.in.sigma_mant = 0;
      src.in.sigma_exp = 0;
      if (zero)
        for (ilm::QrPrb& prb : src.in.prbs) prb.zero = true;
      sources.push_back(src);
    }
  std::vector<StepJob> jobs = sources_to_jobs(sources, rng);
  return jobs;
}

// exponents the QR lane cannot produce move the filter shift to the ends of its range
std::vector<StepJob> exponent_jobs(ilm::Rng& rng) {
  std::vector<StepJob> jobs;
  for (int mode : {kLmmse, kDf, kChase})
    for (int exponent : {-128, 127, -100, 100}) {
      StepJob job;
      for (int attempt = 0; attempt < 32; ++attempt) {
        Source src = new_source(kLayers, mode, rng);
        src.exponent_override = exponent;
        job = model_job(src, rng);
        if (job.clamp_f) break;
      }
      jobs.push_back(job);
    }
  return jobs;
}

// Feedback and row exponents moved far from any the sort step gives. The expected words come
// from the step reference alone, which has matched the model on every job before.
std::vector<StepJob> altered_jobs(bool feedback, ilm::Rng& rng) {
  std::vector<StepJob> jobs;
  for (int n = 0; n < 8; ++n) {
    int mode = feedback ? (n % 2 ? kChase : kDf) : n % 4;
    StepJob job = model_job(new_source(std::max(2, kLayers - n % 3), mode, rng), rng);
    int move = (n % 2 ? 1 : -1) * (feedback ? 70 : 300);
    for (int r = 0; r < job.layers; ++r) {
      if (feedback)
        job.fb_exp[r] = std::clamp(job.fb_exp[r] + move, -128, 127);
      else
        job.row_exp[r] = std::clamp(job.row_exp[r] + move + rng.uniform(-3, 3), -1024, 1023);
    }
    if (n >= 4 && feedback)
      job.fb_exp[rng.uniform(0, job.layers - 1)] += (move > 0 ? -1 : 1) * 4;
    take_reference(job, step_reference(job));
    job.origin = std::string(feedback ? "feedback" : "row") + " exponents moved by " + std::to_string(move);
    jobs.push_back(job);
  }
  return jobs;
}

// exact ties between rows: every layer sees the same vector on its own block of ports
std::vector<StepJob> tie_jobs(int mode, ilm::Rng& rng) {
  std::vector<Source> sources;
  for (int layers : {kLayers, 2, kLayers / 2 + 1}) {
    Source src = new_source(layers, mode, rng);
    src.in.prbs.clear();
    int block = kPorts / layers;
    std::vector<cdouble> v(static_cast<size_t>(block));
    for (cdouble& value : v) value = rng.complex_normal(1.0);
    std::vector<cdouble> h(size_t(kPorts) * layers, cdouble(0, 0));
    for (int m = 0; m < layers; ++m)
      for (int i = 0; i < block; ++i) h[size_t(m) * kPorts + size_t(m * block + i)] = v[size_t(i)];
    ilm::QuantizedPrb quantized = ilm::quantize_channel(h, 0);
    src.in.prbs.push_back({false, quantized.exponent, quantized.h});
    for (int m = 0; m < layers; ++m) src.layer_code[m] = 2;
    set_sigma(src.in, in_range_ratio(rng));
    sources.push_back(src);
  }
  return sources_to_jobs(sources, rng);
}

// Row and feedback exponents moved so that the shift before its clamp lands on each side of both
// ends of the 8-bit range. A feedback exponent moves e_st by two, so a job is kept only when the
// distance has the right parity.
std::vector<StepJob> boundary_jobs(bool feedback, ilm::Rng& rng) {
  std::vector<StepJob> jobs;
  for (int target : {-129, -128, 127, 128}) {
    for (int attempt = 0; attempt < 64; ++attempt) {
      int mode = feedback ? (attempt % 2 ? kChase : kDf) : rng.uniform(0, 3);
      StepJob job = model_job(new_source(kLayers - attempt % 2, mode, rng), rng);
      StepResult ref = step_reference(job);
      int distance = target - (feedback ? ref.raw_b : ref.raw_f);
      if (!(feedback ? ref.any_b : ref.any_f) || (feedback && distance % 2 != 0)) continue;
      for (int r = 0; r < job.layers; ++r) {
        if (feedback)
          job.fb_exp[r] += distance / 2;
        else
          job.row_exp[r] += distance;
      }
      ref = step_reference(job);
      if ((feedback ? ref.raw_b : ref.raw_f) != target) continue;
      take_reference(job, ref);
      job.origin = std::string(feedback ? "feedback" : "filter") + " shift " + std::to_string(target) +
                   " before the clamp";
      jobs.push_back(job);
      break;
    }
  }
  if (jobs.size() != 4) checks.error("could not place a shift on every boundary");
  return jobs;
}

// full-range rows and gains that no QR result gives, for the widths of phi and eta
std::vector<StepJob> full_range_jobs(ilm::Rng& rng) {
  std::vector<StepJob> jobs;
  auto part = [&](int bits) { return int64_t(ilm::sext(int(rng.bits(bits)), bits)); };
  for (int n = 0; n < 8; ++n) {
    int layers = n < 4 ? kLayers : rng.uniform(1, kLayers);
    StepJob job = model_job(new_source(layers, n % 4, rng), rng);
    for (int r = 0; r < layers; ++r) {
      job.row_live[r] = rng.uniform(0, 7) != 0;
      job.row_gain[r] = n % 2 ? (int64_t(1) << 24) - 1 - int64_t(rng.bits(4)) : int64_t(rng.bits(24));
      job.fb_gain[r] = n % 2 ? (int64_t(1) << 24) - 1 : int64_t(rng.bits(24));
      for (int j = 0; j < layers; ++j)
        for (int i = 0; i < 2; ++i) {
          job.stage[r][j][i] = n % 2 ? (rng.bits(1) ? -(1 << 23) : (1 << 23) - 1) : part(kQrW);
          job.xi[r][j][i] = n % 2 ? (rng.bits(1) ? INT32_MIN : INT32_MAX) : int64_t(int32_t(rng.bits(32)));
        }
    }
    for (int p = 0; p < kPorts; ++p)
      for (int j = 0; j < layers; ++j)
        for (int i = 0; i < 2; ++i) job.q[p][j][i] = n % 2 ? -(1 << 23) : part(kQrW);
    take_reference(job, step_reference(job));
    job.origin = "full-range rows";
    jobs.push_back(job);
  }
  return jobs;
}

std::vector<StepJob> noisy_jobs(ilm::Rng& rng) {
  std::vector<StepJob> jobs;
  for (int n = 0; n < 12; ++n) {
    int layers = n < 4 ? kLayers : rng.uniform(1, kLayers);
    Source src = new_source(layers, n % 4, rng, -1, n % 3 == 2 ? std::ldexp(1.0, 2) : -1);
    if (n == 5)
      for (ilm::QrPrb& prb : src.in.prbs) prb.zero = true;
    StepJob job = model_job(src, rng);
    add_noise(job, rng);
    StepResult again = step_reference(job);
    if (again.words != job.words || again.saturations != job.saturations)
      checks.error("step reference changes with noise in fields the filter must ignore");
    job.origin += " with noise";
    jobs.push_back(job);
  }
  return jobs;
}

std::vector<StepJob> random_jobs(int count, ilm::Rng& rng) {
  std::vector<StepJob> jobs;
  for (int n = 0; n < count; ++n) {
    StepJob job = model_job(new_source(rng.uniform(1, kLayers), rng.uniform(0, 3), rng), rng);
    if (rng.bits(1)) add_noise(job, rng);
    jobs.push_back(job);
  }
  return jobs;
}

void number(std::vector<StepJob>& jobs, int& seq, ilm::Rng& rng) {
  for (StepJob& job : jobs) {
    job.seq = seq & 0x1ff;
    job.group = rng.uniform(0, 511);
    ++seq;
  }
}

std::string need(bool ok, const std::string& what) { return ok ? "" : "no job reached " + what; }

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  const Arguments arguments = parse_arguments(argc, argv);
  const uint64_t seed = arguments.seed;
  const std::string& only = arguments.only;
  std::printf("filter step test, %s configuration (%d ports, %d layers, %d lanes), seed %llu\n",
              kConfigName, kPorts, kLayers, kLanes, (unsigned long long)seed);

  std::vector<Case> cases;
  for (int mode : {kLmmse, kDf, kChase, kSpare})
    for (int layers = 1; layers <= kLayers; ++layers)
      cases.push_back({std::string("layers-") + std::to_string(layers) + "-" + kModeNames[mode], 0.3, 0.3,
                       [mode, layers](ilm::Rng& rng) { return layer_jobs(mode, layers, 3, rng); }, nullptr});
  const char* mod_names[] = {"", "qpsk", "16qam", "64qam", "256qam"};
  for (int code = 1; code <= 4; ++code)
    for (int list_size : {0, 1, 2, 3, 4, 8})
      cases.push_back({std::string("list-") + mod_names[code] + "-q" + std::to_string(list_size), 0.2, 0.4,
                       [code, list_size](ilm::Rng& rng) { return list_jobs(code, list_size, rng); }, nullptr});
  for (int mode : {kLmmse, kDf, kChase})
    cases.push_back({std::string("tied-norms-") + kModeNames[mode], 0.3, 0.3,
                     [mode](ilm::Rng& rng) { return tie_jobs(mode, rng); }, nullptr});
  cases.push_back({"dead-rows", 0.3, 0.3, dead_row_jobs,
                   [](const CaseResult& r) { return need(r.dead_rows > 0, "a dead row"); }});
  cases.push_back({"singular", 0.3, 0.3, singular_jobs,
                   [](const CaseResult& r) { return need(r.singular >= 6, "six singular jobs"); }});
  cases.push_back({"filter-shift-clamp", 0.3, 0.3, exponent_jobs,
                   [](const CaseResult& r) { return need(r.clamps_f > 0, "a clamped filter shift"); }});
  cases.push_back({"row-exponents-moved", 0.3, 0.3, [](ilm::Rng& rng) { return altered_jobs(false, rng); },
                   [](const CaseResult& r) {
                     return need(r.clamps_f > 0 && r.coef_sats > 0, "a clamped filter shift with saturated coefficients");
                   }});
  cases.push_back({"feedback-shift-clamp", 0.3, 0.3, [](ilm::Rng& rng) { return altered_jobs(true, rng); },
                   [](const CaseResult& r) {
                     return need(r.clamps_b > 0 && r.term_sats > 0, "a clamped feedback shift with saturated terms");
                   }});
  cases.push_back({"filter-shift-boundaries", 0.3, 0.3, [](ilm::Rng& rng) { return boundary_jobs(false, rng); },
                   [](const CaseResult& r) { return need(r.clamps_f == 2, "two clamped filter shifts of four"); }});
  cases.push_back({"feedback-shift-boundaries", 0.3, 0.3, [](ilm::Rng& rng) { return boundary_jobs(true, rng); },
                   [](const CaseResult& r) { return need(r.clamps_b == 2, "two clamped feedback shifts of four"); }});
  cases.push_back({"full-range-rows", 0.3, 0.3, full_range_jobs, nullptr});
  cases.push_back({"ignored-fields", 0.3, 0.3, noisy_jobs, nullptr});
  cases.push_back({"back-to-back-backpressure", 0.0, 0.8, [](ilm::Rng& rng) { return random_jobs(12, rng); }, nullptr});
  cases.push_back({"random", 0.2, 0.5, [](ilm::Rng& rng) { return random_jobs(60, rng); }, nullptr});

  ilm::Rng rng(seed * 7919 + 17);
  Bench bench(seed);
  bench.reset(5);
  int seq = int(rng.bits(9));
  int passed = 0;
  int failed = 0;
  CaseResult totals;

  auto report = [&](const std::string& name, const CaseResult& result, const std::string& missing) {
    if (!missing.empty()) checks.error(missing);
    if (checks.errors() == 0) {
      std::printf("PASS %s (%ld jobs, %ld saturations)\n", name.c_str(), result.jobs, result.saturations);
      ++passed;
    } else {
      checks.print_fail(name);
      ++failed;
      bench.reset(3);
    }
    checks.clear();
    totals.jobs += result.jobs;
    totals.saturations += result.saturations;
    totals.clamps_f += result.clamps_f;
    totals.clamps_b += result.clamps_b;
    totals.coef_sats += result.coef_sats;
    totals.term_sats += result.term_sats;
    totals.dead_rows += result.dead_rows;
    totals.singular += result.singular;
  };

  for (Case& test : cases) {
    std::vector<StepJob> jobs = test.jobs(rng);
    if (!only.empty() && test.name != only) {
      checks.clear();
      continue;
    }
    number(jobs, seq, rng);
    CaseResult result = bench.run(jobs, test.gap, test.stall);
    report(test.name, result, test.reached ? test.reached(result) : "");
  }

  // reset in mid-traffic, then a fresh stream
  if (only.empty() || only == "reset-recovery") {
    std::vector<StepJob> doomed = random_jobs(4, rng);
    number(doomed, seq, rng);
    bench.run(doomed, 0.1, 0.3, 300);
    checks.clear();
    bench.reset(2);
    std::vector<StepJob> after = random_jobs(6, rng);
    number(after, seq, rng);
    CaseResult result = bench.run(after, 0.1, 0.3);
    report("reset-recovery", result, "");
  }

  // cycles per job, back to back with ws_write_ready high: every job of one mode and layer count
  // must take the same time, and at most the specification's limit
  for (int mode : {kLmmse, kDf, kChase}) {
    std::string name = std::string("cycles-") + kModeNames[mode];
    if (!only.empty() && only != name) continue;
    CaseResult all;
    std::string figures;
    for (int layers = 1; layers <= kLayers; ++layers) {
      std::vector<StepJob> jobs;
      for (int n = 0; n < kThroughputJobs; ++n) {
        StepJob job = model_job(new_source(layers, mode, rng), rng);
        if (n % 5 == 4) add_noise(job, rng);
        jobs.push_back(job);
      }
      number(jobs, seq, rng);
      CaseResult result = bench.run(jobs, 0.0, 0.0);
      all.jobs += result.jobs;
      all.saturations += result.saturations;
      const std::vector<long>& at = result.accepts;
      if (at.size() != size_t(kThroughputJobs)) {
        checks.error("only " + std::to_string(at.size()) + " jobs taken at L=" + std::to_string(layers));
        continue;
      }
      long low = 1L << 30, high = 0;
      for (size_t n = kThroughputSkip + 1; n < at.size(); ++n) {
        low = std::min(low, at[n] - at[n - 1]);
        high = std::max(high, at[n] - at[n - 1]);
      }
      char entry[64];
      std::snprintf(entry, sizeof entry, "%sL=%d %ld", layers > 1 ? ", " : "", layers, high);
      figures += entry;
      if (low != high)
        checks.error("job interval at L=" + std::to_string(layers) + " varies from " + std::to_string(low) +
                     " to " + std::to_string(high) + " cycles");
      if (high > kJobCycleLimit)
        checks.error("job interval " + std::to_string(high) + " at L=" + std::to_string(layers) +
                     " exceeds the specification's limit of " + std::to_string(kJobCycleLimit));
    }
    std::printf("figure cycles per job in %s mode, back to back: %s\n", kModeNames[mode], figures.c_str());
    report(name, all, "");
  }

  std::printf("figure corners over all cases: %ld jobs, %ld singular, %ld dead rows, %ld filter-shift "
              "clamps, %ld feedback-shift clamps, %ld saturated coefficients, %ld saturated terms\n",
              totals.jobs, totals.singular, totals.dead_rows, totals.clamps_f, totals.clamps_b,
              totals.coef_sats, totals.term_sats);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 && passed > 0 ? 0 : 1;
}
