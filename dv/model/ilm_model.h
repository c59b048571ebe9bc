#pragma once

#include <array>
#include <complex>
#include <cstdint>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

namespace ilm {

struct Config {
  int ports;
  int layers;
  int prbs;
  int ues;
  int qr_lanes;
  int qr_lane_macs = 0;
  int order_rsqrt_units = 1;
};

Config cfg_ref();
Config cfg_impl();
Config cfg_wide();
// "ref", "impl" or "wide"; false for any other name
bool config_by_name(const std::string& name, Config& cfg);

enum class Arith { Float64, BitAccurate };

using cint = std::complex<int32_t>;
using cdouble = std::complex<double>;

constexpr int kNumDesc = 16;
constexpr int kNumPages = 3;
constexpr int kNumSymbols = 14;
constexpr int kScPerPrb = 12;
constexpr int kMaxPorts = 64;
constexpr int kMaxLayers = 16;
constexpr int kUeMaxLayers = 8;
constexpr int kMaxBeatPorts = 16;
constexpr int kMaxLlrPerBeat = 32;

// beat widths of the ports, as the package functions of the same names
int ports_per_beat(const Config& cfg);
int beats_per_vector(const Config& cfg);
int dl_layers_per_beat(const Config& cfg);
int llr_per_beat(const Config& cfg);

// Fixed-size rows hold the widest configuration. An 8-entry std::array converts to and from
// one, zero-filled, so code written for 8 ports a beat or 8 layers keeps compiling.
template <typename T>
struct Lanes : std::array<T, kMaxLayers> {
  Lanes() : std::array<T, kMaxLayers>{} {}
  Lanes(const std::array<T, 8>& head) : std::array<T, kMaxLayers>{} {
    for (int i = 0; i < 8; ++i) (*this)[i] = head[i];
  }
  operator std::array<T, 8>() const {
    std::array<T, 8> head{};
    for (int i = 0; i < 8; ++i) head[i] = (*this)[i];
    return head;
  }
};

static_assert(kMaxBeatPorts == kMaxLayers, "beats and layer vectors share Lanes");

// combiner output z and the LLR before its 8-bit clip
constexpr int kZBits = 19;
constexpr int kZFraction = 12;
constexpr int kPreClipBits = 24;

// field codes, as in ilm_pkg
enum Dir { kDirUl = 0, kDirDl = 1 };
enum Mod { kModNone = 0, kModQpsk = 1, kModQam16 = 2, kModQam64 = 3, kModQam256 = 4 };
enum SymbolKind { kSymNone = 0, kSymDl = 1, kSymUl = 2 };
enum PageState { kPageFree = 0, kPageQueued = 1, kPagePending = 2, kPageActive = 3 };
enum CommitStatus { kCommitOk = 0, kCommitOverflow = 1, kCommitRefused = 2 };

enum MalReason {
  kMalNone = 0,
  kMalLayers = 1,
  kMalMod = 2,
  kMalMode = 3,
  kMalList = 4,
  kMalRange = 5,
  kMalAlign = 6,
  kMalOverlap = 7,
  kMalCosched = 8,
  kMalLayerSum = 9,
  kMalDirection = 10,
  kMalSymmap = 14,
  kMalGroup = 15
};

enum FramingCause {
  kFrmNone = 0,
  kFrmCeUnmatched = 1,
  kFrmCeStale = 2,
  kFrmCeMissing = 3,
  kFrmCeLength = 4,
  kFrmRxNoSos = 5,
  kFrmRxEarlySos = 6,
  kFrmRxIndex = 7,
  kFrmRxShort = 8,
  kFrmRxLong = 9,
  kFrmRxTimeout = 10
};

int mod_bits(int mod_code);
double mod_energy(int mod_code);
int group_size(int group_code);

// page contents, reset values as the register map

struct Descriptor {
  bool valid = false;
  int prb_start = 0;
  int prb_count = 0;
  int layers = 0;
  int mode = 0;
  int list_size = 0;
  int dir = 0;
  int layer_code[kUeMaxLayers] = {};
};

uint32_t desc_lo(const Descriptor& desc);
uint32_t desc_hi(const Descriptor& desc);
Descriptor desc_decode(uint32_t lo, uint32_t hi);

struct SlotConfig {
  uint32_t symbol_map = 0;
  int group_code = 0;
  uint16_t sigma_mant = 0;
  int sigma_exp = 0;
  uint16_t alpha_mant = 0;
  int alpha_exp = 0;
  uint16_t llr_scale = 256;
  uint16_t dl_scale = 32768;
  uint16_t power_limit = 65535;
};

struct Page {
  SlotConfig cfg;
  Descriptor desc[16];
};

struct CommitResult {
  int status;  // CommitStatus
  int tag;
  uint16_t drop_mask;
  int first_index;
  int first_reason;  // MalReason, kMalNone when nothing was dropped or refused
};

// port transactions

struct CeBlock {
  int prb;
  int dir;
  int exponent;
  int tag;
  std::vector<Lanes<cint>> beats;
};

// s_axis_rx: ports_per_beat(cfg) samples; s_axis_dl: dl_layers_per_beat(cfg) layer symbols
struct RxBeat {
  Lanes<cint> data;
  uint8_t tuser;
  bool tlast;
};

// one m_axis_tx beat, ports N b to N b + N - 1 of beat b of a vector, N = ports_per_beat(cfg)
struct TxBeat {
  Lanes<cint> data;
  uint8_t tuser;
  bool tlast;
};

struct LlrBeat {
  std::array<int8_t, kMaxLlrPerBeat> llr;
  uint32_t keep;
  int dest;
  int tag;
  bool last;
};

uint32_t ce_tuser(int prb, int dir, int exponent, int tag);
uint8_t rx_tuser(int symbol, bool sos);

// slot contents derived at commit

struct Alloc {
  int dir = 0;
  int prb_start = 0;
  int prb_count = 0;
  int layers = 0;
  int mode = 0;
  int list_size = 0;
  int layer_ue[kMaxLayers] = {};
  int layer_code[kMaxLayers] = {};
  int group_first = 0;
  int group_count = 0;
};

struct Job {
  int seq = 0;
  int dir = 0;
  int group = 0;
  int alloc = 0;
  int prb_first = 0;
  int prb_count = 0;
};

struct SlotInfo {
  int tag = 0;
  int page = 0;
  SlotConfig cfg;
  int group_size = 1;
  std::vector<Alloc> allocs;
  std::vector<Job> jobs;
  std::vector<int> ul_symbols;
  std::array<long, 16> llr_total{};  // LLRs each UE receives in the slot
};

// The model has no job timing. This bounds, from the specification's job limits, the cycles from a
// slot's last accepted estimate beat to the retirement of its last job.
// The form without a configuration takes two QR lanes of 400 cycles a job, as at 8 layers.
uint64_t retire_bound(const SlotInfo& slot);
uint64_t retire_bound(const SlotInfo& slot, const Config& cfg);

struct OrderResult;
struct OrderFloat;

// one group's uplink weights, natural layer order
struct GroupWeights {
  int mode = 0;
  bool valid = false;
  bool zero = false;
  int layers = 0;
  int ports = 0;
  int layer_code[kMaxLayers] = {};
  int filter_shift = 0;
  std::vector<cint> filter;  // layers x ports, row-major
  uint16_t w_m[kMaxLayers] = {};
  int w_s[kMaxLayers] = {};
  std::vector<cdouble> filter_f;  // float64 mode
  double sinr[kMaxLayers] = {};
  double weight[kMaxLayers] = {};
  std::shared_ptr<const OrderResult> order;     // bit-accurate mode
  std::shared_ptr<const OrderFloat> order_f;  // float64 mode
  bool saturated = false;
  int precoder_shift = 0;
  std::vector<cint> precoder;  // layers x ports, layer-major
  std::vector<cdouble> precoder_f;
};

// Cover points seen by the model, counted by a hook that a testbench installs. Points of the
// weight kernels count only inside a job of a Model, not where a test calls a kernel itself.
using CoverHook = void (*)(const char* name);
void set_cover_hook(CoverHook hook);
void cover_point(const char* name);
void cover_job_point(const char* name);
void cover_framing(int cause);

struct FramingEvent {
  int cause;
  int tag;  // slot tag concerned, -1 where no slot applies
};

struct Status {
  int page_state[3];
  int page_tag[3];
  int write_page;
  bool write_page_valid;
  bool active;
  bool pending;
  int active_tag;
  int pending_tag;
  int last_tag;
  bool last_tag_valid;
};

class Model {
 public:
  Model(const Config& cfg, Arith arith);
  ~Model();
  Model(const Model&) = delete;
  Model& operator=(const Model&) = delete;

