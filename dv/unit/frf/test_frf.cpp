// unit test of rpk_ecc_frf against a model of the field register file
#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/obj_mac.h>

#include <algorithm>
#include <array>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "Vrpk_ecc_frf.h"
#include "Vrpk_ecc_frf___024root.h"
#include "tb_util.h"

namespace {

constexpr int kWords = 12;
constexpr int kRegs = 32;
constexpr int kModP = 32;
constexpr int kModN = 33;
constexpr int kSlots = 34;
constexpr int kMemDepth = 2048;
constexpr int kRdLat = 2;

enum Unit { kLane0 = 0, kLane1 = 1, kXfer = 2, kLoad = 3 };
enum Op {
  kAdd = 0,
  kSub = 1,
  kCmp = 2,
  kCopy = 3,
  kSel = 4,
  kCswap = 5,
  kAddi = 6,
  kSubi = 7,
  kLdm = 8,
  kStm = 9,
  kLdc = 10,
  kSetmod = 11,
  kLoadOp = 12
};
constexpr int kEkP = 0;
constexpr int kEkN = 1;

using Val = std::array<uint64_t, kWords>;

std::mt19937_64 rng(0xf4f0001);

uint64_t rnd() { return rng(); }
int pick(int n) { return static_cast<int>(rng() % static_cast<uint64_t>(n)); }
bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; }

uint64_t mix(uint64_t x) {
  x += 0x9e3779b97f4a7c15ULL;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ULL;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebULL;
  return x ^ (x >> 31);
}

// big numbers

BIGNUM* to_bn(const Val& v) {
  unsigned char bytes[kWords * 8];
  for (int i = 0; i < kWords; i++)
    for (int b = 0; b < 8; b++) bytes[(kWords - 1 - i) * 8 + (7 - b)] = (v[i] >> (8 * b)) & 0xff;
  return BN_bin2bn(bytes, sizeof bytes, nullptr);
}

Val from_bn(const BIGNUM* bn) {
  unsigned char bytes[kWords * 8];
  Val v{};
  if (BN_bn2binpad(bn, bytes, sizeof bytes) < 0) return v;
  for (int i = 0; i < kWords; i++)
    for (int b = 0; b < 8; b++) v[i] |= static_cast<uint64_t>(bytes[(kWords - 1 - i) * 8 + (7 - b)]) << (8 * b);
  return v;
}

Val trunc(const Val& v, int q) {
  Val r{};
  for (int i = 0; i < 4 * q; i++) r[i] = v[i];
  return r;
}

int cmp_words(const Val& a, const Val& b, int words) {
  for (int i = words - 1; i >= 0; i--) {
    if (a[i] != b[i]) return a[i] < b[i] ? -1 : 1;
  }
  return 0;
}

bool fits(const Val& v, int q) {
  for (int i = 4 * q; i < kWords; i++)
    if (v[i] != 0) return false;
  return true;
}

bool is_zero(const Val& v) {
  for (uint64_t w : v)
    if (w != 0) return false;
  return true;
}

// the curves' moduli, from OpenSSL's groups and the Curve25519 constants
struct Curve {
  int q = 1;
  int m = 4;
  Val p{};
  Val n{};
};

std::array<Curve, 5> curves;

void build_curves() {
  const int nids[3] = {NID_X9_62_prime256v1, NID_secp384r1, NID_secp521r1};
  const int ms[3] = {4, 6, 9};
  for (int c = 1; c <= 3; c++) {
    EC_GROUP* group = EC_GROUP_new_by_curve_name(nids[c - 1]);
    BIGNUM* p = BN_new();
    EC_GROUP_get_curve(group, p, nullptr, nullptr, nullptr);
    curves[c].p = from_bn(p);
    curves[c].n = from_bn(EC_GROUP_get0_order(group));
    curves[c].m = ms[c - 1];
    curves[c].q = (ms[c - 1] + 3) / 4;
    BN_free(p);
    EC_GROUP_free(group);
  }
  BIGNUM* p = nullptr;
  BIGNUM* l = nullptr;
  BN_hex2bn(&p, "7fffffffffffffffffffffffffffffffffffffffffffffffffffffffffffffed");
  BN_hex2bn(&l, "1000000000000000000000000000000014def9dea2f79cd65812631a5cf5d3ed");
  curves[4].p = from_bn(p);
  curves[4].n = from_bn(l);
  curves[4].m = 4;
  curves[4].q = 1;
  BN_free(p);
  BN_free(l);
}

// stand-in for the curve table's quad port: the real moduli for P and N, and
// a fixed pseudo-random pattern for every other constant
void table_quad(int curve, int k, int index, uint64_t out[4]) {
  for (int w = 0; w < 4; w++) {
    int word = 4 * index + w;
    if (curve >= 1 && curve <= 4 && (k == kEkP || k == kEkN)) {
      out[w] = (k == kEkP ? curves[curve].p : curves[curve].n)[word];
    } else {
      out[w] = mix((static_cast<uint64_t>(curve) << 40) ^ (static_cast<uint64_t>(k) << 32) ^
                   static_cast<uint64_t>(word) ^ 0x7ab1e);
    }
  }
}

Val random_below(const Val& m, int q) {
  BIGNUM* mb = to_bn(m);
  BIGNUM* r = BN_new();
  Val v{};
  int kind = pick(8);
  if (kind == 0) {
    BN_sub_word(mb, 1);
    v = from_bn(mb);
  } else if (kind == 1) {
    v = Val{};
  } else if (kind == 2) {
    v = Val{};
    v[0] = rnd() & 0xff;
  } else if (!BN_is_zero(mb)) {
    // the testbench's own generator keeps a seed's run repeatable
    Val w{};
    for (int i = 0; i < kWords; i++) w[i] = rnd();
    BIGNUM* wb = to_bn(w);
    BN_CTX* ctx = BN_CTX_new();
    BN_mod(r, wb, mb, ctx);
    v = from_bn(r);
    BN_free(wb);
    BN_CTX_free(ctx);
  }
  BN_free(mb);
  BN_free(r);
  (void)q;
  return v;
}

