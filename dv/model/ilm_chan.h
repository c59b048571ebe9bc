#pragma once

#include <cstdint>
#include <random>
#include <vector>

#include "ilm_model.h"

namespace ilm {

class Rng {
 public:
  explicit Rng(uint64_t seed) : engine_(seed) {}
  double normal() { return normal_(engine_); }
  cdouble complex_normal(double variance);
  uint32_t bits(int count);
  int uniform(int low, int high);

 private:
  std::mt19937_64 engine_;
  std::normal_distribution<double> normal_{0.0, 1.0};
};

struct Correlation {
  double sigma_phi_deg = 4.0;  // angle-of-departure spread
  double d_lambda = 0.5;       // element spacing in wavelengths
  double mean_angle_deg = 0.0;
};

// circular-array correlation of the base station, size n x n, row-major
std::vector<cdouble> circular_correlation(int n, const Correlation& corr);

// Kronecker channel H = Hw Rt^(1/2), rows x cols, column-major
std::vector<cdouble> kronecker_channel(int rows, int cols, const Correlation& corr, Rng& rng);

// uplink channel, ports x layers, column-major, correlated across the base-station ports
std::vector<cdouble> uplink_channel(int ports, int layers, const Correlation& corr, Rng& rng);
std::vector<cdouble> uncorrelated_channel(int ports, int layers, Rng& rng);

// 16-bit mantissas with one block exponent, largest part within 2^15 - 1
struct QuantizedPrb {
  int exponent;
  std::vector<cint> h;
};

QuantizedPrb quantize_channel(const std::vector<cdouble>& h, int headroom_bits);

struct QamSymbols {
  std::vector<unsigned> bits;  // b(i) in bit i
  std::vector<cint> grid;
  std::vector<cdouble> value;  // unit average energy
};

QamSymbols qam_symbols(int mod_code, int count, Rng& rng);

// y = H x + n on the 16-bit sample grid
std::vector<cint> receive(const std::vector<cdouble>& h, int ports, int layers,
                          const std::vector<cdouble>& x, double sigma, Rng& rng, int* clipped);

}  // namespace ilm
