#include <cmath>
#include <cstdlib>

#include "common.h"

using namespace tb;

namespace {

struct Part {
  int mant = 0;
  int exp = 0;
  double value() const { return std::ldexp(double(mant), exp); }
};

// largest real or imaginary estimate part of a PRB, in units of y
Part largest_part(const Slot& slot, int prb) {
  Part part;
  const ilm::QuantizedPrb& est = slot.estimate[prb];
  for (const ilm::cint& value : est.h)
    part.mant = std::max({part.mant, std::abs(value.real()), std::abs(value.imag())});
  part.exp = est.exponent;
  return part;
}

// extremes of the per-PRB largest part over the allocated PRBs
void largest_parts(const Slot& slot, Part& smallest, Part& largest) {
  bool first = true;
  for (size_t prb = 0; prb < slot.owner.size(); ++prb) {
    if (slot.owner[prb] < 0) continue;
    const Part part = largest_part(slot, int(prb));
    if (first || part.value() < smallest.value()) smallest = part;
    if (first || part.value() > largest.value()) largest = part;
    first = false;
  }
}

void set_sigma(Slot& slot, int mant, int exp, double noise) {
  if (mant > 0xffff || exp < -32 || exp > 31) {
    slot.spec.sigma_mant = 0;
    slot.spec.sigma_exp = 0;
    return;
  }
  slot.spec.sigma_given = true;
  slot.spec.sigma_mant = uint16_t(mant);
  slot.spec.sigma_exp = exp;
  slot.sigma = noise;
}

Slot run_slot(Harness& h, Slot slot, bool check_bits) {
  wait_write_page(h, 800000);
  commit_slot(h, slot);
  push_estimates(h, slot);
  push_packets(h, symbol_packets(h, slot));
  if (check_bits) expect_slot_bits(h, slot);
  return slot;
}

}  // namespace

ILM_TEST(identical_channels) {
  enable_interrupts(h);
  const int n = h.config().prbs;
  SlotSpec spec = spec_with(uplink_map(3, 2), ILM_GROUP_SIZE_1);
  spec.spread = ChannelSpread::Allocation;
  add_ue(spec, 0, uplink_ue(0, n / 2, 1, ILM_MOD_QAM16));
  add_ue(spec, 1, uplink_ue(0, n / 2, 1, ILM_MOD_QAM16));
  add_ue(spec, 2, uplink_ue(n / 2, n / 2, 2, ILM_MOD_QPSK));
  add_ue(spec, 3, uplink_ue(n / 2, n / 2, 2, ILM_MOD_QPSK));
  spec.same_channel = {{1, 0}, {3, 2}};
  spec.snr_db = 30;
  run_slot(h, plan_slot(h, spec), false);

  // the lower end of the noise range, where identical channels leave r_kk near sigma
  Slot low = plan_slot(h, spec);
  Part smallest, largest;
  largest_parts(low, smallest, largest);
  set_sigma(low, largest.mant, largest.exp - 8, largest.value() / 256.0);
  if (!low.spec.sigma_given) h.fail("test error: lower-end SIGMA not representable");
  run_slot(h, low, false);
  h.finish();
  h.expect_irq(0, "after identical channels");
}

ILM_TEST(sigma_range) {
  enable_interrupts(h);
  const int n = h.config().prbs;
  SlotSpec spec = spec_with(uplink_map(6, 2), ILM_GROUP_SIZE_2);
  spec.spread = ChannelSpread::Allocation;
  add_ue(spec, 4, uplink_ue(0, n / 2, h.config().layers, ILM_MOD_QAM16));
  add_ue(spec, 9, uplink_ue(n / 2, n / 2, 2, ILM_MOD_QAM64));
  Part smallest, largest;

  // sigma / h_max at 2^-8 for the strongest group
  Slot low = plan_slot(h, spec);
  largest_parts(low, smallest, largest);
  set_sigma(low, largest.mant, largest.exp - 8, largest.value() / 256.0);
  if (!low.spec.sigma_given) h.fail("test error: lower-end SIGMA not representable");
  low.spec.max_ber = 0.02;
  run_slot(h, low, true);

  // sigma / h_max at 2^4 for the weakest group, with the noise of a normal slot
  Slot high = plan_slot(h, spec);
  largest_parts(high, smallest, largest);
  set_sigma(high, smallest.mant, smallest.exp + 4, smallest.value() / 30.0);
  if (!high.spec.sigma_given) h.fail("test error: upper-end SIGMA not representable");
  run_slot(h, high, false);

  // SIGMA of zero is below the range
  Slot zero = plan_slot(h, spec);
  zero.spec.sigma_given = true;
  zero.spec.sigma_mant = 0;
  zero.spec.sigma_exp = 0;
  zero.sigma = largest.value() / 100.0;
  run_slot(h, zero, false);
  h.finish();
  h.expect_irq(0, "after the noise-range slots");
}

