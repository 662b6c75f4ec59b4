#include <algorithm>
#include <cstring>
#include <deque>
#include <set>
#include <map>

#include "Vrpk_arith.h"
#include "Vrpk_arith___024root.h"
#include "modarith_util.h"
#include "verilated.h"

// arithmetic complex on its own: the command bus, the operand memory model
// (read data two cycles after the address), an entropy source and the
// field register ports, with every done checked against its latency

static const int M_SET[] = {4, 6, 9, 16, 32, 64};
enum { SEL_N = 1, SEL_XA = 2, SEL_YA = 4, SEL_XB = 8, SEL_YB = 16 };
enum { MV_FR = 1 };

struct Cmd {
  int unit = UNIT_MM0;
  int op = 0;
  int m = 4;
  int a = 0;
  int b = 0;
  int n = 0;
  int d = 0;
  int sel = 0;
  int yone = 0;
  int swap = 0;
  int imm = 0;
};

inline long t_move(long m) { return t_mm_mul(m) + 2 * ceil4(m) + 1; }

static long latency(const Cmd& c) {
  long m = c.m;
  if (c.unit == UNIT_MM0 || c.unit == UNIT_MM1) {
    switch (c.op) {
      case MM_LOAD: return t_mm_load(m);
      case MM_LOADW: return 5;
      case MM_MUL_OUT: return t_mm_out(m);
      default: return c.sel ? t_move(m) : t_mm_mul(m);
    }
  }
  if (c.unit == UNIT_CONST) {
    switch (c.op) {
      case CONST_W: return 64;
      case CONST_RMODN: return t_rmodn(m);
      case CONST_R2: return t_r2(m);
      case CONST_R2PREP: return t_r2prep(m);
      default: return t_wmac(m);
    }
  }
  return lane_latency(c.op, m);
}

struct Beat {
  int mm;
  int ctx;
  int quad;
  std::vector<uint64_t> data;
};

struct Tb {
  VerilatedContext* ctx;
  Vrpk_arith* top;
  std::mt19937_64 rng;
  std::vector<uint64_t> mem;
  uint64_t rd_data[2] = {0, 0};
  bool rd_valid[2] = {false, false};
  long cycle = 0;
  Score score;
  std::map<int, std::deque<long>> due;
  std::deque<Beat> fr_seen;
  std::deque<uint64_t> ent_words;
  long faults = 0;
  // cycles in which fault_cmd is due
  std::set<long> fault_due;
  int stall_max = 3;

  Tb(VerilatedContext* c, uint64_t seed) : ctx(c), top(new Vrpk_arith(c)), rng(seed), mem(2048, 0), score("arith") {
    for (auto& w : mem) w = rng();
    top->clk = 0;
    top->rst_n = 0;
    top->zeroize = 0;
    idle();
    for (int i = 0; i < 4; i++) step();
    top->rst_n = 1;
    step();
  }

  ~Tb() {
    top->final();
    delete top;
  }

  // the bus carries noise while no command is issued
  void idle() {
    top->cmd_valid = 0;
    top->cmd_unit = rng() & 7;
    top->cmd_op = rng() & 15;
    top->cmd_m = rng() & 127;
    top->cmd_a = rng() & 2047;
    top->cmd_b = rng() & 2047;
    top->cmd_n = rng() & 2047;
    top->cmd_d = rng() & 2047;
    top->cmd_sel = rng() & 31;
    top->cmd_swap_t = rng() & 1;
    top->cmd_swap_f = rng() & 1;
    top->cmd_yone = rng() & 3;
    top->cmd_imm = rng() & 1;
    top->key_mem_en = 0;
    top->key_mem_we = rng() & 1;
    top->key_mem_addr = rng() & 2047;
    top->key_mem_wdata = rng();
    top->ecc_mem_en = 0;
    top->ecc_mem_we = rng() & 1;
    top->ecc_mem_addr = rng() & 2047;
    top->ecc_mem_wdata = rng();
    top->fr_load_valid = 0;
    top->fr_load_mm = rng() & 1;
    top->fr_load_sel = rng() & 31;
    top->fr_load_quad = rng() & 15;
    for (int k = 0; k < 8; k++) top->fr_load_data[k] = static_cast<uint32_t>(rng());
  }

