#include "axil_master.h"

#include <cstdio>

namespace rpk {

unsigned AxilMaster::delay() { return random_delays ? unsigned(rng_() % 4) : 0; }

bool AxilMaster::hold() { return random_delays && (rng_() % 3 == 0); }

void AxilMaster::violation(uint64_t cycle, const std::string& text) {
  char prefix[48];
  snprintf(prefix, sizeof prefix, "axil cycle %llu: ", (unsigned long long)cycle);
  if (on_violation) on_violation(prefix + text);
}

void AxilMaster::start_write(uint16_t addr, uint32_t data, uint8_t strobe) {
  write_ = Write{};
  write_.active = true;
  write_.addr = addr;
  write_.data = data;
  write_.strobe = strobe;
  write_.aw_delay = delay();
  write_.w_delay = delay();
}

void AxilMaster::start_read(uint16_t addr) {
  read_ = Read{};
  read_.active = true;
  read_.addr = addr;
  read_.ar_delay = delay();
}

void AxilMaster::start_both(uint16_t write_addr, uint32_t data, uint16_t read_addr) {
  start_write(write_addr, data);
  start_read(read_addr);
}

void AxilMaster::reset() {
  write_ = Write{};
  read_ = Read{};
  b_waiting_ = r_waiting_ = false;
}

void AxilMaster::drive(AxilRequest& out) {
  out.awvalid = write_.active && !write_.aw_done && write_.age >= write_.aw_delay;
  out.awaddr = write_.addr;
  out.wvalid = write_.active && !write_.w_done && write_.age >= write_.w_delay;
  out.wdata = write_.data;
  out.wstrb = write_.strobe;
  out.arvalid = read_.active && !read_.ar_done && read_.age >= read_.ar_delay;
  out.araddr = read_.addr;
  bready_ = !hold();
  rready_ = !hold();
  out.bready = bready_;
  out.rready = rready_;
}

void AxilMaster::sample(const AxilRequest& in, const AxilResponse& out, uint64_t cycle, bool in_reset) {
  if (in_reset) {
    reset();
    previous_ = out;
    return;
  }

  if (b_waiting_ && (!out.bvalid || out.bresp != previous_.bresp)) violation(cycle, "B changed before bready");
  if (r_waiting_ && (!out.rvalid || out.rdata != previous_.rdata || out.rresp != previous_.rresp))
    violation(cycle, "R changed before rready");
  b_waiting_ = out.bvalid && !in.bready;
  r_waiting_ = out.rvalid && !in.rready;
  previous_ = out;

  if (out.bvalid) {
    if (!write_.active || !write_.aw_done || !write_.w_done) {
      violation(cycle, "write response without a complete write");
    } else if (in.bready) {
      write_resp = out.bresp;
      write_done_cycle = cycle;
      write_.active = false;
    }
  }
  if (out.rvalid) {
    if (!read_.active || !read_.ar_done) {
      violation(cycle, "read data without a read");
    } else if (in.rready) {
      read_resp = out.rresp;
      read_data = out.rdata;
      read_done_cycle = cycle;
      read_.active = false;
      if (on_read_data) on_read_data(cycle, read_.addr, out.rdata, out.rresp);
    }
  }
  // responses above only count requests from earlier cycles
  if (write_.active) {
    if (in.awvalid && out.awready) {
      write_.aw_done = true;
      write_accept_cycle = cycle;
    }
    if (in.wvalid && out.wready) write_.w_done = true;
  }
  if (read_.active && in.arvalid && out.arready) {
    read_.ar_done = true;
    read_accept_cycle = cycle;
  }

  if (write_.active) write_.age++;
  if (read_.active) read_.age++;
}

}  // namespace rpk
