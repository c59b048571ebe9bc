#include <algorithm>
#include <cmath>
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

uint32_t dl_range(int first, int count) {
  uint8_t kinds[ILM_NUM_SYMBOLS] = {};
  for (int s = first; s < first + count; ++s) kinds[s] = ILM_SYM_DL;
  return ilm_symbol_map(kinds);
}

void add_dl(DlSpec& spec, int ue, const ilm::Descriptor& desc) { spec.descriptors.push_back({ue, desc}); }

ilm::Descriptor dl_codes(int prb_start, int prb_count, std::initializer_list<int> codes) {
  ilm::Descriptor desc = downlink_ue(prb_start, prb_count, int(codes.size()));
  int k = 0;
  for (int code : codes) desc.layer_code[k++] = code;
  return desc;
}

void output_stalls(Harness& h) {
  h.tx.random_stalls(0.7, 0.002, 20, 300);
  h.llr.random_stalls(0.7, 0.002, 20, 300);
}

void wait_downlink(Harness& h, uint64_t limit) {
  h.wait_until([&] { return h.dl.idle() && h.model().tx().empty(); }, limit,
               "every queued s_axis_dl beat taken and every expected m_axis_tx beat");
}

void wait_sources(Harness& h, uint64_t limit) {
  h.wait_until([&] { return h.ce.idle() && h.rx.idle() && h.dl.idle(); }, limit, "the queued beats");
  h.run(200);
}

// every port of every group no stronger than the limit, by the stored coefficients
void check_port_power(Harness& h, const DlSlot& slot, const std::string& what) {
  const ilm::Config& cfg = h.config();
  const double limit = ilm::power_limit_value(slot.spec.power_limit);
  for (int g = 0; g * slot.group_size < cfg.prbs; ++g) {
    if (slot.owner[g * slot.group_size] < 0) continue;
    const ilm::GroupWeights* weights = h.model().weights(slot.tag, g, ilm::kDirDl);
    if (!weights) h.fail(what + ": model has no precoder for group " + std::to_string(g));
    const int layers = int(weights->precoder.size()) / cfg.ports;
    const double scale = std::ldexp(1.0, 2 * (weights->precoder_shift - 17));
    for (int p = 0; p < cfg.ports; ++p) {
      double power = 0;
      for (int l = 0; l < layers; ++l) power += std::norm(ilm::cdouble(weights->precoder[size_t(l) * cfg.ports + p].real(),
                                                                      weights->precoder[size_t(l) * cfg.ports + p].imag()));
      power *= scale;
      if (power > limit * (1 + 1e-3))
        h.fail(what + ": port " + std::to_string(p) + " of group " + std::to_string(g) + " at " +
               std::to_string(power) + " against the limit " + std::to_string(limit));
    }
  }
}

}  // namespace

// one downlink slot: co-scheduled and single UEs, amplitude codes, unallocated PRBs
ILM_TEST(dl_slot) {
  enable_interrupts(h);
  output_stalls(h);
  h.ce.set_gaps(0.2, 5);
  h.dl.set_gaps(0.1, 3);
  const int n = h.config().prbs;
  const int lmax = h.config().layers;

  SlotSpec ul = spec_with(map_of({0, 1, 2, 5, 6}), ILM_GROUP_SIZE_2);
  DlSpec dl;
  add_dl(dl, 3, dl_codes(0, n / 4, {0, 4}));
  add_dl(dl, 8, dl_codes(0, n / 4, {2}));
  ilm::Descriptor wide = dl_codes(n / 2, n / 4, {0, 15, 8, 1, 0, 0, 0, 0});
  wide.layers = std::min(lmax, 4);
  add_dl(dl, 1, wide);
  const int tail = (3 * n / 4 + 3) / 4 * 4;
  add_dl(dl, 12, downlink_ue(tail, n - tail, std::min(lmax, 2), 6));
  dl.spread = ChannelSpread::Prb;
  start_pair(h, ul, dl);
  wait_downlink(h, 400000);
  h.finish();
  h.expect_irq(0, "after a clean downlink slot");
}

