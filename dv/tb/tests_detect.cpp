#include <algorithm>
#include <cmath>
#include <vector>

#include "common.h"

using namespace tb;

namespace {

uint32_t symbols(std::initializer_list<int> list) {
  uint8_t kinds[ILM_NUM_SYMBOLS] = {};
  for (int s : list) kinds[s] = ILM_SYM_UL;
  return ilm_symbol_map(kinds);
}

// layer counts 1, 2, 4 and the configuration's maximum
std::vector<int> layer_counts(Harness& h) {
  std::vector<int> counts = {1, 2, 4};
  if (h.config().layers > 4) counts.push_back(h.config().layers);
  return counts;
}

void run(Harness& h, const SlotSpec& spec) {
  wait_write_page(h, 800000);
  start_slot(h, spec);
}

// one allocation per mode and layer count, every modulation on some layer, list sizes 1 to 8
SlotSpec mode_sweep(Harness& h, int round) {
  const ilm::Config& cfg = h.config();
  const std::vector<int> counts = layer_counts(h);
  const int allocations = 3 * int(counts.size());
  const int width = std::max(1, cfg.prbs / allocations);
  SlotSpec spec = spec_with(symbols({round % 14, (round + 5) % 14}), ILM_GROUP_SIZE_1);
  spec.snr_db = 34;
  spec.spread = ChannelSpread::Prb;
  spec.max_ber = 0.2;
  int ue = 0;
  for (int a = 0; a < allocations && ue < 16; ++a) {
    const int mode = a % 3;
    const int layers = counts[size_t(a / 3)];
    const int start = a * width;
    const int count = a + 1 == allocations ? cfg.prbs - start : width;
    const int list_size = 1 + (a + 3 * round) % 8;

    // two UEs share an allocation of two or more layers
    const int first = layers >= 2 && ue < 15 ? layers / 2 : layers;
    ilm::Descriptor desc = uplink_ue(start, count, first, 1, mode, list_size);
    for (int k = 0; k < first; ++k) desc.layer_code[k] = 1 + (a + k + round) % 4;
    add_ue(spec, ue++, desc);
    if (first < layers) {
      ilm::Descriptor other = uplink_ue(start, count, layers - first, 1, mode, list_size);
      for (int k = 0; k < layers - first; ++k) other.layer_code[k] = 1 + (a + first + k + round) % 4;
      add_ue(spec, ue++, other);
    }
  }
  return spec;
}

}  // namespace

// every mode at every layer count, modulation and list size, under random backpressure
ILM_TEST(detect_modes) {
  enable_interrupts(h);
  h.llr.random_stalls(0.7, 0.002, 20, 400);
  h.ce.set_gaps(0.2, 5);
  h.rx.set_gaps(0.1, 3);
  for (int round = 0; round < 8; ++round) run(h, mode_sweep(h, round));
  h.finish(800000);
  h.expect_irq(0, "after the mode sweep");
}

// distinct weights in every one-PRB group at line rate, with no input wait inside the slot
ILM_TEST(detect_per_prb_line_rate) {
  enable_interrupts(h);
  h.llr.always_ready();
  const int n = h.config().prbs;
  const int layers = h.config().layers;
  for (int mode : {int(ILM_MODE_DF), int(ILM_MODE_CHASE)}) {
    SlotSpec spec = spec_with(symbols({0, 1, 3, 4, 5, 6, 7, 8, 9, 10, 12, 13}), ILM_GROUP_SIZE_1);
    spec.spread = ChannelSpread::Prb;
    spec.snr_db = 36;
    add_ue(spec, 3, uplink_ue(0, n, layers / 2, ILM_MOD_QAM16, mode, 8));
    add_ue(spec, 8, uplink_ue(0, n, layers - layers / 2, ILM_MOD_QAM64, mode, 8));

    wait_write_page(h, 800000);
    Slot slot = plan_slot(h, spec);
    commit_slot(h, slot);
    push_estimates(h, slot);
    wait_active(h, slot.tag, 2000000);
    const uint64_t period = 4 / uint64_t(h.beats_per_vector());
    h.clear_accepts();
    push_packets(h, symbol_packets(h, slot), period);
    expect_slot_bits(h, slot);
    h.wait_until([&] { return h.rx.idle(); }, 4000000, "the slot's symbols");
    const uint64_t waits = waits_inside_slot(h, period);
    log_waits(h, period, size_t(n) * 12 * size_t(h.beats_per_vector()));
    const std::string kind = mode == ILM_MODE_DF ? "decision-feedback" : "Chase";
    h.figure("detect_per_prb_line_rate input wait cycles inside the " + kind + " slot", double(waits), "cycles",
             "specification limit 0", waits == 0);
    h.log("input wait cycles up to the first accepted beat of the " + kind + " slot, after ACTIVE was read: " +
          std::to_string(h.rx_stall_cycles() - waits));
    h.finish(800000);
    if (waits != 0) h.fail("s_axis_rx held tready low for " + std::to_string(waits) + " cycles at line rate");
  }
  h.expect_irq(0, "after the line-rate slots");
}

