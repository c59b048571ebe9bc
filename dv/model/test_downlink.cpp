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

QrJobIn dl_qr_in(const Config& cfg, int layers, int prbs, Rng& rng) {
  std::vector<cdouble> h = uplink_channel(cfg.ports, layers, Correlation{4.0, 0.5, 10.0}, rng);
  double scale = std::ldexp(1.0, rng.uniform(-4, 12));
  for (cdouble& v : h) v *= scale;
  QrJobIn in;
  in.cfg = cfg;
  in.layers = layers;
  in.dir = kDirDl;
  for (int n = 0; n < prbs; ++n) {
    QuantizedPrb q = quantize_channel(h, rng.uniform(0, 3));
    in.prbs.push_back(QrPrb{false, q.exponent, q.h});
  }
  double hmax = 0;
  for (cdouble v : group_average(in)) hmax = std::max({hmax, std::abs(v.real()), std::abs(v.imag())});
  double level = hmax * std::ldexp(1.0, rng.uniform(-8, 2));
  int exponent = int(std::ceil(std::log2(level))) - 15;
  in.sigma_exp = exponent & 0x3f;
  in.sigma_mant = uint16_t(std::min(65535.0, std::round(std::ldexp(level, -exponent))));
  return in;
}

// a downlink job is an uplink job on the conjugated estimates, bit for bit
void test_qr_downlink_load() {
  Rng rng(41);
  for (const Config& cfg : {cfg_ref(), cfg_impl()})
    for (int trial = 0; trial < 40; ++trial) {
      int layers = 1 + rng.uniform(0, cfg.layers - 1);
      QrJobIn dl = dl_qr_in(cfg, layers, 1 << rng.uniform(0, 2), rng);
      QrJobIn ul = dl;
      ul.dir = kDirUl;
      for (QrPrb& prb : ul.prbs)
        for (cint& v : prb.h) v = std::conj(v);

      QrResult a = qr_job(dl);
      QrResult b = qr_job(ul);
      ILM_CHECK(a.exponent == b.exponent && a.sigma == b.sigma && a.saturations == b.saturations);
      for (int k = 0; k < layers; ++k) {
        ILM_CHECK(a.perm[k] == b.perm[k]);
        ILM_CHECK(a.inv_r_mant[k] == b.inv_r_mant[k] && a.inv_r_exp[k] == b.inv_r_exp[k]);
        for (int m = 0; m < layers; ++m) ILM_CHECK(a.r[k][m] == b.r[k][m]);
      }
      for (int i = 0; i < cfg.ports; ++i) ILM_CHECK(a.q1[i] == b.q1[i]);

      // float twin: conj(H) averaged, and the inserted level is the header's
      std::vector<cdouble> hd = group_average(dl);
      std::vector<cdouble> hu = group_average(ul);
      double worst = 0;
      for (size_t n = 0; n < hd.size(); ++n) worst = std::max(worst, std::abs(hd[n] - hu[n]));
      ILM_CHECK(worst == 0);
      QrFloat f = qr_job_float(dl);
      ILM_CHECK(f.sigma == sigma_value(dl.sigma_mant, dl.sigma_exp));
      ILM_CHECK(std::abs(hd[0] - std::conj(hu[0])) > 0 || hd[0].imag() == 0);
    }

  // the conjugate is taken on load: one entry with an imaginary part flips it
  Config cfg = cfg_impl();
  QrJobIn in;
  in.cfg = cfg;
  in.layers = 1;
  in.sigma_mant = 1 << 12;
  in.sigma_exp = 0;
  std::vector<cint> h(cfg.ports, cint(0, 0));
  h[0] = cint(1000, 3000);
  in.prbs.push_back(QrPrb{false, 0, h});
  in.dir = kDirUl;
  QrResult up = qr_job(in);
  in.dir = kDirDl;
  QrResult down = qr_job(in);
  ILM_CHECK(up.q1[0][0].imag() > 0 && down.q1[0][0] == std::conj(up.q1[0][0]));
  ILM_CHECK(group_average(in)[0] == cdouble(1000, -3000));
}


