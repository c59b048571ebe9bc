#include <algorithm>
#include <bitset>
#include <map>
#include <cmath>
#include <cstdlib>
#include <string>
#include <vector>

#include "common.h"
#include "downlink.h"

using namespace tb;

namespace {

uint32_t map_of(std::initializer_list<int> downlink, std::initializer_list<int> uplink = {}) {
  uint8_t kinds[ILM_NUM_SYMBOLS] = {};
  for (int s : downlink) kinds[s] = ILM_SYM_DL;
  for (int s : uplink) kinds[s] = ILM_SYM_UL;
  return ilm_symbol_map(kinds);
}

// largest real or imaginary estimate part of a PRB, as a value in units of y
double largest_part(const ilm::QuantizedPrb& est) {
  int mant = 0;
  for (const ilm::cint& value : est.h) mant = std::max({mant, std::abs(value.real()), std::abs(value.imag())});
  return std::ldexp(double(mant), est.exponent);
}

void set_alpha(Harness& h, DlSlot& slot, double alpha) {
  uint16_t mant = 0;
  int exp = 0;
  sigma_fields(alpha, mant, exp);
  if (mant == 0 || exp < -32 || exp > 31) h.fail("test error: ALPHA not representable");
  slot.spec.alpha_given = true;
  slot.spec.alpha_mant = mant;
  slot.spec.alpha_exp = exp;
}

// extremes over the allocated PRBs of the largest estimate part
void part_range(const std::vector<ilm::QuantizedPrb>& estimate, const std::vector<int>& owner, double& smallest,
                double& largest) {
  smallest = 0;
  largest = 0;
  bool first = true;
  for (size_t prb = 0; prb < owner.size(); ++prb) {
    if (owner[prb] < 0) continue;
    const double part = largest_part(estimate[prb]);
    if (first || part < smallest) smallest = part;
    if (first || part > largest) largest = part;
    first = false;
  }
}

// Walsh columns of one amplitude: exactly orthogonal with equal norms, so every column norm of the
// sorted QR and every post-sort error energy ties
void walsh_columns(ilm::QuantizedPrb& est, int ports, int layers, int amplitude) {
  for (int c = 0; c < layers; ++c)
    for (int p = 0; p < ports; ++p) {
      const int sign = (std::bitset<8>(unsigned(p & (c + 1))).count() % 2) ? -1 : 1;
      est.h[size_t(c) * ports + p] = ilm::cint(sign * amplitude, sign * amplitude);
    }
}

// every column a port rotation of the first, so the column norms tie but the columns differ
void rotated_columns(ilm::QuantizedPrb& est, int ports, int layers) {
  for (int c = 1; c < layers; ++c)
    for (int p = 0; p < ports; ++p) est.h[size_t(c) * ports + p] = est.h[size_t((p + c) % ports)];
}

void full_scale_columns(ilm::QuantizedPrb& est) {
  int mant = 1;
  for (const ilm::cint& value : est.h) mant = std::max({mant, std::abs(value.real()), std::abs(value.imag())});
  for (ilm::cint& value : est.h) {
    const auto grow = [&](int part) { return std::clamp(int(std::lround(double(part) * 32767.0 / mant)), -32768, 32767); };
    value = ilm::cint(grow(value.real()), grow(value.imag()));
  }
  if (!est.h.empty()) est.h[0] = ilm::cint(-32768, -32768);
}

// a downlink-only processing slot, planned, then changed by the caller before it is committed
struct DlRun {
  SlotSpec map;
  DlSlot dl;
};

DlRun plan_dl(Harness& h, const DlSpec& spec, uint32_t symbol_map, int group_code) {
  DlRun run;
  run.map = spec_with(symbol_map, group_code);
  run.dl = plan_downlink(h, spec, symbol_map, group_code);
  return run;
}

void run_dl(Harness& h, DlRun& run) {
  wait_write_page(h, 800000);
  Slot up = plan_slot(h, run.map);
  program_downlink(h, run.dl);
  commit_slot(h, up);
  run.dl.tag = up.tag;
  for (const auto& block : downlink_blocks(h, run.dl)) push_block(h, block);
  push_layer_packets(h, layer_packets(h, run.dl));
  h.wait_until([&] { return h.dl.idle() && h.model().tx().empty(); }, 800000,
               "every queued s_axis_dl beat taken and every expected m_axis_tx beat");
}

SlotSpec in_mode(SlotSpec spec, int mode, int list_size) {
  for (auto& [index, desc] : spec.descriptors) {
    desc.mode = mode;
    desc.list_size = list_size;
  }
  return spec;
}

}  // namespace

