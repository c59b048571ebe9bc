#include <algorithm>
#include <vector>

#include "common.h"

using namespace tb;

namespace {

uint32_t map_of(std::initializer_list<int> symbols) {
  uint8_t kinds[ILM_NUM_SYMBOLS] = {};
  for (int s : symbols) kinds[s] = ILM_SYM_UL;
  return ilm_symbol_map(kinds);
}

// random allocations over the carrier, every UE index used once
SlotSpec random_spec(Harness& h) {
  const ilm::Config& cfg = h.config();
  SlotSpec spec;
  spec.group_code = h.uniform(0, 2);
  const int group = 1 << spec.group_code;
  uint8_t kinds[ILM_NUM_SYMBOLS] = {};
  const int symbols = h.uniform(1, 3);
  for (int n = 0; n < symbols; ++n) kinds[h.uniform(0, ILM_NUM_SYMBOLS - 1)] = ILM_SYM_UL;
  spec.symbol_map = ilm_symbol_map(kinds);
  spec.spread = spec.group_code == 0 ? ChannelSpread(h.uniform(0, 2)) : ChannelSpread::Group;
  spec.snr_db = 36;
  spec.max_ber = 0.15;

  std::vector<int> free_ues;
  for (int ue = 0; ue < 16; ++ue) free_ues.push_back(ue);
  std::shuffle(free_ues.begin(), free_ues.end(), h.rng());
  int prb = 0;
  while (prb < cfg.prbs && !free_ues.empty()) {
    const int groups_left = (cfg.prbs - prb + group - 1) / group;
    const int count = std::min(cfg.prbs - prb, group * h.uniform(1, std::max(1, groups_left / 2)));
    if (h.uniform(0, 3) == 0) {
      prb += count;
      continue;
    }
    const int mode = h.uniform(0, 2);
    const int list_size = h.uniform(1, 8);
    int remaining = h.uniform(1, cfg.layers);
    while (remaining > 0 && !free_ues.empty()) {
      const int layers = h.uniform(1, remaining);
      const int ue = free_ues.back();
      free_ues.pop_back();
      ilm::Descriptor desc = uplink_ue(prb, count, layers, 1, mode, list_size);
      for (int k = 0; k < layers; ++k) desc.layer_code[k] = h.uniform(1, 4);
      add_ue(spec, ue, desc);
      remaining -= layers;
    }
    prb += count;
  }
  return spec;
}

}  // namespace

ILM_TEST(lmmse_single_ue) {
  enable_interrupts(h);
  h.llr.random_stalls(0.8, 0.001, 20, 200);
  h.ce.set_gaps(0.2, 5);
  h.rx.set_gaps(0.1, 3);
  const int n = h.config().prbs;

  std::vector<SlotSpec> specs;
  SlotSpec qpsk = spec_with(map_of({0, 1, 3}), ILM_GROUP_SIZE_1);
  add_ue(qpsk, 0, uplink_ue(0, n, 1, ILM_MOD_QPSK));
  specs.push_back(qpsk);

  SlotSpec mixed = spec_with(map_of({1, 2, 4, 5}), ILM_GROUP_SIZE_2);
  add_ue(mixed, 3, uplink_mixed(0, n, {ILM_MOD_QAM16, ILM_MOD_QAM64}));
  specs.push_back(mixed);

  SlotSpec wide = spec_with(map_of({0, 13}), ILM_GROUP_SIZE_4);
  add_ue(wide, 7, uplink_mixed(4, 16, {ILM_MOD_QAM256, ILM_MOD_QAM256, ILM_MOD_QAM64, ILM_MOD_QPSK}));
  wide.snr_db = 38;
  specs.push_back(wide);

  SlotSpec narrow = spec_with(map_of({6, 7, 8}), ILM_GROUP_SIZE_1);
  add_ue(narrow, 15, uplink_mixed(8, 8, {ILM_MOD_QPSK, ILM_MOD_QAM16, ILM_MOD_QAM256}));
  narrow.spread = ChannelSpread::Prb;
  narrow.snr_db = 38;
  specs.push_back(narrow);

  for (const SlotSpec& spec : specs) {
    wait_write_page(h, 200000);
    start_slot(h, spec);
  }
  h.finish();
  h.expect_irq(0, "after four clean slots");
}

ILM_TEST(lmmse_multi_ue) {
  enable_interrupts(h);
  offer_downlink(h, 1);
  h.llr.random_stalls(0.7, 0.002, 50, 400);
  h.ce.set_gaps(0.3, 8);
  h.rx.set_gaps(0.2, 4);

  SlotSpec first = spec_with(map_of({0, 1, 4, 9}), ILM_GROUP_SIZE_2);
  add_ue(first, 0, uplink_ue(0, 8, 1, ILM_MOD_QPSK));
  add_ue(first, 1, uplink_mixed(0, 8, {ILM_MOD_QAM16, ILM_MOD_QAM64}));
  add_ue(first, 2, uplink_ue(8, 8, 1, ILM_MOD_QAM256));
  add_ue(first, 5, uplink_mixed(8, 8, {ILM_MOD_QPSK, ILM_MOD_QAM16, ILM_MOD_QAM64}));
  add_ue(first, 9, uplink_ue(16, 8, 2, ILM_MOD_QAM64));
  first.snr_db = 38;

  SlotSpec second = spec_with(map_of({2, 3, 12}), ILM_GROUP_SIZE_4);
  add_ue(second, 4, uplink_ue(0, 12, 2, ILM_MOD_QAM16));
  add_ue(second, 11, uplink_ue(0, 12, 2, ILM_MOD_QPSK));
  add_ue(second, 6, uplink_mixed(12, 12, {ILM_MOD_QAM256}));
  add_ue(second, 3, uplink_mixed(12, 12, {ILM_MOD_QAM64, ILM_MOD_QPSK}));
  add_ue(second, 14, uplink_mixed(12, 12, {ILM_MOD_QAM16}));
  second.snr_db = 38;

  start_slot(h, first);
  start_slot(h, second);
  h.finish();
  h.expect_irq(0, "after two clean slots");
}

