#include <functional>
#include <string>
#include <vector>

#include "common.h"

using namespace tb;

// Aimed accesses assume that a read returns the register as it stands in its access cycle and
// that an event or write in cycle t shows from cycle t + 1. Each run restarts from reset with the
// same stimulus, so it repeats the cycles of the run that measured it.

namespace {

std::string cycles(uint64_t value) { return std::to_string(value); }

uint32_t map_of(std::initializer_list<int> symbols) {
  uint8_t kinds[ILM_NUM_SYMBOLS] = {};
  for (int s : symbols) kinds[s] = ILM_SYM_UL;
  return ilm_symbol_map(kinds);
}

SlotSpec one_ue(uint32_t map, int group_code, int ue, int prb_start, int prbs, int layers, int code) {
  SlotSpec spec = spec_with(map, group_code);
  add_ue(spec, ue, uplink_ue(prb_start, prbs, layers, code));
  spec.snr_db = 36;
  return spec;
}

struct Scenario {
  std::function<uint64_t()> start;  // restarts and returns the origin
  std::function<void(uint64_t)> check = [](uint64_t) {};
};

void restart(Harness& h) {
  h.wait_until([&] { return !h.ce.valid() && !h.rx.valid() && !h.apb_busy(); }, 20000,
                "the sources to finish their offered beats");
  h.ce.clear();
  h.rx.clear();
  h.reset(4);
  h.clear_accepts();
  enable_interrupts(h);
}

void offer(Source& source, std::vector<Beat> beats, uint64_t cycle) {
  for (Beat& beat : beats) {
    beat.not_before = cycle;
    source.push(beat);
  }
}

// accept records hold the cycle after the transfer
void expect_taken(Harness& h, const std::vector<uint64_t>& accepts, size_t index, uint64_t cycle,
                  const std::string& what) {
  if (accepts.size() <= index) h.fail(what + " was not taken");
  if (accepts[index] != cycle + 1)
    h.fail(what + " taken in cycle " + cycles(accepts[index] - 1) + ", offered from cycle " + cycles(cycle));
}

// cycles from offer to transfer of a beat, which every replay must repeat
class Anchor {
 public:
  explicit Anchor(std::string what) : what_(std::move(what)) {}

  uint64_t delay() const { return delay_; }

  void check(Harness& h, const std::vector<uint64_t>& accepts, size_t index, uint64_t offered) {
    if (accepts.size() <= index) h.fail(what_ + " was not taken");
    const uint64_t delay = accepts[index] - 1 - offered;
    if (!known_) {
      known_ = true;
      delay_ = delay;
      h.log(what_ + " taken " + cycles(delay) + " cycles after it was offered");
    } else if (delay != delay_) {
      h.fail(what_ + " taken " + cycles(delay) + " cycles after it was offered, " + cycles(delay_) +
             " in the first run");
    }
  }

 private:
  std::string what_;
  bool known_ = false;
  uint64_t delay_ = 0;
};

// places the access phase, where pready is sampled, on the given cycle
void start_at(Harness& h, uint64_t cycle, uint32_t address, uint32_t data, bool write) {
  if (h.cycle() >= cycle || h.apb_busy())
    h.fail("test error: access aimed at cycle " + cycles(cycle) + " cannot start by cycle " + cycles(h.cycle()));
  while (h.cycle() + 1 < cycle) h.tick();
  h.apb_start(address, data, write, write ? 0xf : 0, false);
}

uint32_t read_at(Harness& h, uint64_t cycle, uint32_t address) {
  start_at(h, cycle, address, 0, false);
  while (h.apb_busy()) h.tick();
  return h.apb_data();
}

void write_at(Harness& h, uint64_t cycle, uint32_t address, uint32_t data) {
  start_at(h, cycle, address, data, true);
  while (h.apb_busy()) h.tick();
}

// returns the cycle in which the held COMMIT completed
uint64_t commit_from(Harness& h, uint64_t cycle) {
  start_at(h, cycle, ILM_REG_CTRL, ILM_CTRL_COMMIT, true);
  while (h.apb_busy()) h.tick();
  return h.cycle() - 1;
}

// first cycle after the origin in which a read finds the event: reads every other cycle,
// then a replay for the cycle in between
uint64_t first_visible(Harness& h, const Scenario& scenario, uint32_t address,
                       const std::function<bool(uint32_t)>& seen, uint64_t from, uint64_t span,
                       const std::string& what) {
  uint64_t origin = scenario.start();
  uint64_t found = 0;
  for (uint64_t offset = from; offset < from + span && !found; offset += 2)
    if (seen(read_at(h, origin + offset, address))) found = offset;
  if (!found) h.fail(what + " not seen within " + cycles(span) + " cycles of the origin");
  if (found == from) h.fail("test error: " + what + " already seen by the first read");
  scenario.check(origin);

  origin = scenario.start();
  const bool early = seen(read_at(h, origin + found - 1, address));
  const bool again = seen(read_at(h, origin + found + 1, address));
  scenario.check(origin);
  if (!again) h.fail(what + " seen at origin + " + cycles(found) + " and not at origin + " + cycles(found + 1) +
                     " in the replay");
  const uint64_t first = early ? found - 1 : found;
  h.log(what + " first read at origin + " + cycles(first));
  return first;
}

// a write of one to the bit before, in and after the cycle that raises it
void clear_at_raise(Harness& h, const Scenario& scenario, uint32_t bit, const std::string& name) {
  const uint64_t visible =
      first_visible(h, scenario, ILM_REG_IRQ_STATUS, [bit](uint32_t value) { return (value & bit) != 0; }, 2,
                    20000, name);
  const uint64_t raise = visible - 1;
  struct Case {
    int shift;
    bool kept;
  };
  for (const Case& test : {Case{1, false}, Case{-1, true}, Case{0, true}}) {
    const uint64_t origin = scenario.start();
    const uint64_t cycle = origin + raise + test.shift;
    write_at(h, cycle, ILM_REG_IRQ_STATUS, bit);
    h.run(16);
    const bool kept = (h.read(ILM_REG_IRQ_STATUS) & bit) != 0;
    scenario.check(origin);
    h.log(name + " raised in origin + " + cycles(raise) + ", write of one in origin + " +
          cycles(raise + test.shift) + ": bit " + (kept ? "set" : "clear"));
    if (kept != test.kept)
      h.fail(name + " write of one " + (test.shift < 0 ? "before" : test.shift > 0 ? "after" : "in") +
             " the raising cycle leaves the bit " + (kept ? "set" : "clear"));
  }
}

}  // namespace

