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

SlotSpec one_ue(uint32_t map, int group_code, int ue, int layers, int code, int prbs) {
  SlotSpec spec = spec_with(map, group_code);
  add_ue(spec, ue, uplink_ue(0, prbs, layers, code));
  spec.snr_db = 36;
  return spec;
}

void settle(Harness& h) {
  h.wait_until([&] { return h.ce.idle() && h.rx.idle(); }, 800000, "the queued beats");
  h.run(200);
}

int block_prb(const std::vector<Beat>& block) { return int(block.front().user & 0x1ff); }

}  // namespace

ILM_TEST(estimate_framing) {
  enable_interrupts(h);
  h.llr.random_stalls(0.8, 0.0, 0, 0);
  const int n = h.config().prbs;
  const int third = n / 3;

  // a dropped descriptor, with the estimator sending every PRB
  SlotSpec dropped = spec_with(map_of({1, 2}), ILM_GROUP_SIZE_1);
  add_ue(dropped, 0, uplink_ue(0, third, 2, ILM_MOD_QAM16));
  add_ue(dropped, 1, with_mode(uplink_ue(third, third, 1, ILM_MOD_QPSK), 3));
  add_ue(dropped, 2, uplink_ue(2 * third, n - 2 * third, 1, ILM_MOD_QAM64));
  dropped.snr_db = 36;
  dropped.expect_drop_mask = 1u << 1;
  dropped.expect_first_reason = ILM_MAL_MODE;
  Slot a = plan_slot(h, dropped);
  commit_slot(h, a);
  std::vector<std::vector<Beat>> blocks = estimate_blocks(h, a);
  size_t next = 0;
  for (int prb = 0; prb < n; ++prb) {
    if (next < blocks.size() && block_prb(blocks[next]) == prb)
      push_block(h, blocks[next++]);
    else
      push_block(h, raw_block(h, prb, ILM_DIR_UL, a.tag, 1));
  }
  h.wait_until([&] { return h.ce.idle(); }, 200000, "every PRB's block");
  h.run(50);
  expect_framing(h, ILM_FRM_CE_UNMATCHED, "blocks of a dropped descriptor");
  push_packets(h, symbol_packets(h, a));
  expect_slot_bits(h, a);

  // a missing block
  Slot b = plan_slot(h, one_ue(map_of({0, 3}), ILM_GROUP_SIZE_2, 3, 2, ILM_MOD_QPSK, n));
  commit_slot(h, b);
  for (const auto& block : estimate_blocks(h, b))
    if (block_prb(block) != 5) push_block(h, block);
  h.wait_until([&] { return h.ce.idle(); }, 400000, "the blocks around the missing one");
  h.run(50);
  expect_framing(h, ILM_FRM_CE_MISSING, "missing block");
  push_packets(h, symbol_packets(h, b));

  // an out-of-order block
  Slot c = plan_slot(h, one_ue(map_of({2, 5}), ILM_GROUP_SIZE_1, 4, 3, ILM_MOD_QAM16, n));
  commit_slot(h, c);
  blocks = estimate_blocks(h, c);
  std::swap(blocks[9], blocks[10]);
  for (const auto& block : blocks) push_block(h, block);
  h.wait_until([&] { return h.ce.idle(); }, 400000, "the reordered blocks");
  h.run(50);
  expect_framing(h, ILM_FRM_CE_UNMATCHED, "block behind the walk");
  push_packets(h, symbol_packets(h, c));

  // a stale block, then a short and a long one
  Slot d = plan_slot(h, one_ue(map_of({4, 6}), ILM_GROUP_SIZE_1, 5, 2, ILM_MOD_QAM64, n));
  commit_slot(h, d);
  std::vector<Beat> stale = estimate_blocks(h, c)[0];
  push_block(h, stale);
  h.wait_until([&] { return h.ce.idle(); }, 400000, "the stale block");
  h.run(50);
  expect_framing(h, ILM_FRM_CE_STALE, "block of an earlier slot");
  blocks = estimate_blocks(h, d);
  blocks[3].pop_back();
  blocks[3].back().last = true;
  blocks[7].back().last = false;
  blocks[7].push_back(blocks[7].front());
  blocks[7].back().last = true;
  for (const auto& block : blocks) push_block(h, block);
  h.wait_until([&] { return h.ce.idle(); }, 400000, "the short and long blocks");
  h.run(50);
  expect_framing(h, ILM_FRM_CE_LENGTH, "short and long blocks");
  push_packets(h, symbol_packets(h, d));

  // a block with a newer tag ends the walk
  Slot e = plan_slot(h, one_ue(map_of({1, 8}), ILM_GROUP_SIZE_2, 6, 1, ILM_MOD_QAM16, n));
  commit_slot(h, e);
  wait_write_page(h, 400000);
  Slot f = plan_slot(h, one_ue(map_of({0, 9}), ILM_GROUP_SIZE_1, 7, 2, ILM_MOD_QAM16, n));
  commit_slot(h, f);
  std::vector<std::vector<Beat>> early = estimate_blocks(h, e);
  std::vector<std::vector<Beat>> late = estimate_blocks(h, f);
  const size_t half = early.size() / 2;
  for (size_t i = 0; i < half; ++i) push_block(h, early[i]);
  push_block(h, late[0]);
  size_t behind = 0;
  for (size_t i = half; i < early.size(); ++i) {
    push_block(h, early[i]);
    behind += early[i].size();
  }
  for (size_t i = 1; i < late.size(); ++i) {
    push_block(h, late[i]);
    behind += late[i].size();
  }
  // the data of the cut slot waits until the next slot has taken its held block
  h.wait_until([&] { return h.ce.queued() <= behind; }, 800000, "the newer block to be taken");
  bool missing_seen = false;
  for (const auto& event : h.model().framing())
    missing_seen |= event.cause == ilm::kFrmCeMissing && event.tag == e.tag;
  if (!missing_seen) h.fail("model reports no MISSING for the slot cut by a newer tag");
  push_packets(h, symbol_packets(h, e));
  h.wait_until([&] { return h.ce.idle(); }, 800000, "the stale rest of the cut slot");
  h.run(50);
  expect_framing(h, ILM_FRM_CE_STALE, "blocks after the walk ended");
  push_packets(h, symbol_packets(h, f));
  expect_slot_bits(h, f);

  // the next two slots are clean
  for (int k = 0; k < 2; ++k) {
    wait_write_page(h, 800000);
    SlotSpec clean = one_ue(map_of({2, 3}), k, 8 + k, 2, ILM_MOD_QAM64, n);
    const size_t mark = h.model().framing().size();
    start_slot(h, clean);
    settle(h);
    expect_no_framing(h, mark, "clean slot after the framing errors");
  }
  h.finish();
}

