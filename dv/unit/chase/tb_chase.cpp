#include <verilated.h>
#include <verilated_cov.h>

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vilm_chase_tb.h"
#include "ilm_model.h"

using ilm::cint;

namespace {

#if defined(ILM_CFG_IMPL)
constexpr int kLayers = 4;
constexpr int kPorts = 8;
const char* const kConfigName = "impl";
#elif defined(ILM_CFG_WIDE)
constexpr int kLayers = 16;
constexpr int kPorts = 64;
const char* const kConfigName = "wide";
#else
constexpr int kLayers = 8;
constexpr int kPorts = 32;
const char* const kConfigName = "ref";
#endif

// array sizes of the widest configuration
constexpr int kMax = 16;

constexpr int bits_for(int count) {
  int width = 0;
  while ((1 << width) < count) ++width;
  return width;
}

// detector-store layout: a feedback row takes kRowWords words of eight entries, then the layer
// records take kRowWords words and the group record one
constexpr int kRowWords = (kLayers + 7) / 8;
constexpr int kFeedbackWords = kLayers * kRowWords;
constexpr int kRecordWords = kRowWords + 1;
constexpr int kLayerW = bits_for(kLayers) > 3 ? bits_for(kLayers) : 3;
constexpr int kLayerCntW = bits_for(kLayers + 1) > 4 ? bits_for(kLayers + 1) : 4;

// the combiner's reads of one group on the shared port: filter and record words
constexpr int kCombinerWords = kLayers * kPorts / 8 + 2;

// At 16 layers the detector's own words take 35 of the 48 cycles of a group, so the line-rate case
// gives it a port of its own without a grant wait, as the weight store does, instead of the shared
// port of the smaller configurations.
constexpr bool kSharedPort = kLayers <= 8;

// draws per group and vector; eight at the reference and implementation configurations, so their
// seeds keep their stimulus
constexpr int kDraw = kLayers > 8 ? kLayers : 8;

// combiner output parts: 19 bits with 12 fraction bits, so a level step is 2 * 4096
constexpr int kZPart = 19;
constexpr int kZFrac = 12;
constexpr int64_t kZOne = int64_t(1) << kZFrac;

constexpr int kDataWords = 9;
constexpr int kVectorsPerGroup = 12;
constexpr int kRegionFeedback = 1;
constexpr int kRegionRecord = 2;
constexpr int kDrainCycles = 400;
constexpr int kWatchdogCycles = 2000;

using Word288 = std::array<uint32_t, kDataWords>;

void put_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    int position = lsb + bit;
    uint32_t mask = 1u << (position % 32);
    if ((value >> bit) & 1u)
      words[position / 32] |= mask;
    else
      words[position / 32] &= ~mask;
  }
}

uint64_t get_bits(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    int position = lsb + bit;
    if ((words[position / 32] >> (position % 32)) & 1u) value |= uint64_t(1) << bit;
  }
  return value;
}

int64_t sign_extend(uint64_t value, int width) {
  if (value & (uint64_t(1) << (width - 1))) return int64_t(value) - (int64_t(1) << width);
  return int64_t(value);
}

// stored terms of one group

struct Terms {
  int mode = 0;
  int layers = 1;
  int list_size = 1;
  int perm[kMax] = {};
  int feedback_shift = 0;
  cint feedback[kMax][kMax] = {};
  uint16_t w_m[kMax] = {};
  int w_s[kMax] = {};
  uint16_t v_m[kMax] = {};  // energy weight of stage s, stored in field s of feedback row s
  int v_sh[kMax] = {};
  int code[kMax] = {};
  int ue[kMax] = {};
};

// word w of the feedback region: part w % kRowWords of row w / kRowWords, entry j of the row in
// entry j % 8 of its part
Word288 feedback_word(const Terms& terms, int index) {
  Word288 word{};
  int stage = index / kRowWords;
  int part = index % kRowWords;
  for (int e = 0; e < 8; ++e) {
    int t = part * 8 + e;
    if (t >= kDraw) break;
    if (t == stage) {
      put_bits(word.data(), 36 * e, 16, terms.v_m[stage]);
      put_bits(word.data(), 36 * e + 16, 6, uint64_t(terms.v_sh[stage]));
      continue;
    }
    put_bits(word.data(), 36 * e, 18, uint64_t(terms.feedback[stage][t].real()) & 0x3ffff);
    put_bits(word.data(), 36 * e + 18, 18, uint64_t(terms.feedback[stage][t].imag()) & 0x3ffff);
  }
  return word;
}

// layer records, eight to a word, then the group record in the field order of ilm_group_rec_t
Word288 record_word(const Terms& terms, int index) {
  Word288 word{};
  if (index < kRowWords) {
    for (int e = 0; e < 8 && index * 8 + e < kLayers; ++e) {
      int n = index * 8 + e;
      int lsb = 36 * e;
      put_bits(word.data(), lsb + 6, 4, uint64_t(terms.code[n]));
      put_bits(word.data(), lsb + 10, 4, uint64_t(terms.ue[n]));
      put_bits(word.data(), lsb + 14, 6, uint64_t(terms.w_s[n]));
      put_bits(word.data(), lsb + 20, 16, terms.w_m[n]);
    }
  } else {
    int lsb = 0;
    auto field = [&](int width, uint64_t value) {
      put_bits(word.data(), lsb, width, value & ((uint64_t(1) << width) - 1));
      lsb += width;
    };
    field(1, 1);
    field(8, 0);
    field(2, uint64_t(terms.mode));
    field(kLayerCntW, uint64_t(terms.layers));
    field(4, uint64_t(terms.list_size));
    field(kLayerW, uint64_t(terms.perm[0]));
    for (int s = 0; s < kLayers; ++s) field(kLayerW, uint64_t(terms.perm[s]));
    field(8, uint64_t(terms.feedback_shift));
  }
  return word;
}

