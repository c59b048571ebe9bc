#pragma once

#include <cstdio>
#include <string>
#include <vector>

#include "ilm_chan.h"
#include "ilm_model.h"

namespace ilm::test {

int& failures();

#define ILM_CHECK(cond)                                                     \
  do {                                                                      \
    if (!(cond)) {                                                          \
      std::printf("  check failed at %s:%d: %s\n", __FILE__, __LINE__, #cond); \
      ++ilm::test::failures();                                              \
    }                                                                       \
  } while (0)

Descriptor ul_desc(int prb_start, int prb_count, int layers, int mod_code);

// one uplink slot driven through the model, with the bits each UE was sent
struct SlotTraffic {
  std::vector<CeBlock> blocks;
  std::vector<std::vector<RxBeat>> symbols;
  std::vector<std::vector<int>> sent_bits;  // per UE, stream order
};

struct ChannelPlan {
  bool correlated = false;
  Correlation corr;
  double snr_db = 30.0;
  double amplitude = 2000.0;  // rms of a channel entry in sample units
};

SlotTraffic make_traffic(const Config& cfg, const SlotInfo& slot, const ChannelPlan& plan,
                         Rng& rng);

std::vector<RxBeat> symbol_beats(const Config& cfg, int symbol, bool sos,
                                 const std::vector<std::vector<cint>>& vectors);

// LLRs of one UE as delivered, keep applied
std::vector<int> collect(std::deque<LlrBeat>& beats);

void send_all(Model& model, const SlotTraffic& traffic);

// worst deviations of bit-accurate order results from float64 over a run of jobs
struct OrderAccuracy {
  int jobs = 0;
  int reordered = 0;
  double worst_filter = 0;
  double worst_feedback = 0;
  double worst_weight_db = 0;

  void add(const Config& cfg, int layers, int mode, const OrderResult& fixed, const OrderFloat& ref,
           const QrFloat& qf);
  void check() const;
};

}  // namespace ilm::test
