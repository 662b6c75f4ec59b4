// One RSA_PUBLIC job, an early failure and ECDH and X25519 jobs through the whole top with a
// simple AXI memory, results from OpenSSL.
#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/evp.h>
#include <openssl/obj_mac.h>

#include "Vrpk_top.h"
#include "verilated.h"

namespace {

constexpr int kLatency = 20;
constexpr uint64_t kWinBase = 0x100000;
constexpr uint64_t kWinLimit = 0x200000;
constexpr uint64_t kRingBase = 0x100000;
constexpr uint64_t kMsg = 0x101000;
constexpr uint64_t kKey = 0x102000;
constexpr uint64_t kDst = 0x103000;
constexpr uint64_t kEccBase = 0x110000;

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

  void check(bool ok, const char* what) {
    std::printf("%s %s\n", ok ? "PASS" : "FAIL", what);
    if (!ok) ++failures;
  }
};

// spec latencies, written from the job timing section
long ceil4(long m) { return (m + 3) / 4; }
long mm_row(long m) { return std::max(2 * ceil4(m), 6L); }
long t_mul(long m) { return m * mm_row(m) + 2 * ceil4(m) + 14 - mm_row(m); }
long t_load(long m) { return m + 4; }
long t_probe(long m) { return m + 6; }
long t_cmp(long m) { return 2 * m + 6; }
long t_r2(long m) { return m * m + 4 * m + 6 + 2 * (t_load(m) + 1) + 7 * (t_mul(m) + 1); }

long rsa_public_span(long l) {
  long m = 8 * l;
  long t_fill = 160 + 2 * (8 * l + 5);
  long t_drain = 96 + 2 * (4 * l);
  long t_val = (t_probe(m) + 1) + (t_cmp(m) + 1) + (t_probe(2) + 1) + 1;
  long t_seq = (64 + 1) + (t_load(m) + 1) + (5 + 1) + (t_r2(m) + 1) + (t_load(m) + 1) +
               18 * (t_mul(m) + 1) + (t_mul(m) + 2 * m + 2 + 1) + 1;
  return t_fill + t_val + t_seq + t_drain;
}

// an ECC job's operands and the result OpenSSL gives for them
struct EccJob {
  int opcode = 0;
  int curve = 0;
  const char* name = "";
  std::vector<uint8_t> src0;
  std::vector<uint8_t> key;
  std::vector<uint8_t> result;
  int code = 0;
};

int field_bytes(int curve) { return curve == 2 ? 48 : curve == 3 ? 66 : 32; }
int span_bytes(int curve) { return 16 * ((field_bytes(curve) + 15) / 16); }

std::vector<uint8_t> be(const BIGNUM* v, int bytes) {
  std::vector<uint8_t> out(bytes);
  BN_bn2binpad(v, out.data(), bytes);
  return out;
}

// ECDH: the peer point x and y one span apart, d below n, the x of d Q; off_curve moves y by one
EccJob ecdh_job(int curve, bool off_curve) {
  static const int nids[] = {0, NID_X9_62_prime256v1, NID_secp384r1, NID_secp521r1};
  EccJob j;
  j.opcode = 0x12;
  j.curve = curve;
  int f = field_bytes(curve), span = span_bytes(curve);
  BN_CTX* ctx = BN_CTX_new();
  EC_GROUP* group = EC_GROUP_new_by_curve_name(nids[curve]);
  const BIGNUM* order = EC_GROUP_get0_order(group);
  BIGNUM* k = BN_new();
  BIGNUM* d = BN_new();
  BIGNUM* x = BN_new();
  BIGNUM* y = BN_new();
  BN_rand_range(k, order);
  BN_rand_range(d, order);
  if (BN_is_zero(k)) BN_one(k);
  if (BN_is_zero(d)) BN_one(d);
  EC_POINT* peer = EC_POINT_new(group);
  EC_POINT* shared = EC_POINT_new(group);
  EC_POINT_mul(group, peer, k, nullptr, nullptr, ctx);
  EC_POINT_mul(group, shared, nullptr, peer, d, ctx);
  EC_POINT_get_affine_coordinates(group, peer, x, y, ctx);
  if (off_curve) BN_add_word(y, 1);
  j.src0.assign(2 * span, 0);
  std::vector<uint8_t> xb = be(x, f), yb = be(y, f);
  std::copy(xb.begin(), xb.end(), j.src0.begin());
  std::copy(yb.begin(), yb.end(), j.src0.begin() + span);
  j.key = be(d, f);
  EC_POINT_get_affine_coordinates(group, shared, x, y, ctx);
  j.result = off_curve ? std::vector<uint8_t>(f, 0) : be(x, f);
  j.code = off_curve ? 0x0b : 0x00;
  j.name = off_curve ? "ECDH off the curve" : "ECDH";
  EC_POINT_free(peer);
  EC_POINT_free(shared);
  BN_free(k);
  BN_free(d);
  BN_free(x);
  BN_free(y);
  EC_GROUP_free(group);
  BN_CTX_free(ctx);
  return j;
}

