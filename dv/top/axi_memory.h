#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <random>
#include <string>

#include "bus_pins.h"
#include "rpk_memory.h"
#include "rpk_model.h"

namespace rpk {

struct AxiMemoryConfig {
  unsigned read_latency = 8;
  unsigned write_latency = 8;
  double ar_stall = 0;
  double aw_stall = 0;
  double w_stall = 0;
  double r_stall = 0;
  double b_stall = 0;
  uint64_t seed = 1;
};

// AXI4 slave over a sparse byte memory, with a checker of the master's side
class AxiMemory {
 public:
  static constexpr unsigned kMaxLatency = 32;
  static constexpr unsigned kMaxOutstanding = 8;
  static constexpr unsigned kMaxBeats = 16;
  static constexpr uint8_t kPoison = 0xa5;

  SparseMemory memory;
  BusFaults faults;
  AxiMemoryConfig config;

  std::function<void(const std::string&)> on_violation;
  std::function<void(uint64_t cycle, uint64_t addr, unsigned beats)> on_read_addr;
  std::function<void(uint64_t cycle, uint64_t valid_cycle, uint64_t addr, unsigned beats)> on_write_addr;
  std::function<void(uint64_t cycle, uint64_t addr, const uint8_t* data, uint16_t strobe)> on_write_beat;
  std::function<void(uint64_t cycle, uint64_t addr, uint8_t resp)> on_write_resp;

  void configure(const AxiMemoryConfig& cfg);
  void reset();
  void drive(AxiResponse& out, uint64_t cycle);
  void sample(const AxiRequest& in, const AxiResponse& out, uint64_t cycle, bool in_reset);

  // wready low in the cycles [from, from + cycles), on top of any random stall
  void hold_wready(uint64_t from, unsigned cycles) {
    w_hold_from_ = from;
    w_hold_cycles_ = cycles;
  }
  // first cycle in which the beat now taking its handshake was valid
  uint64_t beat_presented() const { return w_valid_since_; }

  unsigned reads_outstanding() const { return unsigned(reads_.size()); }
  unsigned writes_outstanding() const { return writes_open_; }
  uint64_t read_bursts() const { return read_bursts_; }
  uint64_t write_bursts() const { return write_bursts_; }
  uint64_t write_beats() const { return write_beats_; }
  uint64_t last_request_cycle() const { return last_request_; }

 private:
  struct ReadBurst {
    uint64_t addr;
    unsigned beats;
    unsigned sent;
    uint64_t accepted;
  };
  struct WriteBurst {
    uint64_t addr;
    unsigned beats;
    unsigned received;
    uint64_t accepted;
    uint8_t resp;
  };
  struct WriteResponse {
    uint64_t addr;
    uint64_t due;
    uint8_t resp;
  };

  void violation(uint64_t cycle, const std::string& text);
  void check_burst(uint64_t cycle, const char* channel, uint64_t addr, uint8_t len, uint8_t size, uint8_t burst,
                   uint8_t id, uint8_t cache, uint8_t prot);
  bool stall(double probability);

  std::mt19937_64 rng_;
  std::deque<ReadBurst> reads_;
  std::deque<WriteBurst> writes_;
  std::deque<WriteResponse> responses_;
  unsigned writes_open_ = 0;
  uint64_t read_bursts_ = 0;
  uint64_t write_bursts_ = 0;
  uint64_t write_beats_ = 0;
  uint64_t last_request_ = 0;

  AxiRequest previous_;
  bool ar_waiting_ = false;
  bool aw_waiting_ = false;
  bool w_waiting_ = false;
  bool r_held_ = false;
  bool b_held_ = false;
  bool aw_valid_before_ = false;
  uint64_t aw_valid_since_ = 0;
  bool w_valid_before_ = false;
  uint64_t w_valid_since_ = 0;
  uint64_t w_hold_from_ = 0;
  unsigned w_hold_cycles_ = 0;
  uint64_t since_reset_ = 0;
};

}  // namespace rpk