ILM_TEST(data_framing) {
  enable_interrupts(h);
  h.llr.random_stalls(0.8, 0.0, 0, 0);
  h.rx.set_gaps(0.05, 3);
  const int n = h.config().prbs;

  auto next_slot = [&](const SlotSpec& spec) {
    wait_write_page(h, 800000);
    Slot slot = plan_slot(h, spec);
    commit_slot(h, slot);
    push_estimates(h, slot);
    return slot;
  };
  auto drop = [](std::vector<Packet>& packets, int symbol) {
    packets.erase(std::remove_if(packets.begin(), packets.end(), [&](const Packet& p) { return p.symbol == symbol; }),
                  packets.end());
  };

  // a lost data symbol
  Slot a = next_slot(one_ue(map_of({0, 1, 3, 4, 5}), ILM_GROUP_SIZE_1, 0, 2, ILM_MOD_QAM16, n));
  std::vector<Packet> packets = symbol_packets(h, a);
  drop(packets, 3);
  push_packets(h, packets);
  settle(h);
  expect_framing(h, ILM_FRM_RX_INDEX, "symbol index ahead of the expected one");

  // an index behind and an index outside the map
  Slot b = next_slot(one_ue(map_of({0, 1, 2, 3}), ILM_GROUP_SIZE_2, 1, 1, ILM_MOD_QAM64, n));
  packets = symbol_packets(h, b);
  Packet repeat = packets[1];
  Packet outside = packets[2];
  for (Beat& beat : outside.beats) beat.user = 9;
  packets.insert(packets.begin() + 2, outside);
  packets.insert(packets.begin() + 2, repeat);
  push_packets(h, packets);
  expect_slot_bits(h, b);
  settle(h);
  expect_framing(h, ILM_FRM_RX_INDEX, "symbol behind or outside the map");

  // an early start of slot, then a clean slot
  Slot c = next_slot(one_ue(map_of({0, 1, 2, 3, 4}), ILM_GROUP_SIZE_4, 2, 3, ILM_MOD_QPSK, n));
  packets = symbol_packets(h, c);
  packets.resize(2);
  push_packets(h, packets);
  Slot d = next_slot(one_ue(map_of({5, 6}), ILM_GROUP_SIZE_1, 3, 1, ILM_MOD_QAM256, n));
  push_packets(h, symbol_packets(h, d));
  expect_slot_bits(h, d);
  settle(h);
  expect_framing(h, ILM_FRM_RX_EARLY_SOS, "start of slot before the last symbol");

  // a short and a long symbol
  Slot e = next_slot(one_ue(map_of({0, 1, 3, 4}), ILM_GROUP_SIZE_1, 4, 2, ILM_MOD_QAM64, n));
  packets = symbol_packets(h, e);
  const int cut = 10 * h.beats_per_vector() + (h.beats_per_vector() > 1 ? 1 : 0);
  packets[1].beats.resize(packets[1].beats.size() - cut);
  packets[1].beats.back().last = true;
  push_packets(h, {packets[0], packets[1]});
  settle(h);
  expect_framing(h, ILM_FRM_RX_SHORT, "symbol with an early tlast");
  packets[2].beats.back().last = false;
  for (int extra = 0; extra < 5; ++extra) packets[2].beats.push_back(packets[2].beats[extra + 1]);
  packets[2].beats.back().last = true;
  push_packets(h, {packets[2], packets[3]});
  settle(h);
  expect_framing(h, ILM_FRM_RX_LONG, "symbol without tlast at its last beat");

  // the idle timeout closes a slot whose last symbol is lost
  Slot f = next_slot(one_ue(map_of({0, 1, 2}), ILM_GROUP_SIZE_2, 5, 2, ILM_MOD_QPSK, n));
  h.write(ILM_REG_IDLE_TIMEOUT, 3000);
  packets = symbol_packets(h, f);
  drop(packets, 2);
  push_packets(h, packets);
  h.wait_until([&] { return h.rx.idle(); }, 400000, "the symbols before the lost one");
  h.run(3000 + 400);
  expect_framing(h, ILM_FRM_RX_TIMEOUT, "idle timeout");
  h.write(ILM_REG_IDLE_TIMEOUT, 0);

  // beats without a start of slot after a swap are discarded
  Slot g = next_slot(one_ue(map_of({7, 8}), ILM_GROUP_SIZE_1, 6, 2, ILM_MOD_QAM16, n));
  packets = symbol_packets(h, g);
  Packet stray = packets[1];
  push_packets(h, {stray});
  push_packets(h, packets);
  expect_slot_bits(h, g);
  settle(h);
  expect_framing(h, ILM_FRM_RX_NO_SOS, "beats before the start of slot");

  Slot last = next_slot(one_ue(map_of({3, 10}), ILM_GROUP_SIZE_4, 7, 3, ILM_MOD_QAM16, n));
  const size_t mark = h.model().framing().size();
  push_packets(h, symbol_packets(h, last));
  expect_slot_bits(h, last);
  settle(h);
  expect_no_framing(h, mark, "clean slot after the framing errors");
  h.finish();
}

