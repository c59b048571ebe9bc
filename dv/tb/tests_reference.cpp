#include "common.h"

using namespace tb;

namespace {

uint32_t data_symbols() {
  uint8_t kinds[ILM_NUM_SYMBOLS] = {};
  for (int s = 0; s < int(ILM_NUM_SYMBOLS); ++s) kinds[s] = (s == 2 || s == 11) ? ILM_SYM_NONE : ILM_SYM_UL;
  return ilm_symbol_map(kinds);
}

// the specification's throughput case: 8 layers of 256QAM in Chase mode with a list of 8, one group per PRB
SlotSpec chase_load(Harness& h) {
  const ilm::Config& cfg = h.config();
  SlotSpec spec = spec_with(data_symbols(), ILM_GROUP_SIZE_1);
  spec.spread = ChannelSpread::Prb;
  spec.snr_db = 40;
  spec.max_ber = 0.05;
  for (int ue = 0; ue < cfg.layers / 2; ++ue)
    add_ue(spec, ue, uplink_ue(0, cfg.prbs, 2, ILM_MOD_QAM256, ILM_MODE_CHASE, 8));
  return spec;
}

// cycles from the commit's estimates to ACTIVE, measured from the first and the last accepted beat
struct Latency {
  double from_first;
  double from_last;
  uint64_t seen;
};

Latency wait_weights(Harness& h) {
  const uint64_t start = h.cycle();
  while (!(h.read(ILM_REG_STATUS) & ILM_STATUS_ACTIVE_VALID))
    if (h.cycle() - start > 2000000) h.fail("slot not ACTIVE within 2000000 cycles");
  if (h.ce_accepts().empty()) h.fail("no estimate beat accepted");
  const uint64_t seen = h.cycle();
  return Latency{double(seen - h.ce_accepts().front()), double(seen - h.ce_accepts().back()), seen};
}

void full_slot(Harness& h) {
  enable_interrupts(h);
  h.set_watchdog(400000);
  Slot slot = plan_slot(h, chase_load(h));
  commit_slot(h, slot);
  push_estimates(h, slot);
  wait_active(h, slot.tag, 2000000);
  h.clear_irq(ILM_IRQ_LATE_JOB);

  h.clear_accepts();
  push_packets(h, symbol_packets(h, slot), 4 / uint64_t(h.beats_per_vector()));
  expect_slot_bits(h, slot);
  h.wait_until([&] { return h.rx.idle(); }, 4000000, "the slot's symbols");
}

void require_reference(Harness& h) {
  if (!h.reference()) h.fail("test runs at the reference configuration only");
}

}  // namespace

ILM_TEST(ref_weight_latency) {
  require_reference(h);
  enable_interrupts(h);
  h.set_watchdog(400000);
  Slot slot = plan_slot(h, chase_load(h));
  commit_slot(h, slot);
  h.clear_accepts();
  push_estimates(h, slot);
  const Latency latency = wait_weights(h);
  const uint32_t late = h.read(ILM_REG_IRQ_STATUS) & ILM_IRQ_LATE_JOB;
  h.figure("ref_weight_latency cycles from the last accepted estimate beat to the last job retired", latency.from_last,
           "cycles", "specification limit 64000", latency.from_last <= 64000);
  h.figure("ref_weight_latency cycles from the first accepted estimate beat to the last job retired, line-rate estimates",
           latency.from_first, "cycles", "budget 64000", latency.from_first <= 64000);

  // LATE_JOB counts from the first accepted beat, and ACTIVE is seen by polling, at most three cycles late
  if (latency.from_first > 64000 + 3 && !late) h.fail("jobs retired later than DEADLINE but LATE_JOB is clear");
  if (latency.from_first < 64000 - 3 && late) h.fail("LATE_JOB set although every job retired within DEADLINE");
  if (latency.from_last > 64000)
    h.fail("weights ready " + std::to_string(uint64_t(latency.from_last)) +
           " cycles after the last estimate beat, the specification's limit is 64000");
}