Val random_wide(int q) {
  Val v{};
  int kind = pick(6);
  for (int i = 0; i < 4 * q; i++) {
    if (kind == 0) v[i] = ~0ULL;
    else if (kind == 1) v[i] = (i == 0) ? (rnd() & 3) : 0;
    else v[i] = rnd();
  }
  return v;
}

// wide port access
template <std::size_t N>
void put_quad(VlWide<N>& port, int quad_offset, const uint64_t* q) {
  for (int w = 0; w < 4; w++) {
    port[8 * quad_offset + 2 * w] = static_cast<uint32_t>(q[w]);
    port[8 * quad_offset + 2 * w + 1] = static_cast<uint32_t>(q[w] >> 32);
  }
}

template <std::size_t N>
void get_quad(const VlWide<N>& port, int quad_offset, uint64_t* q) {
  for (int w = 0; w < 4; w++)
    q[w] = static_cast<uint64_t>(port[8 * quad_offset + 2 * w]) |
           (static_cast<uint64_t>(port[8 * quad_offset + 2 * w + 1]) << 32);
}

struct LoadBeat {
  int mm;
  int sel;
  int quad;
  bool known;
  uint64_t data[4];
};

struct MemAccess {
  bool we;
  int addr;
  uint64_t data;
};

struct Stream {
  bool armed = false;
  long start = 0;
  int c = 0;
  int reg_a = 0;
  int reg_b = 0;
  int en = 0;
  std::vector<std::array<uint64_t, 4>> quads;  // beat order
  long free_at = 0;                            // next arm allowed from here
};

struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vrpk_ecc_frf> top;
  Score score{"frf"};
  long cycle = 0;
  int curve = 1;

  // model
  std::array<Val, kSlots> regs{};
  std::array<bool, kSlots> known{};
  std::array<uint64_t, kMemDepth> mem{};

  // hazards, per register: first cycle a read may issue, last cycle an
  // in-flight command reads it
  std::array<long, kSlots> ready{};
  std::array<long, kSlots> read_until{};
  std::array<long, 4> unit_free{};

  // expectations
  std::map<long, int> done_due;
  std::map<long, int> flags_due;
  std::map<long, LoadBeat> beats_due;
  std::vector<MemAccess> mem_due;
  size_t mem_next = 0;
  long mem_window_end = -1;
  std::set<long> fault_cmd_due;
  long swap_from = -1;
  long swap_to = -1;
  bool swap_expected = false;
  std::map<long, uint64_t> read_data_due;
  long const_curve_prev = 0;
  int const_k_prev = 0;
  int const_index_prev = 0;
  // per multiplier, the streams of the armed captures in issue order
  std::array<std::deque<Stream>, 2> streams;
  bool skip_checks = false;

  // counts
  std::array<long, 13> op_count{};
  long beats_checked = 0;
  long words_checked = 0;
  long streams_run = 0;
  long faults_seen = 0;

  Bench(int argc, char** argv) : context(new VerilatedContext) {
    context->commandArgs(argc, argv);
    top.reset(new Vrpk_ecc_frf(context.get()));
  }

  void clear_inputs() {
    top->frf_valid = 0;
    top->frf_unit = 0;
    top->frf_op = 0;
    top->frf_q = 1;
    top->frf_m = 1;
    top->frf_modn = 0;
    top->frf_d = 0;
    top->frf_a = 0;
    top->frf_b = 0;
    top->frf_k = 0;
    top->frf_addr = 0;
    top->frf_mm = 0;
    top->frf_sel = 0;
    top->frf_swap_t = 0;
    top->frf_swap_f = 1;
    top->cap_valid = 0;
    top->cap_mm = 0;
    top->cap_a = 0;
    top->cap_b = 0;
    top->cap_en = 0;
    top->fr_res_valid = 0;
    top->fr_res_ctx = 0;
    top->fr_res_quad = 0;
    for (int i = 0; i < 16; i++) top->fr_res_data[i] = 0;
    top->zeroize = 0;
  }

  void reset() {
    clear_inputs();
    top->rst_n = 0;
    top->curve = curve;
    for (int i = 0; i < 4; i++) {
      top->clk = 0;
      top->eval();
      top->clk = 1;
      top->eval();
    }
    top->rst_n = 1;
    // the data flops carry no reset, so the file starts unknown
    known.fill(false);
    ready.fill(0);
    read_until.fill(0);
    unit_free.fill(0);
    cycle = 0;
    done_due.clear();
    flags_due.clear();
    beats_due.clear();
    mem_due.clear();
    mem_next = 0;
    mem_window_end = -1;
    fault_cmd_due.clear();
    read_data_due.clear();
    streams = {};
    swap_expected = false;
    for (int i = 0; i < kMemDepth; i++) mem[i] = rnd();
  }

  // one clock cycle: inputs set by the caller, then outputs checked
  void tick() {
    // memory read data and the curve table, both registered
    auto rd = read_data_due.find(cycle);
    if (rd != read_data_due.end()) {
      top->mem_rdata = rd->second;
      read_data_due.erase(rd);
    } else {
      top->mem_rdata = rnd();
    }
    uint64_t quad[4];
    table_quad(static_cast<int>(const_curve_prev), const_k_prev, const_index_prev, quad);
    put_quad(top->const_data, 0, quad);

    // result streams
    top->fr_res_valid = 0;
    top->fr_res_ctx = 0;
    top->fr_res_quad = 0;
    for (int i = 0; i < 16; i++) top->fr_res_data[i] = 0;
    for (int mm = 0; mm < 2; mm++) {
      if (streams[mm].empty()) continue;
      Stream& s = streams[mm].front();
      if (cycle < s.start || cycle >= s.start + 2 * s.c) continue;
      int beat = static_cast<int>(cycle - s.start);
      top->fr_res_valid |= 1u << mm;
      top->fr_res_ctx |= (beat & 1) << mm;
      top->fr_res_quad |= (beat >> 1) << (4 * mm);
      put_quad(top->fr_res_data, mm, s.quads[beat].data());
      if (beat == 2 * s.c - 1) streams[mm].pop_front();
    }

    top->clk = 0;
    top->eval();
    check_outputs();

    top->clk = 1;
    top->eval();
    cycle++;
    clear_inputs();
    top->curve = curve;
  }

  void check_outputs() {
    if (skip_checks) {
      const_curve_prev = top->const_curve;
      const_k_prev = top->const_k;
      const_index_prev = top->const_index;
      return;
    }
    // done and flags
    int done_exp = 0;
    auto d = done_due.find(cycle);
    if (d != done_due.end()) {
      done_exp = d->second;
      done_due.erase(d);
    }
    score.expect(top->frf_done == done_exp, "done pulses", cycle);
    int flags_exp = 0;
    auto f = flags_due.find(cycle);
    if (f != flags_due.end()) {
      flags_exp = f->second;
      flags_due.erase(f);
    }
    score.expect(top->frf_flags == flags_exp, "compare flags", cycle);

    // load beats
    auto b = beats_due.find(cycle);
    if (b != beats_due.end()) {
      const LoadBeat& beat = b->second;
      uint64_t got[4];
      get_quad(top->fr_load_data, 0, got);
      bool ok = top->fr_load_valid && top->fr_load_mm == beat.mm && top->fr_load_sel == beat.sel &&
                top->fr_load_quad == beat.quad;
      score.expect(ok, "load beat fields", cycle);
      if (beat.known) {
        score.expect(std::memcmp(got, beat.data, sizeof got) == 0, "load beat data", cycle);
      }
      beats_checked++;
      beats_due.erase(b);
    } else {
      uint64_t got[4];
      get_quad(top->fr_load_data, 0, got);
      score.expect(!top->fr_load_valid, "no load beat", cycle);
      score.expect((got[0] | got[1] | got[2] | got[3]) == 0, "load data quiet", cycle);
    }

    // operand memory port
    if (top->mem_en) {
      bool have = mem_next < mem_due.size() && cycle <= mem_window_end;
      if (score.expect(have, "memory access expected", cycle)) {
        const MemAccess& a = mem_due[mem_next++];
        score.expect(top->mem_we == a.we && top->mem_addr == static_cast<uint32_t>(a.addr),
                     "memory access kind and address", cycle);
        if (a.we) {
          score.expect(top->mem_wdata == a.data, "memory write data", cycle);
          mem[a.addr] = top->mem_wdata;
          words_checked++;
        } else {
          read_data_due[cycle + kRdLat] = mem[top->mem_addr];
        }
      }
    } else {
      score.expect(top->mem_wdata == 0, "memory write data quiet", cycle);
    }
    if (cycle == mem_window_end) {
      score.expect(mem_next == mem_due.size(), "memory accesses of the transfer", cycle);
    }

    // faults
    bool fault_exp = fault_cmd_due.count(cycle) != 0;
    fault_cmd_due.erase(cycle);
    score.expect(top->fault_cmd == fault_exp, "fault_cmd", cycle);
    if (top->fault_cmd) faults_seen++;
    if (swap_expected && cycle == swap_from) {
      score.expect(top->fault_swap, "fault_swap raised", cycle);
    } else if (!(swap_expected && cycle > swap_from && cycle <= swap_to)) {
      score.expect(!top->fault_swap, "fault_swap quiet", cycle);
    }

    const_curve_prev = top->const_curve;
    const_k_prev = top->const_k;
    const_index_prev = top->const_index;
  }

  // command issue with the model's effect at the issue cycle
  struct Cmd {
    int unit = 0;
    int op = 0;
    int q = 1;
    int m = 1;
    int modn = 0;
    int d = 0;
    int a = 0;
    int b = 0;
    int k = 0;
    int addr = 0;
    int mm = 0;
    int sel = 0;
    int swap_t = 0;
    int swap_f = 1;
  };

  void drive(const Cmd& c) {
    top->frf_valid = 1;
    top->frf_unit = c.unit;
    top->frf_op = c.op;
    top->frf_q = c.q;
    top->frf_m = c.m;
    top->frf_modn = c.modn;
    top->frf_d = c.d;
    top->frf_a = c.a;
    top->frf_b = c.b;
    top->frf_k = c.k;
    top->frf_addr = c.addr;
    top->frf_mm = c.mm;
    top->frf_sel = c.sel;
    top->frf_swap_t = c.swap_t;
    top->frf_swap_f = c.swap_f;
  }

  static int latency(const Cmd& c) {
    switch (c.op) {
      case kLdm: return c.m + 4;
      case kStm: return c.m + 3;
      case kLdc:
      case kSetmod: return c.q + 3;
      case kLoadOp: return c.q + 1;
      default: return 2 * c.q + 4;
    }
  }

  void reads(int r, long until) { read_until[r] = std::max(read_until[r], until); }
  void writes(int r, long at) { ready[r] = at; }
  bool readable(int r) const { return ready[r] <= cycle; }
  bool writable(int r) const { return ready[r] <= cycle && read_until[r] <= cycle; }

  // a command whose hazards the caller has cleared
  void issue(const Cmd& c) {
    long t = cycle;
    long done = t + latency(c);
    drive(c);
    unit_free[c.unit] = done;
    done_due[done] |= 1 << c.unit;
    op_count[c.op]++;
    switch (c.op) {
      case kAdd:
      case kSub: {
        const Val& mv = regs[c.modn ? kModN : kModP];
        BIGNUM* a = to_bn(regs[c.a]);
        BIGNUM* b = to_bn(regs[c.b]);
        BIGNUM* m = to_bn(mv);
        BIGNUM* r = BN_new();
        BN_CTX* ctx = BN_CTX_new();
        if (c.op == kAdd) BN_mod_add(r, a, b, m, ctx);
        else BN_mod_sub(r, a, b, m, ctx);
        regs[c.d] = from_bn(r);
        known[c.d] = true;
        BN_free(a);
        BN_free(b);
        BN_free(m);
        BN_free(r);
        BN_CTX_free(ctx);
        reads(c.a, done);
        reads(c.b, done);
        reads(c.modn ? kModN : kModP, done);
        writes(c.d, done);
        break;
      }
      case kAddi:
      case kSubi: {
        Val a = trunc(regs[c.a], c.q);
        Val b = trunc(regs[c.b], c.q);
        Val r{};
        unsigned __int128 carry = c.op == kSubi ? 1 : 0;
        for (int i = 0; i < 4 * c.q; i++) {
          unsigned __int128 s = static_cast<unsigned __int128>(a[i]) +
                                (c.op == kSubi ? ~b[i] : b[i]) + carry;
          r[i] = static_cast<uint64_t>(s);
          carry = s >> 64;
        }
        regs[c.d] = r;
        known[c.d] = known[c.a] && known[c.b];
        reads(c.a, done);
        reads(c.b, done);
        writes(c.d, done);
        break;
      }
      case kCmp: {
        int r = cmp_words(regs[c.a], regs[c.b], 4 * c.q);
        flags_due[done] = (r < 0 ? 1 : 0) | (r == 0 ? 2 : 0);
        reads(c.a, done);
        reads(c.b, done);
        break;
      }
      case kCopy:
      case kSel: {
        bool s = c.op == kSel && c.swap_t;
        regs[c.d] = trunc(regs[s ? c.b : c.a], c.q);
        known[c.d] = known[s ? c.b : c.a];
        reads(c.a, done);
        reads(c.b, done);
        writes(c.d, done);
        break;
      }
      case kCswap: {
        Val a = trunc(regs[c.a], c.q);
        Val b = trunc(regs[c.b], c.q);
        bool ka = known[c.a];
        bool kb = known[c.b];
        if (c.swap_t) {
          std::swap(a, b);
          std::swap(ka, kb);
        }
        regs[c.a] = a;
        regs[c.b] = b;
        known[c.a] = ka;
        known[c.b] = kb;
        if (c.a == c.b) known[c.a] = ka && kb;
        reads(c.a, done);
        reads(c.b, done);
        writes(c.a, done);
        writes(c.b, done);
        break;
      }
      case kLdm: {
        Val v{};
        mem_due.clear();
        mem_next = 0;
        for (int i = 0; i < c.m; i++) {
          int addr = (c.addr + i) % kMemDepth;
          v[i] = mem[addr];
          mem_due.push_back({false, addr, 0});
        }
        mem_window_end = done;
        regs[c.d] = v;
        known[c.d] = true;
        writes(c.d, done);
        break;
      }
      case kStm: {
        mem_due.clear();
        mem_next = 0;
        for (int i = 0; i < c.m; i++) mem_due.push_back({true, (c.addr + i) % kMemDepth, regs[c.a][i]});
        mem_window_end = known[c.a] ? done : -1;
        if (!known[c.a]) mem_due.clear();
        reads(c.a, done);
        break;
      }
      case kLdc:
      case kSetmod: {
        Val v{};
        for (int i = 0; i < c.q; i++) table_quad(curve, c.k, i, &v[4 * i]);
        int dst = c.op == kLdc ? c.d : (c.modn ? kModN : kModP);
        regs[dst] = v;
        known[dst] = true;
        writes(dst, done);
        break;
      }
      case kLoadOp: {
        for (int j = 0; j < c.q; j++) {
          LoadBeat beat{c.mm, c.sel, j, known[c.a], {}};
          for (int w = 0; w < 4; w++) beat.data[w] = regs[c.a][4 * j + w];
          beats_due[t + 1 + j] = beat;
        }
        reads(c.a, done);
        break;
      }
      default:
        break;
    }
  }

  // a capture armed now, with its stream some cycles later
  void arm_stream(int mm, int reg_a, int reg_b, int en, int c, long delay, const Val* va, const Val* vb) {
    streams[mm].emplace_back();
    Stream& s = streams[mm].back();
    s.armed = true;
    s.start = cycle + delay;
    s.c = c;
    s.reg_a = reg_a;
    s.reg_b = reg_b;
    s.en = en;
    s.quads.clear();
    for (int j = 0; j < c; j++) {
      std::array<uint64_t, 4> qa;
      std::array<uint64_t, 4> qb;
      for (int w = 0; w < 4; w++) {
        qa[w] = (*va)[4 * j + w];
        qb[w] = (*vb)[4 * j + w];
      }
      s.quads.push_back(qa);
      s.quads.push_back(qb);
    }
    s.free_at = s.start + 2 * c;
    top->cap_valid = 1;
    top->cap_mm = mm;
    top->cap_a = reg_a;
    top->cap_b = reg_b;
    top->cap_en = en;
    // the model takes the beats in stream order
    for (int beat = 0; beat < 2 * c; beat++) {
      int ctx = beat & 1;
      if (!((en >> ctx) & 1)) continue;
      int r = ctx ? reg_b : reg_a;
      int j = beat >> 1;
      for (int w = 0; w < 4; w++) regs[r][4 * j + w] = s.quads[beat][w];
      for (int i = 4 * (j + 1); i < kWords; i++) regs[r][i] = 0;
      if (j == 0) known[r] = true;
    }
    if (en & 1) writes(reg_a, s.free_at);
    if (en & 2) writes(reg_b, s.free_at);
    streams_run++;
  }
};