// W = h (h^H h + alpha I)^-1 three ways: the solve, the QR route Q1 R^-H, and its defining equation
void test_rzf_float() {
  Rng rng(42);
  double worst_qr = 0;
  double worst_equation = 0;
  double worst_limit = 0;
  int limited = 0;
  for (int trial = 0; trial < 60; ++trial) {
    Config cfg = trial % 2 ? cfg_ref() : cfg_impl();
    int layers = 1 + rng.uniform(0, cfg.layers - 1);
    std::vector<cdouble> h = uplink_channel(cfg.ports, layers, Correlation{4.0 + trial, 0.5, 0}, rng);
    double sqrt_alpha = std::ldexp(1.0, rng.uniform(-6, 2));
    int codes[8] = {};
    for (int l = 0; l < layers; ++l) codes[l] = rng.uniform(0, 15);
    PrecFloat plain = rzf_float(h, cfg.ports, layers, sqrt_alpha, codes, 1e300);
    ILM_CHECK(plain.beta == 1.0);

    QrFloat qr = sorted_qr(h, cfg.ports, layers, sqrt_alpha);
    // X = R^-H, lower triangular, so X R^H = I by forward substitution
    cdouble x[8][8] = {};
    for (int i = 0; i < layers; ++i) {
      for (int j = 0; j <= i; ++j) {
        cdouble acc = i == j ? 1.0 : 0.0;
        for (int m = j; m < i; ++m) acc -= std::conj(qr.r[m][i]) * x[m][j];
        x[i][j] = acc / std::conj(qr.r[i][i]);
      }
    }
    for (int k = 0; k < layers; ++k)
      for (int p = 0; p < cfg.ports; ++p) {
        cdouble acc = 0;
        for (int m = k; m < layers; ++m) acc += qr.q1[p][m] * x[m][k];
        int l = qr.perm[k];
        cdouble direct = plain.w[size_t(l) * cfg.ports + p] / layer_amplitude(codes[l]);
        worst_qr = std::max(worst_qr, std::abs(acc - direct) * sqrt_alpha);
      }

    // (h^H h + alpha I) W^H = h^H with the amplitudes taken out
    for (int a = 0; a < layers; ++a)
      for (int p = 0; p < cfg.ports; ++p) {
        cdouble acc = sqrt_alpha * sqrt_alpha * std::conj(plain.w[size_t(a) * cfg.ports + p]) /
                      layer_amplitude(codes[a]);
        for (int b = 0; b < layers; ++b) {
          cdouble gab = 0;
          for (int q = 0; q < cfg.ports; ++q)
            gab += std::conj(h[size_t(a) * cfg.ports + q]) * h[size_t(b) * cfg.ports + q];
          acc += gab * std::conj(plain.w[size_t(b) * cfg.ports + p]) / layer_amplitude(codes[b]);
        }
        worst_equation = std::max(worst_equation, std::abs(acc - std::conj(h[size_t(a) * cfg.ports + p])));
      }

    // a limit below the peak brings the peak port exactly to it and scales every entry alike
    double peak = *std::max_element(plain.port_power.begin(), plain.port_power.end());
    double limit = peak * (0.2 + 0.7 * (trial % 5) / 4.0);
    PrecFloat capped = rzf_float(h, cfg.ports, layers, sqrt_alpha, codes, limit);
    if (capped.beta < 1) ++limited;
    double top = 0;
    for (int p = 0; p < cfg.ports; ++p) {
      double power = 0;
      for (int l = 0; l < layers; ++l) power += std::norm(capped.w[size_t(l) * cfg.ports + p]);
      top = std::max(top, power);
    }
    worst_limit = std::max(worst_limit, std::abs(top / std::min(limit, peak) - 1));
    for (size_t n = 0; n < capped.w.size(); ++n)
      ILM_CHECK(std::abs(capped.w[n] - plain.w[n] * capped.beta) <= 1e-12 * std::abs(plain.w[n]) + 1e-300);
  }
  std::printf("  QR route %.2e, normal equations %.2e, peak port against the limit %.2e, %d limited\n",
              worst_qr, worst_equation, worst_limit, limited);
  ILM_CHECK(worst_qr < 1e-9);
  ILM_CHECK(worst_equation < 1e-9);
  ILM_CHECK(worst_limit < 1e-12);
  ILM_CHECK(limited > 30);
}


struct PrecCase {
  QrJobIn in;
  int codes[8] = {};
  uint16_t power_limit = 65535;
};

