#include <openssl/bn.h>

#include <array>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "Vrpk_mm.h"
#include "Vrpk_mm___024root.h"
#include "tb_util.h"

namespace {

constexpr int kWords = 64;
constexpr int kMemWords = 2048;
constexpr int kReadLatency = 2;

enum Op { LOAD = 0, LOADW = 1, MUL = 2, LADDER = 3, MUL_OUT = 4 };
enum Sel { SEL_N = 1, SEL_XA = 2, SEL_YA = 4, SEL_XB = 8, SEL_YB = 16 };

using Vec = std::vector<uint64_t>;

std::mt19937_64 rng(0x6d6d0001);

// latencies as the specification gives them
int groups(int m) { return (m + 3) / 4; }
int period(int m) { return std::max(2 * groups(m), 6); }
long t_mul(int m) { return static_cast<long>(m) * period(m) + 2 * groups(m) + 14 - period(m); }
long latency(int op, int m) {
  switch (op) {
    case LOAD: return m + 4;
    case LOADW: return 5;
    case MUL_OUT: return t_mul(m) + 2 * m + 2;
    default: return t_mul(m);
  }
}

struct Bn {
  BIGNUM* p;
  Bn() : p(BN_new()) {}
  explicit Bn(const Vec& v, int m) : p(BN_new()) {
    std::vector<unsigned char> bytes(8 * m);
    for (int j = 0; j < m; j++)
      for (int k = 0; k < 8; k++) bytes[8 * j + k] = static_cast<unsigned char>(v[j] >> (8 * k));
    BN_lebin2bn(bytes.data(), static_cast<int>(bytes.size()), p);
  }
  Bn(const Bn&) = delete;
  Bn& operator=(const Bn&) = delete;
  ~Bn() { BN_free(p); }
  Vec vec() const {
    Vec v(kWords, 0);
    std::vector<unsigned char> bytes(8 * kWords + 8, 0);
    BN_bn2lebinpad(p, bytes.data(), static_cast<int>(bytes.size()));
    for (int j = 0; j < kWords; j++)
      for (int k = 0; k < 8; k++) v[j] |= static_cast<uint64_t>(bytes[8 * j + k]) << (8 * k);
    return v;
  }
};

BN_CTX* bn_ctx() {
  static BN_CTX* c = BN_CTX_new();
  return c;
}

Vec truncate(const Vec& v, int m) {
  Vec r(kWords, 0);
  for (int j = 0; j < m; j++) r[j] = v[j];
  return r;
}

struct Mont {
  Vec out;
  bool subtracted = false;
  bool congruent = false;
};

// z = (x y + q N) / R with q = -x y / N mod R, then z - N when z >= N
Mont montgomery(const Vec& x, const Vec& y, const Vec& n, int m) {
  Bn bx(x, m), by(y, m), bn(n, m), r, q, z, t, np, rinv, want, got;
  BN_CTX* c = bn_ctx();
  BN_set_bit(r.p, 64 * m);
  BN_mul(t.p, bx.p, by.p, c);
  BN_mod_inverse(np.p, bn.p, r.p, c);
  BN_sub(np.p, r.p, np.p);
  BN_mod_mul(q.p, t.p, np.p, r.p, c);
  BN_mul(z.p, q.p, bn.p, c);
  BN_add(z.p, z.p, t.p);
  BN_rshift(z.p, z.p, 64 * m);
  Mont res;
  res.subtracted = BN_cmp(z.p, bn.p) >= 0;
  if (res.subtracted) BN_sub(z.p, z.p, bn.p);
  res.out = z.vec();
  // independent check of the model: out = x y R^-1 mod N
  BN_mod_inverse(rinv.p, r.p, bn.p, c);
  BN_mod_mul(want.p, bx.p, by.p, bn.p, c);
  BN_mod_mul(want.p, want.p, rinv.p, bn.p, c);
  BN_nnmod(got.p, z.p, bn.p, c);
  res.congruent = BN_cmp(want.p, got.p) == 0;
  return res;
}

uint64_t neg_inverse(uint64_t n0) {
  uint64_t inv = n0;
  for (int k = 0; k < 6; k++) inv *= 2 - n0 * inv;
  return 0 - inv;
}

Vec random_vec(int m) {
  Vec v(kWords, 0);
  for (int j = 0; j < m; j++) v[j] = rng();
  return v;
}

Vec random_modulus(int m, int clear_top_bits = 0) {
  Vec n = random_vec(m);
  n[0] |= 1;
  n[m - 1] |= 1ULL << 63;
  if (clear_top_bits > 0) n[m - 1] >>= clear_top_bits;
  n[m - 1] |= 1ULL << (63 - clear_top_bits);
  return n;
}

Vec below(const Vec& n, int m) {
  Bn bn(n, m), r;
  BN_rand_range(r.p, bn.p);
  return r.vec();
}

Vec small(uint64_t v) {
  Vec r(kWords, 0);
  r[0] = v;
  return r;
}

struct Beat {
  long cycle;
  int ctx;
  int quad;
  Vec data;
};

struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vrpk_mm> top;
  Score score{"mm"};
  long cycle = 0;

  uint64_t mem[kMemWords] = {};
  uint64_t read_data[4] = {};
  bool read_valid[4] = {};

  // model of the stores
  Vec n = Vec(kWords, 0), xa = Vec(kWords, 0), ya = Vec(kWords, 0), xb = Vec(kWords, 0),
      yb = Vec(kWords, 0);
  uint64_t w = 0;

  // commands in flight, each with its done cycle
  struct Pending {
    long issue;
    long done;
    int op;
    int m;
    int out_a;
    int out_b;
    Vec a, b;
  };
  std::vector<Pending> inflight;
  bool pending = false;
  // issue rule: the last accepted product, the last load and the last MUL_OUT
  long last_issue = -1000;
  long last_done = 0;
  int last_op = LOAD;
  int last_m = 1;
  // the last product moves its result (MUL or LADDER with a non-zero
  // cmd_sel), and the stores to give product() for its move
  bool last_moving = false;
  int product_sel = 0;
  long load_issue = -1000;
  long load_done = 0;
  long out_done = 0;
  long loaded_inside = 0;
  long quads_inside = 0;
  long overlapped = 0;
  long forwarded = 0;
  std::map<int, long> seen_t_mul;
  long fault_cmd_cycle = -1;
  // a fault that holds from fault_cmd_cycle up to this cycle
  long fault_cmd_until = -1;
  bool swap_fault_expected = false;
  long swap_window_end = -1;
  int swap_faults_seen = 0;
  bool low_fault_expected = false;
  int low_faults_seen = 0;
  std::deque<Beat> beats;
  bool loopback = false;
  int loopback_sel_a = 0;
  int loopback_sel_b = 0;

  // coverage of the final subtraction per m
  std::map<int, std::array<long, 2>> subtraction;
  long commands = 0;
  long products = 0;

  Bench(int argc, char** argv) : context(new VerilatedContext) {
    context->commandArgs(argc, argv);
    top.reset(new Vrpk_mm(context.get()));
    idle_inputs();
    top->zeroize = 0;
    top->rst_n = 0;
    for (int k = 0; k < 4; k++) tick();
    top->rst_n = 1;
    tick();
  }

  void idle_inputs() {
    top->cmd_valid = 0;
    top->cmd_op = 0;
    top->cmd_m = 0;
    top->cmd_a = 0;
    top->cmd_b = 0;
    top->cmd_d = 0;
    top->cmd_sel = 0;
    top->cmd_swap_t = 0;
    top->cmd_swap_f = 1;
    top->cmd_yone = 0;
    top->xin_valid = 0;
    top->xin_sel = 0;
    top->xin_quad = 0;
    for (int k = 0; k < 8; k++) top->xin_data[k] = 0;
  }

  static Vec quad_of(const VlWide<8>& d) {
    Vec v(4);
    for (int k = 0; k < 4; k++) v[k] = static_cast<uint64_t>(d[2 * k]) | (static_cast<uint64_t>(d[2 * k + 1]) << 32);
    return v;
  }