namespace {

void corner_setup(Harness& h) {
  enable_interrupts(h);
  h.tx.random_stalls(0.7, 0.002, 20, 300);
}

}  // namespace

// two downlink users with identical channels in one group, at a normal and at the lowest ALPHA
ILM_TEST(dl_identical_channels) {
  corner_setup(h);
  const int n = h.config().prbs;
  const int ports = h.config().ports;
  for (int low = 0; low < 2; ++low) {
    DlSpec same;
    same.descriptors.push_back({0, downlink_ue(0, n, 1)});
    same.descriptors.push_back({1, downlink_ue(0, n, 1, 2)});
    DlRun run = plan_dl(h, same, map_of({1, 2}), ILM_GROUP_SIZE_1);
    for (int prb = 0; prb < n; ++prb)
      for (int p = 0; p < ports; ++p)
        run.dl.estimate[size_t(prb)].h[size_t(ports + p)] = run.dl.estimate[size_t(prb)].h[size_t(p)];
    if (low) {
      double smallest = 0;
      double largest = 0;
      part_range(run.dl.estimate, run.dl.owner, smallest, largest);
      set_alpha(h, run.dl, largest / 256.0);
    }
    run_dl(h, run);
  }
  h.finish(800000);
  h.expect_irq(0, "after the identical-channel downlink slots");
}

// ALPHA at both ends of its range, with one and with two downlink allocations
ILM_TEST(dl_alpha_range) {
  corner_setup(h);
  const int n = h.config().prbs;
  const int layers = h.config().layers;
  DlSpec one;
  one.descriptors.push_back({3, downlink_ue(0, n, layers)});
  DlSpec two;
  two.descriptors.push_back({3, downlink_ue(0, n / 2, layers)});
  two.descriptors.push_back({4, downlink_ue(n / 2, n - n / 2, 2, 1)});
  for (const DlSpec* spec : {&one, &two})
    for (int end = 0; end < 2; ++end) {
      DlRun run = plan_dl(h, *spec, map_of({3, 4}), ILM_GROUP_SIZE_2);
      double smallest = 0;
      double largest = 0;
      part_range(run.dl.estimate, run.dl.owner, smallest, largest);
      set_alpha(h, run.dl, end ? smallest * 16.0 : largest / 256.0);
      run_dl(h, run);
    }
  h.finish(800000);
  h.expect_irq(0, "after the ALPHA range slots");
}

// full-scale estimates and layer symbols, so port samples clip
ILM_TEST(dl_full_scale) {
  corner_setup(h);
  const int n = h.config().prbs;
  DlSpec full;
  full.descriptors.push_back({5, downlink_ue(0, n, h.config().layers)});
  full.symbol_rms = 40000;
  full.dl_scale = 65535;
  DlRun saturated = plan_dl(h, full, map_of({0, 5}), ILM_GROUP_SIZE_1);
  for (ilm::QuantizedPrb& est : saturated.dl.estimate)
    if (!est.h.empty()) full_scale_columns(est);
  run_dl(h, saturated);
  h.finish(800000);
  h.check_counters();
  if (h.model().tx_clip() == 0) h.fail("test error: the full-scale slot clipped no port sample in the model");
  h.expect_irq(0, "after the full-scale downlink slot");
}