// a downlink group whose precoder is of order one, as at full load
PrecCase prec_case(const Config& cfg, int layers, int prbs, double alpha_ratio, Rng& rng,
                   int low = -2, int high = 2) {
  PrecCase c;
  std::vector<cdouble> h = uplink_channel(cfg.ports, layers, Correlation{double(rng.uniform(4, 30)), 0.5, 0}, rng);
  double rms = std::sqrt(double(layers)) / cfg.ports * std::ldexp(1.0, rng.uniform(low, high));
  for (cdouble& v : h) v *= rms;
  c.in.cfg = cfg;
  c.in.layers = layers;
  c.in.dir = kDirDl;
  for (int n = 0; n < prbs; ++n) {
    QuantizedPrb q = quantize_channel(h, rng.uniform(0, 2));
    // the estimator reports conj(H_dl^H) = H_dl^T, so undo the conjugate the load applies
    for (cint& v : q.h) v = std::conj(v);
    c.in.prbs.push_back(QrPrb{false, q.exponent, q.h});
  }
  double hmax = 0;
  for (cdouble v : group_average(c.in)) hmax = std::max({hmax, std::abs(v.real()), std::abs(v.imag())});
  double level = hmax * alpha_ratio;
  int exponent = int(std::ceil(std::log2(level))) - 15;
  c.in.sigma_exp = exponent & 0x3f;
  c.in.sigma_mant = uint16_t(std::min(65535.0, std::round(std::ldexp(level, -exponent))));
  for (int l = 0; l < layers; ++l) c.codes[l] = rng.uniform(0, 6);
  return c;
}

double peak_power(const std::vector<cdouble>& w, int layers, int ports) {
  double peak = 0;
  for (int p = 0; p < ports; ++p) {
    double power = 0;
    for (int l = 0; l < layers; ++l) power += std::norm(w[size_t(l) * ports + p]);
    peak = std::max(peak, power);
  }
  return peak;
}

// bit-accurate precoder against the float64 RZF, with and without power scaling
void test_prec_fixed() {
  Rng rng(43);
  double worst = -1e9;
  double worst_over = 0;
  int scaled = 0;
  int unscaled = 0;
  int jobs = 0;
  for (const Config& cfg : {cfg_ref(), cfg_impl()})
    for (int trial = 0; trial < 60; ++trial) {
      int layers = 1 + rng.uniform(0, cfg.layers - 1);
      double ratio = std::ldexp(1.0, rng.uniform(-8, 1));
      PrecCase c = prec_case(cfg, layers, 1 << rng.uniform(0, 2), ratio, rng, trial % 2 ? -2 : 1, 3);
      PrecFloat open = prec_job_float(c.in, c.codes, 65535);
      double peak = peak_power(open.w, layers, cfg.ports);
      // half the jobs with every port below the limit, half with the strongest above it
      double target = trial % 2 ? peak * (0.3 + 0.6 * rng.uniform(0, 100) / 100.0)
                                : peak * (1.05 + rng.uniform(0, 100) / 100.0);
      c.power_limit = uint16_t(std::clamp(std::round(std::ldexp(target, 16)), 1.0, 65535.0));
      PrecFloat ref = prec_job_float(c.in, c.codes, c.power_limit);
      PrecResult fixed = prec_job(qr_job(c.in), cfg.ports, layers, c.codes, c.power_limit);
      std::vector<cdouble> w = prec_weights(fixed);
      ILM_CHECK(fixed.layers == layers && int(fixed.w.size()) == layers * cfg.ports);
      ILM_CHECK(fixed.saturations == 0);

      double error = 0;
      double energy = 0;
      for (size_t n = 0; n < w.size(); ++n) {
        error += std::norm(w[n] - ref.w[n]);
        energy += std::norm(ref.w[n]);
      }
      double db = 10 * std::log10(error / energy);
      worst = std::max(worst, db);
      ++jobs;

      // no port above the limit by more than the rounding of the coefficients
      double limit = power_limit_value(c.power_limit);
      double fixed_peak = peak_power(w, layers, cfg.ports);
      if (ref.beta < 1) {
        ++scaled;
        worst_over = std::max(worst_over, fixed_peak / limit - 1);
      } else {
        ++unscaled;
        ILM_CHECK(fixed_peak <= limit * (1 + 1e-3));
      }
      // every coefficient in 18 bits, the largest part in [2^16, 2^17)
      int32_t top = 0;
      for (const cint& v : fixed.w) top = std::max({top, std::abs(v.real()), std::abs(v.imag())});
      ILM_CHECK(top >= (1 << 16) && top < (1 << 17));
    }
  std::printf("  %d jobs: worst |W - W_float|^2 / |W_float|^2 %.1f dB, %d scaled (peak port %.2e above"
              " the limit at most), %d not\n", jobs, worst, scaled, worst_over, unscaled);
  ILM_CHECK(worst < -60);
  ILM_CHECK(worst_over < 1e-4);
  ILM_CHECK(scaled > 20 && unscaled > 20);
}

