#include <string>
#include <vector>

#include "common.h"
#include "downlink.h"

using namespace tb;

// downlink symbols offered back to back with m_axis_tx always ready and the weights in place;
// the first allocation spans two groups, so every symbol leaves its first group for a second
// one of the same allocation
ILM_TEST(dl_line_rate) {
  enable_interrupts(h);
  h.tx.always_ready();
  const int n = h.config().prbs;

  uint8_t kinds[ILM_NUM_SYMBOLS] = {};
  for (int s = 0; s < 4; ++s) kinds[s] = ILM_SYM_DL;
  SlotSpec map = spec_with(ilm_symbol_map(kinds), ILM_GROUP_SIZE_1);
  DlSpec dl;
  dl.descriptors.push_back({0, downlink_ue(0, 2, 2)});
  dl.descriptors.push_back({1, downlink_ue(2, n - 2, 1)});
  SlotPair pair = start_pair(h, map, dl, false);
  wait_active(h, pair.ul.tag, 2000000);

  const std::vector<Packet> packets = layer_packets(h, pair.dl);
  h.clear_accepts();
  push_layer_packets(h, packets);
  h.wait_until([&] { return h.dl.idle(); }, 2000000, "the slot's downlink symbols");

  // one beat in every 4 cycles inside each symbol
  const std::vector<uint64_t>& accepts = h.dl_accepts();
  size_t index = 0;
  uint64_t worst = 0;
  int worst_symbol = -1;
  for (const Packet& packet : packets) {
    for (size_t beat = 1; beat < packet.beats.size() && index + beat < accepts.size(); ++beat) {
      const uint64_t gap = accepts[index + beat] - accepts[index + beat - 1];
      if (gap > worst) {
        worst = gap;
        worst_symbol = packet.symbol;
      }
    }
    index += packet.beats.size();
  }
  if (index != accepts.size())
    h.fail("s_axis_dl took " + std::to_string(accepts.size()) + " beats, " + std::to_string(index) + " offered");
  h.figure("dl_line_rate longest interval between s_axis_dl beats inside a symbol", double(worst), "cycles",
           "specification limit 4", worst <= 4);
  h.wait_until([&] { return h.model().tx().empty(); }, 400000, "every expected m_axis_tx beat");
  h.finish();
  h.expect_irq(0, "after a line-rate downlink slot");
  if (worst > 4)
    h.fail("s_axis_dl took no beat for " + std::to_string(worst) + " cycles inside symbol " +
           std::to_string(worst_symbol));
}