// The extra beats of the pending slot's last block are held back until that slot is ACTIVE and
// no page is PENDING, so they are trimmed outside any walk.
ILM_TEST(estimate_trim_after_swap) {
  enable_interrupts(h);
  h.llr.random_stalls(0.8, 0.0, 0, 0);
  const int n = h.config().prbs;

  // slot a is active and waits for its data, slot b is pending
  Slot a = plan_slot(h, one_ue(map_of({0, 1}), ILM_GROUP_SIZE_1, 0, 2, ILM_MOD_QAM16, n));
  commit_slot(h, a);
  push_estimates(h, a);
  wait_active(h, a.tag, 400000);
  Slot b = plan_slot(h, one_ue(map_of({2, 3}), ILM_GROUP_SIZE_2, 1, 2, ILM_MOD_QPSK, n));
  commit_slot(h, b);

  // three beats past the end of b's last block
  std::vector<std::vector<Beat>> blocks = estimate_blocks(h, b);
  size_t regular = 0;
  for (const auto& block : blocks) regular += block.size();
  std::vector<Beat>& last = blocks.back();
  last.back().last = false;
  for (int extra = 0; extra < 3; ++extra) last.push_back(last[size_t(extra)]);
  last.back().last = true;
  h.clear_accepts();
  h.ce_monitor = [&] {
    if (h.ce_accepts().size() == regular) h.ce.paused = true;
  };
  for (const auto& block : blocks) push_block(h, block);
  h.wait_until([&] { return h.ce.paused; }, 400000, "the regular beats of slot b");
  h.ce_monitor = nullptr;

  // a finishes after b's jobs have retired, so the swap leaves no page PENDING
  push_packets(h, symbol_packets(h, a));
  expect_slot_bits(h, a);
  wait_active(h, b.tag, 400000);
  if (read_status(h) & ILM_STATUS_PENDING_VALID) h.fail("test error: a page is PENDING after the swap");
  h.run(200);
  if (h.ce_accepts().size() != regular) h.fail("s_axis_ce took a beat from a paused source");

  h.ce.paused = false;
  h.wait_until([&] { return h.ce.idle(); }, 100, "the held-back beats of the long block");
  if (h.ce_accepts().size() != regular + 3)
    h.fail("s_axis_ce took " + std::to_string(h.ce_accepts().size() - regular) + " held-back beats, expected 3");
  expect_framing(h, ILM_FRM_CE_LENGTH, "long last block trimmed after the swap");
  push_packets(h, symbol_packets(h, b));
  expect_slot_bits(h, b);

  // the next slot's blocks are walked as usual
  wait_write_page(h, 800000);
  const size_t mark = h.model().framing().size();
  start_slot(h, one_ue(map_of({4, 5}), ILM_GROUP_SIZE_4, 2, 3, ILM_MOD_QAM64, n));
  settle(h);
  expect_no_framing(h, mark, "slot after the trimmed block");
  h.finish();
}

