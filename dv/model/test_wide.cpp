#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>

#include "ilm_downlink.h"
#include "ilm_fixed.h"
#include "test_support.h"

using namespace ilm;
using namespace ilm::test;

namespace {

struct QrCase {
  QrJobIn in;
  std::vector<cdouble> h;
};

void set_level(QrJobIn& in, double level) {
  int exponent = int(std::ceil(std::log2(level))) - 15;
  in.sigma_exp = exponent & 0x3f;
  in.sigma_mant = uint16_t(std::min(65535.0, std::round(std::ldexp(level, -exponent))));
}

// one group of PRBs with the same channel at different block exponents
QrCase qr_case(const Config& cfg, int layers, int prbs, double sigma_over_hmax, double phi, Rng& rng) {
  std::vector<cdouble> h = phi > 0 ? uplink_channel(cfg.ports, layers, Correlation{phi, 0.5, 10.0}, rng)
                                   : uncorrelated_channel(cfg.ports, layers, rng);
  double scale = std::ldexp(1.0, rng.uniform(-4, 12));
  for (cdouble& v : h) v *= scale;
  QrCase c;
  c.in.cfg = cfg;
  c.in.layers = layers;
  for (int n = 0; n < prbs; ++n) {
    QuantizedPrb q = quantize_channel(h, rng.uniform(0, 3));
    c.in.prbs.push_back(QrPrb{false, q.exponent, q.h});
  }
  c.h = group_average(c.in);
  double hmax = 0;
  for (cdouble v : c.h) hmax = std::max({hmax, std::abs(v.real()), std::abs(v.imag())});
  set_level(c.in, hmax * sigma_over_hmax);
  return c;
}

struct QrCheck {
  double orthogonality = 0;  // |Q^H Q - I| over its bound
  double residual = 0;       // |A Pi - Q R|
  bool diagonal_ok = true;
};

// The bound on |Q^H Q - I| is 2^-17 + c / r_min, with c = 2^-18 up to 8 layers and 2^-17 at 16.
double r_term(const Config& cfg) { return std::ldexp(1.0, cfg.layers > 8 ? -17 : -18); }

// the accuracy rules of the QR lane on the normalized matrix
QrCheck check_qr(const QrCase& c, const QrResult& qr) {
  QrCheck out;
  int ports = c.in.cfg.ports;
  int layers = c.in.layers;
  double sigma_hat = std::ldexp(double(qr.sigma), -23);
  std::vector<std::vector<cdouble>> r(layers, std::vector<cdouble>(layers));
  double r_min = 1e300;
  for (int k = 0; k < layers; ++k) {
    for (int m = 0; m < layers; ++m) r[k][m] = std::ldexp(1.0, -19) * cdouble(qr.r[k][m].real(), qr.r[k][m].imag());
    if (qr.r[k][k].imag() != 0 || qr.r[k][k].real() <= 0) out.diagonal_ok = false;
    r_min = std::min(r_min, r[k][k].real());
  }
  std::vector<std::vector<cdouble>> inverse(layers, std::vector<cdouble>(layers));
  for (int j = 0; j < layers; ++j) {
    inverse[j][j] = 1.0 / r[j][j];
    for (int i = j - 1; i >= 0; --i) {
      cdouble acc = 0;
      for (int m = i + 1; m <= j; ++m) acc += r[i][m] * inverse[m][j];
      inverse[i][j] = -acc / r[i][i];
    }
  }

  // Q = [Q1; s Pi R^-1]
  std::vector<std::vector<cdouble>> q(ports + layers, std::vector<cdouble>(layers));
  for (int i = 0; i < ports; ++i)
    for (int k = 0; k < layers; ++k) q[i][k] = std::ldexp(1.0, -23) * cdouble(qr.q1[i][k].real(), qr.q1[i][k].imag());
  for (int m = 0; m < layers; ++m)
    for (int k = 0; k < layers; ++k) q[ports + qr.perm[m]][k] = sigma_hat * inverse[m][k];
  double bound = std::ldexp(1.0, -17) + r_term(c.in.cfg) / r_min;
  for (int a = 0; a < layers; ++a)
    for (int b = 0; b < layers; ++b) {
      cdouble acc = 0;
      for (int i = 0; i < ports + layers; ++i) acc += std::conj(q[i][a]) * q[i][b];
      out.orthogonality = std::max(out.orthogonality, std::abs(acc - (a == b ? 1.0 : 0.0)) / bound);
    }
  double scale = std::ldexp(1.0, -qr.exponent);
  for (int m = 0; m < layers; ++m)
    for (int i = 0; i < ports; ++i) {
      cdouble a = c.h[size_t(qr.perm[m]) * ports + i] * scale;
      cdouble product = 0;
      for (int k = 0; k <= m; ++k) product += q[i][k] * r[k][m];
      out.residual = std::max(out.residual, std::abs(a - product));
    }
  return out;
}

// 40 x 8 jobs from a seeded draw whose last job (8 layers, sigma at 2^-8 of the largest
// estimate, 5 degrees) exceeds the stated bound by about a quarter
void test_qr_bound_ref() {
  Config cfg = cfg_ref();
  Rng rng(5);
  double worst = 0;
  int jobs = 0;
  for (int trial = 0; trial < 344; ++trial) {
    int layers = trial % 3 ? cfg.layers : rng.uniform(1, cfg.layers);
    double ratio = std::ldexp(1.0, -8 + rng.uniform(0, 12));
    double phi = rng.uniform(0, 2) ? 4.0 + rng.uniform(0, 26) : 0.0;
    QrCase c = qr_case(cfg, layers, 1 << rng.uniform(0, 2), ratio, phi, rng);
    if (trial % 10 == 7 && layers >= 2) {
      for (int i = 0; i < cfg.ports; ++i) c.in.prbs[0].h[size_t(cfg.ports) + i] = c.in.prbs[0].h[i];
      c.in.prbs.resize(1);
      c.h = group_average(c.in);
    }
    QrCheck check = check_qr(c, qr_job(c.in));
    worst = std::max(worst, check.orthogonality);
    ++jobs;
  }
  std::printf("  %d jobs: |Q^H Q - I| at %.3f of its bound\n", jobs, worst);
  ILM_CHECK(worst <= 1.0);
}

// 80 x 16 extended matrices across the noise range, with two identical users among them
void test_qr_wide() {
  Config cfg = cfg_wide();
  Rng rng(111);
  QrCheck worst;
  int jobs = 0;
  for (int trial = 0; trial < 96; ++trial) {
    int layers = trial < 48 ? 16 : 1 + trial % 16;
    double ratio = std::ldexp(1.0, -8 + trial % 13);
    QrCase c = qr_case(cfg, layers, 1 << (trial % 3), ratio, trial % 2 ? 4.0 + trial % 7 : 0.0, rng);
    if (trial % 12 == 5 && layers >= 2) {
      for (int i = 0; i < cfg.ports; ++i) c.in.prbs[0].h[size_t(cfg.ports) + i] = c.in.prbs[0].h[i];
      c.in.prbs.resize(1);
      c.h = group_average(c.in);
    }
    QrResult qr = qr_job(c.in);
    QrCheck check = check_qr(c, qr);
    ILM_CHECK(check.diagonal_ok);
    ILM_CHECK(qr.saturations == 0);
    worst.orthogonality = std::max(worst.orthogonality, check.orthogonality);
    worst.residual = std::max(worst.residual, check.residual);
    for (int k = layers; k < kMaxLayers; ++k) ILM_CHECK(qr.perm[k] == 0 && qr.inv_r_mant[k] == 0);
    ++jobs;
  }
  std::printf("  %d jobs: |Q^H Q - I| at %.3f of its bound, |A Pi - Q R| %.3g (bound %.3g)\n", jobs,
              worst.orthogonality, worst.residual, std::ldexp(1.0, -17));
  ILM_CHECK(worst.orthogonality <= 1.0);
  ILM_CHECK(worst.residual <= std::ldexp(1.0, -17));
}

void random_codes(int* codes, int layers, Rng& rng) {
  for (int k = 0; k < kMaxLayers; ++k) codes[k] = k < layers ? rng.uniform(1, 4) : 0;
}

// bit-accurate weights of every mode against float64 at 64 ports and up to 16 layers
void test_order_wide() {
  Config cfg = cfg_wide();
  Rng rng(112);
  OrderAccuracy accuracy;
  for (int n = 0; n < 90; ++n) {
    int layers = n % 2 == 0 ? 16 : rng.uniform(1, 16);
    int mode = n % 3;
    int list = mode == 2 ? rng.uniform(1, 8) : 1;
    int codes[kMaxLayers];
    random_codes(codes, layers, rng);
    double phi = rng.uniform(0, 1) ? 4.0 + rng.uniform(0, 16) : 0.0;
    QrCase c = qr_case(cfg, layers, 1, std::ldexp(1.0, -rng.uniform(1, 6)), phi, rng);
    QrResult qr = qr_job(c.in);
    QrFloat qf = qr_job_float(c.in);
    OrderTrace trace;
    OrderResult fixed = order_job(qr, cfg.ports, layers, codes, mode, list, &trace);
    OrderFloat ref = order_float(qf, codes, mode, list);
    ILM_CHECK(fixed.saturations == 0);

    // every stage takes a distinct natural layer
    std::vector<bool> seen(layers, false);
    for (int s = 0; s < layers; ++s)
      if (fixed.perm[s] >= 0 && fixed.perm[s] < layers) seen[fixed.perm[s]] = true;
    ILM_CHECK(std::all_of(seen.begin(), seen.end(), [](bool b) { return b; }));

    // a Chase list scores one candidate per layer
    if (mode == 2 && list >= 2 && layers == 16) {
      ILM_CHECK(trace.psi_valid && trace.first >= 0 && trace.first < 16);
      for (int k = 0; k < 16; ++k) ILM_CHECK(trace.metric[k] > 0);
      ILM_CHECK(trace.metric[trace.first] == *std::min_element(trace.metric, trace.metric + 16));
    }
    if (mode == 2 && list == 1) {
      OrderResult df = order_job(qr, cfg.ports, layers, codes, 1, 1);
      ILM_CHECK(df.filter == fixed.filter && df.filter_shift == fixed.filter_shift);
      for (int s = 0; s < kMaxLayers; ++s) {
        ILM_CHECK(df.perm[s] == fixed.perm[s] && df.w_m[s] == fixed.w_m[s]);
        for (int t = 0; t < kMaxLayers; ++t) ILM_CHECK(df.feedback[s][t] == fixed.feedback[s][t]);
      }
    }

    accuracy.add(cfg, layers, mode, fixed, ref, qf);
  }
  accuracy.check();
}

// the 16-stage list detector: clipped trace LLRs, one candidate as decision feedback, erasure
void test_detect_wide() {
  Config cfg = cfg_wide();
  Rng rng(113);
  int mismatches = 0;
  int vectors = 0;
  for (int n = 0; n < 24; ++n) {
    int layers = n % 2 ? 16 : rng.uniform(9, 15);
    int codes[kMaxLayers];
    random_codes(codes, layers, rng);
    std::vector<cdouble> h = uplink_channel(cfg.ports, layers, Correlation{4.0, 0.5, 30.0}, rng);
    for (cdouble& v : h) v *= 1200.0 / std::sqrt(double(layers));
    QrJobIn in{cfg, layers, {}, 0, 0};
    QuantizedPrb q = quantize_channel(h, 1);
    in.prbs.push_back(QrPrb{false, q.exponent, q.h});
    in.sigma_mant = uint16_t(rng.uniform(2000, 30000));
    in.sigma_exp = 0x3f & -rng.uniform(3, 7);
    QrResult qr = qr_job(in);
    int list_size = rng.uniform(1, 8);
    OrderResult chase = order_job(qr, cfg.ports, layers, codes, 2, list_size);
    OrderResult df = order_job(qr, cfg.ports, layers, codes, 1, 1);
    std::vector<cdouble> average = group_average(in);
    for (int v = 0; v < 10; ++v) {
      std::vector<cdouble> x(layers);
      for (int k = 0; k < layers; ++k) x[k] = qam_symbols(codes[k], 1, rng).value[0];
      std::vector<cint> y = receive(average, cfg.ports, layers, x, sigma_value(in.sigma_mant, in.sigma_exp), rng, nullptr);
      Lanes<cint> z = combine(chase.filter, chase.filter_shift, layers, cfg.ports, y.data(), nullptr);
      uint16_t scale = uint16_t(rng.uniform(16, 4095));
      int8_t llr[kMaxLayers][8];
      int clips = 0;
      int sats = 0;
      detect_llrs(chase, codes, z.data(), false, scale, llr, &clips, &sats);
      DetectTrace trace;
      detect_trace(chase, codes, z.data(), scale, &trace);
      int expected_clips = 0;
      for (int k = 0; k < layers; ++k)
        for (int i = 0; i < mod_bits(codes[k]); ++i) {
          double clipped = std::clamp(trace.llr[k][i], -128.0, 127.0);
          expected_clips += clipped != trace.llr[k][i];
          mismatches += llr[k][i] != int8_t(clipped);
        }
      ILM_CHECK(clips == expected_clips);
      ILM_CHECK(trace.candidates == std::min(list_size, 1 << (2 * mod_bits(codes[chase.perm[0]]) / 2)));

      if (list_size == 1) {
        Lanes<cint> z_df = combine(df.filter, df.filter_shift, layers, cfg.ports, y.data(), nullptr);
        int8_t llr_df[kMaxLayers][8];
        detect_llrs(df, codes, z_df.data(), false, scale, llr_df, nullptr, nullptr);
        for (int k = 0; k < kMaxLayers; ++k)
          for (int i = 0; i < 8; ++i) ILM_CHECK(llr_df[k][i] == llr[k][i]);
      }
      int8_t erased[kMaxLayers][8];
      clips = 0;
      detect_llrs(chase, codes, z.data(), true, scale, erased, &clips, &sats);
      for (int k = 0; k < kMaxLayers; ++k)
        for (int i = 0; i < 8; ++i) ILM_CHECK(erased[k][i] == 0);
      ILM_CHECK(clips == 0);
      ++vectors;
    }
  }
  std::printf("  %d vectors of 9 to 16 layers\n", vectors);
  ILM_CHECK(mismatches == 0);
}

Page base_page(uint32_t symbol_map) {
  Page page;
  page.cfg.symbol_map = symbol_map;
  page.cfg.sigma_mant = 40;
  return page;
}

uint32_t ul_map(const std::vector<int>& symbols) {
  uint32_t map = 0;
  for (int s : symbols) map |= uint32_t(kSymUl) << (2 * s);
  return map;
}

// layer counts past the configuration's, alone and co-scheduled
void test_commit_layers() {
  // wide: a UE still has at most 8 layers, and a group at most 16
  Config wide = cfg_wide();
  Model model(wide, Arith::Float64);
  Page page = base_page(ul_map({3}));
  page.desc[0] = ul_desc(0, 4, 8, kModQam16);
  page.desc[1] = ul_desc(0, 4, 8, kModQam64);
  page.desc[2] = ul_desc(0, 4, 1, kModQpsk);
  page.desc[3] = ul_desc(8, 4, 9, kModQpsk);
  page.desc[4] = ul_desc(12, 4, 15, kModQpsk);
  for (int n = 5; n < 9; ++n) page.desc[n] = ul_desc(16, 4, 4, kModQam256);
  CommitResult r = model.commit(page);
  ILM_CHECK(r.status == kCommitOk && r.drop_mask == 0x1c);
  ILM_CHECK(r.first_index == 2 && r.first_reason == kMalLayerSum);
  const SlotInfo* slot = model.slot(r.tag);
  ILM_CHECK(slot && slot->allocs.size() == 2 && slot->allocs[0].layers == 16 && slot->allocs[1].layers == 16);
  if (slot && slot->allocs.size() == 2) {
    ILM_CHECK(slot->allocs[0].layer_ue[15] == 1 && slot->allocs[0].layer_code[15] == kModQam64);
    ILM_CHECK(slot->allocs[1].layer_ue[15] == 8 && slot->allocs[1].layer_code[12] == kModQam256);
  }
  for (int n : {3, 4}) {
    Model single(wide, Arith::Float64);
    Page one = base_page(ul_map({3}));
    one.desc[n] = page.desc[n];
    CommitResult s = single.commit(one);
    ILM_CHECK(s.drop_mask == (1u << n) && s.first_reason == kMalLayers);
  }

  // sixteen one-layer UEs share one group
  Model many(wide, Arith::Float64);
  Page full = base_page(ul_map({3}));
  for (int n = 0; n < kNumDesc; ++n) full.desc[n] = ul_desc(40, 2, 1, 1 + n % 4);
  r = many.commit(full);
  ILM_CHECK(r.drop_mask == 0 && many.slot(r.tag)->allocs.size() == 1 && many.slot(r.tag)->allocs[0].layers == 16);

  // implementation: 5 and 6 layers alone are dropped for their own count, 3 + 2 for the sum
  Config impl = cfg_impl();
  Model small(impl, Arith::Float64);
  Page four = base_page(ul_map({3}));
  four.desc[0] = ul_desc(0, 2, 5, kModQpsk);
  four.desc[1] = ul_desc(4, 2, 6, kModQam16);
  four.desc[2] = ul_desc(8, 2, 3, kModQpsk);
  four.desc[3] = ul_desc(8, 2, 2, kModQpsk);
  four.desc[4] = ul_desc(12, 2, 4, kModQam64);
  r = small.commit(four);
  ILM_CHECK(r.drop_mask == 0xb && r.first_index == 0 && r.first_reason == kMalLayers);
  const SlotInfo* kept = small.slot(r.tag);
  ILM_CHECK(kept && kept->allocs.size() == 2 && kept->allocs[0].layers == 3 && kept->allocs[1].layers == 4);
  Model alone(impl, Arith::Float64);
  Page six = base_page(ul_map({3}));
  six.desc[1] = four.desc[1];
  r = alone.commit(six);
  ILM_CHECK(r.drop_mask == 0x2 && r.first_reason == kMalLayers);
  Model pair(impl, Arith::Float64);
  Page sum = base_page(ul_map({3}));
  sum.desc[2] = four.desc[2];
  sum.desc[3] = four.desc[3];
  r = pair.commit(sum);
  ILM_CHECK(r.drop_mask == 0x8 && r.first_reason == kMalLayerSum);
}

// Beat shape of one UE's stream: full beats of llr_per_beat LLRs, then one partial last beat.
bool stream_shape_ok(const Config& cfg, const std::deque<LlrBeat>& beats, long total, int ue, int tag) {
  long width = llr_per_beat(cfg);
  if (long(beats.size()) != (total + width - 1) / width) return false;
  for (size_t i = 0; i < beats.size(); ++i) {
    bool last = i + 1 == beats.size();
    long kept = last && total % width ? total % width : width;
    if (beats[i].last != last || beats[i].dest != ue || beats[i].tag != tag) return false;
    if (beats[i].keep != uint32_t((uint64_t(1) << kept) - 1)) return false;
  }
  return true;
}

// co-scheduled groups at 16 layers in each mode, through both arithmetic models
void slot_case(const char* name, const Page& page, int mode, int list, uint64_t seed) {
  Config cfg = cfg_wide();
  Model fixed(cfg, Arith::BitAccurate);
  Model ref(cfg, Arith::Float64);
  Page run = page;
  for (Descriptor& desc : run.desc) {
    desc.mode = mode;
    desc.list_size = list;
  }
  CommitResult a = fixed.commit(run);
  CommitResult b = ref.commit(run);
  ILM_CHECK(a.status == kCommitOk && a.drop_mask == 0 && b.drop_mask == 0);
  Rng rng(seed);
  ChannelPlan plan;
  plan.snr_db = 30;
  SlotTraffic traffic = make_traffic(cfg, *fixed.slot(a.tag), plan, rng);
  for (const CeBlock& block : traffic.blocks)
    ILM_CHECK(int(block.beats.size()) % beats_per_vector(cfg) == 0);
  send_all(fixed, traffic);
  send_all(ref, traffic);
  ILM_CHECK(fixed.errors().empty() && ref.errors().empty() && fixed.framing().empty());
  for (const std::string& text : fixed.errors()) std::printf("  model error: %s\n", text.c_str());
  ILM_CHECK(fixed.weight_sat() == 0 && fixed.sfa_sat() == 0);
  const SlotInfo* slot = fixed.slot(a.tag);
  long total = 0;
  long close = 0;
  int bit_errors = 0;
  int ues = 0;
  for (int ue = 0; ue < 16; ++ue) {
    if (slot->llr_total[ue] == 0) continue;
    ++ues;
    ILM_CHECK(stream_shape_ok(cfg, fixed.llr(ue), slot->llr_total[ue], ue, a.tag));
    std::vector<int> x = collect(fixed.llr(ue));
    std::vector<int> y = collect(ref.llr(ue));
    ILM_CHECK(x.size() == y.size() && x.size() == traffic.sent_bits[ue].size());
    for (size_t i = 0; i < x.size() && i < y.size() && i < traffic.sent_bits[ue].size(); ++i) {
      ++total;
      close += std::abs(x[i] - y[i]) <= 2;
      if ((x[i] > 0) != (traffic.sent_bits[ue][i] == 0)) ++bit_errors;
    }
  }
  std::printf("  %s, mode %d: %d UEs, %ld LLRs, %.4f within 2 LSB of float64, %d bit errors\n", name, mode,
              ues, total, double(close) / double(std::max(total, 1L)), bit_errors);
  ILM_CHECK(total > 0 && close >= total * 99 / 100);
  ILM_CHECK(bit_errors == 0);
}

void test_slot_wide() {
  // two 8-layer UEs on one group, four 4-layer UEs on another; 128 LLRs a vector at 256QAM
  Page mixed = base_page(ul_map({4, 9}));
  mixed.cfg.group_code = 1;
  mixed.cfg.sigma_mant = 50;
  mixed.cfg.llr_scale = 64;
  mixed.desc[0] = ul_desc(0, 4, 8, kModQam256);
  mixed.desc[1] = ul_desc(0, 4, 8, kModQam256);
  for (int n = 2; n < 6; ++n) mixed.desc[n] = ul_desc(4, 4, 4, 1 + n % 4);
  mixed.desc[5].layer_code[2] = kModQam256;
  for (int mode = 0; mode < 3; ++mode) slot_case("8+8 and 4x4 layers", mixed, mode, mode == 2 ? 8 : 1, 120 + mode);

  // sixteen one-layer UEs, each packed on its own
  Page single = base_page(ul_map({6}));
  single.cfg.sigma_mant = 50;
  single.cfg.llr_scale = 64;
  for (int n = 0; n < kNumDesc; ++n) single.desc[n] = ul_desc(10, 3, 1, 1 + n % 4);
  slot_case("16 x 1 layer", single, 2, 4, 130);
}

Descriptor dl_desc(int prb_start, int prb_count, int layers, int amp_code) {
  Descriptor desc;
  desc.valid = true;
  desc.prb_start = prb_start;
  desc.prb_count = prb_count;
  desc.layers = layers;
  desc.dir = kDirDl;
  for (int k = 0; k < kUeMaxLayers; ++k) desc.layer_code[k] = amp_code;
  return desc;
}

// bit-accurate precoder at 64 x 16 against the float64 RZF
void test_prec_wide() {
  Config cfg = cfg_wide();
  Rng rng(114);
  double worst = -1e9;
  for (int trial = 0; trial < 24; ++trial) {
    int layers = trial % 2 ? 16 : rng.uniform(9, 16);
    std::vector<cdouble> h = uplink_channel(cfg.ports, layers, Correlation{double(rng.uniform(4, 30)), 0.5, 0}, rng);
    double rms = std::sqrt(double(layers)) / cfg.ports * std::ldexp(1.0, rng.uniform(-2, 1));
    for (cdouble& v : h) v *= rms;
    QrJobIn in;
    in.cfg = cfg;
    in.layers = layers;
    in.dir = kDirDl;
    QuantizedPrb q = quantize_channel(h, 1);
    for (cint& v : q.h) v = std::conj(v);
    in.prbs.push_back(QrPrb{false, q.exponent, q.h});
    double hmax = 0;
    for (cdouble v : group_average(in)) hmax = std::max({hmax, std::abs(v.real()), std::abs(v.imag())});
    set_level(in, hmax * std::ldexp(1.0, rng.uniform(-8, 1)));
    int codes[kMaxLayers] = {};
    for (int l = 0; l < layers; ++l) codes[l] = rng.uniform(0, 6);
    uint16_t limit = uint16_t(rng.uniform(2000, 65535));
    PrecFloat ref = prec_job_float(in, codes, limit);
    PrecResult fixed = prec_job(qr_job(in), cfg.ports, layers, codes, limit);
    ILM_CHECK(fixed.saturations == 0 && int(fixed.w.size()) == layers * cfg.ports);
    std::vector<cdouble> w = prec_weights(fixed);
    double error = 0;
    double energy = 0;
    for (size_t n = 0; n < w.size(); ++n) {
      error += std::norm(w[n] - ref.w[n]);
      energy += std::norm(ref.w[n]);
    }
    worst = std::max(worst, 10 * std::log10(error / energy));
  }
  std::printf("  24 jobs of 9 to 16 layers: worst |W - W_float|^2 / |W_float|^2 %.1f dB\n", worst);
  ILM_CHECK(worst < -60);
}

// a downlink slot at 64 ports and 16 layers: 16 layer symbols a beat in, 4 beats of 16 ports out
void test_dl_slot_wide() {
  Config cfg = cfg_wide();
  int vectors = cfg.prbs * kScPerPrb;
  int width = ports_per_beat(cfg);
  Rng rng(115);
  Model fixed(cfg, Arith::BitAccurate);
  Model exact(cfg, Arith::Float64);
  Page page;
  page.cfg.symbol_map = uint32_t(kSymDl) << 2;
  page.cfg.alpha_mant = 1 << 12;
  page.cfg.alpha_exp = -20 & 0x3f;
  page.cfg.dl_scale = 20000;
  page.cfg.power_limit = 30000;
  page.desc[3] = dl_desc(8, 4, 8, 2);
  page.desc[7] = dl_desc(8, 4, 8, 0);
  CommitResult a = fixed.commit(page);
  exact.commit(page);
  ILM_CHECK(a.status == kCommitOk && a.drop_mask == 0);
  for (int prb = 8; prb < 12; ++prb) {
    std::vector<cdouble> h = uncorrelated_channel(cfg.ports, 16, rng);
    for (cdouble& v : h) v *= 0.02;
    QuantizedPrb q = quantize_channel(h, 1);
    CeBlock block{prb, kDirDl, q.exponent, a.tag, {}};
    for (int c = 0; c < 16; ++c)
      for (int b = 0; b < beats_per_vector(cfg); ++b) {
        Lanes<cint> beat;
        for (int i = 0; i < width; ++i) beat[i] = q.h[size_t(c) * cfg.ports + b * width + i];
        block.beats.push_back(beat);
      }
    fixed.ce_block(block);
    exact.ce_block(block);
  }
  for (int group = 8; group < 12; ++group) {
    const GroupWeights* weights = fixed.weights(a.tag, group, kDirDl);
    ILM_CHECK(weights && weights->precoder.size() == size_t(16 * cfg.ports));
  }
  std::vector<RxBeat> symbol;
  for (int v = 0; v < vectors; ++v) {
    RxBeat beat{};
    for (int l = 0; l < dl_layers_per_beat(cfg); ++l) beat.data[l] = cint(rng.uniform(-3000, 3000), rng.uniform(-3000, 3000));
    beat.tuser = v == 0 ? rx_tuser(1, true) : 0;
    beat.tlast = v + 1 == vectors;
    symbol.push_back(beat);
  }
  for (const RxBeat& beat : symbol) {
    fixed.dl_beat(beat);
    exact.dl_beat(beat);
  }
  ILM_CHECK(fixed.errors().empty() && exact.errors().empty());
  std::deque<TxBeat>& tx = fixed.tx();
  ILM_CHECK(tx.size() == size_t(vectors * beats_per_vector(cfg)) && exact.tx().size() == tx.size());
  double error = 0;
  double energy = 0;
  int wrong = 0;
  for (size_t n = 0; n < tx.size() && n < exact.tx().size(); ++n) {
    int sc = int(n) / beats_per_vector(cfg);
    int b = int(n) % beats_per_vector(cfg);
    int prb = sc / kScPerPrb;
    std::vector<cint> want(cfg.ports, cint(0, 0));
    const GroupWeights* weights = fixed.weights(a.tag, prb, kDirDl);
    if (prb >= 8 && prb < 12 && weights)
      precode(weights->precoder, weights->precoder_shift, 16, cfg.ports, symbol[size_t(sc)].data.data(),
              page.cfg.dl_scale, want.data());
    for (int i = 0; i < width; ++i) {
      wrong += tx[n].data[i] != want[size_t(b * width + i)];
      const cint& y = exact.tx()[n].data[i];
      error += std::norm(cdouble(tx[n].data[i].real() - y.real(), tx[n].data[i].imag() - y.imag()));
      energy += std::norm(cdouble(y.real(), y.imag()));
    }
    for (int i = width; i < kMaxBeatPorts; ++i) wrong += tx[n].data[i] != cint(0, 0);
    ILM_CHECK(tx[n].tuser == (n == 0 ? 0x11 : 1) && tx[n].tlast == (n + 1 == tx.size()));
  }
  double db = 10 * std::log10(error / energy);
  std::printf("  %zu beats: bit-accurate against float64 slot model %.1f dB\n", tx.size(), db);
  ILM_CHECK(wrong == 0);
  ILM_CHECK(energy > 0 && db < -50);
}

// beat widths of the three configurations
void test_beat_widths() {
  struct Row {
    Config cfg;
    int ports;
    int beats;
    int dl;
    int llr;
  };
  for (const Row& row : {Row{cfg_ref(), 8, 4, 8, 16}, Row{cfg_impl(), 8, 1, 8, 16}, Row{cfg_wide(), 16, 4, 16, 32}}) {
    ILM_CHECK(ports_per_beat(row.cfg) == row.ports && beats_per_vector(row.cfg) == row.beats);
    ILM_CHECK(dl_layers_per_beat(row.cfg) == row.dl && llr_per_beat(row.cfg) == row.llr);
  }
  Config named{};
  ILM_CHECK(config_by_name("wide", named) && named.ports == 64 && named.layers == 16 && named.qr_lanes == 4);
  ILM_CHECK(!config_by_name("huge", named));
}

}  // namespace