  void tick() {
    int slot = static_cast<int>(cycle % 4);
    top->mem_rdata = read_valid[slot] ? read_data[slot] : rng();
    read_valid[slot] = false;
    if (loopback) top->xin_valid = 0;
    top->clk = 0;
    top->eval();

    bool in_reset = !top->rst_n;
    if (!in_reset) observe();

    top->clk = 1;
    top->eval();
    cycle++;
  }

  void observe() {
    // operand memory
    if (top->mem_en) {
      uint32_t addr = top->mem_addr;
      if (top->mem_we) {
        mem[addr] = top->mem_wdata;
      } else {
        int at = static_cast<int>((cycle + kReadLatency) % 4);
        read_data[at] = mem[addr];
        read_valid[at] = true;
      }
    }

    // done exactly at the latency of each command in flight
    bool due = false;
    for (size_t k = 0; k < inflight.size();) {
      const Pending& p = inflight[k];
      if (p.done == cycle) {
        due = true;
        if (p.op == MUL || p.op == LADDER) seen_t_mul[p.m] = cycle - p.issue;
        if (p.op == MUL_OUT) {
          bool ok = true;
          for (int j = 0; j < p.m; j++) ok = ok && mem[p.out_a + j] == p.a[j] && mem[p.out_b + j] == p.b[j];
          score.expect(ok, "MUL_OUT words in the operand memory", cycle);
        }
        inflight.erase(inflight.begin() + static_cast<long>(k));
      } else {
        k++;
      }
    }
    score.expect(top->done == due, top->done ? "done only at the command latency" : "done missing at the command latency",
                 cycle);
    pending = !inflight.empty();

    bool fault_due = cycle == fault_cmd_cycle || (cycle > fault_cmd_cycle && cycle <= fault_cmd_until);
    score.expect(top->fault_cmd == fault_due, "fault_cmd pulse", cycle);

    if (top->fault_low) {
      low_faults_seen++;
      score.expect(low_fault_expected, "fault_low only after an upset", cycle);
    }

    if (top->fault_swap) {
      swap_faults_seen++;
      score.expect(swap_fault_expected && cycle <= swap_window_end, "fault_swap only on a rail mismatch", cycle);
    }

    // result stream
    while (!beats.empty() && beats.front().cycle < cycle) {
      score.expect(false, "result beat missing", beats.front().cycle);
      beats.pop_front();
    }
    if (top->res_valid) {
      Vec got = quad_of(top->res_data);
      bool ok = !beats.empty() && beats.front().cycle == cycle;
      if (ok) {
        const Beat& b = beats.front();
        ok = b.ctx == top->res_ctx && b.quad == top->res_quad && b.data == got;
        if (!ok && score.errors < 10)
          std::printf("  beat ctx %d quad %d expected %016lx seen %016lx\n", b.ctx, b.quad,
                      static_cast<unsigned long>(b.data[0]), static_cast<unsigned long>(got[0]));
        beats.pop_front();
      }
      score.expect(ok, "result beat", cycle);
      if (loopback) {
        int sel = top->res_ctx ? loopback_sel_b : loopback_sel_a;
        top->xin_valid = 1;
        top->xin_sel = sel;
        top->xin_quad = top->res_quad;
        for (int k = 0; k < 8; k++) top->xin_data[k] = top->res_data[k];
        write_quad(sel, top->res_quad, got);
        top->eval();
      }
    } else if (!beats.empty() && beats.front().cycle == cycle) {
      score.expect(false, "result beat missing", cycle);
      beats.pop_front();
    }
  }

  void finish_loopback() {
    loopback = false;
    top->xin_valid = 0;
  }

  Vec* store(int bit) {
    switch (bit) {
      case SEL_N: return &n;
      case SEL_XA: return &xa;
      case SEL_YA: return &ya;
      case SEL_XB: return &xb;
      default: return &yb;
    }
  }

  void write_quad(int sel, int quad, const Vec& data) {
    for (int bit = 1; bit <= SEL_YB; bit <<= 1)
      if (sel & bit)
        for (int k = 0; k < 4; k++) (*store(bit))[4 * quad + k] = data[k];
  }

  void wait_done() {
    while (pending) tick();
  }

  void wait_until(long at) {
    while (cycle < at) tick();
  }

  static bool is_product(int op) { return op == MUL || op == LADDER || op == MUL_OUT; }

  // the issue rule: any command at the previous product's done and the
  // previous load's done, a product after a LADDER a cycle later; a product
  // after a MUL_OUT when its rows follow the previous rows and its last row
  // comes after the previous product's done
  long earliest(int op, int m) const {
    long at = (is_product(op) && last_op == LADDER) ? last_done + 1 : last_done;
    if (is_product(op) && (last_op == MUL_OUT || last_moving)) {
      long rows = last_issue + static_cast<long>(last_m) * period(last_m);
      long final_read = last_issue + (last_op == MUL_OUT ? latency(MUL_OUT, last_m)
                                                         : t_mul(last_m) + 2 * groups(last_m) - 1);
      long last_row = final_read + 1 - 5 - static_cast<long>(m - 1) * period(m);
      long overlap = std::max(rows, last_row);
      // a moving product is overlapped only before its done
      if (last_op == MUL_OUT || overlap < last_done) at = std::min(at, overlap);
    }
    return std::max(at, load_done);
  }

  // a LOAD of X or Y inside a product: after the previous load, from the
  // fourth cycle after the product's issue, outside any MUL_OUT, with its
  // done two cycles or more ahead of the product's; -1 when the product
  // leaves no room
  long earliest_inside(int m) const {
    long at = std::max({load_done, last_issue + 4, out_done + 1, cycle});
    return (at + latency(LOAD, m) + 2 <= last_done) ? at : -1;
  }

  // a quad load: not during a LOAD, not in a product's issue cycle or the
  // four after it, and not into N while a product runs
  bool quad_allowed(long at, int sel) const {
    bool load_on = at > load_issue && at <= load_done;
    bool copy = at >= last_issue && at <= last_issue + 4;
    bool live = at > last_issue && at <= last_done;
    return !load_on && !copy && !(live && (sel & SEL_N));
  }

  void forget_commands() {
    inflight.clear();
    pending = false;
    last_issue = -1000;
    last_done = 0;
    last_op = LOAD;
    last_moving = false;
    load_issue = -1000;
    load_done = 0;
    out_done = 0;
  }

  // issue in the next cycle; returns the issue cycle
  long issue(int op, int m, int a, int b, int d, int sel, int swap_t, int swap_f, int yone) {
    top->cmd_valid = 1;
    top->cmd_op = op;
    top->cmd_m = m;
    top->cmd_a = a;
    top->cmd_b = b;
    top->cmd_d = d;
    top->cmd_sel = sel;
    top->cmd_swap_t = swap_t;
    top->cmd_swap_f = swap_f;
    top->cmd_yone = yone;
    long at = cycle;
    bool inside = op == LOAD && earliest_inside(m) >= 0 && at >= earliest_inside(m);
    score.expect(at >= earliest(op, m) || (inside && earliest_inside(m) >= 0 && at >= earliest_inside(m)),
                 "command issued within the issue rule", at);
    if (is_product(op) && at < last_done) overlapped++;
    if (at == last_done && last_op == MUL && is_product(op)) forwarded++;
    Pending p{at, at + latency(op, m), op, m, d, b, Vec(), Vec()};
    inflight.push_back(p);
    pending = true;
    if (is_product(op)) {
      last_issue = at;
      last_done = at + latency(op, m);
      last_op = op;
      last_m = m;
      last_moving = op != MUL_OUT && sel != 0;
      if (op == MUL_OUT) out_done = last_done;
    } else {
      if (at < last_done) loaded_inside++;
      load_issue = at;
      load_done = at + latency(op, m);
    }
    commands++;
    tick();
    top->cmd_valid = 0;
    return at;
  }

  void load(int sel, const Vec& v, int m, int base = 1024) {
    for (int j = 0; j < m; j++) mem[base + j] = v[j];
    issue(LOAD, m, base, 0, 0, sel, 0, 1, 0);
    for (int bit = 1; bit <= SEL_YB; bit <<= 1)
      if (sel & bit) *store(bit) = truncate(v, m);
    wait_done();
  }

