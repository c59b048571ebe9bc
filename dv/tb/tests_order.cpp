#include <cmath>
#include <map>
#include <vector>

#include "common.h"

using namespace tb;

namespace {

SlotSpec with_modes(SlotSpec spec, int mode, int list_size) {
  for (auto& [index, desc] : spec.descriptors) {
    desc.mode = mode;
    desc.list_size = list_size;
  }
  return spec;
}

// list-size-1 scores of the list-layer selection for one three-layer job, by sorted row. The model
// runs no selection for a list of one, so the scores come from a Chase job with a list of two and
// every layer code 0, whose list gain is that of a list of one.
struct TieScores {
  int64_t score[3] = {};
  int perm[3] = {};
  bool tie = false;
  int df_first = -1;
};

TieScores tie_scores(Harness& h, const Slot& slot, int prb, const int codes[8]) {
  const ilm::Config& cfg = h.config();
  const ilm::QuantizedPrb& est = slot.estimate[size_t(prb)];
  const ilm::QrJobIn in{cfg, 3, {ilm::QrPrb{false, est.exponent, est.h}}, slot.spec.sigma_mant,
                        slot.spec.sigma_exp & 0x3f};
  const ilm::QrResult qr = ilm::qr_job(in);
  const int no_codes[8] = {};
  ilm::OrderTrace trace;
  ilm::order_job(qr, cfg.ports, 3, no_codes, ILM_MODE_CHASE, 2, &trace);
  TieScores out;
  int row[3] = {};
  for (int k = 0; k < 3; ++k) {
    out.score[k] = trace.metric[k];
    out.perm[k] = qr.perm[k];
    row[qr.perm[k] & 3] = k;
  }
  out.tie = trace.psi_valid && out.score[row[0]] == out.score[row[1]] && out.score[row[2]] > out.score[row[0]];
  out.df_first = ilm::order_job(qr, cfg.ports, 3, codes, ILM_MODE_DF, 1).perm[0];
  return out;
}

// The review's three-layer case on one PRB: regularized Gram matrix G at sigma^2 = 1, as
// H = sigma U C with C^H C = G - I and U a random isometry onto the ports. Isometries are drawn
// until the model's list-size-1 scores of natural layers 0 and 1 tie exactly.
TieScores place_three_layer_tie(Harness& h, Slot& slot, int prb, const int codes[8]) {
  const int ports = h.config().ports;
  const double gram[3][3] = {{10, 5, 0.5}, {5, 12, 0.5}, {0.5, 0.5, 1.2}};
  double chol[3][3] = {};
  for (int j = 0; j < 3; ++j) {
    double diagonal = gram[j][j] - 1;
    for (int k = 0; k < j; ++k) diagonal -= chol[k][j] * chol[k][j];
    chol[j][j] = std::sqrt(diagonal);
    for (int i = j + 1; i < 3; ++i) {
      double entry = gram[j][i];
      for (int k = 0; k < j; ++k) entry -= chol[k][j] * chol[k][i];
      chol[j][i] = entry / chol[j][j];
    }
  }
  ilm::Rng rng(h.rng()());
  for (int attempt = 0; attempt < 2000; ++attempt) {
    std::vector<ilm::cdouble> u = ilm::uncorrelated_channel(ports, 3, rng);
    for (int k = 0; k < 3; ++k) {
      for (int j = 0; j < k; ++j) {
        ilm::cdouble dot = 0;
        for (int p = 0; p < ports; ++p) dot += std::conj(u[size_t(j * ports + p)]) * u[size_t(k * ports + p)];
        for (int p = 0; p < ports; ++p) u[size_t(k * ports + p)] -= dot * u[size_t(j * ports + p)];
      }
      double norm = 0;
      for (int p = 0; p < ports; ++p) norm += std::norm(u[size_t(k * ports + p)]);
      for (int p = 0; p < ports; ++p) u[size_t(k * ports + p)] /= std::sqrt(norm);
    }
    std::vector<ilm::cdouble> channel(size_t(ports) * 3, 0.0);
    for (int column = 0; column < 3; ++column)
      for (int k = 0; k <= column; ++k)
        for (int p = 0; p < ports; ++p)
          channel[size_t(column * ports + p)] += slot.sigma * chol[k][column] * u[size_t(k * ports + p)];
    slot.channel[size_t(prb)] = channel;
    slot.estimate[size_t(prb)] = ilm::quantize_channel(channel, 1);
    const TieScores scores = tie_scores(h, slot, prb, codes);
    if (scores.tie) return scores;
  }
  h.fail("PRB " + std::to_string(prb) + ": no isometry gave the three-layer tie in 2000 draws");
}

}  // namespace

