#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <vector>

#include <openssl/bn.h>

#include "Vrpk_top.h"
#include "Vrpk_top___024root.h"
#include "verilated.h"

namespace {

constexpr int kLatency = 20;
constexpr uint64_t kWinBase = 0x100000;
constexpr uint64_t kWinLimit = 0x200000;
constexpr uint64_t kRingBase = 0x100000;
constexpr uint64_t kMsg = 0x101000;
constexpr uint64_t kKey = 0x102000;
constexpr uint64_t kDst = 0x103000;
constexpr int kStateIdle = 0;

struct Burst {
  uint64_t addr;
  int beats;
  uint64_t due;
};

struct Bench {
  std::unique_ptr<Vrpk_top> top;
  std::map<uint64_t, uint8_t> mem;
  std::deque<Burst> reads;
  std::deque<Burst> writes;
  std::deque<uint64_t> bresp_due;
  uint64_t cycle = 0;
  int read_beat = 0;
  int write_beat = 0;
  uint64_t entropy = 0x0123456789abcdefull;
  std::map<uint64_t, uint64_t> ar_cycle;
  std::map<uint64_t, uint64_t> aw_first_valid;
  int failures = 0;

  Bench() : top(new Vrpk_top) {}

  uint8_t peek(uint64_t a) {
    auto it = mem.find(a);
    return it == mem.end() ? 0 : it->second;
  }

  void step() {
    top->clk = 0;
    top->eval();

    // memory drives its outputs from its own state only
    top->m_axi_arready = 1;
    top->m_axi_awready = 1;
    top->m_axi_wready = !writes.empty();
    bool r_ok = !reads.empty() && reads.front().due <= cycle;
    top->m_axi_rvalid = r_ok;
    top->m_axi_rresp = 0;
    top->m_axi_rid = 0;
    if (r_ok) {
      uint64_t base = reads.front().addr + 16 * read_beat;
      for (int w = 0; w < 4; ++w) {
        uint32_t v = 0;
        for (int b = 0; b < 4; ++b) v |= uint32_t(peek(base + 4 * w + b)) << (8 * b);
        top->m_axi_rdata[w] = v;
      }
      top->m_axi_rlast = read_beat == reads.front().beats - 1;
    } else {
      top->m_axi_rlast = 0;
    }
    bool b_ok = !bresp_due.empty() && bresp_due.front() <= cycle;
    top->m_axi_bvalid = b_ok;
    top->m_axi_bresp = 0;
    top->m_axi_bid = 0;
    top->s_entropy_valid = 1;
    top->s_entropy_data = entropy;
    top->eval();

    // handshakes of this cycle
    if (top->m_axi_awvalid && !aw_first_valid.count(top->m_axi_awaddr))
      aw_first_valid[top->m_axi_awaddr] = cycle;
    if (top->m_axi_arvalid && top->m_axi_arready) {
      reads.push_back({top->m_axi_araddr, int(top->m_axi_arlen) + 1, cycle + kLatency});
      if (!ar_cycle.count(top->m_axi_araddr)) ar_cycle[top->m_axi_araddr] = cycle;
    }
    if (r_ok && top->m_axi_rready) {
      if (++read_beat == reads.front().beats) {
        reads.pop_front();
        read_beat = 0;
      }
    }
    bool w_fire = top->m_axi_wvalid && top->m_axi_wready;
    if (top->m_axi_awvalid && top->m_axi_awready)
      writes.push_back({top->m_axi_awaddr, int(top->m_axi_awlen) + 1, 0});
    if (w_fire && std::getenv("TOPSMOKE_TRACE")) {
      std::printf("cycle %llu W beat %d addr 0x%llx strb %04x data %08x%08x%08x%08x last %d\n",
                  (unsigned long long)cycle, write_beat, (unsigned long long)writes.front().addr,
                  unsigned(top->m_axi_wstrb), top->m_axi_wdata[3], top->m_axi_wdata[2],
                  top->m_axi_wdata[1], top->m_axi_wdata[0], int(top->m_axi_wlast));
    }
    if (top->m_axi_bvalid && top->m_axi_bready && std::getenv("TOPSMOKE_TRACE"))
      std::printf("cycle %llu B\n", (unsigned long long)cycle);
    if (top->m_axi_awvalid && top->m_axi_awready && std::getenv("TOPSMOKE_TRACE"))
      std::printf("cycle %llu AW addr 0x%llx len %d\n", (unsigned long long)cycle,
                  (unsigned long long)top->m_axi_awaddr, int(top->m_axi_awlen));
    if (w_fire) {
      uint64_t base = writes.front().addr + 16 * write_beat;
      for (int b = 0; b < 16; ++b)
        if ((top->m_axi_wstrb >> b) & 1) mem[base + b] = (top->m_axi_wdata[b / 4] >> (8 * (b % 4))) & 0xff;
      if (top->m_axi_wlast != (write_beat == writes.front().beats - 1)) {
        std::printf("FAIL wlast on beat %d of burst at 0x%llx\n", write_beat,
                    (unsigned long long)writes.front().addr);
        ++failures;
      }
      if (++write_beat == writes.front().beats) {
        writes.pop_front();
        write_beat = 0;
        bresp_due.push_back(cycle + kLatency);
      }
    }
    if (b_ok && top->m_axi_bready) bresp_due.pop_front();
    if (top->s_entropy_ready) entropy = entropy * 6364136223846793005ull + 1442695040888963407ull;

    top->clk = 1;
    top->eval();
    ++cycle;
  }