// singular jobs, PL = 0 and natural order of the columns
void test_prec_corners() {
  Config cfg = cfg_impl();
  Rng rng(44);
  PrecCase c = prec_case(cfg, 3, 1, 0.25, rng);

  // zero estimates and ALPHA 0: singular, zero coefficients, nothing counted
  QrJobIn zero = c.in;
  for (QrPrb& prb : zero.prbs) prb.zero = true;
  zero.sigma_mant = 0;
  PrecResult none = prec_job(qr_job(zero), cfg.ports, 3, c.codes, 65535);
  ILM_CHECK(none.precoder_shift == 0 && none.saturations == 0);
  for (const cint& v : none.w) ILM_CHECK(v == cint(0, 0));

  // zero estimates with ALPHA set: W = 0, no power, shift 0
  zero.sigma_mant = c.in.sigma_mant;
  PrecResult quiet = prec_job(qr_job(zero), cfg.ports, 3, c.codes, 65535);
  for (const cint& v : quiet.w) ILM_CHECK(v == cint(0, 0));
  ILM_CHECK(quiet.precoder_shift == 0);

  // PL = 0 zeroes a job with any power
  PrecResult off = prec_job(qr_job(c.in), cfg.ports, 3, c.codes, 0);
  for (const cint& v : off.w) ILM_CHECK(v == cint(0, 0));

  // amplitude code 15 leaves 1/16 of the column, code 0 all of it
  int codes[8] = {0, 15, 0};
  PrecResult full = prec_job(qr_job(c.in), cfg.ports, 3, codes, 65535);
  PrecFloat ref = prec_job_float(c.in, codes, 65535);
  std::vector<cdouble> w = prec_weights(full);
  for (int p = 0; p < cfg.ports; ++p)
    for (int l = 0; l < 3; ++l)
      ILM_CHECK(std::abs(w[size_t(l) * cfg.ports + p] - ref.w[size_t(l) * cfg.ports + p]) <
                1e-4 * std::abs(ref.w[0]) + 1e-3 * std::abs(ref.w[size_t(l) * cfg.ports + p]));
}


Descriptor dl_desc(int prb_start, int prb_count, int layers, int amp_code) {
  Descriptor desc;
  desc.valid = true;
  desc.prb_start = prb_start;
  desc.prb_count = prb_count;
  desc.layers = layers;
  desc.dir = kDirDl;
  for (int k = 0; k < 8; ++k) desc.layer_code[k] = amp_code;
  return desc;
}

uint32_t symbol_map(std::initializer_list<std::pair<int, int>> kinds) {
  uint32_t map = 0;
  for (auto [symbol, kind] : kinds) map |= uint32_t(kind) << (2 * symbol);
  return map;
}

std::vector<RxBeat> dl_symbol(int symbol, bool sos, int vectors, Rng& rng) {
  std::vector<RxBeat> beats;
  for (int v = 0; v < vectors; ++v) {
    RxBeat beat{};
    for (int i = 0; i < 8; ++i) beat.data[i] = cint(rng.uniform(-3000, 3000), rng.uniform(-3000, 3000));
    beat.tuser = v == 0 ? rx_tuser(symbol, sos) : 0;
    beat.tlast = v + 1 == vectors;
    beats.push_back(beat);
  }
  return beats;
}

