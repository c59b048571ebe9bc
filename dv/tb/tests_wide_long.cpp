#include <algorithm>
#include <string>
#include <vector>

#include "common.h"
#include "downlink.h"

using namespace tb;

namespace {

// cycles of one symbol at line rate, a vector every 4 cycles
uint64_t symbol_cycles(Harness& h) { return uint64_t(h.config().prbs) * ilm::kScPerPrb * 4; }

void require_wide(Harness& h) {
  if (!h.wide()) h.fail("test runs at the wide configuration only");
}

uint32_t map_of(std::initializer_list<int> downlink, std::initializer_list<int> uplink) {
  uint8_t kinds[ILM_NUM_SYMBOLS] = {};
  for (int s : downlink) kinds[s] = ILM_SYM_DL;
  for (int s : uplink) kinds[s] = ILM_SYM_UL;
  return ilm_symbol_map(kinds);
}

uint32_t every_symbol(int kind) {
  uint8_t kinds[ILM_NUM_SYMBOLS] = {};
  for (int s = 0; s < int(ILM_NUM_SYMBOLS); ++s) kinds[s] = uint8_t(kind);
  return ilm_symbol_map(kinds);
}

// the throughput case at 16 layers: eight 2-layer UEs of 256QAM in Chase mode with a list of 8, one
// group per PRB over the whole carrier, 12 data symbols
SlotSpec chase_load(Harness& h, uint32_t symbol_map) {
  const ilm::Config& cfg = h.config();
  SlotSpec spec = spec_with(symbol_map, ILM_GROUP_SIZE_1);
  spec.spread = ChannelSpread::Prb;
  spec.snr_db = 40;
  spec.max_ber = 0.05;
  for (int ue = 0; ue < cfg.layers / 2; ++ue)
    add_ue(spec, ue, uplink_ue(0, cfg.prbs, 2, ILM_MOD_QAM256, ILM_MODE_CHASE, 8));
  return spec;
}

uint32_t data_symbols() {
  uint8_t kinds[ILM_NUM_SYMBOLS] = {};
  for (int s = 0; s < int(ILM_NUM_SYMBOLS); ++s) kinds[s] = (s == 2 || s == 11) ? ILM_SYM_NONE : ILM_SYM_UL;
  return ilm_symbol_map(kinds);
}

// beats released on a fixed timetable, each accepted beat against its due cycle or the cycle after the
// beat before it, whichever is later
uint64_t waits_against(const std::vector<uint64_t>& due, const std::vector<uint64_t>& accepted) {
  uint64_t waits = 0;
  for (size_t i = 0; i < due.size() && i < accepted.size(); ++i) {
    const uint64_t offered = i == 0 ? due[i] : std::max(due[i], accepted[i - 1] + 1);
    if (accepted[i] > offered) waits += accepted[i] - offered;
  }
  return waits;
}

void push_timed(Source& source, const std::vector<Packet>& packets, uint64_t start, uint64_t symbol,
                uint64_t period, std::vector<uint64_t>& due) {
  for (const Packet& packet : packets) {
    uint64_t release = start + uint64_t(packet.symbol) * symbol;
    for (Beat beat : packet.beats) {
      beat.not_before = release;
      due.push_back(release);
      release += period;
      source.push(beat);
    }
  }
}

}  // namespace

// two full per-PRB Chase slots at 16 layers, the second committed while the first streams, the data of both
// at line rate with the decoder always ready
ILM_TEST(wide_full_slot) {
  require_wide(h);
  enable_interrupts(h);
  h.set_watchdog(400000);
  h.llr.always_ready();
  const uint64_t period = 4 / uint64_t(h.beats_per_vector());

  Slot first = plan_slot(h, chase_load(h, data_symbols()));
  commit_slot(h, first);
  push_estimates(h, first);
  wait_active(h, first.tag, 2000000);
  h.clear_irq(ILM_IRQ_LATE_JOB);

  Slot second = plan_slot(h, chase_load(h, data_symbols()));
  commit_slot(h, second);
  push_estimates(h, second);

  h.clear_accepts();
  std::vector<Packet> packets = symbol_packets(h, first);
  const std::vector<Packet> more = symbol_packets(h, second);
  packets.insert(packets.end(), more.begin(), more.end());
  push_packets(h, packets, period);
  expect_slot_bits(h, first);
  expect_slot_bits(h, second);
  h.wait_until([&] { return h.rx.idle(); }, 8000000, "the symbols of both slots");

  const uint64_t waits = waits_inside_slot(h, period);
  log_waits(h, period, size_t(h.config().prbs) * 12 * size_t(h.beats_per_vector()));
  h.figure("wide_full_slot input wait cycles in two back-to-back 16-layer Chase slots", double(waits), "cycles",
           "specification limit 0", waits == 0);
  h.finish(4000000);
  if (waits != 0) h.fail("s_axis_rx_tready low for " + std::to_string(waits) + " cycles inside the two slots");
}