// expected LLRs of one vector

struct Expected {
  int sc = 0;
  int group = 0;
  int mode = 0;
  int8_t llr[kMax][8] = {};
  int bits[kMax] = {};
  int ue[kMax] = {};
  int clips = 0;
  int sats = 0;
};

int mod_bits(int code) { return (code >= 1 && code <= 4) ? 2 * code : 0; }

// list detection straight from the numerics specification, a cross-check of the model

struct Coverage {
  long direct = 0;
  long fallback = 0;
  long list_ties = 0;
  long cut_ties = 0;
  long u_saturated = 0;
  long cost_clamped = 0;
  long lists[9] = {};
  long model_vectors = 0;
  long every_stage = 0;
  long spec_only = 0;
  long model_differs = 0;
};
Coverage coverage;

__int128 rnd128(__int128 x, int n) {
  if (n <= 0) return x;
  if (n >= 120) return 0;
  __int128 half = __int128(1) << (n - 1);
  __int128 v = x + half;
  __int128 q = v >> n;
  return q;
}

int sat(int64_t v, int width, bool* hit) {
  int64_t hi = (int64_t(1) << (width - 1)) - 1, lo = -(int64_t(1) << (width - 1));
  if (v > hi) { *hit = true; return int(hi); }
  if (v < lo) { *hit = true; return int(lo); }
  return int(v);
}

int bit_of_level(int a, int p, int j) {
  if (j == 0) return a < 0;
  int t = a < 0 ? -a : a;
  for (int k = 1; k <= j; ++k) {
    int b = 1 << (p - k);
    if (k == j) return t > b;
    t = t > b ? t - b : b - t;
  }
  return 0;
}