  void step() {
    top->mem_rdata = rd_valid[1] ? rd_data[1] : rng();
    top->ent_valid = !ent_words.empty();
    top->ent_data = ent_words.empty() ? rng() : ent_words.front();
    top->eval();
    if (top->rst_n) {
      bool fault_want = fault_due.count(cycle) != 0;
      if (top->fault_cmd || fault_want)
        score.expect(top->fault_cmd == fault_want, "fault_cmd off its cycle", cycle);
      if ((top->fault_cmd && !fault_want) || top->fault_swap) faults++;
      if (top->ent_pop && !ent_words.empty()) ent_words.pop_front();
      for (int u = 0; u < 6; u++) {
        bool d = (top->unit_done >> u) & 1;
        auto& q = due[u];
        while (!q.empty() && q.front() < cycle) {
          score.expect(false, ("unit " + std::to_string(u) + " missed its done").c_str(), cycle);
          q.pop_front();
        }
        bool want = !q.empty() && q.front() == cycle;
        if (d || want)
          score.expect(d == want, ("unit " + std::to_string(u) + " done off its latency").c_str(),
                       cycle);
        if (want) q.pop_front();
      }
      for (int mm = 0; mm < 2; mm++) {
        if (!((top->fr_res_valid >> mm) & 1)) continue;
        Beat b;
        b.mm = mm;
        b.ctx = (top->fr_res_ctx >> mm) & 1;
        b.quad = (top->fr_res_quad >> (4 * mm)) & 15;
        for (int k = 0; k < 4; k++)
          b.data.push_back(static_cast<uint64_t>(top->fr_res_data[8 * mm + 2 * k]) |
                           (static_cast<uint64_t>(top->fr_res_data[8 * mm + 2 * k + 1]) << 32));
        fr_seen.push_back(b);
      }
    }
    bool en = top->mem_en;
    bool we = top->mem_we;
    int addr = top->mem_addr;
    uint64_t wdata = top->mem_wdata;
    ctx->timeInc(1);
    top->clk = 1;
    top->eval();
    rd_data[1] = rd_data[0];
    rd_valid[1] = rd_valid[0];
    rd_valid[0] = en && !we;
    rd_data[0] = rd_valid[0] ? mem[addr] : 0;
    if (en && we) mem[addr] = wdata;
    ctx->timeInc(1);
    top->clk = 0;
    top->eval();
    cycle++;
  }

  // issues in this cycle and books the done; returns the done cycle
  long issue(const Cmd& c) {
    top->cmd_valid = 1;
    top->cmd_unit = c.unit;
    top->cmd_op = c.op;
    top->cmd_m = c.m;
    top->cmd_a = c.a;
    top->cmd_b = c.b;
    top->cmd_n = c.n;
    top->cmd_d = c.d;
    top->cmd_sel = c.sel;
    top->cmd_swap_t = c.swap;
    top->cmd_swap_f = !c.swap;
    top->cmd_yone = c.yone;
    top->cmd_imm = c.imm;
    long at = cycle + latency(c);
    auto& q = due[c.unit];
    q.insert(std::upper_bound(q.begin(), q.end(), at), at);
    step();
    idle();
    return at;
  }

  // a command the complex refuses or merges: no done of its own is booked
  void drive(const Cmd& c) {
    top->cmd_valid = 1;
    top->cmd_unit = c.unit;
    top->cmd_op = c.op;
    top->cmd_m = c.m;
    top->cmd_a = c.a;
    top->cmd_b = c.b;
    top->cmd_n = c.n;
    top->cmd_d = c.d;
    top->cmd_sel = c.sel;
    top->cmd_swap_t = c.swap;
    top->cmd_swap_f = !c.swap;
    top->cmd_yone = c.yone;
    top->cmd_imm = c.imm;
    step();
    idle();
  }

  void until(long at) {
    while (cycle <= at) step();
  }

  // a random stall of the command source, then the command, then its done
  void run(const Cmd& c) {
    long stall = static_cast<long>(rng() % (stall_max + 1));
    for (long i = 0; i < stall; i++) step();
    until(issue(c));
  }

  void put(int addr, const Bn& v, long m) {
    std::vector<uint64_t> w = words_bn(v, m);
    for (long i = 0; i < m; i++) mem[(addr + i) & 2047] = w[i];
  }

  Bn get(int addr, long m) const {
    std::vector<uint64_t> w(m);
    for (long i = 0; i < m; i++) w[i] = mem[(addr + i) & 2047];
    return bn_words(w);
  }

  bool check(bool ok, const std::string& what) { return score.expect(ok, what.c_str(), cycle); }
};

// vector bases
static const int AT_N = 0;
static const int AT_W = 64;
static const int AT_X = 128;
static const int AT_Y = 192;
static const int AT_Z = 256;
static const int AT_OA = 320;
static const int AT_OB = 384;
static const int AT_S = 448;

static Bn rand_below(Tb& tb, const Bn& n, long m) {
  std::vector<uint64_t> w(m);
  for (auto& x : w) x = tb.rng();
  Bn v = bn_words(w);
  BN_nnmod(v.p, v.p, n.p, bn_ctx());
  return v;
}

static Bn rand_modulus(Tb& tb, long m, long bits) {
  std::vector<uint64_t> w(m);
  for (auto& x : w) x = tb.rng();
  Bn n = bn_words(w);
  BN_mask_bits(n.p, static_cast<int>(bits));
  BN_set_bit(n.p, static_cast<int>(bits - 1));
  BN_set_bit(n.p, 0);
  return n;
}

// Montgomery product of the model, x y R^-1 mod N
static Bn mont(const Bn& x, const Bn& y, const Bn& n, long m) {
  Bn r, rinv, t, out;
  BN_set_bit(r.p, static_cast<int>(64 * m));
  BN_mod_inverse(rinv.p, r.p, n.p, bn_ctx());
  BN_mod_mul(t.p, x.p, y.p, n.p, bn_ctx());
  BN_mod_mul(out.p, t.p, rinv.p, n.p, bn_ctx());
  return out;
}