// a failing case listed under test-model in the known-issues file is reported but not counted
bool known_issue(const char* path, const std::string& name) {
  std::FILE* file = path ? std::fopen(path, "r") : nullptr;
  if (!file) return false;
  char target[64];
  char test[64];
  bool found = false;
  char line[512];
  while (std::fgets(line, sizeof line, file))
    if (std::sscanf(line, "%63s %63s", target, test) == 2 && std::string(target) == "test-model" && name == test)
      found = true;
  std::fclose(file);
  return found;
}

int main(int argc, char** argv) {
  const char* known = argc > 1 ? argv[1] : nullptr;
  struct Case {
    const char* name;
    std::function<void()> body;
  };
  std::vector<Case> cases = {
      {"beat_widths", test_beat_widths},
      {"commit_layers", test_commit_layers},
      {"qr_wide", test_qr_wide},
      {"qr_bound_ref", test_qr_bound_ref},
      {"order_wide", test_order_wide},
      {"detect_wide", test_detect_wide},
      {"slot_wide", test_slot_wide},
      {"prec_wide", test_prec_wide},
      {"dl_slot_wide", test_dl_slot_wide},
  };
  int failed_cases = 0;
  for (const Case& c : cases) {
    int before = failures();
    c.body();
    bool ok = failures() == before;
    bool listed = !ok && known_issue(known, c.name);
    std::printf("%-24s %s\n", c.name, ok ? "pass" : listed ? "FAIL, listed as a known issue and not counted" : "FAIL");
    if (!ok && !listed) ++failed_cases;
  }
  std::printf("%zu cases, %d failed\n", cases.size(), failed_cases);
  return failed_cases ? 1 : 0;
}