// random traffic ------------------------------------------------------------

struct Random {
  Bench& tb;
  int q_curve = 1;
  int m_curve = 4;

  explicit Random(Bench& b) : tb(b) {}

  int pick_readable(bool fresh_first) {
    std::vector<int> fresh;
    std::vector<int> any;
    for (int r = 0; r < kRegs; r++) {
      if (!tb.readable(r)) continue;
      any.push_back(r);
      if (tb.ready[r] == tb.cycle) fresh.push_back(r);
    }
    if (fresh_first && !fresh.empty() && chance(0.7)) return fresh[pick(static_cast<int>(fresh.size()))];
    if (any.empty()) return -1;
    return any[pick(static_cast<int>(any.size()))];
  }

  int pick_writable() {
    std::vector<int> any;
    for (int r = 0; r < kRegs; r++)
      if (tb.writable(r)) any.push_back(r);
    if (any.empty()) return -1;
    return any[pick(static_cast<int>(any.size()))];
  }

  int pick_below(int modn, int q) {
    const Val& m = tb.regs[modn ? kModN : kModP];
    if (!tb.known[modn ? kModN : kModP] || !tb.readable(modn ? kModN : kModP) || is_zero(m) || !fits(m, q))
      return -1;
    std::vector<int> any;
    for (int r = 0; r < kRegs; r++)
      if (tb.readable(r) && tb.known[r] && cmp_words(tb.regs[r], m, kWords) < 0) any.push_back(r);
    if (any.empty()) return -1;
    // prefer a register just written
    for (int r : any)
      if (tb.ready[r] == tb.cycle && chance(0.5)) return r;
    return any[pick(static_cast<int>(any.size()))];
  }