// tied column norms in the downlink QR, then columns that also tie in every sort step
ILM_TEST(dl_tied_norms) {
  corner_setup(h);
  const int n = h.config().prbs;
  const int ports = h.config().ports;
  const int layers = h.config().layers;
  DlSpec tied;
  tied.descriptors.push_back({6, downlink_ue(0, n, layers)});
  DlRun rotated = plan_dl(h, tied, map_of({6, 7}), ILM_GROUP_SIZE_1);
  for (ilm::QuantizedPrb& est : rotated.dl.estimate)
    if (!est.h.empty()) rotated_columns(est, ports, layers);
  run_dl(h, rotated);
  DlRun walsh = plan_dl(h, tied, map_of({8}), ILM_GROUP_SIZE_4);
  for (ilm::QuantizedPrb& est : walsh.dl.estimate)
    if (!est.h.empty()) walsh_columns(est, ports, layers, 9000);
  run_dl(h, walsh);
  h.finish(800000);
  h.expect_irq(0, "after the tied-norm downlink slots");
}

namespace {

// estimates whose columns are exactly orthogonal with equal norms, so the post-sort ties at every stage
void tied_post_sort_slots(Harness& h, int mode, int list_size) {
  enable_interrupts(h);
  h.llr.random_stalls(0.8, 0.002, 20, 200);
  const int n = h.config().prbs;
  const int ports = h.config().ports;
  const int layers = h.config().layers;
  for (int round = 0; round < 2; ++round) {
    SlotSpec spec = spec_with(uplink_map(2 + round, 2), round ? ILM_GROUP_SIZE_2 : ILM_GROUP_SIZE_1);
    add_ue(spec, 0, uplink_ue(0, n / 2, layers, ILM_MOD_QAM16, mode, list_size));
    add_ue(spec, 1, uplink_ue(n / 2, n - n / 2, 1, ILM_MOD_QPSK, mode, list_size));
    add_ue(spec, 2, uplink_ue(n / 2, n - n / 2, 1, ILM_MOD_QAM64, mode, list_size));
    wait_write_page(h, 800000);
    Slot slot = plan_slot(h, spec);
    for (int prb = 0; prb < n; ++prb) {
      const int group_layers = prb < n / 2 ? layers : 2;
      walsh_columns(slot.estimate[size_t(prb)], ports, group_layers, 6000 + 500 * (prb % 3));
    }
    commit_slot(h, slot);
    push_estimates(h, slot);
    push_packets(h, symbol_packets(h, slot));
  }
  h.finish(800000);
  h.expect_irq(0, "after the tied post-sort slots");
}

}  // namespace

ILM_TEST(tied_post_sort) { tied_post_sort_slots(h, int(ILM_MODE_LMMSE), 1); }

ILM_TEST(tied_post_sort_df) { tied_post_sort_slots(h, int(ILM_MODE_DF), 1); }

ILM_TEST(tied_post_sort_chase) { tied_post_sort_slots(h, int(ILM_MODE_CHASE), 8); }