void spec_detect(const Terms& terms, const cint z[kMax], uint16_t scale, int8_t llr[kMax][8], int* clips,
                 int* sats) {
  int count = std::min(terms.layers, kLayers);
  auto pbits = [&](int n) { int c = terms.code[n]; return (c >= 1 && c <= 4) ? c : 1; };
  const int64_t cost_max = (int64_t(1) << 26) - 1;
  const int64_t cost_min = -(int64_t(1) << 26);
  auto energy = [&](int s, int64_t re, int64_t im) {
    return rnd128(__int128(terms.v_m[s]) * (re * re + im * im), terms.v_sh[s] + 14);
  };
  auto add = [&](int64_t& cost, bool& hit, __int128 metric) {
    __int128 total = __int128(cost) + metric;
    if (total > cost_max || total < cost_min) {
      hit = true;
      coverage.cost_clamped++;
    }
    cost = total > cost_max ? cost_max : total < cost_min ? cost_min : int64_t(total);
  };
  int p0 = pbits(terms.perm[0]);
  int top0 = (1 << p0) - 1;
  int q = 1;
  if (terms.mode == 2) {
    q = terms.list_size == 0 ? 1 : std::min(terms.list_size, 8);
    q = std::min(q, 1 << (2 * p0));
  }
  int64_t ur = z[terms.perm[0]].real(), ui = z[terms.perm[0]].imag();
  struct Point { int64_t d; int xr, xi; };
  std::vector<Point> points;
  for (int xr = -top0; xr <= top0; xr += 2)
    for (int xi = -top0; xi <= top0; xi += 2)
      points.push_back({(ur - kZOne * xr) * (ur - kZOne * xr) + (ui - kZOne * xi) * (ui - kZOne * xi), xr, xi});
  std::sort(points.begin(), points.end(), [](const Point& a, const Point& b) {
    if (a.d != b.d) return a.d < b.d;
    if (a.xr != b.xr) return a.xr < b.xr;
    return a.xi < b.xi;
  });
  coverage.lists[q]++;
  for (int k = 0; k + 1 < int(points.size()) && k < q; ++k)
    if (points[size_t(k)].d == points[size_t(k + 1)].d) {
      coverage.list_ties++;
      if (k + 1 == q) coverage.cut_ties++;
      break;
    }
  struct Cand { int xr[kMax], xi[kMax]; int64_t ur[kMax], ui[kMax]; int64_t cost; bool sat; };
  std::vector<Cand> cands(static_cast<size_t>(q));
  auto metric = [&](int n, int64_t e2) {
    __int128 m = rnd128(__int128(terms.w_m[n]) * e2, terms.w_s[n] + 14);
    return m;
  };
  for (int k = 0; k < q; ++k) {
    Cand& c = cands[size_t(k)];
    c = Cand{};
    c.xr[0] = points[size_t(k)].xr;
    c.xi[0] = points[size_t(k)].xi;
    c.ur[0] = ur;
    c.ui[0] = ui;
    c.cost = 0;
    c.sat = false;
    add(c.cost, c.sat, metric(terms.perm[0], points[size_t(k)].d) - energy(0, ur, ui));
    for (int s = 1; s < count; ++s) {
      int n = terms.perm[s];
      __int128 pr = 0, pi = 0;
      for (int t = 0; t < s; ++t) {
        pr += __int128(terms.feedback[s][t].real()) * c.xr[t] - __int128(terms.feedback[s][t].imag()) * c.xi[t];
        pi += __int128(terms.feedback[s][t].real()) * c.xi[t] + __int128(terms.feedback[s][t].imag()) * c.xr[t];
      }
      int h = 4 - terms.feedback_shift;
      __int128 cr = h >= 0 ? rnd128(pr, h) : pr * (__int128(1) << std::min(-h, 40));
      __int128 ci = h >= 0 ? rnd128(pi, h) : pi * (__int128(1) << std::min(-h, 40));
      __int128 vr = __int128(z[n].real()) - cr, vi = __int128(z[n].imag()) - ci;
      bool hit = false;
      const int64_t far = int64_t(1) << (kZPart + 1);
      int64_t vr64 = vr > far ? far : vr < -far ? -far : int64_t(vr);
      int64_t vi64 = vi > far ? far : vi < -far ? -far : int64_t(vi);
      int u_r = sat(vr64, kZPart, &hit), u_i = sat(vi64, kZPart, &hit);
      int top = (1 << pbits(n)) - 1;
      auto slice = [&](int v) {
        int64_t up = (int64_t(v) + 2 * kZOne - 1) >> (kZFrac + 1);
        int64_t x = 2 * up - 1;
        return int(std::max<int64_t>(-top, std::min<int64_t>(top, x)));
      };
      c.xr[s] = slice(u_r);
      c.xi[s] = slice(u_i);
      c.ur[s] = u_r;
      c.ui[s] = u_i;
      int64_t er = u_r - kZOne * c.xr[s], ei = u_i - kZOne * c.xi[s];
      if (hit) {
        c.sat = true;
        coverage.u_saturated++;
      }
      add(c.cost, c.sat, metric(n, er * er + ei * ei) - energy(s, u_r, u_i));
    }
  }
  for (const Cand& c : cands) *sats += c.sat;
  if (std::getenv("CHASE_COSTS"))
    for (int k = 0; k < q; ++k)
    {
      std::printf("ref cand %d cost %lld sat %d x", k, (long long)cands[size_t(k)].cost,
                  int(cands[size_t(k)].sat));
      for (int t = 0; t < count; ++t) std::printf(" (%d %d)", cands[size_t(k)].xr[t], cands[size_t(k)].xi[t]);
      std::printf(" perm");
      for (int t = 0; t < count; ++t) std::printf(" %d", terms.perm[t]);
      std::printf("\n");
    }
  int best = 0;
  for (int k = 1; k < q; ++k)
    if (cands[size_t(k)].cost < cands[size_t(best)].cost) best = k;
  for (int n = 0; n < count; ++n) {
    int stage = -1;
    for (int s = count - 1; s >= 0; --s)
      if (terms.perm[s] == n) stage = s;
    if (stage < 0 || !mod_bits(terms.code[n])) continue;
    int p = terms.code[n];
    for (int i = 0; i < 2 * p; ++i) {
      int d = i % 2, j = i / 2;
      int64_t least[2] = {0, 0};
      bool found[2] = {false, false};
      for (int k = 0; k < q; ++k) {
        int a = d ? cands[size_t(k)].xi[stage] : cands[size_t(k)].xr[stage];
        int b = bit_of_level(a, p, j);
        if (!found[b] || cands[size_t(k)].cost < least[b]) least[b] = cands[size_t(k)].cost;
        found[b] = true;
      }
      int64_t c0 = least[0], c1 = least[1];
      __int128 value;
      int shift;
      if (found[0] && found[1]) {
        coverage.direct++;
        value = __int128(c1 - c0) * scale;
        shift = 18;
      } else {
        coverage.fallback++;
        const Cand& c = cands[size_t(best)];
        int a = d ? c.xi[stage] : c.xr[stage];
        int64_t v = d ? c.ui[stage] : c.ur[stage];
        int beta = bit_of_level(a, p, j);
        int top = (1 << p) - 1;
        int64_t nearest = -1;
        for (int lv = -top; lv <= top; lv += 2) {
          if (bit_of_level(lv, p, j) == beta) continue;
          int64_t dist = (v - kZOne * lv) * (v - kZOne * lv);
          if (nearest < 0 || dist < nearest) nearest = dist;
        }
        int64_t delta = nearest - (v - kZOne * a) * (v - kZOne * a);
        value = __int128(beta ? -delta : delta) * terms.w_m[n] * scale;
        shift = 32 + terms.w_s[n];
      }
      __int128 r = rnd128(value, shift);
      bool hit = false;
      int64_t r64 = r > 1000 ? 1000 : r < -1000 ? -1000 : int64_t(r);
      llr[n][i] = int8_t(sat(r64, 8, &hit));
      *clips += hit;
    }
  }
}