static Cmd mm_cmd(int mm, int op, long m) {
  Cmd c;
  c.unit = mm ? UNIT_MM1 : UNIT_MM0;
  c.op = op;
  c.m = static_cast<int>(m);
  return c;
}

static Cmd load(int mm, long m, int a, int sel) {
  Cmd c = mm_cmd(mm, MM_LOAD, m);
  c.a = a;
  c.sel = sel;
  return c;
}

// N and W into both multipliers, W from the constant unit
static void setup(Tb& tb, const Bn& n, long m) {
  tb.put(AT_N, n, m);
  Cmd w;
  w.unit = UNIT_CONST;
  w.op = CONST_W;
  w.m = static_cast<int>(m);
  w.a = AT_N;
  w.d = AT_W;
  tb.run(w);
  for (int mm = 0; mm < 2; mm++) {
    tb.run(load(mm, m, AT_N, SEL_N));
    Cmd lw = mm_cmd(mm, MM_LOADW, m);
    lw.a = AT_W;
    tb.run(lw);
  }
}

// both contexts of a multiplier out through MUL_OUT with Y = 1, X R^-1
static void out_by_one(Tb& tb, int mm, long m) {
  Cmd o = mm_cmd(mm, MM_MUL_OUT, m);
  o.yone = 3;
  o.d = AT_OA;
  o.b = AT_OB;
  tb.run(o);
}

// a product on one multiplier whose result lands in the other one's stores,
// then a product there with Y from memory, checked against the model
static void cross_case(Tb& tb, const Bn& n, long m, int src, bool dependent) {
  std::string tag = "cross m=" + std::to_string(m) + " MM" + std::to_string(src) + "->MM" +
                    std::to_string(1 - src);
  int dst = 1 - src;
  Bn xa = rand_below(tb, n, m), ya = rand_below(tb, n, m);
  Bn xb = rand_below(tb, n, m), yb = rand_below(tb, n, m);
  Bn y2 = rand_below(tb, n, m);
  tb.put(AT_X, xa, m);
  tb.put(AT_Y, ya, m);
  tb.run(load(src, m, AT_X, SEL_XA));
  tb.run(load(src, m, AT_Y, SEL_YA));
  tb.put(AT_X, xb, m);
  tb.put(AT_Y, yb, m);
  tb.run(load(src, m, AT_X, SEL_XB));
  tb.run(load(src, m, AT_Y, SEL_YB));
  Bn a = mont(xa, ya, n, m);
  Bn b = mont(xb, yb, n, m);

  // each destination store takes A or B at random
  int pick = static_cast<int>(tb.rng() & 0x1e);
  int sel = SEL_XA | SEL_XB | (dependent ? 0 : (SEL_YA | SEL_YB));
  Cmd p = mm_cmd(src, (tb.rng() & 1) ? MM_MUL : MM_LADDER, m);
  p.swap = 0;
  p.sel = sel;
  p.n = pick;
  tb.run(p);
  Bn want[5];
  for (int s = 1; s < 5; s++) want[s] = (pick >> s) & 1 ? b : a;
  // LADDER with swap 0 leaves U = B and V = A in the source
  if (dependent) {
    tb.put(AT_Y, y2, m);
    tb.run(load(dst, m, AT_Y, SEL_YA | SEL_YB));
    want[2] = y2;
    want[4] = y2;
  }
  Cmd o = mm_cmd(dst, MM_MUL_OUT, m);
  o.d = AT_OA;
  o.b = AT_OB;
  tb.run(o);
  Bn ga = tb.get(AT_OA, m);
  Bn gb = tb.get(AT_OB, m);
  tb.check(BN_cmp(ga.p, mont(want[1], want[2], n, m).p) == 0, tag + ": context A product");
  tb.check(BN_cmp(gb.p, mont(want[3], want[4], n, m).p) == 0, tag + ": context B product");
}

