// This driver checks timing only. Its QR words carry random values, and no word is compared with
// the model.

#include <verilated.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <string>
#include <vector>

#include "Vilm_order_tb.h"

namespace {

constexpr int kPorts = 64;
constexpr int kLayers = 16;
constexpr int kQrW = 24;
constexpr int kIntervalBound = 200;
constexpr long kWatchdog = 200000;

struct Rng {
  uint64_t state;
  uint32_t bits(int count) {
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return count >= 32 ? uint32_t(state) : uint32_t(state) & ((1u << count) - 1);
  }
  int uniform(int low, int high) { return low + int(bits(31) % uint32_t(high - low + 1)); }
};

template <class Port>
void put(Port& port, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; ++bit) {
    int at = lsb + bit;
    uint32_t mask = 1u << (at % 32);
    if ((value >> bit) & 1)
      port[at / 32] |= mask;
    else
      port[at / 32] &= ~mask;
  }
}

template <class Port>
void clear(Port& port) {
  for (size_t n = 0; n < sizeof(port) / sizeof(port[0]); ++n) port[n] = 0;
}

struct Job {
  int seq;
  int layers;
  int mode;
  int list_size;
  std::string program;
  int perm[kLayers];
  int code[kLayers];
  uint32_t inv_mant[kLayers];
  int inv_exp[kLayers];
};

struct Word {
  int job;
  int kind;  // 0 header, 1 R, 2 Q
  int row;
  bool last;
};

std::string program_name(int mode, int list_size) {
  if (mode == 1) return "df";
  if (mode != 2) return "lmmse";
  if (list_size <= 1) return "chase-q0-1";
  if (list_size < 4) return "chase-q" + std::to_string(list_size);
  if (list_size < 8) return "chase-q4-7";
  return "chase-q8";
}

Job make_job(int seq, int layers, int mode, int list_size, Rng& rng) {
  Job job{};
  job.seq = seq;
  job.layers = layers;
  job.mode = mode;
  job.list_size = list_size;
  job.program = program_name(mode, list_size);
  for (int m = 0; m < kLayers; ++m) job.perm[m] = m;
  for (int m = layers - 1; m > 0; --m) std::swap(job.perm[m], job.perm[rng.uniform(0, m)]);
  for (int m = 0; m < kLayers; ++m) {
    job.code[m] = rng.uniform(1, 4);
    job.inv_mant[m] = (1u << (kQrW - 1)) | rng.bits(kQrW - 1);
    job.inv_exp[m] = rng.uniform(0, 3);
  }
  return job;
}

