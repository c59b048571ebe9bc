#pragma once

#include <string>

#include "harness.h"
#include "ilm_regs.h"
#include "slot.h"
#include "tests.h"

namespace tb {

inline void enable_interrupts(Harness& h) { h.write(ILM_REG_IRQ_ENABLE, ILM_IRQ_ALL); }

// a start of slot on s_axis_dl that the block holds while no slot has downlink symbols
inline void offer_downlink(Harness& h, int beats) {
  for (int b = 0; b < beats; ++b) {
    Beat beat;
    for (int i = 0; i < h.dl_layers_per_beat(); ++i) beat.data[size_t(i)] = uint32_t(h.rng()());
    beat.user = b == 0 ? 0x10u : 0u;
    beat.last = b == beats - 1;
    h.dl.push(beat);
  }
}

inline void wait_write_page(Harness& h, uint64_t limit) {
  const uint64_t start = h.cycle();
  while (!(h.read(ILM_REG_STATUS) & ILM_STATUS_WRITE_PAGE_VALID))
    if (h.cycle() - start > limit) h.fail("no write page within " + std::to_string(limit) + " cycles");
}

inline SlotSpec spec_with(uint32_t symbol_map, int group_code) {
  SlotSpec spec;
  spec.symbol_map = symbol_map;
  spec.group_code = group_code;
  return spec;
}

inline void add_ue(SlotSpec& spec, int index, const ilm::Descriptor& desc) {
  spec.descriptors.push_back({index, desc});
}

// one layer code per layer
inline ilm::Descriptor uplink_mixed(int prb_start, int prb_count, std::initializer_list<int> codes) {
  ilm::Descriptor desc = uplink_ue(prb_start, prb_count, int(codes.size()), 1);
  int k = 0;
  for (int code : codes) desc.layer_code[k++] = code;
  return desc;
}

inline ilm::Descriptor with_mode(ilm::Descriptor desc, int mode, int list_size = -1) {
  desc.mode = mode;
  if (list_size >= 0) desc.list_size = list_size;
  return desc;
}

inline uint32_t framing_info(Harness& h) { return h.read(ILM_REG_FRAMING_INFO) & ILM_FRAMING_INFO_MASK; }

inline int model_last_framing(Harness& h) {
  const auto& events = h.model().framing();
  return events.empty() ? 0 : events.back().cause;
}

// the cause seen by the block must match both the test and the model
inline void expect_framing(Harness& h, uint32_t cause, const std::string& what) {
  const int model_cause = model_last_framing(h);
  if (model_cause != int(cause))
    h.fail(what + ": model's last framing cause is " + std::to_string(model_cause) + ", the test expects " +
           std::to_string(cause));
  if (!(h.read(ILM_REG_IRQ_STATUS) & ILM_IRQ_FRAMING)) h.fail(what + ": IRQ_STATUS.FRAMING is clear");
  const uint32_t seen = framing_info(h);
  if (seen != cause)
    h.fail(what + ": FRAMING_INFO " + std::to_string(seen) + ", expected " + std::to_string(cause));
  h.clear_irq(ILM_IRQ_FRAMING);
}

inline void expect_no_framing(Harness& h, size_t mark, const std::string& what) {
  if (h.read(ILM_REG_IRQ_STATUS) & ILM_IRQ_FRAMING)
    h.fail(what + ": IRQ_STATUS.FRAMING set, cause " + std::to_string(framing_info(h)));
  if (h.model().framing().size() != mark)
    h.fail(what + ": model reports framing cause " + std::to_string(model_last_framing(h)));
}

// wait cycles of a line-rate source after the slot's first accepted beat
inline uint64_t waits_inside_slot(Harness& h, uint64_t period) {
  const auto& accepts = h.rx_accepts();
  uint64_t waits = 0;
  for (size_t i = 1; i < accepts.size(); ++i) {
    const uint64_t due = accepts[0] + i * period;
    const uint64_t before = accepts[i - 1] + 1;
    const uint64_t offered = due > before ? due : before;
    if (accepts[i] > offered) waits += accepts[i] - offered;
  }
  return waits;
}

// logs where a line-rate source waited, by symbol and vector
inline void log_waits(Harness& h, uint64_t period, size_t beats_per_symbol) {
  const auto& accepts = h.rx_accepts();
  int shown = 0;
  for (size_t i = 1; i < accepts.size() && shown < 16; ++i) {
    const uint64_t due = accepts[0] + i * period;
    const uint64_t before = accepts[i - 1] + 1;
    const uint64_t offered = due > before ? due : before;
    if (accepts[i] > offered) {
      h.log("rx beat " + std::to_string(i) + " (symbol " + std::to_string(i / beats_per_symbol) + ", vector " +
            std::to_string((i % beats_per_symbol) / size_t(h.beats_per_vector())) + ") waited " +
            std::to_string(accepts[i] - offered) + " cycles");
      ++shown;
    }
  }
}

}  // namespace tb