// Indices 14 and 15 name no symbol of the map, so each packet is discarded, whether it opens
// the slot or comes inside it. The map ends at 13 so that both look later than every symbol.
ILM_TEST(data_index_past_map) {
  enable_interrupts(h);
  h.llr.random_stalls(0.8, 0.0, 0, 0);
  const int n = h.config().prbs;

  Slot a = plan_slot(h, one_ue(map_of({0, 1, 2, 13}), ILM_GROUP_SIZE_1, 4, 2, ILM_MOD_QAM16, n));
  commit_slot(h, a);
  push_estimates(h, a);
  wait_active(h, a.tag, 400000);
  std::vector<Packet> packets = symbol_packets(h, a);
  expect_slot_bits(h, a);

  auto outside = [](const Packet& like, int index, bool sos) {
    Packet packet = like;
    for (Beat& beat : packet.beats) beat.user = uint32_t(index);
    if (sos) packet.beats.front().user |= 0x10u;
    return packet;
  };
  auto discard = [&](const Packet& packet, const std::string& what) {
    const size_t mark = h.model().framing().size();
    push_packets(h, {packet});
    settle(h);
    if (h.model().framing().size() != mark + 1) h.fail(what + ": model reports no single framing event");
    expect_framing(h, ILM_FRM_RX_INDEX, what);
  };

  discard(outside(packets[0], 15, true), "index 15 with the start of slot");
  discard(outside(packets[0], 14, false), "index 14 ahead of the first symbol");
  packets[0].beats.front().user &= ~0x10u;
  push_packets(h, {packets[0], packets[1]});
  discard(outside(packets[2], 15, false), "index 15 inside the slot");
  push_packets(h, {packets[2]});
  discard(outside(packets[3], 14, false), "index 14 ahead of the last symbol");
  const size_t mark = h.model().framing().size();
  push_packets(h, {packets[3]});
  settle(h);
  expect_no_framing(h, mark, "symbols around the discarded ones");
  h.finish();
}

