#include <algorithm>
#include <map>
#include <string>
#include <vector>

#include "common.h"
#include "cover.h"
#include "downlink.h"

using namespace tb;

namespace {

void require_wide(Harness& h) {
  if (!h.wide()) h.fail("test runs at the wide configuration only");
}

uint32_t map_of(std::initializer_list<int> downlink, std::initializer_list<int> uplink) {
  uint8_t kinds[ILM_NUM_SYMBOLS] = {};
  for (int s : downlink) kinds[s] = ILM_SYM_DL;
  for (int s : uplink) kinds[s] = ILM_SYM_UL;
  return ilm_symbol_map(kinds);
}

// co-scheduled UEs of the given layer counts on one range, layer codes cycling through the modulations
void add_group(SlotSpec& spec, int& ue, int start, int count, const std::vector<int>& layers, int mode,
               int list_size, int salt) {
  for (int ue_layers : layers) {
    ilm::Descriptor desc = uplink_ue(start, count, ue_layers, ILM_MOD_QPSK, mode, list_size);
    for (int k = 0; k < ue_layers; ++k) desc.layer_code[k] = 1 + (ue + k + salt) % 4;
    add_ue(spec, ue++, desc);
  }
}

void add_dl(DlSpec& spec, int ue, const ilm::Descriptor& desc) { spec.descriptors.push_back({ue, desc}); }

void output_stalls(Harness& h) {
  h.tx.random_stalls(0.7, 0.002, 20, 300);
  h.llr.random_stalls(0.7, 0.002, 20, 300);
}

void settle(Harness& h) {
  h.wait_until([&] { return h.ce.idle() && h.rx.idle() && h.dl.idle(); }, 800000, "the queued beats");
  h.run(200);
}

void wait_downlink(Harness& h, uint64_t limit) {
  h.wait_until([&] { return h.dl.idle() && h.model().tx().empty(); }, limit,
               "every queued s_axis_dl beat taken and every expected m_axis_tx beat");
}

const int kModes[3] = {int(ILM_MODE_LMMSE), int(ILM_MODE_DF), int(ILM_MODE_CHASE)};

}  // namespace

// each mode on its own range, every range a full group of two 8-layer UEs
ILM_TEST(wide_cosched_two_ues) {
  require_wide(h);
  enable_interrupts(h);
  h.llr.random_stalls(0.8, 0.001, 20, 200);
  h.ce.set_gaps(0.1, 3);
  SlotSpec spec = spec_with(map_of({}, {3, 9}), ILM_GROUP_SIZE_1);
  spec.snr_db = 36;
  spec.spread = ChannelSpread::Prb;
  spec.max_ber = 0.2;
  int ue = 0;
  for (int a = 0; a < 3; ++a)
    add_group(spec, ue, 6 * a, 6, {8, 8}, kModes[a], kModes[a] == ILM_MODE_CHASE ? 8 : 1, a);
  start_slot(h, spec);
  h.finish(800000);
  h.expect_irq(0, "after the slot of 8-layer pairs");
}

// four 4-layer UEs a range, the modes in a different order, two PRBs a group
ILM_TEST(wide_cosched_four_ues) {
  require_wide(h);
  enable_interrupts(h);
  h.llr.random_stalls(0.8, 0.001, 20, 200);
  h.rx.set_gaps(0.05, 3);
  SlotSpec spec = spec_with(map_of({}, {0, 13}), ILM_GROUP_SIZE_2);
  spec.snr_db = 36;
  spec.max_ber = 0.2;
  int ue = 0;
  for (int a = 0; a < 3; ++a) {
    const int mode = kModes[(a + 1) % 3];
    add_group(spec, ue, 100 + 8 * a, 8, {4, 4, 4, 4}, mode, mode == ILM_MODE_CHASE ? 4 : 1, a + 1);
  }
  start_slot(h, spec);
  h.finish(800000);
  h.expect_irq(0, "after the slot of 4-layer quartets");
}

// sixteen 1-layer UEs on one range, one slot for each mode
ILM_TEST(wide_cosched_sixteen_ues) {
  require_wide(h);
  enable_interrupts(h);
  h.llr.random_stalls(0.8, 0.001, 20, 200);
  const int group_codes[3] = {int(ILM_GROUP_SIZE_4), int(ILM_GROUP_SIZE_1), int(ILM_GROUP_SIZE_2)};
  for (int round = 0; round < 3; ++round) {
    const int mode = kModes[round];
    SlotSpec spec = spec_with(map_of({}, {2 + 4 * round}), group_codes[round]);
    spec.snr_db = 36;
    spec.max_ber = 0.2;
    int ue = 0;
    add_group(spec, ue, 40 * round, 12, std::vector<int>(16, 1), mode, mode == ILM_MODE_CHASE ? 8 : 1, round);
    wait_write_page(h, 800000);
    start_slot(h, spec);
  }
  h.finish(800000);
  h.expect_irq(0, "after the slots of sixteen UEs");
}

