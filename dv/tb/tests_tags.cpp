#include <string>
#include <vector>

#include "common.h"

using namespace tb;

namespace {

// two uplink UEs over the carrier in one-PRB groups, two and all layers, so every block is two
// or Lmax beats long
SlotSpec two_ue_slot(Harness& h, int symbol) {
  const int n = h.config().prbs;
  SlotSpec spec = spec_with(uplink_map(symbol, 2), ILM_GROUP_SIZE_1);
  spec.snr_db = 30;
  spec.max_ber = 0.1;
  add_ue(spec, 3, uplink_ue(0, n / 2, 2, ILM_MOD_QAM16, ILM_MODE_LMMSE));
  add_ue(spec, 9, uplink_ue(n / 2, n - n / 2, h.config().layers, ILM_MOD_QAM64, ILM_MODE_CHASE, 4));
  return spec;
}

void empty_commits(Harness& h, int count) {
  for (int n = 0; n < count; ++n) {
    wait_write_page(h, 100000);
    if (h.commit().status != ilm::kCommitOk) h.fail("empty commit refused");
  }
}

// the estimator has sent two whole blocks of the pending slot and one beat of the third
void wait_mid_block(Harness& h) {
  const size_t taken = 2 * 2 * size_t(h.beats_per_vector()) + 1;
  h.wait_until([&] { return h.ce_accepts().size() >= taken; }, 200000, "two and a half estimate blocks");
  if (h.ce_accepts().size() != taken || h.ce.idle()) h.fail("test error: s_axis_ce is not mid-block at the reset");
}

size_t count_causes(Harness& h, size_t mark, int cause) {
  size_t count = 0;
  const auto& events = h.model().framing();
  for (size_t i = mark; i < events.size(); ++i) count += events[i].cause == cause;
  return count;
}

}  // namespace

// Software continues the tags across the reset with NEXT_TAG, so the blocks of the two slots cut by
// the reset, the rest of the cut block among them, are STALE against the first slot after it.
ILM_TEST(reset_estimates_next_tag) {
  h.llr.random_stalls(0.7, 0.002, 20, 300);
  h.ce.set_gaps(0.1, 3);
  enable_interrupts(h);
  empty_commits(h, 20);

  wait_write_page(h, 100000);
  Slot a = plan_slot(h, two_ue_slot(h, 1));
  commit_slot(h, a);
  wait_write_page(h, 100000);
  Slot b = plan_slot(h, two_ue_slot(h, 4));
  commit_slot(h, b);
  const int last_tag = b.tag;
  const size_t a_blocks = estimate_blocks(h, a).size();
  const size_t b_blocks = estimate_blocks(h, b).size();
  h.clear_accepts();
  push_estimates(h, a);
  push_estimates(h, b);
  wait_mid_block(h);

  h.assert_reset();
  h.run(uint64_t(3 + h.uniform(0, 3)));

  // the new slot's estimates queue behind those of the cut slots
  Slot c = plan_slot(h, two_ue_slot(h, 2));
  c.tag = (last_tag + 1) & 0xff;
  push_estimates(h, c);
  const size_t mark = h.model().framing().size();
  h.release_reset();
  h.run(2);

  // NEXT_TAG has its setup phase in the first cycle after the quiet cycles
  h.write(ILM_REG_NEXT_TAG, uint32_t(c.tag));
  enable_interrupts(h);
  h.expect_register(ILM_REG_NEXT_TAG, uint32_t(c.tag), "NEXT_TAG written after reset");
  const int expected_tag = c.tag;
  commit_slot(h, c);
  if (c.tag != expected_tag) h.fail("model: commit after the NEXT_TAG write has tag " + std::to_string(c.tag));
  h.expect_register(ILM_REG_LAST_TAG, uint32_t(c.tag) | ILM_LAST_TAG_VALID, "LAST_TAG of the first commit");
  h.expect_register(ILM_REG_NEXT_TAG, uint32_t((c.tag + 1) & 0xff), "NEXT_TAG after the first commit");
  push_packets(h, symbol_packets(h, c));
  expect_slot_bits(h, c);
  h.finish(800000);

  // the rest of the cut block counts as one block
  const size_t stale = (a_blocks - 2) + b_blocks;
  const size_t seen = count_causes(h, mark, ILM_FRM_CE_STALE);
  if (seen != stale || h.model().framing().size() - mark != stale)
    h.fail("model: " + std::to_string(seen) + " STALE blocks among " + std::to_string(h.model().framing().size() - mark) +
           " framing events, expected " + std::to_string(stale) + " and nothing else");
  expect_framing(h, ILM_FRM_CE_STALE, "blocks of the slots cut by reset");
  h.expect_irq(0, "after the slot that follows the reset");
}