// the field register port: a product's quads come out, quads go in
static void field_case(Tb& tb, const Bn& n, long m, int mm) {
  std::string tag = "field port m=" + std::to_string(m) + " MM" + std::to_string(mm);
  Bn xa = rand_below(tb, n, m), xb = rand_below(tb, n, m);
  tb.put(AT_X, xa, m);
  tb.run(load(mm, m, AT_X, SEL_XA | SEL_YA));
  tb.put(AT_X, xb, m);
  tb.run(load(mm, m, AT_X, SEL_XB | SEL_YB));
  tb.fr_seen.clear();
  Cmd p = mm_cmd(mm, MM_MUL, m);
  p.sel = MV_FR;
  tb.run(p);
  Bn a = mont(xa, xa, n, m);
  Bn b = mont(xb, xb, n, m);
  long groups = ceil4(m);
  bool ok = static_cast<long>(tb.fr_seen.size()) == 2 * groups;
  std::vector<uint64_t> wa = words_bn(a, 4 * groups);
  std::vector<uint64_t> wb = words_bn(b, 4 * groups);
  for (size_t j = 0; ok && j < tb.fr_seen.size(); j++) {
    const Beat& bt = tb.fr_seen[j];
    const std::vector<uint64_t>& w = bt.ctx ? wb : wa;
    ok = bt.mm == mm && bt.ctx == static_cast<int>(j & 1) && bt.quad == static_cast<int>(j >> 1);
    for (int k = 0; ok && k < 4; k++) ok = bt.data[k] == w[4 * bt.quad + k];
  }
  tb.check(ok, tag + ": result beats");

  // the quads of a into the other multiplier's XA and YB, then a product there
  int dst = 1 - mm;
  Bn xx = rand_below(tb, n, m);
  tb.put(AT_Y, xx, m);
  tb.run(load(dst, m, AT_Y, SEL_YA | SEL_XB));
  for (long q = 0; q < groups; q++) {
    tb.top->fr_load_valid = 1;
    tb.top->fr_load_mm = dst;
    tb.top->fr_load_sel = SEL_XA | SEL_YB;
    tb.top->fr_load_quad = static_cast<int>(q);
    for (int k = 0; k < 4; k++) {
      tb.top->fr_load_data[2 * k] = static_cast<uint32_t>(wa[4 * q + k]);
      tb.top->fr_load_data[2 * k + 1] = static_cast<uint32_t>(wa[4 * q + k] >> 32);
    }
    tb.step();
    tb.idle();
  }
  Cmd o = mm_cmd(dst, MM_MUL_OUT, m);
  o.d = AT_OA;
  o.b = AT_OB;
  tb.run(o);
  Bn e = mont(a, xx, n, m);
  tb.check(BN_cmp(tb.get(AT_OA, m).p, e.p) == 0, tag + ": loaded XA times YA");
  tb.check(BN_cmp(tb.get(AT_OB, m).p, mont(xx, a, n, m).p) == 0, tag + ": XB times loaded YB");
}

// a result moved into the other multiplier and field loads into it while
// that one runs a product of its own; they are the operands of its next one
static void busy_cross_case(Tb& tb, const Bn& n, long m, int src) {
  std::string tag = "busy cross m=" + std::to_string(m) + " MM" + std::to_string(src) + "->MM" +
                    std::to_string(1 - src);
  int dst = 1 - src;
  Bn x0 = rand_below(tb, n, m), y0 = rand_below(tb, n, m), y2 = rand_below(tb, n, m);
  tb.put(AT_X, x0, m);
  tb.put(AT_Y, y0, m);
  tb.run(load(src, m, AT_X, SEL_XA | SEL_YA | SEL_XB | SEL_YB));
  tb.run(load(dst, m, AT_Y, SEL_XA | SEL_YA | SEL_XB | SEL_YB));
  Bn a = mont(x0, x0, n, m);

  Cmd p = mm_cmd(src, MM_MUL, m);
  p.sel = SEL_XA | SEL_XB;
  p.n = 0;
  long src_done = tb.issue(p);
  Cmd o = mm_cmd(dst, MM_MUL_OUT, m);
  o.d = AT_OA;
  o.b = AT_OB;
  long dst_done = tb.issue(o);

  // y2 into YA and YB of the busy multiplier, after its copy window
  for (int k = 0; k < 5; k++) tb.step();
  std::vector<uint64_t> w2 = words_bn(y2, 4 * ceil4(m));
  for (long q = 0; q < ceil4(m); q++) {
    tb.top->fr_load_valid = 1;
    tb.top->fr_load_mm = dst;
    tb.top->fr_load_sel = SEL_YA | SEL_YB;
    tb.top->fr_load_quad = static_cast<int>(q);
    for (int k = 0; k < 4; k++) {
      tb.top->fr_load_data[2 * k] = static_cast<uint32_t>(w2[4 * q + k]);
      tb.top->fr_load_data[2 * k + 1] = static_cast<uint32_t>(w2[4 * q + k] >> 32);
    }
    tb.step();
    tb.idle();
  }
  tb.check(src_done < dst_done, tag + ": the move streams inside the product");
  tb.until(std::max(src_done, dst_done));
  Bn first = mont(y0, y0, n, m);
  tb.check(BN_cmp(tb.get(AT_OA, m).p, first.p) == 0, tag + ": running product keeps its operands, A");
  tb.check(BN_cmp(tb.get(AT_OB, m).p, first.p) == 0, tag + ": running product keeps its operands, B");

  Cmd o2 = mm_cmd(dst, MM_MUL_OUT, m);
  o2.d = AT_OA;
  o2.b = AT_OB;
  tb.run(o2);
  Bn want = mont(a, y2, n, m);
  tb.check(BN_cmp(tb.get(AT_OA, m).p, want.p) == 0, tag + ": moved XA times loaded YA");
  tb.check(BN_cmp(tb.get(AT_OB, m).p, want.p) == 0, tag + ": moved XB times loaded YB");
}