Expected expect(const Terms& terms, const cint z[kMax], bool erased, uint16_t llr_scale) {
  Expected result;
  result.mode = terms.mode;
  int count = std::min(terms.layers, kLayers);
  bool listed = terms.mode == 1 || terms.mode == 2;
  for (int n = 0; n < kLayers; ++n) {
    bool carry = n < count;
    if (listed && carry) {
      carry = false;
      for (int s = 0; s < count; ++s)
        if (terms.perm[s] == n) carry = true;
    }
    if (carry) {
      result.bits[n] = mod_bits(terms.code[n]);
      result.ue[n] = terms.ue[n];
    }
  }
  if (erased) return result;
  if (!listed) {
    for (int n = 0; n < count; ++n) {
      if (!mod_bits(terms.code[n])) continue;
      ilm::layer_llrs(z[n], terms.code[n], terms.w_m[n], terms.w_s[n], llr_scale, result.llr[n],
                      &result.clips);
    }
    return result;
  }
  // the specification takes a layer count above the configuration's as the configuration's
  if (terms.layers > kLayers) ++coverage.spec_only;
  ilm::OrderResult weights{};
  weights.mode = terms.mode;
  weights.layers = count;
  weights.lmax = kLayers;
  weights.list_size = terms.list_size;
  weights.list_layer = terms.perm[0];
  weights.feedback_shift = terms.feedback_shift;
  for (int s = 0; s < kMax; ++s) {
    weights.perm[s] = terms.perm[s];
    for (int t = 0; t < kMax; ++t) weights.feedback[s][t] = t < s ? terms.feedback[s][t] : cint(0, 0);
  }
  for (int n = 0; n < kMax; ++n) {
    weights.w_m[n] = terms.w_m[n];
    weights.w_s[n] = terms.w_s[n];
  }
  for (int st = 0; st < kMax; ++st) {
    weights.v_m[st] = terms.v_m[st];
    weights.v_sh[st] = terms.v_sh[st];
  }
  ilm::detect_llrs(weights, terms.code, z, false, llr_scale, result.llr, &result.clips,
                   &result.sats);
  ++coverage.model_vectors;
  if (count == kLayers) ++coverage.every_stage;

  // the specification's own reading, kept as a cross-check of the model
  Expected check;
  spec_detect(terms, z, llr_scale, check.llr, &check.clips, &check.sats);
  bool same = check.clips == result.clips && check.sats == result.sats;
  for (int n = 0; n < kMax; ++n)
    for (int i = 0; i < 8; ++i) same = same && check.llr[n][i] == result.llr[n][i];
  if (!same) ++coverage.model_differs;
  return result;
}

// random terms and vectors

struct Random {
  std::mt19937_64 engine;
  explicit Random(uint64_t seed) : engine(seed) {}
  int range(int low, int high) {
    return std::uniform_int_distribution<int>(low, high)(engine);
  }
  bool chance(double p) { return std::uniform_real_distribution<double>(0, 1)(engine) < p; }
};

Terms random_terms(Random& random, int forced_mode, bool energy) {
  Terms terms;
  int pick = random.range(0, 9);
  terms.mode = forced_mode >= 0 ? forced_mode : (pick < 2 ? 0 : pick < 5 ? 1 : 2);
  if (forced_mode < 0 && random.chance(0.03)) terms.mode = 3;
  if (const char* mode = std::getenv("CHASE_MODE")) terms.mode = std::atoi(mode);
  terms.layers = random.range(1, kLayers);
  if (energy && random.chance(0.05)) terms.layers = random.range(kLayers, (1 << kLayerCntW) - 1);
  terms.list_size = random.chance(0.1) ? random.range(0, 15) : random.range(1, 8);
  std::vector<int> order(kLayers);
  for (int n = 0; n < kLayers; ++n) order[n] = n;
  std::shuffle(order.begin(), order.end(), random.engine);
  int live = std::min(terms.layers, kLayers);
  for (int s = 0; s < kDraw; ++s)
    terms.perm[s] = s < live ? order[s] : random.range(0, (1 << kLayerW) - 1);
  terms.feedback_shift = random.chance(0.05) ? random.range(-128, 127) : random.range(-3, 8);
  bool wide = random.chance(0.25);
  for (int s = 0; s < kDraw; ++s) {
    for (int t = 0; t < kDraw; ++t) {
      int limit = wide ? (1 << 17) - 1 : random.range(0, 16384);
      terms.feedback[s][t] = {random.range(-limit - 1, limit), random.range(-limit - 1, limit)};
    }
  }
  for (int n = 0; n < kDraw; ++n) {
    terms.code[n] = random.chance(0.04) ? 0 : random.range(1, 4);
    terms.w_m[n] = uint16_t(random.range(0, 65535));
    terms.w_s[n] = random.chance(0.05) ? random.range(0, 63) : random.range(10, 26);
    terms.ue[n] = random.range(0, 15);
    terms.v_m[n] = energy ? uint16_t(random.range(0, 65535)) : 0;
    terms.v_sh[n] = random.chance(0.05) ? random.range(0, 63) : random.range(14, 30);
  }
  return terms;
}

// one part of a combiner output: anywhere, on a level, on a decision boundary, or past the edge
int random_part(Random& random) {
  switch (random.range(0, 5)) {
    case 0:
      return random.range(-(1 << (kZPart - 1)), (1 << (kZPart - 1)) - 1);
    case 1:
      return int(kZOne) * (2 * random.range(-8, 7) + 1);
    case 2:
      return 2 * int(kZOne) * random.range(-8, 8);
    case 3:
      return (random.chance(0.5) ? 1 : -1) * random.range(15 * int(kZOne), (1 << (kZPart - 1)) - 1);
    default:
      return random.range(-72000, 72000);
  }
}

