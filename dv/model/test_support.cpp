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

}  // namespace ilm::test