// commands to different units in consecutive cycles, and a chain of
// dependent products each issued in the cycle after the previous done
static void overlap_case(Tb& tb, const Bn& n, long m) {
  std::string tag = "overlap m=" + std::to_string(m);
  Bn x0 = rand_below(tb, n, m), x1 = rand_below(tb, n, m);
  Bn la = rand_below(tb, n, m), lb = rand_below(tb, n, m);
  tb.put(AT_X, x0, m);
  tb.put(AT_Y, x1, m);
  tb.put(AT_Z, la, m);
  tb.put(AT_S, lb, m);
  tb.run(load(0, m, AT_X, SEL_XA | SEL_YA | SEL_XB | SEL_YB));
  tb.run(load(1, m, AT_Y, SEL_XA | SEL_YA | SEL_XB | SEL_YB));

  // both multipliers and lane 1 start back to back; the lane's memory use
  // falls inside the products, which use no memory
  Cmd p0 = mm_cmd(0, MM_MUL, m);
  Cmd p1 = mm_cmd(1, MM_MUL, m);
  Cmd l1;
  l1.unit = UNIT_LANE1;
  l1.op = LANE_MODADD;
  l1.m = static_cast<int>(m);
  l1.a = AT_Z;
  l1.b = AT_S;
  l1.n = AT_N;
  l1.d = AT_OB + 64;
  long d0 = tb.issue(p0);
  long d1 = tb.issue(p1);
  long dl = tb.issue(l1);
  tb.until(std::max(std::max(d0, d1), dl));
  Bn e;
  BN_mod_add(e.p, la.p, lb.p, n.p, bn_ctx());
  tb.check(BN_cmp(tb.get(AT_OB + 64, m).p, e.p) == 0, tag + ": lane result beside products");

  // dependent squarings, alternating the multipliers by moves
  Bn v0 = mont(x0, x0, n, m);
  Bn v1 = mont(x1, x1, n, m);
  int src = 0;
  for (int i = 0; i < 3; i++) {
    Cmd p = mm_cmd(src, MM_MUL, m);
    p.sel = SEL_XA | SEL_YA | SEL_XB | SEL_YB;
    p.n = 0;
    long at = tb.issue(p);
    tb.until(at);
    v0 = mont(v0, v0, n, m);
    src = 1 - src;
  }
  out_by_one(tb, src, m);
  Bn one;
  BN_one(one.p);
  tb.check(BN_cmp(tb.get(AT_OA, m).p, mont(v0, one, n, m).p) == 0,
           tag + ": dependent chain across multipliers");
  tb.check(BN_cmp(tb.get(AT_OB, m).p, mont(v0, one, n, m).p) == 0,
           tag + ": dependent chain, context B");
  (void)v1;
}

static long row_period(long m) { return std::max(2 * ceil4(m), 6L); }

// beats [from, from + 2c) of the field register port are one product's A
// and B quads from multiplier mm
static bool beats_match(const std::deque<Beat>& seen, size_t from, int mm, const Bn& a, const Bn& b, long m) {
  long groups = ceil4(m);
  if (static_cast<long>(seen.size()) < static_cast<long>(from) + 2 * groups) return false;
  std::vector<uint64_t> wa = words_bn(a, 4 * groups);
  std::vector<uint64_t> wb = words_bn(b, 4 * groups);
  for (long j = 0; j < 2 * groups; j++) {
    const Beat& bt = seen[from + j];
    const std::vector<uint64_t>& w = bt.ctx ? wb : wa;
    if (bt.mm != mm || bt.ctx != static_cast<int>(j & 1) || bt.quad != static_cast<int>(j >> 1)) return false;
    for (int k = 0; k < 4; k++)
      if (bt.data[k] != w[4 * bt.quad + k]) return false;
  }
  return true;
}

// two products that move their results from one multiplier, the second
// m P(m) cycles after the first while the first one's quads are due. Each
// reports done RPK_T_MM_MOVE(m) after its own issue (the due list), and both
// streams reach the field register port and the other multiplier's stores.
// The first writes nothing back, so the second one's YA and YB are the
// first one's operands, and its XA and XB come from loads during the first
static void moving_pair_case(Tb& tb, const Bn& n, long m, int src) {
  std::string tag = "moving pair m=" + std::to_string(m) + " MM" + std::to_string(src);
  int dst = 1 - src;
  Bn x0 = rand_below(tb, n, m), x1 = rand_below(tb, n, m);
  Bn x2 = rand_below(tb, n, m), x3 = rand_below(tb, n, m);
  tb.put(AT_X, x0, m);
  tb.run(load(src, m, AT_X, SEL_XA | SEL_YA));
  tb.put(AT_Y, x1, m);
  tb.run(load(src, m, AT_Y, SEL_XB | SEL_YB));
  tb.put(AT_Z, x2, m);
  tb.put(AT_S, x3, m);
  tb.fr_seen.clear();

  int pick1 = static_cast<int>(tb.rng() & 0x1e);
  int pick2 = static_cast<int>(tb.rng() & 0x1e);
  Cmd p1 = mm_cmd(src, (tb.rng() & 1) ? MM_MUL : MM_LADDER, m);
  p1.sel = SEL_XA | SEL_XB | MV_FR;
  p1.n = pick1;
  p1.swap = static_cast<int>(tb.rng() & 1);
  long i1 = tb.cycle;
  long d1 = tb.issue(p1);
  tb.until(i1 + 3);
  long l1 = tb.issue(load(src, m, AT_Z, SEL_XA));
  tb.until(l1 - 1);
  long l2 = tb.issue(load(src, m, AT_S, SEL_XB));
  long pair = i1 + m * row_period(m);
  tb.check(l2 <= pair && pair < i1 + t_mm_mul(m), tag + ": pair period inside the first product");
  tb.until(pair - 1);
  Cmd p2 = mm_cmd(src, MM_MUL, m);
  p2.sel = SEL_YA | SEL_YB | MV_FR;
  p2.n = pick2;
  long d2 = tb.issue(p2);
  tb.check(d1 == i1 + t_move(m) && d2 == pair + t_move(m) && d1 < d2, tag + ": each done at its own latency");
  tb.until(d2);

  Bn a1 = mont(x0, x0, n, m), b1 = mont(x1, x1, n, m);
  Bn a2 = mont(x2, x0, n, m), b2 = mont(x3, x1, n, m);
  tb.check(static_cast<long>(tb.fr_seen.size()) == 4 * ceil4(m), tag + ": quads of both streams");
  tb.check(beats_match(tb.fr_seen, 0, src, a1, b1, m), tag + ": first stream");
  tb.check(beats_match(tb.fr_seen, 2 * ceil4(m), src, a2, b2, m), tag + ": second stream");

  Bn want[5];
  want[1] = (pick1 >> 1) & 1 ? b1 : a1;
  want[3] = (pick1 >> 3) & 1 ? b1 : a1;
  want[2] = (pick2 >> 2) & 1 ? b2 : a2;
  want[4] = (pick2 >> 4) & 1 ? b2 : a2;
  Cmd o = mm_cmd(dst, MM_MUL_OUT, m);
  o.d = AT_OA;
  o.b = AT_OB;
  tb.run(o);
  tb.check(BN_cmp(tb.get(AT_OA, m).p, mont(want[1], want[2], n, m).p) == 0, tag + ": moved stores, context A");
  tb.check(BN_cmp(tb.get(AT_OB, m).p, mont(want[3], want[4], n, m).p) == 0, tag + ": moved stores, context B");
}