// With NEXT_TAG left at 0, the rest of the cut slot's blocks (tag 1) ends the walk of the first
// slot after the reset, which runs on zero estimates, and becomes the estimates of the slot that
// gets tag 1.
ILM_TEST(reset_estimates_tag_zero) {
  h.llr.random_stalls(0.7, 0.002, 20, 300);
  enable_interrupts(h);
  empty_commits(h, 1);

  wait_write_page(h, 100000);
  Slot a = plan_slot(h, two_ue_slot(h, 1));
  commit_slot(h, a);
  if (a.tag != 1) h.fail("model: cut slot has tag " + std::to_string(a.tag));
  h.clear_accepts();
  push_estimates(h, a);
  wait_mid_block(h);

  h.assert_reset();
  h.run(uint64_t(3 + h.uniform(0, 3)));
  const size_t mark = h.model().framing().size();
  h.release_reset();
  h.run(2);
  enable_interrupts(h);
  h.expect_register(ILM_REG_NEXT_TAG, 0, "NEXT_TAG after reset");

  // the first slot sends no estimates of its own
  uint64_t zero_beats = 0;
  h.llr_monitor = [&](const ilm::LlrBeat& beat) {
    if (beat.tag != 0) return;
    ++zero_beats;
    for (int j = 0; j < h.llr_per_beat(); ++j)
      if (((uint64_t(beat.keep) >> j) & 1) && beat.llr[size_t(j)] != 0) h.fail("an LLR of the slot on zero estimates is nonzero");
  };
  wait_write_page(h, 100000);
  Slot c = plan_slot(h, two_ue_slot(h, 2));
  commit_slot(h, c);
  if (c.tag != 0) h.fail("model: first commit after reset has tag " + std::to_string(c.tag));
  push_packets(h, symbol_packets(h, c));

  // the slot with the cut slot's tag and allocations takes its blocks
  wait_write_page(h, 100000);
  Slot d = plan_slot(h, two_ue_slot(h, 5));
  commit_slot(h, d);
  if (d.tag != 1) h.fail("model: second commit after reset has tag " + std::to_string(d.tag));
  push_packets(h, symbol_packets(h, d));
  h.finish(800000);
  h.llr_monitor = nullptr;
  if (zero_beats == 0) h.fail("no LLR beat of the slot with tag 0");

  // slot 0 misses every PRB, slot 1 the two PRBs ahead of the cut block, which is short
  const auto& events = h.model().framing();
  bool missing[2] = {};
  bool short_block = false;
  for (size_t i = mark; i < events.size(); ++i) {
    if (events[i].cause == ILM_FRM_CE_MISSING && events[i].tag >= 0 && events[i].tag < 2) missing[events[i].tag] = true;
    short_block |= events[i].cause == ILM_FRM_CE_LENGTH && events[i].tag == 1;
  }
  if (!missing[0] || !missing[1] || !short_block)
    h.fail("model: framing causes of the reused tag not as expected (MISSING for tags 0 and 1, LENGTH for tag 1)");
  expect_framing(h, uint32_t(model_last_framing(h)), "blocks of the slot cut by reset");
  h.expect_irq(0, "after the slots that follow the reset");
}