  void load_xin(int sel, const Vec& v, int m) {
    for (int q = 0; q < groups(m); q++) {
      score.expect(quad_allowed(cycle, sel), "quad load within the issue rule", cycle);
      if (cycle <= last_done) quads_inside++;
      top->xin_valid = 1;
      top->xin_sel = sel;
      top->xin_quad = q;
      Vec quad(4);
      for (int k = 0; k < 4; k++) {
        uint64_t word = (4 * q + k < m) ? v[4 * q + k] : 0;
        quad[k] = word;
        top->xin_data[2 * k] = static_cast<uint32_t>(word);
        top->xin_data[2 * k + 1] = static_cast<uint32_t>(word >> 32);
      }
      write_quad(sel, q, quad);
      tick();
    }
    top->xin_valid = 0;
  }

  void load_w(uint64_t value, int base = 1500) {
    mem[base] = value;
    issue(LOADW, 1, base, 0, 0, 0, 0, 1, 0);
    w = value;
    wait_done();
  }

  void modulus(const Vec& nv, int m, bool via_xin = false) {
    if (via_xin) {
      load_xin(SEL_N, nv, m);
    } else {
      load(SEL_N, nv, m);
    }
    load_w(neg_inverse(nv[0]));
  }

  void operands(const Vec& x_a, const Vec& y_a, const Vec& x_b, const Vec& y_b, int m, bool via_xin = false) {
    if (via_xin) {
      load_xin(SEL_XA, x_a, m);
      load_xin(SEL_YA, y_a, m);
      load_xin(SEL_XB, x_b, m);
      load_xin(SEL_YB, y_b, m);
    } else {
      load(SEL_XA, x_a, m);
      load(SEL_YA, y_a, m);
      load(SEL_XB, x_b, m);
      load(SEL_YB, y_b, m);
    }
  }

  struct Result {
    Mont a, b;
  };

  // a product with the model's expectation; the next command may follow at once
  Result product(int op, int m, int yone = 0, int swap_t = 0, int swap_f = 1, int out_a = 1200,
                 int out_b = 1300, bool wait = true) {
    Result r;
    Vec one = small(1);
    r.a = montgomery(xa, (yone & 1) ? one : ya, n, m);
    r.b = montgomery(xb, (yone & 2) ? one : yb, n, m);
    score.expect(r.a.congruent && r.b.congruent, "model congruence", cycle);
    subtraction[m][r.a.subtracted]++;
    subtraction[m][r.b.subtracted]++;
    products++;

    long at = issue(op, m, 0, out_b, out_a, product_sel, swap_t, swap_f, yone);
    inflight.back().a = r.a.out;
    inflight.back().b = r.b.out;
    long first = at + t_mul(m) + 1;
    for (int j = 0; j < 2 * groups(m); j++) {
      Beat bt;
      bt.cycle = first + j;
      bt.ctx = j & 1;
      bt.quad = j >> 1;
      const Vec& src = bt.ctx ? r.b.out : r.a.out;
      bt.data.assign(src.begin() + 4 * bt.quad, src.begin() + 4 * bt.quad + 4);
      beats.push_back(bt);
    }

    if (op == MUL) {
      xa = ya = r.a.out;
      xb = yb = r.b.out;
    } else if (op == LADDER) {
      swap_fault_expected = swap_t == swap_f;
      swap_window_end = at + latency(op, m);
      Vec u(kWords), v(kWords);
      uint64_t mt = swap_t ? ~0ULL : 0, mf = swap_f ? ~0ULL : 0;
      for (int j = 0; j < kWords; j++) {
        u[j] = (r.a.out[j] & mt) | (r.b.out[j] & mf);
        v[j] = (r.b.out[j] & mt) | (r.a.out[j] & mf);
      }
      xa = u;
      ya = v;
      xb = u;
      yb = u;
    }
    if (wait) wait_done();
    return r;
  }

  void drain_stream() {
    for (int k = 0; k < 40 && !beats.empty(); k++) tick();
    score.expect(beats.empty(), "result stream drained", cycle);
  }
};

// operand classes
Vec pick(int kind, const Vec& n, int m) {
  Bn bn(n, m), r, t;
  BN_CTX* c = bn_ctx();
  switch (kind) {
    case 0: return small(0);
    case 1: return small(1);
    case 2: {
      Vec v = n;
      v[0] -= 1;
      return v;
    }
    case 3: {
      BN_set_bit(r.p, 64 * m);
      BN_mod_inverse(t.p, r.p, bn.p, c);
      return t.vec();
    }
    case 4: {
      Vec v(kWords, 0);
      for (int j = 0; j < m; j++) v[j] = ~0ULL;
      return v;
    }
    case 5: {
      // R mod N, the Montgomery form of 1, and small multiples of it
      BN_set_bit(r.p, 64 * m);
      BN_mul_word(r.p, 1 + rng() % 3);
      BN_nnmod(t.p, r.p, bn.p, c);
      return t.vec();
    }
    case 6: {
      Vec v = below(n, m);
      int start = static_cast<int>(rng() % m);
      int run = 1 + static_cast<int>(rng() % m);
      for (int j = start; j < std::min(m, start + run); j++) v[j] = 0;
      return v;
    }
    case 7: return small(rng() % 4);
    default: return below(n, m);
  }
}

void run_random(Bench& b, int m, int count) {
  for (int k = 0; k < count; k++) {
    int clear = (rng() % 4 == 0) ? 1 + static_cast<int>(rng() % 9) : 0;
    Vec nv = random_modulus(m, clear);
    bool xin = rng() % 3 == 0;
    b.modulus(nv, m, xin);
    b.operands(below(nv, m), below(nv, m), below(nv, m), below(nv, m), m, xin);
    int op = (k % 3 == 0) ? MUL : (k % 3 == 1) ? LADDER : MUL_OUT;
    int yone = (rng() % 5 == 0) ? static_cast<int>(rng() % 4) : 0;
    int s = static_cast<int>(rng() % 2);
    b.product(op, m, yone, s, !s);
    // dependent product on the written-back stores
    if (op != MUL_OUT) b.product(MUL, m);
  }
}

void run_directed(Bench& b, int m) {
  Vec nv = random_modulus(m);
  b.modulus(nv, m);
  for (int ka = 0; ka <= 8; ka++) {
    int kb = (ka + 3) % 9;
    b.operands(pick(ka, nv, m), pick((ka + 5) % 9, nv, m), pick(kb, nv, m), pick(ka, nv, m), m);
    b.product(MUL_OUT, m);
  }
}

// search the model for operands that need the subtraction and ones that do
// not, and run both
void run_subtraction(Bench& b, int m) {
  for (int want = 0; want < 2; want++) {
    for (int tries = 0; tries < 400; tries++) {
      Vec nv = random_modulus(m, static_cast<int>(rng() % 3));
      Vec x = below(nv, m), y = below(nv, m);
      if (montgomery(x, y, nv, m).subtracted != (want == 1)) continue;
      b.modulus(nv, m);
      b.operands(x, y, y, x, m);
      b.product(MUL, m);
      break;
    }
  }
}

