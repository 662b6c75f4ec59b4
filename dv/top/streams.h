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

  void seed(uint64_t value) {
    rng_.seed(value);
    word_ = next_word();
  }

  void drive(bool& valid, uint64_t& data) {
    valid_ = held_ || !(stall > 0 && unit() < stall);
    valid = valid_;
    data = word_;
  }

  void sample(bool ready, bool in_reset) {
    held_ = !in_reset && valid_ && !ready;
    if (in_reset || !valid_ || !ready) return;
    delivered.push_back(word_);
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

// root-of-trust key loader, offering a slot load word by word
class KeySource {
 public:
  struct Word {
    uint8_t slot;
    uint64_t data;
    bool last;
  };

  std::vector<Word> queue;
  std::vector<uint64_t> offered;
  uint64_t accepted = 0;

  void load(uint8_t slot, const std::vector<uint64_t>& words) {
    for (size_t i = 0; i < words.size(); i++) {
      queue.push_back({slot, words[i], i + 1 == words.size()});
      offered.push_back(words[i]);
    }
  }

  void drive(bool& valid, uint8_t& slot, uint64_t& data, bool& last) const {
    valid = !queue.empty();
    slot = valid ? queue.front().slot : 0;
    data = valid ? queue.front().data : 0;
    last = valid && queue.front().last;
  }

  void sample(bool valid, bool ready, bool in_reset) {
    if (in_reset || !valid || !ready) return;
    queue.erase(queue.begin());
    accepted++;
  }
};

}  // namespace rpk