ILM_TEST(full_scale) {
  enable_interrupts(h);
  const int n = h.config().prbs;
  SlotSpec spec = spec_with(uplink_map(0, 2), ILM_GROUP_SIZE_1);
  spec.full_scale = true;
  spec.estimate_scale = 1.0 / 32;
  spec.llr_scale = 4095;
  add_ue(spec, 0, uplink_ue(0, n, 2, ILM_MOD_QAM256));
  add_ue(spec, 1, uplink_ue(0, n, h.config().layers - 2, ILM_MOD_QAM64));

  Slot first = plan_slot(h, spec);
  for (ilm::QuantizedPrb& est : first.estimate)
    if (!est.h.empty()) est.h[0] = ilm::cint(-32768, -32768);
  run_slot(h, first, false);
  h.finish();
  if (h.model().sfa_sat() == 0 || h.model().llr_clip() == 0)
    h.fail("test error: full-scale stimulus saturated no combiner output or LLR in the model");

  // counters clear on any full-strobe write
  h.write(ILM_REG_SFA_SAT, 0, 0x1, true);
  h.write(ILM_REG_LLR_CLIP, 0, 0x8, true);
  h.check_counters();
  for (uint32_t address : {ILM_REG_SFA_SAT, ILM_REG_LLR_CLIP, ILM_REG_TX_CLIP, ILM_REG_WEIGHT_SAT}) {
    h.write(address, 0x12345678);
    h.expect_register(address, 0, "counter after a write");
  }
  h.check_counters();

  Slot second = plan_slot(h, spec);
  run_slot(h, second, false);
  h.finish();
  h.expect_irq(0, "after the full-scale slots");
}

ILM_TEST(tied_norms) {
  enable_interrupts(h);
  const int n = h.config().prbs;
  SlotSpec single = spec_with(uplink_map(1, 2), ILM_GROUP_SIZE_1);
  single.tied_norms = true;
  single.snr_db = 36;
  single.max_ber = 0.25;
  add_ue(single, 0, uplink_ue(0, n, h.config().layers, ILM_MOD_QAM16));
  run_slot(h, plan_slot(h, single), true);

  SlotSpec shared = spec_with(uplink_map(4, 2), ILM_GROUP_SIZE_2);
  shared.tied_norms = true;
  shared.snr_db = 36;
  shared.max_ber = 0.25;
  add_ue(shared, 1, uplink_ue(0, n, h.config().layers / 2, ILM_MOD_QPSK));
  add_ue(shared, 2, uplink_ue(0, n, h.config().layers / 2, ILM_MOD_QAM16));
  run_slot(h, plan_slot(h, shared), true);
  h.finish();
  h.expect_irq(0, "after the tied-norm slots");
}

namespace {

SlotSpec in_mode(SlotSpec spec, int mode, int list_size) {
  for (auto& [index, desc] : spec.descriptors) {
    desc.mode = mode;
    desc.list_size = list_size;
  }
  return spec;
}

}  // namespace