// estimate blocks of a downlink slot: a missing block and one for an unallocated PRB
ILM_TEST(dl_estimate_framing) {
  enable_interrupts(h);
  output_stalls(h);
  const int n = h.config().prbs;

  SlotSpec map = spec_with(dl_range(0, 2), ILM_GROUP_SIZE_1);
  DlSpec dl;
  add_dl(dl, 0, downlink_ue(0, n / 2, 2));
  add_dl(dl, 1, downlink_ue(n / 2 + 2, n - n / 2 - 2, 1));
  SlotPair pair;
  pair.ul = plan_slot(h, map);
  pair.dl = plan_downlink(h, dl, map.symbol_map, map.group_code);
  program_downlink(h, pair.dl);
  commit_slot(h, pair.ul);
  pair.dl.tag = pair.ul.tag;

  const size_t mark = h.model().framing().size();
  for (const auto& block : downlink_blocks(h, pair.dl)) {
    const int prb = int(block.front().user & 0x1ff);
    if (prb == 3) continue;
    if (prb == n / 2 + 2) push_block(h, raw_block(h, n / 2, ILM_DIR_DL, pair.dl.tag, 1));
    push_block(h, block);
  }
  wait_sources(h, 200000);
  bool missing = false;
  for (size_t i = mark; i < h.model().framing().size(); ++i)
    missing |= h.model().framing()[i].cause == int(ILM_FRM_CE_MISSING);
  if (!missing) h.fail("model: no MISSING for the skipped block");
  expect_framing(h, ILM_FRM_CE_UNMATCHED, "a block of an unallocated PRB");

  // the group without estimates precodes to zero samples
  const ilm::GroupWeights* weights = h.model().weights(pair.dl.tag, 3, ilm::kDirDl);
  if (!weights) h.fail("model: no precoder for the group without estimates");
  for (const ilm::cint& w : weights->precoder)
    if (w != ilm::cint(0, 0)) h.fail("model: nonzero precoder for a group without estimates");
  push_layer_packets(h, layer_packets(h, pair.dl));
  wait_downlink(h, 400000);
  h.finish();
  h.expect_irq(0, "after the estimate framing slot");
}

// the smallest slot with two downlink allocation groups: one symbol, one layer each
ILM_TEST(dl_minimal_two_groups) {
  enable_interrupts(h);
  const int n = h.config().prbs;
  SlotSpec map = spec_with(dl_range(0, 1), ILM_GROUP_SIZE_1);
  DlSpec dl;
  add_dl(dl, 0, downlink_ue(0, n / 4, 1));
  add_dl(dl, 1, downlink_ue(n / 2, n / 4, 1));
  start_pair(h, map, dl);
  wait_downlink(h, 100000);
  h.finish();
  h.expect_irq(0, "after one symbol of two groups");
}

// the smallest pair of downlink slots: one job each
ILM_TEST(dl_minimal_two_slots) {
  enable_interrupts(h);
  for (int slot = 0; slot < 2; ++slot) {
    SlotSpec map = spec_with(dl_range(slot, 1), ILM_GROUP_SIZE_1);
    DlSpec dl;
    add_dl(dl, slot, downlink_ue(0, 1, 1));
    wait_write_page(h, 100000);
    start_pair(h, map, dl);
    wait_downlink(h, 100000);
  }
  h.finish();
  h.expect_irq(0, "after two one-job slots");
}

// DR-08: downlink-only slots back to back, each with its own output scale and limit
ILM_TEST(dl_consecutive_scales) {
  enable_interrupts(h);
  output_stalls(h);
  h.dl.set_gaps(0.05, 2);
  const int n = h.config().prbs;
  const int lmax = h.config().layers;
  const uint16_t scales[4] = {32768, 9000, 65535, 20000};
  const uint16_t limits[4] = {65535, 20000, 65535, 5000};

  for (int s = 0; s < 4; ++s) {
    SlotSpec ul = spec_with(dl_range(s, 10 - s), s % 3);
    DlSpec dl;
    dl.dl_scale = scales[s];
    dl.power_limit = limits[s];
    dl.symbol_rms = s == 2 ? 12000.0 : 3000.0;
    add_dl(dl, s, downlink_ue(0, n / 2, lmax));
    add_dl(dl, 15 - s, downlink_ue(n / 2, n - n / 2, 1 + s % lmax));
    wait_write_page(h, 400000);
    start_pair(h, ul, dl);
  }
  wait_downlink(h, 1500000);
  h.finish(600000);
  if (h.model().tx_clip() == 0) h.log("no sample clipped, TX_CLIP compared at zero");
  h.expect_irq(0, "after four downlink slots");
}