// Montgomery ladder x^e in the Montgomery domain against BN_mod_exp
void run_ladder(Bench& b, int m, int bits, bool back_to_back) {
  Vec nv = random_modulus(m, static_cast<int>(rng() % 2));
  Bn bn(nv, m), r, xm, e, want, one_m, x;
  BN_CTX* c = bn_ctx();
  BN_set_bit(r.p, 64 * m);
  BN_rand_range(x.p, bn.p);
  BN_mod_mul(xm.p, x.p, r.p, bn.p, c);
  BN_nnmod(one_m.p, r.p, bn.p, c);
  std::vector<int> e_bits(bits);
  for (int k = 0; k < bits; k++) e_bits[k] = (k == 0) ? 1 : static_cast<int>(rng() % 2);
  for (int k = 0; k < bits; k++)
    if (e_bits[k]) BN_set_bit(e.p, bits - 1 - k);
  BN_mod_exp(want.p, x.p, e.p, bn.p, c);
  BN_mod_mul(want.p, want.p, r.p, bn.p, c);

  b.modulus(nv, m);
  // state (R0, R1) = (1, x); U holds R_b for the first bit
  Vec r0 = one_m.vec(), r1 = xm.vec();
  int bit = e_bits[0];
  Vec u = bit ? r1 : r0, v = bit ? r0 : r1;
  b.load(SEL_XA | SEL_XB | SEL_YB, u, m);
  b.load(SEL_YA, v, m);
  int swaps[2] = {0, 0};
  Bench::Result res;
  for (int k = 0; k < bits; k++) {
    int next = (k + 1 < bits) ? e_bits[k + 1] : 0;
    int s = bit ^ next;
    swaps[s]++;
    res = b.product(LADDER, m, 0, s, !s, 1200, 1300, !back_to_back);
    if (back_to_back) b.wait_done();
    bit = next;
  }
  b.drain_stream();
  // the last step squared R_b into B and formed R0 R1 in A
  int last = e_bits[bits - 1];
  const Vec& r0_out = last ? res.a.out : res.b.out;
  Bn got(r0_out, m);
  b.score.expect(BN_cmp(got.p, want.p) == 0, "ladder result against BN_mod_exp", b.cycle);
  b.score.expect((swaps[0] > 0 && swaps[1] > 0) || bits < 4, "ladder used both swap directions", b.cycle);
}

void run_swap_fault(Bench& b, int m) {
  for (int rail = 0; rail < 2; rail++) {
    Vec nv = random_modulus(m);
    b.modulus(nv, m);
    b.operands(below(nv, m), below(nv, m), below(nv, m), below(nv, m), m);
    int before = b.swap_faults_seen;
    b.product(LADDER, m, 0, rail, rail);
    b.drain_stream();
    b.score.expect(b.swap_faults_seen == before + 1, "fault_swap raised once on equal rails", b.cycle);
    b.swap_fault_expected = false;
    // the stores hold the model's masked words; one more product checks them
    b.product(MUL, m);
  }
}

// an upset of lane 1's product in a group 0 row reaches column 1, which the
// next row drops as its column 0 after taking its quotient from its own copy.
// A bit that was clear is set, so the error is positive, the product comes
// out unchanged, and only fault_low shows the upset
void run_low_fault(Bench& b, int m) {
  Vec nv = random_modulus(m);
  b.modulus(nv, m);
  b.operands(below(nv, m), below(nv, m), below(nv, m), below(nv, m), m);
  Vrpk_mm___024root* r = b.top->rootp;
  int before = b.low_faults_seen;
  b.product(MUL, m, 0, 0, 1, 1200, 1300, false);
  // stage 4 of the pipeline, declared from 1, is element 3 of the model's arrays
  while (!(r->rpk_mm__DOT__pipe_valid[3] && !r->rpk_mm__DOT__pipe_ctx[3] && r->rpk_mm__DOT__pipe_group[3] == 0 &&
           !r->rpk_mm__DOT__pipe_last_row[3]))
    b.tick();

  VlWide<4>& product = r->rpk_mm__DOT__g_lane__BRA__1__KET____DOT__u_xy__DOT__product_reg;
  int bit = 8;
  while (bit < 31 && ((product[1] >> bit) & 1)) bit++;
  product[1] |= 1u << bit;
  b.low_fault_expected = true;
  b.wait_done();
  b.drain_stream();
  b.score.expect(b.low_faults_seen == before + 1, "fault_low raised once after the lane upset", b.cycle);
  b.low_fault_expected = false;

  // the stores hold the model's words
  b.product(MUL, m);
  b.drain_stream();
}

// a pending mark set while idle would move YB's second copy over the store at
// the next product. Its inverted copy disagrees, so fault_cmd rises at the
// next edge and stays until the zeroization that the alarm brings
void run_pending_fault(Bench& b, int m) {
  Vec nv = random_modulus(m);
  b.modulus(nv, m);
  b.operands(below(nv, m), below(nv, m), below(nv, m), below(nv, m), m);
  b.product(MUL, m);
  b.drain_stream();

  Vrpk_mm___024root* r = b.top->rootp;
  r->rpk_mm__DOT__pending_reg |= 1u << 4;
  b.fault_cmd_cycle = b.cycle + 1;
  b.tick();
  b.top->zeroize = 1;
  b.forget_commands();
  b.tick();
  b.top->zeroize = 0;
  b.fault_cmd_cycle = -1;
  b.tick();
  b.tick();
  b.score.expect(r->rpk_mm__DOT__pending_reg == 0, "zeroization clears the pending marks", b.cycle);

  b.n = b.xa = b.ya = b.xb = b.yb = Vec(kWords, 0);
  b.modulus(nv, m);
  b.operands(below(nv, m), below(nv, m), below(nv, m), below(nv, m), m);
  b.product(MUL, m);
  b.drain_stream();
}

void run_reset(Bench& b, int m) {
  Vec nv = random_modulus(m);
  b.modulus(nv, m);
  b.operands(below(nv, m), below(nv, m), below(nv, m), below(nv, m), m);
  b.issue(MUL, m, 0, 0, 0, 0, 0, 1, 0);
  for (long k = 0; k < t_mul(m) / 2; k++) b.tick();
  b.top->rst_n = 0;
  b.forget_commands();
  b.beats.clear();
  b.tick();
  b.tick();
  b.top->rst_n = 1;
  b.tick();
  // the product never wrote back, so the stores are unchanged
  b.product(MUL, m);
  b.product(MUL_OUT, m);
  b.drain_stream();
}

void run_busy_command(Bench& b, int m) {
  Vec nv = random_modulus(m);
  b.modulus(nv, m);
  b.operands(below(nv, m), below(nv, m), below(nv, m), below(nv, m), m);
  b.product(MUL, m, 0, 0, 1, 1200, 1300, false);
  for (int k = 0; k < 10; k++) b.tick();
  // N, W and a LOAD whose done would reach the product's stay refused
  const int ops[] = {LOAD, LOADW, LOAD};
  const int sels[] = {SEL_N | SEL_XA, 0, SEL_XA};
  for (int k = 0; k < 3; k++) {
    if (k == 2) b.wait_until(b.last_done - latency(LOAD, m) - 1);
    b.top->cmd_valid = 1;
    b.top->cmd_op = ops[k];
    b.top->cmd_m = m;
    b.top->cmd_sel = sels[k];
    b.fault_cmd_cycle = b.cycle + 1;
    b.tick();
    b.top->cmd_valid = 0;
    b.tick();
  }
  b.fault_cmd_cycle = -1;
  b.wait_done();
  // a quad load into N inside a product, and one in the cycles after an issue
  b.product(MUL, m, 0, 0, 1, 1200, 1300, false);
  for (int k = 0; k < 6; k++) b.tick();
  for (int sel : {SEL_N, SEL_XA}) {
    b.top->xin_valid = 1;
    b.top->xin_sel = sel;
    b.top->xin_quad = 0;
    b.fault_cmd_cycle = b.cycle + 1;
    b.tick();
    b.top->xin_valid = 0;
    b.tick();
    b.fault_cmd_cycle = -1;
    if (sel == SEL_N) {
      b.wait_done();
      b.product(MUL, m, 0, 0, 1, 1200, 1300, false);
      b.top->xin_valid = 0;
    }
  }
  b.wait_done();
  b.product(MUL, m);
  b.drain_stream();
}

// an undefined operation or a length out of range is refused and flagged
void run_illegal(Bench& b) {
  const int ops[] = {7, MUL, MUL_OUT, LOAD};
  const int lengths[] = {8, 3, 65, 0};
  for (int k = 0; k < 4; k++) {
    b.top->cmd_valid = 1;
    b.top->cmd_op = ops[k];
    b.top->cmd_m = lengths[k];
    b.top->cmd_sel = SEL_XA;
    b.fault_cmd_cycle = b.cycle + 1;
    b.tick();
    b.top->cmd_valid = 0;
    for (int g = 0; g < 3; g++) {
      b.score.expect(!b.top->busy, "refused command leaves the unit idle", b.cycle);
      b.tick();
    }
  }
  b.fault_cmd_cycle = -1;
}