ILM_TEST(event_irq_clear_at_raise) {
  Slot slot = plan_slot(h, one_ue(map_of({2, 3}), ILM_GROUP_SIZE_1, 0, 0, 4, 1, ILM_MOD_QPSK));
  const std::vector<Beat> stale = raw_block(h, 0, ILM_DIR_UL, 128, 1);
  constexpr uint64_t kOfferAt = 40;

  // framing from an estimate block with an older tag
  Scenario framing;
  framing.start = [&] {
    restart(h);
    commit_slot(h, slot);
    const uint64_t origin = h.cycle();
    h.clear_accepts();
    offer(h.ce, stale, origin + kOfferAt);
    return origin;
  };
  Anchor stale_taken("stale block");
  framing.check = [&](uint64_t origin) { stale_taken.check(h, h.ce_accepts(), 0, origin + kOfferAt); };
  clear_at_raise(h, framing, ILM_IRQ_FRAMING, "FRAMING");
  expect_framing(h, ILM_FRM_CE_STALE, "stale block");

  // late job from a slot with one block loaded
  constexpr uint32_t kDeadline = 40;
  Scenario late;
  late.start = [&] {
    restart(h);
    h.write(ILM_REG_DEADLINE, kDeadline);
    commit_slot(h, slot);
    const uint64_t origin = h.cycle();
    h.clear_accepts();
    offer(h.ce, estimate_blocks(h, slot)[0], origin + kOfferAt);
    return origin;
  };
  Anchor first_taken("first estimate block");
  late.check = [&](uint64_t origin) { first_taken.check(h, h.ce_accepts(), 0, origin + kOfferAt); };
  clear_at_raise(h, late, ILM_IRQ_LATE_JOB, "LATE_JOB");
  h.expect_register(ILM_REG_LATE_TAG, uint32_t(slot.tag), "LATE_TAG");
  h.clear_irq(ILM_IRQ_LATE_JOB);

  h.write(ILM_REG_DEADLINE, ILM_DEADLINE_RESET);
  const std::vector<std::vector<Beat>> blocks = estimate_blocks(h, slot);
  for (size_t b = 1; b < blocks.size(); ++b) push_block(h, blocks[b]);
  push_packets(h, symbol_packets(h, slot));
  expect_slot_bits(h, slot);
  h.finish();
  h.expect_irq(0, "after the slot");
}