  CommitResult commit(const Page& page);
  void set_next_tag(int tag);  // NEXT_TAG written
  int next_tag() const;
  void ce_block(const CeBlock& block);
  void rx_beat(const RxBeat& beat);
  bool rx_idle_timeout();
  void reset();

  // downlink port, in ilm_downlink.cpp
  void dl_beat(const RxBeat& beat);
  bool dl_idle_timeout();
  bool dl_open() const;  // s_axis_dl can take a beat now, as far as the model knows
  std::deque<TxBeat>& tx();
  uint64_t tx_clip() const;

  std::deque<LlrBeat>& llr(int ue);

  const std::vector<FramingEvent>& framing() const;
  const std::vector<std::string>& errors() const;
  Status status() const;
  const SlotInfo* slot(int tag) const;
  const GroupWeights* weights(int tag, int group, int dir = kDirUl) const;
  bool ce_expected() const;
  bool rx_expected() const;

  // port states by name, for the reset cover points
  const char* rx_state() const;
  const char* dl_state() const;

  uint64_t sfa_sat() const;
  uint64_t llr_clip() const;
  uint64_t weight_sat() const;
  uint64_t detect_sat() const;

  // float64 LLRs before rounding, per UE in stream order, when enabled
  void keep_soft(bool on);
  std::deque<double>& soft(int ue);

