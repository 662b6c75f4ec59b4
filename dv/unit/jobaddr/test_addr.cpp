// Fill and drain lists, T_FILL and T_DRAIN and the cleared layout of every opcode, class and key
// source, against the operand, layout and beat tables of the specification.
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vrpk_job_addr.h"
#include "verilated.h"

namespace {

enum : uint8_t { kPub = 0x01, kCrt = 0x02, kDh = 0x03, kSign = 0x10, kVerify = 0x11, kEcdh = 0x12, kX25519 = 0x13 };

struct Cmd {
  uint64_t addr;
  int bytes;
  int word;
  bool le;
  bool keep;
};

struct Job {
  uint8_t opcode;
  int cls;
  bool inline_key;
  uint64_t keyptr, src0, src1, src2, dst;
};

struct Expect {
  std::vector<Cmd> fill, drain;
  int dst_cmds;
  int t_fill, t_drain, last;
};

int curve_bytes(int c) { return c == 2 ? 48 : c == 3 ? 66 : 32; }
int curve_beats(int c) { return c == 2 ? 3 : c == 3 ? 5 : 2; }

Expect model(const Job& j) {
  Expect e;
  int L = j.cls;
  int v = 64 * L, h = 32 * L;
  int read = 0, write = 0;
  e.dst_cmds = 1;
  e.last = 383;
  if (j.opcode == kPub) {
    e.fill = {{j.src0, v, 0, false, false}, {j.src1, v, 64, false, false}, {j.src1 + v, 16, 128, false, false}};
    e.drain = {{j.dst, v, 320, false, false}};
    read = 8 * L + 1;
    write = 4 * L;
  } else if (j.opcode == kCrt) {
    e.fill = {{j.src0, v, 0, false, false}};
    if (j.inline_key) {
      uint64_t k = j.keyptr;
      const int words[] = {192, 256, 320, 384, 448};
      for (int i = 0; i < 5; i++) e.fill.push_back({k + uint64_t(h) * i, h, words[i], false, false});
      k += 5 * h;
      e.fill.push_back({k, v, 64, false, false});
      e.fill.push_back({k + v, 16, 128, false, false});
      e.fill.push_back({k + v + 16, v, 512, false, false});
      e.fill.push_back({k + 2 * v + 16, v, 576, false, false});
    }
    e.drain = {{j.dst, v, 640, false, false}};
    if (j.inline_key) {
      uint64_t pair = j.keyptr + 224 * L + 16;
      e.drain.push_back({pair, v, 704, false, true});
      e.drain.push_back({pair + v, v, 768, false, true});
    }
    read = 26 * L + 1;
    write = 12 * L;
    e.last = 2047;
  } else if (j.opcode == kDh) {
    e.fill = {{j.src0, v, 0, false, false},
              {j.keyptr, v, 64, false, false},
              {j.keyptr + v, v, 128, false, false},
              {j.keyptr + 2 * v, v, 512, false, false},
              {j.keyptr + 3 * v, v, 576, false, false}};
    uint64_t pair = j.keyptr + 128 * L;
    e.drain = {{j.dst, v, 640, false, false}, {pair, v, 704, false, true}, {pair + v, v, 768, false, true}};
    read = 20 * L;
    write = 12 * L;
    e.last = 2047;
  } else {
    int c = j.cls, f = curve_bytes(c), fb = curve_beats(c);
    uint64_t s = 16 * fb;
    bool le = j.opcode == kX25519;
    if (j.opcode == kEcdh) {
      e.fill = {{j.src0, f, 0, false, false}, {j.src0 + s, f, 16, false, false}};
      if (j.inline_key) e.fill.push_back({j.keyptr, f, 96, false, false});
      e.drain = {{j.dst, f, 112, false, false}};
      read = 3 * fb;
      write = fb;
    } else if (j.opcode == kX25519) {
      e.fill = {{j.src0, 32, 0, true, false}};
      if (j.inline_key) e.fill.push_back({j.keyptr, 32, 96, true, false});
      e.drain = {{j.dst, 32, 112, true, false}};
      read = 4;
      write = 2;
    } else if (j.opcode == kSign) {
      e.fill = {{j.src0, f, 0, false, false}};
      if (j.inline_key) e.fill.push_back({j.keyptr, f, 96, false, false});
      e.drain = {{j.dst, f, 112, false, false}, {j.dst + s, f, 128, false, false}};
      e.dst_cmds = 2;
      read = 2 * fb;
      write = 2 * fb;
    } else {
      e.fill = {{j.src0, f, 0, false, false},
                {j.src1, f, 32, false, false},
                {j.src1 + s, f, 48, false, false},
                {j.src2, f, 64, false, false},
                {j.src2 + s, f, 80, false, false}};
      e.dst_cmds = 0;
      read = 5 * fb;
      write = 0;
    }
    (void)le;
  }
  e.t_fill = 160 + 2 * (read + 4);
  e.t_drain = 96 + 2 * write;
  return e;
}

struct Tb {
  std::unique_ptr<Vrpk_job_addr> dut{new Vrpk_job_addr};
  long checks = 0, errors = 0;