// the route's own checks on multiplier 0. A third moving product while two
// are queued, and a moving product whose quads would start by a queued
// move's done, also break the multiplier's issue rule, so the route's fault
// register is read beside fault_cmd. A LOADW whose done falls within two
// cycles of a queued move's done is legal for the multiplier and still runs.
// Queue fields that differ from their complements raise fault_cmd in every
// cycle until they agree again
static void move_fault_case(Tb& tb, const Bn& n, long m) {
  std::string tag = "move faults m=" + std::to_string(m);
  Vrpk_arith___024root* root = tb.top->rootp;
  Bn x = rand_below(tb, n, m);
  tb.put(AT_X, x, m);
  tb.run(load(0, m, AT_X, SEL_XA | SEL_YA | SEL_XB | SEL_YB));
  Cmd p = mm_cmd(0, MM_MUL, m);
  p.sel = MV_FR;

  // a third moving product
  long i1 = tb.cycle;
  tb.issue(p);
  tb.until(i1 + m * row_period(m) - 1);
  long d2 = tb.issue(p);
  tb.fault_due.insert(tb.cycle + 1);
  tb.drive(p);
  tb.check(root->rpk_arith__DOT__u_route0__DOT__fault_cmd_reg, tag + ": third moving product refused by the route");
  tb.until(d2);

  // a moving product whose quads would come by the queued move's done
  tb.issue(p);
  tb.fault_due.insert(tb.cycle + 1);
  long before = tb.cycle;
  tb.drive(p);
  tb.check(root->rpk_arith__DOT__u_route0__DOT__fault_cmd_reg, tag + ": overlapping stream refused by the route");
  tb.until(before + t_move(m));

  // a LOADW with its done delta cycles after a queued move's done; only
  // delta 3 is legal. Delta 0 merges with the move's done pulse
  Cmd lw = mm_cmd(0, MM_LOADW, m);
  lw.a = AT_W;
  for (long delta = -2; delta <= 3; delta++) {
    long i = tb.cycle;
    long at = i + t_move(m) - 5 + delta;
    if (at < i + t_mm_mul(m)) continue;
    long d = tb.issue(p);
    tb.until(at - 1);
    if (delta != 3) tb.fault_due.insert(tb.cycle + 1);
    if (delta == 0)
      tb.drive(lw);
    else
      tb.issue(lw);
    tb.until(std::max(d, at + 5));
  }

  // an idle entry's count and a live entry's stores against their complements
  for (int k = 0; k < 3; k++) tb.fault_due.insert(tb.cycle + 1 + k);
  root->rpk_arith__DOT__u_route0__DOT__g_entry__BRA__1__KET____DOT__left_n_reg ^= 8;
  for (int k = 0; k < 3; k++) tb.step();
  root->rpk_arith__DOT__u_route0__DOT__g_entry__BRA__1__KET____DOT__left_n_reg ^= 8;
  tb.step();
  long i = tb.cycle;
  long d = tb.issue(p);
  tb.until(i + 5);
  tb.check(root->rpk_arith__DOT__u_route0__DOT__g_entry__BRA__0__KET____DOT__live_reg, tag + ": entry 0 takes the move");
  for (int k = 0; k < 3; k++) tb.fault_due.insert(tb.cycle + 1 + k);
  root->rpk_arith__DOT__u_route0__DOT__g_entry__BRA__0__KET____DOT__sel_n_reg ^= 4;
  for (int k = 0; k < 3; k++) tb.step();
  root->rpk_arith__DOT__u_route0__DOT__g_entry__BRA__0__KET____DOT__sel_n_reg ^= 4;
  tb.until(d);
  tb.fr_seen.clear();
}