CeBlock dl_block(const Config& cfg, int prb, int layers, int tag, double rms, Rng& rng) {
  std::vector<cdouble> h = uncorrelated_channel(cfg.ports, layers, rng);
  for (cdouble& v : h) v *= rms;
  QuantizedPrb q = quantize_channel(h, 1);
  CeBlock block{prb, kDirDl, q.exponent, tag, {}};
  for (int c = 0; c < layers; ++c)
    for (int b = 0; b < cfg.ports / 8; ++b) {
      std::array<cint, 8> beat;
      for (int i = 0; i < 8; ++i) beat[i] = q.h[size_t(c) * cfg.ports + 8 * b + i];
      block.beats.push_back(beat);
    }
  return block;
}

// tx samples of one vector from the committed weights, outside the slot model
std::vector<cint> expected_vector(const Model& model, int tag, int prb, const RxBeat& beat) {
  const SlotInfo* info = model.slot(tag);
  int group = prb / info->group_size;
  const GroupWeights* weights = model.weights(tag, group, kDirDl);
  int ports = weights ? weights->ports : 0;
  std::vector<cint> out(size_t(ports), cint(0, 0));
  if (!weights) return out;
  int layers = int(weights->precoder.size()) / ports;
  precode(weights->precoder, weights->precoder_shift, layers, ports, beat.data.data(),
          info->cfg.dl_scale, out.data());
  return out;
}

// one downlink slot through the model: framing, zero PRBs, a skipped and a short symbol
void test_dl_slot() {
  Config cfg = cfg_impl();
  int vectors = cfg.prbs * kScPerPrb;
  Rng rng(45);
  Model model(cfg, Arith::BitAccurate);
  Page page;
  page.cfg.symbol_map = symbol_map({{0, kSymDl}, {1, kSymDl}, {2, kSymDl}, {3, kSymDl}});
  page.cfg.group_code = 1;
  page.cfg.alpha_mant = 1 << 12;
  page.cfg.alpha_exp = -20 & 0x3f;
  page.cfg.dl_scale = 20000;
  page.cfg.power_limit = 30000;
  page.desc[2] = dl_desc(4, 8, 2, 3);
  page.desc[5] = dl_desc(4, 8, 1, 0);
  page.desc[9] = dl_desc(16, 8, 4, 0);
  page.desc[9].list_size = 1;
  CommitResult commit = model.commit(page);
  ILM_CHECK(commit.status == kCommitOk && commit.drop_mask == (1u << 9) && commit.first_reason == kMalList);
  const SlotInfo* info = model.slot(commit.tag);
  ILM_CHECK(info && info->jobs.size() == 4 && info->allocs.size() == 1 && info->allocs[0].layers == 3);
  ILM_CHECK(info->allocs[0].layer_ue[0] == 2 && info->allocs[0].layer_ue[2] == 5);

  for (int prb = 4; prb < 12; ++prb) model.ce_block(dl_block(cfg, prb, 3, commit.tag, 0.02, rng));
  ILM_CHECK(model.status().active && !model.ce_expected());
  for (int g = 2; g < 6; ++g) {
    const GroupWeights* w = model.weights(commit.tag, g, kDirDl);
    ILM_CHECK(w && w->valid && w->precoder.size() == size_t(3 * cfg.ports));
  }
  size_t mark = model.framing().size();

  // a stray beat, then symbol 0, symbol 2 skipping 1, and a short symbol 3
  RxBeat stray{};
  stray.tuser = rx_tuser(0, false);
  model.dl_beat(stray);
  ILM_CHECK(model.framing().size() == mark + 1 && model.framing().back().cause == kFrmDlNoSos);
  std::vector<RxBeat> first = dl_symbol(0, true, vectors, rng);
  std::vector<RxBeat> third = dl_symbol(2, false, vectors, rng);
  std::vector<RxBeat> fourth = dl_symbol(3, false, 40, rng);
  for (const RxBeat& beat : first) model.dl_beat(beat);
  for (const RxBeat& beat : third) model.dl_beat(beat);
  ILM_CHECK(model.framing().back().cause == kFrmDlIndex);
  for (const RxBeat& beat : fourth) model.dl_beat(beat);
  ILM_CHECK(model.framing().back().cause == kFrmDlLength);
  ILM_CHECK(model.errors().empty());

  // four packets of 12N beats: symbols 0 and 2 precoded, 1 zero-filled, 3 cut to 40 vectors
  std::deque<TxBeat>& tx = model.tx();
  ILM_CHECK(tx.size() == size_t(4 * vectors));
  for (int n = 0; n < 4 * vectors && !tx.empty(); ++n) {
    int symbol = n / vectors;
    int sc = n % vectors;
    int prb = sc / kScPerPrb;
    TxBeat beat = tx.front();
    tx.pop_front();
    ILM_CHECK(beat.tuser == (symbol | (n == 0 ? 0x10 : 0)));
    ILM_CHECK(beat.tlast == (sc == vectors - 1));
    const RxBeat* source = symbol == 0 ? &first[sc] : symbol == 2 ? &third[sc] : symbol == 3 && sc < 40 ? &fourth[sc] : nullptr;
    std::vector<cint> want(cfg.ports, cint(0, 0));
    if (source && prb >= 4 && prb < 12) want = expected_vector(model, commit.tag, prb, *source);
    for (int i = 0; i < 8; ++i) ILM_CHECK(beat.data[i] == want[i]);
  }

  // a newer slot with a mixed map: swaps only after both parts, and rx waits for the downlink part
  Page next;
  next.cfg.symbol_map = symbol_map({{1, kSymDl}, {5, kSymUl}});
  next.desc[0] = ul_desc(0, 4, 1, kModQpsk);
  CommitResult second = model.commit(next);
  ILM_CHECK(second.status == kCommitOk);
  for (int prb = 0; prb < 4; ++prb) {
    CeBlock block = dl_block(cfg, prb, 1, second.tag, 2000, rng);
    block.dir = kDirUl;
    model.ce_block(block);
  }
  ILM_CHECK(model.status().active_tag == second.tag);
  std::vector<RxBeat> own = dl_symbol(1, true, vectors, rng);
  for (const RxBeat& beat : own) model.dl_beat(beat);
  ILM_CHECK(model.tx().size() == size_t(vectors));
  for (const TxBeat& beat : model.tx()) ILM_CHECK(beat.data[0] == cint(0, 0));
  model.tx().clear();
  ILM_CHECK(model.errors().empty());
}


