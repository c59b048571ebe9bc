#include <string>
#include <vector>

#include "common.h"
#include "downlink.h"

using namespace tb;

namespace {

uint32_t symbol_range(uint32_t kind, int first, int count) {
  uint8_t kinds[ILM_NUM_SYMBOLS] = {};
  for (int s = first; s < first + count; ++s) kinds[s] = uint8_t(kind);
  return ilm_symbol_map(kinds);
}

int active_tag(uint32_t status) {
  if (!(status & ILM_STATUS_ACTIVE_VALID)) return -1;
  return int((status & ILM_STATUS_ACTIVE_TAG_MASK) >> ILM_STATUS_ACTIVE_TAG_SHIFT);
}

}  // namespace

// A downlink slot, a slot without downlink symbols and a second downlink slot, committed together.
// The second slot's start of slot waits on s_axis_dl from the moment the first slot's last beat is
// taken, so it is offered in the cycle the middle slot becomes active. The port must stay closed
// until the second downlink slot is active and then take the beat as that slot's first.
ILM_TEST(dl_sos_at_swap_without_downlink) {
  enable_interrupts(h);
  const int n = h.config().prbs;
  const int vectors = n * ilm::kScPerPrb;

  for (int round = 0; round < 2; ++round) {
    const std::string what = "round " + std::to_string(round);
    h.clear_accepts();
    const size_t framing_mark = h.model().framing().size();

    SlotSpec first = spec_with(symbol_range(ILM_SYM_DL, 0, 2), ILM_GROUP_SIZE_2);
    DlSpec first_dl;
    first_dl.descriptors.push_back({0, downlink_ue(0, n, 2)});
    const SlotPair downlink = start_pair(h, first, first_dl);

    // round 0 has uplink symbols only, round 1 has jobs but no symbols
    SlotSpec middle = spec_with(round == 0 ? symbol_range(ILM_SYM_UL, 3, 2) : 0u, ILM_GROUP_SIZE_1);
    add_ue(middle, 3, uplink_ue(0, n, 1, ILM_MOD_QAM16));
    const Slot uplink = start_slot(h, middle, round == 0);

    // from the second round on, the previous round's last slot holds a page until the first swap
    wait_write_page(h, 200000);
    SlotSpec last = spec_with(symbol_range(ILM_SYM_DL, 1, 2), ILM_GROUP_SIZE_4);
    DlSpec last_dl;
    last_dl.descriptors.push_back({5, downlink_ue(0, n, 1)});
    const SlotPair second = start_pair(h, last, last_dl);

    const size_t first_beats = downlink.dl.dl_symbols.size() * size_t(vectors);
    const uint64_t start = h.cycle();
    uint64_t middle_seen = 0;
    bool middle_active = false;
    for (;;) {
      const int tag = active_tag(read_status(h));
      if (tag == uplink.tag) {
        middle_active = true;
        middle_seen = h.cycle();
      }
      if (tag == second.dl.tag) break;
      if (h.cycle() - start > 1000000) h.fail(what + ": second downlink slot not active");
    }
    if (!middle_active) h.fail(what + ": the slot without downlink symbols was never seen active");

    // s_axis_dl takes nothing between the first slot's last beat and the second slot's swap
    h.wait_until([&] { return h.dl_accepts().size() > first_beats; }, 200000, "the second slot's first beat");
    const uint64_t taken = h.dl_accepts()[first_beats];
    h.log(what + ": middle slot last seen active at cycle " + std::to_string(middle_seen) +
          ", second slot's start of slot taken at cycle " + std::to_string(taken));
    if (taken < middle_seen)
      h.fail(what + ": s_axis_dl took the second slot's start of slot at cycle " + std::to_string(taken) +
             " while slot " + std::to_string(uplink.tag) + ", which has no downlink symbols, was active");

    h.finish(1000000);
    expect_no_framing(h, framing_mark, what);
  }
  h.expect_irq(0, "after both rounds");
}

