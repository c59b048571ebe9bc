#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>

#include "ilm_fixed.h"
#include "test_support.h"

using namespace ilm;
using namespace ilm::test;

namespace {

// constellations against the closed forms of TS 38.211 Section 5.1

void test_qam() {
  for (int code = 1; code <= 4; ++code) {
    int qm = mod_bits(code);
    double energy = 0;
    for (unsigned bits = 0; bits < (1u << qm); ++bits) {
      int b[8] = {};
      for (int i = 0; i < qm; ++i) b[i] = (bits >> i) & 1;
      int re = 0;
      int im = 0;
      switch (code) {
        case 1:
          re = 1 - 2 * b[0];
          im = 1 - 2 * b[1];
          break;
        case 2:
          re = (1 - 2 * b[0]) * (2 - (1 - 2 * b[2]));
          im = (1 - 2 * b[1]) * (2 - (1 - 2 * b[3]));
          break;
        case 3:
          re = (1 - 2 * b[0]) * (4 - (1 - 2 * b[2]) * (2 - (1 - 2 * b[4])));
          im = (1 - 2 * b[1]) * (4 - (1 - 2 * b[3]) * (2 - (1 - 2 * b[5])));
          break;
        case 4:
          re = (1 - 2 * b[0]) * (8 - (1 - 2 * b[2]) * (4 - (1 - 2 * b[4]) * (2 - (1 - 2 * b[6]))));
          im = (1 - 2 * b[1]) * (8 - (1 - 2 * b[3]) * (4 - (1 - 2 * b[5]) * (2 - (1 - 2 * b[7]))));
          break;
      }
      cint grid = qam_grid(code, bits);
      ILM_CHECK(grid == cint(re, im));
      ILM_CHECK(qam_bits(code, grid) == bits);
      energy += re * re + im * im;
    }
    ILM_CHECK(std::abs(energy / (1 << qm) - mod_energy(code)) < 1e-12);
  }
}

void test_rounding() {
  ILM_CHECK(rnd(3, 1) == 2);
  ILM_CHECK(rnd(-3, 1) == -1);
  ILM_CHECK(rnd(-1, 1) == 0);
  ILM_CHECK(rnd(-2, 1) == -1);
  ILM_CHECK(rnd(5, 0) == 5);
  ILM_CHECK(sat(40000, 16) == 32767);
  ILM_CHECK(sat(-40000, 16) == -32768);
  ILM_CHECK(usat(-1, 8) == 0);
  ILM_CHECK(sext(0x3f, 6) == -1);
  ILM_CHECK(sext(0x1f, 6) == 31);
}

void test_llr_arith() {
  // QPSK at +1.0: bit 0 favours 0 by (2^13)^2 units
  ILM_CHECK(pam_distance(4096, kModQpsk, 0) == int64_t(8192) * 8192);
  ILM_CHECK(pam_distance(-4096, kModQpsk, 0) == -int64_t(8192) * 8192);
  ILM_CHECK(pam_distance(0, kModQam16, 0) == 0);

  int8_t out[8];
  int clips = 0;
  // D = 2^26, w = 1, scale 1.0: LLR = 2^26 * 2^8 / 2^32 = 4
  layer_llrs(cint(4096, -4096), kModQpsk, 1, 0, 256, out, &clips);
  ILM_CHECK(out[0] == 4 && out[1] == -4 && clips == 0);
  layer_llrs(cint(4096, 0), kModQpsk, 0xffff, 0, 4095, out, &clips);
  ILM_CHECK(out[0] == 127 && out[1] == 0 && clips == 1);

  // the pre-clip word saturates at 24 bits: D = 2^32 at the top of z, w_m S about 2^28
  OrderResult lmmse{};
  lmmse.mode = 0;
  lmmse.layers = 1;
  lmmse.w_m[0] = 0xffff;
  lmmse.w_s[0] = 0;
  int qpsk[8] = {kModQpsk};
  cint top[8] = {cint((1 << 18) - 1, 4096)};
  DetectTrace trace;
  detect_trace(lmmse, qpsk, top, 4095, &trace);
  ILM_CHECK(trace.llr[0][0] == double((1 << 23) - 1) && trace.llr[0][1] == 4193216.0);

  // combining: z = acc * 2^(s_F + 3), so a shift below -3 rounds right
  std::vector<cint> filter = {cint(3, 0), cint(0, 1)};
  cint y[2] = {cint(1, 0), cint(0, 1)};
  int saturations = 0;
  ILM_CHECK(combine(filter, -4, 1, 2, y, &saturations)[0] == cint(1, 0));
  ILM_CHECK(combine(filter, -1, 1, 2, y, &saturations)[0] == cint(8, 0) && saturations == 0);
  ILM_CHECK(combine(filter, 17, 1, 2, y, &saturations)[0] == cint((1 << 18) - 1, 0) && saturations == 1);

  double soft[8];
  layer_llrs_float(cdouble(1.0, -1.0), kModQpsk, 1.0, 256, soft);
  ILM_CHECK(std::abs(soft[0] - 4.0) < 1e-12 && std::abs(soft[1] + 4.0) < 1e-12);
  ILM_CHECK(llr_quantize(2.5) == 3 && llr_quantize(-2.5) == -2 && llr_quantize(300) == 127);
}

void test_sorted_qr() {
  Rng rng(11);
  for (int trial = 0; trial < 20; ++trial) {
    int ports = 32;
    int layers = 1 + trial % 8;
    std::vector<cdouble> h = uplink_channel(ports, layers, Correlation{}, rng);
    double sigma = 0.05 + 0.01 * trial;
    QrFloat qr = sorted_qr(h, ports, layers, sigma);

    double worst = 0;
    for (int j = 0; j < layers; ++j) {
      for (int i = 0; i < ports + layers; ++i) {
        cdouble a = i < ports ? h[size_t(qr.perm[j]) * ports + i] : (i - ports == qr.perm[j] ? sigma : 0.0);
        cdouble qa = 0;
        // rows below the ports are Q2, rebuilt from R to close the check
        if (i < ports)
          for (int k = 0; k <= j; ++k) qa += qr.q1[i][k] * qr.r[k][j];
        if (i < ports) worst = std::max(worst, std::abs(a - qa));
      }
      ILM_CHECK(qr.r[j][j].imag() == 0.0 && qr.r[j][j].real() > 0.0);
      for (int k = j + 1; k < layers; ++k) ILM_CHECK(qr.r[k][j] == 0.0);
    }
    ILM_CHECK(worst < 1e-10);

    // diagonal grows where the least remaining norm is taken first
    std::vector<double> remaining;
    bool sorted_ok = true;
    for (int k = 0; k + 1 < layers; ++k) {
      double taken = std::norm(qr.r[k][k]);
      for (int j = k + 1; j < layers; ++j) {
        double rest = 0;
        for (int m = k; m <= j; ++m) rest += std::norm(qr.r[m][j]);
        if (rest < taken - 1e-9) sorted_ok = false;
      }
    }
    ILM_CHECK(sorted_ok);
  }
}

void test_lmmse_closed_form() {
  Rng rng(12);
  int codes[8] = {1, 2, 3, 4, 1, 2, 3, 4};
  for (int trial = 0; trial < 10; ++trial) {
    int layers = 2 + trial % 7;
    std::vector<cdouble> h = uplink_channel(32, layers, Correlation{6.0, 0.5, 20.0}, rng);
    double sigma = 0.1;
    LmmseFloat by_qr = lmmse_float(sorted_qr(h, 32, layers, sigma), codes);
    LmmseFloat direct = lmmse_direct(h, 32, layers, sigma, codes);
    for (int k = 0; k < layers; ++k) {
      ILM_CHECK(std::abs(by_qr.sinr[k] - direct.sinr[k]) < 1e-8 * (1 + direct.sinr[k]));
      for (int p = 0; p < 32; ++p)
        ILM_CHECK(std::abs(by_qr.filter[size_t(k) * 32 + p] - direct.filter[size_t(k) * 32 + p]) < 1e-8);
    }
  }
}

Page base_page(uint32_t symbol_map) {
  Page page;
  page.cfg.symbol_map = symbol_map;
  page.cfg.sigma_mant = 40;
  page.cfg.sigma_exp = 0;
  return page;
}

uint32_t ul_map(const std::vector<int>& symbols) {
  uint32_t map = 0;
  for (int s : symbols) map |= uint32_t(kSymUl) << (2 * s);
  return map;
}

void test_commit_rules() {
  Config cfg = cfg_impl();
  Model model(cfg, Arith::Float64);

  // refusals leave the write page as it was
  Page refused = base_page(0x3);
  CommitResult r = model.commit(refused);
  ILM_CHECK(r.status == kCommitRefused && r.first_reason == kMalSymmap && r.first_index == 0);
  refused = base_page(uint32_t(kSymUl) | uint32_t(kSymDl) << 2);
  r = model.commit(refused);
  ILM_CHECK(r.status == kCommitRefused && r.first_reason == kMalSymmap);
  refused = base_page(ul_map({2}));
  refused.cfg.group_code = 3;
  r = model.commit(refused);
  ILM_CHECK(r.status == kCommitRefused && r.first_reason == kMalGroup);
  ILM_CHECK(!model.status().last_tag_valid && model.status().write_page == 0);

  // every drop reason in one page, group size 2
  Page page = base_page(ul_map({3, 4}));
  page.cfg.group_code = 1;
  page.desc[0] = ul_desc(0, 4, 2, kModQam16);
  page.desc[1] = ul_desc(0, 4, 1, kModQpsk);
  page.desc[2] = ul_desc(0, 4, 1, kModQpsk);
  page.desc[2].dir = kDirDl;
  page.desc[2].mode = 1;
  page.desc[3] = ul_desc(4, 2, 0, kModQpsk);
  page.desc[4] = ul_desc(4, 2, 1, 5);
  page.desc[5] = ul_desc(4, 2, 1, kModQpsk);
  page.desc[5].mode = 3;
  page.desc[6] = ul_desc(4, 2, 1, kModQpsk);
  page.desc[6].list_size = 9;
  page.desc[7] = ul_desc(20, 6, 1, kModQpsk);
  page.desc[8] = ul_desc(5, 2, 1, kModQpsk);
  page.desc[9] = ul_desc(2, 4, 1, kModQpsk);
  page.desc[10] = ul_desc(0, 4, 1, kModQpsk);
  page.desc[10].mode = 1;
  page.desc[11] = ul_desc(0, 4, 2, kModQpsk);
  page.desc[12] = ul_desc(22, 2, 1, kModQam256);
  page.desc[13] = ul_desc(6, 3, 4, kModQam64);
  page.desc[14] = ul_desc(8, 2, 4, kModQam64);
  page.desc[14].layer_code[3] = 0;
  page.desc[15] = ul_desc(10, 14, 1, kModQpsk);
  page.desc[15].layers = 5;
  r = model.commit(page);
  ILM_CHECK(r.status == kCommitOk && r.tag == 0);
  int expect[16] = {0, 0, kMalMode, kMalLayers, kMalMod, kMalMode, kMalList, kMalRange,
                    kMalAlign, kMalOverlap, kMalCosched, kMalLayerSum, 0, kMalAlign, kMalMod,
                    kMalLayers};
  uint16_t mask = 0;
  for (int n = 0; n < 16; ++n)
    if (expect[n]) mask |= uint16_t(1u << n);
  ILM_CHECK(r.drop_mask == mask);
  ILM_CHECK(r.first_index == 2 && r.first_reason == kMalMode);

  // each rule alone, so the reason of every index is seen
  for (int n = 2; n < 16; ++n) {
    if (!expect[n]) continue;
    Model single(cfg, Arith::Float64);
    Page one = base_page(ul_map({3}));
    one.cfg.group_code = 1;
    one.desc[0] = page.desc[0];
    one.desc[1] = page.desc[1];
    one.desc[n] = page.desc[n];
    CommitResult s = single.commit(one);
    ILM_CHECK(s.first_index == n && s.first_reason == expect[n] && s.drop_mask == (1u << n));
  }

  const SlotInfo* slot = model.slot(0);
  ILM_CHECK(slot != nullptr);
  if (slot) {
    ILM_CHECK(slot->allocs.size() == 2);
    ILM_CHECK(slot->allocs[0].prb_start == 0 && slot->allocs[0].layers == 3);
    ILM_CHECK(slot->allocs[0].layer_ue[2] == 1 && slot->allocs[0].layer_code[2] == kModQpsk);
    ILM_CHECK(slot->allocs[1].prb_start == 22 && slot->allocs[1].group_count == 1);
    ILM_CHECK(slot->jobs.size() == 3);
    ILM_CHECK(slot->jobs[2].group == 11 && slot->jobs[2].prb_count == 2);
    ILM_CHECK(slot->llr_total[0] == 2L * 4 * 12 * 4 * 2);
    ILM_CHECK(slot->llr_total[12] == 8L * 12 * 2 * 2);
  }

  // short last group at the carrier end, group size 4 on 24 + 2 PRBs is not possible here,
  // so a 4-PRB grid on a 26-PRB carrier stands in
  Config odd = cfg;
  odd.prbs = 26;
  Model tail(odd, Arith::Float64);
  Page tail_page = base_page(ul_map({5}));
  tail_page.cfg.group_code = 2;
  tail_page.desc[0] = ul_desc(20, 6, 1, kModQpsk);
  tail_page.desc[1] = ul_desc(16, 3, 1, kModQpsk);
  CommitResult t = tail.commit(tail_page);
  ILM_CHECK(t.drop_mask == 0x2 && t.first_reason == kMalAlign);
  const SlotInfo* tail_slot = tail.slot(0);
  ILM_CHECK(tail_slot && tail_slot->jobs.size() == 2 && tail_slot->jobs[1].prb_count == 2);

  // pages fill up, then OVERFLOW
  Status st = model.status();
  ILM_CHECK(st.pending && st.page_state[0] == kPagePending && st.write_page == 1);
  r = model.commit(base_page(ul_map({1})));
  ILM_CHECK(r.status == kCommitOk && r.tag == 1);
  r = model.commit(base_page(ul_map({1})));
  ILM_CHECK(r.status == kCommitOk && r.tag == 2);
  st = model.status();
  ILM_CHECK(!st.write_page_valid && st.page_state[1] == kPageQueued && st.page_state[2] == kPageQueued);
  r = model.commit(base_page(ul_map({1})));
  ILM_CHECK(r.status == kCommitOverflow);
  ILM_CHECK(model.status().last_tag == 2);
}

void test_empty_slots_swap() {
  Model model(cfg_impl(), Arith::Float64);
  model.commit(base_page(0));
  Status st = model.status();
  ILM_CHECK(st.active && !st.pending && st.active_tag == 0 && st.write_page == 1);
  model.commit(base_page(0));
  st = model.status();
  ILM_CHECK(st.active && st.active_tag == 1 && st.page_state[0] == kPageFree);
  ILM_CHECK(st.write_page == 2);
}

struct Run {
  Model model;
  Config cfg;
  SlotTraffic traffic;
  int tag;
  Run(const Config& c, Arith arith) : model(c, arith), cfg(c), tag(0) {}
};

std::vector<int> collect_tag(std::deque<LlrBeat>& beats, int tag) {
  std::deque<LlrBeat> picked;
  for (const LlrBeat& beat : beats)
    if (beat.tag == tag) picked.push_back(beat);
  ILM_CHECK(!picked.empty() && picked.back().last);
  for (size_t i = 0; i + 1 < picked.size(); ++i) ILM_CHECK(!picked[i].last);
  return collect(picked);
}

int count_cause(const Model& model, int cause) {
  int count = 0;
  for (const FramingEvent& e : model.framing())
    if (e.cause == cause) ++count;
  return count;
}

Page traffic_page() {
  Page page = base_page(ul_map({2, 3, 5, 9}));
  page.cfg.group_code = 1;
  page.cfg.sigma_mant = 50;
  page.desc[0] = ul_desc(0, 6, 2, kModQpsk);
  page.desc[1] = ul_desc(0, 6, 1, kModQam16);
  page.desc[3] = ul_desc(10, 4, 1, kModQpsk);
  page.desc[3].layer_code[0] = kModQam64;
  page.desc[7] = ul_desc(20, 4, 3, kModQpsk);
  return page;
}

// a clean slot: stream shape, then bit errors at high SNR
void test_clean_slot(Arith arith) {
  Config cfg = cfg_impl();
  Model model(cfg, arith);
  Page page = traffic_page();
  CommitResult r = model.commit(page);
  ILM_CHECK(r.status == kCommitOk && r.drop_mask == 0);
  Rng rng(21);
  ChannelPlan plan;
  plan.snr_db = 28;
  SlotTraffic traffic = make_traffic(cfg, *model.slot(0), plan, rng);
  model.commit(base_page(0));
  send_all(model, traffic);

  ILM_CHECK(model.errors().empty());
  ILM_CHECK(model.framing().empty());
  for (const std::string& text : model.errors()) std::printf("  model error: %s\n", text.c_str());
  const SlotInfo* slot = model.slot(0);
  for (int ue = 0; ue < 16; ++ue) {
    std::deque<LlrBeat>& beats = model.llr(ue);
    long total = slot->llr_total[ue];
    ILM_CHECK(long(beats.size()) == (total + 15) / 16);
    for (size_t i = 0; i < beats.size(); ++i) {
      bool last = i + 1 == beats.size();
      ILM_CHECK(beats[i].last == last);
      ILM_CHECK(beats[i].dest == ue && beats[i].tag == 0);
      int kept = last && total % 16 ? int(total % 16) : 16;
      ILM_CHECK(beats[i].keep == uint16_t((1u << kept) - 1));
    }
    std::vector<int> llrs = collect(beats);
    ILM_CHECK(llrs.size() == traffic.sent_bits[ue].size());
    int errors = 0;
    for (size_t i = 0; i < llrs.size() && i < traffic.sent_bits[ue].size(); ++i)
      if ((llrs[i] > 0) != (traffic.sent_bits[ue][i] == 0)) ++errors;
    if (errors) std::printf("  UE %d: %d bit errors of %zu\n", ue, errors, llrs.size());
    ILM_CHECK(errors == 0);
  }
  ILM_CHECK(model.status().active_tag == 1);
}

// estimate walk: MISSING, UNMATCHED, STALE, LENGTH and a newer tag
void test_walk() {
  Config cfg = cfg_impl();
  Model model(cfg, Arith::Float64);
  Page page = traffic_page();
  model.commit(page);
  Rng rng(31);
  SlotTraffic traffic = make_traffic(cfg, *model.slot(0), ChannelPlan{}, rng);
  // blocks are for PRBs 0-5, 10-13, 20-23
  ILM_CHECK(traffic.blocks.size() == 14);
  std::vector<CeBlock> blocks = traffic.blocks;

  CeBlock stale = blocks[0];
  stale.tag = 200;
  model.ce_block(stale);
  ILM_CHECK(count_cause(model, kFrmCeStale) == 1);
  model.ce_block(blocks[0]);
  model.ce_block(blocks[0]);
  ILM_CHECK(count_cause(model, kFrmCeUnmatched) == 1);

  CeBlock shorter = blocks[1];
  shorter.beats.pop_back();
  model.ce_block(shorter);
  ILM_CHECK(count_cause(model, kFrmCeLength) == 1);

  // PRB 7 is not allocated: PRBs 2-5 go missing first
  CeBlock unallocated = blocks[1];
  unallocated.prb = 7;
  model.ce_block(unallocated);
  ILM_CHECK(count_cause(model, kFrmCeMissing) == 1 && count_cause(model, kFrmCeUnmatched) == 2);
  ILM_CHECK(model.ce_expected());

  CeBlock longer = blocks[8];
  longer.beats.push_back(longer.beats[0]);
  model.ce_block(longer);
  ILM_CHECK(count_cause(model, kFrmCeLength) == 2 && count_cause(model, kFrmCeMissing) == 2);

  // a block of the next slot ends the walk, and loads once that slot is pending
  Page next = traffic_page();
  model.commit(next);
  ILM_CHECK(model.status().pending_tag == 0);
  Rng rng2(32);
  SlotTraffic traffic2 = make_traffic(cfg, *model.slot(1), ChannelPlan{}, rng2);
  model.ce_block(traffic2.blocks[0]);
  ILM_CHECK(count_cause(model, kFrmCeMissing) == 3);
  ILM_CHECK(model.status().active_tag == 0 && model.status().pending_tag == 1);
  ILM_CHECK(model.errors().empty());

  // group 2 (PRBs 4, 5) had only missing PRBs: zero weights; group 0 kept its estimates
  const GroupWeights* zero = model.weights(0, 2);
  const GroupWeights* kept = model.weights(0, 0);
  ILM_CHECK(zero && zero->zero && zero->weight[0] == 0.0);
  ILM_CHECK(kept && !kept->zero && kept->weight[0] > 0.0);
}

// data framing: NO_SOS, INDEX, SHORT, LONG, EARLY_SOS, TIMEOUT, with zero LLRs where filled
void test_rx_framing() {
  Config cfg = cfg_impl();
  Model model(cfg, Arith::Float64);
  Page page = traffic_page();  // uplink symbols 2, 3, 5, 9
  model.commit(page);
  Rng rng(41);
  ChannelPlan plan;
  plan.snr_db = 30;
  SlotTraffic traffic = make_traffic(cfg, *model.slot(0), plan, rng);
  for (const CeBlock& block : traffic.blocks) model.ce_block(block);
  model.commit(traffic_page());
  ILM_CHECK(model.status().active_tag == 0);

  const std::vector<RxBeat>& s2 = traffic.symbols[0];
  std::vector<RxBeat> s3 = traffic.symbols[1];
  std::vector<RxBeat> s5 = traffic.symbols[2];
  std::vector<RxBeat> s9 = traffic.symbols[3];

  // stale beats before start of slot
  RxBeat stray = s3[5];
  model.rx_beat(stray);
  model.rx_beat(stray);
  ILM_CHECK(count_cause(model, kFrmRxNoSos) == 2);

  // symbol 2 short by 10 vectors
  std::vector<RxBeat> short2(s2.begin(), s2.end() - 10);
  short2.back().tlast = true;
  for (const RxBeat& beat : short2) model.rx_beat(beat);
  ILM_CHECK(count_cause(model, kFrmRxShort) == 1);

  // symbol 2 again is an earlier index: discarded up to tlast
  std::vector<RxBeat> again = s2;
  again[0].tuser = rx_tuser(2, false);
  for (const RxBeat& beat : again) model.rx_beat(beat);
  ILM_CHECK(count_cause(model, kFrmRxIndex) == 1);

  // symbol 5 skips 3, which is zero filled; it comes long by 3 beats
  std::vector<RxBeat> long5 = s5;
  long5[0].tuser = rx_tuser(5, false);
  long5.back().tlast = false;
  for (int extra = 0; extra < 3; ++extra) {
    RxBeat beat = s5[extra];
    beat.tuser = 0;
    beat.tlast = extra == 2;
    long5.push_back(beat);
  }
  for (const RxBeat& beat : long5) model.rx_beat(beat);
  ILM_CHECK(count_cause(model, kFrmRxIndex) == 2);
  ILM_CHECK(count_cause(model, kFrmRxLong) == 1);
  ILM_CHECK(model.rx_expected());

  // symbol 9 closed early by the next slot's start
  std::vector<RxBeat> part9(s9.begin(), s9.begin() + 100);
  part9[0].tuser = rx_tuser(9, false);
  for (const RxBeat& beat : part9) model.rx_beat(beat);
  RxBeat next_sos = s2[0];
  model.rx_beat(next_sos);
  ILM_CHECK(count_cause(model, kFrmRxEarlySos) == 1);
  ILM_CHECK(model.status().active_tag == 0 && !model.rx_expected());

  // the beat behind the held one proves the swap, so slot 1 runs on missing estimates
  int missing_before = count_cause(model, kFrmCeMissing);
  model.rx_beat(s2[1]);
  ILM_CHECK(model.status().active_tag == 1);
  ILM_CHECK(count_cause(model, kFrmCeMissing) == missing_before + 1);
  ILM_CHECK(model.errors().empty());
  for (const std::string& text : model.errors()) std::printf("  model error: %s\n", text.c_str());

  // slot 0 complete: counts as committed, zeros where filled or erased
  const SlotInfo* slot = model.slot(0);
  int per_symbol_ue0 = 2 * 2 * 12 * 6 + 0;  // UE 0: two QPSK layers on 6 PRBs
  std::vector<int> llrs = collect_tag(model.llr(0), 0);
  ILM_CHECK(long(llrs.size()) == slot->llr_total[0]);
  auto zeros_in = [&](int from, int to) {
    int zeros = 0;
    for (int i = from; i < to && i < int(llrs.size()); ++i) zeros += llrs[i] == 0;
    return zeros;
  };
  // symbol 2: 278 vectors taken; the 10 padded vectors are all in PRBs 22 and 23, which UE 0
  // does not use, so UE 0 sees no zeros there
  ILM_CHECK(zeros_in(0, per_symbol_ue0) < per_symbol_ue0 / 10);
  ILM_CHECK(zeros_in(per_symbol_ue0, 2 * per_symbol_ue0) == per_symbol_ue0);
  ILM_CHECK(zeros_in(2 * per_symbol_ue0, 3 * per_symbol_ue0) < per_symbol_ue0 / 10);
  // symbol 9: vectors 0-99 taken, UE 0 lives in vectors 0-71
  ILM_CHECK(zeros_in(3 * per_symbol_ue0, 4 * per_symbol_ue0) < per_symbol_ue0 / 10);

  // UE 7 (PRBs 20-23) lost symbol 9 entirely and the end of symbol 2
  std::vector<int> llrs7 = collect_tag(model.llr(7), 0);
  int per_symbol_ue7 = 3 * 2 * 12 * 4;
  ILM_CHECK(long(llrs7.size()) == slot->llr_total[7]);
  int zeros7 = 0;
  for (int i = 3 * per_symbol_ue7; i < 4 * per_symbol_ue7; ++i) zeros7 += llrs7[i] == 0;
  ILM_CHECK(zeros7 == per_symbol_ue7);
  int tail_zeros = 0;
  for (int i = per_symbol_ue7 - 3 * 2 * 10; i < per_symbol_ue7; ++i) tail_zeros += llrs7[i] == 0;
  ILM_CHECK(tail_zeros == 3 * 2 * 10);

  // idle timeout closes slot 1
  ILM_CHECK(model.rx_idle_timeout());
  ILM_CHECK(count_cause(model, kFrmRxTimeout) == 1);
  ILM_CHECK(!model.rx_expected());
  std::vector<int> slot1 = collect_tag(model.llr(7), 1);
  ILM_CHECK(long(slot1.size()) == model.slot(1)->llr_total[7]);
  ILM_CHECK(std::all_of(slot1.begin(), slot1.end(), [](int v) { return v == 0; }));
}

// after reset the port discards until start of slot, and nothing carries over
void test_reset() {
  Config cfg = cfg_impl();
  Model model(cfg, Arith::Float64);
  model.commit(traffic_page());
  model.commit(traffic_page());
  model.reset();
  Status st = model.status();
  ILM_CHECK(!st.active && !st.pending && st.write_page == 0 && !st.last_tag_valid);
  RxBeat beat{};
  beat.tuser = rx_tuser(2, false);
  model.rx_beat(beat);
  ILM_CHECK(count_cause(model, kFrmRxNoSos) == 1);
  CommitResult r = model.commit(traffic_page());
  ILM_CHECK(r.tag == 0);

  // NEXT_TAG carries the tags on, and reset sets it back to 0
  model.set_next_tag(255);
  ILM_CHECK(model.commit(traffic_page()).tag == 255 && model.next_tag() == 0);
  st = model.status();
  ILM_CHECK(st.last_tag_valid && st.last_tag == 255);
  model.reset();
  ILM_CHECK(model.next_tag() == 0);
  model.set_next_tag(0x1c7);
  ILM_CHECK(model.commit(traffic_page()).tag == 0xc7 && model.next_tag() == 0xc8);
}

// reciprocal square root: stated error bound, normalized mantissa
void test_rsqrt() {
  Rsqrt zero = rsqrt(0);
  ILM_CHECK(zero.mant == (1u << 24) - 1 && zero.exponent == 127);
  Rng rng(51);
  double worst = 0;
  auto probe = [&](uint64_t v) {
    Rsqrt r = rsqrt(v);
    ILM_CHECK(r.mant >= (1u << 23) && r.mant < (1u << 24));
    long double got = std::ldexp((long double)r.mant, r.exponent - 23);
    long double want = 1.0L / std::sqrt((long double)v);
    worst = std::max(worst, double(std::fabs(got / want - 1.0L)));
  };
  for (int bit = 0; bit < 56; ++bit) {
    probe(uint64_t(1) << bit);
    probe((uint64_t(1) << bit) + (bit > 0 ? (uint64_t(1) << (bit - 1)) : 0));
  }
  for (int i = 0; i < 200000; ++i) {
    int bits = 1 + rng.uniform(0, 55);
    uint64_t v = (uint64_t(rng.bits(32)) << 32 | rng.bits(32)) & ((uint64_t(1) << bits) - 1);
    if (v) probe(v);
  }
  for (uint64_t v = 1; v < 70000; ++v) probe(v);
  std::printf("  rsqrt worst relative error %.3g (bound %.3g)\n", worst, std::ldexp(1.0, -21));
  ILM_CHECK(worst < std::ldexp(1.0, -21));
}

struct QrCase {
  QrJobIn in;
  std::vector<cdouble> h;
};

// a group of PRBs with the same channel at different block exponents
QrCase qr_case(const Config& cfg, int layers, int prbs, double sigma_over_hmax, Rng& rng,
               bool correlated) {
  std::vector<cdouble> h = correlated
                               ? uplink_channel(cfg.ports, layers, Correlation{4.0, 0.5, 10.0}, rng)
                               : uncorrelated_channel(cfg.ports, layers, rng);
  double scale = std::ldexp(1.0, rng.uniform(-4, 12));
  for (cdouble& v : h) v *= scale;
  QrCase c;
  c.in.cfg = cfg;
  c.in.layers = layers;
  double hmax = 0;
  for (int n = 0; n < prbs; ++n) {
    QuantizedPrb q = quantize_channel(h, rng.uniform(0, 3));
    c.in.prbs.push_back(QrPrb{false, q.exponent, q.h});
  }
  c.h = group_average(c.in);
  for (cdouble v : c.h) hmax = std::max({hmax, std::abs(v.real()), std::abs(v.imag())});
  double sigma = hmax * sigma_over_hmax;
  int exponent = int(std::ceil(std::log2(sigma))) - 15;
  c.in.sigma_exp = exponent & 0x3f;
  c.in.sigma_mant = uint16_t(std::min(65535.0, std::round(std::ldexp(sigma, -exponent))));
  return c;
}

struct QrCheck {
  double orthogonality = 0;
  double residual = 0;
  double r_error = 0;
  bool diagonal_ok = true;
};

// Q^H Q - I and A Pi - Q R of a bit-accurate result, on the normalized matrix
QrCheck check_qr(const QrCase& c, const QrResult& qr) {
  QrCheck out;
  int ports = c.in.cfg.ports;
  int layers = c.in.layers;
  double sigma_hat = std::ldexp(double(qr.sigma), -23);
  cdouble r[8][8] = {};
  for (int k = 0; k < layers; ++k) {
    for (int m = 0; m < layers; ++m) r[k][m] = std::ldexp(1.0, -19) * cdouble(qr.r[k][m].real(), qr.r[k][m].imag());
    if (qr.r[k][k].imag() != 0 || qr.r[k][k].real() <= 0) out.diagonal_ok = false;
  }
  // Q2 = s Pi R^-1, with R^-1 by back substitution
  cdouble inverse[8][8] = {};
  for (int j = 0; j < layers; ++j) {
    inverse[j][j] = 1.0 / r[j][j];
    for (int i = j - 1; i >= 0; --i) {
      cdouble acc = 0;
      for (int m = i + 1; m <= j; ++m) acc += r[i][m] * inverse[m][j];
      inverse[i][j] = -acc / r[i][i];
    }
  }
  std::vector<std::array<cdouble, 8>> q(ports + layers);
  for (int i = 0; i < ports; ++i)
    for (int k = 0; k < layers; ++k)
      q[i][k] = std::ldexp(1.0, -23) * cdouble(qr.q1[i][k].real(), qr.q1[i][k].imag());
  for (int row = 0; row < layers; ++row)
    for (int k = 0; k < layers; ++k) {
      // row perm[m] of Pi R^-1 is row m of R^-1
      int m = 0;
      while (qr.perm[m] != row) ++m;
      q[ports + row][k] = sigma_hat * inverse[m][k];
    }
  for (int a = 0; a < layers; ++a)
    for (int b = 0; b < layers; ++b) {
      cdouble acc = 0;
      for (int i = 0; i < ports + layers; ++i) acc += std::conj(q[i][a]) * q[i][b];
      out.orthogonality = std::max(out.orthogonality, std::abs(acc - (a == b ? 1.0 : 0.0)));
    }
  double scale = std::ldexp(1.0, -qr.exponent);
  for (int m = 0; m < layers; ++m)
    for (int i = 0; i < ports; ++i) {
      cdouble a = c.h[size_t(qr.perm[m]) * ports + i] * scale;
      cdouble qrv = 0;
      for (int k = 0; k <= m; ++k) qrv += q[i][k] * r[k][m];
      out.residual = std::max(out.residual, std::abs(a - qrv));
    }

  QrFloat ref = qr_job_float(c.in);
  for (int k = 0; k < layers; ++k)
    for (int m = k; m < layers; ++m)
      if (ref.perm[m] == qr.perm[m] && ref.perm[k] == qr.perm[k])
        out.r_error = std::max(out.r_error, std::abs(ref.r[k][m] * scale - r[k][m]));
  return out;
}

void test_qr_fixed() {
  Rng rng(61);
  QrCheck worst;
  int cases = 0;
  for (const Config& cfg : {cfg_ref(), cfg_impl()}) {
    for (int trial = 0; trial < 120; ++trial) {
      int layers = 1 + trial % cfg.layers;
      int prbs = 1 << (trial % 3);
      double ratio = std::ldexp(1.0, -8 + trial % 13);
      QrCase c = qr_case(cfg, layers, prbs, ratio, rng, trial % 2);
      QrResult qr = qr_job(c.in);
      QrCheck check = check_qr(c, qr);
      ILM_CHECK(check.diagonal_ok);
      ILM_CHECK(qr.saturations == 0);
      worst.orthogonality = std::max(worst.orthogonality, check.orthogonality);
      worst.residual = std::max(worst.residual, check.residual);
      worst.r_error = std::max(worst.r_error, check.r_error);
      ++cases;
    }
  }
  std::printf("  %d jobs: |Q^H Q - I| %.3g, |A Pi - Q R| %.3g, |R - R_float| %.3g\n", cases,
              worst.orthogonality, worst.residual, worst.r_error);
  // model self-consistency limits, well outside 24-bit rounding and far inside a real fault
  ILM_CHECK(worst.orthogonality < 1e-3);
  ILM_CHECK(worst.residual < 1e-4);
  ILM_CHECK(worst.r_error < 1e-3);

  // zero estimates with and without a noise level
  QrCase c = qr_case(cfg_impl(), 4, 2, 0.01, rng, false);
  for (QrPrb& prb : c.in.prbs) prb.zero = true;
  QrResult qr = qr_job(c.in);
  ILM_CHECK(qr.exponent == sext(c.in.sigma_exp, 6) + 16 || qr.exponent == sext(c.in.sigma_exp, 6) + 15);
  int codes[8] = {1, 2, 3, 4, 1, 1, 1, 1};
  OrderResult order = order_lmmse(qr, 8, 4, codes);
  for (int k = 0; k < 4; ++k) ILM_CHECK(order.w_m[k] == 0);
  ILM_CHECK(std::all_of(order.filter.begin(), order.filter.end(), [](cint v) { return v == cint(0, 0); }));
  c.in.sigma_mant = 0;
  qr = qr_job(c.in);
  ILM_CHECK(qr.exponent == 0 && qr.inv_r_exp[0] == 127);
  order = order_lmmse(qr, 8, 4, codes);
  ILM_CHECK(order.filter_shift == 0 && order.saturations == 0);
  ILM_CHECK(std::all_of(order.filter.begin(), order.filter.end(), [](cint v) { return v == cint(0, 0); }));

  // two layers with identical channels keep a positive diagonal
  QrCase twin = qr_case(cfg_ref(), 2, 1, 1.0 / 64, rng, false);
  for (int i = 0; i < 32; ++i) twin.in.prbs[0].h[32 + i] = twin.in.prbs[0].h[i];
  twin.h = group_average(twin.in);
  QrResult twin_qr = qr_job(twin.in);
  QrCheck twin_check = check_qr(twin, twin_qr);
  ILM_CHECK(twin_check.diagonal_ok && twin_qr.perm[0] == 0 && twin_qr.perm[1] == 1);
}

// bit-accurate weights against float64 on the same job
void test_order_fixed() {
  Rng rng(71);
  double worst_weight_db = 0;
  double worst_filter = 0;
  for (int trial = 0; trial < 200; ++trial) {
    Config cfg = trial % 2 ? cfg_ref() : cfg_impl();
    int layers = 1 + trial % cfg.layers;
    QrCase c = qr_case(cfg, layers, 1 << (trial % 3), std::ldexp(1.0, -7 + trial % 6), rng, trial % 3);
    int codes[8];
    for (int k = 0; k < 8; ++k) codes[k] = 1 + (trial + k) % 4;
    QrResult qr = qr_job(c.in);
    OrderResult fixed = order_lmmse(qr, cfg.ports, layers, codes);
    LmmseFloat ref = lmmse_float(qr_job_float(c.in), codes);
    ILM_CHECK(fixed.saturations == 0);
    double filter_max = 0;
    for (cdouble v : ref.filter) filter_max = std::max(filter_max, std::abs(v));
    for (int k = 0; k < layers; ++k) {
      double w = std::ldexp(double(fixed.w_m[k]), -fixed.w_s[k]);
      if (ref.sinr[k] > 0.01 && ref.sinr[k] < 1e4)
        worst_weight_db = std::max(worst_weight_db, std::abs(10 * std::log10(w / ref.weight[k])));
      for (int p = 0; p < cfg.ports; ++p) {
        cint f = fixed.filter[size_t(k) * cfg.ports + p];
        cdouble value = std::ldexp(1.0, fixed.filter_shift - 9) * cdouble(f.real(), f.imag());
        worst_filter = std::max(worst_filter, std::abs(value - ref.filter[size_t(k) * cfg.ports + p]) / filter_max);
      }
    }
  }
  std::printf("  worst LLR weight %.4f dB, worst filter error %.3g of the largest coefficient\n",
              worst_weight_db, worst_filter);
  ILM_CHECK(worst_weight_db < 0.05);
  ILM_CHECK(worst_filter < 1e-2);
}

// stored filter against T (I - D) Q1^H in long double, from the kernel's own rows of R^-1
void test_order_correction() {
  using cld = std::complex<long double>;
  Rng rng(73);
  const double bound_lsb = 2.0;
  double worst = 0;
  double worst_plain = 0;
  int compared = 0;
  int skipped = 0;
  for (int trial = 0; trial < 240; ++trial) {
    Config cfg = trial % 2 ? cfg_ref() : cfg_impl();
    int ports = cfg.ports;
    int layers = 1 + (trial / 2) % cfg.layers;
    QrCase c = qr_case(cfg, layers, 1 << (trial % 3), std::ldexp(1.0, -9 + trial % 9), rng, trial % 3);
    int codes[8];
    for (int k = 0; k < 8; ++k) codes[k] = 1 + (trial + 3 * k) % 4;
    QrResult qr = qr_job(c.in);
    OrderResult order = order_lmmse(qr, ports, layers, codes);

    // the lowest noise levels clamp w_m, and nothing else may saturate
    int clamped = 0;
    for (int k = 0; k < layers; ++k) clamped += order.w_m[k] == 0xffff && order.w_s[k] == 0;
    ILM_CHECK(order.saturations == clamped);

    long double s = std::ldexp((long double)qr.sigma, -23);
    cld t[8][8] = {};
    std::vector<std::array<cld, 8>> q(ports);
    for (int k = 0; k < layers; ++k)
      for (int j = k; j < layers; ++j)
        t[k][j] = std::ldexp(1.0L, order.inverse_exp[k]) *
                  cld(order.inverse[k][j].real(), order.inverse[k][j].imag());
    for (int p = 0; p < ports; ++p)
      for (int j = 0; j < layers; ++j)
        q[p][j] = std::ldexp(1.0L, -23) * cld(qr.q1[p][j].real(), qr.q1[p][j].imag());

    cld dev[8][8] = {};
    for (int a = 0; a < layers; ++a)
      for (int b = 0; b < layers; ++b) {
        cld sum = a == b ? -1.0L : 0.0L;
        for (int p = 0; p < ports; ++p) sum += std::conj(q[p][a]) * q[p][b];
        for (int j = 0; j < layers; ++j) sum += s * s * std::conj(t[j][a]) * t[j][b];
        dev[a][b] = sum;
      }

    long double lsb = std::ldexp(1.0L, order.filter_shift - 9);
    for (int k = 0; k < layers; ++k) {
      long double mse = 0;
      for (int j = k; j < layers; ++j) mse += s * s * std::norm(t[k][j]);
      int natural = qr.perm[k];
      long double margin = 1.0L - mse - std::ldexp(1.0L, -8);
      if (std::fabs(margin) < std::ldexp(1.0L, -14) || 1.0L - mse < std::ldexp(1.0L, -4)) {
        ++skipped;
        continue;
      }
      long double gain = margin > 0 ? std::sqrt((long double)mod_energy(codes[natural])) / (1.0L - mse) *
                                          std::ldexp(1.0L, -qr.exponent)
                                    : 0.0L;
      cld row[8];
      for (int b = 0; b < layers; ++b) {
        row[b] = t[k][b];
        for (int j = k; j < layers; ++j) row[b] -= t[k][j] * dev[j][b];
      }
      for (int p = 0; p < ports; ++p) {
        cld want = 0;
        cld plain = 0;
        for (int j = 0; j < layers; ++j) {
          want += gain * row[j] * std::conj(q[p][j]);
          plain += gain * t[k][j] * std::conj(q[p][j]);
        }
        cint f = order.filter[size_t(natural) * ports + p];
        cld got = lsb * cld(f.real(), f.imag());
        auto parts_off = [&](cld expect) {
          return double(std::max(std::fabs(got.real() - expect.real()), std::fabs(got.imag() - expect.imag())) / lsb);
        };
        worst = std::max(worst, parts_off(want));
        worst_plain = std::max(worst_plain, parts_off(plain));
      }
      ++compared;
    }
  }
  std::printf("  %d rows: worst %.3f LSB from T (I - D) Q1^H, %.1f LSB from T Q1^H, %d rows skipped\n",
              compared, worst, worst_plain, skipped);
  ILM_CHECK(compared > 500);
  ILM_CHECK(worst <= bound_lsb);
  // the same check on the uncorrected filter must fail, or these jobs do not exercise D
  ILM_CHECK(worst_plain > 4 * bound_lsb);
}

QrResult synthetic_qr(int ports, int layers, uint32_t sigma) {
  QrResult qr{};
  qr.q1.assign(ports, std::array<cint, 8>{});
  qr.sigma = sigma;
  for (int k = 0; k < layers; ++k) {
    qr.perm[k] = k;
    qr.inv_r_mant[k] = 1u << 23;
    qr.inv_r_exp[k] = 0;
  }
  return qr;
}

// saturation counts of the correction, worked out by hand from the numerics rules
void test_order_saturation() {
  int codes[8] = {1, 1, 1, 1, 1, 1, 1, 1};
  auto all_zero = [](const OrderResult& order) {
    return std::all_of(order.filter.begin(), order.filter.end(), [](cint v) { return v == cint(0, 0); });
  };

  // s T_00 = 4: zeta saturates, D_00 clamps high, the row is dead
  QrResult wide_noise = synthetic_qr(8, 1, 1u << 23);
  wide_noise.inv_r_exp[0] = 2;
  OrderResult order = order_lmmse(wide_noise, 8, 1, codes);
  ILM_CHECK(order.saturations == 2);
  ILM_CHECK(order.w_m[0] == 0 && order.w_s[0] == 0 && order.filter_shift == 0 && all_zero(order));

  // Q1 = 0 and no noise: D_00 = -1 clamps, tau'_00 = 1.5 tau_00 saturates, w_m clamps
  QrResult empty = synthetic_qr(8, 1, 0);
  empty.inv_r_mant[0] = (1u << 24) - (1u << 21);
  order = order_lmmse(empty, 8, 1, codes);
  ILM_CHECK(order.saturations == 3);
  ILM_CHECK(order.w_m[0] == 0xffff && order.w_s[0] == 0 && order.filter_shift == 0 && all_zero(order));

  // columns 0.5 and 0.5i on every port: D_00, D_11 and Im D_01 clamp, the lower triangle is
  // not counted, and tau (I - D) cancels Q1^H exactly
  QrResult skew = synthetic_qr(8, 2, 0);
  for (int p = 0; p < 8; ++p) {
    skew.q1[p][0] = cint(1 << 22, 0);
    skew.q1[p][1] = cint(0, 1 << 22);
  }
  order = order_lmmse(skew, 8, 2, codes);
  ILM_CHECK(order.saturations == 5);
  ILM_CHECK(order.w_m[0] == 0xffff && order.w_m[1] == 0xffff);
  ILM_CHECK(order.filter_shift == 0 && all_zero(order));
}

// one slot through both modes: shape identical, LLRs within 2 LSB almost everywhere
void test_slot_modes() {
  Config cfg = cfg_impl();
  Model fixed(cfg, Arith::BitAccurate);
  Model ref(cfg, Arith::Float64);
  Page page = traffic_page();
  page.cfg.llr_scale = 64;
  fixed.commit(page);
  ref.commit(page);
  Rng rng(81);
  ChannelPlan plan;
  plan.snr_db = 24;
  SlotTraffic traffic = make_traffic(cfg, *fixed.slot(0), plan, rng);
  send_all(fixed, traffic);
  send_all(ref, traffic);
  ILM_CHECK(fixed.errors().empty() && ref.errors().empty());
  ILM_CHECK(fixed.weight_sat() == 0 && fixed.sfa_sat() == 0);
  long total = 0;
  long close = 0;
  int bit_errors = 0;
  for (int ue = 0; ue < 16; ++ue) {
    ILM_CHECK(fixed.llr(ue).size() == ref.llr(ue).size());
    std::vector<int> a = collect(fixed.llr(ue));
    std::vector<int> b = collect(ref.llr(ue));
    ILM_CHECK(a.size() == b.size());
    for (size_t i = 0; i < a.size() && i < b.size(); ++i) {
      ++total;
      close += std::abs(a[i] - b[i]) <= 2;
      if ((a[i] > 0) != (traffic.sent_bits[ue][i] == 0)) ++bit_errors;
    }
  }
  std::printf("  %ld LLRs, %.4f within 2 LSB of float64, %d bit errors\n", total,
              double(close) / double(total), bit_errors);
  ILM_CHECK(total > 0 && close >= total * 99 / 100);
  ILM_CHECK(bit_errors == 0);
}

// decision-feedback and Chase weights against the float64 model of the same mode
void test_order_modes() {
  Rng rng(91);
  OrderAccuracy accuracy;
  for (int n = 0; n < 300; ++n) {
    Config cfg = rng.uniform(0, 1) ? cfg_ref() : cfg_impl();
    int layers = rng.uniform(1, cfg.layers);
    int mode = rng.uniform(1, 2);
    int list = rng.uniform(1, 8);
    int codes[8];
    for (int k = 0; k < 8; ++k) codes[k] = rng.uniform(1, 4);
    std::vector<cdouble> h = rng.uniform(0, 1)
                                 ? uplink_channel(cfg.ports, layers, Correlation{4.0 + rng.uniform(0, 16), 0.5, 30.0}, rng)
                                 : uncorrelated_channel(cfg.ports, layers, rng);
    for (cdouble& v : h) v *= 1000.0;
    QrJobIn in{cfg, layers, {}, 0, 0};
    QuantizedPrb q = quantize_channel(h, 1);
    in.prbs.push_back(QrPrb{false, q.exponent, q.h});
    double sigma = 1000.0 * std::pow(10.0, -rng.uniform(-5, 35) / 20.0);
    int e = int(std::ceil(std::log2(sigma))) - 15;
    in.sigma_exp = e & 0x3f;
    in.sigma_mant = uint16_t(std::min(65535.0, std::round(std::ldexp(sigma, -e))));
    QrResult qr = qr_job(in);
    QrFloat qf = qr_job_float(in);
    OrderResult fixed = order_job(qr, cfg.ports, layers, codes, mode, list);
    OrderFloat ref = order_float(qf, codes, mode, list);
    ILM_CHECK(fixed.mode == mode && fixed.list_layer == fixed.perm[0]);

    // Chase with one candidate is decision feedback, word for word
    if (mode == 2 && list == 1) {
      OrderResult df = order_job(qr, cfg.ports, layers, codes, 1, 1);
      ILM_CHECK(df.filter == fixed.filter && df.filter_shift == fixed.filter_shift);
      ILM_CHECK(df.feedback_shift == fixed.feedback_shift);
      for (int s = 0; s < 8; ++s) {
        ILM_CHECK(df.perm[s] == fixed.perm[s] && df.w_m[s] == fixed.w_m[s] && df.w_s[s] == fixed.w_s[s]);
        for (int t = 0; t < 8; ++t) ILM_CHECK(df.feedback[s][t] == fixed.feedback[s][t]);
      }
    }

    accuracy.add(cfg, layers, mode, fixed, ref, qf);
  }
  accuracy.check();
}

// the LLRs of detect_llrs are the clipped LLRs of the trace, and Chase with q = 1 is decision feedback
void test_detect_consistency() {
  Rng rng(93);
  Config cfg = cfg_ref();
  int mismatches = 0;
  for (int n = 0; n < 60; ++n) {
    int layers = rng.uniform(1, 8);
    int codes[8];
    for (int k = 0; k < 8; ++k) codes[k] = rng.uniform(1, 4);
    std::vector<cdouble> h = uplink_channel(cfg.ports, layers, Correlation{4.0, 0.5, 30.0}, rng);
    for (cdouble& v : h) v *= 1200.0 / std::sqrt(double(layers));
    QrJobIn in{cfg, layers, {}, 0, 0};
    QuantizedPrb q = quantize_channel(h, 1);
    in.prbs.push_back(QrPrb{false, q.exponent, q.h});
    in.sigma_mant = uint16_t(rng.uniform(2000, 30000));
    in.sigma_exp = 0x3f & -rng.uniform(3, 7);
    QrResult qr = qr_job(in);
    int list_size = rng.uniform(1, 8);
    OrderResult chase = order_job(qr, cfg.ports, layers, codes, 2, list_size);
    OrderResult one = chase;
    one.list_size = 1;
    OrderResult df = order_job(qr, cfg.ports, layers, codes, 1, 1);
    std::vector<cdouble> average = group_average(in);
    for (int v = 0; v < 20; ++v) {
      std::vector<cdouble> x(layers);
      for (int k = 0; k < layers; ++k) x[k] = qam_symbols(codes[k], 1, rng).value[0];
      std::vector<cint> y = receive(average, cfg.ports, layers, x, sigma_value(in.sigma_mant, in.sigma_exp), rng, nullptr);
      std::array<cint, 8> z = combine(chase.filter, chase.filter_shift, layers, cfg.ports, y.data(), nullptr);
      uint16_t scale = uint16_t(rng.uniform(16, 4095));
      int8_t llr[8][8];
      int clips = 0;
      int sats = 0;
      detect_llrs(chase, codes, z.data(), false, scale, llr, &clips, &sats);
      DetectTrace trace;
      detect_trace(chase, codes, z.data(), scale, &trace);
      int expected_clips = 0;
      for (int k = 0; k < layers; ++k)
        for (int i = 0; i < mod_bits(codes[k]); ++i) {
          double clipped = std::clamp(trace.llr[k][i], -128.0, 127.0);
          expected_clips += clipped != trace.llr[k][i];
          mismatches += llr[k][i] != int8_t(clipped);
        }
      ILM_CHECK(clips == expected_clips);

      int8_t llr_one[8][8];
      int8_t llr_df[8][8];
      std::array<cint, 8> z_df = combine(df.filter, df.filter_shift, layers, cfg.ports, y.data(), nullptr);
      detect_llrs(one, codes, z.data(), false, scale, llr_one, nullptr, nullptr);
      one.mode = 1;
      int8_t llr_mode[8][8];
      detect_llrs(one, codes, z.data(), false, scale, llr_mode, nullptr, nullptr);
      detect_llrs(df, codes, z_df.data(), false, scale, llr_df, nullptr, nullptr);
      for (int k = 0; k < 8; ++k)
        for (int i = 0; i < 8; ++i) {
          ILM_CHECK(llr_one[k][i] == llr_mode[k][i]);
          if (list_size == 1) ILM_CHECK(llr_df[k][i] == llr[k][i]);
        }

      int8_t erased[8][8];
      clips = 0;
      detect_llrs(chase, codes, z.data(), true, scale, erased, &clips, &sats);
      for (int k = 0; k < 8; ++k)
        for (int i = 0; i < 8; ++i) ILM_CHECK(erased[k][i] == 0);
      ILM_CHECK(clips == 0);
    }
  }
  ILM_CHECK(mismatches == 0);
}

// a decision-feedback and a Chase slot through both arithmetic modes
void test_slot_detect_modes() {
  Config cfg = cfg_impl();
  for (int mode = 1; mode <= 2; ++mode) {
    Model fixed(cfg, Arith::BitAccurate);
    Model ref(cfg, Arith::Float64);
    Page page = traffic_page();
    page.cfg.llr_scale = 64;
    for (Descriptor& desc : page.desc) {
      desc.mode = mode;
      desc.list_size = mode == 2 ? 6 : 1;
    }
    fixed.commit(page);
    ref.commit(page);
    Rng rng(83 + mode);
    ChannelPlan plan;
    plan.snr_db = 24;
    SlotTraffic traffic = make_traffic(cfg, *fixed.slot(0), plan, rng);
    send_all(fixed, traffic);
    send_all(ref, traffic);
    ILM_CHECK(fixed.errors().empty() && ref.errors().empty());
    long total = 0;
    long close = 0;
    int bit_errors = 0;
    for (int ue = 0; ue < 16; ++ue) {
      ILM_CHECK(fixed.llr(ue).size() == ref.llr(ue).size());
      std::vector<int> a = collect(fixed.llr(ue));
      std::vector<int> b = collect(ref.llr(ue));
      ILM_CHECK(a.size() == b.size());
      for (size_t i = 0; i < a.size() && i < b.size(); ++i) {
        ++total;
        close += std::abs(a[i] - b[i]) <= 2;
        if ((a[i] > 0) != (traffic.sent_bits[ue][i] == 0)) ++bit_errors;
      }
    }
    std::printf("  mode %d: %ld LLRs, %.4f within 2 LSB of float64, %d bit errors\n", mode, total,
                double(close) / double(total), bit_errors);
    ILM_CHECK(total > 0 && close >= total * 99 / 100);
    ILM_CHECK(bit_errors == 0);
  }
}

}  // namespace