ILM_TEST(back_to_back) {
  enable_interrupts(h);
  h.llr.random_stalls(0.6, 0.002, 20, 600);
  h.ce.set_gaps(0.1, 3);
  h.rx.set_gaps(0.05, 2);
  for (int slot = 0; slot < 7; ++slot) {
    wait_write_page(h, 400000);
    start_slot(h, random_spec(h));
  }
  h.finish();
  h.expect_irq(0, "after seven random slots");
}

// eight one-layer 256QAM UEs, in two co-scheduled groups where the configuration has four layers
ILM_TEST(eight_ue_backpressure) {
  enable_interrupts(h);

  // weight latency is measured by ref_weight_latency, so LATE_JOB is kept out of this test
  h.write(ILM_REG_DEADLINE, ILM_DEADLINE_MASK);
  h.llr.random_stalls(0.5, 0.003, 200, 3000);
  const int n = h.config().prbs;
  const int per_group = h.config().layers;
  const int groups = 8 / per_group;
  for (int slot = 0; slot < 2; ++slot) {
    SlotSpec spec = spec_with(map_of({1, 5, 10}), slot == 0 ? ILM_GROUP_SIZE_1 : ILM_GROUP_SIZE_2);
    spec.snr_db = 40;
    for (int ue = 0; ue < 8; ++ue) {
      const int g = ue / per_group;
      const int start = g * (n / groups) / 2 * 2;
      const int end = g + 1 == groups ? n : (g + 1) * (n / groups) / 2 * 2;
      add_ue(spec, ue, uplink_ue(start, end - start, 1, ILM_MOD_QAM256));
    }
    start_slot(h, spec);
  }
  h.finish(2000000);
  h.expect_irq(0, "after two slots under backpressure");
}

// odd PRB counts and three symbols leave eight LLRs in every UE's last beat
ILM_TEST(sixteen_ue_partial_beats) {
  enable_interrupts(h);
  h.llr.random_stalls(0.9, 0.0, 0, 0);
  const int n = h.config().prbs;
  const int ues_per_range = h.config().layers;
  const int ranges = 16 / ues_per_range;
  std::vector<int> starts;
  if (n == 24) {
    starts = {0, 1, 4, 9, 24};
  } else {
    starts = {0, 1, 4, 9, 16, 25, 36, 49, 64, 81, 100, 121, 144, 169, 196, 225, n};
  }
  SlotSpec spec = spec_with(map_of({3, 7, 12}), ILM_GROUP_SIZE_1);
  for (int ue = 0; ue < 16; ++ue) {
    const int range = ue / ues_per_range;
    if (range >= ranges) break;
    add_ue(spec, ue, uplink_ue(starts[range], starts[range + 1] - starts[range], 1, ILM_MOD_QAM64));
  }
  spec.snr_db = 36;
  start_slot(h, spec);

  // the decoder stops near the end of the slot
  h.wait_until([&] { return h.rx.queued() < size_t(40 * h.beats_per_vector()); }, 400000, "the slot's last vectors");
  h.llr.hold_until = h.cycle() + 6000;
  h.finish();
  h.expect_irq(0, "after the slot");
}

ILM_TEST(per_prb_line_rate) {
  enable_interrupts(h);
  h.llr.always_ready();
  const int n = h.config().prbs;
  SlotSpec spec = spec_with(map_of({0, 1, 3, 4, 5, 6, 7, 8, 9, 10, 12, 13}), ILM_GROUP_SIZE_1);
  spec.spread = ChannelSpread::Prb;
  spec.snr_db = 38;
  const int half = h.config().layers / 2;
  add_ue(spec, 2, uplink_ue(0, n, half, ILM_MOD_QAM16));
  add_ue(spec, 12, uplink_ue(0, n, h.config().layers - half, ILM_MOD_QAM64));

  Slot slot = plan_slot(h, spec);
  commit_slot(h, slot);
  push_estimates(h, slot);
  wait_active(h, slot.tag, 2000000);

  // the source offers one vector every 4 cycles, the line rate
  const uint64_t period = 4 / uint64_t(h.beats_per_vector());
  h.clear_accepts();
  push_packets(h, symbol_packets(h, slot), period);
  expect_slot_bits(h, slot);
  h.wait_until([&] { return h.rx.idle(); }, 4000000, "the slot's symbols");
  const uint64_t waits = h.rx_stall_cycles();
  log_waits(h, 4 / uint64_t(h.beats_per_vector()), size_t(h.config().prbs) * 12 * size_t(h.beats_per_vector()));
  h.figure("per_prb_line_rate input wait cycles inside the slot", double(waits), "cycles",
           "specification limit 0", waits == 0);
  h.finish();
  if (waits != 0) h.fail("s_axis_rx held tready low for " + std::to_string(waits) + " cycles against a line-rate source");
}