 private:
  struct State;
  std::unique_ptr<State> state_;
};

// numeric kernels, shared with the unit testbenches

struct QrPrb {
  bool zero;
  int exponent;
  std::vector<cint> h;  // column-major, L columns of P entries
};

// sigma_mant and sigma_exp carry the level the lane inserts below H, as the job header
// does: SIGMA for an uplink job, ALPHA for a downlink job. A downlink job loads conj(H).
struct QrJobIn {
  Config cfg;
  int layers;
  std::vector<QrPrb> prbs;
  uint16_t sigma_mant;
  int sigma_exp;
  int dir = kDirUl;
};

struct QrResult {
  int exponent;
  int perm[kMaxLayers];
  uint32_t sigma;
  uint32_t inv_r_mant[kMaxLayers];
  int inv_r_exp[kMaxLayers];
  cint r[kMaxLayers][kMaxLayers];
  std::vector<Lanes<cint>> q1;  // row per port, sorted columns
  bool saturated;
  int saturations;  // counted into WEIGHT_SAT
};

QrResult qr_job(const QrJobIn& job);

struct QrFloat {
  int ports = 0;
  int layers = 0;
  double sigma = 0;
  int perm[kMaxLayers] = {};
  cdouble r[kMaxLayers][kMaxLayers] = {};
  std::vector<Lanes<cdouble>> q1;
  std::vector<cdouble> h;  // group average, column-major
};

double sigma_value(uint16_t mant, int exp);
std::vector<cdouble> group_average(const QrJobIn& job);
QrFloat sorted_qr(const std::vector<cdouble>& h, int ports, int layers, double sigma);
QrFloat qr_job_float(const QrJobIn& job);

struct OrderResult {
  int mode;
  int layers;
  int filter_shift;
  std::vector<cint> filter;  // layers x ports, natural layer order
  uint16_t w_m[kMaxLayers];
  int w_s[kMaxLayers];
  cint inverse[kMaxLayers][kMaxLayers];  // sorted rows of R^-1 as tau * 2^inverse_exp
  int inverse_exp[kMaxLayers];
  int list_size;  // as the job requested, which the detector takes from the group record
  int list_layer;
  // The detector's configured layer count, which caps the record's layers. A record built by
  // hand keeps 8, as before the wide configuration, and must set 16 at the wide one.
  int lmax = 8;
  int perm[kMaxLayers];  // natural layer of detection stage s
  int feedback_shift;
  cint feedback[kMaxLayers][kMaxLayers];  // [s][t], t < s
  uint16_t v_m[kMaxLayers];      // energy weight of stage s, field s of feedback word s
  int v_sh[kMaxLayers];
  bool saturated;
  int saturations;  // counted into WEIGHT_SAT
};

// Every intermediate of one order job, grouped by the step of the order unit that computes it.
// Pairs [..][2] are real, imaginary. Entries at or above the job's L are zero. Rows r of the row
// view, stage rows and filter rows are sorted rows k in LMMSE and stages s in DF and Chase.
struct OrderTrace {
  // inputs
  QrResult qr{};
  int ports = 0;
  int layers = 0;
  int layer_code[kMaxLayers] = {};
  int mode = 0;
  int list_size = 0;
  bool singular = false;  // some f_k >= 24, or mode 1 or 2 and sigma-hat = 0