namespace {

// exhaustive ML decision of two layers on the estimated channel, in grid points
std::array<ilm::cint, 2> exhaustive_ml(const std::vector<ilm::cdouble>& h, int ports, const int codes[2],
                                       const std::vector<ilm::cint>& y) {
  double best = -1;
  std::array<ilm::cint, 2> decision{};
  const unsigned points[2] = {1u << ilm::mod_bits(codes[0]), 1u << ilm::mod_bits(codes[1])};
  for (unsigned a = 0; a < points[0]; ++a)
    for (unsigned b = 0; b < points[1]; ++b) {
      const ilm::cint ga = ilm::qam_grid(codes[0], a);
      const ilm::cint gb = ilm::qam_grid(codes[1], b);
      const ilm::cdouble xa = ilm::cdouble(ga.real(), ga.imag()) / std::sqrt(ilm::mod_energy(codes[0]));
      const ilm::cdouble xb = ilm::cdouble(gb.real(), gb.imag()) / std::sqrt(ilm::mod_energy(codes[1]));
      double metric = 0;
      for (int p = 0; p < ports; ++p) {
        const ilm::cdouble r = ilm::cdouble(y[p].real(), y[p].imag()) - h[size_t(p)] * xa - h[size_t(ports + p)] * xb;
        metric += std::norm(r);
      }
      if (best < 0 || metric < best) {
        best = metric;
        decision = {ga, gb};
      }
    }
  return decision;
}

}  // namespace

// two layers with a full QPSK list: the model's decision is exhaustive ML on every vector, and the
// block matches the model bit for bit
ILM_TEST(detect_two_layer_ml) {
  enable_interrupts(h);
  h.llr.random_stalls(0.8, 0.002, 20, 200);
  const ilm::Config& cfg = h.config();
  const int others[4] = {ILM_MOD_QPSK, ILM_MOD_QAM16, ILM_MOD_QAM64, ILM_MOD_QAM256};
  long compared[4] = {};
  long differ[4] = {};
  for (int round = 0; round < 2; ++round) {
    SlotSpec spec = spec_with(symbols({2, 9}), ILM_GROUP_SIZE_1);
    spec.spread = ChannelSpread::Prb;
    spec.snr_db = 20 + 6 * round;
    spec.max_ber = 0.3;
    const int width = cfg.prbs / 4;
    for (int pair = 0; pair < 4; ++pair) {
      const int start = pair * width;
      const int count = pair == 3 ? cfg.prbs - start : width;
      add_ue(spec, 2 * pair, uplink_ue(start, count, 1, ILM_MOD_QPSK, ILM_MODE_CHASE, 4 + 4 * round));
      add_ue(spec, 2 * pair + 1, uplink_ue(start, count, 1, others[pair], ILM_MODE_CHASE, 4 + 4 * round));
    }
    wait_write_page(h, 800000);
    Slot slot = plan_slot(h, spec);
    commit_slot(h, slot);
    push_estimates(h, slot);
    std::vector<Packet> packets = symbol_packets(h, slot);

    // the model's detection chain on each PRB's estimate, against exhaustive ML
    for (int prb = 0; prb < cfg.prbs; ++prb) {
      const int a = slot.owner[prb];
      if (a < 0) continue;
      const Allocation& alloc = slot.allocations[size_t(a)];
      const int pair = std::min(3, prb / width);
      int codes[8] = {};
      for (int k = 0; k < 2; ++k) codes[k] = alloc.layer_code[size_t(k)];
      const ilm::QuantizedPrb& est = slot.estimate[size_t(prb)];
      ilm::QrJobIn in{cfg, 2, {ilm::QrPrb{false, est.exponent, est.h}}, slot.spec.sigma_mant, slot.spec.sigma_exp & 0x3f};
      const ilm::QrResult qr = ilm::qr_job(in);
      const ilm::OrderResult order = ilm::order_job(qr, cfg.ports, 2, codes, ILM_MODE_CHASE, 4 + 4 * round);
      if (codes[order.perm[0]] != ILM_MOD_QPSK) continue;
      const std::vector<ilm::cdouble> channel = ilm::group_average(in);
      for (const Packet& packet : packets)
        for (int sc = prb * 12; sc < prb * 12 + 12; ++sc) {
          std::vector<ilm::cint> y(size_t(cfg.ports));
          const int width = h.ports_per_beat();
          for (int b = 0; b < h.beats_per_vector(); ++b)
            for (int i = 0; i < width; ++i)
              y[size_t(width * b + i)] =
                  unpack_sample(packet.beats[size_t(sc * h.beats_per_vector() + b)].data[size_t(i)]);
          const auto z = ilm::combine(order.filter, order.filter_shift, 2, cfg.ports, y.data(), nullptr);
          ilm::DetectTrace trace;
          ilm::detect_trace(order, codes, z.data(), 256, &trace);
          const std::array<ilm::cint, 2> ml = exhaustive_ml(channel, cfg.ports, codes, y);
          ++compared[pair];
          if (trace.decision[0] != ml[0] || trace.decision[1] != ml[1]) ++differ[pair];
        }
    }

    push_packets(h, packets);
    expect_slot_bits(h, slot);
  }
  h.finish(800000);
  h.expect_irq(0, "after the two-layer slots");
  const char* names[4] = {"QPSK", "16QAM", "64QAM", "256QAM"};
  for (int pair = 0; pair < 4; ++pair) {
    h.log(std::string("QPSK list layer with ") + names[pair] + ": " + std::to_string(compared[pair]) +
          " vectors against exhaustive ML, " + std::to_string(differ[pair]) + " differ");
    if (compared[pair] == 0)
      h.fail(std::string("no group with ") + names[pair] + " chose the QPSK layer as its list layer");
    if (differ[pair] != 0)
      h.fail(std::to_string(differ[pair]) + " decisions with a full QPSK list and " + names[pair] +
             " differ from exhaustive ML");
  }
}
