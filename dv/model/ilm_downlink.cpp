#include <algorithm>
#include <cmath>

#include "ilm_downlink.h"
#include "ilm_fixed.h"

namespace ilm {

int downlink_job(const QrJobIn& in, const Alloc& alloc, uint16_t power_limit, Arith arith,
                 GroupWeights& weights) {
  weights.precoder.clear();
  weights.precoder_f.clear();
  weights.precoder_shift = 0;
  if (arith == Arith::Float64) {
    PrecFloat ref = rzf_float(group_average(in), in.cfg.ports, in.layers,
                              sigma_value(in.sigma_mant, in.sigma_exp), alloc.layer_code,
                              power_limit_value(power_limit));
    weights.precoder_f = ref.w;
    return 0;
  }
  QrResult qr = qr_job(in);
  PrecResult prec = prec_job(qr, in.cfg.ports, in.layers, alloc.layer_code, power_limit);
  weights.precoder = prec.w;
  weights.precoder_shift = prec.precoder_shift;
  weights.saturated = prec.saturated;
  return qr.saturations + prec.saturations;
}

int precode(const std::vector<cint>& w, int precoder_shift, int layers, int ports, const cint* d,
            uint16_t dl_scale, cint* tx) {
  int clips = 0;
  for (int p = 0; p < ports; ++p) {
    wide re = 0;
    wide im = 0;
    for (int l = 0; l < layers; ++l) {
      const cint& c = w[size_t(l) * ports + p];
      re += wide(c.real()) * d[l].real() - wide(c.imag()) * d[l].imag();
      im += wide(c.real()) * d[l].imag() + wide(c.imag()) * d[l].real();
    }
    wide parts[2] = {re * dl_scale, im * dl_scale};
    for (wide& part : parts) {
      wide value = precoder_shift <= 32 ? rnd(part, 32 - precoder_shift) : shl(part, precoder_shift - 32);
      wide clipped = sat(value, 16);
      if (clipped != value) ++clips;
      part = clipped;
    }
    tx[p] = cint(int32_t(parts[0]), int32_t(parts[1]));
  }
  return clips;
}

void precode_float(const std::vector<cdouble>& w, int layers, int ports, const cint* d,
                   uint16_t dl_scale, cint* tx, int* clips) {
  for (int p = 0; p < ports; ++p) {
    cdouble acc = 0;
    for (int l = 0; l < layers; ++l) acc += w[size_t(l) * ports + p] * cdouble(d[l].real(), d[l].imag());
    acc *= std::ldexp(double(dl_scale), -15);
    double parts[2] = {std::round(acc.real()), std::round(acc.imag())};
    for (double& part : parts) {
      double limited = std::clamp(part, -32768.0, 32767.0);
      if (limited != part) ++*clips;
      part = limited;
    }
    tx[p] = cint(int32_t(parts[0]), int32_t(parts[1]));
  }
}

DlPort::DlPort(const Config& cfg, Arith arith, std::vector<FramingEvent>& framing,
               std::vector<std::string>& errors)
    : cfg_(cfg), arith_(arith), framing_(framing), errors_(errors) {}

void DlPort::clear() {
  active_ = nullptr;
  weights_ = nullptr;
  symbols_.clear();
  started_ = false;
  finished_ = true;
  holding_ = false;
  mode_ = Mode::SymbolStart;
  tx_.clear();
  tx_clip_ = 0;
}

void DlPort::raise(int cause) {
  cover_framing(cause);
  framing_.push_back(FramingEvent{cause, active_ ? active_->tag : -1});
}

const char* DlPort::state() const {
  if (holding_) return "held";
  if (!active_) return "idle";
  if (finished_) return "finished";
  if (!started_) return "wait_sos";
  if (mode_ == Mode::InSymbol) return "in_symbol";
  if (mode_ == Mode::Discard) return "discard";
  return "symbol_start";
}

void DlPort::begin(const SlotInfo& info, const std::vector<GroupWeights>& weights) {
  active_ = &info;
  weights_ = &weights;
  symbols_.clear();
  for (int s = 0; s < kNumSymbols; ++s)
    if (((info.cfg.symbol_map >> (2 * s)) & 3) == kSymDl) symbols_.push_back(s);
  prb_alloc_.assign(cfg_.prbs, -1);
  for (size_t a = 0; a < info.allocs.size(); ++a) {
    const Alloc& alloc = info.allocs[a];
    if (alloc.dir != kDirDl) continue;
    for (int p = alloc.prb_start; p < alloc.prb_start + alloc.prb_count && p < cfg_.prbs; ++p)
      prb_alloc_[p] = int(a);
  }
  group_job_.assign(cfg_.prbs, -1);
  for (size_t j = 0; j < info.jobs.size(); ++j)
    if (info.jobs[j].dir == kDirDl) group_job_[info.jobs[j].group] = int(j);

  started_ = false;
  finished_ = symbols_.empty();
  first_out_ = true;
  next_ = 0;
  mode_ = Mode::SymbolStart;
  if (holding_ && !finished_) {
    holding_ = false;
    take(held_);
  }
}

bool DlPort::needs_swap(const RxBeat& beat) const {
  if (holding_) return true;
  if (!active_) return false;
  if (!finished_) return false;
  return !(beat.tuser & 0x10);
}

void DlPort::beat(const RxBeat& beat) {
  bool sos = beat.tuser & 0x10;
  if (holding_) {
    errors_.push_back("s_axis_dl beat accepted behind a held start of slot");
    return;
  }
  if (!active_ || finished_) {
    if (sos) {
      holding_ = true;
      held_ = beat;
    } else if (!active_) {
      raise(kFrmDlNoSos);
    } else {
      errors_.push_back("s_axis_dl beat accepted after the slot's last downlink symbol");
    }
    return;
  }
  take(beat);
}

void DlPort::take(const RxBeat& beat) {
  bool sos = beat.tuser & 0x10;
  int symbol = beat.tuser & 0xf;

  if (!started_) {
    if (!sos) {
      raise(kFrmDlNoSos);
      return;
    }
    started_ = true;
    mode_ = Mode::SymbolStart;
  } else if (sos) {
    close(kFrmDlEarlySos);
    holding_ = true;
    held_ = beat;
    return;
  }

  if (mode_ == Mode::SymbolStart) {
    auto found = std::find(symbols_.begin(), symbols_.end(), symbol);
    size_t position = size_t(found - symbols_.begin());
    if (found == symbols_.end() || position < next_) {
      raise(kFrmDlIndex);
      mode_ = beat.tlast ? Mode::SymbolStart : Mode::Discard;
      return;
    }
    while (next_ < position) {
      raise(kFrmDlIndex);
      zero_fill(symbols_[next_]);
      ++next_;
    }
    begin_symbol(symbol);
  } else if (mode_ == Mode::Discard) {
    if (beat.tlast) mode_ = Mode::SymbolStart;
    return;
  }

  vector_out(symbol_, vector_index_, beat.data.data());
  ++vector_index_;
  int vectors = cfg_.prbs * kScPerPrb;
  if (vector_index_ == vectors) {
    bool last_symbol = next_ + 1 == symbols_.size();
    if (!beat.tlast) raise(kFrmDlLength);
    complete_symbol();
    if (!last_symbol) mode_ = beat.tlast ? Mode::SymbolStart : Mode::Discard;
  } else if (beat.tlast) {
    raise(kFrmDlLength);
    complete_symbol();
  }
}

void DlPort::begin_symbol(int symbol) {
  mode_ = Mode::InSymbol;
  symbol_ = symbol;
  vector_index_ = 0;
}

void DlPort::complete_symbol() {
  int vectors = cfg_.prbs * kScPerPrb;
  while (vector_index_ < vectors) vector_out(symbol_, vector_index_++, nullptr);
  ++next_;
  mode_ = Mode::SymbolStart;
  if (next_ >= symbols_.size()) finished_ = true;
}

void DlPort::close(int cause) {
  raise(cause);
  if (mode_ == Mode::InSymbol && !finished_) complete_symbol();
  while (!finished_ && next_ < symbols_.size()) {
    zero_fill(symbols_[next_]);
    ++next_;
    if (next_ >= symbols_.size()) finished_ = true;
  }
}

bool DlPort::idle_timeout() {
  if (!active_ || finished_ || holding_) return false;
  close(kFrmDlTimeout);
  return true;
}

void DlPort::zero_fill(int symbol) {
  int vectors = cfg_.prbs * kScPerPrb;
  for (int sc = 0; sc < vectors; ++sc) vector_out(symbol, sc, nullptr);
}

void DlPort::vector_out(int symbol, int subcarrier, const cint* d) {
  int ports = cfg_.ports;
  std::vector<cint> samples(size_t(ports), cint(0, 0));
  int prb = subcarrier / kScPerPrb;
  int alloc_index = prb_alloc_[prb];
  if (d && alloc_index >= 0) {
    const Alloc& alloc = active_->allocs[alloc_index];
    int job = group_job_[prb / active_->group_size];
    const GroupWeights* weights = job >= 0 ? &(*weights_)[job] : nullptr;
    if (!weights || !weights->valid) {
      errors_.push_back("downlink vector of a group without weights");
    } else if (arith_ == Arith::Float64) {
      int clips = 0;
      precode_float(weights->precoder_f, alloc.layers, ports, d, active_->cfg.dl_scale,
                    samples.data(), &clips);
      tx_clip_ += clips;
    } else {
      tx_clip_ += precode(weights->precoder, weights->precoder_shift, alloc.layers, ports, d,
                          active_->cfg.dl_scale, samples.data());
    }
  }

  int width = ports_per_beat(cfg_);
  int beats = ports / width;
  int vectors = cfg_.prbs * kScPerPrb;
  for (int b = 0; b < beats; ++b) {
    TxBeat out{};
    for (int i = 0; i < width; ++i) out.data[i] = samples[size_t(b) * width + i];
    out.tuser = uint8_t(symbol & 0xf);
    if (first_out_) out.tuser |= 0x10;
    first_out_ = false;
    out.tlast = subcarrier == vectors - 1 && b == beats - 1;
    tx_.push_back(out);
  }
}

}  // namespace ilm