void run_zeroize(Bench& b, int m) {
  Vec nv = random_modulus(m);
  b.modulus(nv, m);
  b.operands(below(nv, m), below(nv, m), below(nv, m), below(nv, m), m);
  b.issue(MUL, m, 0, 0, 0, 0, 0, 1, 0);
  for (long k = 0; k < t_mul(m) / 3; k++) b.tick();
  b.top->zeroize = 1;
  b.forget_commands();
  b.beats.clear();
  b.tick();
  b.top->zeroize = 0;
  long bound = 0;
  while (b.top->zeroize_busy && bound < 100) {
    b.tick();
    bound++;
  }
  b.score.expect(bound <= 2, "zeroization bound", b.cycle);
  b.score.expect(!b.top->busy, "zeroization stops the command", b.cycle);
  // every store reads zero: N and W are loaded again, X and Y are not
  b.n = b.xa = b.ya = b.xb = b.yb = Vec(kWords, 0);
  b.modulus(nv, m);
  Bench::Result r = b.product(MUL_OUT, m);
  bool zero = true;
  for (int j = 0; j < kWords; j++) zero = zero && r.a.out[j] == 0 && r.b.out[j] == 0;
  b.score.expect(zero, "model expects zero after zeroization", b.cycle);
  b.drain_stream();
}

// an upset of the start count or of its complement raises fault_cmd in the
// next cycle; the unit is then zeroized as the fault monitor would
void start_upset(Bench& b, int m, bool complement, bool idle) {
  Vec nv = random_modulus(m);
  b.modulus(nv, m);
  b.operands(below(nv, m), below(nv, m), below(nv, m), below(nv, m), m);
  if (!idle) {
    b.issue(MUL, m, 0, 0, 0, 0, 0, 1, 0);
    b.tick();
  }
  Vrpk_mm___024root* r = b.top->rootp;
  if (complement)
    r->rpk_mm__DOT__u_ctrl__DOT__start_count_n_reg ^= 1;
  else
    r->rpk_mm__DOT__u_ctrl__DOT__start_count_reg ^= 4;
  b.fault_cmd_cycle = b.cycle + 1;
  b.tick();
  b.tick();
  b.fault_cmd_cycle = -1;
  b.top->zeroize = 1;
  b.forget_commands();
  b.beats.clear();
  b.tick();
  b.top->zeroize = 0;
  while (b.top->zeroize_busy) b.tick();
  b.score.expect(!b.top->busy, "zeroization stops the upset product", b.cycle);
  b.n = b.xa = b.ya = b.xb = b.yb = Vec(kWords, 0);
  b.modulus(nv, m);
  b.operands(below(nv, m), below(nv, m), below(nv, m), below(nv, m), m);
  b.product(MUL_OUT, m);
  b.drain_stream();
}

void run_start_upsets(Bench& b, int m) {
  start_upset(b, m, false, true);
  start_upset(b, m, false, false);
  start_upset(b, m, true, true);
}

// The operation and the write-back cycle of a product are held with their
// complements while it waits for its rows, while its rows issue and in its
// tail, and the write-back mark in its tail. A flip of any bit of either copy raises fault_cmd in the next cycle
// and holds it until the zeroization that the alarm brings
enum Stage { kNext, kRow, kTail };

void held_upset(Bench& b, int m, int op, Stage stage, bool complement, bool write_back, int bit,
                bool keep = false) {
  Vec nv = random_modulus(m);
  b.modulus(nv, m);
  b.operands(below(nv, m), below(nv, m), below(nv, m), below(nv, m), m);
  b.product(op, m, 0, op == LADDER, op != LADDER, 1200, 1300, false);

  Vrpk_mm___024root* r = b.top->rootp;
  if (stage == kRow)
    while (!r->rpk_mm__DOT__u_ctrl__DOT__sched_on_reg) b.tick();
  if (stage == kTail)
    while (!r->rpk_mm__DOT__u_ctrl__DOT__busy_reg) b.tick();
  CData* ops[3][2] = {{&r->rpk_mm__DOT__u_ctrl__DOT__next_op_reg, &r->rpk_mm__DOT__u_ctrl__DOT__next_op_n_reg},
                      {&r->rpk_mm__DOT__u_ctrl__DOT__row_op_reg, &r->rpk_mm__DOT__u_ctrl__DOT__row_op_n_reg},
                      {&r->rpk_mm__DOT__u_ctrl__DOT__op_reg, &r->rpk_mm__DOT__u_ctrl__DOT__op_n_reg}};
  SData* cycles[3][2] = {
      {&r->rpk_mm__DOT__u_ctrl__DOT__next_t_mul_reg, &r->rpk_mm__DOT__u_ctrl__DOT__next_t_mul_n_reg},
      {&r->rpk_mm__DOT__u_ctrl__DOT__row_t_mul_reg, &r->rpk_mm__DOT__u_ctrl__DOT__row_t_mul_n_reg},
      {&r->rpk_mm__DOT__u_ctrl__DOT__t_mul_reg, &r->rpk_mm__DOT__u_ctrl__DOT__t_mul_n_reg}};
  CData* keeps[2] = {&r->rpk_mm__DOT__u_ctrl__DOT__keep_reg, &r->rpk_mm__DOT__u_ctrl__DOT__keep_n_reg};
  if (keep)
    *keeps[complement] ^= 1;
  else if (write_back)
    *cycles[stage][complement] ^= static_cast<SData>(1u << bit);
  else
    *ops[stage][complement] ^= static_cast<CData>(1u << bit);

  b.fault_cmd_cycle = b.cycle + 1;
  b.fault_cmd_until = b.cycle + 3;
  b.tick();
  b.tick();
  b.tick();
  b.top->zeroize = 1;
  b.forget_commands();
  b.beats.clear();
  b.tick();
  b.top->zeroize = 0;
  b.fault_cmd_cycle = -1;
  b.fault_cmd_until = -1;
  while (b.top->zeroize_busy) b.tick();
  b.score.expect(!b.top->busy, "zeroization stops the upset product", b.cycle);

  // the unit runs on with the model's words
  b.n = b.xa = b.ya = b.xb = b.yb = Vec(kWords, 0);
  b.modulus(nv, m);
  b.operands(below(nv, m), below(nv, m), below(nv, m), below(nv, m), m);
  b.product(MUL_OUT, m);
  b.drain_stream();
}

void run_held_upsets(Bench& b, int m) {
  const int ops[] = {MUL, LADDER, MUL_OUT};
  int round = 0;
  for (Stage stage : {kNext, kRow, kTail})
    for (bool complement : {false, true}) {
      for (int bit = 0; bit < 4; bit++) held_upset(b, m, ops[round++ % 3], stage, complement, false, bit);
      for (int bit = 0; bit < 12; bit++) held_upset(b, m, ops[round++ % 3], stage, complement, true, bit);
    }
  // the write-back mark of the tail
  for (bool complement : {false, true})
    for (int op : ops) held_upset(b, m, op, kTail, complement, false, 0, true);
}

// the result stream of one product loaded back through the crossbar port
void run_loopback(Bench& b, int m) {
  Vec nv = random_modulus(m);
  b.modulus(nv, m);
  b.operands(below(nv, m), below(nv, m), below(nv, m), below(nv, m), m);
  b.loopback = true;
  b.loopback_sel_a = SEL_XA | SEL_YB;
  b.loopback_sel_b = SEL_YA | SEL_XB;
  b.product(MUL, m);
  b.drain_stream();
  b.finish_loopback();
  b.product(MUL, m);
  b.product(LADDER, m, 1, 1, 0);
  b.drain_stream();
}

// two products with different m sharing stores: a short load must read as
// zero above its m in a longer product
void run_mixed_m(Bench& b) {
  Vec nv = random_modulus(8);
  b.load(SEL_XA | SEL_YA | SEL_XB | SEL_YB, random_vec(16), 16);
  b.modulus(nv, 8);
  b.load(SEL_XA, below(nv, 8), 5);
  b.load(SEL_YA, below(nv, 8), 8);
  b.load(SEL_XB, below(nv, 8), 6);
  b.load(SEL_YB, below(nv, 8), 7);
  b.product(MUL, 8);
  b.drain_stream();
}