  // no two compares finish in one cycle
  bool cmp_slot_free(long done) const { return tb.flags_due.count(done) == 0; }

  bool try_lane(int unit) {
    Bench::Cmd c;
    c.unit = unit;
    static const int ops[] = {kAdd, kAdd, kSub, kSub, kCmp, kCopy, kSel, kCswap, kAddi, kSubi};
    c.op = ops[pick(10)];
    c.q = chance(0.8) ? q_curve : 1 + pick(3);
    c.swap_t = pick(2);
    c.swap_f = !c.swap_t;
    if (c.op == kAdd || c.op == kSub) {
      c.modn = pick(2);
      c.q = q_curve;
      c.a = pick_below(c.modn, c.q);
      c.b = pick_below(c.modn, c.q);
      if (c.a < 0 || c.b < 0) return false;
      if (!tb.readable(c.modn ? kModN : kModP)) return false;
    } else {
      c.a = pick_readable(true);
      c.b = chance(0.1) ? c.a : pick_readable(true);
      if (c.a < 0 || c.b < 0 || !tb.known[c.a] || !tb.known[c.b]) return false;
    }
    if (c.op == kCswap) {
      if (!tb.writable(c.a) || !tb.writable(c.b)) return false;
    } else if (c.op != kCmp) {
      c.d = chance(0.2) ? c.a : pick_writable();
      if (c.d < 0 || !tb.writable(c.d)) return false;
    }
    if (c.op == kCmp && !cmp_slot_free(tb.cycle + 2 * c.q + 4)) return false;
    tb.issue(c);
    return true;
  }

  bool try_xfer() {
    Bench::Cmd c;
    c.unit = kXfer;
    int kind = pick(10);
    if (kind < 4) {
      c.op = kLdm;
      c.m = chance(0.6) ? m_curve : 1 + pick(9);
      c.addr = chance(0.7) ? 16 * pick(64) : pick(kMemDepth);
      if (c.addr + c.m > kMemDepth) c.addr = kMemDepth - c.m;
      c.d = pick_writable();
      if (c.d < 0) return false;
    } else if (kind < 7) {
      c.op = kStm;
      c.m = chance(0.6) ? m_curve : 1 + pick(9);
      c.addr = 16 * pick(64) + 1024 * 0 + (chance(0.5) ? 0 : 12);
      if (c.addr + c.m > kMemDepth) c.addr = kMemDepth - c.m;
      c.a = pick_readable(true);
      if (c.a < 0 || !tb.known[c.a]) return false;
    } else if (kind < 9) {
      c.op = kLdc;
      c.q = chance(0.8) ? q_curve : 1 + pick(3);
      c.k = pick(16);
      c.d = pick_writable();
      if (c.d < 0) return false;
    } else {
      c.op = kSetmod;
      c.q = q_curve;
      c.modn = pick(2);
      c.k = chance(0.8) ? (c.modn ? kEkN : kEkP) : pick(16);
      if (!tb.writable(c.modn ? kModN : kModP)) return false;
    }
    tb.issue(c);
    return true;
  }

  bool try_load() {
    Bench::Cmd c;
    c.unit = kLoad;
    c.op = kLoadOp;
    c.q = chance(0.7) ? q_curve : 1 + pick(3);
    c.a = pick_readable(true);
    if (c.a < 0 || !tb.known[c.a]) return false;
    c.mm = pick(2);
    c.sel = 1 + pick(31);
    tb.issue(c);
    return true;
  }

  // up to two arms pending, each stream a cycle or more after the previous
  // one's idle cycle
  bool try_arm(int mm) {
    const std::deque<Stream>& queue = tb.streams[mm];
    if (queue.size() >= 2) return false;
    long after = queue.empty() ? 1 : std::max(1L, queue.back().free_at + 1 - tb.cycle);
    int en = 1 + pick(3);
    int ra = pick_writable();
    int rb = chance(0.1) ? ra : pick_writable();
    if (ra < 0 || rb < 0) return false;
    if ((en & 1) && !tb.writable(ra)) return false;
    if ((en & 2) && !tb.writable(rb)) return false;
    int c = chance(0.8) ? q_curve : 1 + pick(3);
    Val va = chance(0.6) && c == q_curve ? random_below(tb.regs[pick(2) ? kModN : kModP], c) : random_wide(c);
    Val vb = chance(0.6) && c == q_curve ? random_below(tb.regs[pick(2) ? kModN : kModP], c) : random_wide(c);
    va = trunc(va, c);
    vb = trunc(vb, c);
    tb.arm_stream(mm, ra, rb, en, c, after + pick(8), &va, &vb);
    return true;
  }

