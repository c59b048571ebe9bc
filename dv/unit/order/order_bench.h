#pragma once

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <string>
#include <type_traits>
#include <vector>

#include "ilm_chan.h"
#include "ilm_fixed.h"
#include "ilm_model.h"

namespace order_bench {

using ilm::cdouble;
using ilm::cint;
using ilm::wide;

// configuration

#if defined(ILM_CFG_WIDE)
constexpr int kPorts = 64;
constexpr int kLayers = 16;
const char* const kConfigName = "wide";
#elif defined(ILM_CFG_IMPL)
constexpr int kPorts = 8;
constexpr int kLayers = 4;
const char* const kConfigName = "impl";
#else
constexpr int kPorts = 32;
constexpr int kLayers = 8;
const char* const kConfigName = "ref";
#endif

inline ilm::Config config() {
  if (kPorts == 64) return ilm::cfg_wide();
  return kPorts == 8 ? ilm::cfg_impl() : ilm::cfg_ref();
}

// layer fields of the bench ports, eight at the smaller configurations
constexpr int kFields = kLayers > 8 ? kLayers : 8;
constexpr int kLayerW = kLayers > 8 ? 4 : 3;
constexpr int kLayerCntW = kLayers > 8 ? 5 : 4;

enum Mode { kLmmse = 0, kDf = 1, kChase = 2, kSpare = 3 };

// widths of the shared rows and token fields
constexpr int kQrW = 24;
constexpr int kXiW = 32;
constexpr int kPsiW = 32;
constexpr int kHW = 10;
constexpr int kMuW = 33;
constexpr int kGramW = 2 * kQrW + 1 + (kPorts == 64 ? 6 : kPorts == 32 ? 5 : 3);

// job slots of the row RAMs
constexpr int kQSlots = 5;
constexpr int kRSlots = 2;
constexpr int kRowSlots = 3;
constexpr int kStageSlots = 2;
constexpr int kPsiSlots = 2;

// weight store words of one group, as ilm_pkg defines them. Filter entry l x ports + p is entry
// e mod kEntries of word e / kEntries. Feedback row s and the layer records take kRowWords
// detector words of 8 entries each, in the low bits of a store word.
constexpr int kWordEntries = 8;
constexpr int kEntries = std::max(kWordEntries, kPorts * kLayers / 32);
constexpr int kBlocks = kPorts / kEntries;
constexpr int kFilterWords = kLayers * kBlocks;
constexpr int kRowWords = (kLayers + kWordEntries - 1) / kWordEntries;
constexpr int kFeedbackBase = kFilterWords;
constexpr int kRecordBase = kFilterWords + kLayers * kRowWords;
constexpr int kGroupRecordWord = kRecordBase + kRowWords;
constexpr int kDataWords = kEntries * 36 / 32;
// group record fields from bit 0: valid, filter shift, mode, layers, list size, list layer, perm,
// feedback shift
constexpr int kRecordLayersBit = 11;
constexpr int kRecordListBit = kRecordLayersBit + kLayerCntW;
constexpr int kRecordListLayerBit = kRecordListBit + 4;
constexpr int kRecordPermBit = kRecordListLayerBit + kLayerW;
constexpr int kFeedbackShiftBit = kRecordPermBit + kLayerW * kLayers;

using StoreWord = std::array<uint32_t, kDataWords>;

constexpr int kJobCycleLimit = 190;
constexpr int kMessages = 12;

// bits

inline void put_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    int position = lsb + bit;
    uint32_t mask = 1u << (position % 32);
    if ((value >> bit) & 1u)
      words[position / 32] |= mask;
    else
      words[position / 32] &= ~mask;
  }
}

inline uint64_t get_bits(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    int position = lsb + bit;
    if ((words[position / 32] >> (position % 32)) & 1u) value |= uint64_t(1) << bit;
  }
  return value;
}

inline int64_t sign_extend(uint64_t value, int width) {
  if (width < 64 && (value & (uint64_t(1) << (width - 1)))) return int64_t(value - (uint64_t(1) << width));
  return int64_t(value);
}

inline std::string hex(const StoreWord& word) {
  std::string text;
  char part[12];
  for (int n = kDataWords - 1; n >= 0; --n) {
    std::snprintf(part, sizeof part, "%08x", word[size_t(n)]);
    text += part;
  }
  return text;
}

// a packed bit vector, copied into a Verilator port of any width
struct Bits {
  std::vector<uint32_t> words;
  explicit Bits(int width) : words(size_t((width + 31) / 32 + 2), 0u) {}
  void put(int lsb, int width, uint64_t value) { put_bits(words.data(), lsb, width, value); }
};

template <class Port>
void drive(Port& port, const Bits& bits) {
  if constexpr (std::is_integral_v<Port>) {
    port = Port(uint64_t(bits.words[0]) | (uint64_t(bits.words[1]) << 32));
  } else {
    for (size_t n = 0; n < sizeof(port) / sizeof(uint32_t); ++n) port[n] = bits.words[n];
  }
}

// wide arithmetic

inline int bit_length(wide value) {
  int bits = 0;
  for (; value > 0; value >>= 1) ++bits;
  return bits;
}

inline wide magnitude(wide value) { return value < 0 ? -value : value; }
inline wide shift_right(wide x, int n) { return n >= 0 ? ilm::rnd(x, n) : ilm::shl(x, -n); }

// QR lane words

struct QrWord {
  int kind = 0;
  int row = 0;
  cint data[kFields];
  bool last = false;
};

inline cint random_entry(ilm::Rng& rng) {
  return cint(int32_t(sign_extend(rng.bits(24), 24)), int32_t(sign_extend(rng.bits(24), 24)));
}

