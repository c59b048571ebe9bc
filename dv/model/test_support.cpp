#include "test_support.h"

#include <cmath>

namespace ilm::test {

int& failures() {
  static int count = 0;
  return count;
}

Descriptor ul_desc(int prb_start, int prb_count, int layers, int mod_code) {
  Descriptor desc;
  desc.valid = true;
  desc.prb_start = prb_start;
  desc.prb_count = prb_count;
  desc.layers = layers;
  desc.mode = 0;
  desc.list_size = 1;
  desc.dir = kDirUl;
  for (int k = 0; k < kUeMaxLayers; ++k) desc.layer_code[k] = mod_code;
  return desc;
}

std::vector<RxBeat> symbol_beats(const Config& cfg, int symbol, bool sos,
                                 const std::vector<std::vector<cint>>& vectors) {
  int width = ports_per_beat(cfg);
  int per_vector = beats_per_vector(cfg);
  std::vector<RxBeat> beats;
  for (size_t v = 0; v < vectors.size(); ++v) {
    for (int b = 0; b < per_vector; ++b) {
      RxBeat beat{};
      for (int i = 0; i < width; ++i) beat.data[i] = vectors[v][size_t(b) * width + i];
      beat.tuser = beats.empty() ? rx_tuser(symbol, sos) : 0;
      beat.tlast = v + 1 == vectors.size() && b + 1 == per_vector;
      beats.push_back(beat);
    }
  }
  return beats;
}

SlotTraffic make_traffic(const Config& cfg, const SlotInfo& slot, const ChannelPlan& plan,
                         Rng& rng) {
  SlotTraffic out;
  out.sent_bits.assign(16, {});
  int width = ports_per_beat(cfg);
  int per_vector = beats_per_vector(cfg);
  double sigma = sigma_value(slot.cfg.sigma_mant, slot.cfg.sigma_exp);
  double amplitude = sigma > 0 ? sigma * std::pow(10.0, plan.snr_db / 20.0) : plan.amplitude;

  // one channel per job, the same estimate on each of its PRBs
  std::vector<std::vector<cdouble>> channel(slot.jobs.size());
  std::vector<int> prb_job(cfg.prbs, -1);
  for (size_t j = 0; j < slot.jobs.size(); ++j) {
    const Job& job = slot.jobs[j];
    const Alloc& alloc = slot.allocs[job.alloc];
    std::vector<cdouble> h = plan.correlated ? uplink_channel(cfg.ports, alloc.layers, plan.corr, rng)
                                             : uncorrelated_channel(cfg.ports, alloc.layers, rng);
    for (cdouble& v : h) v *= amplitude;
    QuantizedPrb q = quantize_channel(h, 0);
    for (size_t i = 0; i < h.size(); ++i)
      h[i] = cdouble(q.h[i].real(), q.h[i].imag()) * std::ldexp(1.0, q.exponent);
    channel[j] = h;
    for (int p = job.prb_first; p < job.prb_first + job.prb_count; ++p) {
      prb_job[p] = int(j);
      CeBlock block;
      block.prb = p;
      block.dir = kDirUl;
      block.exponent = q.exponent;
      block.tag = slot.tag;
      for (int c = 0; c < alloc.layers; ++c)
        for (int b = 0; b < per_vector; ++b) {
          Lanes<cint> beat;
          for (int i = 0; i < width; ++i) beat[i] = q.h[size_t(c) * cfg.ports + b * width + i];
          block.beats.push_back(beat);
        }
      out.blocks.push_back(block);
    }
  }

  for (size_t s = 0; s < slot.ul_symbols.size(); ++s) {
    std::vector<std::vector<cint>> vectors;
    for (int sc = 0; sc < cfg.prbs * kScPerPrb; ++sc) {
      int j = prb_job[sc / kScPerPrb];
      std::vector<cdouble> x;
      std::vector<cdouble> h(size_t(cfg.ports), 0.0);
      int layers = 0;
      if (j >= 0) {
        const Alloc& alloc = slot.allocs[slot.jobs[j].alloc];
        layers = alloc.layers;
        h = channel[j];
        for (int k = 0; k < layers; ++k) {
          QamSymbols symbol = qam_symbols(alloc.layer_code[k], 1, rng);
          x.push_back(symbol.value[0]);
          for (int i = 0; i < mod_bits(alloc.layer_code[k]); ++i)
            out.sent_bits[alloc.layer_ue[k]].push_back((symbol.bits[0] >> i) & 1);
        }
      }
      vectors.push_back(receive(h, cfg.ports, layers, x, sigma, rng, nullptr));
    }
    out.symbols.push_back(symbol_beats(cfg, slot.ul_symbols[s], s == 0, vectors));
  }
  return out;
}

std::vector<int> collect(std::deque<LlrBeat>& beats) {
  std::vector<int> llrs;
  for (const LlrBeat& beat : beats)
    for (int j = 0; j < kMaxLlrPerBeat; ++j)
      if ((beat.keep >> j) & 1) llrs.push_back(beat.llr[j]);
  return llrs;
}

void send_all(Model& model, const SlotTraffic& traffic) {
  for (const CeBlock& block : traffic.blocks) model.ce_block(block);
  for (const auto& symbol : traffic.symbols)
    for (const RxBeat& beat : symbol) model.rx_beat(beat);
}

void OrderAccuracy::add(const Config& cfg, int layers, int mode, const OrderResult& fixed, const OrderFloat& ref,
                        const QrFloat& qf) {
  ++jobs;
  bool same = true;
  for (int s = 0; s < layers; ++s) same = same && fixed.perm[s] == ref.perm[s];
  if (!same) {
    // only a list-layer choice within rounding of the float optimum may differ
    ++reordered;
    int chosen = -1;
    double best = 0;
    for (int k = 0; k < layers; ++k) {
      if (qf.perm[k] == fixed.perm[0]) chosen = k;
      best = std::max(best, ref.selection[k]);
    }
    ILM_CHECK(mode == 2 && chosen >= 0 && ref.selection[chosen] >= best * (1 - 1e-3));
    return;
  }
  for (int k = 0; k < layers; ++k) {
    double row = 0;
    for (int p = 0; p < cfg.ports; ++p) row = std::max(row, std::abs(ref.filter[size_t(k) * cfg.ports + p]));
    for (int p = 0; p < cfg.ports && row > 0; ++p) {
      cint f = fixed.filter[size_t(k) * cfg.ports + p];
      cdouble value(std::ldexp(f.real(), fixed.filter_shift - 9), std::ldexp(f.imag(), fixed.filter_shift - 9));
      worst_filter = std::max(worst_filter, std::abs(value - ref.filter[size_t(k) * cfg.ports + p]) / row);
    }
    double weight = std::ldexp(double(fixed.w_m[k]), -fixed.w_s[k]);
    if (ref.sinr[k] > 0.02 && ref.sinr[k] < 1000)
      worst_weight_db = std::max(worst_weight_db, std::abs(10 * std::log10(weight / ref.weight[k])));
  }
  for (int s = 0; s < layers; ++s)
    for (int t = 0; t < s; ++t) {
      cint b = fixed.feedback[s][t];
      cdouble value(std::ldexp(b.real(), fixed.feedback_shift - 16), std::ldexp(b.imag(), fixed.feedback_shift - 16));
      worst_feedback = std::max(worst_feedback, std::abs(value - ref.feedback[s][t]) / std::max(1.0, std::abs(ref.feedback[s][t])));
    }
}

void OrderAccuracy::check() const {
  std::printf("  %d jobs, %d with a tied list layer, worst filter %.3g of its row, feedback %.3g, weight %.4f dB\n",
              jobs, reordered, worst_filter, worst_feedback, worst_weight_db);
  ILM_CHECK(worst_filter < 0.002 && worst_feedback < 0.002 && worst_weight_db < 0.05);
  ILM_CHECK(reordered * 10 < jobs);
}

}  // namespace ilm::test