ILM_TEST(event_counter_write) {
  const int n = h.config().prbs;
  SlotSpec spec = one_ue(map_of({4}), ILM_GROUP_SIZE_1, 3, 0, n, 2, ILM_MOD_QAM64);
  spec.llr_scale = 4095;
  spec.max_ber = 0.2;
  Slot slot = plan_slot(h, spec);

  Scenario run;
  run.start = [&] {
    restart(h);
    commit_slot(h, slot);
    push_estimates(h, slot);
    wait_active(h, slot.tag, 400000);
    const uint64_t origin = h.cycle();
    h.clear_accepts();
    push_packets(h, symbol_packets(h, slot));
    expect_slot_bits(h, slot);
    return origin;
  };
  Anchor data_taken("first data beat");
  run.check = [&](uint64_t origin) { data_taken.check(h, h.rx_accepts(), 0, origin); };

  // LLR_CLIP in every cycle of the slot, from two runs a cycle apart
  const uint64_t span = 4 * uint64_t(n) * ilm::kScPerPrb + 3000;
  std::vector<uint32_t> count(span, 0);
  for (uint64_t parity = 0; parity < 2; ++parity) {
    const uint64_t origin = run.start();
    for (uint64_t offset = 2 + parity; offset < span; offset += 2)
      count[offset] = read_at(h, origin + offset, ILM_REG_LLR_CLIP);
    run.check(origin);
    h.drain(400000);
    h.check_counters();
    const uint64_t total = h.model().llr_clip();
    const uint64_t last = span - 1 - ((span - 1 - parity) % 2);
    if (count[last] != total)
      h.fail("test error: LLR_CLIP reads " + cycles(count[last]) + " at the end of the window, the model counts " +
             cycles(total));
  }

  std::vector<uint64_t> aims;
  for (uint64_t t = 4; t + 3 < span && aims.size() < 4; ++t)
    if (count[t + 1] > count[t] && (aims.empty() || t >= aims.back() + 200)) aims.push_back(t);
  if (aims.size() < 2) h.fail("test error: fewer than two cycles with clipped LLRs");

  // a write in a cycle with increments keeps them
  const uint64_t origin = run.start();
  for (uint64_t cycle : aims) {
    write_at(h, origin + cycle, ILM_REG_LLR_CLIP, 0);
    const uint32_t seen = read_at(h, origin + cycle + 2, ILM_REG_LLR_CLIP);
    const uint32_t expected = count[cycle + 2] - count[cycle];
    h.log("LLR_CLIP written in origin + " + cycles(cycle) + " with " + cycles(count[cycle + 1] - count[cycle]) +
          " increments: reads " + cycles(seen) + " two cycles later");
    if (seen != expected)
      h.fail("LLR_CLIP written in a cycle with " + cycles(count[cycle + 1] - count[cycle]) + " increments reads " +
             cycles(seen) + ", expected " + cycles(expected));
  }
  run.check(origin);
  h.drain(400000);
  h.expect_register(ILM_REG_LLR_CLIP, uint32_t(h.model().llr_clip() - count[aims.back()]),
                    "LLR_CLIP at the end of the slot");
  h.write(ILM_REG_LLR_CLIP, 0);
  h.finish();
}

ILM_TEST(event_framing_both_ports) {
  Slot active = plan_slot(h, one_ue(map_of({2, 3}), ILM_GROUP_SIZE_1, 0, 0, 4, 1, ILM_MOD_QAM16));
  Slot pending = plan_slot(h, one_ue(map_of({5}), ILM_GROUP_SIZE_1, 1, 8, 4, 2, ILM_MOD_QPSK));
  const std::vector<Beat> stale = raw_block(h, 8, ILM_DIR_UL, 129, 2);
  Beat beat;
  for (int i = 0; i < h.ports_per_beat(); ++i) beat.data[size_t(i)] = uint32_t(h.rng()());
  beat.user = uint32_t(active.ul_symbols[0]);
  beat.last = true;
  const std::vector<Beat> stray = {beat};

  constexpr uint64_t kCeAt = 100;
  constexpr uint64_t kRxAt = 100;
  bool with_ce = true;
  bool with_rx = true;
  uint64_t rx_at = kRxAt;
  Scenario run;
  run.start = [&] {
    restart(h);
    commit_slot(h, active);
    push_estimates(h, active);
    wait_active(h, active.tag, 400000);
    commit_slot(h, pending);
    const uint64_t origin = h.cycle();
    h.clear_accepts();
    if (with_ce) offer(h.ce, stale, origin + kCeAt);
    if (with_rx) offer(h.rx, stray, origin + rx_at);
    return origin;
  };
  Anchor stale_taken("stale block");
  Anchor stray_taken("data beat without start of slot");
  run.check = [&](uint64_t origin) {
    if (with_ce) stale_taken.check(h, h.ce_accepts(), 0, origin + kCeAt);
    if (with_rx) stray_taken.check(h, h.rx_accepts(), 0, origin + rx_at);
  };

  with_rx = false;
  const uint64_t ce_seen = first_visible(
      h, run, ILM_REG_FRAMING_INFO, [](uint32_t value) { return value == ILM_FRM_CE_STALE; }, 2, 4000, "STALE");
  with_ce = false;
  with_rx = true;
  const uint64_t rx_seen = first_visible(
      h, run, ILM_REG_FRAMING_INFO, [](uint32_t value) { return value == ILM_FRM_RX_NO_SOS; }, 2, 4000, "NO_SOS");
  with_ce = true;
  const uint64_t aligned = kRxAt + ce_seen - rx_seen;

  struct Case {
    int shift;
    uint32_t cause;
  };
  for (const Case& test : {Case{-1, ILM_FRM_CE_STALE}, Case{1, ILM_FRM_RX_NO_SOS}, Case{0, ILM_FRM_CE_STALE}}) {
    rx_at = aligned + test.shift;
    const uint64_t origin = run.start();
    h.run(rx_at + 200);
    run.check(origin);
    bool stale_seen = false;
    bool no_sos_seen = false;
    for (const auto& event : h.model().framing()) {
      stale_seen |= event.cause == ilm::kFrmCeStale;
      no_sos_seen |= event.cause == ilm::kFrmRxNoSos;
    }
    if (!stale_seen || !no_sos_seen) h.fail("model does not report both framing events");
    const uint32_t info = framing_info(h);
    h.log("STALE seen from origin + " + cycles(ce_seen) + ", NO_SOS from origin + " +
          cycles(rx_seen - kRxAt + rx_at) + ": FRAMING_INFO " + cycles(info));
    if (!(h.read(ILM_REG_IRQ_STATUS) & ILM_IRQ_FRAMING)) h.fail("IRQ_STATUS.FRAMING clear after two framing events");
    if (info != test.cause)
      h.fail("FRAMING_INFO " + cycles(info) + " with the data-port event " +
             (test.shift < 0 ? "a cycle before" : test.shift > 0 ? "a cycle after" : "in the cycle of") +
             " the estimate-port event, expected " + cycles(test.cause));
  }
  h.clear_irq(ILM_IRQ_FRAMING);

  push_packets(h, symbol_packets(h, active));
  expect_slot_bits(h, active);
  push_estimates(h, pending);
  push_packets(h, symbol_packets(h, pending));
  expect_slot_bits(h, pending);
  h.finish();
  h.expect_irq(0, "after both slots");
}

