#include "axi_memory.h"

#include <cstdio>
#include <cstring>

namespace rpk {

void AxiMemory::configure(const AxiMemoryConfig& cfg) {
  config = cfg;
  if (config.read_latency < 1) config.read_latency = 1;
  if (config.write_latency < 1) config.write_latency = 1;
  if (config.read_latency > kMaxLatency) config.read_latency = kMaxLatency;
  if (config.write_latency > kMaxLatency) config.write_latency = kMaxLatency;
  rng_.seed(cfg.seed);
}

void AxiMemory::reset() {
  reads_.clear();
  writes_.clear();
  responses_.clear();
  writes_open_ = 0;
  ar_waiting_ = aw_waiting_ = w_waiting_ = false;
  r_held_ = b_held_ = false;
  aw_valid_before_ = false;
  w_valid_before_ = false;
}

bool AxiMemory::stall(double probability) {
  if (probability <= 0) return false;
  return std::uniform_real_distribution<double>(0, 1)(rng_) < probability;
}

void AxiMemory::violation(uint64_t cycle, const std::string& text) {
  char prefix[48];
  snprintf(prefix, sizeof prefix, "axi cycle %llu: ", (unsigned long long)cycle);
  if (on_violation) on_violation(prefix + text);
}

void AxiMemory::drive(AxiResponse& out, uint64_t cycle) {
  out.arready = !stall(config.ar_stall);
  out.awready = !stall(config.aw_stall);
  out.wready = !stall(config.w_stall);
  if (cycle >= w_hold_from_ && cycle - w_hold_from_ < w_hold_cycles_) out.wready = false;

  out.rvalid = false;
  out.rlast = false;
  out.rresp = kRespOkay;
  out.rid = 0;
  std::memset(out.rdata, 0, sizeof out.rdata);
  // a response once presented stays until it is taken
  if (!reads_.empty()) {
    const ReadBurst& burst = reads_.front();
    if (cycle >= burst.accepted + config.read_latency && (r_held_ || !stall(config.r_stall))) {
      uint64_t addr = burst.addr + uint64_t(burst.sent) * kBeatBytes;
      out.rvalid = true;
      out.rlast = burst.sent + 1 == burst.beats;
      auto fault = faults.read.find(addr);
      if (fault != faults.read.end()) {
        out.rresp = fault->second;
        std::memset(out.rdata, kPoison, sizeof out.rdata);
      } else {
        SparseMemory::Beat beat = memory.read_beat(addr);
        std::memcpy(out.rdata, beat.data(), kBeatBytes);
      }
    }
  }

  out.bvalid = false;
  out.bresp = kRespOkay;
  out.bid = 0;
  if (!responses_.empty() && cycle >= responses_.front().due && (b_held_ || !stall(config.b_stall))) {
    out.bvalid = true;
    out.bresp = responses_.front().resp;
  }
}

void AxiMemory::check_burst(uint64_t cycle, const char* channel, uint64_t addr, uint8_t len, uint8_t size,
                            uint8_t burst, uint8_t id, uint8_t cache, uint8_t prot) {
  char text[160];
  unsigned beats = unsigned(len) + 1;
  auto report = [&](const char* what) {
    snprintf(text, sizeof text, "%s addr 0x%llx len %u: %s", channel, (unsigned long long)addr, len, what);
    violation(cycle, text);
  };
  if (burst != 1) report("burst type is not INCR");
  if (size != 4) report("size is not 16 bytes");
  if (beats > kMaxBeats) report("more than 16 beats");
  if (addr % kBeatBytes) report("address not 16-byte aligned");
  if ((addr & 0xfff) + uint64_t(beats) * kBeatBytes > 0x1000) report("burst crosses a 4 KiB boundary");
  if (addr + uint64_t(beats) * kBeatBytes > kAddrLimit) report("burst above 2^48");
  if (id != 0) report("id is not 0");
  if (cache != 0) report("cache is not 0");
  if (prot != 0) report("prot is not 0");
}

void AxiMemory::sample(const AxiRequest& in, const AxiResponse& out, uint64_t cycle, bool in_reset) {
  if (in_reset) {
    reset();
    previous_ = in;
    since_reset_ = 0;
    return;
  }
  since_reset_++;

  // payloads held while valid waits for ready
  if (ar_waiting_ && (!in.arvalid || in.araddr != previous_.araddr || in.arlen != previous_.arlen))
    violation(cycle, "AR changed or dropped before its handshake");
  if (aw_waiting_ && (!in.awvalid || in.awaddr != previous_.awaddr || in.awlen != previous_.awlen))
    violation(cycle, "AW changed or dropped before its handshake");
  if (w_waiting_ && (!in.wvalid || in.wstrb != previous_.wstrb || in.wlast != previous_.wlast ||
                     std::memcmp(in.wdata, previous_.wdata, sizeof in.wdata)))
    violation(cycle, "W changed or dropped before its handshake");
  r_held_ = out.rvalid && !in.rready;
  b_held_ = out.bvalid && !in.bready;
  ar_waiting_ = in.arvalid && !out.arready;
  aw_waiting_ = in.awvalid && !out.awready;
  w_waiting_ = in.wvalid && !out.wready;
  previous_ = in;

  if (in.awvalid && !aw_valid_before_) aw_valid_since_ = cycle;
  aw_valid_before_ = in.awvalid && !out.awready;
  if (in.wvalid && !w_valid_before_) w_valid_since_ = cycle;
  w_valid_before_ = in.wvalid && !out.wready;
  if (in.arvalid || in.awvalid || in.wvalid) last_request_ = cycle;

  if (!in.bready && (out.bvalid || since_reset_ > 2)) violation(cycle, "bready low outside reset");

  // read address
  if (in.arvalid && out.arready) {
    check_burst(cycle, "AR", in.araddr, in.arlen, in.arsize, in.arburst, in.arid, in.arcache, in.arprot);
    reads_.push_back({in.araddr, unsigned(in.arlen) + 1, 0, cycle});
    read_bursts_++;
    if (reads_.size() > kMaxOutstanding) violation(cycle, "more than eight reads outstanding");
    if (on_read_addr) on_read_addr(cycle, in.araddr, unsigned(in.arlen) + 1);
  }

  // read data
  if (out.rvalid && in.rready) {
    ReadBurst& burst = reads_.front();
    if (++burst.sent == burst.beats) reads_.pop_front();
  }

  // write address
  if (in.awvalid && out.awready) {
    check_burst(cycle, "AW", in.awaddr, in.awlen, in.awsize, in.awburst, in.awid, in.awcache, in.awprot);
    uint8_t resp = kRespOkay;
    for (unsigned i = 0; i <= in.awlen; i++) {
      auto fault = faults.write.find(in.awaddr + uint64_t(i) * kBeatBytes);
      if (fault != faults.write.end()) resp = fault->second;
    }
    writes_.push_back({in.awaddr, unsigned(in.awlen) + 1, 0, cycle, resp});
    writes_open_++;
    write_bursts_++;
    if (writes_open_ > kMaxOutstanding) violation(cycle, "more than eight writes outstanding");
    if (on_write_addr) on_write_addr(cycle, aw_valid_since_, in.awaddr, unsigned(in.awlen) + 1);
  }

  // write data, whose address must already be out
  bool burst_open = !writes_.empty() && writes_.front().received < writes_.front().beats;
  if (in.wvalid && !burst_open && !in.awvalid) violation(cycle, "write data ahead of its address");
  if (in.wvalid && out.wready) {
    if (!burst_open) {
      violation(cycle, "write beat with no burst open, dropped");
    } else {
      WriteBurst& burst = writes_.front();
      uint64_t addr = burst.addr + uint64_t(burst.received) * kBeatBytes;
      bool last = burst.received + 1 == burst.beats;
      if (in.wlast != last) violation(cycle, "wlast does not match the burst length");
      if (burst.resp == kRespOkay) memory.write_beat(addr, in.wdata, in.wstrb);
      write_beats_++;
      if (on_write_beat) on_write_beat(cycle, addr, in.wdata, in.wstrb);
      if (++burst.received == burst.beats) {
        uint64_t due = std::max<uint64_t>(burst.accepted + config.write_latency, cycle + 1);
        responses_.push_back({burst.addr, due, burst.resp});
        writes_.pop_front();
      }
    }
  }

  // write response
  if (out.bvalid && in.bready) {
    WriteResponse response = responses_.front();
    responses_.pop_front();
    writes_open_--;
    if (on_write_resp) on_write_resp(cycle, response.addr, response.resp);
  }
}

}  // namespace rpk