// weight store model: one request at a time, granted after a delay

struct Store {
  std::vector<Terms> groups;
  int wait_low = 0;
  int wait_high = 0;
  bool gaps = false;
  int wait = -1;
  int group = 0;
  int region = 0;
  int word = 0;
  int words = 0;
  bool streaming = false;

  // shared port: the combiner's group loads compete with the detector's, round robin
  bool shared = false;
  int port_left = 0;
  bool port_detector = false;
  bool detector_last = false;
  std::deque<int> combiner_queue;
  std::deque<int> combiner_loaded;
  int combiner_group = -1;
  bool combiner_busy = false;
  bool combiner_record = false;
  bool combiner_record_ready = false;
  long combiner_record_at = -1;
  long combiner_done_at = -1;
  struct Arrival {
    long when;
    int group;
    int region;
    int word;
    bool last;
  };
  std::deque<Arrival> arriving;
};

struct Slot {
  std::vector<int> sequence;
  std::vector<Terms> terms;
};

class Bench {
 public:
  Bench(uint64_t seed) : random_(seed), top_(new Vilm_chase_tb) {}

  ~Bench() {
#if VM_COVERAGE
    if (const char* file = std::getenv("ILM_COVERAGE_DAT"))
      Verilated::threadContextp()->coveragep()->write(file);
#endif
  }

  int failures = 0;
  long checked = 0;

  void reset() {
    top_->swap = 0;
    top_->prefetch_valid = 0;
    top_->prefetch_group = 0;
    top_->ws_req_ready = 0;
    top_->ws_rsp_valid = 0;
    top_->ws_rsp_last = 0;
    top_->in_valid = 0;
    top_->llr_scale = 256;
    top_->rst_n = 0;
    top_->clk = 0;
    top_->eval();
    for (int i = 0; i < 4; ++i) tick();
    top_->rst_n = 1;
    tick();
  }

  void tick() {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
    sample();
    top_->clk = 0;
    top_->eval();
    ++cycle_;
    if (Verilated::gotFinish()) {
      std::printf("  error: simulation stopped on an assertion at cycle %ld\n", cycle_);
      failures++;
      std::exit(1);
    }
  }

  // one slot: groups in sequence, twelve vectors each
  void run_slot(const Slot& slot, bool line_rate, int wait_low, int wait_high,
                double* interval, long* blocked, long stop_after = -1) {
    store_.groups = slot.terms;
    store_.wait_low = wait_low;
    store_.wait_high = wait_high;
    store_.gaps = !line_rate;
    store_.shared = line_rate && kSharedPort;
    store_.combiner_queue.clear();
    store_.combiner_loaded.clear();
    store_.arriving.clear();
    store_.combiner_busy = false;
    store_.combiner_record_ready = false;
    store_.combiner_record_at = -1;
    store_.combiner_done_at = -1;
    store_.port_left = 0;
    if (line_rate && !slot.sequence.empty()) combiner_want(slot.sequence[0]);
    llr_scale_ = line_rate ? 1024 : uint16_t(random_.chance(0.2) ? random_.range(1, 4095)
                                                                 : random_.range(128, 2048));
    top_->llr_scale = llr_scale_;

    struct Pending {
      int group;
      int next;
      bool first;
      bool erased;
      cint z[kMax];
    };
    std::deque<Pending> vectors;
    for (size_t g = 0; g < slot.sequence.size(); ++g) {
      for (int v = 0; v < kVectorsPerGroup; ++v) {
        Pending p;
        p.group = slot.sequence[g];
        p.next = g + 1 < slot.sequence.size() ? slot.sequence[g + 1] : -1;
        p.first = v == 0;
        p.erased = !line_rate && random_.chance(0.03);
        for (int n = 0; n < kDraw; ++n) p.z[n] = {random_part(random_), random_part(random_)};
        vectors.push_back(p);
      }
    }

    long first_admit = -1;
    long last_admit = -1;
    long admitted = 0;
    long stalls = 0;
    int gap = 0;
    long idle = 0;
    bool prefetching = true;
    while ((!vectors.empty() || !expected_.empty()) && admitted != stop_after) {
      top_->swap = 0;
      top_->prefetch_valid = prefetching && !slot.sequence.empty();
      top_->prefetch_group = slot.sequence.empty() ? 0 : uint32_t(slot.sequence[0]);
      top_->in_valid = 0;
      drive_store();

      bool ready = gap == 0 && !vectors.empty();
      if (ready && !line_rate && random_.chance(0.2)) ready = false;
      if (ready) {
        const Pending& p = vectors.front();
        bool cached = (top_->cache_valid & 1 && int(top_->cache_group_0) == p.group) ||
                      (top_->cache_valid & 2 && int(top_->cache_group_1) == p.group);
        bool combiner = !store_.shared ||
                        std::find(store_.combiner_loaded.begin(), store_.combiner_loaded.end(),
                                  p.group) != store_.combiner_loaded.end();
        if (!p.first || (cached && combiner)) {
          if (store_.shared && p.first && p.next >= 0) combiner_want(p.next);
          // ilm_io ends its prefetch before the first vector, and the refill rule of the cache
          // takes a prefetch beside a vector as the last request
          top_->prefetch_valid = 0;
          top_->in_valid = 1;
          top_->in_group = uint32_t(p.group);
          top_->in_next_valid = p.next >= 0;
          top_->in_next_group = uint32_t(p.next < 0 ? 0 : p.next);
          top_->in_first = p.first;
          top_->in_erased = p.erased;
          top_->in_sc = uint32_t(sequence_number_ & 0xfff);
          for (int n = 0; n < kLayers; ++n) {
            put_bits(top_->in_z.data(), 2 * kZPart * n, kZPart, uint64_t(int64_t(p.z[n].real())));
            put_bits(top_->in_z.data(), 2 * kZPart * n + kZPart, kZPart, uint64_t(int64_t(p.z[n].imag())));
          }
          Expected e = expect(slot.terms[p.group], p.z, p.erased, llr_scale_);
          if (std::getenv("CHASE_TRACE") && sequence_number_ < 2) {
            const Terms& t = slot.terms[p.group];
            std::printf("vector %d mode %d layers %d list %d shift %d scale %d\n", sequence_number_,
                        t.mode, t.layers, t.list_size, t.feedback_shift, llr_scale_);
            for (int n = 0; n < kLayers; ++n)
              std::printf("  perm[%d]=%d code[%d]=%d w %d/%d z %d %d\n", n, t.perm[n], n, t.code[n],
                          t.w_m[n], t.w_s[n], p.z[n].real(), p.z[n].imag());
          }
          e.sc = sequence_number_ & 0xfff;
          e.group = p.group;
          expected_.push_back(e);
          ++sequence_number_;
          prefetching = false;
          if (first_admit < 0) first_admit = cycle_;
          last_admit = cycle_;
          ++admitted;
          vectors.pop_front();
          gap = 3;
          idle = 0;
        } else if (first_admit >= 0) {
          ++stalls;
        }
      } else if (gap > 0) {
        --gap;
      }
      tick();
      if (++idle > kWatchdogCycles) {
        std::printf("  error: no progress for %d cycles (%zu vectors left, %zu results due)\n",
                    kWatchdogCycles, vectors.size(), expected_.size());
        failures++;
        return;
      }
    }
    top_->in_valid = 0;
    if (admitted == stop_after) return;
    for (int i = 0; i < 8; ++i) tick();
    if (interval && admitted > 1)
      *interval = double(last_admit - first_admit) / double(admitted - 1);
    if (blocked) *blocked = stalls;
  }