// the estimates stop halfway, while both lanes hold jobs, and resume much later
ILM_TEST(ref_weight_latency_pause) {
  require_reference(h);
  enable_interrupts(h);
  h.set_watchdog(400000);
  h.write(ILM_REG_DEADLINE, ILM_DEADLINE_MASK);
  Slot slot = plan_slot(h, chase_load(h));
  commit_slot(h, slot);
  h.clear_accepts();
  std::vector<std::vector<Beat>> blocks = estimate_blocks(h, slot);
  const size_t half = blocks.size() / 2;
  for (size_t b = 0; b < half; ++b) push_block(h, blocks[b]);
  h.wait_until([&] { return h.ce.idle(); }, 400000, "the first half of the estimate blocks");
  h.run(20);
  if (h.read(ILM_REG_STATUS) & ILM_STATUS_ACTIVE_VALID) h.fail("slot ACTIVE with half of its estimates");
  h.run(40000);
  for (size_t b = half; b < blocks.size(); ++b) push_block(h, blocks[b]);
  const Latency latency = wait_weights(h);
  h.figure("ref_weight_latency_pause cycles from the last accepted estimate beat to the last job retired",
           latency.from_last, "cycles", "specification limit 64000", latency.from_last <= 64000);
  h.expect_irq(0, "with DEADLINE at its largest value");
  if (latency.from_last > 64000)
    h.fail("weights ready " + std::to_string(uint64_t(latency.from_last)) +
           " cycles after the last estimate beat, the specification's limit is 64000");
  push_packets(h, symbol_packets(h, slot));
  expect_slot_bits(h, slot);
  h.finish(4000000);
}

// the specification's throughput case with the decoder always ready: no input wait inside the slot
ILM_TEST(ref_full_slot) {
  require_reference(h);
  h.llr.always_ready();
  full_slot(h);
  const uint64_t waits = waits_inside_slot(h, 4 / uint64_t(h.beats_per_vector()));
  h.log("input wait cycles up to the slot's first accepted beat, after ACTIVE was read: " +
        std::to_string(h.rx_stall_cycles() - waits));
  log_waits(h, 4 / uint64_t(h.beats_per_vector()), size_t(h.config().prbs) * 12 * size_t(h.beats_per_vector()));
  h.figure("ref_full_slot input wait cycles inside the Chase slot", double(waits), "cycles", "specification limit 0",
           waits == 0);
  h.finish(4000000);
  if (waits != 0) h.fail("s_axis_rx_tready low for " + std::to_string(waits) + " cycles inside the slot");
}

// the same slot under random LLR backpressure, checked bit for bit
ILM_TEST(ref_full_slot_backpressure) {
  require_reference(h);
  h.llr.random_stalls(0.7, 0.002, 20, 600);
  full_slot(h);
  h.finish(4000000);
  h.expect_irq(0, "after the slot under backpressure");
}

ILM_TEST(ref_groups) {
  require_reference(h);
  enable_interrupts(h);
  h.set_watchdog(400000);
  h.llr.random_stalls(0.9, 0.0005, 20, 300);
  h.ce.set_gaps(0.05, 3);
  const int n = h.config().prbs;

  // four PRBs per group, the co-scheduled range ends in the one-PRB last group
  SlotSpec four = spec_with(uplink_map(0, 2), ILM_GROUP_SIZE_4);
  four.snr_db = 40;
  add_ue(four, 0, uplink_mixed(0, 100, {ILM_MOD_QPSK, ILM_MOD_QAM16}));
  add_ue(four, 1, uplink_ue(100, n - 100, 1, ILM_MOD_QAM64));
  add_ue(four, 2, uplink_ue(100, n - 100, 3, ILM_MOD_QAM256));
  add_ue(four, 3, uplink_mixed(100, n - 100, {ILM_MOD_QPSK, ILM_MOD_QAM16, ILM_MOD_QAM64, ILM_MOD_QAM256}));

  // two PRBs per group, a UE alone in the short last group
  SlotSpec two = spec_with(uplink_map(5, 2), ILM_GROUP_SIZE_2);
  two.snr_db = 40;
  add_ue(two, 4, uplink_ue(0, n - 1, 6, ILM_MOD_QAM16));
  add_ue(two, 5, uplink_ue(n - 1, 1, 1, ILM_MOD_QPSK));

  // one PRB per group, a single UE
  SlotSpec one = spec_with(uplink_map(12, 2), ILM_GROUP_SIZE_1);
  one.snr_db = 40;
  one.spread = ChannelSpread::Prb;
  add_ue(one, 6, uplink_mixed(0, n, {ILM_MOD_QAM64, ILM_MOD_QPSK, ILM_MOD_QAM256, ILM_MOD_QAM16}));

  for (const SlotSpec* spec : {&four, &two, &one}) {
    wait_write_page(h, 2000000);
    start_slot(h, *spec);
  }
  h.finish(4000000);
  h.expect_irq(0, "after the three slots");
}