// X25519 with random k and u, little-endian
EccJob x25519_job() {
  EccJob j;
  j.opcode = 0x13;
  j.curve = 4;
  j.name = "X25519";
  j.src0.resize(32);
  j.key.resize(32);
  for (auto& b : j.src0) b = uint8_t(std::rand());
  for (auto& b : j.key) b = uint8_t(std::rand());
  // the top bit of u is ignored by the engine and masked by OpenSSL
  EVP_PKEY* own = EVP_PKEY_new_raw_private_key(EVP_PKEY_X25519, nullptr, j.key.data(), 32);
  EVP_PKEY* peer = EVP_PKEY_new_raw_public_key(EVP_PKEY_X25519, nullptr, j.src0.data(), 32);
  EVP_PKEY_CTX* ctx = EVP_PKEY_CTX_new(own, nullptr);
  j.result.resize(32);
  size_t length = 32;
  bool ok = ctx && EVP_PKEY_derive_init(ctx) == 1 && EVP_PKEY_derive_set_peer(ctx, peer) == 1 &&
            EVP_PKEY_derive(ctx, j.result.data(), &length) == 1 && length == 32;
  if (!ok) j.result.clear();
  EVP_PKEY_CTX_free(ctx);
  EVP_PKEY_free(own);
  EVP_PKEY_free(peer);
  return j;
}

// T_SEQ of ECDH (curves 1 to 3) and X25519 (curve 4) from the specification's table, keyed by
// opcode and curve; a cell without a number is left out
std::map<std::pair<int, int>, long> spec_t_seq(const char* path) {
  std::map<std::pair<int, int>, long> out;
  FILE* f = std::fopen(path, "r");
  if (!f) return out;
  char buf[512];
  bool table = false;
  while (std::fgets(buf, sizeof buf, f)) {
    std::string line(buf);
    if (line.rfind("Opcode", 0) == 0 && line.find("P-256") != std::string::npos &&
        line.find("Curve25519") != std::string::npos) {
      table = true;
      continue;
    }
    if (!table) continue;
    int opcode = line.rfind("ECDH ", 0) == 0 ? 0x12 : line.rfind("X25519 ", 0) == 0 ? 0x13 : 0;
    if (line.rfind("ECDSA_VERIFY", 0) == 0) break;
    if (!opcode) continue;
    std::vector<std::string> cells;
    std::string cell;
    for (char ch : line.substr(line.find(' '))) {
      if (ch == ' ' || ch == '\n') {
        if (!cell.empty()) cells.push_back(cell);
        cell.clear();
      } else if (ch != ',') {
        cell += ch;
      }
    }
    for (int c = 0; c < 4 && c < int(cells.size()); ++c) {
      char* end = nullptr;
      long v = std::strtol(cells[c].c_str(), &end, 10);
      if (end && *end == 0 && !cells[c].empty()) out[{opcode, c + 1}] = v;
    }
  }
  std::fclose(f);
  return out;
}

