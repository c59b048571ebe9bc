#include <string>
#include <vector>

#include "common.h"
#include "downlink.h"

using namespace tb;

namespace {

enum class Cut { Estimates, Data, Output, Commit };

const char* cut_name(Cut cut) {
  switch (cut) {
    case Cut::Estimates: return "s_axis_ce mid-block";
    case Cut::Data: return "data port mid-symbol";
    case Cut::Output: return "output held with full FIFOs";
    default: return "COMMIT held";
  }
}

struct Flow {
  int mode = 0;
  int list_size = 1;
  bool downlink = false;
  bool mixed = false;
};

uint32_t dl_map(int first, int count, int uplink_first = 0, int uplink_count = 0) {
  uint8_t kinds[ILM_NUM_SYMBOLS] = {};
  for (int s = first; s < first + count; ++s) kinds[s] = ILM_SYM_DL;
  for (int s = uplink_first; s < uplink_first + uplink_count; ++s) kinds[s] = ILM_SYM_UL;
  return ilm_symbol_map(kinds);
}

// a slot of the flow whose first two jobs have two-layer estimate blocks
struct Plan {
  SlotSpec map;
  DlSpec dl;
};

Plan plan_of(Harness& h, const Flow& flow, int round) {
  const int n = h.config().prbs;
  const int layers = h.config().layers;
  Plan plan;
  if (flow.downlink) {
    plan.map = spec_with(dl_map(round % 4, 3), ILM_GROUP_SIZE_1);
    plan.dl.descriptors.push_back({round % 16, downlink_ue(0, n / 2, 2, round % 4)});
    plan.dl.descriptors.push_back({(round + 5) % 16, downlink_ue(n / 2, n - n / 2, layers, 3)});
    return plan;
  }
  plan.map = spec_with(flow.mixed ? dl_map(round % 3, 3, 8, 3) : uplink_map(1 + round % 4, 3), ILM_GROUP_SIZE_1);
  if (flow.mixed) plan.dl.descriptors.push_back({(round + 3) % 16, downlink_ue(0, n, 2, round % 4)});
  plan.map.snr_db = 30;
  plan.map.max_ber = 0.1;
  add_ue(plan.map, round % 16, uplink_ue(0, n / 2, 2, ILM_MOD_QAM16, flow.mode, flow.list_size));
  add_ue(plan.map, (round + 7) % 16,
         uplink_ue(n / 2, n - n / 2, layers, ILM_MOD_QAM64, flow.mode, flow.list_size));
  return plan;
}

// a planned slot with both directions' stimulus, not yet committed
struct Pending {
  Slot ul;
  DlSlot dl;
};

Pending plan_pending(Harness& h, const Plan& plan) {
  Pending slot;
  slot.ul = plan_slot(h, plan.map);
  slot.dl = plan_downlink(h, plan.dl, plan.map.symbol_map, plan.map.group_code);
  return slot;
}

void commit_pending(Harness& h, Pending& slot) {
  program_downlink(h, slot.dl);
  commit_slot(h, slot.ul);
  slot.dl.tag = slot.ul.tag;
}

void push_pending_estimates(Harness& h, const Pending& slot) {
  for (const auto& block : downlink_blocks(h, slot.dl)) push_block(h, block);
  push_estimates(h, slot.ul);
}

void push_pending_data(Harness& h, Pending& slot) {
  push_layer_packets(h, layer_packets(h, slot.dl));
  push_packets(h, symbol_packets(h, slot.ul));
  expect_slot_bits(h, slot.ul);
}

// The estimator is not reset with the block and sends the rest of the cut slot. Its tag must read as
// older than the tags that restart at 0 after reset, so the cut slot is given a tag of 128 or more.
void advance_tags(Harness& h, int target) {
  const uint32_t last = h.read(ILM_REG_LAST_TAG);
  int tag = (last & ILM_LAST_TAG_VALID) ? int(last & 0xff) : -1;
  while (tag + 1 < target) {
    wait_write_page(h, 100000);
    const ilm::CommitResult result = h.commit();
    if (result.status != ilm::kCommitOk) h.fail("empty commit refused while advancing the slot tag");
    tag = result.tag;
  }
}

// a non-sos beat of a symbol the block never saw, as a front end that was not reset still sends
void push_stale(Harness& h, Source& source) {
  Beat beat;
  for (int i = 0; i < h.ports_per_beat(); ++i) beat.data[size_t(i)] = uint32_t(h.rng()());
  beat.user = 0x3;
  source.push(beat);
}


uint64_t beats_per_symbol(Harness& h) { return uint64_t(h.config().prbs) * ilm::kScPerPrb * h.beats_per_vector(); }

// waits until the input of the flow's direction has taken nothing for the given number of cycles
void wait_blocked(Harness& h, const std::vector<uint64_t>& accepts, uint64_t quiet, const std::string& what) {
  size_t seen = accepts.size();
  uint64_t since = h.cycle();
  h.wait_until(
      [&] {
        if (accepts.size() != seen) {
          seen = accepts.size();
          since = h.cycle();
        }
        return seen > 0 && h.cycle() - since >= quiet && h.outstanding_beats() > 0;
      },
      800000, what);
}

// Every cut of a mixed slot lands in its downlink part, so its uplink symbols are never sent.
void push_cut_data(Harness& h, Pending& slot, const Flow& flow) {
  if (flow.mixed)
    push_layer_packets(h, layer_packets(h, slot.dl));
  else
    push_pending_data(h, slot);
}

// cycles from the first allowed cycle to the port's first transfer after reset, or -1
int64_t log_first_accept(Harness& h, const std::string& port, const std::vector<uint64_t>& accepts, uint64_t first) {
  for (uint64_t cycle : accepts)
    if (cycle >= first) {
      h.log(port + " took its first beat after reset " + std::to_string(cycle - first) +
            " cycles after the first allowed cycle");
      return int64_t(cycle - first);
    }
  return -1;
}

// one slot cut by reset at the given point, then a slot started in the first cycles after reset
void cut_and_restart(Harness& h, const Flow& flow, Cut cut, int round) {
  const bool down = flow.downlink || flow.mixed;
  Source& data = down ? h.dl : h.rx;
  const std::vector<uint64_t>& data_accepts = down ? h.dl_accepts() : h.rx_accepts();
  Sink& output = down ? h.tx : h.llr;
  h.log(std::string("round ") + std::to_string(round) + ": reset with " + cut_name(cut));
  h.clear_accepts();

  if (cut == Cut::Estimates) advance_tags(h, 130);
  wait_write_page(h, 800000);
  Pending a = plan_pending(h, plan_of(h, flow, round));
  if (cut == Cut::Output) output.hold_until = ~0ull;
  commit_pending(h, a);
  push_pending_estimates(h, a);

  switch (cut) {
    case Cut::Estimates: {
      // two two-layer blocks loaded, one for each QR lane, and the third one started
      const size_t block = 2 * size_t(h.beats_per_vector());
      h.wait_until([&] { return h.ce_accepts().size() >= 2 * block + 1; }, 200000, "two and a half estimate blocks");
      if (h.ce_accepts().size() != 2 * block + 1 || h.ce.idle())
        h.fail("test error: s_axis_ce is not mid-block at the reset");
      break;
    }
    case Cut::Data: {
      push_cut_data(h, a, flow);
      const uint64_t symbol = beats_per_symbol(h);
      h.wait_until(
          [&] {
            const uint64_t taken = data_accepts.size();
            return taken > symbol && taken % symbol > symbol / 4 && taken % symbol < 3 * symbol / 4 && !data.idle();
          },
          800000, "the middle of the second symbol");
      break;
    }
    case Cut::Output:
      push_cut_data(h, a, flow);
      wait_blocked(h, data_accepts, 200, "the input held by the stalled output");
      if (data.idle()) h.fail("test error: no beat queued on the held input");
      break;
    case Cut::Commit: {
      push_cut_data(h, a, flow);
      h.wait_until([&] { return data_accepts.size() > beats_per_symbol(h) / 2; }, 800000, "half of a symbol");
      wait_write_page(h, 800000);
      Pending b = plan_pending(h, plan_of(h, flow, round + 1));
      program_downlink(h, b.dl);
      program_slot(h, b.ul);
      h.apb_start(ILM_REG_CTRL, ILM_CTRL_COMMIT, true, 0xf, false);
      h.run(2);
      if (!h.apb_busy()) h.fail("COMMIT completed in its first access cycle, reset cannot meet it held");
      break;
    }
  }

  h.assert_reset();
  h.run(uint64_t(3 + h.uniform(0, 3)));

  // the next slot's estimates and a stale data beat are offered from the release, because neither
  // upstream source is reset
  Pending c = plan_pending(h, plan_of(h, flow, round + 2));
  c.ul.tag = 0;
  c.dl.tag = 0;
  push_pending_estimates(h, c);
  for (Source* source : {&h.rx, &h.dl}) {
    if (!source->idle() || (source == &h.dl && !down) || (source == &h.rx && flow.downlink)) continue;
    Beat stale;
    for (int i = 0; i < h.ports_per_beat(); ++i) stale.data[size_t(i)] = uint32_t(h.rng()());
    stale.user = 0x3;
    source->push(stale);
  }
  output.hold_until = 0;
  const size_t mark = h.model().framing().size();
  h.release_reset();
  const uint64_t first = h.cycle() + 2;
  h.run(2);

  // the first APB access has its setup phase in the first cycle after the quiet cycles
  h.write(ILM_REG_IRQ_ENABLE, ILM_IRQ_ALL);
  h.expect_register(ILM_REG_IRQ_ENABLE, ILM_IRQ_ALL, "IRQ_ENABLE written in the first cycle after reset");
  h.expect_register(ILM_REG_LAST_TAG, 0, "LAST_TAG after reset");
  log_first_accept(h, data.name(), data_accepts, first);
  commit_pending(h, c);
  if (c.ul.tag != 0) h.fail("model: first commit after reset is not tag 0");
  push_pending_data(h, c);
  if (down)
    h.wait_until([&] { return h.dl.idle() && h.model().tx().empty(); }, 800000, "the slot after reset on m_axis_tx");
  h.finish(800000);
  if (log_first_accept(h, "s_axis_ce", h.ce_accepts(), first) < 0) h.fail("s_axis_ce took no beat after reset");
  if (log_first_accept(h, data.name(), data_accepts, first) < 0) h.fail(data.name() + " took no beat after reset");
  if (flow.mixed && log_first_accept(h, "s_axis_rx", h.rx_accepts(), first) < 0) h.fail("s_axis_rx took no beat after reset");

  if (h.model().framing().size() > mark)
    expect_framing(h, uint32_t(model_last_framing(h)), std::string("after the reset with ") + cut_name(cut));
  else
    expect_no_framing(h, mark, std::string("after the reset with ") + cut_name(cut));
  h.expect_irq(0, std::string("after the slot that follows the reset with ") + cut_name(cut));
}

void reset_rounds(Harness& h, const Flow& flow) {
  h.llr.random_stalls(0.7, 0.002, 20, 300);
  h.tx.random_stalls(0.7, 0.002, 20, 300);
  h.rx.set_gaps(0.1, 3);
  enable_interrupts(h);
  int round = 0;
  for (Cut cut : {Cut::Estimates, Cut::Data, Cut::Output, Cut::Commit}) cut_and_restart(h, flow, cut, round++);
}

}  // namespace