ILM_TEST(event_commit_at_swap) {
  Slot first = plan_slot(h, one_ue(map_of({1, 2}), ILM_GROUP_SIZE_1, 0, 0, 4, 1, ILM_MOD_QAM16));
  Slot second = plan_slot(h, one_ue(map_of({3}), ILM_GROUP_SIZE_1, 1, 4, 4, 2, ILM_MOD_QPSK));
  Slot third = plan_slot(h, one_ue(map_of({4}), ILM_GROUP_SIZE_2, 2, 8, 4, 2, ILM_MOD_QAM64));
  const std::vector<Packet> first_packets = symbol_packets(h, first);

  // the second slot has retired its jobs and waits for the first to finish
  Scenario run;
  run.start = [&] {
    restart(h);
    commit_slot(h, first);
    push_estimates(h, first);
    wait_active(h, first.tag, 400000);
    commit_slot(h, second);
    push_estimates(h, second);
    h.wait_until([&] { return h.ce.idle(); }, 400000, "the second slot's estimates");
    h.run(2000);
    program_slot(h, third);
    const uint64_t origin = h.cycle();
    h.clear_accepts();
    push_packets(h, first_packets);
    expect_slot_bits(h, first);
    return origin;
  };
  Anchor data_taken("first data beat");
  run.check = [&](uint64_t origin) { data_taken.check(h, h.rx_accepts(), 0, origin); };

  const uint64_t swap_seen = first_visible(
      h, run,
      ILM_REG_STATUS,
      [&](uint32_t status) {
        return (status & ILM_STATUS_ACTIVE_VALID) &&
               ((status & ILM_STATUS_ACTIVE_TAG_MASK) >> ILM_STATUS_ACTIVE_TAG_SHIFT) == uint32_t(second.tag);
      },
      2, 40000, "swap to the second slot");

  // how long COMMIT is held on this page
  uint64_t origin = run.start();
  const uint64_t hold = commit_from(h, origin + 200) - (origin + 200);
  h.log("COMMIT held for " + cycles(hold) + " cycles after its first access cycle");

  const uint32_t mask = 0x7ffu | ILM_STATUS_ACTIVE_TAG_MASK | ILM_STATUS_PENDING_TAG_MASK;
  const uint32_t expected = ILM_PAGE_FREE | (ILM_PAGE_ACTIVE << 2) | (ILM_PAGE_PENDING << 4) |
                            ILM_STATUS_WRITE_PAGE_VALID | ILM_STATUS_ACTIVE_VALID | ILM_STATUS_PENDING_VALID |
                            (uint32_t(second.tag) << ILM_STATUS_ACTIVE_TAG_SHIFT) |
                            (2u << ILM_STATUS_PENDING_TAG_SHIFT);
  bool covered[2] = {false, false};
  for (uint64_t target : {swap_seen, swap_seen - 3, swap_seen - 2, swap_seen - 1}) {
    origin = run.start();
    const uint64_t done = commit_from(h, origin + target - hold) - origin;
    h.log("swap first read at origin + " + cycles(swap_seen) + ", COMMIT completed in origin + " + cycles(done));
    if (done == swap_seen - 2) covered[0] = true;
    if (done == swap_seen - 1) covered[1] = true;
    h.run(8);
    const uint32_t status = h.read(ILM_REG_STATUS);
    if ((status & mask) != expected)
      h.fail("STATUS " + cycles(status) + " after a COMMIT completed in origin + " + cycles(done) +
             ", expected the committed page PENDING behind the swapped slot (" + cycles(expected) + ")");
    h.expect_register(ILM_REG_LAST_TAG, ILM_LAST_TAG_VALID | 2u, "LAST_TAG of the third commit");
    run.check(origin);
  }
  if (!covered[0] || !covered[1])
    h.fail("no COMMIT completed in origin + " + cycles(swap_seen - 2) + " or + " + cycles(swap_seen - 1) +
           ", the cycles where the swap can fall");

  third.tag = 2;
  if (h.model().status().last_tag != third.tag) h.fail("model: third commit after reset is not tag 2");
  push_estimates(h, third);
  push_packets(h, symbol_packets(h, second));
  expect_slot_bits(h, second);
  push_packets(h, symbol_packets(h, third));
  expect_slot_bits(h, third);
  h.finish();
  h.expect_irq(0, "after the three slots");
}