// the corner cases of the specification in decision-feedback and Chase modes
ILM_TEST(detect_corners) {
  enable_interrupts(h);
  h.llr.random_stalls(0.8, 0.001, 20, 200);
  const int n = h.config().prbs;
  const int layers = h.config().layers;
  for (int mode : {int(ILM_MODE_DF), int(ILM_MODE_CHASE)}) {
    const int list_size = mode == ILM_MODE_CHASE ? 8 : 1;

    // two users with identical channels, at a normal and at the lowest noise level
    SlotSpec same = spec_with(uplink_map(3, 2), ILM_GROUP_SIZE_1);
    same.spread = ChannelSpread::Allocation;
    add_ue(same, 0, uplink_ue(0, n / 2, 1, ILM_MOD_QAM16));
    add_ue(same, 1, uplink_ue(0, n / 2, 1, ILM_MOD_QAM16));
    add_ue(same, 2, uplink_ue(n / 2, n / 2, 2, ILM_MOD_QPSK));
    add_ue(same, 3, uplink_ue(n / 2, n / 2, 2, ILM_MOD_QPSK));
    same.same_channel = {{1, 0}, {3, 2}};
    same.snr_db = 30;
    same = in_mode(same, mode, list_size);
    run_slot(h, plan_slot(h, same), false);
    Slot low = plan_slot(h, same);
    Part smallest, largest;
    largest_parts(low, smallest, largest);
    set_sigma(low, largest.mant, largest.exp - 8, largest.value() / 256.0);
    if (!low.spec.sigma_given) h.fail("test error: lower-end SIGMA not representable");
    run_slot(h, low, false);

    // SIGMA at both ends of its range
    SlotSpec range = spec_with(uplink_map(6, 2), ILM_GROUP_SIZE_2);
    range.spread = ChannelSpread::Allocation;
    add_ue(range, 4, uplink_ue(0, n / 2, layers, ILM_MOD_QAM16));
    add_ue(range, 9, uplink_ue(n / 2, n / 2, 2, ILM_MOD_QAM64));
    range = in_mode(range, mode, list_size);
    Slot bottom = plan_slot(h, range);
    largest_parts(bottom, smallest, largest);
    set_sigma(bottom, largest.mant, largest.exp - 8, largest.value() / 256.0);
    if (!bottom.spec.sigma_given) h.fail("test error: lower-end SIGMA not representable");
    bottom.spec.max_ber = 0.05;
    run_slot(h, bottom, true);
    Slot top = plan_slot(h, range);
    largest_parts(top, smallest, largest);
    set_sigma(top, smallest.mant, smallest.exp + 4, smallest.value() / 30.0);
    if (!top.spec.sigma_given) h.fail("test error: upper-end SIGMA not representable");
    run_slot(h, top, false);

    // full-scale saturated inputs
    SlotSpec full = spec_with(uplink_map(0, 2), ILM_GROUP_SIZE_1);
    full.full_scale = true;
    full.estimate_scale = 1.0 / 32;
    full.llr_scale = 4095;
    add_ue(full, 0, uplink_ue(0, n, 2, ILM_MOD_QAM256));
    add_ue(full, 1, uplink_ue(0, n, layers - 2, ILM_MOD_QAM64));
    full = in_mode(full, mode, list_size);
    Slot saturated = plan_slot(h, full);
    for (ilm::QuantizedPrb& est : saturated.estimate)
      if (!est.h.empty()) est.h[0] = ilm::cint(-32768, -32768);
    run_slot(h, saturated, false);

    // tied column norms
    SlotSpec tied = spec_with(uplink_map(1, 2), ILM_GROUP_SIZE_1);
    tied.tied_norms = true;
    tied.snr_db = 36;
    tied.max_ber = 0.25;
    add_ue(tied, 5, uplink_ue(0, n, layers, ILM_MOD_QAM16));
    tied = in_mode(tied, mode, list_size);
    run_slot(h, plan_slot(h, tied), true);
    h.finish(800000);
  }
  if (h.model().llr_clip() == 0) h.fail("test error: the full-scale slots clipped no LLR in the model");
  h.expect_irq(0, "after the corner slots");
}