// LANE_ENT through the complex, and the key store's port on the memory
static void ent_key_case(Tb& tb) {
  const long m = 5;
  for (long i = 0; i < m; i++) tb.ent_words.push_back(tb.rng());
  std::vector<uint64_t> words(tb.ent_words.begin(), tb.ent_words.end());
  Cmd e;
  e.unit = UNIT_LANE0;
  e.op = LANE_ENT;
  e.m = static_cast<int>(m);
  e.d = AT_S;
  tb.run(e);
  bool ok = tb.ent_words.empty();
  for (long i = 0; i < m; i++) ok = ok && tb.mem[AT_S + i] == words[i];
  tb.check(ok, "LANE_ENT through the complex");

  // key store writes and reads on the shared port, with the read data shared
  uint64_t v = tb.rng();
  tb.top->key_mem_en = 1;
  tb.top->key_mem_we = 1;
  tb.top->key_mem_addr = 1000;
  tb.top->key_mem_wdata = v;
  tb.step();
  tb.top->key_mem_en = 1;
  tb.top->key_mem_we = 0;
  tb.top->key_mem_addr = 1000;
  tb.top->eval();
  tb.check(tb.top->mem_en && !tb.top->mem_we && tb.top->mem_addr == 1000,
           "key store read on the port");
  tb.step();
  tb.idle();
  tb.check(tb.mem[1000] == v, "key store write through the port");
  tb.step();
}

// the constants of RSA_PRIVATE_CRT at class 4 (W and R^2 for p, q and N),
// scheduled as a sequencer could: each command as soon as the commands it
// needs are done, its unit is idle and its memory cycles are free
struct Job {
  Cmd c;
  std::vector<int> deps;
  long issued = -1;
  long done = -1;
};

static std::vector<std::pair<long, long>> mem_windows(const Cmd& c, long t) {
  long m = c.m;
  std::vector<std::pair<long, long>> w;
  if (c.unit == UNIT_CONST && c.op == CONST_R2PREP) {
    long lat = t_r2prep(m);
    w.push_back({t + 2, t + m + 1});
    w.push_back({t + lat - 2 * m, t + lat - 1});
  } else if (c.unit == UNIT_CONST) {
    w.push_back({t + 1, t + latency(c)});
  } else if (c.op == MM_LOAD) {
    w.push_back({t + 2, t + m + 1});
  } else if (c.op == MM_LOADW) {
    w.push_back({t + 2, t + 2});
  }
  return w;
}