// the uplink part of a special slot in decision-feedback and Chase modes, as two slots and as one
ILM_TEST(special_slot_detect) {
  enable_interrupts(h);
  h.tx.random_stalls(0.7, 0.002, 20, 300);
  h.llr.random_stalls(0.7, 0.002, 20, 300);
  const int n = h.config().prbs;
  for (int mode : {int(ILM_MODE_DF), int(ILM_MODE_CHASE)}) {
    const int list_size = mode == ILM_MODE_CHASE ? 6 : 1;

    // downlink part first, its uplink part committed at once and estimated after the downlink symbols
    SlotSpec first = spec_with(map_of({0, 1, 2, 3, 4, 5, 6, 7, 8, 9}), ILM_GROUP_SIZE_1);
    DlSpec dl;
    dl.descriptors.push_back({0, downlink_ue(0, n, 2)});
    wait_write_page(h, 800000);
    start_pair(h, first, dl);
    SlotSpec second = spec_with(map_of({}, {12, 13}), ILM_GROUP_SIZE_1);
    add_ue(second, 4, uplink_ue(0, n, 2, ILM_MOD_QAM16, mode, list_size));
    second.snr_db = 30;
    second.max_ber = 0.1;
    wait_write_page(h, 800000);
    Slot uplink = plan_slot(h, second);
    commit_slot(h, uplink);
    h.wait_until([&] { return h.dl.idle() && h.model().tx().empty(); }, 800000, "the downlink part on m_axis_tx");
    push_estimates(h, uplink);
    push_packets(h, symbol_packets(h, uplink));
    expect_slot_bits(h, uplink);
    h.finish(800000);

    // one mixed slot, downlink symbols first
    SlotSpec mixed = spec_with(map_of({0, 1, 2, 3, 4, 5, 6, 7, 8, 9}, {12, 13}), ILM_GROUP_SIZE_2);
    add_ue(mixed, 2, uplink_ue(0, n / 2, 1, ILM_MOD_QAM64, mode, list_size));
    add_ue(mixed, 6, uplink_ue(n / 2, n - n / 2, 2, ILM_MOD_QPSK, mode, list_size));
    mixed.snr_db = 32;
    mixed.max_ber = 0.1;
    DlSpec part;
    part.descriptors.push_back({5, downlink_ue(0, n, 2)});
    wait_write_page(h, 800000);
    start_pair(h, mixed, part);
    h.wait_until([&] { return h.dl.idle() && h.model().tx().empty(); }, 800000, "the mixed slot on m_axis_tx");
    h.finish(800000);
  }
  h.expect_irq(0, "after the special slots");
}

namespace {

// a downlink slot made late, then slots with another allocation and mode committed meanwhile
void dl_late_slots(Harness& h, int uplink_mode, int list_size) {
  enable_interrupts(h);
  h.tx.random_stalls(0.7, 0.002, 20, 300);
  const int n = h.config().prbs;
  h.ce.set_gaps(0.3, 6);

  DlSpec first_dl;
  first_dl.descriptors.push_back({0, downlink_ue(0, n, 2)});
  DlRun first = plan_dl(h, first_dl, map_of({0, 1, 2}), ILM_GROUP_SIZE_1);
  Slot first_map = plan_slot(h, first.map);
  program_downlink(h, first.dl);
  commit_slot(h, first_map);
  first.dl.tag = first_map.tag;
  h.write(ILM_REG_DEADLINE, 30);
  std::vector<std::vector<Beat>> blocks = downlink_blocks(h, first.dl);
  for (int b = 0; b < 3; ++b) push_block(h, blocks[size_t(b)]);
  h.wait_until([&] { return h.ce.idle(); }, 5000, "three estimate blocks");
  h.run(300);
  h.expect_irq(ILM_IRQ_LATE_JOB, "downlink jobs not retired 30 cycles after the first estimate beat");
  h.expect_register(ILM_REG_LATE_TAG, uint32_t(first_map.tag), "LATE_TAG");
  h.clear_irq(ILM_IRQ_LATE_JOB);

  // another downlink allocation and group size, then an uplink slot in Chase mode
  SlotSpec second_map = spec_with(map_of({3, 4}), ILM_GROUP_SIZE_4);
  DlSpec second_dl;
  second_dl.descriptors.push_back({3, downlink_ue(0, n / 2, h.config().layers, 1)});
  second_dl.descriptors.push_back({7, downlink_ue(n / 2, n - n / 2, 1, 3)});
  second_dl.dl_scale = 40000;
  Slot second_up = plan_slot(h, second_map);
  DlSlot second = plan_downlink(h, second_dl, second_map.symbol_map, second_map.group_code);
  program_downlink(h, second);
  commit_slot(h, second_up);
  second.tag = second_up.tag;
  h.write(ILM_REG_DEADLINE, ILM_DEADLINE_RESET);

  for (size_t b = 3; b < blocks.size(); ++b) push_block(h, blocks[b]);
  push_layer_packets(h, layer_packets(h, first.dl));
  for (const auto& block : downlink_blocks(h, second)) push_block(h, block);
  push_layer_packets(h, layer_packets(h, second));

  SlotSpec third = spec_with(uplink_map(5, 2), ILM_GROUP_SIZE_2);
  add_ue(third, 9, uplink_ue(0, n, 2, ILM_MOD_QAM16, uplink_mode, list_size));
  third.snr_db = 30;
  third.max_ber = 0.1;
  wait_write_page(h, 800000);
  start_slot(h, third);
  h.wait_until([&] { return h.dl.idle() && h.model().tx().empty(); }, 800000, "both downlink slots on m_axis_tx");
  h.finish(800000);
  h.expect_irq(0, "LATE_JOB raised once for the late slot, and not for the next");
  h.expect_register(ILM_REG_LATE_TAG, uint32_t(first_map.tag), "LATE_TAG kept");
}

}  // namespace