// DR-01, committed as two processing slots: the downlink part flows before the uplink estimates
ILM_TEST(special_two_slots) {
  enable_interrupts(h);
  output_stalls(h);
  const int n = h.config().prbs;

  SlotSpec first = spec_with(dl_range(0, 10), ILM_GROUP_SIZE_1);
  DlSpec dl;
  add_dl(dl, 0, downlink_ue(0, n, h.config().layers));
  SlotPair downlink = start_pair(h, first, dl);

  // the uplink part is committed at once, but its estimator runs only after the downlink symbols left
  SlotSpec second = spec_with(map_of({}, {12, 13}), ILM_GROUP_SIZE_1);
  add_ue(second, 4, uplink_ue(0, n, 2, ILM_MOD_QAM16));
  second.snr_db = 36;
  Slot uplink = plan_slot(h, second);
  commit_slot(h, uplink);
  wait_downlink(h, 400000);
  if (!h.ce.idle()) h.fail("estimates of the downlink part still queued after its symbols left");
  h.log("downlink part sent " + std::to_string(h.tx_beats()) + " m_axis_tx beats before any uplink estimate");
  push_estimates(h, uplink);
  push_packets(h, symbol_packets(h, uplink));
  expect_slot_bits(h, uplink);
  h.finish();
  h.expect_irq(0, "after the special slot in two parts");
  (void)downlink;
}

// DR-01, committed as one mixed slot: downlink symbols first, then uplink ones
ILM_TEST(special_mixed_slot) {
  enable_interrupts(h);
  output_stalls(h);
  h.rx.set_gaps(0.1, 3);
  h.dl.set_gaps(0.1, 3);
  const int n = h.config().prbs;

  SlotSpec ul = spec_with(map_of({0, 1, 2, 3, 4, 5, 6, 7, 8, 9}, {12, 13}), ILM_GROUP_SIZE_2);
  add_ue(ul, 2, uplink_ue(0, n / 2, 1, ILM_MOD_QAM64));
  add_ue(ul, 6, uplink_ue(n / 2, n - n / 2, 2, ILM_MOD_QPSK));
  ul.snr_db = 36;
  DlSpec dl;
  add_dl(dl, 5, downlink_ue(0, n / 2, 2));
  add_dl(dl, 9, dl_codes(n / 2, n / 4, {3}));
  start_pair(h, ul, dl);
  wait_downlink(h, 600000);
  h.finish();
  h.expect_irq(0, "after the mixed slot");
}

// uplink, downlink and special slots back to back, every source queued at once
ILM_TEST(ul_dl_special_back_to_back) {
  enable_interrupts(h);
  output_stalls(h);
  h.ce.set_gaps(0.1, 3);
  const int n = h.config().prbs;

  SlotSpec up = spec_with(map_of({}, {0, 1, 2, 3}), ILM_GROUP_SIZE_1);
  add_ue(up, 0, uplink_ue(0, n, 2, ILM_MOD_QAM16));
  up.snr_db = 36;
  start_pair(h, up, DlSpec{});

  SlotSpec down_map = spec_with(dl_range(0, 6), ILM_GROUP_SIZE_4);
  DlSpec down;
  add_dl(down, 1, downlink_ue(0, n, 2, 2));
  start_pair(h, down_map, down);

  wait_write_page(h, 400000);
  SlotSpec special = spec_with(map_of({0, 1, 2}, {11, 12, 13}), ILM_GROUP_SIZE_2);
  add_ue(special, 3, uplink_ue(0, n, 1, ILM_MOD_QAM256));
  special.snr_db = 40;
  DlSpec part;
  add_dl(part, 7, downlink_ue(0, n / 2, 1));
  start_pair(h, special, part);

  wait_write_page(h, 400000);
  SlotSpec again = spec_with(map_of({4, 5}), ILM_GROUP_SIZE_1);
  DlSpec last;
  add_dl(last, 2, downlink_ue(n / 2, n - n / 2, h.config().layers));
  last.dl_scale = 50000;
  start_pair(h, again, last);
  wait_downlink(h, 1500000);
  h.finish(800000);
  h.expect_irq(0, "after four slots of both directions");
}