  // reset in the middle of traffic: whatever is in flight is lost, and counting starts again
  void reset_midway() {
    top_->in_valid = 0;
    top_->swap = 0;
    top_->prefetch_valid = 0;
    top_->ws_req_ready = 0;
    top_->ws_rsp_valid = 0;
    top_->ws_rsp_last = 0;
    top_->rst_n = 0;
    for (int i = 0; i < 3; ++i) tick();
    top_->rst_n = 1;
    expected_.clear();
    store_.streaming = false;
    store_.wait = -1;
    store_.port_left = 0;
    clip_seen_ = clip_expected_ = 0;
    sat_seen_ = sat_expected_ = 0;
  }

  void swap() {
    top_->swap = 1;
    top_->prefetch_valid = 0;
    top_->in_valid = 0;
    drive_store();
    tick();
    top_->swap = 0;
    store_.streaming = false;
    store_.wait = -1;
    store_.port_left = 0;
  }

  bool check_totals() {
    bool ok = clip_seen_ == clip_expected_ && sat_seen_ == sat_expected_;
    if (!ok)
      std::printf("  error: LLR_CLIP %ld expected %ld, DETECT_SAT %ld expected %ld\n", clip_seen_,
                  clip_expected_, sat_seen_, sat_expected_);
    return ok;
  }

  long clip_expected_ = 0;
  long sat_expected_ = 0;
  long clip_seen_ = 0;
  long sat_seen_ = 0;
  Random random_;

 private:
  void combiner_want(int group) {
    auto& q = store_.combiner_queue;
    auto& l = store_.combiner_loaded;
    if (std::find(q.begin(), q.end(), group) != q.end()) return;
    if (std::find(l.begin(), l.end(), group) != l.end()) return;
    q.push_back(group);
  }