// span of an ECC job, T_FILL and T_DRAIN from the beats table and T_VAL = 1
long ecc_span(int opcode, int curve, long t_seq) {
  int f = span_bytes(curve) / 16;
  int reads = opcode == 0x13 ? 4 : 3 * f;
  int writes = opcode == 0x13 ? 2 : f;
  return 160 + 2 * (reads + 4) + 1 + t_seq + 96 + 2 * writes;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench tb;
  const int l = 1;
  const int vec = 64 * l;

  // operands
  BN_CTX* ctx = BN_CTX_new();
  BIGNUM* n = BN_new();
  BIGNUM* msg = BN_new();
  BIGNUM* e = BN_new();
  BIGNUM* expect = BN_new();
  BN_set_word(e, 65537);
  BN_rand(n, 512 * l, BN_RAND_TOP_ONE, BN_RAND_BOTTOM_ODD);
  BN_rand_range(msg, n);
  BN_mod_exp(expect, msg, e, n, ctx);
  if (std::getenv("TOPSMOKE_TRACE")) {
    char* hex = BN_bn2hex(expect);
    std::printf("expect %s\n", hex);
    OPENSSL_free(hex);
  }
  tb.put_be(kMsg, msg, vec);
  tb.put_be(kKey, n, vec);
  tb.put_be(kKey + vec, e, 16);
  for (int i = 0; i < vec; ++i) tb.mem[kDst + i] = 0xa5;

  // descriptor 0: RSA_PUBLIC, IRQ flag; descriptor 1: bad opcode
  uint64_t d0 = kRingBase;
  tb.put_le(d0 + 0, 0x01, 1);
  tb.put_le(d0 + 1, l, 1);
  tb.put_le(d0 + 2, 0x02, 1);
  tb.put_le(d0 + 4, 0xcafe0001u, 4);
  tb.put_le(d0 + 16, kMsg, 8);
  tb.put_le(d0 + 24, kKey, 8);
  tb.put_le(d0 + 40, kDst, 8);
  uint64_t d1 = kRingBase + 64;
  tb.put_le(d1 + 0, 0x7f, 1);
  tb.put_le(d1 + 1, l, 1);
  tb.put_le(d1 + 4, 0xcafe0002u, 4);

  // reset, every input defined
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
  tb.top->rst_n = 0;
  for (int i = 0; i < 4; ++i) tb.step();
  tb.top->rst_n = 1;

  uint32_t status = 0;
  for (int i = 0; i < 3000 && !(status & 1); ++i) status = tb.lite_read(0x00c);
  tb.check(status & 1, "zeroization completes");

  const uint16_t ring = 0x100;
  tb.check(tb.lite_write(ring + 0x00, uint32_t(kRingBase)) == 0, "BASE_LO written");
  tb.check(tb.lite_write(ring + 0x04, uint32_t(kRingBase >> 32)) == 0, "BASE_HI written");
  tb.check(tb.lite_write(ring + 0x08, 4) == 0, "SIZE written");
  tb.check(tb.lite_write(ring + 0x18, uint32_t(kWinBase)) == 0, "WIN_BASE_LO written");
  tb.check(tb.lite_write(ring + 0x20, uint32_t(kWinLimit)) == 0, "WIN_LIMIT_LO written");
  tb.check(tb.lite_write(ring + 0x38, 3) == 0, "IRQ_ENABLE written");
  tb.check(tb.lite_write(ring + 0x2c, 1) == 0, "ring enable accepted");
  tb.check(tb.lite_write(ring + 0x0c, 1) == 0, "doorbell accepted");

  uint32_t tail = 0;
  for (int i = 0; i < 40000 && tail < 1; ++i) {
    tb.step();
    if ((i & 63) == 0) tail = tb.lite_read(ring + 0x14);
  }
  tb.check(tail == 1, "first job completes");

  // result and record
  BIGNUM* got = BN_new();
  std::vector<uint8_t> out(vec);
  for (int i = 0; i < vec; ++i) out[i] = tb.peek(kDst + i);
  BN_bin2bn(out.data(), vec, got);
  tb.check(BN_cmp(got, expect) == 0, "result equals m^e mod N");
  uint64_t rec0 = tb.get_le(d0 + 48, 8);
  std::printf("record 0: %016llx %016llx\n", (unsigned long long)rec0,
              (unsigned long long)tb.get_le(d0 + 56, 8));
  tb.check((rec0 & 0xff) == 1 && ((rec0 >> 8) & 0xff) == 0 && ((rec0 >> 16) & 0xffff) == 0 &&
               (rec0 >> 32) == 0xcafe0001u && tb.get_le(d0 + 56, 8) == 0,
           "record 0 fields");
  tb.check(tb.top->irq == 1, "irq of ring 0 raised");

  long span = long(tb.aw_first_valid[d0 + 48]) - long(tb.ar_cycle[d0]);
  long model = rsa_public_span(l);
  std::printf("span RSA_PUBLIC L=%d: measured %ld, specified %ld\n", l, span, model);
  tb.check(span == model, "RSA_PUBLIC span");

  // early failure
  tb.check(tb.lite_write(ring + 0x0c, 1) == 0, "second doorbell accepted");
  for (int i = 0; i < 4000 && tail < 2; ++i) {
    tb.step();
    if ((i & 31) == 0) tail = tb.lite_read(ring + 0x14);
  }
  tb.check(tail == 2, "second job completes");
  uint64_t rec1 = tb.get_le(d1 + 48, 8);
  tb.check((rec1 & 0xff) == 1 && ((rec1 >> 8) & 0xff) == 0x01 && ((rec1 >> 16) & 0xffff) == 1 &&
               (rec1 >> 32) == 0xcafe0002u,
           "record 1 is BAD_OPCODE with sequence 1");
  long span1 = long(tb.aw_first_valid[d1 + 48]) - long(tb.ar_cycle[d1]);
  std::printf("span early failure: measured %ld, specified 128\n", span1);
  tb.check(span1 == 128, "early failure span");
  tb.check(tb.lite_read(0x080) == 1, "ERRCNT[0] counts one success");
  tb.check(tb.lite_read(0x084) == 1, "ERRCNT[1] counts one BAD_OPCODE");
  tb.check((tb.lite_read(ring + 0x34) & 3) == 3, "IRQ_STATUS has DONE and ERROR");

  // ECC jobs with inline keys, one at a time
  std::srand(7);
  std::vector<EccJob> ecc;
  // P-256 twice, P-384 and X25519 once; +full adds P-521 and second jobs on P-384 and X25519
  const bool full = Verilated::commandArgsPlusMatch("full")[0] != '\0';
  for (int c = 1; c <= (full ? 3 : 2); ++c) {
    ecc.push_back(ecdh_job(c, false));
    if (c == 1 || (full && c < 3)) ecc.push_back(ecdh_job(c, true));
  }
  ecc.push_back(x25519_job());
  if (full) ecc.push_back(x25519_job());
  std::map<int, long> ecc_spans;
  std::map<std::pair<int, int>, long> t_seq = spec_t_seq("doc/interface.rst");
  for (size_t i = 0; i < ecc.size(); ++i) {
    const EccJob& j = ecc[i];
    char what[128];
    tb.check(!j.result.empty(), "OpenSSL gives the expected result");
    int f = field_bytes(j.curve), span = span_bytes(j.curve);
    uint64_t d = kRingBase + 64 * (2 + i);
    uint64_t src0 = kEccBase + 0x1000 * i, key = src0 + 0x400, dst = src0 + 0x800;
    for (size_t b = 0; b < j.src0.size(); ++b) tb.mem[src0 + b] = j.src0[b];
    for (size_t b = 0; b < j.key.size(); ++b) tb.mem[key + b] = j.key[b];
    // padding of the fields and the bytes after the result hold junk that must stay unread or
    // untouched
    for (int b = f; b < span; ++b) {
      tb.mem[src0 + b] = 0x5a;
      tb.mem[key + b] = 0x5a;
    }
    for (int b = 0; b < 2 * span; ++b) tb.mem[dst + b] = 0xa5;
    for (int b = 0; b < 64; ++b) tb.mem[d + b] = 0;
    tb.put_le(d + 0, j.opcode, 1);
    tb.put_le(d + 1, j.curve, 1);
    tb.put_le(d + 2, 0x01, 1);
    tb.put_le(d + 4, 0xecc00000u + i, 4);
    tb.put_le(d + 8, key, 8);
    tb.put_le(d + 16, src0, 8);
    tb.put_le(d + 40, dst, 8);
    tb.check(tb.lite_write(ring + 0x0c, 1) == 0, "ECC doorbell accepted");
    for (long c = 0; c < 4000000 && tail < 3 + i; ++c) {
      tb.step();
      if ((c & 255) == 0) tail = tb.lite_read(ring + 0x14);
    }
    std::snprintf(what, sizeof what, "%s curve %d completes", j.name, j.curve);
    tb.check(tail == 3 + i, what);
    uint64_t rec = tb.get_le(d + 48, 8);
    std::snprintf(what, sizeof what, "%s curve %d: code 0x%02x, expected 0x%02x", j.name, j.curve,
                  unsigned((rec >> 8) & 0xff), unsigned(j.code));
    tb.check((rec & 0xff) == 1 && ((rec >> 8) & 0xff) == uint64_t(j.code) && (rec >> 32) == 0xecc00000u + i,
             what);
    bool same = true;
    for (int b = 0; b < f; ++b) same = same && tb.peek(dst + b) == j.result[b];
    for (int b = f; b < 2 * span; ++b) same = same && tb.peek(dst + b) == 0xa5;
    std::snprintf(what, sizeof what, "%s curve %d: destination holds the result and nothing more", j.name,
                  j.curve);
    tb.check(same, what);
    long s = long(tb.aw_first_valid[d + 48]) - long(tb.ar_cycle[d]);
    auto spec = t_seq.find({j.opcode, j.curve});
    long model = spec == t_seq.end() ? -1 : ecc_span(j.opcode, j.curve, spec->second);
    std::printf("span %s curve %d: measured %ld, specified %ld\n", j.name, j.curve, s, model);
    std::snprintf(what, sizeof what, "%s curve %d: span as specified (T_SEQ from doc/interface.rst)", j.name,
                  j.curve);
    tb.check(s == model, what);
    if (ecc_spans.count(j.curve)) {
      std::snprintf(what, sizeof what, "curve %d: the span does not depend on the operands", j.curve);
      tb.check(s == ecc_spans[j.curve], what);
    }
    ecc_spans[j.curve] = s;
  }

  BN_free(got);
  BN_free(expect);
  BN_free(e);
  BN_free(msg);
  BN_free(n);
  BN_CTX_free(ctx);
  tb.top->final();
  std::printf("%s: %d failures\n", tb.failures ? "FAILED" : "PASSED", tb.failures);
  return tb.failures ? 1 : 0;
}