  // memory image of reduced values in 16-word blocks
  void fill_memory() {
    for (int block = 0; block < kMemDepth / 16; block++) {
      int kind = pick(3);
      Val v;
      if (kind == 0) v = random_below(curves[tb.curve].p, q_curve);
      else if (kind == 1) v = random_below(curves[tb.curve].n, q_curve);
      else v = random_wide(3);
      for (int i = 0; i < 16; i++) tb.mem[16 * block + i] = i < kWords ? v[i] : rnd();
    }
  }

  void run(int cycles) {
    long end = tb.cycle + cycles;
    while (tb.cycle < end) {
      bool issued = false;
      if (chance(0.85)) {
        int first = pick(4);
        for (int i = 0; i < 4 && !issued; i++) {
          int unit = (first + i) % 4;
          if (tb.unit_free[unit] > tb.cycle) continue;
          if (unit <= kLane1) issued = try_lane(unit);
          else if (unit == kXfer) issued = try_xfer();
          else issued = try_load();
        }
      }
      if (chance(0.08)) try_arm(pick(2));
      tb.tick();
    }
  }

  void drain() {
    long end = tb.cycle + 40;
    while (tb.cycle < end) tb.tick();
  }

  // start of a job: the moduli of the curve, then the memory image
  void start_curve(int c) {
    tb.curve = c;
    tb.top->curve = c;
    q_curve = curves[c].q;
    m_curve = curves[c].m;
    fill_memory();
    for (int modn = 0; modn < 2; modn++) {
      while (tb.unit_free[kXfer] > tb.cycle || !tb.writable(modn ? kModN : kModP)) tb.tick();
      Bench::Cmd cmd;
      cmd.unit = kXfer;
      cmd.op = kSetmod;
      cmd.q = q_curve;
      cmd.modn = modn;
      cmd.k = modn ? kEkN : kEkP;
      tb.issue(cmd);
      tb.tick();
    }
  }
};

// directed cases ------------------------------------------------------------

void wait_idle(Bench& tb) {
  long end = tb.cycle + 40;
  while (tb.cycle < end) tb.tick();
}

void load_all(Bench& tb, int first, int last) {
  for (int r = first; r <= last; r++) {
    while (tb.unit_free[kLoad] > tb.cycle || !tb.readable(r)) tb.tick();
    Bench::Cmd c;
    c.unit = kLoad;
    c.op = kLoadOp;
    c.q = 3;
    c.a = r;
    c.mm = r & 1;
    c.sel = 1 + (r % 31);
    tb.issue(c);
    tb.tick();
  }
  wait_idle(tb);
}

void ldm(Bench& tb, int d, int addr, int m) {
  while (tb.unit_free[kXfer] > tb.cycle || !tb.writable(d)) tb.tick();
  Bench::Cmd c;
  c.unit = kXfer;
  c.op = kLdm;
  c.m = m;
  c.addr = addr;
  c.d = d;
  tb.issue(c);
  tb.tick();
}

// an illegal or refused command: one fault_cmd cycle and no done
void bad_command(Bench& tb, Bench::Cmd c, const char* what) {
  tb.drive(c);
  tb.fault_cmd_due.insert(tb.cycle + 1);
  tb.tick();
  long end = tb.cycle + 20;
  long before = tb.score.errors;
  while (tb.cycle < end) tb.tick();
  if (tb.score.errors != before) std::printf("  in case: %s\n", what);
}