  // fill
  int64_t gram[kMaxLayers][kMaxLayers][2] = {};  // exact G_ab for a <= b, zero below the diagonal

  // front
  int64_t t[kMaxLayers][kMaxLayers][2] = {};
  int64_t tau[kMaxLayers][kMaxLayers][2] = {};
  int h[kMaxLayers] = {};
  int64_t zeta[kMaxLayers][kMaxLayers][2] = {};
  int64_t dev[kMaxLayers][kMaxLayers][2] = {};        // D, both triangles
  int64_t corrected[kMaxLayers][kMaxLayers][2] = {};  // tau' in LMMSE, omega in DF and Chase
  int64_t row_mu[kMaxLayers] = {};           // LMMSE mu_k
  // The model runs the selection for Chase with q >= 2 at every L >= 1, so Psi and its
  // saturations also appear for L = 1.
  bool psi_valid = false;
  int64_t psi[kMaxLayers][kMaxLayers][2] = {};  // upper triangle
  int sat_front = 0;

  // select
  int first = -1;
  int64_t metric[kMaxLayers] = {};  // Lambda_k of each candidate
  int sat_select = 0;

  // sort
  int pivot[kMaxLayers] = {};
  int64_t stage_mu[kMaxLayers] = {};
  int64_t stage_omega[kMaxLayers][kMaxLayers][2] = {};  // filter row r: tau'_k in LMMSE, omega^s in DF and Chase
  int64_t stage_xi[kMaxLayers][kMaxLayers][2] = {};     // xi^s, entry b = sorted row b
  bool row_live[kMaxLayers] = {};
  int row_layer[kMaxLayers] = {};
  int64_t row_gain[kMaxLayers] = {};
  int row_exp[kMaxLayers] = {};
  int w_mant[kMaxLayers] = {};
  int w_shift[kMaxLayers] = {};
  int v_mant[kMaxLayers] = {};
  int v_shift[kMaxLayers] = {};
  int64_t fb_gain[kMaxLayers] = {};
  int fb_exp[kMaxLayers] = {};
  int sat_sort = 0;

