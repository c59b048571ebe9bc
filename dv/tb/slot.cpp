#include "slot.h"

#include <algorithm>
#include <cmath>
#include <sstream>

#include "ilm_regs.h"

namespace tb {

ilm::Descriptor uplink_ue(int prb_start, int prb_count, int layers, int mod_code, int mode,
                          int list_size) {
  ilm::Descriptor desc;
  desc.valid = true;
  desc.prb_start = prb_start;
  desc.prb_count = prb_count;
  desc.layers = layers;
  desc.mode = mode;
  desc.list_size = list_size;
  desc.dir = ILM_DIR_UL;
  for (int k = 0; k < 8; ++k) desc.layer_code[k] = k < layers ? mod_code : 0;
  return desc;
}

uint32_t uplink_map(int first, int count) {
  uint8_t kinds[ILM_NUM_SYMBOLS] = {};
  for (int s = first; s < first + count && s < int(ILM_NUM_SYMBOLS); ++s) kinds[s] = ILM_SYM_UL;
  return ilm_symbol_map(kinds);
}

void sigma_fields(double sigma, uint16_t& mant, int& exp) {
  if (sigma <= 0) {
    mant = 0;
    exp = 0;
    return;
  }
  exp = int(std::floor(std::log2(sigma))) - 15;
  exp = std::clamp(exp, -32, 31);
  double scaled = std::round(std::ldexp(sigma, -exp));
  if (scaled > 65535) {
    ++exp;
    scaled = std::round(std::ldexp(sigma, -exp));
  }
  mant = uint16_t(std::clamp(scaled, 1.0, 65535.0));
}

// allocation groups as the test intends them, independent of the model
static std::vector<Allocation> allocations_of(const SlotSpec& spec) {
  std::map<std::pair<int, int>, Allocation> ranges;
  std::vector<std::pair<int, ilm::Descriptor>> kept;
  for (const auto& [index, desc] : spec.descriptors)
    if (desc.valid && desc.dir == ILM_DIR_UL && !((spec.expect_drop_mask >> index) & 1))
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

Slot plan_slot(Harness& h, const SlotSpec& spec) {
  const ilm::Config& cfg = h.config();
  const int ports = cfg.ports;
  Slot slot;
  slot.spec = spec;
  slot.rng_seed = h.rng()();
  ilm::Rng rng(slot.rng_seed);
  slot.allocations = allocations_of(spec);
  slot.owner.assign(cfg.prbs, -1);
  slot.channel.assign(cfg.prbs, {});
  slot.estimate.assign(cfg.prbs, ilm::QuantizedPrb{0, {}});
  for (int s = 0; s < ilm::kNumSymbols; ++s)
    if (((spec.symbol_map >> (2 * s)) & 3) == ILM_SYM_UL) slot.ul_symbols.push_back(s);

  if (spec.sigma_given) {
    slot.sigma = spec.noise_sigma >= 0 ? spec.noise_sigma : ilm::sigma_value(spec.sigma_mant, spec.sigma_exp);
  } else {
    slot.sigma = spec.amplitude * std::pow(10.0, -spec.snr_db / 20.0);
    sigma_fields(slot.sigma, slot.spec.sigma_mant, slot.spec.sigma_exp);
    slot.sigma = ilm::sigma_value(slot.spec.sigma_mant, slot.spec.sigma_exp);
  }

  const int group = ilm::group_size(spec.group_code == 3 ? 0 : spec.group_code);
  ilm::Correlation corr;
  corr.sigma_phi_deg = spec.angle_spread_deg;
  for (size_t a = 0; a < slot.allocations.size(); ++a) {
    const Allocation& alloc = slot.allocations[a];
    const double scale = (spec.full_scale ? 65536.0 : spec.amplitude) / std::sqrt(double(alloc.layers));
    std::vector<ilm::cdouble> current;
    for (int prb = alloc.prb_start; prb < alloc.prb_start + alloc.prb_count; ++prb) {
      slot.owner[prb] = int(a);
      const bool fresh = current.empty() || spec.spread == ChannelSpread::Prb ||
                         (spec.spread == ChannelSpread::Group && prb % group == 0);
      if (fresh) {
        current.assign(size_t(ports) * alloc.layers, 0.0);
        std::map<int, int> first_column;
        for (int k = 0; k < alloc.layers; ++k) {
          const int ue = alloc.layer_ue[k];
          if (!first_column.count(ue)) first_column[ue] = k;
        }
        for (auto& [ue, column] : first_column) {
          int ue_layers = 0;
          for (int k = 0; k < alloc.layers; ++k) ue_layers += alloc.layer_ue[k] == ue;
          int source = -1;
          for (auto& [copy, original] : spec.same_channel)
            if (copy == ue && first_column.count(original)) source = first_column[original];
          if (source >= 0) {
            for (int k = 0; k < ue_layers; ++k)
              for (int p = 0; p < ports; ++p)
                current[size_t(column + k) * ports + p] = current[size_t(source + k) * ports + p];
            continue;
          }
          std::vector<ilm::cdouble> h_ue = ilm::uplink_channel(ports, ue_layers, corr, rng);
          for (int k = 0; k < ue_layers; ++k)
            for (int p = 0; p < ports; ++p)
              current[size_t(column + k) * ports + p] = h_ue[size_t(k) * ports + p] * scale;
        }
        // equal column norms: every column a cyclic port shift of the first
        if (spec.tied_norms)
          for (int k = 1; k < alloc.layers; ++k)
            for (int p = 0; p < ports; ++p)
              current[size_t(k) * ports + p] = current[size_t((p + k) % ports)];
      }
      slot.channel[prb] = current;
      std::vector<ilm::cdouble> estimate = current;
      for (ilm::cdouble& value : estimate) value *= spec.estimate_scale;
      slot.estimate[prb] = ilm::quantize_channel(estimate, spec.full_scale ? 0 : 1);
    }
  }
  return slot;
}

void program_slot(Harness& h, const Slot& slot) {
  const SlotSpec& spec = slot.spec;
  h.write(ILM_REG_SYMBOL_MAP, spec.symbol_map);
  h.write(ILM_REG_GROUP_SIZE, uint32_t(spec.group_code));
  h.write(ILM_REG_SIGMA, ilm_sigma(spec.sigma_mant, spec.sigma_exp));
  h.write(ILM_REG_LLR_SCALE, spec.llr_scale);
  for (const auto& [index, desc] : spec.descriptors) {
    uint8_t codes[8];
    for (int k = 0; k < 8; ++k) codes[k] = uint8_t(desc.layer_code[k]);
    h.write(ILM_REG_DESC_LO(index), ilm_desc_lo(uint32_t(desc.prb_start), uint32_t(desc.prb_count),
                                                uint32_t(desc.layers), uint32_t(desc.mode),
                                                uint32_t(desc.list_size), uint32_t(desc.dir), desc.valid));
    h.write(ILM_REG_DESC_HI(index), ilm_desc_hi(codes, 8));
  }
}

void commit_slot(Harness& h, Slot& slot) {
  program_slot(h, slot);
  const ilm::CommitResult result = h.commit();
  const SlotSpec& spec = slot.spec;
  std::ostringstream text;
  if (result.status != ilm::kCommitOk) {
    text << "model refused a commit the test expects to succeed (status " << result.status << ", reason "
         << result.first_reason << ")";
    h.fail(text.str());
  }
  if (result.drop_mask != spec.expect_drop_mask) {
    text << "model drops descriptor mask 0x" << std::hex << result.drop_mask << ", the test expects 0x"
         << spec.expect_drop_mask;
    h.fail(text.str());
  }
  if (spec.expect_first_reason >= 0 && result.first_reason != spec.expect_first_reason) {
    text << "model gives drop reason " << result.first_reason << ", the test expects "
         << spec.expect_first_reason;
    h.fail(text.str());
  }
  slot.tag = result.tag;

  h.expect_register(ILM_REG_LAST_TAG, uint32_t(result.tag) | ILM_LAST_TAG_VALID, "LAST_TAG after commit");
  const uint32_t malformed = h.read(ILM_REG_IRQ_STATUS) & ILM_IRQ_MALFORMED;
  if (result.drop_mask) {
    if (!malformed) h.fail("commit dropped descriptors but IRQ_STATUS.MALFORMED is clear");
    const uint32_t info = uint32_t(result.first_index) |
                          (uint32_t(result.first_reason) << ILM_MAL_INFO_REASON_SHIFT) |
                          (uint32_t(result.drop_mask) << ILM_MAL_INFO_DROPPED_SHIFT);
    h.expect_register(ILM_REG_MAL_INFO, info, "MAL_INFO after commit");
    h.clear_irq(ILM_IRQ_MALFORMED);
  } else if (malformed) {
    h.fail("IRQ_STATUS.MALFORMED set by a commit that drops nothing");
  }
}

std::vector<Beat> estimate_block(Harness& h, const ilm::QuantizedPrb& est, int prb, int dir, int tag,
                                 int layers) {
  const ilm::Config& cfg = h.config();
  const int beats = h.beats_per_vector();
  const int width = h.ports_per_beat();
  const uint32_t user = uint32_t(prb) | (uint32_t(dir) << 9) | ((uint32_t(est.exponent) & 63) << 10) |
                        (uint32_t(tag & 0xff) << 16);
  std::vector<Beat> block;
  for (int c = 0; c < layers; ++c)
    for (int b = 0; b < beats; ++b) {
      Beat beat;
      for (int i = 0; i < width; ++i)
        beat.data[size_t(i)] = pack_sample(est.h[size_t(c) * cfg.ports + size_t(width * b + i)]);
      beat.user = user;
      block.push_back(beat);
    }
  block.back().last = true;
  return block;
}

std::vector<std::vector<Beat>> estimate_blocks(Harness& h, const Slot& slot) {
  std::vector<std::vector<Beat>> blocks;
  for (int prb = 0; prb < h.config().prbs; ++prb) {
    const int a = slot.owner[prb];
    if (a < 0) continue;
    blocks.push_back(estimate_block(h, slot.estimate[prb], prb, ILM_DIR_UL, slot.tag, slot.allocations[a].layers));
  }
  return blocks;
}

std::vector<Beat> raw_block(Harness& h, int prb, int dir, int tag, int columns) {
  const uint32_t user = uint32_t(prb) | (uint32_t(dir) << 9) | (uint32_t(tag & 0xff) << 16);
  std::vector<Beat> block;
  for (int c = 0; c < columns * h.beats_per_vector(); ++c) {
    Beat beat;
    for (int i = 0; i < h.ports_per_beat(); ++i) beat.data[size_t(i)] = uint32_t(h.rng()());
    beat.user = user;
    block.push_back(beat);
  }
  block.back().last = true;
  return block;
}

void push_block(Harness& h, const std::vector<Beat>& block) {
  for (const Beat& beat : block) h.ce.push(beat);
}

void push_estimates(Harness& h, const Slot& slot) {
  for (const auto& block : estimate_blocks(h, slot)) push_block(h, block);
}

std::vector<Packet> symbol_packets(Harness& h, Slot& slot) {
  const ilm::Config& cfg = h.config();
  const int ports = cfg.ports;
  const int beats = h.beats_per_vector();
  const int width = h.ports_per_beat();
  ilm::Rng rng(slot.rng_seed ^ 0x5eedull);
  std::vector<Packet> packets;
  slot.bits.clear();
  for (size_t n = 0; n < slot.ul_symbols.size(); ++n) {
    const int symbol = slot.ul_symbols[n];
    Packet packet;
    packet.symbol = symbol;
    for (int sc = 0; sc < cfg.prbs * ilm::kScPerPrb; ++sc) {
      const int prb = sc / ilm::kScPerPrb;
      const int a = slot.owner[prb];
      std::vector<ilm::cint> y;
      if (a >= 0) {
        const Allocation& alloc = slot.allocations[a];
        std::vector<ilm::cdouble> x(alloc.layers);
        for (int k = 0; k < alloc.layers; ++k) {
          ilm::QamSymbols qam = ilm::qam_symbols(alloc.layer_code[k], 1, rng);
          x[k] = qam.value[0];
          std::vector<uint8_t>& bits = slot.bits[alloc.layer_ue[k]];
          for (int b = 0; b < ilm::mod_bits(alloc.layer_code[k]); ++b) bits.push_back((qam.bits[0] >> b) & 1);
        }
        y = ilm::receive(slot.channel[prb], ports, alloc.layers, x, slot.sigma, rng, nullptr);
      } else {
        y = ilm::receive({}, ports, 0, {}, slot.sigma, rng, nullptr);
      }
      for (int b = 0; b < beats; ++b) {
        Beat beat;
        for (int i = 0; i < width; ++i) beat.data[size_t(i)] = pack_sample(y[size_t(width * b + i)]);
        beat.user = uint32_t(symbol);
        packet.beats.push_back(beat);
      }
    }
    packet.beats.front().user |= n == 0 ? 0x10u : 0u;
    packet.beats.back().last = true;
    packets.push_back(packet);
  }
  return packets;
}

void push_packets(Harness& h, const std::vector<Packet>& packets, uint64_t period) {
  uint64_t release = h.cycle();
  for (const Packet& packet : packets)
    for (Beat beat : packet.beats) {
      beat.not_before = release;
      release += period;
      h.rx.push(beat);
    }
}

void expect_slot_bits(Harness& h, const Slot& slot) {
  for (const auto& [ue, bits] : slot.bits) h.expect_bits(slot.tag, ue, bits, slot.spec.max_ber);
}

Slot start_slot(Harness& h, const SlotSpec& spec, bool check_bits) {
  Slot slot = plan_slot(h, spec);
  commit_slot(h, slot);
  push_estimates(h, slot);
  std::vector<Packet> packets = symbol_packets(h, slot);
  push_packets(h, packets);
  if (check_bits) expect_slot_bits(h, slot);
  return slot;
}

uint32_t read_status(Harness& h) { return h.read(ILM_REG_STATUS); }

void wait_active(Harness& h, int tag, uint64_t limit) {
  const uint64_t start = h.cycle();
  while (true) {
    const uint32_t status = read_status(h);
    if ((status & ILM_STATUS_ACTIVE_VALID) &&
        int((status & ILM_STATUS_ACTIVE_TAG_MASK) >> ILM_STATUS_ACTIVE_TAG_SHIFT) == tag)
      return;
    if (h.cycle() - start > limit)
      h.fail("slot " + std::to_string(tag) + " not ACTIVE within " + std::to_string(limit) + " cycles");
  }
}

}  // namespace tb
