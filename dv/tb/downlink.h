#pragma once

#include <cstdint>
#include <vector>

#include "harness.h"
#include "ilm_model.h"
#include "slot.h"

namespace tb {

ilm::Descriptor downlink_ue(int prb_start, int prb_count, int layers, int amp_code = 0);

// the downlink part of a processing slot; its uplink part, if any, is a SlotSpec
struct DlSpec {
  double port_power = 0.3;        // nominal unscaled port power, which sets the channel level
  double angle_spread_deg = 10.0;
  double alpha_ratio = 0.1;       // sqrt(alpha) against the rms channel entry
  bool alpha_given = false;
  uint16_t alpha_mant = 0;
  int alpha_exp = 0;
  uint16_t dl_scale = 32768;
  uint16_t power_limit = 65535;
  double symbol_rms = 2000.0;     // rms of a layer symbol part on s_axis_dl
  ChannelSpread spread = ChannelSpread::Group;
  std::vector<std::pair<int, ilm::Descriptor>> descriptors;
  uint16_t expect_drop_mask = 0;
};

struct DlSlot {
  DlSpec spec;
  int tag = -1;
  std::vector<Allocation> allocations;
  std::vector<int> owner;
  std::vector<std::vector<ilm::cdouble>> channel;
  std::vector<ilm::QuantizedPrb> estimate;
  std::vector<int> dl_symbols;
  uint64_t rng_seed = 0;
  int group_size = 1;
};

// the float64 precoder of each allocated group, from the estimates the block is sent
ilm::PrecFloat planned_precoder(Harness& h, const DlSlot& slot, int group);

DlSlot plan_downlink(Harness& h, const DlSpec& spec, uint32_t symbol_map, int group_code);
void program_downlink(Harness& h, const DlSlot& slot);
std::vector<std::vector<Beat>> downlink_blocks(Harness& h, const DlSlot& slot);
std::vector<Packet> layer_packets(Harness& h, const DlSlot& slot);
void push_layer_packets(Harness& h, const std::vector<Packet>& packets, uint64_t period = 0);

// a whole processing slot: program, commit, estimates (downlink first), then both data streams
struct SlotPair {
  Slot ul;
  DlSlot dl;
};

SlotPair start_pair(Harness& h, const SlotSpec& ul, const DlSpec& dl, bool push_data = true);

}  // namespace tb