// 128 LLRs a vector, sixteen 256QAM UEs over the whole carrier, first under LLR backpressure and then
// at line rate with the decoder always ready
ILM_TEST(wide_llr_packing) {
  require_wide(h);
  enable_interrupts(h);
  const int n = h.config().prbs;

  // every UE completes its beat k with the same vector, so all sixteen full beats k leave from one vector
  std::map<int, std::vector<int>> full_beats;
  h.llr_monitor = [&](const ilm::LlrBeat& beat) {
    std::vector<int>& counts = full_beats[beat.tag];
    counts.resize(16);
    if (uint64_t(beat.keep) + 1 == uint64_t(1) << h.llr_per_beat()) ++counts[size_t(beat.dest)];
    if (*std::min_element(counts.begin(), counts.end()) > 0) cover_hit("llr_vector_sixteen_beats");
  };

  for (int pass = 0; pass < 2; ++pass) {
    SlotSpec spec = spec_with(map_of({}, {5 + pass}), ILM_GROUP_SIZE_4);
    spec.snr_db = 40;
    spec.max_ber = 0.2;
    for (int ue = 0; ue < 16; ++ue) add_ue(spec, ue, uplink_ue(0, n, 1, ILM_MOD_QAM256));
    wait_write_page(h, 800000);
    if (pass == 0) {
      h.llr.random_stalls(0.6, 0.002, 20, 400);
      h.rx.set_gaps(0.05, 2);
      start_slot(h, spec);
      h.finish(1600000);
      continue;
    }
    h.llr.always_ready();
    h.rx.set_gaps(0, 1);
    Slot slot = plan_slot(h, spec);
    commit_slot(h, slot);
    push_estimates(h, slot);
    wait_active(h, slot.tag, 2000000);
    const uint64_t period = 4 / uint64_t(h.beats_per_vector());
    h.clear_accepts();
    push_packets(h, symbol_packets(h, slot), period);
    expect_slot_bits(h, slot);
    h.wait_until([&] { return h.rx.idle(); }, 800000, "the slot's symbol");
    const uint64_t waits = waits_inside_slot(h, period);
    log_waits(h, period, size_t(n) * 12 * size_t(h.beats_per_vector()));
    h.figure("wide_llr_packing input wait cycles with 128 LLRs a vector, decoder ready", double(waits), "cycles",
             "specification limit 0", waits == 0);
    h.finish(800000);
    if (waits != 0) h.fail("s_axis_rx held tready low for " + std::to_string(waits) + " cycles at line rate");
  }
  h.llr_monitor = nullptr;
  for (const auto& [tag, counts] : full_beats)
    if (*std::min_element(counts.begin(), counts.end()) == 0)
      h.fail("slot " + std::to_string(tag) + ": a UE delivered no full LLR beat");
  h.expect_irq(0, "after the packing slots");
}

// 16 layers precoded onto 64 ports: a full group of two 8-layer UEs, a 4-layer UE and a 1-layer UE in the
// short last range, under backpressure on both outputs
ILM_TEST(wide_dl_slot) {
  require_wide(h);
  enable_interrupts(h);
  output_stalls(h);
  h.ce.set_gaps(0.1, 3);
  h.dl.set_gaps(0.1, 3);
  const int n = h.config().prbs;
  SlotSpec map = spec_with(map_of({0, 1}, {}), ILM_GROUP_SIZE_2);
  DlSpec dl;
  ilm::Descriptor first = downlink_ue(0, 12, 8);
  ilm::Descriptor second = downlink_ue(0, 12, 8);
  for (int k = 0; k < 8; ++k) {
    first.layer_code[k] = 2 * k;
    second.layer_code[k] = 15 - k;
  }
  add_dl(dl, 0, first);
  add_dl(dl, 1, second);
  add_dl(dl, 4, downlink_ue(100, 20, 4, 3));
  add_dl(dl, 9, downlink_ue(n - 13, 13, 1, 0));
  dl.spread = ChannelSpread::Prb;
  start_pair(h, map, dl);
  wait_downlink(h, 800000);
  h.finish(800000);
  if (h.tx_beats() != 2ull * uint64_t(n) * 12 * uint64_t(h.beats_per_vector()))
    h.fail("m_axis_tx carried " + std::to_string(h.tx_beats()) + " beats for two downlink symbols");
  h.expect_irq(0, "after the downlink slot");
}

// downlink symbols, the switch, then uplink symbols in one processing slot, 16 layers each way
ILM_TEST(wide_special_slot) {
  require_wide(h);
  enable_interrupts(h);
  output_stalls(h);
  h.rx.set_gaps(0.1, 3);
  h.dl.set_gaps(0.1, 3);
  SlotSpec ul = spec_with(map_of({0, 1}, {13}), ILM_GROUP_SIZE_2);
  ul.snr_db = 36;
  ul.max_ber = 0.2;
  int ue = 4;
  add_group(ul, ue, 0, 12, {8, 8}, ILM_MODE_DF, 1, 0);
  DlSpec dl;
  add_dl(dl, 0, downlink_ue(0, 12, 8, 1));
  add_dl(dl, 1, downlink_ue(0, 12, 8, 5));
  add_dl(dl, 2, downlink_ue(40, 8, 2, 0));
  start_pair(h, ul, dl);
  wait_downlink(h, 800000);
  h.finish(800000);
  h.expect_irq(0, "after the special slot");
}