  // one word per cycle on the port, read two cycles before it arrives; a new stream is granted in
  // the cycle the previous one issues its last word, round robin; the combiner asks for its filter
  // words and, once they have all arrived, for its record words
  void drive_shared() {
    top_->ws_req_ready = 0;
    top_->ws_rsp_valid = 0;
    top_->ws_rsp_last = 0;

    // arriving detector words
    if (!store_.arriving.empty() && store_.arriving.front().when <= cycle_) {
      const Store::Arrival& a = store_.arriving.front();
      const Terms& terms = store_.groups[a.group];
      Word288 word = a.region == kRegionFeedback ? feedback_word(terms, a.word)
                                                 : record_word(terms, a.word);
      top_->ws_rsp_valid = 1;
      top_->ws_rsp_group = uint32_t(a.group);
      top_->ws_rsp_word = uint32_t(a.word);
      for (int i = 0; i < kDataWords; ++i) top_->ws_rsp_data[i] = word[i];
      top_->ws_rsp_last = a.last;
      store_.arriving.pop_front();
    }
    if (store_.combiner_record_at >= 0 && store_.combiner_record_at <= cycle_) {
      store_.combiner_record_at = -1;
      store_.combiner_record_ready = true;
    }
    if (store_.combiner_done_at >= 0 && store_.combiner_done_at <= cycle_) {
      store_.combiner_done_at = -1;
      store_.combiner_loaded.push_back(store_.combiner_group);
      if (store_.combiner_loaded.size() > 2) store_.combiner_loaded.pop_front();
    }

    // the word read this cycle
    bool ending = store_.port_left == 1;
    if (store_.port_left > 0) {
      --store_.port_left;
      if (store_.port_detector) {
        store_.arriving.push_back({cycle_ + 2, store_.group, store_.region, store_.word,
                                   store_.word + 1 == store_.words});
        ++store_.word;
      } else if (store_.port_left == 0) {
        if (store_.combiner_record)
          store_.combiner_done_at = cycle_ + 2;
        else
          store_.combiner_record_at = cycle_ + 3;
      }
    }
    if (store_.port_left > 0 && !ending) return;

    // the next stream
    bool detector = top_->ws_req_valid;
    bool combiner = store_.combiner_record_ready ||
                    (!store_.combiner_busy && !store_.combiner_queue.empty());
    if (detector && combiner) detector = !store_.detector_last;
    if (detector) {
      top_->ws_req_ready = 1;
      store_.group = int(top_->ws_req_group);
      store_.region = int(top_->ws_req_region);
      store_.word = 0;
      store_.words = store_.region == kRegionFeedback ? kFeedbackWords : kRecordWords;
      store_.port_left = store_.words;
      store_.port_detector = true;
      store_.detector_last = true;
    } else if (combiner) {
      if (store_.combiner_record_ready) {
        store_.combiner_record_ready = false;
        store_.combiner_record = true;
        store_.port_left = 2;
        store_.combiner_busy = false;
      } else {
        store_.combiner_group = store_.combiner_queue.front();
        store_.combiner_queue.pop_front();
        store_.combiner_record = false;
        store_.combiner_busy = true;
        store_.port_left = kCombinerWords - 2;
      }
      store_.port_detector = false;
      store_.detector_last = false;
    }
  }

  void drive_store() {
    if (store_.shared) {
      drive_shared();
      return;
    }
    top_->ws_req_ready = 0;
    top_->ws_rsp_valid = 0;
    top_->ws_rsp_last = 0;
    if (store_.streaming) {
      if (!store_.gaps || !random_.chance(0.25)) {
        const Terms& terms = store_.groups[store_.group];
        Word288 word = store_.region == kRegionFeedback ? feedback_word(terms, store_.word)
                                                        : record_word(terms, store_.word);
        top_->ws_rsp_valid = 1;
        if (std::getenv("CHASE_TRACE"))
          std::printf("cycle %ld word %d of group %d\n", cycle_, store_.word, store_.group);
        top_->ws_rsp_group = uint32_t(store_.group);
        top_->ws_rsp_word = uint32_t(store_.word);
        for (int i = 0; i < kDataWords; ++i) top_->ws_rsp_data[i] = word[i];
        top_->ws_rsp_last = store_.word + 1 == store_.words;
        if (++store_.word == store_.words) store_.streaming = false;
      }
      return;
    }
    if (!top_->ws_req_valid) {
      store_.wait = -1;
      return;
    }
    if (store_.wait < 0) store_.wait = random_.range(store_.wait_low, store_.wait_high);
    if (store_.wait > 0) {
      --store_.wait;
      return;
    }
    top_->ws_req_ready = 1;
    if (std::getenv("CHASE_TRACE"))
      std::printf("cycle %ld grant group %d region %d\n", cycle_, int(top_->ws_req_group),
                  int(top_->ws_req_region));
    store_.wait = -1;
    store_.group = int(top_->ws_req_group);
    store_.region = int(top_->ws_req_region);
    store_.word = 0;
    store_.words = store_.region == kRegionFeedback ? kFeedbackWords : kRecordWords;
    if (store_.region != kRegionFeedback && store_.region != kRegionRecord) {
      std::printf("  error: request for region %d\n", store_.region);
      failures++;
    }
    store_.streaming = true;
  }

  void sample() {
    clip_seen_ += long(top_->clip_inc);
    sat_seen_ += long(top_->sat_inc);
    if (!top_->out_valid) return;
    if (expected_.empty()) {
      std::printf("  error: result with none due at cycle %ld\n", cycle_);
      failures++;
      return;
    }
    Expected e = expected_.front();
    expected_.pop_front();
    clip_expected_ += e.clips;
    sat_expected_ += e.sats;
    ++checked;
    int mismatches = 0;
    if (int(top_->out_sc) != e.sc || int(top_->out_group) != e.group) {
      std::printf("  error: vector %d of group %d came out as %d of group %d\n", e.sc, e.group,
                  int(top_->out_sc), int(top_->out_group));
      ++mismatches;
    }
    for (int n = 0; n < kLayers; ++n) {
      int bits = int((uint64_t(top_->out_bits) >> (4 * n)) & 15u);
      int ue = int((uint64_t(top_->out_ue) >> (4 * n)) & 15u);
      if (bits != e.bits[n] || ue != e.ue[n]) {
        if (mismatches++ < 4)
          std::printf("  error: vector %d layer %d bits %d ue %d, expected %d and %d\n", e.sc, n,
                      bits, ue, e.bits[n], e.ue[n]);
      }
      for (int i = 0; i < 8; ++i) {
        int seen = int(sign_extend(get_bits(top_->out_llr.data(), 64 * n + 8 * i, 8), 8));
        if (seen != e.llr[n][i] && mismatches++ < 4)
          std::printf("  error: vector %d group %d mode %d layer %d bit %d LLR %d, expected %d\n",
                      e.sc, e.group, e.mode, n, i, seen, int(e.llr[n][i]));
      }
    }
    if (mismatches) failures++;
  }