// One slot detected in decision-feedback mode and again, from the same estimates and samples, in
// Chase mode with list size 1. A quarter of the PRBs carry the review's three-layer case, where
// the list-size-1 selection scores of two layers tie; the block's LLRs must be equal decision for
// decision, and both slots match the model.
ILM_TEST(list_one_equals_df_tie) {
  enable_interrupts(h);
  h.llr.random_stalls(0.8, 0.002, 20, 200);
  const int n = h.config().prbs;
  const int layers = h.config().layers;
  const int tied = n / 4;
  std::map<int, std::vector<ilm::LlrBeat>> seen[2];
  int slot_tag[2] = {-1, -1};
  h.llr_monitor = [&](const ilm::LlrBeat& beat) {
    for (int k = 0; k < 2; ++k)
      if (beat.tag == slot_tag[k]) seen[k][beat.dest].push_back(beat);
  };

  SlotSpec spec = spec_with(uplink_map(3, 3), ILM_GROUP_SIZE_1);
  spec.spread = ChannelSpread::Prb;
  spec.snr_db = 24;
  // the weak layer of the three-layer case is received 7 dB below the noise
  spec.max_ber = 0.45;
  add_ue(spec, 0, uplink_mixed(0, tied, {ILM_MOD_QPSK, ILM_MOD_QAM16, ILM_MOD_QPSK}));
  add_ue(spec, 1, uplink_mixed(tied, n / 2 - tied, {ILM_MOD_QAM16, ILM_MOD_QAM64}));
  add_ue(spec, 2, uplink_ue(tied, n / 2 - tied, layers - 2, ILM_MOD_QPSK));
  add_ue(spec, 3, uplink_ue(n / 2, n - n / 2, layers, ILM_MOD_QAM256));
  Slot df = plan_slot(h, with_modes(spec, ILM_MODE_DF, 1));

  const int codes[8] = {ILM_MOD_QPSK, ILM_MOD_QAM16, ILM_MOD_QPSK};
  for (int prb = 0; prb < tied; ++prb) {
    const TieScores scores = place_three_layer_tie(h, df, prb, codes);
    if (prb == 0)
      h.log("PRB 0, list-size-1 scores of sorted rows 0, 1, 2 (natural layers " + std::to_string(scores.perm[0]) +
            ", " + std::to_string(scores.perm[1]) + ", " + std::to_string(scores.perm[2]) +
            "): " + std::to_string(scores.score[0]) + ", " + std::to_string(scores.score[1]) + ", " +
            std::to_string(scores.score[2]) + ", decision feedback takes natural layer " +
            std::to_string(scores.df_first) + " first");
  }
  h.log("PRBs 0 to " + std::to_string(tied - 1) + " carry the three-layer case with tied scores");

  Slot chase = df;
  chase.spec = with_modes(df.spec, ILM_MODE_CHASE, 1);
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
        h.fail("UE " + std::to_string(ue) + " beat " + std::to_string(b) +
               ": Chase with list size 1 differs from decision feedback");
  }
  if (compared == 0 || seen[1].size() != seen[0].size() || !seen[0].count(0))
    h.fail("no LLR beats of the three-layer UE compared between the two modes");
  h.log(std::to_string(compared) + " m_axis_llr beats equal in decision-feedback and list-size-1 Chase modes, " +
        std::to_string(seen[0][0].size()) + " of them from the three-layer UE");
  h.expect_irq(0, "after the two slots");
}