static long crt_constants(Tb& tb, bool report) {
  const long l = 4;
  long h = 4 * l, m = 8 * l;
  Bn p = rand_modulus(tb, h, 64 * h);
  Bn q = rand_modulus(tb, h, 64 * h);
  Bn n;
  BN_mul(n.p, p.p, q.p, bn_ctx());
  const int at_p = 1100, at_q = 1120, at_n = 1140, at_w = 1210, at_s = 1220;
  tb.put(at_p, p, h);
  tb.put(at_q, q, h);
  tb.put(at_n, n, m);
  std::vector<Job> jobs;
  auto add = [&jobs](Cmd c, std::vector<int> deps) {
    Job j;
    j.c = c;
    j.deps = deps;
    jobs.push_back(j);
    return static_cast<int>(jobs.size()) - 1;
  };
  auto cst = [](int op, long mm, int a, int d) {
    Cmd c;
    c.unit = UNIT_CONST;
    c.op = op;
    c.m = static_cast<int>(mm);
    c.a = a;
    c.d = d;
    return c;
  };
  int wp = add(cst(CONST_W, h, at_p, at_w), {});
  int wq = add(cst(CONST_W, h, at_q, at_w + 1), {wp});
  int wn = add(cst(CONST_W, m, at_n, at_w + 2), {wq});
  int pp = add(cst(CONST_R2PREP, h, at_p, at_s), {wn});
  int pq = add(cst(CONST_R2PREP, h, at_q, at_s + 2 * h), {pp});
  int pn = add(cst(CONST_R2PREP, m, at_n, at_s + 4 * h), {pq});
  // one multiplier's chain: modulus, W, x, six squarings, 2^(64(m-1)), product
  auto chain = [&](int mm, long len, int at_mod, int at_word, int at_x, int w_dep, int x_dep,
                   int after) {
    Cmd lw = mm_cmd(mm, MM_LOADW, len);
    lw.a = at_word;
    int k = add(load(mm, len, at_mod, SEL_N), after >= 0 ? std::vector<int>{after} : std::vector<int>{});
    k = add(lw, {k, w_dep});
    k = add(load(mm, len, at_x, SEL_XA | SEL_YA | SEL_XB | SEL_YB), {k, x_dep});
    for (int i = 0; i < 6; i++) k = add(mm_cmd(mm, MM_MUL, len), {k});
    k = add(load(mm, len, at_x + static_cast<int>(len), SEL_YA | SEL_YB), {k});
    return add(mm_cmd(mm, MM_MUL, len), {k});
  };
  int end_p = chain(0, h, at_p, at_w, at_s, wp, pp, -1);
  int end_q = chain(1, h, at_q, at_w + 1, at_s + 2 * static_cast<int>(h), wq, pq, -1);
  int end_n = chain(0, m, at_n, at_w + 2, at_s + 4 * static_cast<int>(h), wn, pn, end_p);

  std::vector<std::pair<long, long>> reserved;
  std::map<int, long> unit_free;
  long first = tb.cycle + 1;
  size_t left = jobs.size();
  while (left > 0 && tb.cycle - first < 100000) {
    long now = tb.cycle;
    int pick = -1;
    for (size_t i = 0; i < jobs.size() && pick < 0; i++) {
      Job& j = jobs[i];
      if (j.issued >= 0) continue;
      bool ready = unit_free[j.c.unit] < now;
      for (int d : j.deps) ready = ready && jobs[d].done >= 0 && jobs[d].done < now;
      if (!ready) continue;
      for (auto& w : mem_windows(j.c, now))
        for (auto& r : reserved) ready = ready && (w.second < r.first || w.first > r.second);
      if (ready) pick = static_cast<int>(i);
    }
    if (pick < 0) {
      tb.step();
      continue;
    }
    Job& j = jobs[pick];
    for (auto& w : mem_windows(j.c, now)) reserved.push_back(w);
    j.issued = now;
    j.done = tb.issue(j.c);
    unit_free[j.c.unit] = j.done;
    left--;
  }
  long last = std::max(jobs[end_n].done, jobs[end_q].done);
  tb.until(last);
  long span = last - jobs[wp].issued + 1;

  // the stores hold R^2 mod n and R^2 mod q
  out_by_one(tb, 0, m);
  Bn rn = bn_pow2(64 * m);
  BN_nnmod(rn.p, rn.p, n.p, bn_ctx());
  tb.check(BN_cmp(tb.get(AT_OA, m).p, rn.p) == 0 && BN_cmp(tb.get(AT_OB, m).p, rn.p) == 0,
           "CRT constants: R^2 mod N in multiplier 0");
  out_by_one(tb, 1, h);
  Bn rq = bn_pow2(64 * h);
  BN_nnmod(rq.p, rq.p, q.p, bn_ctx());
  tb.check(BN_cmp(tb.get(AT_OA, h).p, rq.p) == 0, "CRT constants: R^2 mod q in multiplier 1");
  if (report) {
    long serial = 3 * 64 + 3 + t_r2(h) + 1 + t_r2(h) + 1 + t_r2(m) + 1;
    std::printf("RSA-2048 CRT constants (W and R^2 for p, q and N), overlapped: %ld cycles\n", span);
    std::printf("  CONST_R2PREP m=16: %ld, m=32: %ld; CONST_R2 m=16: %ld, m=32: %ld\n",
                t_r2prep(h), t_r2prep(m), t_r2(h), t_r2(m));
    std::printf("  three CONST_W and three CONST_R2 one after another: %ld cycles\n", serial);
  }
  return span;
}

int main(int argc, char** argv) {
  VerilatedContext* ctx = new VerilatedContext;
  ctx->commandArgs(argc, argv);
  bool figures = false;
  for (int i = 1; i < argc; i++)
    if (!std::strcmp(argv[i], "+figures")) figures = true;
  Tb tb(ctx, 0x61726974685f7462ULL);
  tb.check(tb.faults == 0, "no fault out of reset");

  for (long m : M_SET) {
    Bn n = rand_modulus(tb, m, m == 9 ? 521 : 64 * m - static_cast<long>(tb.rng() & 1));
    setup(tb, n, m);
    tb.stall_max = (m <= 16) ? 3 : 1;
    int reps = m <= 16 ? 3 : 1;
    for (int rep = 0; rep < reps; rep++) {
      cross_case(tb, n, m, rep & 1, true);
      cross_case(tb, n, m, (rep + 1) & 1, false);
    }
    field_case(tb, n, m, 0);
    field_case(tb, n, m, 1);
    busy_cross_case(tb, n, m, 0);
    busy_cross_case(tb, n, m, 1);
    overlap_case(tb, n, m);
    if (m == 4 || m == 9 || m == 16) {
      moving_pair_case(tb, n, m, 0);
      moving_pair_case(tb, n, m, 1);
      move_fault_case(tb, n, m);
    }
  }
  ent_key_case(tb);
  {
    Bn n = rand_modulus(tb, 32, 2048);
    setup(tb, n, 32);
    long span = crt_constants(tb, figures);
    tb.check(span > 0 && span < 100000, "CRT constants finished");
  }

  for (int i = 0; i < 64; i++) tb.step();
  tb.check(tb.faults == 0, "fault raised");
  for (auto& q : tb.due) tb.check(q.second.empty(), "done never seen");
  tb.check(!ctx->gotError(), "assertions");
  tb.score.report();
  std::printf("%s\n", tb.score.errors ? "FAILED" : "PASSED");
  return tb.score.errors ? 1 : 0;
}