ILM_TEST(dl_late_change) { dl_late_slots(h, int(ILM_MODE_CHASE), 8); }

// the same with the uplink slot in LMMSE mode
ILM_TEST(dl_late_change_lmmse) { dl_late_slots(h, int(ILM_MODE_LMMSE), 1); }

// one slot detected in decision-feedback mode and again, from the same estimates and samples, in Chase
// mode with list size 1; the block's LLRs of the two slots must be equal
ILM_TEST(list_one_equals_df) {
  enable_interrupts(h);
  h.llr.random_stalls(0.8, 0.002, 20, 200);
  const int n = h.config().prbs;
  const int layers = h.config().layers;
  std::map<int, std::vector<ilm::LlrBeat>> seen[2];
  int slot_tag[2] = {-1, -1};
  h.llr_monitor = [&](const ilm::LlrBeat& beat) {
    for (int k = 0; k < 2; ++k)
      if (beat.tag == slot_tag[k]) seen[k][beat.dest].push_back(beat);
  };

  SlotSpec spec = spec_with(uplink_map(3, 3), ILM_GROUP_SIZE_1);
  spec.spread = ChannelSpread::Prb;
  spec.snr_db = 24;
  spec.max_ber = 0.2;
  add_ue(spec, 0, uplink_mixed(0, n / 2, {ILM_MOD_QAM16, ILM_MOD_QAM64}));
  add_ue(spec, 1, uplink_ue(0, n / 2, layers - 2, ILM_MOD_QPSK));
  add_ue(spec, 2, uplink_ue(n / 2, n - n / 2, layers, ILM_MOD_QAM256));
  Slot df = plan_slot(h, in_mode(spec, ILM_MODE_DF, 1));
  Slot chase = df;
  chase.spec = in_mode(df.spec, ILM_MODE_CHASE, 1);

  Slot* slots[2] = {&df, &chase};
  for (int k = 0; k < 2; ++k) {
    wait_write_page(h, 800000);
    commit_slot(h, *slots[k]);
    slot_tag[k] = slots[k]->tag;
    push_estimates(h, *slots[k]);
    push_packets(h, symbol_packets(h, *slots[k]));
    expect_slot_bits(h, *slots[k]);
  }
  h.finish(800000);

  size_t compared = 0;
  for (const auto& [ue, beats] : seen[0]) {
    const std::vector<ilm::LlrBeat>& other = seen[1][ue];
    if (other.size() != beats.size())
      h.fail("UE " + std::to_string(ue) + ": " + std::to_string(beats.size()) + " decision-feedback beats, " +
             std::to_string(other.size()) + " Chase beats");
    for (size_t b = 0; b < beats.size(); ++b, ++compared)
      if (beats[b].llr != other[b].llr || beats[b].keep != other[b].keep || beats[b].last != other[b].last)
        h.fail("UE " + std::to_string(ue) + " beat " + std::to_string(b) + ": Chase with list size 1 differs from decision feedback");
  }
  if (compared == 0 || seen[1].size() != seen[0].size()) h.fail("no LLR beats compared between the two modes");
  h.log(std::to_string(compared) + " m_axis_llr beats equal in decision-feedback and list-size-1 Chase modes");
  h.expect_irq(0, "after the two slots");
}
