#pragma once

#include <cstdint>
#include <random>
#include <vector>

namespace rpk {

// DRBG stream with optional stalls and repeated words
class EntropySource {
 public:
  double stall = 0;
  double repeat = 0;
  std::vector<uint64_t> delivered;
  std::vector<uint64_t> delivered_cycle;

  void seed(uint64_t value) {
    rng_.seed(value);
    word_ = next_word();
  }

  void drive(bool& valid, uint64_t& data) {
    valid_ = held_ || !(stall > 0 && unit() < stall);
    valid = valid_;
    data = word_;
  }

  void sample(bool ready, bool in_reset, uint64_t cycle) {
    held_ = !in_reset && valid_ && !ready;
    if (in_reset || !valid_ || !ready) return;
    delivered.push_back(word_);
    delivered_cycle.push_back(cycle);
    if (!(repeat > 0 && unit() < repeat)) word_ = next_word();
  }

 private:
  double unit() { return std::uniform_real_distribution<double>(0, 1)(rng_); }
  uint64_t next_word() {
    uint64_t value = 0;
    while (value == 0 || value == word_) value = rng_();
    return value;
  }

  std::mt19937_64 rng_{7};
  uint64_t word_ = 0;
  bool valid_ = false;
  bool held_ = false;
};

// root-of-trust key loader, one slot load at a time with random gaps between words
class KeySource {
 public:
  struct Load {
    uint8_t slot = 0;
    std::vector<uint64_t> words;
    size_t sent = 0;
    bool dropped = false;
    bool finished = false;
    uint64_t first_offer = 0;
    uint64_t first_accept = 0;
    uint64_t done = 0;
  };

  double gap = 0;
  std::vector<Load> loads;
  std::vector<uint64_t> offered;
  uint64_t accepted = 0;
  uint64_t ready_in_reset = 0;
  uint64_t released = 0;
  uint64_t first_ready = 0;
  bool ready_seen = false;

  void seed(uint64_t value) { rng_.seed(value); }

  // every word but the header is scanned for, unless a mask is given
  size_t load(uint8_t slot, const std::vector<uint64_t>& words, const std::vector<bool>& secret = {}) {
    Load entry;
    entry.slot = slot;
    entry.words = words;
    loads.push_back(entry);
    for (size_t i = 0; i < words.size(); i++) {
      bool hidden = secret.empty() ? i > 0 : secret[i];
      if (hidden && scannable(words[i])) offered.push_back(words[i]);
    }
    return loads.size() - 1;
  }

  // words the key store derives from a load, scanned for like the offered ones
  void watch(const std::vector<uint64_t>& words) {
    for (uint64_t word : words)
      if (scannable(word)) offered.push_back(word);
  }

  // abandons the load in progress, as the root of trust does when the engine resets under it
  void drop() {
    if (next_ >= loads.size()) return;
    loads[next_].dropped = true;
    next_++;
    presenting_ = false;
  }

  bool idle() const { return next_ >= loads.size(); }
  const Load* current() const { return idle() ? nullptr : &loads[next_]; }

  void drive(bool& valid, uint8_t& slot, uint64_t& data, bool& last) {
    valid = false;
    slot = 0;
    data = 0;
    last = false;
    if (idle()) return;
    Load& entry = loads[next_];
    if (!presenting_) {
      if (gap > 0 && unit() < gap) return;
      presenting_ = true;
      if (entry.sent == 0) entry.first_offer = cycle_;
    }
    valid = true;
    slot = entry.slot;
    data = entry.words[entry.sent];
    last = entry.sent + 1 == entry.words.size();
  }

  void sample(bool valid, bool ready, bool in_reset) {
    if (in_reset) {
      if (ready) ready_in_reset++;
      in_reset_ = true;
      cycle_++;
      return;
    }
    if (in_reset_) {
      in_reset_ = false;
      released = cycle_;
      ready_seen = false;
      first_ready = 0;
    }
    if (ready && !ready_seen) {
      ready_seen = true;
      first_ready = cycle_;
    }
    if (valid && ready && !idle()) {
      Load& entry = loads[next_];
      if (entry.sent == 0) entry.first_accept = cycle_;
      entry.sent++;
      accepted++;
      presenting_ = false;
      if (entry.sent == entry.words.size()) {
        entry.finished = true;
        entry.done = cycle_;
        next_++;
      }
    }
    cycle_++;
  }

 private:
  // words with a short half would match ordinary register values and record bytes
  static bool scannable(uint64_t word) { return uint32_t(word) >= 0x10000 && (word >> 32) >= 0x10000; }
  double unit() { return std::uniform_real_distribution<double>(0, 1)(rng_); }

  std::mt19937_64 rng_{11};
  size_t next_ = 0;
  bool presenting_ = false;
  bool in_reset_ = false;
  uint64_t cycle_ = 0;
};

}  // namespace rpk