// A four-PRB LMMSE slot of one uplink symbol, then a slot of one downlink symbol. It is kept short
// because make gate runs it with unit netlists in place of their RTL.
ILM_TEST(ul_dl_short) {
  enable_interrupts(h);

  SlotSpec up = spec_with(map_of({}, {2}), ILM_GROUP_SIZE_1);
  add_ue(up, 0, uplink_mixed(0, 4, {ILM_MOD_QAM16, ILM_MOD_QPSK}));
  up.snr_db = 36;
  start_pair(h, up, DlSpec{});

  wait_write_page(h, 400000);
  SlotSpec down_map = spec_with(dl_range(1, 1), ILM_GROUP_SIZE_1);
  DlSpec down;
  add_dl(down, 1, downlink_ue(4, 4, 2));
  start_pair(h, down_map, down);
  wait_downlink(h, 400000);
  h.finish();
  h.expect_irq(0, "after an uplink and a downlink slot");
}

// reset in the middle of a downlink symbol, with the upstream source not reset
ILM_TEST(dl_reset_mid_symbol) {
  enable_interrupts(h);
  output_stalls(h);
  const int n = h.config().prbs;

  SlotSpec map = spec_with(dl_range(0, 4), ILM_GROUP_SIZE_1);
  DlSpec dl;
  add_dl(dl, 0, downlink_ue(0, n, 2));
  start_pair(h, map, dl);
  const size_t total = h.dl.queued();
  h.wait_until([&] { return h.dl.queued() < total / 2 && h.tx_beats() > 20; }, 400000, "half of the downlink slot");
  if (!h.dl.valid()) h.wait_until([&] { return h.dl.valid(); }, 100, "an offered s_axis_dl beat");
  h.assert_reset();
  h.run(3);
  h.release_reset();
  h.run(2);

  // the stale remainder is discarded until the next slot's start of slot
  enable_interrupts(h);
  SlotSpec next = spec_with(dl_range(2, 3), ILM_GROUP_SIZE_2);
  DlSpec fresh;
  add_dl(fresh, 4, downlink_ue(0, n, 1, 5));
  SlotPair pair = start_pair(h, next, fresh);
  if (pair.ul.tag != 0) h.fail("model: first commit after reset is not tag 0");
  wait_sources(h, 800000);
  expect_framing(h, ilm::kFrmDlNoSos, "stale downlink beats of the slot cut by reset");
  wait_downlink(h, 400000);
  h.finish();
  h.expect_irq(0, "after the slot that follows the reset");
}