ILM_TEST(event_deadline_write) {
  Slot slot = plan_slot(h, one_ue(map_of({1}), ILM_GROUP_SIZE_1, 6, 0, 6, 2, ILM_MOD_QAM16));
  constexpr uint32_t kDeadline = 60;
  constexpr uint64_t kFirstAt = 40;

  Scenario run;
  run.start = [&] {
    restart(h);
    h.write(ILM_REG_DEADLINE, kDeadline);
    commit_slot(h, slot);
    const uint64_t origin = h.cycle();
    h.clear_accepts();
    offer(h.ce, estimate_blocks(h, slot)[0], origin + kFirstAt);
    return origin;
  };
  Anchor first_taken("first estimate block");
  run.check = [&](uint64_t origin) { first_taken.check(h, h.ce_accepts(), 0, origin + kFirstAt); };

  // the count reaches DEADLINE in cycle first + DEADLINE, and a write takes effect a cycle later
  for (int shift : {-2, -1, 1, 0}) {
    const uint64_t origin = run.start();
    h.wait_until([&] { return !h.ce_accepts().empty(); }, 1000, "the first estimate beat");
    const uint64_t first = h.ce_accepts().front() - 1;
    write_at(h, first + kDeadline + shift, ILM_REG_DEADLINE, ILM_DEADLINE_MASK);
    h.run(200);
    run.check(origin);
    const bool late = (h.read(ILM_REG_IRQ_STATUS) & ILM_IRQ_LATE_JOB) != 0;
    h.log("DEADLINE raised in first beat + " + std::to_string(int(kDeadline) + shift) + ": " +
          (late ? "late" : "not late"));
    if (late != (shift >= 0))
      h.fail("DEADLINE raised in first beat + " + std::to_string(int(kDeadline) + shift) +
             ", where the count reaches " + cycles(kDeadline) + " in first beat + " + cycles(kDeadline) +
             (late ? ", gives LATE_JOB" : ", gives no LATE_JOB"));
  }
  h.expect_register(ILM_REG_LATE_TAG, uint32_t(slot.tag), "LATE_TAG");
  h.clear_irq(ILM_IRQ_LATE_JOB);

  const std::vector<std::vector<Beat>> blocks = estimate_blocks(h, slot);
  for (size_t b = 1; b < blocks.size(); ++b) push_block(h, blocks[b]);
  push_packets(h, symbol_packets(h, slot));
  expect_slot_bits(h, slot);
  h.finish();
  h.expect_irq(0, "after the slot");
}

ILM_TEST(event_retire_at_deadline) {
  Slot slot = plan_slot(h, one_ue(map_of({1}), ILM_GROUP_SIZE_1, 2, 0, 6, 2, ILM_MOD_QAM16));
  constexpr uint64_t kFirstAt = 40;
  uint32_t deadline = ILM_DEADLINE_MASK;

  Scenario run;
  run.start = [&] {
    restart(h);
    h.write(ILM_REG_DEADLINE, deadline);
    commit_slot(h, slot);
    const uint64_t origin = h.cycle();
    h.clear_accepts();
    for (const auto& block : estimate_blocks(h, slot)) offer(h.ce, block, origin + kFirstAt);
    return origin;
  };
  Anchor first_taken("first estimate block");
  run.check = [&](uint64_t origin) { first_taken.check(h, h.ce_accepts(), 0, origin + kFirstAt); };
  auto swapped = [&](uint32_t status) { return (status & ILM_STATUS_ACTIVE_VALID) != 0; };

  // with no active page the swap falls in the cycle after the last job retires
  const uint64_t swap_seen = first_visible(h, run, ILM_REG_STATUS, swapped, 2, 200000, "swap");
  const uint64_t retire = swap_seen - 2;
  const uint64_t first = kFirstAt + first_taken.delay();
  if (retire <= first + 3) h.fail("test error: jobs retired within three cycles of the first beat");
  const uint32_t on_time = uint32_t(retire - first);
  h.log("last job retires in origin + " + cycles(retire) + ", the count reaches " + cycles(on_time) + " there");

  bool last_late = false;
  for (uint32_t value = on_time - 3; value <= on_time + 2; ++value) {
    deadline = value;
    const uint64_t origin = run.start();
    if (swapped(read_at(h, origin + swap_seen - 1, ILM_REG_STATUS)) ||
        !swapped(read_at(h, origin + swap_seen + 1, ILM_REG_STATUS)))
      h.fail("swap moved with DEADLINE " + cycles(value));
    h.run(64);
    run.check(origin);
    const bool late = (h.read(ILM_REG_IRQ_STATUS) & ILM_IRQ_LATE_JOB) != 0;
    h.log("DEADLINE " + cycles(value) + ": " + (late ? "late" : "on time"));
    if (late != (value < on_time))
      h.fail("DEADLINE " + cycles(value) + (late ? " gives LATE_JOB" : " gives no LATE_JOB") +
             ", while the swap first read in origin + " + cycles(swap_seen) +
             " puts the last retirement where the count reaches " + cycles(on_time));
    if (late) h.expect_register(ILM_REG_LATE_TAG, uint32_t(slot.tag), "LATE_TAG");
    last_late = late;
  }
  if (last_late) h.fail("test error: the last run is late");

  push_packets(h, symbol_packets(h, slot));
  expect_slot_bits(h, slot);
  h.finish();
  h.expect_irq(0, "after the slot");
}