// a 3-PRB group is the mean of its blocks, each scaled by K_3 = 699051 before the division by 4
void test_qr_three_prbs() {
  Config cfg = cfg_impl();
  Rng rng(46);
  for (int trial = 0; trial < 20; ++trial) {
    QrJobIn in;
    in.cfg = cfg;
    in.layers = 2;
    in.sigma_mant = 1 << 14;
    in.sigma_exp = 0;
    for (int n = 0; n < 3; ++n) {
      std::vector<cint> h(size_t(cfg.ports) * 2);
      for (cint& v : h) v = cint(rng.uniform(-20000, 20000), rng.uniform(-20000, 20000));
      in.prbs.push_back(QrPrb{trial % 4 == n, rng.uniform(-2, 2) & 0x3f, h});
    }
    QrResult three = qr_job(in);

    // R of the float64 QR on the plain mean, which a 3/4 scale would miss by far
    QrFloat ref = qr_job_float(in);
    double scale = std::ldexp(1.0, -three.exponent);
    double worst = 0;
    for (int k = 0; k < 2; ++k)
      for (int m = k; m < 2; ++m)
        if (ref.perm[k] == three.perm[k] && ref.perm[m] == three.perm[m])
          worst = std::max(worst, std::abs(ref.r[k][m] * scale -
                                           std::ldexp(1.0, -19) * cdouble(three.r[k][m].real(), three.r[k][m].imag())));
    ILM_CHECK(worst < 1e-5);
  }
}

}  // namespace

int main() {
  struct Case {
    const char* name;
    std::function<void()> body;
  };
  std::vector<Case> cases = {
      {"qr_downlink_load", test_qr_downlink_load},
      {"qr_three_prbs", test_qr_three_prbs},
      {"rzf_float", test_rzf_float},
      {"prec_fixed", test_prec_fixed},
      {"prec_corners", test_prec_corners},
      {"dl_slot", test_dl_slot},
  };
  int failed_cases = 0;
  for (const Case& c : cases) {
    int before = failures();
    c.body();
    bool ok = failures() == before;
    std::printf("%-24s %s\n", c.name, ok ? "pass" : "FAIL");
    if (!ok) ++failed_cases;
  }
  std::printf("%zu cases, %d failed\n", cases.size(), failed_cases);
  return failed_cases ? 1 : 0;
}