// beta < 1 with the strongest port over the limit before scaling, then beta = 1 with every port below
ILM_TEST(dl_power_limit) {
  enable_interrupts(h);
  output_stalls(h);
  const int g = 4;

  for (int pass = 0; pass < 2; ++pass) {
    SlotSpec map = spec_with(dl_range(1, 2), ILM_GROUP_SIZE_4);
    DlSpec dl;
    dl.angle_spread_deg = 30;
    add_dl(dl, 1, downlink_ue(0, g, h.config().layers));

    // redraw until the strongest port sits well inside the 16-bit limit and clear of the next one
    DlSlot planned;
    ilm::PrecFloat open;
    double peak = 1e9;
    double second = 0;
    for (int draw = 0; draw < 40 && (peak > 0.5 || peak < 1.01 * second); ++draw) {
      if (draw && peak > 0.5) dl.port_power *= 0.3 / peak;
      planned = plan_downlink(h, dl, map.symbol_map, map.group_code);
      planned.spec.power_limit = 65535;
      open = planned_precoder(h, planned, 0);
      std::vector<double> sorted = open.port_power;
      std::sort(sorted.rbegin(), sorted.rend());
      peak = sorted[0];
      second = sorted.size() > 1 ? sorted[1] : 0;
    }
    if (peak > 0.5 || peak < 1.01 * second)
      h.fail("test error: no channel with one clearly strongest port (last " + std::to_string(peak) + ", " +
             std::to_string(second) + ")");

    // exactly one port over the limit, or every port below it
    const double target = pass == 0 ? std::sqrt(peak * second) : 1.4 * peak;
    dl.power_limit = uint16_t(std::round(std::ldexp(target, 16)));
    planned.spec.power_limit = dl.power_limit;
    const ilm::PrecFloat ref = planned_precoder(h, planned, 0);
    if ((pass == 0) != (ref.beta < 1)) h.fail("test error: float64 beta " + std::to_string(ref.beta));
    int over = 0;
    for (double power : open.port_power) over += power > ilm::power_limit_value(dl.power_limit);
    if (over != (pass == 0 ? 1 : 0)) h.fail("test error: " + std::to_string(over) + " ports over the limit");
    h.log(std::string(pass == 0 ? "scaled" : "unscaled") + " group: beta " + std::to_string(ref.beta) + ", " +
          std::to_string(over) + " port over the limit before scaling");

    // the same channel through the block, with the limit chosen above
    wait_write_page(h, 400000);
    SlotPair pair;
    pair.ul = plan_slot(h, map);
    pair.dl = planned;
    pair.dl.spec.power_limit = dl.power_limit;
    program_downlink(h, pair.dl);
    commit_slot(h, pair.ul);
    pair.dl.tag = pair.ul.tag;
    for (const auto& block : downlink_blocks(h, pair.dl)) push_block(h, block);
    push_layer_packets(h, layer_packets(h, pair.dl));
    wait_downlink(h, 400000);
    check_port_power(h, pair.dl, pass == 0 ? "scaled group" : "unscaled group");

    // the stored precoder against the float64 one
    const ilm::GroupWeights* weights = h.model().weights(pair.dl.tag, 0, ilm::kDirDl);
    double error = 0;
    double energy = 0;
    for (size_t i = 0; i < ref.w.size(); ++i) {
      const ilm::cint& w = weights->precoder[i];
      error += std::norm(ilm::cdouble(w.real(), w.imag()) * std::ldexp(1.0, weights->precoder_shift - 17) - ref.w[i]);
      energy += std::norm(ref.w[i]);
    }
    h.log("stored precoder against float64: " + std::to_string(10 * std::log10(error / energy)) + " dB");
    if (error > energy * 1e-4) h.fail("stored precoder more than -40 dB from the float64 one");
  }
  h.finish();
}