namespace {

enum class PortState { Held, SymbolStart, Discard, WaitSos };

const char* state_name(PortState state) {
  switch (state) {
    case PortState::Held: return "held";
    case PortState::SymbolStart: return "symbol_start";
    case PortState::Discard: return "discard";
    default: return "wait_sos";
  }
}

Beat data_beat(Harness& h, uint32_t user, bool last) {
  Beat beat;
  for (int i = 0; i < h.ports_per_beat(); ++i) beat.data[size_t(i)] = uint32_t(h.rng()());
  beat.user = user;
  beat.last = last;
  return beat;
}

// the first symbol of a slot as its source sends it, then the first beats of a symbol outside the map
void push_first_symbol(Harness& h, Source& source, const std::vector<Packet>& packets, bool outside) {
  for (const Beat& beat : packets.front().beats) source.push(beat);
  if (!outside) return;
  for (int b = 0; b < 5; ++b) source.push(data_beat(h, b == 0 ? 9u : 0u, false));
}

// brings one data port into the given state, resets, and runs a slot of the same direction
void reset_in_state(Harness& h, bool downlink, PortState state) {
  const std::string what = std::string(downlink ? "s_axis_dl " : "s_axis_rx ") + state_name(state);
  const int n = h.config().prbs;
  Source& source = downlink ? h.dl : h.rx;
  const std::vector<uint64_t>& accepts = downlink ? h.dl_accepts() : h.rx_accepts();
  h.reset(4);
  enable_interrupts(h);
  h.clear_accepts();

  // the slot cut by the reset
  SlotSpec map = spec_with(downlink ? symbol_range(ILM_SYM_DL, 1, 2) : symbol_range(ILM_SYM_UL, 2, 2), ILM_GROUP_SIZE_1);
  size_t expected_beats = 1;
  if (state == PortState::Held) {
    source.push(data_beat(h, 0x10u | 2u, false));
  } else if (downlink) {
    DlSpec dl;
    dl.descriptors.push_back({2, downlink_ue(0, n, 2)});
    SlotPair pair = start_pair(h, map, dl, false);
    if (state == PortState::WaitSos) {
      wait_active(h, pair.dl.tag, 200000);
      expected_beats = 0;
    } else {
      push_first_symbol(h, source, layer_packets(h, pair.dl), state == PortState::Discard);
      expected_beats = size_t(n) * ilm::kScPerPrb + (state == PortState::Discard ? 5 : 0);
    }
  } else {
    add_ue(map, 6, uplink_ue(0, n, 1, ILM_MOD_QPSK));
    Slot slot = plan_slot(h, map);
    commit_slot(h, slot);
    push_estimates(h, slot);
    push_first_symbol(h, source, symbol_packets(h, slot), state == PortState::Discard);
    expected_beats = size_t(n) * ilm::kScPerPrb * size_t(h.beats_per_vector()) + (state == PortState::Discard ? 5 : 0);
  }
  h.wait_until([&] { return accepts.size() >= expected_beats && source.idle() && h.ce.idle(); }, 400000,
                what + ": the beats before the reset");
  h.run(50);
  const std::string seen = downlink ? h.model().dl_state() : h.model().rx_state();
  if (seen != state_name(state)) h.fail("test error: " + what + " wanted, the model's port is " + seen);

  // the source is not reset and sends one more beat of the cut symbol
  h.assert_reset();
  h.run(4);
  source.push(data_beat(h, 3u, false));
  const size_t mark = h.model().framing().size();
  h.release_reset();
  h.run(2);
  enable_interrupts(h);

  SlotSpec next = spec_with(map.symbol_map, ILM_GROUP_SIZE_2);
  if (downlink) {
    DlSpec dl;
    dl.descriptors.push_back({4, downlink_ue(0, n, 1)});
    start_pair(h, next, dl);
    h.wait_until([&] { return h.dl.idle() && h.model().tx().empty(); }, 400000, what + ": the slot after reset");
  } else {
    add_ue(next, 9, uplink_ue(0, n, 2, ILM_MOD_QAM16, ILM_MODE_DF));
    start_slot(h, next);
  }
  h.finish(400000);
  if (h.model().framing().size() != mark + 1)
    h.fail(what + ": " + std::to_string(h.model().framing().size() - mark) + " framing events after reset, expected one");
  expect_framing(h, downlink ? ILM_FRM_DL_NO_SOS : ILM_FRM_RX_NO_SOS, what + ": the stale beat");
  h.expect_irq(0, what + ": after the slot that follows the reset");
}

}  // namespace

// reset while each data port holds a start of slot, waits for one, sits between symbols or discards
ILM_TEST(reset_port_states) {
  h.llr.random_stalls(0.8, 0.002, 10, 100);
  h.tx.random_stalls(0.8, 0.002, 10, 100);
  for (PortState state : {PortState::Held, PortState::SymbolStart, PortState::Discard})
    reset_in_state(h, false, state);
  for (PortState state : {PortState::WaitSos, PortState::SymbolStart, PortState::Discard})
    reset_in_state(h, true, state);
}

// every detection mode at five to eight layers, which only the reference configuration has
ILM_TEST(ref_mode_layers) {
  if (!h.reference()) h.fail("test runs at the reference configuration only");
  enable_interrupts(h);
  h.set_watchdog(400000);
  h.llr.random_stalls(0.9, 0.0005, 20, 300);

  SlotSpec spec = spec_with(symbol_range(ILM_SYM_UL, 4, 2), ILM_GROUP_SIZE_4);
  spec.snr_db = 36;
  const int modes[3] = {ILM_MODE_LMMSE, ILM_MODE_DF, ILM_MODE_CHASE};
  int ue = 0;
  for (int m = 0; m < 3; ++m)
    for (int layers = 5; layers <= 8; ++layers) {
      const int mod = (ue % 2) ? ILM_MOD_QAM16 : ILM_MOD_QPSK;
      const int list = modes[m] == ILM_MODE_CHASE ? (layers % 2 ? 4 : 8) : 1;
      add_ue(spec, ue, uplink_ue(20 * ue, 20, layers, mod, modes[m], list));
      ++ue;
    }
  start_slot(h, spec);
  h.finish(4000000);
  h.expect_irq(0, "after the slot");
}