// a Chase slot made late, then a decision-feedback slot with another allocation committed meanwhile
ILM_TEST(detect_late_mode_change) {
  enable_interrupts(h);
  const int n = h.config().prbs;
  h.ce.set_gaps(0.3, 6);
  SlotSpec first_spec = spec_with(uplink_map(2, 2), ILM_GROUP_SIZE_1);
  add_ue(first_spec, 0, uplink_ue(0, n, 2, ILM_MOD_QAM16, ILM_MODE_CHASE, 6));
  add_ue(first_spec, 1, uplink_ue(0, n, 1, ILM_MOD_QPSK, ILM_MODE_CHASE, 6));
  first_spec.snr_db = 22;
  first_spec.max_ber = 0.1;
  Slot first = plan_slot(h, first_spec);
  commit_slot(h, first);
  h.write(ILM_REG_DEADLINE, 30);
  std::vector<std::vector<Beat>> blocks = estimate_blocks(h, first);
  for (int b = 0; b < 3; ++b) push_block(h, blocks[size_t(b)]);
  h.wait_until([&] { return h.ce.idle(); }, 5000, "three estimate blocks");
  h.run(300);
  h.expect_irq(ILM_IRQ_LATE_JOB, "jobs not retired 30 cycles after the first estimate beat");
  h.clear_irq(ILM_IRQ_LATE_JOB);

  SlotSpec second_spec = spec_with(uplink_map(4, 3), ILM_GROUP_SIZE_4);
  add_ue(second_spec, 7, uplink_mixed(0, n / 2, {ILM_MOD_QAM64, ILM_MOD_QAM256}));
  add_ue(second_spec, 8, uplink_ue(n / 2, n - n / 2, 1, ILM_MOD_QAM16));
  for (auto& [index, desc] : second_spec.descriptors) desc.mode = ILM_MODE_DF;
  second_spec.snr_db = 24;
  second_spec.max_ber = 0.1;
  Slot second = plan_slot(h, second_spec);
  commit_slot(h, second);
  h.write(ILM_REG_DEADLINE, ILM_DEADLINE_RESET);

  for (size_t b = 3; b < blocks.size(); ++b) push_block(h, blocks[b]);
  push_packets(h, symbol_packets(h, first));
  expect_slot_bits(h, first);
  push_estimates(h, second);
  push_packets(h, symbol_packets(h, second));
  expect_slot_bits(h, second);
  h.finish(800000);
  h.expect_irq(0, "after the slots");
  h.expect_register(ILM_REG_LATE_TAG, uint32_t(first.tag), "LATE_TAG");
}

// jobs of every mode alternate between the lanes under estimate backpressure, estimate gaps and output
// stalls, then a reset lands while a slot's estimates are loading
ILM_TEST(detect_weight_order) {
  enable_interrupts(h);
  h.llr.random_stalls(0.6, 0.003, 50, 600);
  const ilm::Config& cfg = h.config();
  auto mixed = [&](int shift) {
    SlotSpec spec = spec_with(uplink_map(1 + shift, 2), ILM_GROUP_SIZE_1);
    spec.spread = ChannelSpread::Prb;
    spec.snr_db = 34;
    spec.max_ber = 0.2;
    const int ranges = std::min(16, cfg.prbs);
    const int width = cfg.prbs / ranges;
    for (int r = 0; r < ranges; ++r) {
      const int start = r * width;
      const int count = r + 1 == ranges ? cfg.prbs - start : width;
      const int mode = (r + shift) % 3;
      const int layers = 1 + (r * 3 + shift) % cfg.layers;
      ilm::Descriptor desc = uplink_ue(start, count, layers, 1, mode, 1 + (r + shift) % 8);
      for (int k = 0; k < layers; ++k) desc.layer_code[k] = 1 + (r + k) % 4;
      add_ue(spec, r, desc);
    }
    return spec;
  };
  auto run = [&](const SlotSpec& spec) {
    wait_write_page(h, 800000);
    start_slot(h, spec);
  };
  // estimates offered back to back, so the block holds them back, then with gaps
  run(mixed(0));
  h.ce.set_gaps(0.4, 12);
  run(mixed(1));
  h.finish(800000);

  // reset while the next slot's estimates are half accepted
  Slot cut = plan_slot(h, mixed(2));
  commit_slot(h, cut);
  std::vector<std::vector<Beat>> blocks = estimate_blocks(h, cut);
  for (size_t b = 0; b < blocks.size() / 2; ++b) push_block(h, blocks[b]);
  h.wait_until([&] { return h.ce.idle(); }, 200000, "half of the estimate blocks");
  h.assert_reset();
  h.run(4);
  h.release_reset();
  h.run(2);
  enable_interrupts(h);
  run(mixed(0));
  h.finish(800000);
  h.expect_irq(0, "after the slot that follows the reset");
}