// downlink descriptors at commit, and every illegal value the interface lists for them
ILM_TEST(dl_malformed) {
  enable_interrupts(h);
  const int n = h.config().prbs;
  const int lmax = h.config().layers;
  const int q = n / 4;

  struct Case {
    const char* name;
    int group_code;
    std::vector<std::pair<int, ilm::Descriptor>> extra;
    uint16_t mask;
    int reason;
  };
  ilm::Descriptor mode_1 = downlink_ue(0, q, 1);
  mode_1.mode = 1;
  ilm::Descriptor mode_2 = downlink_ue(0, q, 1);
  mode_2.mode = 2;
  ilm::Descriptor mode_3 = downlink_ue(0, q, 1);
  mode_3.mode = 3;
  ilm::Descriptor list_1 = downlink_ue(0, q, 1);
  list_1.list_size = 1;
  ilm::Descriptor list_15 = downlink_ue(0, q, 1);
  list_15.list_size = 15;
  ilm::Descriptor layers_then_mode = downlink_ue(0, q, 0);
  layers_then_mode.mode = 2;
  ilm::Descriptor uplink_as_downlink = uplink_ue(0, q, 1, ILM_MOD_QPSK);
  uplink_as_downlink.dir = ILM_DIR_DL;
  ilm::Descriptor all_codes = downlink_ue(0, q, lmax);
  for (int k = 0; k < 8; ++k) all_codes.layer_code[k] = 15 - k;

  // UE 7 on the upper half survives every case
  std::vector<Case> cases = {
      {"accepted, every code", 0, {{2, all_codes}}, 0, 0},
      {"same range as an uplink UE", 0, {{3, downlink_ue(2 * q, q, 1)}}, 0, 0},
      {"zero layers", 0, {{0, downlink_ue(0, q, 0)}}, 1u << 0, ILM_MAL_LAYERS},
      {"too many layers", 0, {{1, downlink_ue(0, q, lmax + 1)}}, 1u << 1, ILM_MAL_LAYERS},
      {"layers before mode", 0, {{4, layers_then_mode}}, 1u << 4, ILM_MAL_LAYERS},
      {"mode 1", 0, {{5, mode_1}}, 1u << 5, ILM_MAL_MODE},
      {"mode 2", 0, {{6, mode_2}}, 1u << 6, ILM_MAL_MODE},
      {"mode 3", 0, {{8, mode_3}}, 1u << 8, ILM_MAL_MODE},
      {"list 1", 0, {{9, list_1}}, 1u << 9, ILM_MAL_LIST},
      {"list 15", 0, {{10, list_15}}, 1u << 10, ILM_MAL_LIST},
      {"uplink written with dir set", 0, {{11, uplink_as_downlink}}, 1u << 11, ILM_MAL_LIST},
      {"count 0", 0, {{12, downlink_ue(0, 0, 1)}}, 1u << 12, ILM_MAL_RANGE},
      {"past the carrier", 0, {{13, downlink_ue(n - 2, 4, 1)}}, 1u << 13, ILM_MAL_RANGE},
      {"start misaligned", ILM_GROUP_SIZE_4, {{14, downlink_ue(2, 4, 1)}}, 1u << 14, ILM_MAL_ALIGN},
      {"count misaligned", ILM_GROUP_SIZE_2, {{15, downlink_ue(0, 3, 1)}}, 1u << 15, ILM_MAL_ALIGN},
      {"overlap", 0, {{0, downlink_ue(0, q, 1)}, {1, downlink_ue(2, q, 1)}}, 1u << 1, ILM_MAL_OVERLAP},
      {"layer sum", 0, {{2, downlink_ue(0, q, lmax - 1)}, {3, downlink_ue(0, q, 2)}}, 1u << 3, ILM_MAL_LAYER_SUM},
      {"full group", 0, {{2, downlink_ue(0, q, lmax - 1)}, {3, downlink_ue(0, q, 1)}}, 0, 0},
  };

  for (const Case& test : cases) {
    SlotSpec ul = spec_with(map_of({0}, {3}), test.group_code);
    add_ue(ul, 7, uplink_ue(2 * q, n - 2 * q, 1, ILM_MOD_QAM16));
    ul.snr_db = 38;
    ul.expect_first_reason = test.mask ? test.reason : -1;
    DlSpec dl;
    dl.descriptors = test.extra;
    dl.expect_drop_mask = test.mask;
    wait_write_page(h, 400000);
    h.log(std::string("case ") + test.name);
    const uint32_t mal_before = h.read(ILM_REG_MAL_INFO);
    start_pair(h, ul, dl);
    if (!test.mask) h.expect_register(ILM_REG_MAL_INFO, mal_before, std::string(test.name) + ": MAL_INFO kept");
  }
  wait_downlink(h, 800000);
  h.finish(800000);
  h.expect_irq(0, "after the downlink descriptor cases");
}

