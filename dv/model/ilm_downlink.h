#pragma once

#include <cstdint>
#include <deque>
#include <string>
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

PrecResult prec_job(const QrResult& qr, int ports, int layers, const int* amp_code,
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

// P_lim = POWER_LIMIT * 2^-16
double power_limit_value(uint16_t power_limit);
PrecFloat rzf_float(const std::vector<cdouble>& h, int ports, int layers, double sqrt_alpha,
                    const int* amp_code, double limit);
PrecFloat prec_job_float(const QrJobIn& job, const int* amp_code, uint16_t power_limit);

// W of a bit-accurate job as float64, same layout as PrecFloat::w
std::vector<cdouble> prec_weights(const PrecResult& prec);

// sets the precoder fields of a downlink job's weights; returns its WEIGHT_SAT count
int downlink_job(const QrJobIn& in, const Alloc& alloc, uint16_t power_limit, Arith arith,
                 GroupWeights& weights);

// one precoded vector, tx_p = sat_16(rnd(S * acc_p, 32 - s_W)); returns the clipped parts
int precode(const std::vector<cint>& w, int precoder_shift, int layers, int ports, const cint* d,
            uint16_t dl_scale, cint* tx);
void precode_float(const std::vector<cdouble>& w, int layers, int ports, const cint* d,
                   uint16_t dl_scale, cint* tx, int* clips);

enum DlFraming {
  kFrmDlNoSos = 11,
  kFrmDlEarlySos = 12,
  kFrmDlIndex = 13,
  kFrmDlLength = 14,
  kFrmDlTimeout = 15
};

// the s_axis_dl side of the slot model: framing, precoding and the m_axis_tx packets
class DlPort {
 public:
  DlPort(const Config& cfg, Arith arith, std::vector<FramingEvent>& framing,
         std::vector<std::string>& errors);

  void clear();
  void begin(const SlotInfo& info, const std::vector<GroupWeights>& weights);

  // the downlink part of the active slot is done, or there is no active slot
  bool finished() const { return !active_ || finished_; }
  bool holding() const { return holding_; }
  const char* state() const;

  // the block can have taken this beat only after a swap that the model has not made yet
  bool needs_swap(const RxBeat& beat) const;
  void beat(const RxBeat& beat);
  bool idle_timeout();

  std::deque<TxBeat>& tx() { return tx_; }
  uint64_t tx_clip() const { return tx_clip_; }

 private:
  enum class Mode { SymbolStart, InSymbol, Discard };

  void take(const RxBeat& beat);
  void begin_symbol(int symbol);
  void complete_symbol();
  void close(int cause);
  void zero_fill(int symbol);
  void vector_out(int symbol, int subcarrier, const cint* d);
  void raise(int cause);

  Config cfg_;
  Arith arith_;
  std::vector<FramingEvent>& framing_;
  std::vector<std::string>& errors_;

  const SlotInfo* active_ = nullptr;
  const std::vector<GroupWeights>* weights_ = nullptr;
  std::vector<int> symbols_;
  std::vector<int> prb_alloc_;
  std::vector<int> group_job_;
  bool started_ = false;
  bool finished_ = true;
  bool first_out_ = true;
  size_t next_ = 0;
  Mode mode_ = Mode::SymbolStart;
  int symbol_ = 0;
  int vector_index_ = 0;
  bool holding_ = false;
  RxBeat held_{};

  std::deque<TxBeat> tx_;
  uint64_t tx_clip_ = 0;
};

}  // namespace ilm