// estimate and data framing errors on 512-bit beats, with gaps on every source and LLR backpressure
ILM_TEST(wide_framing_backpressure) {
  require_wide(h);
  enable_interrupts(h);
  h.llr.random_stalls(0.7, 0.002, 20, 300);
  h.ce.set_gaps(0.2, 4);
  h.rx.set_gaps(0.1, 3);

  SlotSpec spec = spec_with(map_of({}, {1, 2, 3}), ILM_GROUP_SIZE_1);
  spec.snr_db = 36;
  spec.max_ber = 0.2;
  int ue = 0;
  add_group(spec, ue, 0, 8, {8, 8}, ILM_MODE_LMMSE, 1, 0);
  add_group(spec, ue, 8, 8, {4}, ILM_MODE_CHASE, 2, 1);
  Slot slot = plan_slot(h, spec);
  commit_slot(h, slot);

  // a short and a long estimate block
  std::vector<std::vector<Beat>> blocks = estimate_blocks(h, slot);
  blocks[2].pop_back();
  blocks[2].back().last = true;
  blocks[11].back().last = false;
  blocks[11].push_back(blocks[11].front());
  blocks[11].back().last = true;
  for (const auto& block : blocks) push_block(h, block);
  h.wait_until([&] { return h.ce.idle(); }, 400000, "the short and long blocks");
  h.run(50);
  expect_framing(h, ILM_FRM_CE_LENGTH, "short and long blocks of 512-bit beats");

  // a symbol cut inside a vector, then one that runs past its last beat
  std::vector<Packet> packets = symbol_packets(h, slot);
  const int cut = 10 * h.beats_per_vector() + 1;
  packets[0].beats.resize(packets[0].beats.size() - size_t(cut));
  packets[0].beats.back().last = true;
  push_packets(h, {packets[0]});
  settle(h);
  expect_framing(h, ILM_FRM_RX_SHORT, "symbol with an early tlast");
  packets[1].beats.back().last = false;
  for (int extra = 0; extra < 6; ++extra) packets[1].beats.push_back(packets[1].beats[size_t(extra + 1)]);
  packets[1].beats.back().last = true;
  push_packets(h, {packets[1], packets[2]});
  settle(h);
  expect_framing(h, ILM_FRM_RX_LONG, "symbol without tlast at its last beat");

  // a clean slot after the errors
  wait_write_page(h, 800000);
  SlotSpec clean = spec_with(map_of({}, {6}), ILM_GROUP_SIZE_1);
  clean.snr_db = 36;
  clean.max_ber = 0.2;
  ue = 2;
  add_group(clean, ue, 20, 4, {8, 4, 4}, ILM_MODE_DF, 1, 2);
  const size_t mark = h.model().framing().size();
  start_slot(h, clean);
  settle(h);
  expect_no_framing(h, mark, "clean slot after the framing errors");
  h.finish(800000);
}

// a reset in the middle of a symbol with the sources still sending, and a read in the first cycle after it
ILM_TEST(wide_reset_traffic) {
  require_wide(h);
  enable_interrupts(h);
  h.llr.random_stalls(0.7, 0.002, 50, 300);
  h.rx.set_gaps(0.1, 3);
  const int n = h.config().prbs;

  SlotSpec first = spec_with(map_of({}, {0, 1}), ILM_GROUP_SIZE_4);
  first.snr_db = 36;
  first.max_ber = 0.2;
  int ue = 0;
  add_group(first, ue, 0, n, {8, 8}, ILM_MODE_LMMSE, 1, 0);
  start_slot(h, first);
  const size_t total = h.rx.queued();
  h.wait_until([&] { return h.rx.queued() < total / 2 && h.llr_beats() > 20; }, 800000, "half of the slot");
  if (!h.rx.valid()) h.wait_until([&] { return h.rx.valid(); }, 100, "an offered rx beat");
  h.assert_reset();
  h.run(4);

  // the first slot after reset has tag 0, so its estimator may offer blocks during the reset
  SlotSpec second = spec_with(map_of({}, {4}), ILM_GROUP_SIZE_2);
  second.snr_db = 36;
  second.max_ber = 0.2;
  ue = 3;
  add_group(second, ue, 0, 24, {4, 8, 4}, ILM_MODE_CHASE, 8, 1);
  Slot b = plan_slot(h, second);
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
  h.finish(800000);
  h.expect_irq(0, "after the slot that followed the reset");
}