  ~Tb() { dut->final(); }

  void tick() {
    dut->clk = 0;
    dut->eval();
    dut->clk = 1;
    dut->eval();
    dut->claim = 0;
    dut->load = 0;
    dut->fill_take = 0;
    dut->drain_take = 0;
  }

  void expect(bool ok, const std::string& what) {
    checks++;
    if (!ok && errors++ < 20) std::printf("FAIL %s\n", what.c_str());
  }
};

std::string hex(uint64_t v) {
  char b[24];
  std::snprintf(b, sizeof b, "0x%llx", static_cast<unsigned long long>(v));
  return b;
}

void run(Tb& tb, const Job& j, int slot) {
  Expect e = model(j);
  std::string tag = "opcode " + hex(j.opcode) + " class " + std::to_string(j.cls) +
                    (j.inline_key ? " inline" : " slot") + " in job slot " + std::to_string(slot);
  auto& d = *tb.dut;
  // the descriptor unit holds the fields from the cycle before the load
  d.load_opcode = j.opcode;
  d.load_class = j.cls;
  d.load_inline = j.inline_key;
  d.load_keyptr = j.keyptr;
  d.load_src0 = j.src0;
  d.load_src1 = j.src1;
  d.load_src2 = j.src2;
  d.load_dst = j.dst;
  d.claim = 1;
  d.claim_slot = slot;
  d.claim_addr = 0x7000000;
  tb.tick();
  d.load = 1;
  d.load_slot = slot;
  tb.tick();
  // the other slot's job must not disturb this one
  d.load_opcode = 0;
  d.load_keyptr = d.load_src0 = d.load_src1 = d.load_src2 = d.load_dst = 0x123450;

  d.fill_slot = slot;
  d.drain_slot = slot;
  d.rec_slot = slot;
  d.drain_zero = 0;
  d.eval();
  int fill_count = (d.fill_count >> (4 * slot)) & 0xf;
  int drain_count = (d.drain_count >> (4 * slot)) & 0xf;
  int dst_count = (d.drain_dst_count >> (4 * slot)) & 0xf;
  int t_fill = (d.fill_time >> (12 * slot)) & 0xfff;
  int t_drain = (d.drain_time >> (12 * slot)) & 0xfff;
  int last = (d.layout_last >> (11 * slot)) & 0x7ff;
  tb.expect(fill_count == int(e.fill.size()), tag + ": fill commands " + std::to_string(fill_count));
  tb.expect(drain_count == int(e.drain.size()), tag + ": drain commands " + std::to_string(drain_count));
  tb.expect(dst_count == e.dst_cmds, tag + ": destination commands " + std::to_string(dst_count));
  // the record waits RPK_WR_AW_DELAY cycles less than T_DRAIN for the address
  tb.expect(t_fill == e.t_fill, tag + ": T_FILL " + std::to_string(t_fill) + " expected " + std::to_string(e.t_fill));
  tb.expect(t_drain + 2 == e.t_drain,
            tag + ": T_DRAIN " + std::to_string(t_drain + 2) + " expected " + std::to_string(e.t_drain));
  tb.expect(last == e.last, tag + ": cleared to word " + std::to_string(last));
  tb.expect(d.rec_addr == 0x7000000 + 48, tag + ": completion area");

  for (size_t k = 0; k < e.fill.size(); k++) {
    d.fill_step = k;
    d.eval();
    const Cmd& c = e.fill[k];
    std::string at = tag + ": fill " + std::to_string(k);
    tb.expect(d.fill_addr == c.addr, at + " address " + hex(d.fill_addr) + " expected " + hex(c.addr));
    tb.expect(d.fill_bytes == c.bytes, at + " bytes " + std::to_string(d.fill_bytes));
    tb.expect(d.fill_word == c.word, at + " word " + std::to_string(d.fill_word));
    tb.expect(d.fill_le == c.le, at + " byte order");
    d.fill_take = 1;
    tb.tick();
  }
  for (size_t k = 0; k < e.drain.size(); k++) {
    d.drain_step = k;
    d.eval();
    const Cmd& c = e.drain[k];
    std::string at = tag + ": drain " + std::to_string(k);
    tb.expect(d.drain_addr == c.addr, at + " address " + hex(d.drain_addr) + " expected " + hex(c.addr));
    tb.expect(d.drain_bytes == c.bytes, at + " bytes " + std::to_string(d.drain_bytes));
    tb.expect(d.drain_word == c.word, at + " word " + std::to_string(d.drain_word));
    tb.expect(d.drain_le == c.le, at + " byte order");
    tb.expect(d.drain_keep == c.keep, at + " keep");
    // a rewrite with zeros keeps no strobe
    d.drain_zero = 1;
    d.eval();
    tb.expect(!d.drain_keep, at + " keep on a rewrite");
    d.drain_zero = 0;
    d.drain_take = 1;
    tb.tick();
  }
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Tb tb;
  std::mt19937_64 rng(0x6a6f6261);
  auto ptr = [&]() { return (rng() & 0xffffffff0ULL) | 0x100000000ULL; };
  auto& d = *tb.dut;
  d.valid = 0;
  d.outputs_live = 0;
  d.head = 0;
  d.older_slot = 0;
  d.claim = d.load = d.fill_take = d.drain_take = 0;
  tb.tick();
  std::vector<Job> jobs;
  for (int L = 1; L <= 8; L++) {
    jobs.push_back({kPub, L, false, 0, 0, 0, 0, 0});
    jobs.push_back({kCrt, L, true, 0, 0, 0, 0, 0});
    jobs.push_back({kCrt, L, false, 0, 0, 0, 0, 0});
    jobs.push_back({kDh, L, true, 0, 0, 0, 0, 0});
  }
  for (int c = 1; c <= 3; c++) {
    for (int inl = 0; inl < 2; inl++) {
      jobs.push_back({kEcdh, c, bool(inl), 0, 0, 0, 0, 0});
      jobs.push_back({kSign, c, bool(inl), 0, 0, 0, 0, 0});
    }
    jobs.push_back({kVerify, c, true, 0, 0, 0, 0, 0});
  }
  jobs.push_back({kX25519, 4, true, 0, 0, 0, 0, 0});
  jobs.push_back({kX25519, 4, false, 0, 0, 0, 0, 0});
  int n = 0;
  for (Job j : jobs) {
    j.keyptr = ptr();
    j.src0 = ptr();
    j.src1 = ptr();
    j.src2 = ptr();
    j.dst = ptr();
    run(tb, j, n & 1);
    n++;
  }
  std::printf("job addr: %d jobs, %ld checks, %ld errors\n", n, tb.checks, tb.errors);
  bool ok = tb.errors == 0 && tb.checks > 0;
  std::printf("%s test-job-addr\n", ok ? "PASS" : "FAIL");
  return ok ? 0 : 1;
}