  uint32_t lite_write(uint16_t addr, uint32_t data) {
    top->s_axil_awaddr = addr;
    top->s_axil_awvalid = 1;
    top->s_axil_wdata = data;
    top->s_axil_wstrb = 0xf;
    top->s_axil_wvalid = 1;
    top->s_axil_bready = 1;
    bool aw = false, w = false;
    for (int i = 0; i < 100; ++i) {
      top->clk = 0;
      top->eval();
      bool aw_fire = !aw && top->s_axil_awready;
      bool w_fire = !w && top->s_axil_wready;
      bool b_fire = top->s_axil_bvalid;
      uint32_t resp = top->s_axil_bresp;
      step();
      aw |= aw_fire;
      w |= w_fire;
      if (aw) top->s_axil_awvalid = 0;
      if (w) top->s_axil_wvalid = 0;
      if (b_fire) {
        top->s_axil_bready = 0;
        return resp;
      }
    }
    std::printf("FAIL register write 0x%x timed out\n", addr);
    ++failures;
    return 3;
  }

  uint32_t lite_read(uint16_t addr) {
    top->s_axil_araddr = addr;
    top->s_axil_arvalid = 1;
    top->s_axil_rready = 1;
    bool ar = false;
    for (int i = 0; i < 100; ++i) {
      top->clk = 0;
      top->eval();
      bool ar_fire = !ar && top->s_axil_arready;
      bool r_fire = top->s_axil_rvalid;
      uint32_t data = top->s_axil_rdata;
      step();
      ar |= ar_fire;
      if (ar) top->s_axil_arvalid = 0;
      if (r_fire) {
        top->s_axil_rready = 0;
        return data;
      }
    }
    std::printf("FAIL register read 0x%x timed out\n", addr);
    ++failures;
    return 0;
  }

  void put_be(uint64_t addr, const BIGNUM* v, int bytes) {
    std::vector<uint8_t> buf(bytes);
    BN_bn2binpad(v, buf.data(), bytes);
    for (int i = 0; i < bytes; ++i) mem[addr + i] = buf[i];
  }

  void put_le(uint64_t addr, uint64_t v, int bytes) {
    for (int i = 0; i < bytes; ++i) mem[addr + i] = (v >> (8 * i)) & 0xff;
  }

  uint64_t get_le(uint64_t addr, int bytes) {
    uint64_t v = 0;
    for (int i = 0; i < bytes; ++i) v |= uint64_t(peek(addr + i)) << (8 * i);
    return v;
  }

  // the bus resets with the instance, so nothing in flight survives
  void reset() {
    reads.clear();
    writes.clear();
    bresp_due.clear();
    read_beat = 0;
    write_beat = 0;
    ar_cycle.clear();
    aw_first_valid.clear();
    top->rst_n = 0;
    for (int i = 0; i < 4; ++i) step();
    top->rst_n = 1;
  }