// a row permutation with its first L entries shuffled
template <size_t N>
void shuffled_rows(int (&perm)[N], int layers, ilm::Rng& rng) {
  for (int k = 0; k < int(N); ++k) perm[k] = k;
  for (int k = layers - 1; k > 0; --k) std::swap(perm[k], perm[rng.uniform(0, k)]);
}

// codes 1 to 4, and now and then any 4-bit value
template <size_t N>
void random_codes(int (&codes)[N], ilm::Rng& rng) {
  for (int m = 0; m < std::min(int(N), std::max(8, kLayers)); ++m) codes[m] = rng.uniform(0, 9) == 0 ? rng.uniform(0, 15) : rng.uniform(1, 4);
}

// channels

inline double uniform(ilm::Rng& rng) { return rng.bits(24) / double(1 << 24); }

inline double group_hmax(const ilm::QrJobIn& in) {
  double best = 0;
  for (const cdouble& value : ilm::group_average(in))
    best = std::max({best, std::abs(value.real()), std::abs(value.imag())});
  return best;
}

// SIGMA as sigma / h_max = ratio, 16-bit mantissa and 6-bit signed exponent
inline void set_sigma(ilm::QrJobIn& in, double ratio) {
  double hmax = group_hmax(in);
  if (hmax == 0) hmax = 1000.0;
  double sigma = ratio * hmax;
  int exponent = std::clamp(int(std::floor(std::log2(sigma))) - 15, -32, 31);
  long mant = std::clamp(std::lround(sigma / std::ldexp(1.0, exponent)), 1L, 65535L);
  in.sigma_mant = uint16_t(mant);
  in.sigma_exp = exponent;
}

// SIGMA for an SNR in dB against channel entries of about 1000
inline void set_sigma_db(ilm::QrJobIn& in, double snr_db, bool zero_sigma) {
  double sigma = 1000.0 * std::pow(10.0, -snr_db / 20.0);
  int exponent = int(std::ceil(std::log2(sigma))) - 15;
  in.sigma_exp = exponent & 0x3f;
  in.sigma_mant = zero_sigma ? 0 : uint16_t(std::min(65535.0, std::round(std::ldexp(sigma, -exponent))));
}

inline double in_range_ratio(ilm::Rng& rng) { return std::ldexp(1.0, -8) * std::pow(2.0, 12.0 * uniform(rng)); }

inline std::vector<cdouble> kronecker(int layers, double spread, ilm::Rng& rng) {
  ilm::Correlation corr;
  corr.sigma_phi_deg = spread;
  corr.mean_angle_deg = rng.uniform(-60, 60);
  return ilm::uplink_channel(kPorts, layers, corr, rng);
}

// kind 0 uncorrelated, 1 Kronecker at 4 degrees, 2 at 4 to 44 degrees, 3 uncorrelated with one
// column copied into another
inline std::vector<cdouble> channel(int layers, int kind, ilm::Rng& rng) {
  std::vector<cdouble> h;
  switch (kind) {
    case 0: return ilm::uncorrelated_channel(kPorts, layers, rng);
    case 1: return kronecker(layers, 4.0, rng);
    case 2: return kronecker(layers, 4.0 + rng.uniform(0, 40), rng);
    default:
      h = ilm::uncorrelated_channel(kPorts, layers, rng);
      if (layers > 1) {
        int a = rng.uniform(0, layers - 1);
        int b = (a + 1 + rng.uniform(0, layers - 2)) % layers;
        for (int i = 0; i < kPorts; ++i) h[size_t(b) * kPorts + i] = h[size_t(a) * kPorts + i];
      }
      return h;
  }
}

// results

struct Arguments {
  uint64_t seed = 1;
  std::string only;  // --case=NAME runs that case alone
  bool first_fail = false;
  bool full = false;  // --full runs the whole case list at the wide configuration
};

inline Arguments parse_arguments(int argc, char** argv) {
  Arguments out;
  for (int n = 1; n < argc; ++n) {
    std::string arg = argv[n];
    if (arg.rfind("--seed=", 0) == 0) out.seed = std::stoull(arg.substr(7));
    if (arg.rfind("--case=", 0) == 0) out.only = arg.substr(7);
    if (arg == "--first-fail") out.first_fail = true;
    if (arg == "--full") out.full = true;
  }
  return out;
}

inline std::string where(size_t index, const char* ram, int row) {
  return "job " + std::to_string(index) + " " + ram + " row " + std::to_string(row);
}

// messages kept for the case's FAIL line
struct Checker {
  int errors = 0;
  std::vector<std::string> messages;

  void fail(const std::string& text) {
    if (errors++ < kMessages) messages.push_back(text);
  }

  void print_fail(const std::string& name) const {
    std::printf("FAIL %s: %d errors\n", name.c_str(), errors);
    for (const std::string& text : messages) std::printf("  error: %s\n", text.c_str());
  }
};

// messages printed as they come, the first one kept for the case's FAIL line
class ErrorLog {
 public:
  void error(const std::string& text) {
    if (errors_ < kMessages) std::printf("  error: %s\n", text.c_str());
    if (errors_ == 0) first_ = text;
    ++errors_;
  }
  int errors() const { return errors_; }
  void clear() {
    errors_ = 0;
    first_.clear();
  }
  void print_fail(const std::string& name) const {
    std::printf("FAIL %s: %s (%d errors)\n", name.c_str(), first_.c_str(), errors_);
  }

 private:
  int errors_ = 0;
  std::string first_;
};

}  // namespace order_bench