// TX_CLIP and DETECT_SAT: counted, read, cleared by any write
ILM_TEST(dl_counters) {
  enable_interrupts(h);
  output_stalls(h);
  const int n = h.config().prbs;

  SlotSpec map = spec_with(dl_range(0, 2), ILM_GROUP_SIZE_1);
  DlSpec loud;
  loud.dl_scale = 65535;
  loud.symbol_rms = 20000;
  add_dl(loud, 0, downlink_ue(0, n, h.config().layers));
  start_pair(h, map, loud);
  wait_downlink(h, 400000);
  h.run(100);
  const uint64_t clips = h.model().tx_clip();
  if (clips == 0) h.fail("test error: the loud slot clipped no sample in the model");
  h.expect_register(ILM_REG_TX_CLIP, uint32_t(std::min<uint64_t>(clips, 0xffffffffu)), "TX_CLIP after a loud slot");
  h.write(ILM_REG_TX_CLIP, 0x12345678u);
  h.expect_register(ILM_REG_TX_CLIP, 0, "TX_CLIP after a write");
  h.expect_register(ILM_REG_DETECT_SAT, uint32_t(std::min<uint64_t>(h.model().detect_sat(), 0xffffffffu)),
                    "DETECT_SAT with no list detection");
  h.write(ILM_REG_DETECT_SAT, 0xffffffffu);
  h.expect_register(ILM_REG_DETECT_SAT, 0, "DETECT_SAT after a write");

  // a quiet slot counts nothing, then a loud one counts again from zero
  DlSpec quiet;
  add_dl(quiet, 1, downlink_ue(0, n, 1));
  wait_write_page(h, 400000);
  start_pair(h, spec_with(dl_range(3, 1), ILM_GROUP_SIZE_1), quiet);
  wait_downlink(h, 400000);
  wait_write_page(h, 400000);
  start_pair(h, spec_with(dl_range(5, 1), ILM_GROUP_SIZE_2), loud);
  wait_downlink(h, 400000);
  h.finish();
  h.log("TX_CLIP counted " + std::to_string(h.model().tx_clip()) + " parts in all");
}

// the downlink port's framing causes, each followed by a clean slot
ILM_TEST(dl_framing) {
  enable_interrupts(h);
  output_stalls(h);
  const int n = h.config().prbs;
  const int vectors = n * ilm::kScPerPrb;

  auto slot_with = [&](uint32_t map) {
    DlSpec dl;
    add_dl(dl, 0, downlink_ue(0, n / 2, 2));
    add_dl(dl, 1, downlink_ue(n / 2, n - n / 2, 1));
    wait_write_page(h, 400000);
    return start_pair(h, spec_with(map, ILM_GROUP_SIZE_1), dl, false);
  };

  // beats before the first start of slot
  Beat stray;
  stray.user = 2;
  stray.last = true;
  h.dl.push(stray);
  h.run(50);
  expect_framing(h, ilm::kFrmDlNoSos, "a beat before any start of slot");

  // a skipped symbol and a short one
  SlotPair a = slot_with(dl_range(0, 4));
  std::vector<Packet> packets = layer_packets(h, a.dl);
  packets.erase(packets.begin() + 1);
  packets[1].beats.resize(vectors / 3);
  packets[1].beats.back().last = true;
  push_layer_packets(h, packets);
  wait_sources(h, 400000);
  expect_framing(h, ilm::kFrmDlLength, "a short downlink symbol");

  // a long symbol, then a symbol that is not downlink in the map
  SlotPair b = slot_with(dl_range(2, 3));
  packets = layer_packets(h, b.dl);
  packets[0].beats.back().last = false;
  for (int extra = 1; extra <= 5; ++extra) packets[0].beats.push_back(packets[0].beats[extra]);
  packets[0].beats.back().last = true;
  Packet wrong = packets[1];
  wrong.beats.front().user = 9;
  packets.insert(packets.begin() + 1, wrong);
  push_layer_packets(h, packets);
  wait_sources(h, 400000);
  expect_framing(h, ilm::kFrmDlIndex, "a symbol index outside the map");

  // an early start of slot closes the downlink part and opens the next slot
  SlotPair c = slot_with(dl_range(0, 5));
  SlotPair d = slot_with(dl_range(6, 2));
  packets = layer_packets(h, c.dl);
  packets.resize(2);
  packets[1].beats.resize(vectors / 2);
  push_layer_packets(h, packets);
  push_layer_packets(h, layer_packets(h, d.dl));
  wait_sources(h, 400000);
  expect_framing(h, ilm::kFrmDlEarlySos, "an early start of slot");

  // an idle downlink port is closed by IDLE_TIMEOUT
  h.write(ILM_REG_IDLE_TIMEOUT, 3000);
  SlotPair e = slot_with(dl_range(1, 3));
  packets = layer_packets(h, e.dl);
  packets.resize(1);
  push_layer_packets(h, packets);
  wait_sources(h, 400000);
  h.wait_until([&] { return h.model().framing().size() && h.model().framing().back().cause == ilm::kFrmDlTimeout; },
               100000, "the idle timeout of the downlink port");
  h.run(50);
  expect_framing(h, ilm::kFrmDlTimeout, "an idle downlink port");
  h.write(ILM_REG_IDLE_TIMEOUT, ILM_IDLE_TIMEOUT_RESET);

  SlotPair f = slot_with(dl_range(0, 2));
  push_layer_packets(h, layer_packets(h, f.dl));
  wait_downlink(h, 400000);
  h.finish();
}