  std::unique_ptr<Vilm_chase_tb> top_;
  Store store_;
  std::deque<Expected> expected_;
  long cycle_ = 0;
  int sequence_number_ = 0;
  uint16_t llr_scale_ = 256;
};

Slot random_slot(Random& random, int groups, int distinct, int forced_mode, bool energy) {
  Slot slot;
  int pool = std::max(distinct, 2);
  for (int g = 0; g < 273; ++g) slot.terms.push_back(random_terms(random, forced_mode, energy));
  std::vector<int> ids;
  for (int i = 0; i < pool; ++i) ids.push_back(random.range(0, 272));
  int previous = -1;
  for (int g = 0; g < groups; ++g) {
    int id = ids[size_t(random.range(0, pool - 1))];
    if (id == previous) id = (id + 1) % 273;
    slot.sequence.push_back(id);
    previous = id;
  }
  return slot;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  for (int i = 1; i < argc; ++i) {
    std::string arg = argv[i];
    if (arg.rfind("--seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 7, nullptr, 10);
  }
  Bench bench(seed);
  bench.reset();
  int passed = 0;
  int failed = 0;

  auto report = [&](const std::string& name, int before) {
    if (bench.failures == before) {
      std::printf("PASS %s\n", name.c_str());
      ++passed;
    } else {
      std::printf("FAIL %s\n", name.c_str());
      ++failed;
    }
  };

  // random slots: every mode, layer count, modulation mix and list size, with swaps between them
  for (int slot = 0; slot < 40; ++slot) {
    int before = bench.failures;
    // odd slots store energy weights
    Slot s = random_slot(bench.random_, 12, 2 + slot % 8, -1, slot % 2 == 1);
    bench.run_slot(s, false, 0, 40, nullptr, nullptr);
    bench.swap();
    report(std::string(kConfigName) + " random slot " + std::to_string(slot), before);
  }

  // reset with vectors and a fill in flight, then a new slot from the first cycle after reset
  {
    int before = bench.failures;
    Slot first = random_slot(bench.random_, 12, 6, 2, true);
    bench.run_slot(first, false, 0, 40, nullptr, nullptr, 40);
    bench.reset_midway();
    Slot second = random_slot(bench.random_, 12, 6, -1, true);
    bench.run_slot(second, false, 0, 40, nullptr, nullptr);
    bench.swap();
    if (!bench.check_totals()) bench.failures++;
    report(std::string(kConfigName) + " reset in traffic", before);
  }

  // alternating two groups, so a marker returns to a group already held
  {
    int before = bench.failures;
    Slot s = random_slot(bench.random_, 10, 2, 2, true);
    bench.run_slot(s, false, 0, 40, nullptr, nullptr);
    bench.swap();
    report(std::string(kConfigName) + " two alternating groups", before);
  }

  // line rate with per-PRB groups and a slow store port
  {
    int before = bench.failures;
    Slot s = random_slot(bench.random_, 24, 24, 2, true);
    double interval = 0;
    long blocked = 0;
    int wait = kSharedPort ? 30 : 0;
    bench.run_slot(s, true, wait, wait, &interval, &blocked);
    bench.swap();
    std::printf("figure %s vector interval %.3f cycles, %ld cycles of admission wait, group change "
                "every %d cycles\n",
                kConfigName, interval, blocked, kVectorsPerGroup * 4);
    if (interval > 4.0 || blocked != 0) {
      std::printf("  error: the specification's one vector per 4 cycles is not met\n");
      bench.failures++;
    }
    report(std::string(kConfigName) + " line rate", before);
  }

  {
    int before = bench.failures;
    if (!bench.check_totals()) bench.failures++;
    report(std::string(kConfigName) + " saturation counts", before);
  }
  std::printf("%ld vectors checked\n", bench.checked);
  std::printf("coverage: %ld LLRs from two list costs, %ld from the fallback, %ld lists with equal "
              "distances, %ld with a tie at the list end, %ld u saturations, %ld cost clamps\n",
              coverage.direct, coverage.fallback, coverage.list_ties, coverage.cut_ties,
              coverage.u_saturated, coverage.cost_clamped);
  std::printf("coverage: %ld list vectors checked against the model's detect_llrs, %ld of them "
              "read differently by the specification's own reading in this bench, %ld with a "
              "layer count above the configuration's, taken as the configuration's\n",
              coverage.model_vectors, coverage.model_differs, coverage.spec_only);
  std::printf("coverage: %ld list vectors with all %d stages live\n", coverage.every_stage, kLayers);
  if (coverage.every_stage == 0) {
    std::printf("FAIL %s every stage: no list vector used all %d stages\n", kConfigName, kLayers);
    ++failed;
  }
  std::printf("coverage: list sizes");
  for (int q = 1; q <= 8; ++q) std::printf(" %d:%ld", q, coverage.lists[q]);
  std::printf("\n");
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