  void check(bool ok, const char* what) {
    std::printf("%s %s\n", ok ? "PASS" : "FAIL", what);
    if (!ok) ++failures;
  }
};


using Inject = void (*)(Vrpk_top___024root*);

enum When { kNever, kValidator, kSequencer, kEcc, kDrain };

struct Case {
  const char* name;
  Inject inject;
  When when;
  int delay;  // cycles into the unit's run, or after the first destination address
  bool ecc;   // an ECDH P-256 job in place of the RSA_PUBLIC one
  int cause;  // expected alarm cause
};

bool unit_running(Vrpk_top___024root* r, When when) {
  if (when == kValidator) return r->rpk_top__DOT__u_validator__DOT__state_reg != kStateIdle;
  if (when == kEcc) return r->rpk_top__DOT__u_ecc__DOT__u_seq__DOT__state_reg != kStateIdle;
  return r->rpk_top__DOT__u_expseq__DOT__state_reg != kStateIdle;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench tb;
  const int l = 1;
  const int vec = 64 * l;
  const uint16_t ring = 0x100;

  BN_CTX* ctx = BN_CTX_new();
  BIGNUM* n = BN_new();
  BIGNUM* msg = BN_new();
  BIGNUM* e = BN_new();
  BIGNUM* expect = BN_new();
  BIGNUM* got = BN_new();
  BN_set_word(e, 65537);
  BN_rand(n, 512 * l, BN_RAND_TOP_ONE, BN_RAND_BOTTOM_ODD);
  BN_rand_range(msg, n);
  BN_mod_exp(expect, msg, e, n, ctx);
  tb.put_be(kMsg, msg, vec);
  tb.put_be(kKey, n, vec);
  tb.put_be(kKey + vec, e, 16);

  // every input defined before the first reset
  tb.top->s_axil_awaddr = 0;
  tb.top->s_axil_awprot = 0;
  tb.top->s_axil_awvalid = 0;
  tb.top->s_axil_wdata = 0;
  tb.top->s_axil_wstrb = 0;
  tb.top->s_axil_wvalid = 0;
  tb.top->s_axil_bready = 0;
  tb.top->s_axil_araddr = 0;
  tb.top->s_axil_arprot = 0;
  tb.top->s_axil_arvalid = 0;
  tb.top->s_axil_rready = 0;
  tb.top->s_key_valid = 0;
  tb.top->s_key_slot = 0;
  tb.top->s_key_data = 0;
  tb.top->s_key_last = 0;

  // state registers flipped against their complement while a unit runs or a result drains;
  // each case starts from reset, because the alarm holds until reset
  const Case cases[] = {
      {"validator state pair", [](Vrpk_top___024root* r) {
         r->rpk_top__DOT__u_validator__DOT__state_n_reg ^= 1;
       }, kValidator, 3, false, 0x01},
      {"sequencer state pair early", [](Vrpk_top___024root* r) {
         r->rpk_top__DOT__u_expseq__DOT__state_n_reg ^= 1;
       }, kSequencer, 40, false, 0x01},
      {"sequencer state pair late", [](Vrpk_top___024root* r) {
         r->rpk_top__DOT__u_expseq__DOT__state_n_reg ^= 2;
       }, kSequencer, 1500, false, 0x01},
      // The gate pair then leaves the sequencer as no code, which its checker refuses at done,
      // so this case runs without assertions.
      {"sequencer gate pair", [](Vrpk_top___024root* r) {
         r->rpk_top__DOT__u_expseq__DOT__job_clean_reg ^= 1;
       }, kSequencer, 40, false, 0x05},
      {"descriptor state pair while the result drains", [](Vrpk_top___024root* r) {
         r->rpk_top__DOT__u_desc__DOT__state_n_reg ^= 4;
       }, kDrain, 6, false, 0x01},
      {"ecc sequencer state pair inside the ladder", [](Vrpk_top___024root* r) {
         r->rpk_top__DOT__u_ecc__DOT__u_seq__DOT__state_n_reg ^= 1;
       }, kEcc, 20000, true, 0x01},
      {"no fault", nullptr, kNever, 0, false, 0x00},
  };
  // +gate runs the gate pair case alone, the default run every other case
  bool gate_run = false;
  for (int i = 1; i < argc; ++i)
    if (std::strcmp(argv[i], "+gate") == 0) gate_run = true;
  int ran = 0;
  for (const Case& c : cases) {
    if ((c.cause == 0x05) != gate_run) continue;
    ++ran;
    std::printf("%s:\n", c.name);
    Verilated::assertOn(c.cause != 0x05);
    tb.reset();
    uint64_t d = kRingBase;
    tb.put_le(d + 0, c.ecc ? 0x12 : 0x01, 1);
    tb.put_le(d + 1, c.ecc ? 1 : l, 1);
    tb.put_le(d + 2, c.ecc ? 0x03 : 0x02, 1);
    tb.put_le(d + 4, 0xfa010000u, 4);
    tb.put_le(d + 8, kKey, 8);
    tb.put_le(d + 16, kMsg, 8);
    tb.put_le(d + 24, kKey, 8);
    tb.put_le(d + 40, kDst, 8);
    for (int i = 0; i < 16; ++i) tb.mem[d + 48 + i] = 0xee;
    for (int i = 0; i < vec; ++i) tb.mem[kDst + i] = 0xa5;

    uint32_t status = 0;
    for (int i = 0; i < 3000 && !(status & 1); ++i) status = tb.lite_read(0x00c);
    tb.check(status & 1, "zeroization completes");
    tb.check(!tb.top->alarm && tb.top->alarm_cause == 0, "no alarm after reset");
    tb.check(tb.lite_write(ring + 0x00, uint32_t(kRingBase)) == 0, "BASE_LO written");
    tb.check(tb.lite_write(ring + 0x08, 3) == 0, "SIZE written");
    tb.check(tb.lite_write(ring + 0x18, uint32_t(kWinBase)) == 0, "WIN_BASE_LO written");
    tb.check(tb.lite_write(ring + 0x20, uint32_t(kWinLimit)) == 0, "WIN_LIMIT_LO written");
    tb.check(tb.lite_write(ring + 0x2c, 1) == 0, "ring enable accepted");
    tb.check(tb.lite_write(ring + 0x0c, 1) == 0, "doorbell accepted");

    bool injected = false;
    int running = 0;
    uint32_t tail = 0;
    for (int i = 0; i < 200000 && tail < 1; ++i) {
      tb.step();
      if (c.inject && !injected) {
        if (c.when == kDrain) {
          running = tb.aw_first_valid.count(kDst) ? running + 1 : 0;
        } else {
          running = unit_running(tb.top->rootp, c.when) ? running + 1 : 0;
        }
        if (running == c.delay) {
          c.inject(tb.top->rootp);
          injected = true;
        }
      }
      if ((i & 63) == 0) tail = tb.lite_read(ring + 0x14);
    }
    tb.check(tail == 1, "job completes, no hang");
    if (c.inject) tb.check(injected, "state register flipped at its point");

    uint64_t rec = tb.get_le(d + 48, 8);
    unsigned code = (rec >> 8) & 0xff;
    unsigned want = c.inject ? 0x13 : 0x00;
    std::printf("record: %016llx, code 0x%02x, expected 0x%02x\n", (unsigned long long)rec, code, want);
    tb.check((rec & 0xff) == 1 && code == want && ((rec >> 16) & 0xffff) == 0 &&
                 (rec >> 32) == 0xfa010000u && tb.get_le(d + 56, 8) == 0,
             "record fields");
    std::vector<uint8_t> out(vec);
    for (int i = 0; i < vec; ++i) out[i] = tb.peek(kDst + i);
    if (c.inject) {
      // an ECDH P-256 destination is 32 bytes, and the bytes after it stay as they were
      bool zero = true;
      for (int i = 0; i < vec; ++i) zero &= (c.ecc && i >= 32) ? out[i] == 0xa5 : out[i] == 0;
      if (!zero) {
        std::printf("destination:");
        for (int i = 0; i < vec; ++i) std::printf(" %02x", out[i]);
        std::printf("\n");
      }
      tb.check(zero, "destination rewritten with zeros");
      char what[64];
      std::snprintf(what, sizeof what, "alarm raised with cause 0x%02x", c.cause);
      tb.check(tb.top->alarm && tb.top->alarm_cause == c.cause, what);
      tb.check(tb.lite_read(0x080 + 4 * 0x13) == 1, "ERRCNT[FAULT] counts the job");

      // dispatch stays stopped and the alarm holds
      size_t reads_seen = tb.ar_cycle.size();
      tb.check(tb.lite_write(ring + 0x0c, 1) == 0, "second doorbell accepted");
      for (int i = 0; i < 4000; ++i) tb.step();
      tb.check(tb.ar_cycle.size() == reads_seen, "no descriptor fetched after the alarm");
      tb.check(tb.lite_read(ring + 0x14) == 1, "TAIL holds after the alarm");
      tb.check(tb.top->alarm && tb.top->alarm_cause == c.cause, "alarm and cause held until reset");
    } else {
      BN_bin2bn(out.data(), vec, got);
      tb.check(BN_cmp(got, expect) == 0, "result equals m^e mod N");
      tb.check(!tb.top->alarm, "no alarm");
      tb.check(tb.lite_read(0x080) == 1, "ERRCNT[0] counts the clean job");
    }
  }

  BN_free(got);
  BN_free(expect);
  BN_free(e);
  BN_free(msg);
  BN_free(n);
  BN_CTX_free(ctx);
  tb.check(ran > 0, "cases run");
  tb.top->final();
  std::printf("%s: %d failures\n", tb.failures ? "FAILED" : "PASSED", tb.failures);
  return tb.failures ? 1 : 0;
}