// reset in mid-traffic at every busy port, each followed by a slot started in the first cycles after it
ILM_TEST(reset_ports_lmmse) { reset_rounds(h, Flow{int(ILM_MODE_LMMSE), 1, false}); }

ILM_TEST(reset_ports_df) { reset_rounds(h, Flow{int(ILM_MODE_DF), 1, false}); }

ILM_TEST(reset_ports_chase) { reset_rounds(h, Flow{int(ILM_MODE_CHASE), 8, false}); }

ILM_TEST(reset_ports_downlink) { reset_rounds(h, Flow{0, 1, true}); }

// the same in a mixed slot, whose downlink part comes first
ILM_TEST(reset_ports_mixed) { reset_rounds(h, Flow{int(ILM_MODE_LMMSE), 1, false, true}); }

// The APB access phase, rather than the setup phase, falls in the first cycle after the quiet cycles.
// The setup phase then lies in the last quiet cycle, where the block must not answer.
ILM_TEST(reset_apb_access_phase) {
  h.llr.random_stalls(0.7, 0.002, 20, 300);
  enable_interrupts(h);
  const Flow flow{int(ILM_MODE_LMMSE), 1, false};
  for (int round = 0; round < 3; ++round) {
    h.clear_accepts();
    Pending a = plan_pending(h, plan_of(h, flow, round));
    commit_pending(h, a);
    push_pending_estimates(h, a);
    push_pending_data(h, a);
    h.wait_until([&] { return h.rx_accepts().size() > beats_per_symbol(h) / 2; }, 800000, "half of a symbol");
    h.assert_reset();
    h.run(3);
    h.clear_accepts();
    Pending c = plan_pending(h, plan_of(h, flow, round + 2));
    c.ul.tag = 0;
    if (round < 2) push_pending_estimates(h, c);
    h.release_reset();
    h.run(1);

    // a read, a write and COMMIT in turn take the first access phase
    if (round == 0) {
      h.expect_register(ILM_REG_ID, ILM_ID_VALUE, "ID read with its access phase in the first cycle");
      enable_interrupts(h);
    } else if (round == 1) {
      enable_interrupts(h);
    } else {
      const ilm::CommitResult empty = h.commit();
      if (empty.status != ilm::kCommitOk || empty.tag != 0) h.fail("model: first commit after reset is not tag 0");
      // the estimates wait for the empty commit, so they carry tag 1 from the start
      c.ul.tag = 1;
      push_pending_estimates(h, c);
      enable_interrupts(h);
    }
    h.expect_register(ILM_REG_IRQ_ENABLE, ILM_IRQ_ALL, "IRQ_ENABLE after the first access");
    const int expected_tag = c.ul.tag;
    commit_pending(h, c);
    if (c.ul.tag != expected_tag) h.fail("model: commit after reset has tag " + std::to_string(c.ul.tag));
    push_pending_data(h, c);
    h.finish(800000);
    expect_framing(h, ILM_FRM_RX_NO_SOS, "stale beats of the slot cut by reset");
    h.expect_irq(0, "after the slot that follows the reset");
  }
}