// commands at the earliest cycle of the issue rule or after a random gap:
// independent MUL_OUT pairs overlapped, dependent MUL and LADDER products at
// the previous done, and loads of fresh operands between them
void run_overlap(Bench& b, int m, int count) {
  Vec nv = random_modulus(m, (rng() % 2 == 0) ? 0 : 1 + static_cast<int>(rng() % 5));
  b.modulus(nv, m);
  b.operands(below(nv, m), below(nv, m), below(nv, m), below(nv, m), m);
  long before = b.overlapped;
  long forwarded = b.forwarded;
  for (int k = 0; k < count; k++) {
    // the first four are an independent pair after an independent pair and
    // a dependent product after a dependent product, with no gap
    int choice = (k < 2) ? 1 : (k < 4) ? 6 : static_cast<int>(rng() % 10);
    long gap = (k >= 4 && rng() % 3 == 0) ? static_cast<long>(rng() % 12) : 0;
    if (choice == 0) {
      int sel = 2 << (rng() % 4);
      if (rng() % 2) sel |= 2 << (rng() % 4);
      Vec v = below(nv, m);
      b.wait_until(b.earliest(LOAD, m) + gap);
      for (int j = 0; j < m; j++) b.mem[1024 + j] = v[j];
      b.issue(LOAD, m, 1024, 0, 0, sel, 0, 1, 0);
      for (int bit = 1; bit <= SEL_YB; bit <<= 1)
        if (sel & bit) *b.store(bit) = truncate(v, m);
      continue;
    }
    int op = (choice < 5) ? MUL_OUT : (choice < 8) ? MUL : LADDER;
    int yone = (rng() % 6 == 0) ? static_cast<int>(rng() % 4) : 0;
    int s = static_cast<int>(rng() % 2);
    b.wait_until(b.earliest(op, m) + gap);
    int out = 1100 + 128 * (k % 3);
    b.product(op, m, yone, s, !s, out, out + 64, false);
  }
  b.wait_done();
  b.drain_stream();
  b.score.expect(b.overlapped > before, "some command overlapped the one before", b.cycle);
  b.score.expect(b.forwarded > forwarded, "some product took a forwarded result", b.cycle);
}

// MUL_OUT products of different lengths back to back, so that the rule
// waits for a long product's output words before a short one resolves
void run_overlap_lengths(Bench& b, int count) {
  const int lengths[] = {4, 6, 9, 16, 32, 64};
  Vec nv = random_modulus(64);
  b.modulus(nv, 64);
  b.operands(random_vec(64), random_vec(64), random_vec(64), random_vec(64), 64);
  for (int k = 0; k < count; k++) {
    int m = lengths[rng() % 6];
    int op = (rng() % 4 == 0) ? MUL : MUL_OUT;
    long gap = (rng() % 3 == 0) ? static_cast<long>(rng() % 8) : 0;
    b.wait_until(b.earliest(op, m) + gap);
    b.product(op, m, 0, 0, 1, 1100 + 128 * (k % 3), 1164 + 128 * (k % 3), false);
  }
  b.wait_done();
  b.drain_stream();
}

// products that move their results, the second issued m P(m) cycles after
// the first while the first one's quads are still due. Each returns its done
// and its quads at its own latency. The first writes nothing back, so YA and
// YB, which the second one's loads leave alone, keep the first one's
// operands. A third product issued at the second one's done reads its
// write-back. A product one cycle ahead of the pair period is dropped
void run_moving_pairs(Bench& b, int m, int count) {
  Vec nv = random_modulus(m, (rng() % 2 == 0) ? 0 : 1 + static_cast<int>(rng() % 5));
  b.modulus(nv, m);
  long before = b.overlapped;
  for (int k = 0; k < count; k++) {
    b.operands(below(nv, m), below(nv, m), below(nv, m), below(nv, m), m);
    Vec ya0 = b.ya;
    Vec yb0 = b.yb;
    int first = (k % 2) ? LADDER : MUL;
    int s = static_cast<int>(rng() % 2);
    b.product_sel = 1 + static_cast<int>(rng() % 31);
    b.product(first, m, 0, s, !s, 1200, 1300, false);
    long first_issue = b.last_issue;
    long first_done = b.last_done;

    // new XA and XB by quads into the copies, after the copy window
    b.wait_until(first_issue + 5);
    b.load_xin(SEL_XA, below(nv, m), m);
    b.load_xin(SEL_XB, below(nv, m), m);
    b.ya = ya0;
    b.yb = yb0;

    long pair = first_issue + static_cast<long>(m) * period(m);
    b.score.expect(b.earliest(MUL, m) == pair, "pair period of moving products", b.cycle);
    b.score.expect(pair < first_done, "pair period ahead of the first done", b.cycle);
    if (k == 0) {
      b.wait_until(pair - 1);
      b.top->cmd_valid = 1;
      b.top->cmd_op = MUL;
      b.top->cmd_m = m;
      b.top->cmd_sel = SEL_XA;
      b.fault_cmd_cycle = b.cycle + 1;
      b.tick();
      b.top->cmd_valid = 0;
    }
    b.wait_until(pair + ((k >= 2 && rng() % 2) ? static_cast<long>(rng() % (first_done - pair)) : 0));
    b.product_sel = 1 + static_cast<int>(rng() % 31);
    b.product(MUL, m, 0, 0, 1, 1200, 1300, false);
    b.fault_cmd_cycle = -1;

    // the dependent third product at the second one's done
    b.product_sel = 0;
    b.wait_until(b.last_done);
    b.product(MUL, m, 0, 0, 1, 1200, 1300, true);
    b.drain_stream();
  }
  b.score.expect(b.overlapped >= before + count, "moving products overlapped", b.cycle);
}

// a command one cycle ahead of the issue rule is dropped with fault_cmd, and
// the commands in flight finish unchanged
void run_rule_faults(Bench& b, int m) {
  Vec nv = random_modulus(m);
  b.modulus(nv, m);
  b.operands(below(nv, m), below(nv, m), below(nv, m), below(nv, m), m);
  const int early_ops[] = {MUL, MUL_OUT, LOAD, LOADW};
  for (int first : {MUL, MUL_OUT, LADDER}) {
    for (int early : early_ops) {
      b.product(first, m, 0, 1, 0, 1200, 1300, false);
      long at = b.earliest(early, m) - 1;
      b.wait_until(at);
      b.top->cmd_valid = 1;
      b.top->cmd_op = early;
      b.top->cmd_m = m;
      b.top->cmd_sel = SEL_XA;
      b.fault_cmd_cycle = b.cycle + 1;
      b.tick();
      b.top->cmd_valid = 0;
      b.tick();
      b.fault_cmd_cycle = -1;
      // the rule still allows the dropped command at its own earliest cycle
      if (early == MUL || early == MUL_OUT) {
        b.wait_until(b.earliest(early, m));
        b.product(early, m, 0, 0, 1, 1200, 1300, false);
      }
      b.wait_done();
    }
  }
  b.drain_stream();
}