// Indices 14 and 15 name no symbol of the map, so each packet is discarded, whether it opens
// the slot or comes inside it. The map ends at 13 so that both look later than every symbol.
ILM_TEST(dl_index_past_map) {
  enable_interrupts(h);
  output_stalls(h);
  const int n = h.config().prbs;

  DlSpec dl;
  add_dl(dl, 0, downlink_ue(0, n / 2, 2));
  add_dl(dl, 1, downlink_ue(n / 2, n - n / 2, 1));
  SlotPair a = start_pair(h, spec_with(map_of({0, 1, 2, 13}), ILM_GROUP_SIZE_1), dl, false);
  wait_active(h, a.dl.tag, 400000);
  std::vector<Packet> packets = layer_packets(h, a.dl);

  auto outside = [](const Packet& like, int index, bool sos) {
    Packet packet = like;
    for (Beat& beat : packet.beats) beat.user = uint32_t(index);
    if (sos) packet.beats.front().user |= 0x10u;
    return packet;
  };
  auto discard = [&](const Packet& packet, const std::string& what) {
    const size_t mark = h.model().framing().size();
    push_layer_packets(h, {packet});
    wait_sources(h, 400000);
    if (h.model().framing().size() != mark + 1) h.fail(what + ": model reports no single framing event");
    expect_framing(h, ilm::kFrmDlIndex, what);
  };

  discard(outside(packets[0], 15, true), "index 15 with the start of slot");
  discard(outside(packets[0], 14, false), "index 14 ahead of the first symbol");
  packets[0].beats.front().user &= ~0x10u;
  push_layer_packets(h, {packets[0], packets[1]});
  discard(outside(packets[2], 15, false), "index 15 inside the slot");
  push_layer_packets(h, {packets[2]});
  discard(outside(packets[3], 14, false), "index 14 ahead of the last symbol");
  const size_t mark = h.model().framing().size();
  push_layer_packets(h, {packets[3]});
  wait_downlink(h, 400000);
  expect_no_framing(h, mark, "symbols around the discarded ones");
  h.finish();
}

// an APB access and a transfer offered on every port in the first cycle after reset ends
ILM_TEST(dl_first_cycle_after_reset) {
  output_stalls(h);
  const int n = h.config().prbs;

  for (int round = 0; round < 2; ++round) {
    h.assert_reset();
    h.run(3 + round);

    // every source offers from the release, and the APB access phase falls in the first cycle
    // after the synchronized reset ends
    SlotSpec map = spec_with(map_of({0, 1}, {2, 3}), ILM_GROUP_SIZE_1);
    add_ue(map, 3, uplink_ue(0, n, 1, ILM_MOD_QPSK));
    map.snr_db = 36;
    DlSpec dl;
    add_dl(dl, 5, downlink_ue(0, n, 1));
    Slot up = plan_slot(h, map);
    up.tag = 0;
    DlSlot down = plan_downlink(h, dl, map.symbol_map, map.group_code);
    down.tag = 0;
    for (const auto& block : downlink_blocks(h, down)) push_block(h, block);
    push_estimates(h, up);
    push_layer_packets(h, layer_packets(h, down));
    push_packets(h, symbol_packets(h, up));
    h.release_reset();
    h.run(2);
    h.expect_register(ILM_REG_ID, ILM_ID_VALUE, "ID read in the first cycle after reset");

    enable_interrupts(h);
    program_downlink(h, down);
    commit_slot(h, up);
    if (up.tag != 0) h.fail("model: first commit after reset is not tag 0");
    expect_slot_bits(h, up);
    wait_downlink(h, 400000);
    h.finish();
    h.expect_irq(0, "after the slot started in the first cycle after reset");
  }
}
