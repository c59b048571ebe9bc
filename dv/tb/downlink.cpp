#include "downlink.h"

#include <algorithm>
#include <cmath>
#include <map>

#include "ilm_regs.h"

namespace tb {

ilm::Descriptor downlink_ue(int prb_start, int prb_count, int layers, int amp_code) {
  ilm::Descriptor desc;
  desc.valid = true;
  desc.prb_start = prb_start;
  desc.prb_count = prb_count;
  desc.layers = layers;
  desc.mode = 0;
  desc.list_size = 0;
  desc.dir = ILM_DIR_DL;
  for (int k = 0; k < 8; ++k) desc.layer_code[k] = k < layers ? amp_code : 0;
  return desc;
}

// allocation groups as the test intends them, independent of the model
static std::vector<Allocation> downlink_allocations(const DlSpec& spec) {
  std::map<std::pair<int, int>, Allocation> ranges;
  std::vector<std::pair<int, ilm::Descriptor>> kept;
  for (const auto& [index, desc] : spec.descriptors)
    if (desc.valid && desc.dir == ILM_DIR_DL && !((spec.expect_drop_mask >> index) & 1))
      kept.push_back({index, desc});
  std::sort(kept.begin(), kept.end(), [](const auto& a, const auto& b) { return a.first < b.first; });
  for (const auto& [index, desc] : kept) {
    Allocation& alloc = ranges[{desc.prb_start, desc.prb_count}];
    alloc.prb_start = desc.prb_start;
    alloc.prb_count = desc.prb_count;
    for (int k = 0; k < desc.layers; ++k) {
      alloc.layer_ue.push_back(index);
      alloc.layer_code.push_back(desc.layer_code[k]);
    }
    alloc.layers += desc.layers;
  }
  std::vector<Allocation> out;
  for (auto& [range, alloc] : ranges) out.push_back(alloc);
  return out;
}

DlSlot plan_downlink(Harness& h, const DlSpec& spec, uint32_t symbol_map, int group_code) {
  const ilm::Config& cfg = h.config();
  const int ports = cfg.ports;
  DlSlot slot;
  slot.spec = spec;
  slot.rng_seed = h.rng()();
  ilm::Rng rng(slot.rng_seed);
  slot.allocations = downlink_allocations(spec);
  slot.owner.assign(cfg.prbs, -1);
  slot.channel.assign(cfg.prbs, {});
  slot.estimate.assign(cfg.prbs, ilm::QuantizedPrb{0, {}});
  for (int s = 0; s < ilm::kNumSymbols; ++s)
    if (((symbol_map >> (2 * s)) & 3) == ILM_SYM_DL) slot.dl_symbols.push_back(s);

  const int group = ilm::group_size(group_code == 3 ? 0 : group_code);
  slot.group_size = group;
  double level = 0;
  for (const Allocation& alloc : slot.allocations)
    level += std::sqrt(alloc.layers / spec.port_power) / ports / double(slot.allocations.size());
  if (!spec.alpha_given && level > 0) sigma_fields(level * spec.alpha_ratio, slot.spec.alpha_mant, slot.spec.alpha_exp);

  ilm::Correlation corr;
  corr.sigma_phi_deg = spec.angle_spread_deg;
  for (size_t a = 0; a < slot.allocations.size(); ++a) {
    const Allocation& alloc = slot.allocations[a];
    std::vector<ilm::cdouble> current;
    for (int prb = alloc.prb_start; prb < alloc.prb_start + alloc.prb_count; ++prb) {
      slot.owner[prb] = int(a);
      const bool fresh = current.empty() || spec.spread == ChannelSpread::Prb ||
                         (spec.spread == ChannelSpread::Group && prb % group == 0);
      if (fresh) {
        current = ilm::uplink_channel(ports, alloc.layers, corr, rng);
        const double amplitude = std::sqrt(alloc.layers / spec.port_power) / ports;
        for (ilm::cdouble& value : current) value *= amplitude;
      }
      slot.channel[prb] = current;
      slot.estimate[prb] = ilm::quantize_channel(current, 1);
    }
  }
  return slot;
}

ilm::PrecFloat planned_precoder(Harness& h, const DlSlot& slot, int group) {
  const ilm::Config& cfg = h.config();
  ilm::QrJobIn in;
  in.cfg = cfg;
  in.dir = ilm::kDirDl;
  in.sigma_mant = slot.spec.alpha_mant;
  in.sigma_exp = slot.spec.alpha_exp;
  int codes[8] = {};
  int first = group * slot.group_size;
  int owner = slot.owner[first];
  if (owner < 0) h.fail("test error: precoder of an unallocated group");
  const Allocation& alloc = slot.allocations[owner];
  in.layers = alloc.layers;
  for (int k = 0; k < alloc.layers; ++k) codes[k] = alloc.layer_code[k];
  for (int prb = first; prb < first + slot.group_size && prb < cfg.prbs; ++prb)
    in.prbs.push_back(ilm::QrPrb{false, slot.estimate[prb].exponent, slot.estimate[prb].h});
  return ilm::prec_job_float(in, codes, slot.spec.power_limit);
}

void program_downlink(Harness& h, const DlSlot& slot) {
  const DlSpec& spec = slot.spec;
  h.write(ILM_REG_ALPHA, ilm_sigma(spec.alpha_mant, spec.alpha_exp));
  h.write(ILM_REG_DL_SCALE, spec.dl_scale);
  h.write(ILM_REG_POWER_LIMIT, spec.power_limit);
  for (const auto& [index, desc] : spec.descriptors) {
    uint8_t codes[8];
    for (int k = 0; k < 8; ++k) codes[k] = uint8_t(desc.layer_code[k]);
    h.write(ILM_REG_DESC_LO(index), ilm_desc_lo(uint32_t(desc.prb_start), uint32_t(desc.prb_count),
                                                uint32_t(desc.layers), uint32_t(desc.mode),
                                                uint32_t(desc.list_size), uint32_t(desc.dir), desc.valid));
    h.write(ILM_REG_DESC_HI(index), ilm_desc_hi(codes, 8));
  }
}

std::vector<std::vector<Beat>> downlink_blocks(Harness& h, const DlSlot& slot) {
  std::vector<std::vector<Beat>> blocks;
  for (int prb = 0; prb < h.config().prbs; ++prb) {
    const int a = slot.owner[prb];
    if (a < 0) continue;
    blocks.push_back(estimate_block(h, slot.estimate[prb], prb, ILM_DIR_DL, slot.tag, slot.allocations[a].layers));
  }
  return blocks;
}

// random layer symbols; unused layers and unallocated PRBs carry noise that must not reach the ports
std::vector<Packet> layer_packets(Harness& h, const DlSlot& slot) {
  const ilm::Config& cfg = h.config();
  ilm::Rng rng(slot.rng_seed ^ 0xd0d0ull);
  std::vector<Packet> packets;
  const double rms = slot.spec.symbol_rms / std::sqrt(2.0);
  auto part = [&](double value) { return int32_t(std::clamp(std::round(value), -32768.0, 32767.0)); };
  for (size_t n = 0; n < slot.dl_symbols.size(); ++n) {
    Packet packet;
    packet.symbol = slot.dl_symbols[n];
    for (int sc = 0; sc < cfg.prbs * ilm::kScPerPrb; ++sc) {
      const int a = slot.owner[sc / ilm::kScPerPrb];
      const int layers = a >= 0 ? slot.allocations[a].layers : 0;
      Beat beat;
      for (int l = 0; l < h.dl_layers_per_beat(); ++l) {
        ilm::cint value(int32_t(rng.bits(16)) - 32768, int32_t(rng.bits(16)) - 32768);
        if (l < layers) {
          value = ilm::cint(part(rng.normal() * rms), part(rng.normal() * rms));
        }
        beat.data[size_t(l)] = pack_sample(value);
      }
      beat.user = uint32_t(packet.symbol);
      packet.beats.push_back(beat);
    }
    packet.beats.front().user |= n == 0 ? 0x10u : 0u;
    packet.beats.back().last = true;
    packets.push_back(packet);
  }
  return packets;
}

void push_layer_packets(Harness& h, const std::vector<Packet>& packets, uint64_t period) {
  uint64_t release = h.cycle();
  for (const Packet& packet : packets)
    for (Beat beat : packet.beats) {
      beat.not_before = release;
      release += period;
      h.dl.push(beat);
    }
}

SlotPair start_pair(Harness& h, const SlotSpec& ul, const DlSpec& dl, bool push_data) {
  SlotPair pair;
  pair.ul = plan_slot(h, ul);
  pair.dl = plan_downlink(h, dl, ul.symbol_map, ul.group_code);
  program_downlink(h, pair.dl);
  pair.ul.spec.expect_drop_mask |= dl.expect_drop_mask;
  commit_slot(h, pair.ul);
  pair.dl.tag = pair.ul.tag;

  for (const auto& block : downlink_blocks(h, pair.dl)) push_block(h, block);
  push_estimates(h, pair.ul);
  if (push_data) {
    push_layer_packets(h, layer_packets(h, pair.dl));
    push_packets(h, symbol_packets(h, pair.ul));
    expect_slot_bits(h, pair.ul);
  }
  return pair;
}

}  // namespace tb