void directed_faults(Bench& tb, Random& rnd_traffic) {
  tb.reset();
  rnd_traffic.start_curve(1);
  for (int r = 0; r < 8; r++) ldm(tb, r, 16 * r, 4);
  wait_idle(tb);

  // unknown operations and fields
  const int bad_ops[][2] = {{kLane0, 13}, {kLane1, 15}, {kXfer, kAdd},  {kXfer, kLoadOp}, {kLoad, kCopy},
                            {kLoad, kLdm}, {kLane0, kLdm}, {kLane1, kSetmod}, {kXfer, 14}, {kLoad, 15}};
  for (const auto& bo : bad_ops) {
    Bench::Cmd c;
    c.unit = bo[0];
    c.op = bo[1];
    c.q = 1;
    c.m = 4;
    c.d = 9;
    bad_command(tb, c, "unknown operation");
  }
  {
    Bench::Cmd c;
    c.unit = kLane0;
    c.op = kCopy;
    c.q = 0;
    c.d = 9;
    bad_command(tb, c, "lane q of zero");
    c.unit = kLoad;
    c.op = kLoadOp;
    bad_command(tb, c, "load q of zero");
    c.unit = kXfer;
    c.op = kLdm;
    c.q = 1;
    c.m = 0;
    bad_command(tb, c, "ldm m of zero");
    c.m = 13;
    bad_command(tb, c, "ldm m of thirteen, above a register's twelve words");
    c.op = kStm;
    c.m = 15;
    bad_command(tb, c, "stm m of fifteen");
  }

  // a command to a busy unit is refused and the running one finishes
  for (int unit = 0; unit < 4; unit++) {
    Bench::Cmd c;
    c.unit = unit;
    c.op = unit <= kLane1 ? kCopy : (unit == kXfer ? kLdc : kLoadOp);
    c.q = 2;
    c.a = 1;
    c.d = 10 + unit;
    c.k = 3;
    tb.issue(c);
    tb.tick();
    Bench::Cmd second = c;
    second.d = 20;
    second.a = 2;
    tb.drive(second);
    tb.fault_cmd_due.insert(tb.cycle + 1);
    tb.tick();
    wait_idle(tb);
  }

  // two writers on one register in one cycle: lane 0 with q 2 and lane 1
  // with q 1 two cycles later both write at issue + 7
  {
    Bench::Cmd c0;
    c0.unit = kLane0;
    c0.op = kCopy;
    c0.q = 2;
    c0.a = 1;
    c0.d = 5;
    Bench::Cmd c1 = c0;
    c1.unit = kLane1;
    c1.q = 1;
    c1.a = 2;
    long t = tb.cycle;
    tb.issue(c0);
    tb.tick();
    tb.tick();
    tb.issue(c1);
    tb.fault_cmd_due.insert(t + 2 * 2 + 4);
    tb.tick();
    tb.known[5] = false;
    wait_idle(tb);
  }

  // a capture against a lane write on one register
  {
    Bench::Cmd c0;
    c0.unit = kLane0;
    c0.op = kCopy;
    c0.q = 1;
    c0.a = 1;
    c0.d = 6;
    long t = tb.cycle;
    tb.issue(c0);
    Val v = random_wide(1);
    // the lane writes at issue + 5; the stream's first beat lands there too
    tb.arm_stream(0, 6, 7, 1, 1, 5, &v, &v);
    tb.ready[6] = 0;
    tb.fault_cmd_due.insert(t + 6);
    tb.tick();
    wait_idle(tb);
    tb.known[6] = false;
  }

  // a stream without an arm, one fault per beat
  {
    tb.streams[1].emplace_back();
    Stream& s = tb.streams[1].back();
    s.armed = false;
    s.start = tb.cycle + 2;
    s.c = 2;
    s.quads.assign(4, {1, 2, 3, 4});
    for (int i = 0; i < 4; i++) tb.fault_cmd_due.insert(s.start + i + 1);
    wait_idle(tb);
  }

  // two arms pending, each stream into its own registers, and a third arm
  // while two are pending is refused; both streams complete
  {
    Val va = random_wide(2);
    Val vb = random_wide(2);
    Val wa = random_wide(1);
    Val wb = random_wide(1);
    tb.arm_stream(0, 11, 12, 3, 2, 6, &va, &vb);
    tb.tick();
    tb.arm_stream(0, 13, 14, 3, 1, 12, &wa, &wb);
    tb.tick();
    tb.top->cap_valid = 1;
    tb.top->cap_mm = 0;
    tb.top->cap_a = 20;
    tb.top->cap_b = 21;
    tb.top->cap_en = 3;
    tb.fault_cmd_due.insert(tb.cycle + 1);
    tb.tick();
    wait_idle(tb);
    load_all(tb, 11, 14);
  }

  // a third arm in the idle cycle that spends the head arm is legal
  {
    Val va = random_wide(1);
    Val vb = random_wide(1);
    Val wa = random_wide(1);
    Val wb = random_wide(1);
    Val xa = random_wide(1);
    Val xb = random_wide(1);
    tb.arm_stream(1, 22, 23, 3, 1, 2, &va, &vb);
    tb.tick();
    tb.arm_stream(1, 24, 25, 3, 1, 6, &wa, &wb);
    tb.tick();
    // the first stream's beats at +1 and +2, its idle cycle at +3
    tb.tick();
    tb.tick();
    tb.arm_stream(1, 26, 27, 3, 1, 8, &xa, &xb);
    tb.tick();
    wait_idle(tb);
    load_all(tb, 22, 27);
  }

  // an arm in the cycle after the previous stream's last beat is legal
  {
    Val va = random_wide(1);
    Val vb = random_wide(1);
    tb.arm_stream(1, 15, 16, 3, 1, 1, &va, &vb);
    tb.tick();
    tb.tick();
    tb.tick();
    Val wa = random_wide(3);
    Val wb = random_wide(3);
    tb.ready[15] = tb.ready[16] = 0;
    tb.arm_stream(1, 15, 16, 1, 3, 3, &wa, &wb);
    tb.tick();
    wait_idle(tb);
    load_all(tb, 15, 16);
  }

  // an arm in the cycle of the first quad comes too late for that quad
  {
    Val va = random_wide(2);
    Val vb = random_wide(2);
    tb.arm_stream(0, 18, 19, 3, 2, 0, &va, &vb);
    tb.fault_cmd_due.insert(tb.cycle + 1);
    tb.tick();
    wait_idle(tb);
    tb.known[18] = tb.known[19] = false;
  }

  // swap rails that agree raise fault_swap for the command
  for (int rails = 0; rails < 2; rails++) {
    Bench::Cmd c;
    c.unit = rails;
    c.op = rails ? kCswap : kSel;
    c.q = 1;
    c.a = 3;
    c.b = 4;
    c.d = 17;
    c.swap_t = rails;
    c.swap_f = rails;
    tb.swap_expected = true;
    tb.swap_from = tb.cycle + 1;
    tb.swap_to = tb.cycle + 2 * c.q + 4;
    tb.issue(c);
    tb.tick();
    wait_idle(tb);
    tb.swap_expected = false;
    tb.known[17] = tb.known[3] = tb.known[4] = false;
  }

  // an arm that differs from its complement raises fault_cmd in every cycle
  // until the arm is taken again, which rewrites both rails
  {
    auto* root = tb.top->rootp;
    bool head = root->rpk_ecc_frf__DOT__g_cap__BRA__1__KET____DOT__u_cap__DOT__head_reg;
    if (head) root->rpk_ecc_frf__DOT__g_cap__BRA__1__KET____DOT__u_cap__DOT__g_entry__BRA__1__KET____DOT__en_n_reg ^= 2;
    else root->rpk_ecc_frf__DOT__g_cap__BRA__1__KET____DOT__u_cap__DOT__g_entry__BRA__0__KET____DOT__en_n_reg ^= 2;
    // the arm comes in the fifth cycle after the upset and ends it
    for (long c = tb.cycle + 1; c <= tb.cycle + 6; c++) tb.fault_cmd_due.insert(c);
    for (int i = 0; i < 5; i++) tb.tick();
    Val va = random_wide(1);
    Val vb = random_wide(1);
    tb.arm_stream(1, 28, 29, 3, 1, 3, &va, &vb);
    tb.tick();
    wait_idle(tb);
    load_all(tb, 28, 29);
  }

  // a head pointer that differs from its complement raises fault_cmd in
  // every cycle until reset
  {
    tb.top->rootp->rpk_ecc_frf__DOT__g_cap__BRA__0__KET____DOT__u_cap__DOT__head_n_reg ^= 1;
    for (long c = tb.cycle + 1; c <= tb.cycle + 12; c++) tb.fault_cmd_due.insert(c);
    for (int i = 0; i < 12; i++) tb.tick();
    tb.reset();
  }
}

