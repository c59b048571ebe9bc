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