// the weights of a full per-PRB Chase slot at 16 layers from estimates at line rate
ILM_TEST(wide_weight_timing) {
  require_wide(h);
  enable_interrupts(h);
  h.set_watchdog(400000);
  Slot slot = plan_slot(h, chase_load(h, data_symbols()));
  commit_slot(h, slot);
  h.clear_accepts();
  push_estimates(h, slot);
  const uint64_t start = h.cycle();
  while (!(h.read(ILM_REG_STATUS) & ILM_STATUS_ACTIVE_VALID))
    if (h.cycle() - start > 2000000) h.fail("slot not ACTIVE within 2000000 cycles");
  if (h.ce_accepts().empty()) h.fail("no estimate beat accepted");
  const uint64_t seen = h.cycle();
  const double from_first = double(seen - h.ce_accepts().front());
  const double from_last = double(seen - h.ce_accepts().back());
  const double span = double(h.ce_accepts().back() - h.ce_accepts().front() + 1);
  const double beats = double(h.ce_accepts().size());
  const uint32_t late = h.read(ILM_REG_IRQ_STATUS) & ILM_IRQ_LATE_JOB;

  h.log("estimate beats " + std::to_string(uint64_t(beats)) + " accepted over " + std::to_string(uint64_t(span)) +
        " cycles");
  h.figure("wide_weight_timing cycles from the last accepted estimate beat to the last job retired", from_last,
           "cycles", "specification limit 64000", from_last <= 64000);
  h.figure("wide_weight_timing cycles from the first accepted estimate beat to the last job retired", from_first,
           "cycles", "specification limit 64000", from_first <= 64000);
  h.figure("wide_weight_timing estimate beats waited on", span - beats, "cycles", "line rate 0", span == beats);

  // ACTIVE is seen by polling, at most three cycles after the swap
  if (late) h.fail("LATE_JOB raised for the slot");
  if (from_first > 64000 + 3)
    h.fail("weights ready " + std::to_string(uint64_t(from_first)) + " cycles after the first estimate beat");
  if (from_last > 64000)
    h.fail("weights ready " + std::to_string(uint64_t(from_last)) + " cycles after the last estimate beat");
  push_packets(h, symbol_packets(h, slot));
  expect_slot_bits(h, slot);
  h.finish(4000000);
}

// DDDSU with the special slot committed as a 10-symbol downlink and a 2-symbol uplink processing slot, per-PRB
// groups at 16 layers, each symbol due at its place in the radio's timetable. Later slots are committed as
// pages free up while the earlier ones stream.
ILM_TEST(wide_dddsu) {
  require_wide(h);
  enable_interrupts(h);
  h.set_watchdog(800000);
  h.llr.always_ready();
  h.tx.always_ready();
  const int n = h.config().prbs;
  const uint64_t symbol = symbol_cycles(h);
  const uint64_t slot_cycles = symbol * ILM_NUM_SYMBOLS;

  struct Step {
    uint32_t map;
    int slot;  // radio slot whose timetable the symbols follow
  };
  const std::vector<Step> steps = {
      {every_symbol(ILM_SYM_DL), 0}, {every_symbol(ILM_SYM_DL), 1}, {every_symbol(ILM_SYM_DL), 2},
      {map_of({0, 1, 2, 3, 4, 5, 6, 7, 8, 9}, {}), 3}, {map_of({}, {12, 13}), 3},  {every_symbol(ILM_SYM_UL), 4},
  };

  std::vector<SlotPair> pairs;
  for (const Step& step : steps) {
    SlotSpec ul = chase_load(h, step.map);
    if (!(step.map & every_symbol(ILM_SYM_UL))) ul.descriptors.clear();
    DlSpec dl;
    if (step.map & every_symbol(ILM_SYM_DL)) {
      dl.spread = ChannelSpread::Prb;
      for (int ue = 0; ue < 2; ++ue) dl.descriptors.push_back({8 + ue, downlink_ue(0, n, 8, 2 * ue)});
    }
    SlotPair pair;
    pair.ul = plan_slot(h, ul);
    pair.dl = plan_downlink(h, dl, ul.symbol_map, ul.group_code);
    pairs.push_back(pair);
  }

  auto commit_pair = [&](SlotPair& pair) {
    wait_write_page(h, 4 * slot_cycles);
    program_downlink(h, pair.dl);
    commit_slot(h, pair.ul);
    pair.dl.tag = pair.ul.tag;
    for (const auto& block : downlink_blocks(h, pair.dl)) push_block(h, block);
    push_estimates(h, pair.ul);
    expect_slot_bits(h, pair.ul);
  };
  commit_pair(pairs[0]);
  wait_active(h, pairs[0].ul.tag, 2000000);

  // the timetable starts once the first slot's weights are in place
  const uint64_t start = h.cycle() + 100;
  std::vector<uint64_t> rx_due;
  std::vector<uint64_t> dl_due;
  h.clear_accepts();
  for (size_t s = 0; s < pairs.size(); ++s) {
    const uint64_t base = start + uint64_t(steps[s].slot) * slot_cycles;
    push_timed(h.dl, layer_packets(h, pairs[s].dl), base, symbol, 4, dl_due);
    push_timed(h.rx, symbol_packets(h, pairs[s].ul), base, symbol, 4 / uint64_t(h.beats_per_vector()), rx_due);
  }
  for (size_t s = 1; s < pairs.size(); ++s) commit_pair(pairs[s]);
  h.wait_until([&] { return h.rx.idle() && h.dl.idle(); }, 8 * slot_cycles, "the five slots' symbols");

  const uint64_t rx_waits = waits_against(rx_due, h.rx_accepts());
  const uint64_t dl_waits = waits_against(dl_due, h.dl_accepts());
  h.figure("wide_dddsu s_axis_rx wait cycles against the timetable", double(rx_waits), "cycles",
           "specification limit 0", rx_waits == 0);
  h.figure("wide_dddsu s_axis_dl wait cycles against the timetable", double(dl_waits), "cycles",
           "specification limit 0", dl_waits == 0);
  h.finish(4000000);
  if (rx_due.size() != h.rx_accepts().size() || dl_due.size() != h.dl_accepts().size())
    h.fail("a data source did not deliver every beat");
  if (rx_waits != 0 || dl_waits != 0)
    h.fail("data waited " + std::to_string(rx_waits) + " cycles on s_axis_rx and " + std::to_string(dl_waits) +
           " on s_axis_dl, so a slot's weights were not retired by its swap");
}
