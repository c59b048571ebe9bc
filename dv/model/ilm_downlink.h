#pragma once

#include <cstdint>
#include <vector>

#include "ilm_model.h"

namespace ilm {

// layer amplitude (16 - code) / 16 of a downlink layer code
double layer_amplitude(int amp_code);

// bit-accurate precoder job, W_pl = w_pl * 2^(precoder_shift - 17)
struct PrecResult {
  int layers = 0;
  int ports = 0;
  int precoder_shift = 0;
  std::vector<cint> w;  // layers x ports, layer-major, natural layer order
  int saturations = 0;  // counted into WEIGHT_SAT
  bool saturated = false;
};

PrecResult prec_job(const QrResult& qr, int ports, int layers, const int amp_code[8],
                    uint16_t power_limit);

// float64 RZF on h = H_dl^H (ports x layers, column-major, as the downlink QR load sees it):
// W = h (h^H h + alpha I)^-1, then the layer amplitudes, then beta on the whole matrix
struct PrecFloat {
  int layers = 0;
  int ports = 0;
  std::vector<cdouble> w;  // layers x ports, layer-major, natural layer order
  std::vector<double> port_power;  // before beta
  double beta = 1;
  double limit = 0;  // power limit in the units of port_power
};

PrecFloat rzf_float(const std::vector<cdouble>& h, int ports, int layers, double sqrt_alpha,
                    const int amp_code[8], double limit);

// W of a bit-accurate job as float64, same layout as PrecFloat::w
std::vector<cdouble> prec_weights(const PrecResult& prec);

}  // namespace ilm