int main() {
  struct Case {
    const char* name;
    std::function<void()> body;
  };
  std::vector<Case> cases = {
      {"qam", test_qam},
      {"rounding", test_rounding},
      {"llr_arith", test_llr_arith},
      {"sorted_qr", test_sorted_qr},
      {"lmmse_closed_form", test_lmmse_closed_form},
      {"commit_rules", test_commit_rules},
      {"empty_slots_swap", test_empty_slots_swap},
      {"clean_slot_float", [] { test_clean_slot(Arith::Float64); }},
      {"walk", test_walk},
      {"rx_framing", test_rx_framing},
      {"reset", test_reset},
      {"rsqrt", test_rsqrt},
      {"qr_fixed", test_qr_fixed},
      {"order_fixed", test_order_fixed},
      {"order_correction", test_order_correction},
      {"order_saturation", test_order_saturation},
      {"slot_modes", test_slot_modes},
      {"order_modes", test_order_modes},
      {"detect_consistency", test_detect_consistency},
      {"slot_detect_modes", test_slot_detect_modes},
  };
  int failed_cases = 0;
  for (const Case& c : cases) {
    int before = failures();
    c.body();
    bool ok = failures() == before;
    std::printf("%-24s %s\n", c.name, ok ? "pass" : "FAIL");
    if (!ok) ++failed_cases;
  }
  std::printf("%zu cases, %d failed\n", cases.size(), failed_cases);
  return failed_cases ? 1 : 0;
}