  // filter
  int64_t phi[kMaxLayers][kMaxPorts][2] = {};
  int filter_shift = 0;
  int feedback_shift = 0;
  int64_t eta[kMaxLayers][kMaxLayers][2] = {};  // [s][t], t < s, live stages
  int eta_exp[kMaxLayers][kMaxLayers] = {};
  int filter[kMaxLayers][kMaxPorts][2] = {};  // row r, port p
  int feedback[kMaxLayers][kMaxLayers][2] = {};
  int sat_filter = 0;
};

OrderResult order_lmmse(const QrResult& qr, int ports, int layers, const int* layer_code,
                        OrderTrace* trace = nullptr);
OrderResult order_job(const QrResult& qr, int ports, int layers, const int* layer_code, int mode,
                      int list_size, OrderTrace* trace = nullptr);

struct LmmseFloat {
  int layers = 0;
  int ports = 0;
  std::vector<cdouble> filter;  // grid units per unit of y, natural layer order
  double mse[kMaxLayers] = {};
  double sinr[kMaxLayers] = {};
  double weight[kMaxLayers] = {};
};

LmmseFloat lmmse_float(const QrFloat& qr, const int* layer_code);

// float64 weights of any mode; stage s detects natural layer perm[s]
struct OrderFloat {
  int mode = 0;
  int layers = 0;
  int ports = 0;
  int list_size = 1;
  int list_layer = 0;
  int perm[kMaxLayers] = {};
  std::vector<cdouble> filter;  // grid units per unit of y, natural layer order
  cdouble feedback[kMaxLayers][kMaxLayers] = {};  // [s][t] in grid units of stage s per grid unit of stage t
  double weight[kMaxLayers] = {};        // LLR weight, natural layer order
  double energy[kMaxLayers] = {};        // energy weight (1 - MSE) / c_M of stage s
  double sinr[kMaxLayers] = {};          // unbiased SINR, natural layer order
  double d2[kMaxLayers] = {};            // squared post-sort diagonal of stage s, 0 in LMMSE mode
  double selection[kMaxLayers] = {};     // least SNR of each list-layer choice, sorted column order
};

// forced_list_layer, a natural layer, replaces the selection where it is not negative
OrderFloat order_float(const QrFloat& qr, const int* layer_code, int mode, int list_size,
                       int forced_list_layer = -1);
double list_gain(int mod_code, int list_size);
LmmseFloat lmmse_direct(const std::vector<cdouble>& h, int ports, int layers, double sigma,
                        const int* layer_code);

Lanes<cint> combine(const std::vector<cint>& filter, int filter_shift, int layers,
                            int ports, const cint* y, int* saturations);
Lanes<cdouble> combine_float(const std::vector<cdouble>& filter, int layers, int ports,
                                     const cint* y);

// b(i) of a QAM symbol is bit i of bits; grid points on odd integers
cint qam_grid(int mod_code, unsigned bits);
unsigned qam_bits(int mod_code, cint grid);

int64_t pam_distance(int32_t t, int mod_code, int bit_of_part);
void layer_llrs(cint z, int mod_code, uint16_t w_m, int w_s, uint16_t llr_scale, int8_t* out,
                int* clips);
void layer_llrs_float(cdouble z, int mod_code, double weight, uint16_t llr_scale, double* out);
int8_t llr_quantize(double llr);

void detect_llrs(const OrderResult& w, const int* layer_code, const cint* z, bool erased,
                 uint16_t llr_scale, int8_t (&llr)[kMaxLayers][8], int* clips, int* detect_sats);
// the same for a job of at most 8 layers, into the 8-layer array of older benches
void detect_llrs(const OrderResult& w, const int* layer_code, const cint* z, bool erased,
                 uint16_t llr_scale, int8_t (&llr)[8][8], int* clips, int* detect_sats);

// one vector through the detector, with the candidate list and the LLRs before clipping
struct DetectTrace {
  int candidates = 0;
  cint point[8][kMaxLayers] = {};  // [candidate][stage], grid points
  double cost[8] = {};
  double llr[kMaxLayers][8] = {};  // natural layer, bit; the 24-bit pre-clip LLR, or before rounding in float64
  cint decision[kMaxLayers] = {};  // natural layer, grid point of the least-cost candidate
};

void detect_trace(const OrderResult& w, const int* layer_code, const cint* z,
                  uint16_t llr_scale, DetectTrace* trace);
void detect_float(const OrderFloat& w, const int* layer_code, const cdouble* z,
                  uint16_t llr_scale, DetectTrace* trace);
// float costs of a given candidate list, as the max-log reference of the bit-accurate LLRs
void detect_float_list(const OrderFloat& w, const int* layer_code, const cdouble* z,
                       uint16_t llr_scale, const DetectTrace& list, DetectTrace* trace);

}  // namespace ilm

#include "ilm_downlink.h"
