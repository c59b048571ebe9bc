#pragma once

#include <cstdint>
#include <map>
#include <vector>

#include "harness.h"
#include "ilm_chan.h"
#include "ilm_model.h"

namespace tb {

enum class ChannelSpread { Group, Prb, Allocation };

struct SlotSpec {
  uint32_t symbol_map = 0;
  int group_code = 0;
  double snr_db = 30.0;
  double angle_spread_deg = 30.0;
  double amplitude = 3000.0;
  bool sigma_given = false;
  double noise_sigma = -1;
  double estimate_scale = 1.0;
  uint16_t sigma_mant = 0;
  int sigma_exp = 0;
  uint16_t llr_scale = 256;
  std::vector<std::pair<int, ilm::Descriptor>> descriptors;
  uint16_t expect_drop_mask = 0;
  int expect_first_reason = -1;
  ChannelSpread spread = ChannelSpread::Group;
  std::vector<std::pair<int, int>> same_channel;
  bool tied_norms = false;
  bool full_scale = false;
  double max_ber = 0.05;
};

struct Allocation {
  int prb_start = 0;
  int prb_count = 0;
  int layers = 0;
  std::vector<int> layer_ue;
  std::vector<int> layer_code;
};

struct Packet {
  int symbol = 0;
  std::vector<Beat> beats;
};

struct Slot {
  SlotSpec spec;
  int tag = -1;
  double sigma = 0;
  std::vector<Allocation> allocations;
  std::vector<int> owner;
  std::vector<std::vector<ilm::cdouble>> channel;
  std::vector<ilm::QuantizedPrb> estimate;
  std::vector<int> ul_symbols;
  std::map<int, std::vector<uint8_t>> bits;
  uint64_t rng_seed = 0;
};

ilm::Descriptor uplink_ue(int prb_start, int prb_count, int layers, int mod_code, int mode = 0,
                          int list_size = 1);
uint32_t uplink_map(int first, int count);
void sigma_fields(double sigma, uint16_t& mant, int& exp);

Slot plan_slot(Harness& h, const SlotSpec& spec);
void program_slot(Harness& h, const Slot& slot);
void commit_slot(Harness& h, Slot& slot);

// one PRB's estimate block, columns of P/B beats, tlast on the final beat
std::vector<Beat> estimate_block(Harness& h, const ilm::QuantizedPrb& est, int prb, int dir, int tag,
                                 int layers);
std::vector<std::vector<Beat>> estimate_blocks(Harness& h, const Slot& slot);
std::vector<Beat> raw_block(Harness& h, int prb, int dir, int tag, int columns);
void push_block(Harness& h, const std::vector<Beat>& block);
void push_estimates(Harness& h, const Slot& slot);

std::vector<Packet> symbol_packets(Harness& h, Slot& slot);
void push_packets(Harness& h, const std::vector<Packet>& packets, uint64_t period = 0);
void expect_slot_bits(Harness& h, const Slot& slot);

// plan, commit and queue a whole slot; returns once it is committed
Slot start_slot(Harness& h, const SlotSpec& spec, bool check_bits = true);

uint32_t read_status(Harness& h);
void wait_active(Harness& h, int tag, uint64_t limit);

}  // namespace tb
