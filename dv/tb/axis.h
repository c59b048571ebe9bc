#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <random>
#include <string>
#include <vector>

namespace tb {

// words of the widest beat, 16 complex values of a 512-bit port
constexpr int kBeatWords = 16;

struct Beat {
  std::array<uint32_t, kBeatWords> data{};
  uint32_t user = 0;
  bool last = false;
  uint64_t not_before = 0;
};

// drives one AXI4-Stream slave port of the block
class Source {
 public:
  explicit Source(std::string name) : name_(std::move(name)) {}

  const std::string& name() const { return name_; }
  void push(const Beat& beat) { queue_.push_back(beat); }
  void clear() {
    queue_.clear();
    valid_ = false;
  }
  size_t queued() const { return queue_.size(); }
  bool idle() const { return queue_.empty(); }
  bool valid() const { return valid_; }
  const Beat& beat() const { return queue_.front(); }
  const std::deque<Beat>& queue() const { return queue_; }

  void set_gaps(double probability, int longest) {
    gap_probability_ = probability;
    gap_longest_ = longest;
  }

  // a paused source still holds a beat it has offered
  bool paused = false;

  void prepare(uint64_t cycle) {
    if (valid_ || queue_.empty() || paused) return;
    if (gap_ > 0) {
      --gap_;
      return;
    }
    if (queue_.front().not_before > cycle) return;
    valid_ = true;
  }

  void complete(std::mt19937_64& rng) {
    queue_.pop_front();
    valid_ = false;
    if (gap_probability_ > 0 && std::uniform_real_distribution<double>(0, 1)(rng) < gap_probability_)
      gap_ = std::uniform_int_distribution<int>(1, gap_longest_)(rng);
  }

 private:
  std::string name_;
  std::deque<Beat> queue_;
  bool valid_ = false;
  int gap_ = 0;
  double gap_probability_ = 0;
  int gap_longest_ = 1;
};

// ready pattern of the decoder on m_axis_llr
class Sink {
 public:
  double ready_probability = 1.0;
  double stall_probability = 0.0;
  int stall_shortest = 0;
  int stall_longest = 0;
  uint64_t hold_until = 0;

  void always_ready() {
    ready_probability = 1.0;
    stall_probability = 0.0;
  }

  void random_stalls(double ready, double stall, int shortest, int longest) {
    ready_probability = ready;
    stall_probability = stall;
    stall_shortest = shortest;
    stall_longest = longest;
  }

  bool prepare(uint64_t cycle, std::mt19937_64& rng) {
    if (cycle < hold_until) return false;
    if (stall_ > 0) {
      --stall_;
      return false;
    }
    std::uniform_real_distribution<double> unit(0, 1);
    if (stall_probability > 0 && unit(rng) < stall_probability) {
      stall_ = std::uniform_int_distribution<int>(stall_shortest, stall_longest)(rng);
      return false;
    }
    return ready_probability >= 1.0 || unit(rng) < ready_probability;
  }

 private:
  int stall_ = 0;
};

// payload must hold while tvalid is high and tready low
class StreamCheck {
 public:
  explicit StreamCheck(std::string name) : name_(std::move(name)) {}

  // returns an empty string or the violation
  std::string sample(bool valid, bool ready, const std::vector<uint32_t>& payload) {
    std::string fault;
    if (held_) {
      if (!valid)
        fault = name_ + ": tvalid dropped before the transfer";
      else if (payload != payload_)
        fault = name_ + ": payload changed while tvalid was high and tready low";
    }
    held_ = valid && !ready;
    payload_ = payload;
    return fault;
  }

  void reset() { held_ = false; }

 private:
  std::string name_;
  bool held_ = false;
  std::vector<uint32_t> payload_;
};

}  // namespace tb
