#pragma once

#include <cstdint>
#include <functional>
#include <random>
#include <string>

#include "bus_pins.h"

namespace rpk {

// AXI4-Lite driver for one access at a time, with a checker of the slave's side
class AxilMaster {
 public:
  bool random_delays = false;

  std::function<void(const std::string&)> on_violation;
  std::function<void(uint64_t cycle, uint16_t addr, uint32_t data, uint8_t resp)> on_read_data;

  void seed(uint64_t value) { rng_.seed(value); }
  void start_write(uint16_t addr, uint32_t data, uint8_t strobe = 0xf);
  void start_read(uint16_t addr);
  void start_both(uint16_t write_addr, uint32_t data, uint16_t read_addr);
  bool busy() const { return write_.active || read_.active; }
  void reset();

  void drive(AxilRequest& out);
  void sample(const AxilRequest& in, const AxilResponse& out, uint64_t cycle, bool in_reset);

  uint8_t write_resp = 0;
  uint8_t read_resp = 0;
  uint32_t read_data = 0;
  uint64_t read_accept_cycle = 0;
  uint64_t write_accept_cycle = 0;
  uint64_t read_done_cycle = 0;
  uint64_t write_done_cycle = 0;

 private:
  struct Write {
    bool active = false;
    uint16_t addr = 0;
    uint32_t data = 0;
    uint8_t strobe = 0;
    unsigned age = 0;
    unsigned aw_delay = 0;
    unsigned w_delay = 0;
    bool aw_done = false;
    bool w_done = false;
  };
  struct Read {
    bool active = false;
    uint16_t addr = 0;
    unsigned age = 0;
    unsigned ar_delay = 0;
    bool ar_done = false;
  };

  unsigned delay();
  bool hold();
  void violation(uint64_t cycle, const std::string& text);

  std::mt19937_64 rng_{1};
  Write write_;
  Read read_;
  bool bready_ = false;
  bool rready_ = false;
  bool b_waiting_ = false;
  bool r_waiting_ = false;
  AxilResponse previous_;
};

}  // namespace rpk