ILM_TEST(event_two_drops) {
  enable_interrupts(h);
  const int n = h.config().prbs;

  // the higher index has the lower reason code
  SlotSpec first = spec_with(map_of({3, 4}), ILM_GROUP_SIZE_1);
  add_ue(first, 2, uplink_ue(0, n / 2, 2, ILM_MOD_QAM16));
  add_ue(first, 5, uplink_ue(n / 2, 0, 1, ILM_MOD_QPSK));
  add_ue(first, 11, uplink_ue(n / 2, n - n / 2, 0, ILM_MOD_QPSK));
  add_ue(first, 13, uplink_ue(n / 2, n - n / 2, 1, ILM_MOD_QAM64));
  first.expect_drop_mask = (1u << 5) | (1u << 11);
  first.expect_first_reason = ILM_MAL_RANGE;
  Slot a = plan_slot(h, first);
  commit_slot(h, a);
  h.expect_register(ILM_REG_MAL_INFO,
                    5u | (ILM_MAL_RANGE << ILM_MAL_INFO_REASON_SHIFT) | (uint32_t(first.expect_drop_mask) << 16),
                    "MAL_INFO of RANGE at 5 and LAYERS at 11");
  push_estimates(h, a);
  push_packets(h, symbol_packets(h, a));
  expect_slot_bits(h, a);

  // a reason decided against an earlier survivor, below one decided alone
  wait_write_page(h, 400000);
  SlotSpec second = spec_with(map_of({6}), ILM_GROUP_SIZE_1);
  add_ue(second, 1, uplink_ue(0, 8, 1, ILM_MOD_QPSK));
  add_ue(second, 4, uplink_ue(4, 8, 1, ILM_MOD_QPSK));
  add_ue(second, 9, uplink_ue(n / 2, 4, 1, 5));
  add_ue(second, 14, uplink_ue(n / 2, n - n / 2, 2, ILM_MOD_QAM64));
  second.expect_drop_mask = (1u << 4) | (1u << 9);
  second.expect_first_reason = ILM_MAL_OVERLAP;
  Slot b = plan_slot(h, second);
  commit_slot(h, b);
  h.expect_register(ILM_REG_MAL_INFO,
                    4u | (ILM_MAL_OVERLAP << ILM_MAL_INFO_REASON_SHIFT) | (uint32_t(second.expect_drop_mask) << 16),
                    "MAL_INFO of OVERLAP at 4 and MOD at 9");
  push_estimates(h, b);
  push_packets(h, symbol_packets(h, b));
  expect_slot_bits(h, b);
  h.finish();
  h.expect_irq(0, "after the two commits");
}