// zeroize during traffic, then every register and both moduli read as zero
// with_reset holds rst_n low with zeroize, as the top does for an alarm
void zeroize_case(Bench& tb, Random& traffic, bool with_reset) {
  traffic.run(300);
  // in-flight commands are dropped
  tb.done_due.clear();
  tb.flags_due.clear();
  tb.beats_due.clear();
  tb.mem_due.clear();
  tb.mem_next = 0;
  tb.mem_window_end = -1;
  tb.streams[0].clear();
  tb.streams[1].clear();
  tb.read_data_due.clear();
  tb.fault_cmd_due.clear();
  long hold = with_reset ? 3 : 5;
  // outputs of the first cycle still belong to the dropped commands
  tb.skip_checks = true;
  // busy is high in the first two cycles and falls while zeroize is held
  for (long i = 0; i < hold; i++) {
    tb.top->zeroize = 1;
    tb.top->rst_n = !with_reset;
    tb.top->clk = 0;
    tb.top->eval();
    tb.score.expect(tb.top->zeroize_busy == (i < 2), "zeroize_busy while zeroize is held", tb.cycle);
    tb.tick();
    tb.skip_checks = false;
  }
  tb.top->rst_n = 1;
  tb.top->zeroize = 0;
  tb.top->clk = 0;
  tb.top->eval();
  tb.score.expect(!tb.top->zeroize_busy, "zeroize_busy after zeroize", tb.cycle);
  auto* root = tb.top->rootp;
  bool moduli_zero = true;
  for (int i = 0; i < 24; i++) {
    moduli_zero = moduli_zero && root->rpk_ecc_frf__DOT__u_store__DOT__p_reg[i] == 0 &&
                  root->rpk_ecc_frf__DOT__u_store__DOT__n_reg[i] == 0;
  }
  tb.score.expect(moduli_zero, "moduli cleared", tb.cycle);
  for (int r = 0; r < kSlots; r++) {
    tb.regs[r] = Val{};
    tb.known[r] = true;
    tb.ready[r] = 0;
    tb.read_until[r] = 0;
  }
  tb.unit_free.fill(0);
  for (auto& s : tb.streams) s.clear();
  load_all(tb, 0, kRegs - 1);
}

}  // namespace

int main(int argc, char** argv) {
  Bench tb(argc, argv);
  build_curves();
  Random traffic(tb);
  int cycles = 20000;
  bool negative = false;
  for (int i = 1; i < argc; i++) {
    if (!std::strncmp(argv[i], "+cycles=", 8)) cycles = std::atoi(argv[i] + 8);
    if (!std::strcmp(argv[i], "+negative")) negative = true;
    if (!std::strncmp(argv[i], "+seed=", 6)) rng.seed(0xf4f0001 + std::strtoull(argv[i] + 6, nullptr, 10));
  }

  // two compares that finish in one cycle break a microcode rule, which the
  // checker must report; the run passes only if it does
  if (negative) {
    tb.context->errorLimit(1000);
    tb.reset();
    traffic.start_curve(1);
    for (int r = 0; r < 4; r++) ldm(tb, r, 16 * r, 4);
    wait_idle(tb);
    Bench::Cmd c0;
    c0.unit = kLane0;
    c0.op = kCmp;
    c0.q = 2;
    c0.a = 1;
    c0.b = 2;
    Bench::Cmd c1 = c0;
    c1.unit = kLane1;
    c1.q = 1;
    tb.skip_checks = true;
    tb.drive(c0);
    tb.tick();
    tb.tick();
    tb.drive(c1);
    for (int i = 0; i < 20; i++) tb.tick();
    // the make target looks for the checker's message in the log
    std::printf("two compares issued to finish in one cycle\n");
    tb.top->final();
    return 0;
  }

  // random traffic on every curve
  tb.reset();
  for (int round = 0; round < 2; round++) {
    for (int c = 1; c <= 4; c++) {
      traffic.start_curve(c);
      // registers start unknown after reset, so fill them first
      for (int r = 0; r < kRegs; r++) {
        if (!tb.known[r]) ldm(tb, r, 16 * pick(128), traffic.m_curve);
      }
      traffic.run(cycles);
      traffic.drain();
      load_all(tb, 0, kRegs - 1);
    }
  }

  directed_faults(tb, traffic);

  tb.reset();
  traffic.start_curve(3);
  for (int r = 0; r < kRegs; r++) ldm(tb, r, 16 * pick(128), 9);
  zeroize_case(tb, traffic, false);
  traffic.start_curve(2);
  traffic.run(2000);
  traffic.drain();
  zeroize_case(tb, traffic, true);
  traffic.start_curve(4);
  traffic.run(2000);
  traffic.drain();

  std::printf("ops:");
  static const char* names[] = {"ADD", "SUB",  "CMP", "COPY",   "SEL", "CSWAP", "ADDI",
                                "SUBI", "LDM", "STM", "LDC", "SETMOD", "LOAD"};
  for (int i = 0; i < 13; i++) std::printf(" %s=%ld", names[i], tb.op_count[i]);
  std::printf("\nload beats %ld, stored words %ld, streams %ld, fault_cmd cycles %ld\n", tb.beats_checked,
              tb.words_checked, tb.streams_run, tb.faults_seen);
  tb.score.report();
  bool ok = tb.score.errors == 0 && tb.score.checks > 0 && !tb.context->gotError();
  for (int i = 0; i < 13; i++) ok = ok && tb.op_count[i] > 0;
  std::printf("%s\n", ok ? "PASS" : "FAIL");
  tb.top->final();
  return ok ? 0 : 1;
}