// loads of the next product's operands while a product runs: LOADs from the
// operand memory and quad loads at random cycles inside MUL and LADDER,
// quad loads inside MUL_OUT, then the next product at the earliest cycle or
// after a random stall
void run_inside(Bench& b, int m, int count) {
  Vec nv = random_modulus(m, (rng() % 2 == 0) ? 0 : 1 + static_cast<int>(rng() % 5));
  b.modulus(nv, m);
  b.operands(below(nv, m), below(nv, m), below(nv, m), below(nv, m), m);
  long loads = b.loaded_inside;
  long quads = b.quads_inside;
  for (int k = 0; k < count; k++) {
    int choice = static_cast<int>(rng() % 10);
    int op = (choice < 4) ? MUL_OUT : (choice < 7) ? MUL : LADDER;
    int yone = (rng() % 8 == 0) ? static_cast<int>(rng() % 4) : 0;
    int s = static_cast<int>(rng() % 2);
    long gap = (rng() % 3 == 0) ? static_cast<long>(rng() % 10) : 0;
    b.wait_until(b.earliest(op, m) + gap);
    int out = 1100 + 128 * (k % 3);
    b.product(op, m, yone, s, !s, out, out + 64, false);
    long issued = b.last_issue;

    // fresh operands for some stores, each by LOAD or by quads
    int stores = static_cast<int>(rng() % 16);
    for (int bit = SEL_XA; bit <= SEL_YB; bit <<= 1) {
      if (!(stores & (bit >> 1))) continue;
      Vec v = below(nv, m);
      bool by_load = op != MUL_OUT && rng() % 2 == 0;
      if (by_load) {
        long at = b.earliest_inside(m);
        if (at < 0) continue;
        b.wait_until(at + static_cast<long>(rng() % 3));
        if (b.earliest_inside(m) < 0) continue;
        int base = 1500 + 64 * (bit & 3);
        for (int j = 0; j < m; j++) b.mem[base + j] = v[j];
        b.issue(LOAD, m, base, 0, 0, bit, 0, 1, 0);
        *b.store(bit) = truncate(v, m);
      } else {
        long at = std::max(b.cycle, std::max(b.load_done + 1, issued + 5));
        b.wait_until(at + static_cast<long>(rng() % 4));
        b.load_xin(bit, v, m);
      }
    }
  }
  b.wait_done();
  b.drain_stream();
  b.score.expect(b.loaded_inside > loads || m > 32, "some LOAD ran inside a product", b.cycle);
  b.score.expect(b.quads_inside > quads, "some quad load came inside a product", b.cycle);
}

// figures, measured from the simulation
struct Probe {
  std::vector<long> row_a;
  std::vector<long> quot_a;
  std::vector<long> issues;
};

void sample(Bench& b, Probe& p) {
  Vrpk_mm___024root* r = b.top->rootp;
  if (r->rpk_mm__DOT__u_quot__DOT__row_valid && !r->rpk_mm__DOT__u_quot__DOT__row_ctx)
    p.row_a.push_back(b.cycle);
  if (r->rpk_mm__DOT__u_quot__DOT__q4_valid_reg && !r->rpk_mm__DOT__u_quot__DOT__q4_ctx_reg)
    p.quot_a.push_back(b.cycle + 1);
  if (r->rpk_mm__DOT__u_ctrl__DOT__issue_valid) p.issues.push_back(b.cycle);
}

void probe_tick(Bench& b, Probe& p) {
  b.top->clk = 0;
  b.top->eval();
  sample(b, p);
  b.tick();
}

struct Chain {
  std::vector<long> issued;
  std::vector<long> done;
};

// back-to-back products, each issued at the earliest cycle of the issue
// rule: a MUL at the previous done, a LADDER a cycle later, a MUL_OUT one row
// schedule after the previous MUL_OUT
Chain chain(Bench& b, Probe& p, int op, int m, int count) {
  Chain c;
  Vec nv = random_modulus(m);
  b.modulus(nv, m);
  b.operands(below(nv, m), below(nv, m), below(nv, m), below(nv, m), m);
  p = Probe();
  for (int k = 0; k < count; k++) {
    while (b.cycle < b.earliest(op, m)) {
      bool d = b.top->done;
      long now = b.cycle;
      probe_tick(b, p);
      if (d) c.done.push_back(now);
    }
    // the issue cycle itself can carry the previous done
    b.top->clk = 0;
    b.top->eval();
    sample(b, p);
    if (b.top->done) c.done.push_back(b.cycle);
    c.issued.push_back(b.cycle);
    b.product(op, m, 0, k & 1, !(k & 1), 1200 + 64 * (k & 1), 1400 + 64 * (k & 1), false);
  }
  while (b.pending) {
    bool d = b.top->done;
    long now = b.cycle;
    probe_tick(b, p);
    if (d) c.done.push_back(now);
  }
  for (int k = 0; k < 40; k++) probe_tick(b, p);
  return c;
}

// independent MUL_OUT pairs, each on four operands that quad loads bring in
// while the previous pair runs
Chain chain_fresh(Bench& b, int m, int count) {
  Chain c;
  Vec nv = random_modulus(m);
  b.modulus(nv, m);
  b.operands(below(nv, m), below(nv, m), below(nv, m), below(nv, m), m);
  long quads = b.quads_inside;
  for (int k = 0; k < count; k++) {
    b.wait_until(b.earliest(MUL_OUT, m));
    c.issued.push_back(b.cycle);
    b.product(MUL_OUT, m, 0, 0, 1, 1200 + 64 * (k & 1), 1400 + 64 * (k & 1), false);
    b.wait_until(c.issued.back() + 5);
    for (int bit = SEL_XA; bit <= SEL_YB; bit <<= 1) b.load_xin(bit, below(nv, m), m);
  }
  while (b.pending) {
    if (b.top->done) c.done.push_back(b.cycle);
    b.tick();
  }
  b.drain_stream();
  // every load after the first pair must have come inside a product
  if (b.quads_inside - quads < 4 * (count - 1)) c.issued.clear();
  return c;
}

struct Table {
  bool complete = true;

  void line(const char* what, long seen, const char* plan, bool within) {
    std::printf("%-48s %6ld   plan %-14s %s\n", what, seen, plan, within ? "within" : "over");
  }

  // a figure whose event never happened fails the run instead of printing a number
  void missing(const char* what, const char* plan) {
    std::printf("%-48s %6s   plan %-14s not seen\n", what, "-", plan);
    complete = false;
  }

  void figure(const char* what, bool observed, long seen, const char* plan, long limit) {
    if (observed) line(what, seen, plan, limit < 0 || seen <= limit);
    else missing(what, plan);
  }
};

