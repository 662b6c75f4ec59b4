#pragma once

#include <array>
#include <cstdint>
#include <cstring>
#include <unordered_map>
#include <vector>

namespace rpk {

constexpr uint64_t kBeatBytes = 16;

// byte-addressed sparse store, unwritten bytes read zero
class SparseMemory {
 public:
  using Beat = std::array<uint8_t, kBeatBytes>;

  uint8_t read_byte(uint64_t addr) const {
    auto it = beats_.find(addr / kBeatBytes);
    return it == beats_.end() ? 0 : it->second[addr % kBeatBytes];
  }

  void write_byte(uint64_t addr, uint8_t value) { beats_[addr / kBeatBytes][addr % kBeatBytes] = value; }

  void read(uint64_t addr, uint8_t* data, size_t bytes) const {
    for (size_t i = 0; i < bytes; i++) data[i] = read_byte(addr + i);
  }

  std::vector<uint8_t> read(uint64_t addr, size_t bytes) const {
    std::vector<uint8_t> data(bytes);
    read(addr, data.data(), bytes);
    return data;
  }

  void write(uint64_t addr, const uint8_t* data, size_t bytes) {
    for (size_t i = 0; i < bytes; i++) write_byte(addr + i, data[i]);
  }

  void write(uint64_t addr, const std::vector<uint8_t>& data) { write(addr, data.data(), data.size()); }

  void fill(uint64_t addr, uint8_t value, size_t bytes) {
    for (size_t i = 0; i < bytes; i++) write_byte(addr + i, value);
  }

  Beat read_beat(uint64_t addr) const {
    auto it = beats_.find(addr / kBeatBytes);
    if (it == beats_.end()) return Beat{};
    return it->second;
  }

  void write_beat(uint64_t addr, const uint8_t* data, uint32_t strobe) {
    if (strobe == 0) return;
    Beat& beat = beats_[addr / kBeatBytes];
    for (unsigned i = 0; i < kBeatBytes; i++)
      if (strobe >> i & 1) beat[i] = data[i];
  }

  void clear() { beats_.clear(); }

 private:
  std::unordered_map<uint64_t, Beat> beats_;
};

}  // namespace rpk