ILM_TEST(reset_traffic) {
  enable_interrupts(h);
  offer_downlink(h, 1);
  h.llr.random_stalls(0.7, 0.002, 50, 300);
  h.rx.set_gaps(0.1, 3);
  const int n = h.config().prbs;

  // reset in the middle of a symbol, the upstream sources keep going
  Slot a = start_slot(h, one_ue(uplink_map(0, 4), ILM_GROUP_SIZE_1, 0, 2, ILM_MOD_QAM16, n));
  const size_t total = h.rx.queued();
  h.wait_until([&] { return h.rx.queued() < total / 2 && h.llr_beats() > 20; }, 400000, "half of the slot");
  if (!h.rx.valid()) h.wait_until([&] { return h.rx.valid(); }, 100, "an offered rx beat");
  h.assert_reset();
  h.run(4);

  // the first slot after reset gets tag 0, so its estimator can offer blocks during reset
  Slot b = plan_slot(h, one_ue(uplink_map(2, 3), ILM_GROUP_SIZE_2, 1, 3, ILM_MOD_QAM64, n));
  b.tag = 0;
  push_estimates(h, b);
  h.release_reset();
  h.run(2);
  h.expect_register(ILM_REG_ID, ILM_ID_VALUE, "ID read in the first cycle after reset");
  enable_interrupts(h);
  commit_slot(h, b);
  if (b.tag != 0) h.fail("model: first commit after reset is not tag 0");
  push_packets(h, symbol_packets(h, b));
  expect_slot_bits(h, b);
  settle(h);
  expect_framing(h, ILM_FRM_RX_NO_SOS, "stale beats of the slot cut by reset");

  // reset with the LLR output stalled
  Slot c = start_slot(h, one_ue(uplink_map(5, 3), ILM_GROUP_SIZE_4, 2, 4, ILM_MOD_QPSK, n));
  h.wait_until([&] { return h.llr_beats() > 0; }, 400000, "the first LLR beat");
  h.llr.hold_until = h.cycle() + 3000;
  h.run(2000);
  const bool cut = !h.rx.idle();
  h.assert_reset();
  h.run(3);
  h.release_reset();
  h.run(2);
  h.write(ILM_REG_IRQ_ENABLE, ILM_IRQ_ALL);
  const size_t mark = h.model().framing().size();
  Slot d = plan_slot(h, one_ue(uplink_map(0, 2), ILM_GROUP_SIZE_1, 3, 2, ILM_MOD_QAM256, n));
  commit_slot(h, d);
  push_estimates(h, d);
  push_packets(h, symbol_packets(h, d));
  expect_slot_bits(h, d);
  settle(h);
  if (cut)
    expect_framing(h, ILM_FRM_RX_NO_SOS, "stale beats after the second reset");
  else
    expect_no_framing(h, mark, "after the second reset");

  Slot e = start_slot(h, one_ue(uplink_map(6, 2), ILM_GROUP_SIZE_2, 4, 1, ILM_MOD_QAM64, n));
  h.finish();
  h.expect_irq(0, "after the last slot");
}