void drive(Vilm_order_tb& top, const Job& job, const Word& word, Rng& rng) {
  bool header = word.kind == 0;
  top.qr_kind = word.kind;
  top.qr_row = word.row;
  top.qr_last = word.last;
  clear(top.qr_data);
  if (!header) {
    for (int m = 0; m < kLayers; ++m) {
      bool used = m < job.layers && (word.kind == 2 || m >= word.row);
      put(top.qr_data, 48 * m, 24, used ? rng.bits(20) : 0);
      put(top.qr_data, 48 * m + 24, 24, used ? rng.bits(20) : 0);
    }
  }
  uint64_t ue = 0;
  uint64_t code = 0;
  uint64_t perm = 0;
  clear(top.head_inv_mant);
  clear(top.head_inv_exp);
  for (int m = 0; m < kLayers; ++m) {
    ue |= uint64_t(m % 16) << (4 * m);
    code |= uint64_t(job.code[m]) << (4 * m);
    perm |= uint64_t(job.perm[m]) << (4 * m);
    put(top.head_inv_mant, 24 * m, 24, header ? job.inv_mant[m] : 0);
    put(top.head_inv_exp, 8 * m, 8, header ? uint64_t(job.inv_exp[m]) : 0);
  }
  top.job_seq = header ? job.seq & 0x1ff : 0;
  top.job_tag = 0;
  top.job_dir = 0;
  top.job_group = header ? job.seq & 0x1ff : 0;
  top.job_prb_count = header ? 1 : 0;
  top.job_layers = header ? job.layers : 0;
  top.job_mode = header ? job.mode : 0;
  top.job_list_size = header ? job.list_size : 0;
  top.job_layer_ue = header ? ue : 0;
  top.job_layer_code = header ? code : 0;
  top.job_sigma_mant = header ? 0x8000 : 0;
  top.job_sigma_exp = header ? 8 : 0;
  top.head_exponent = header ? 4 : 0;
  top.head_perm = header ? perm : 0;
  top.head_sigma = header ? (1u << (kQrW - 2)) : 0;
  top.head_saturated = 0;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  for (int n = 1; n < argc; ++n)
    if (std::string(argv[n]).rfind("--seed=", 0) == 0) seed = std::strtoull(argv[n] + 7, nullptr, 10);
  Rng rng{seed * 0x9e3779b97f4a7c15ull + 1};
  std::printf("order unit job intervals, wide configuration (%d ports, %d layers), seed %llu\n", kPorts,
              kLayers, (unsigned long long)seed);

  // ten jobs of each program at 16 layers, then Chase jobs mixed with the other modes
  std::vector<Job> jobs;
  const int programs[][2] = {{0, 0}, {1, 0}, {2, 1}, {2, 2}, {2, 4}, {2, 8}};
  for (const auto& program : programs)
    for (int n = 0; n < 10; ++n) jobs.push_back(make_job(int(jobs.size()), kLayers, program[0], program[1], rng));
  for (int n = 0; n < 12; ++n) {
    int mode = rng.uniform(0, 2);
    jobs.push_back(make_job(int(jobs.size()), n % 3 == 0 ? rng.uniform(1, kLayers) : kLayers, mode,
                            mode == 2 ? 8 : rng.uniform(0, 15), rng));
  }

  std::vector<Word> words;
  for (int index = 0; index < int(jobs.size()); ++index) {
    words.push_back({index, 0, 0, false});
    for (int row = 0; row < jobs[size_t(index)].layers; ++row) words.push_back({index, 1, row, false});
    for (int port = 0; port < kPorts; ++port) words.push_back({index, 2, port, port == kPorts - 1});
  }

  VerilatedContext context;
  Vilm_order_tb top{&context};
  top.clk = 0;
  top.rst_n = 0;
  top.qr_valid = 0;
  top.ws_ready = 1;
  for (int n = 0; n < 8; ++n) {
    top.clk = !top.clk;
    top.eval();
  }
  top.rst_n = 1;

  std::vector<long> starts;
  // cycles at which the fill, front, select and sort first offered each token and the next step
  // took it, and at which the filter wrote each job's last word
  std::vector<long> offers[4];
  std::vector<long> takes[4];
  std::vector<long> lasts;
  uint32_t offered = 0;
  size_t position = 0;
  long cycle = 0;
  int retired = 0;
  while (retired < int(jobs.size()) && cycle < kWatchdog) {
    top.clk = 0;
    top.qr_valid = position < words.size();
    if (top.qr_valid) drive(top, jobs[size_t(words[position].job)], words[position], rng);
    top.ws_ready = 1;
    top.eval();
    bool fire = top.qr_valid && top.qr_ready;
    if (top.ws_valid && top.ws_ready && top.ws_last) ++retired;
    for (int step = 0; step < 4; ++step) {
      bool offer = (top.step_offer >> step) & 1;
      if (offer && !((offered >> step) & 1)) offers[step].push_back(cycle + 1);
      if ((top.step_take >> step) & 1) {
        takes[step].push_back(cycle + 1);
        offered &= ~(1u << step);
      } else if (offer) {
        offered |= 1u << step;
      }
    }
    if (top.ws_valid && top.ws_ready && top.ws_last) lasts.push_back(cycle + 1);
    top.clk = 1;
    top.eval();
    ++cycle;
    if (fire) {
      if (words[position].kind == 0) starts.push_back(cycle);
      ++position;
    }
  }

  int failures = 0;
  if (retired != int(jobs.size())) {
    std::printf("FAIL retire: %d of %zu jobs retired within %ld cycles\n", retired, jobs.size(), kWatchdog);
    ++failures;
  }

  // each interval is charged to the earlier job's program
  std::map<std::string, std::vector<long>> intervals;
  for (size_t n = 0; n + 1 < starts.size(); ++n)
    intervals[jobs[n].program + (jobs[n].layers == kLayers ? "" : " L<16")].push_back(starts[n + 1] - starts[n]);
  for (const auto& [name, values] : intervals) {
    long worst = *std::max_element(values.begin(), values.end());
    double sum = 0;
    for (long value : values) sum += double(value);
    std::printf("figure job interval %s: worst %ld, average %.1f cycles over %zu intervals, bound %d\n",
                name.c_str(), worst, sum / double(values.size()), values.size(), kIntervalBound);
    if (worst > kIntervalBound) {
      std::printf("FAIL interval %s: worst %ld cycles, bound %d\n", name.c_str(), worst, kIntervalBound);
      ++failures;
    }
  }
  // Cycles each step holds a job, from the token it takes (the header for the fill) to the token
  // it offers (the last word for the filter), worst over the first 60 jobs, which have 16 layers.
  // The slowest step sets the interval.
  const char* const step_names[5] = {"fill", "front", "select", "sort", "filter"};
  for (int step = 0; step < 5; ++step) {
    const std::vector<long>& in = step == 0 ? starts : takes[step - 1];
    const std::vector<long>& out = step == 4 ? lasts : offers[step];
    long worst = 0;
    for (size_t n = 0; n < in.size() && n < out.size() && n < 60; ++n) worst = std::max(worst, out[n] - in[n]);
    std::printf("figure step %s: worst %ld cycles from taking a job to offering it\n", step_names[step], worst);
  }
  std::printf("%s\n", failures == 0 ? "PASS wide intervals" : "FAIL wide intervals");
  top.final();
  return failures == 0 ? 0 : 1;
}