ILM_TEST(idle_timeout_boundary) {
  constexpr uint32_t kIdle = 64;
  Slot slot = plan_slot(h, one_ue(map_of({1, 2}), ILM_GROUP_SIZE_1, 4, 0, 8, 1, ILM_MOD_QAM16));
  const std::vector<Packet> packets = symbol_packets(h, slot);
  uint64_t symbol_end = 0;
  bool check_bits = false;

  // IDLE_TIMEOUT is written while the first symbol streams, so no cycle around the write is idle
  Scenario run;
  run.start = [&] {
    restart(h);
    commit_slot(h, slot);
    push_estimates(h, slot);
    wait_active(h, slot.tag, 400000);
    const uint64_t origin = h.cycle();
    h.clear_accepts();
    push_packets(h, {packets[0]});
    if (check_bits) expect_slot_bits(h, slot);
    h.wait_until([&] { return h.rx.queued() < packets[0].beats.size() / 2; }, 100000, "half of the first symbol");
    h.write(ILM_REG_IDLE_TIMEOUT, kIdle);
    h.wait_until([&] { return h.rx.idle(); }, 100000, "the first symbol");
    symbol_end = h.rx_accepts().back() - origin;
    return origin;
  };
  auto timed_out = [&] {
    for (const auto& event : h.model().framing())
      if (event.cause == ilm::kFrmRxTimeout) return true;
    return false;
  };

  // with no second symbol, the cycle in which the count reaches IDLE_TIMEOUT
  uint64_t origin = run.start();
  const uint64_t end = symbol_end;
  h.wait_until(timed_out, 100000, "the idle timeout of the model");
  const uint64_t boundary = h.cycle() - 1 - origin;
  h.log("first symbol ends in origin + " + cycles(end) + ", idle count reaches " + cycles(kIdle) + " in origin + " +
        cycles(boundary));
  h.run(100);
  expect_framing(h, ILM_FRM_RX_TIMEOUT, "slot left idle");
  h.drain(400000);

  for (int shift : {-1, 0, 1}) {
    check_bits = shift <= 0;
    origin = run.start();
    if (symbol_end != end) h.fail("first symbol ends in origin + " + cycles(symbol_end) + " in the replay");
    const size_t mark = h.model().framing().size();
    const uint64_t offered = origin + boundary + shift;
    std::vector<Beat> beats = packets[1].beats;
    offer(h.rx, {beats.front()}, offered);
    const size_t taken = h.rx_accepts().size();
    h.wait_until([&] { return h.rx_accepts().size() > taken || h.cycle() > offered + 200; }, 1000,
                 "the second symbol's first beat");
    const bool model_timeout = timed_out();
    h.log("second symbol offered in origin + " + cycles(offered - origin) + ": " +
          (h.rx_accepts().size() > taken ? "taken" : "held") + ", model " +
          (model_timeout ? "timed out" : "did not time out"));
    if (model_timeout != (shift > 0))
      h.fail("model " + std::string(model_timeout ? "timed out" : "did not time out") + " with a beat " +
             (shift < 0 ? "a cycle before" : shift > 0 ? "a cycle after" : "in") + " the boundary cycle");

    if (shift <= 0) {
      expect_taken(h, h.rx_accepts(), taken, offered, "second symbol's first beat");
      beats.erase(beats.begin());
      offer(h.rx, beats, h.cycle());
      h.drain(400000);
      expect_no_framing(h, mark, "beat at the idle boundary");
      continue;
    }

    // the held beat is discarded once a slot with no data swaps in
    h.run(100);
    expect_framing(h, ILM_FRM_RX_TIMEOUT, "beat a cycle after the idle boundary");
    h.write(ILM_REG_IDLE_TIMEOUT, 0);
    h.wait_until([&] { return h.outstanding_beats() == 0; }, 400000, "the closed slot's LLR beats");
    h.write(ILM_REG_SYMBOL_MAP, map_of({5}));
    h.commit();
    h.wait_until([&] { return h.rx.idle(); }, 400000, "the held beat");
    h.run(50);
    expect_framing(h, ILM_FRM_RX_NO_SOS, "held beat after the swap");
  }
  h.finish();
}

ILM_TEST(reset_during_commit) {
  enable_interrupts(h);
  const int n = h.config().prbs;
  Slot cut = plan_slot(h, one_ue(map_of({1, 2}), ILM_GROUP_SIZE_1, 3, 0, n, 2, ILM_MOD_QAM16));
  Slot next = plan_slot(h, one_ue(map_of({4, 5}), ILM_GROUP_SIZE_2, 7, 0, n, 1, ILM_MOD_QAM64));

  // reset lands while COMMIT is held with pready low
  program_slot(h, cut);
  h.apb_start(ILM_REG_CTRL, ILM_CTRL_COMMIT, true, 0xf, false);
  h.run(2);
  if (!h.apb_busy()) h.fail("COMMIT completed in its first access cycle, reset cannot meet it held");
  h.assert_reset();
  h.run(4);
  h.release_reset();
  h.run(2);

  // page 0 commits empty in the first cycle after reset, so it goes active with no jobs
  const ilm::CommitResult empty = h.commit();
  if (empty.status != ilm::kCommitOk || empty.tag != 0) h.fail("model: first commit after reset is not tag 0");
  h.run(64);
  enable_interrupts(h);
  h.expect_register(ILM_REG_LAST_TAG, ILM_LAST_TAG_VALID, "LAST_TAG after the first commit");
  const uint32_t status = read_status(h);
  const uint32_t expected = ILM_PAGE_ACTIVE | (1u << ILM_STATUS_WRITE_PAGE_SHIFT) | ILM_STATUS_WRITE_PAGE_VALID |
                            ILM_STATUS_ACTIVE_VALID;
  if ((status & 0x7ffu) != expected)
    h.fail("STATUS " + cycles(status) + " after the empty commit, expected page 0 active with no jobs");
  h.expect_register(ILM_REG_SYMBOL_MAP, 0, "SYMBOL_MAP of write page 1");

  commit_slot(h, next);
  if (next.tag != 1) h.fail("model: second commit after reset is not tag 1");
  push_estimates(h, next);
  push_packets(h, symbol_packets(h, next));
  expect_slot_bits(h, next);
  h.finish();
  h.expect_irq(0, "after the slot");
}