int run_figures(Bench& b) {
  Probe p;
  Table t;

  Chain c4 = chain(b, p, MUL, 4, 4);
  long loop = 0, row_period = 0, turnaround4 = 0;
  // the last row of a product computes no quotient
  bool loop_seen = p.row_a.size() == 4 * 3;
  for (size_t i = 0; i + 1 < p.row_a.size(); i++) {
    // quotient t_(i+1) becomes available after t_i entered the quotient path
    long after = -1;
    for (long q : p.quot_a)
      if (q > p.row_a[i]) {
        after = q;
        break;
      }
    if (after < 0) loop_seen = false;
    else loop = std::max(loop, after - p.row_a[i]);
    long gap = p.row_a[i + 1] - p.row_a[i];
    row_period = (i == 0) ? gap : std::min(row_period, gap);
    turnaround4 = std::max(turnaround4, gap);
  }
  bool c4_seen = c4.done.size() == 4 && c4.issued.size() == 4;
  long dependent4 = c4_seen ? c4.issued[1] - c4.issued[0] : 0;
  long latency4 = c4_seen ? c4.done[0] - c4.issued[0] : 0;

  Chain o4 = chain(b, p, MUL_OUT, 4, 4);
  bool o4_seen = o4.done.size() == 4 && o4.issued.size() == 4;
  long pair4 = o4_seen ? o4.issued[1] - o4.issued[0] : 0;

  Chain f4 = chain_fresh(b, 4, 4);
  bool f4_seen = f4.issued.size() == 4;
  long fresh4 = f4_seen ? f4.issued[3] - f4.issued[2] : 0;

  Chain c16 = chain(b, p, LADDER, 16, 3);
  bool c16_seen = c16.done.size() == 3 && c16.issued.size() == 3;
  long step16 = c16_seen ? c16.issued[1] - c16.issued[0] : 0;
  long product16 = c16_seen ? c16.done[0] - c16.issued[0] : 0;
  // cycles without an issue slot between the last row of one product and
  // the first row of the next, over every slot of the three products
  long turnaround16 = 0;
  bool slots16_seen = p.issues.size() == 3 * 16 * 2 * static_cast<size_t>(groups(16));
  for (size_t i = 0; i + 1 < p.issues.size(); i++)
    turnaround16 = std::max(turnaround16, p.issues[i + 1] - p.issues[i] - 1);

  Chain o16 = chain(b, p, MUL_OUT, 16, 2);
  bool o16_seen = o16.done.size() == 2 && o16.issued.size() == 2;
  long pair16 = o16_seen ? o16.issued[1] - o16.issued[0] : 0;

  Chain c32 = chain(b, p, LADDER, 32, 2);
  bool c32_seen = c32.done.size() == 2 && c32.issued.size() == 2;
  long step32 = c32_seen ? c32.issued[1] - c32.issued[0] : 0;

  Chain c64 = chain(b, p, MUL, 64, 2);
  bool c64_seen = c64.done.size() == 2 && c64.issued.size() == 2;
  long single64 = c64_seen ? c64.done[0] - c64.issued[0] : 0;
  long step64 = c64_seen ? c64.issued[1] - c64.issued[0] : 0;

  Chain o64 = chain(b, p, MUL_OUT, 64, 2);
  bool o64_seen = o64.done.size() == 2 && o64.issued.size() == 2;
  long pair64 = o64_seen ? o64.issued[1] - o64.issued[0] : 0;

  t.figure("quotient loop t_i -> t_(i+1), cycles", loop_seen, loop, "<= 6 (aim 5)", 6);
  t.figure("row period at m=4, cycles", loop_seen, row_period, "6", 6);
  t.figure("row 0 of a product after row m-1 of the last, m=4", loop_seen, turnaround4, "-", -1);
  t.figure("dependent product at m=4, issue to issue", c4_seen, dependent4, "about 30", 30);
  t.figure("product at m=4, issue to done", c4_seen, latency4, "-", -1);
  t.figure("pair period at m=4, MUL_OUT to MUL_OUT", o4_seen, pair4, "24", 24);
  t.figure("pair period at m=4, new operands for every pair", f4_seen, fresh4, "<= 24", 24);
  t.figure("product at m=16, issue to done", c16_seen, product16, "-", -1);
  t.figure("ladder step at m=16, issue to issue", c16_seen, step16, "<= 144", 144);
  t.figure("turnaround at m=16, idle issue cycles", slots16_seen, turnaround16, "<= 16", 16);
  t.figure("pair period at m=16, MUL_OUT to MUL_OUT", o16_seen, pair16, "-", -1);
  t.figure("ladder step at m=32, issue to issue", c32_seen, step32, "-", -1);
  t.figure("single product at m=64, issue to done", c64_seen, single64, "-", -1);
  t.figure("dependent product at m=64, issue to issue", c64_seen, step64, "-", -1);
  t.figure("pair period at m=64, MUL_OUT to MUL_OUT", o64_seen, pair64, "-", -1);
  b.score.report();
  if (!t.complete) std::printf("FAIL mm figures: an event was not observed\n");
  return (t.complete && b.score.errors == 0) ? 0 : 1;
}

// random command sequences on shared stores: lengths change from product to
// product, loads of any length, crossbar loads in idle gaps, back-to-back
// issue; W always follows the current N
void run_sequence(Bench& b, int count) {
  const int lengths[] = {4, 5, 6, 7, 8, 9, 12, 16, 24, 32, 64};
  int load_m = 8;
  Vec nv = random_modulus(load_m);
  b.modulus(nv, load_m);
  b.operands(random_vec(8), random_vec(8), random_vec(8), random_vec(8), 8);
  for (int k = 0; k < count; k++) {
    int pick_m = lengths[rng() % (k % 5 == 0 ? 11 : 8)];
    int choice = static_cast<int>(rng() % 10);
    if (choice == 0) {
      load_m = 1 + static_cast<int>(rng() % 64);
      nv = random_modulus(std::max(load_m, 1));
      b.modulus(nv, load_m, rng() % 2 == 0);
    } else if (choice == 1) {
      int sel = 2 << (rng() % 4);
      if (rng() % 2) sel |= 2 << (rng() % 4);
      int m = 1 + static_cast<int>(rng() % 64);
      if (rng() % 2) b.load(sel, random_vec(m), m);
      else b.load_xin(sel, random_vec(m), m);
    } else {
      int op = (choice < 5) ? MUL : (choice < 8) ? LADDER : MUL_OUT;
      int yone = (rng() % 4 == 0) ? static_cast<int>(rng() % 4) : 0;
      int s = static_cast<int>(rng() % 2);
      b.product(op, pick_m, yone, s, !s);
    }
    // an idle gap now and then; otherwise the next command follows done
    if (rng() % 4 == 0)
      for (int g = static_cast<int>(rng() % 40); g > 0; g--) b.tick();
  }
  // the longest stream followed at once by the shortest product
  b.product(MUL, 64);
  b.product(MUL, 4);
  b.product(LADDER, 64, 0, 1, 0);
  b.product(MUL_OUT, 4);
  b.drain_stream();
}

}  // namespace

int main(int argc, char** argv) {
  Bench b(argc, argv);
  const int sizes[] = {4, 5, 6, 8, 9, 12, 16, 24, 32, 48, 64};
  bool quick = false;
  for (int k = 1; k < argc; k++) {
    if (std::strcmp(argv[k], "+quick") == 0) quick = true;
    if (std::strncmp(argv[k], "+mmseed=", 8) == 0) rng.seed(std::strtoull(argv[k] + 8, nullptr, 0));
    if (std::strcmp(argv[k], "+figures") == 0) return run_figures(b);
  }

  for (int m : sizes) {
    int count = m <= 16 ? 30 : m <= 32 ? 12 : 5;
    if (quick) count = 1;
    long before = b.score.errors;
    run_random(b, m, count);
    run_directed(b, m);
    run_subtraction(b, m);
    b.drain_stream();
    long seen = b.seen_t_mul.count(m) ? b.seen_t_mul[m] : -1;
    std::printf("m=%-2d products %5ld errors %ld T_MUL seen %ld expected %ld\n", m, b.products,
                b.score.errors - before, seen, t_mul(m));
    b.score.expect(seen == t_mul(m), "MUL latency observed", b.cycle);
  }

  // 2,047-bit modulus at m=32
  {
    Vec nv = random_modulus(32, 1);
    b.modulus(nv, 32);
    b.operands(below(nv, 32), below(nv, 32), below(nv, 32), below(nv, 32), 32);
    b.product(MUL, 32);
    b.product(LADDER, 32, 0, 1, 0);
    b.product(MUL_OUT, 32);
  }

  for (int m : {4, 5, 8, 16}) run_ladder(b, m, 12, true);
  run_ladder(b, 32, 4, true);
  run_swap_fault(b, 8);
  run_low_fault(b, 8);
  run_pending_fault(b, 8);
  run_reset(b, 12);
  run_busy_command(b, 8);
  run_illegal(b);
  run_zeroize(b, 9);
  run_start_upsets(b, 8);
  run_held_upsets(b, 8);
  run_loopback(b, 6);
  run_loopback(b, 16);
  run_mixed_m(b);
  for (int m : {4, 6, 9, 16, 32, 64}) {
    int count = m <= 16 ? 60 : m <= 32 ? 12 : 6;
    run_overlap(b, m, quick ? 6 : count);
    run_rule_faults(b, m);
    run_inside(b, m, quick ? 6 : count / 2);
  }
  run_overlap_lengths(b, quick ? 6 : 40);
  for (int m : {4, 9, 16}) run_moving_pairs(b, m, quick ? 4 : 12);
  run_sequence(b, quick ? 40 : 400);
  b.drain_stream();

  for (auto& entry : b.subtraction) {
    bool both = entry.second[0] > 0 && entry.second[1] > 0;
    std::printf("m=%-2d final subtraction taken %ld, not taken %ld\n", entry.first, entry.second[1],
                entry.second[0]);
    b.score.expect(both, "both outcomes of the final subtraction", b.cycle);
  }
  std::printf("%ld commands, %ld products, %ld overlapped, %ld forwarded, %ld cycles\n", b.commands, b.products,
              b.overlapped, b.forwarded, b.cycle);
  b.score.report();
  b.top->final();
  return b.score.errors == 0 ? 0 : 1;
}
