#include <algorithm>
#include <string>
#include <vector>

#include "common.h"

using namespace tb;

namespace {

uint32_t map_of(std::initializer_list<int> symbols) {
  uint8_t kinds[ILM_NUM_SYMBOLS] = {};
  for (int s : symbols) kinds[s] = ILM_SYM_UL;
  return ilm_symbol_map(kinds);
}

// UEs of at most a UE's own layer count that add up to the given total, on one range
std::vector<ilm::Descriptor> filling(int start, int count, int total, int ue_limit, int mode, int list_size) {
  std::vector<ilm::Descriptor> group;
  int code = ILM_MOD_QPSK;
  for (int left = total; left > 0;) {
    const int layers = std::min(left, ue_limit);
    ilm::Descriptor desc = uplink_ue(start, count, layers, code, mode, list_size);
    code = code % 4 + 1;
    group.push_back(desc);
    left -= layers;
  }
  return group;
}

}  // namespace

// A UE with more layers than the configuration is dropped with LAYERS, and a co-scheduled UE that takes
// its group past the configuration's layer count with LAYER_SUM. Each commit drops one descriptor, so
// MAL_INFO shows each reason, and the UEs that survive are detected bit-exact.
ILM_TEST(descriptor_layer_limit) {
  enable_interrupts(h);
  h.llr.random_stalls(0.8, 0.001, 20, 200);
  const int n = h.config().prbs;
  const int lmax = h.config().layers;
  const int ue_limit = std::min(8, lmax);
  const int width = std::max(2, n / 6);

  // one layer past the limit, alone on its range
  SlotSpec one_over = spec_with(map_of({2}), ILM_GROUP_SIZE_1);
  one_over.snr_db = 36;
  one_over.max_ber = 0.2;
  add_ue(one_over, 0, uplink_ue(0, width, ue_limit + 1, ILM_MOD_QAM16, ILM_MODE_DF, 1));
  add_ue(one_over, 7, uplink_ue(width, width, std::min(2, lmax), ILM_MOD_QAM64, ILM_MODE_LMMSE, 1));
  one_over.expect_drop_mask = 1u << 0;
  one_over.expect_first_reason = ILM_MAL_LAYERS;

  // two layers past the limit, on the range of a group that survives
  SlotSpec two_over = spec_with(map_of({5}), ILM_GROUP_SIZE_1);
  two_over.snr_db = 36;
  two_over.max_ber = 0.2;
  add_ue(two_over, 1, uplink_ue(0, width, 1, ILM_MOD_QPSK, ILM_MODE_CHASE, 4));
  add_ue(two_over, 2, uplink_ue(0, width, ue_limit + 2, ILM_MOD_QPSK, ILM_MODE_CHASE, 4));
  add_ue(two_over, 7, uplink_ue(2 * width, width, 1, ILM_MOD_QAM256, ILM_MODE_LMMSE, 1));
  two_over.expect_drop_mask = 1u << 2;
  two_over.expect_first_reason = ILM_MAL_LAYERS;

  // a group one layer short of full, a 2-layer UE that would pass the limit, then a 1-layer UE that fills it
  SlotSpec past_sum = spec_with(map_of({8}), ILM_GROUP_SIZE_1);
  past_sum.snr_db = 36;
  past_sum.max_ber = 0.2;
  int index = 0;
  for (const ilm::Descriptor& desc : filling(width, width, lmax - 1, ue_limit, ILM_MODE_CHASE, 8))
    add_ue(past_sum, index++, desc);
  const int dropped = index;
  add_ue(past_sum, index++, uplink_ue(width, width, 2, ILM_MOD_QAM16, ILM_MODE_CHASE, 8));
  add_ue(past_sum, index++, uplink_ue(width, width, 1, ILM_MOD_QAM64, ILM_MODE_CHASE, 8));
  add_ue(past_sum, 15, uplink_ue(3 * width, width, 1, ILM_MOD_QPSK, ILM_MODE_DF, 1));
  past_sum.expect_drop_mask = uint16_t(1u << dropped);
  past_sum.expect_first_reason = ILM_MAL_LAYER_SUM;

  for (const SlotSpec* spec : {&one_over, &two_over, &past_sum}) {
    wait_write_page(h, 800000);
    start_slot(h, *spec);
  }
  h.finish(800000);
  h.expect_irq(0, "after the three commits");
}