ILM_TEST(back_to_back_overlap) {
  enable_interrupts(h);
  h.llr.random_stalls(0.8, 0.001, 20, 200);
  const int n = h.config().prbs;
  const int lmax = h.config().layers;

  SlotSpec spec_a = spec_with(map_of({0, 1, 2}), ILM_GROUP_SIZE_1);
  add_ue(spec_a, 0, uplink_ue(0, n, 2, ILM_MOD_QAM16));
  SlotSpec spec_b = spec_with(map_of({3, 4}), ILM_GROUP_SIZE_2);
  add_ue(spec_b, 1, uplink_ue(0, n / 2, 1, ILM_MOD_QAM64));
  add_ue(spec_b, 2, uplink_ue(n / 2, n - n / 2, 2, ILM_MOD_QPSK));
  SlotSpec spec_c = spec_with(map_of({5, 6}), ILM_GROUP_SIZE_1);
  add_ue(spec_c, 3, uplink_ue(0, n, lmax - 1, ILM_MOD_QAM16));
  SlotSpec spec_d = spec_with(map_of({7, 9}), ILM_GROUP_SIZE_4);
  add_ue(spec_d, 5, uplink_mixed(0, 8, {ILM_MOD_QAM256, ILM_MOD_QAM64}));
  add_ue(spec_d, 9, uplink_ue(8, n - 8, 1, ILM_MOD_QPSK));
  add_ue(spec_d, 12, uplink_ue(8, n - 8, lmax - 1, ILM_MOD_QAM16));
  for (SlotSpec* spec : {&spec_a, &spec_b, &spec_c, &spec_d}) spec->snr_db = 36;

  Slot a = plan_slot(h, spec_a);
  commit_slot(h, a);
  push_estimates(h, a);
  wait_active(h, a.tag, 400000);

  // the next slot's estimates arrive while the active slot still has symbols
  Slot b = plan_slot(h, spec_b);
  commit_slot(h, b);
  h.clear_accepts();
  push_packets(h, symbol_packets(h, a));
  expect_slot_bits(h, a);
  push_estimates(h, b);
  h.wait_until([&] { return h.ce.idle() && h.rx.idle(); }, 400000,
               "the first slot's symbols and the second's estimates");
  if (h.ce_accepts().back() >= h.rx_accepts().back())
    h.fail("the second slot's last estimate beat came after the first slot's last data beat");
  h.log("second slot's estimates done " + cycles(h.rx_accepts().back() - h.ce_accepts().back()) +
        " cycles before the first slot's last data beat");
  wait_active(h, b.tag, 400000);

  // the third slot goes late while the second still has symbols
  Slot c = plan_slot(h, spec_c);
  commit_slot(h, c);
  h.write(ILM_REG_DEADLINE, 30);
  h.clear_accepts();
  push_packets(h, symbol_packets(h, b));
  expect_slot_bits(h, b);
  const std::vector<std::vector<Beat>> blocks = estimate_blocks(h, c);
  for (size_t i = 0; i < 2; ++i) push_block(h, blocks[i]);
  h.wait_until([&] { return h.ce.idle(); }, 400000, "two of the third slot's blocks");
  h.run(200);
  if (h.rx.idle()) h.fail("the second slot's symbols ended before the third slot went late");
  h.expect_irq(ILM_IRQ_LATE_JOB, "third slot with two blocks loaded");
  h.expect_register(ILM_REG_LATE_TAG, uint32_t(c.tag), "LATE_TAG of the third slot");

  // a commit with a different allocation while the job is late
  Slot d = plan_slot(h, spec_d);
  commit_slot(h, d);
  const uint32_t status = read_status(h);
  if (((status & ILM_STATUS_PENDING_TAG_MASK) >> ILM_STATUS_PENDING_TAG_SHIFT) != uint32_t(c.tag) ||
      !(status & ILM_STATUS_PENDING_VALID))
    h.fail("late slot not PENDING when the next slot was committed");
  h.clear_irq(ILM_IRQ_LATE_JOB);
  h.write(ILM_REG_DEADLINE, ILM_DEADLINE_RESET);

  for (size_t i = 2; i < blocks.size(); ++i) push_block(h, blocks[i]);
  push_packets(h, symbol_packets(h, c));
  expect_slot_bits(h, c);
  push_estimates(h, d);
  push_packets(h, symbol_packets(h, d));
  expect_slot_bits(h, d);
  h.finish();
  h.expect_irq(0, "LATE_JOB once, for the third slot only");
  h.expect_register(ILM_REG_LATE_TAG, uint32_t(c.tag), "LATE_TAG kept");
}
