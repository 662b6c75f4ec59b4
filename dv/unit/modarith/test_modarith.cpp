#include <openssl/ec.h>
#include <openssl/obj_mac.h>

#include <cstring>

#include "Vrpk_modarith.h"
#include "modarith_harness.h"
#include "verilated.h"

typedef Harness<Vrpk_modarith> Tb;

static const long LIMIT = 40000;
static const int M_SET[] = {4, 6, 9, 16, 32, 64};

// vector bases that never overlap for m up to 64
static const int BASE_A = 0;
static const int BASE_B = 128;
static const int BASE_N = 256;
static const int BASE_D = 384;
static const int BASE_S = 512;

// behavioural multiplier on the mmc port: it loads the selected stores from
// the memory model and multiplies in Montgomery form, answering after the
// latencies of rpk_defs.vh
struct MmModel {
  Tb* tb;
  Bn n;
  long m = 0;
  Bn store[5];
  long done_at = -1;
  int loads = 0;
  int muls = 0;
  int bad = 0;
  int expect_mm = 0;
  int expect_a = 0;
  long expect_m = 0;
  std::vector<long> issue_cycles;
  std::vector<int> ops;
  std::vector<int> sels;

  void attach(Tb* t) {
    tb = t;
    t->before_edge = [this]() { this->edge(); };
  }

  Bn mont(const Bn& x, const Bn& y) {
    Bn r, rinv, t, out;
    BN_set_bit(r.p, static_cast<int>(64 * m));
    BN_mod_inverse(rinv.p, r.p, n.p, bn_ctx());
    BN_mod_mul(t.p, x.p, y.p, n.p, bn_ctx());
    BN_mod_mul(out.p, t.p, rinv.p, n.p, bn_ctx());
    return out;
  }

  void edge() {
    Vrpk_modarith* top = tb->top;
    top->mmc_done = (tb->cycle == done_at);
    if (!top->mmc_valid) return;
    issue_cycles.push_back(tb->cycle);
    ops.push_back(top->mmc_op);
    sels.push_back(top->mmc_sel);
    if (top->mmc_mm != expect_mm || top->mmc_m != expect_m || top->mmc_a != expect_a ||
        top->mmc_yone != 0)
      bad++;
    if (top->mmc_op == MM_LOAD) {
      Bn v = bn_words(tb->get(top->mmc_a, m));
      for (int s = 1; s < 5; s++)
        if (top->mmc_sel & (1 << s)) store[s] = v;
      if (top->mmc_sel & 1) bad++;
      loads++;
      done_at = tb->cycle + t_mm_load(m);
    } else if (top->mmc_op == MM_MUL) {
      Bn a = mont(store[1], store[2]);
      Bn b = mont(store[3], store[4]);
      store[1] = a;
      store[2] = a;
      store[3] = b;
      store[4] = b;
      muls++;
      done_at = tb->cycle + t_mm_mul(m);
    } else {
      bad++;
    }
  }
};

static std::vector<uint64_t> rand_words(Tb& tb, long m) {
  std::vector<uint64_t> w(m);
  for (auto& x : w) x = tb.rng();
  return w;
}

// odd modulus of exactly the given bit length
static Bn rand_modulus(Tb& tb, long m, long bits) {
  std::vector<uint64_t> w = rand_words(tb, m);
  Bn n = bn_words(w);
  BN_mask_bits(n.p, static_cast<int>(bits));
  BN_set_bit(n.p, static_cast<int>(bits - 1));
  BN_set_bit(n.p, 0);
  return n;
}

static Bn rand_below(Tb& tb, const Bn& n, long m) {
  Bn v = bn_words(rand_words(tb, m));
  BN_nnmod(v.p, v.p, n.p, bn_ctx());
  return v;
}

// writes of one command: exactly the words d .. d+count-1, once each
static void check_writes(Tb& tb, int d, long count, const std::string& tag) {
  std::multiset<int> seen(tb.writes.begin(), tb.writes.end());
  bool ok = static_cast<long>(tb.writes.size()) == count;
  for (long i = 0; i < count && ok; i++) ok = seen.count((d + i) & 2047) == 1;
  tb.check(ok, tag + ": write set");
}

struct LaneResult {
  long latency;
  int flags;
  uint64_t w0;
  uint64_t wtop;
};

static LaneResult run_lane(Tb& tb, int lane, Cmd c) {
  c.unit = lane ? UNIT_LANE1 : UNIT_LANE0;
  tb.writes.clear();
  LaneResult r;
  r.latency = tb.run(c, LIMIT);
  r.flags = lane ? tb.top->rsp1_flags : tb.top->rsp0_flags;
  r.w0 = lane ? tb.top->rsp1_w0 : tb.top->rsp0_w0;
  r.wtop = lane ? tb.top->rsp1_wtop : tb.top->rsp0_wtop;
  return r;
}

// one lane operation against its BIGNUM model
static long lane_case(Tb& tb, int lane, int op, long m, const Bn& a, const Bn& b, const Bn& n,
                      int swap, int imm, int d) {
  std::string tag = std::string(lane_name(op)) + " m=" + std::to_string(m) + " lane" +
                    std::to_string(lane);
  tb.put(BASE_A, words_bn(a, m));
  tb.put(BASE_B, words_bn(b, m));
  tb.put(BASE_N, words_bn(n, m));
  std::vector<uint64_t> before = tb.mem;
  Cmd c;
  c.op = op;
  c.m = static_cast<int>(m);
  c.a = BASE_A;
  c.b = BASE_B;
  c.n = BASE_N;
  c.d = d;
  c.swap_t = swap;
  c.swap_f = !swap;
  c.imm = imm;
  long faults = tb.faults_cmd + tb.faults_swap;
  LaneResult r = run_lane(tb, lane, c);
  tb.check(r.latency == lane_latency(op, m),
           tag + ": latency " + std::to_string(r.latency) + " expected " +
               std::to_string(lane_latency(op, m)));
  tb.check(tb.faults_cmd + tb.faults_swap == faults, tag + ": fault raised");

  Bn e, t, r_mod;
  BN_set_bit(r_mod.p, static_cast<int>(64 * m));
  int flags = 0;
  bool writes = true;
  switch (op) {
    case LANE_MODADD:
      BN_mod_add(e.p, a.p, b.p, n.p, bn_ctx());
      break;
    case LANE_MODSUB:
      BN_mod_sub(e.p, a.p, b.p, n.p, bn_ctx());
      break;
    case LANE_ADD:
      BN_add(t.p, a.p, b.p);
      if (BN_cmp(t.p, r_mod.p) >= 0) flags |= FLAG_CARRY;
      BN_nnmod(e.p, t.p, r_mod.p, bn_ctx());
      break;
    case LANE_SUB:
      BN_sub(t.p, a.p, b.p);
      if (BN_is_negative(t.p)) flags |= FLAG_CARRY;
      BN_nnmod(e.p, t.p, r_mod.p, bn_ctx());
      break;
    case LANE_DBL:
      BN_mod_add(e.p, a.p, a.p, n.p, bn_ctx());
      break;
    case LANE_SEL:
      BN_copy(e.p, swap ? b.p : a.p);
      break;
    case LANE_CMP:
      writes = false;
      if (BN_cmp(a.p, b.p) < 0) flags |= FLAG_LT;
      if (BN_cmp(a.p, b.p) == 0) flags |= FLAG_EQ;
      break;
    case LANE_COPY:
      BN_copy(e.p, a.p);
      break;
    case LANE_PROBE: {
      writes = false;
      std::vector<uint64_t> w = words_bn(a, m);
      bool rest = false;
      for (long i = 1; i < m; i++) rest = rest || w[i] != 0;
      if (rest) flags |= FLAG_REST_NZ;
      tb.check(r.w0 == w[0], tag + ": rsp_w0");
      tb.check(r.wtop == w[m - 1], tag + ": rsp_wtop");
      break;
    }
    default:
      BN_set_word(e.p, imm);
      break;
  }
  tb.check(r.flags == flags, tag + ": flags " + std::to_string(r.flags) + " expected " +
                                 std::to_string(flags));
  if (op != LANE_PROBE) {
    tb.check(r.w0 == 0 && r.wtop == 0, tag + ": probe words outside PROBE");
  }
  if (writes) {
    check_writes(tb, d, m, tag);
    Bn got = bn_words(tb.get(d, m));
    tb.check(BN_cmp(got.p, e.p) == 0, tag + ": result " + bn_str(got) + " expected " + bn_str(e));
    for (long i = 0; i < m; i++) before[(d + i) & 2047] = tb.mem[(d + i) & 2047];
  } else {
    check_writes(tb, d, 0, tag);
  }
  tb.check(before == tb.mem, tag + ": memory outside d changed");
  return r.latency;
}

static void lane_random(Tb& tb) {
  for (int m : M_SET) {
    int reps = m <= 16 ? 6 : 2;
    for (int rep = 0; rep < reps; rep++) {
      long bits = (rep % 3 == 0) ? 64 * m : 64 * m - 1 - static_cast<long>(tb.rng() % 60);
      Bn n = rand_modulus(tb, m, bits);
      for (int op = LANE_MODADD; op <= LANE_CONST; op++) {
        Bn a = rand_below(tb, n, m);
        Bn b = rand_below(tb, n, m);
        if (op == LANE_ADD || op == LANE_SUB || op == LANE_CMP || op == LANE_SEL ||
            op == LANE_COPY || op == LANE_PROBE) {
          a = bn_words(rand_words(tb, m));
          b = bn_words(rand_words(tb, m));
        }
        int lane = (rep + op) & 1;
        int d = (rep == 1) ? BASE_A : BASE_D;
        lane_case(tb, lane, op, m, a, b, n, static_cast<int>(tb.rng() & 1),
                  static_cast<int>(tb.rng() & 1), d);
      }
    }
  }
}

static void lane_directed(Tb& tb) {
  for (int m : M_SET) {
    Bn n = rand_modulus(tb, m, 64 * m);
    Bn a = rand_below(tb, n, m);
    Bn b;
    Bn zero;
    BN_zero(zero.p);

    // a + b equal to N, a - b equal to 0
    BN_sub(b.p, n.p, a.p);
    lane_case(tb, 0, LANE_MODADD, m, a, b, n, 0, 0, BASE_D);
    lane_case(tb, 1, LANE_MODSUB, m, a, a, n, 0, 0, BASE_D);
    lane_case(tb, 0, LANE_SUB, m, a, a, n, 0, 0, BASE_D);
    lane_case(tb, 1, LANE_CMP, m, a, a, n, 0, 0, BASE_D);
    lane_case(tb, 0, LANE_MODSUB, m, zero, a, n, 0, 0, BASE_D);
    Bn nm1;
    BN_sub(nm1.p, n.p, BN_value_one());
    lane_case(tb, 1, LANE_MODADD, m, nm1, nm1, n, 0, 0, BASE_D);
    lane_case(tb, 0, LANE_DBL, m, nm1, nm1, n, 0, 0, BASE_D);
    lane_case(tb, 1, LANE_PROBE, m, zero, zero, n, 0, 0, BASE_D);
    lane_case(tb, 0, LANE_CONST, m, zero, zero, n, 0, 1, BASE_D);
    lane_case(tb, 1, LANE_CONST, m, zero, zero, n, 0, 0, BASE_D);

    // carries and borrows through every word boundary
    Bn one;
    BN_one(one.p);
    for (long k = 1; k <= m; k++) {
      Bn ones = bn_pow2(64 * k);
      BN_sub(ones.p, ones.p, one.p);
      Bn top = bn_pow2(64 * k < 64 * m ? 64 * k : 64 * m - 1);
      lane_case(tb, k & 1, LANE_ADD, m, ones, one, n, 0, 0, BASE_D);
      lane_case(tb, k & 1, LANE_SUB, m, top, one, n, 0, 0, BASE_D);
      lane_case(tb, (k + 1) & 1, LANE_CMP, m, top, ones, n, 0, 0, BASE_D);
      lane_case(tb, (k + 1) & 1, LANE_CMP, m, ones, top, n, 0, 0, BASE_D);
    }
    Bn all = bn_pow2(64 * m);
    BN_sub(all.p, all.p, one.p);
    lane_case(tb, 0, LANE_ADD, m, all, all, n, 0, 0, BASE_D);
    lane_case(tb, 1, LANE_SUB, m, zero, one, n, 0, 0, BASE_D);
    lane_case(tb, 0, LANE_SUB, m, zero, all, n, 0, 0, BASE_D);
    lane_case(tb, 1, LANE_PROBE, m, all, zero, n, 0, 0, BASE_D);

    // all-ones modulus, and a modulus with its top bit clear
    lane_case(tb, 0, LANE_MODADD, m, nm1, one, all, 0, 0, BASE_D);
    Bn small = rand_modulus(tb, m, 64 * m - 33);
    Bn sa = rand_below(tb, small, m);
    Bn sb = rand_below(tb, small, m);
    lane_case(tb, 1, LANE_MODADD, m, sa, sb, small, 0, 0, BASE_D);
    lane_case(tb, 0, LANE_MODSUB, m, sa, sb, small, 0, 0, BASE_D);
    lane_case(tb, 1, LANE_DBL, m, sa, sb, small, 0, 0, BASE_D);
    lane_case(tb, 0, LANE_SEL, m, sa, sb, small, 1, 0, BASE_B);
  }
  // m of 1 and 64 at the edges of the range
  Bn n1 = rand_modulus(tb, 1, 64);
  lane_case(tb, 0, LANE_MODADD, 1, rand_below(tb, n1, 1), rand_below(tb, n1, 1), n1, 0, 0, BASE_D);
  lane_case(tb, 1, LANE_PROBE, 1, rand_below(tb, n1, 1), n1, n1, 0, 0, BASE_D);
}

// lane 1 reads while lane 0 sits between its read and write passes
static void lane_parallel(Tb& tb) {
  const long m = 4;
  Bn n = rand_modulus(tb, m, 256);
  Bn a = rand_below(tb, n, m);
  Bn b = rand_below(tb, n, m);
  Bn p = bn_words(rand_words(tb, m));
  tb.put(BASE_A, words_bn(a, m));
  tb.put(BASE_B, words_bn(b, m));
  tb.put(BASE_N, words_bn(n, m));
  tb.put(BASE_S, words_bn(p, m));
  Cmd c0;
  c0.unit = UNIT_LANE0;
  c0.op = LANE_MODADD;
  c0.m = m;
  c0.a = BASE_A;
  c0.b = BASE_B;
  c0.n = BASE_N;
  c0.d = BASE_D;
  Cmd c1;
  c1.unit = UNIT_LANE1;
  c1.op = LANE_PROBE;
  c1.m = m;
  c1.a = BASE_S;
  long start = tb.cycle;
  long faults = tb.faults_cmd;
  tb.issue(c0);
  while (tb.cycle - start < 3 * m) tb.step();
  long start1 = tb.cycle;
  tb.issue(c1);
  long done0_at = -1;
  long done1_at = -1;
  while (tb.cycle - start < 200 && (done0_at < 0 || done1_at < 0)) {
    tb.step();
    if (tb.done0) done0_at = tb.cycle - 1 - start;
    if (tb.done1) done1_at = tb.cycle - 1 - start1;
  }
  tb.check(done0_at == lane_latency(LANE_MODADD, m), "parallel: lane 0 latency");
  tb.check(done1_at == lane_latency(LANE_PROBE, m), "parallel: lane 1 latency");
  tb.check(tb.faults_cmd == faults, "parallel: fault raised");
  Bn e;
  BN_mod_add(e.p, a.p, b.p, n.p, bn_ctx());
  Bn got = bn_words(tb.get(BASE_D, m));
  tb.check(BN_cmp(got.p, e.p) == 0, "parallel: lane 0 result");
  std::vector<uint64_t> pw = words_bn(p, m);
  tb.check(tb.top->rsp1_w0 == pw[0] && tb.top->rsp1_wtop == pw[m - 1], "parallel: lane 1 probe");
}

// LANE_ENT on lane 0: word i is the entropy word offered in its write cycle,
// or zero, and only offered words are popped
static void lane_ent_case(Tb& tb, long m, long avail, long late, int d) {
  std::string tag = "ENT m=" + std::to_string(m) + " avail=" + std::to_string(avail) +
                    (late >= 0 ? " late" : "");
  tb.ent_words.clear();
  std::vector<uint64_t> offered;
  for (long i = 0; i < avail; i++) offered.push_back(tb.rng() | 1);
  for (uint64_t w : offered) tb.ent_words.push_back(w);
  uint64_t late_word = tb.rng() | 1;
  std::vector<uint64_t> before = tb.mem;
  Cmd c;
  c.unit = UNIT_LANE0;
  c.op = LANE_ENT;
  c.m = static_cast<int>(m);
  c.a = static_cast<int>(tb.rng() & 2047);
  c.b = static_cast<int>(tb.rng() & 2047);
  c.n = static_cast<int>(tb.rng() & 2047);
  c.d = d;
  long pops = tb.ent_pops;
  long bad = tb.ent_bad_pops;
  long faults = tb.faults_cmd + tb.faults_swap;
  tb.writes.clear();
  long start = tb.cycle;
  tb.issue(c);
  long lat = tb.done0 ? 0 : -1;
  while (lat < 0 && tb.cycle - start < LIMIT) {
    if (late >= 0 && tb.cycle - start == late) tb.ent_words.push_back(late_word);
    tb.step();
    if (tb.done0) lat = tb.cycle - 1 - start;
  }
  tb.check(lat == m + 6, tag + ": latency " + std::to_string(lat));
  tb.check(tb.faults_cmd + tb.faults_swap == faults, tag + ": fault raised");
  tb.check(tb.ent_bad_pops == bad, tag + ": pop without a word");
  long popped = tb.ent_pops - pops;
  check_writes(tb, d, m, tag);
  std::vector<uint64_t> got = tb.get(d, m);
  bool ok = true;
  if (late < 0) {
    tb.check(popped == std::min(avail, m), tag + ": pop count " + std::to_string(popped));
    for (long i = 0; i < m; i++) ok = ok && got[i] == (i < avail ? offered[i] : 0);
    tb.check(static_cast<long>(tb.ent_words.size()) == avail - std::min(avail, m),
             tag + ": words left in the buffer");
  } else {
    // the late word lands in exactly one position, every other word is zero
    long hits = 0;
    for (long i = 0; i < m; i++) {
      if (got[i] == late_word) hits++;
      else ok = ok && got[i] == 0;
    }
    tb.check(hits == popped && popped == 1 && tb.ent_words.empty(), tag + ": late word popped once");
  }
  tb.check(ok, tag + ": words written");
  for (long i = 0; i < m; i++) before[(d + i) & 2047] = tb.mem[(d + i) & 2047];
  tb.check(before == tb.mem, tag + ": memory outside d changed");
  tb.ent_words.clear();
}

static void lane_ent(Tb& tb) {
  for (int m : M_SET) {
    lane_ent_case(tb, m, m, -1, BASE_D);
    lane_ent_case(tb, m, m + 3, -1, BASE_S);
    lane_ent_case(tb, m, 0, -1, BASE_D);
    lane_ent_case(tb, m, static_cast<long>(tb.rng() % m), -1, BASE_D);
    lane_ent_case(tb, m, 0, 3 + static_cast<long>(tb.rng() % m), BASE_D);
  }
  lane_ent_case(tb, 1, 1, -1, BASE_D + 9);
  lane_ent_case(tb, 2, 0, -1, 2047);

  // words on offer are left alone by every other command and by lane 1
  for (int i = 0; i < 4; i++) tb.ent_words.push_back(tb.rng());
  long pops = tb.ent_pops;
  Bn n = rand_modulus(tb, 4, 256);
  lane_case(tb, 1, LANE_CONST, 4, n, n, n, 0, 1, BASE_D);
  lane_case(tb, 0, LANE_MODADD, 4, rand_below(tb, n, 4), rand_below(tb, n, 4), n, 0, 0, BASE_D);
  lane_case(tb, 0, LANE_COPY, 4, n, n, n, 0, 0, BASE_D);
  tb.check(tb.ent_pops == pops, "ENT: pop outside LANE_ENT");
  tb.ent_words.clear();
}

static void faults(Tb& tb) {
  Cmd c;
  c.unit = UNIT_LANE0;
  c.op = LANE_MODADD;
  c.m = 16;
  c.a = BASE_A;
  c.b = BASE_B;
  c.n = BASE_N;
  c.d = BASE_D;
  Bn n = rand_modulus(tb, 16, 1024);
  Bn a = rand_below(tb, n, 16);
  Bn b = rand_below(tb, n, 16);
  tb.put(BASE_A, words_bn(a, 16));
  tb.put(BASE_B, words_bn(b, 16));
  tb.put(BASE_N, words_bn(n, 16));

  // a second command to the busy lane is refused, the first completes
  long start = tb.cycle;
  long before = tb.faults_cmd;
  tb.issue(c);
  for (int i = 0; i < 10; i++) tb.step();
  Cmd other = c;
  other.op = LANE_CONST;
  other.d = BASE_S;
  tb.issue(other);
  long done_at = -1;
  while (tb.cycle - start < 200 && done_at < 0) {
    tb.step();
    if (tb.done0) done_at = tb.cycle - 1 - start;
  }
  for (int i = 0; i < 4; i++) tb.step();
  tb.check(done_at == lane_latency(LANE_MODADD, 16), "busy: first command latency");
  tb.check(tb.faults_cmd == before + 1, "busy: fault_cmd once");
  Bn e;
  BN_mod_add(e.p, a.p, b.p, n.p, bn_ctx());
  tb.check(BN_cmp(bn_words(tb.get(BASE_D, 16)).p, e.p) == 0, "busy: first result");

  // a command in the done cycle is refused too
  start = tb.cycle;
  before = tb.faults_cmd;
  c.op = LANE_COPY;
  tb.issue(c);
  while (tb.cycle - start < lane_latency(LANE_COPY, 16)) tb.step();
  tb.issue(c);
  for (int i = 0; i < 4; i++) tb.step();
  tb.check(tb.faults_cmd == before + 1, "busy: command in the done cycle");
  for (int i = 0; i < 200; i++) tb.step();

  // illegal operation and lengths
  int bad_ops[][3] = {{UNIT_LANE0, 11, 4}, {UNIT_LANE1, LANE_ENT, 4}, {UNIT_LANE1, 15, 4}, {UNIT_LANE0, LANE_ADD, 0},
                      {UNIT_LANE1, LANE_ADD, 65}, {UNIT_CONST, 6, 4}, {UNIT_CONST, CONST_RMODN, 0},
                      {UNIT_CONST, CONST_R2, 3}, {UNIT_CONST, 5, 4}};
  for (auto& bad : bad_ops) {
    before = tb.faults_cmd;
    Cmd x = c;
    x.unit = bad[0];
    x.op = bad[1];
    x.m = bad[2];
    tb.writes.clear();
    tb.issue(x);
    for (int i = 0; i < 300; i++) tb.step();
    tb.check(tb.faults_cmd == before + 1, "illegal command: fault_cmd");
    tb.check(tb.writes.empty(), "illegal command: memory written");
  }

  // equal swap rails
  for (int rails = 0; rails < 2; rails++) {
    before = tb.faults_swap;
    Cmd s = c;
    s.unit = rails ? UNIT_LANE1 : UNIT_LANE0;
    s.op = LANE_SEL;
    s.swap_t = rails;
    s.swap_f = rails;
    tb.issue(s);
    for (int i = 0; i < 200; i++) tb.step();
    tb.check(tb.faults_swap > before, "equal swap rails: fault_swap");
  }
}

static void zeroize_case(Tb& tb) {
  Bn n = rand_modulus(tb, 32, 2048);
  tb.put(BASE_A, words_bn(rand_below(tb, n, 32), 32));
  tb.put(BASE_N, words_bn(n, 32));
  Cmd c;
  c.unit = UNIT_LANE1;
  c.op = LANE_PROBE;
  c.m = 4;
  c.a = BASE_A;
  Bn zero;
  BN_zero(zero.p);
  lane_case(tb, 1, LANE_PROBE, 4, bn_words(tb.get(BASE_A, 4)), zero, zero, 0, 0, BASE_D);
  tb.check(tb.top->rsp1_w0 != 0, "zeroize: probe word present");
  Cmd r;
  r.unit = UNIT_CONST;
  r.op = CONST_RMODN;
  r.m = 32;
  r.a = BASE_N;
  r.d = BASE_D;
  Cmd l;
  l.unit = UNIT_LANE0;
  l.op = LANE_MODADD;
  l.m = 32;
  l.a = BASE_A;
  l.b = BASE_A;
  l.n = BASE_N;
  l.d = BASE_S;
  for (int which = 0; which < 2; which++) {
    tb.issue(which ? l : r);
    for (int i = 0; i < 60; i++) tb.step();
    tb.top->zeroize = 1;
    tb.step();
    tb.check(tb.top->zeroize_busy, "zeroize: busy while zeroize is high");
    tb.top->zeroize = 0;
    tb.top->eval();
    tb.check(tb.top->zeroize_busy, "zeroize: busy held for the cycle after zeroize");
    tb.writes.clear();
    bool quiet = true;
    for (int i = 0; i < 400; i++) {
      tb.step();
      quiet = quiet && !tb.done0 && !tb.done1 && !tb.donec && !tb.top->mem_en;
      if (i == 1) tb.check(!tb.top->zeroize_busy, "zeroize: busy one cycle after zeroize");
    }
    tb.check(quiet && tb.writes.empty(), "zeroize: stopped command stays stopped");
  }
  tb.check(tb.top->rsp0_flags == 0 && tb.top->rsp1_w0 == 0 && tb.top->rsp1_wtop == 0,
           "zeroize: responses cleared");
  // accepted again straight away
  lane_case(tb, 0, LANE_COPY, 8, bn_words(rand_words(tb, 8)), zero, zero, 0, 0, BASE_D);
}

static uint64_t expect_w(uint64_t n0) {
  Bn n, two64, inv;
  BN_set_word(n.p, n0);
  BN_set_bit(two64.p, 64);
  BN_mod_inverse(inv.p, n.p, two64.p, bn_ctx());
  BN_sub(inv.p, two64.p, inv.p);
  BN_nnmod(inv.p, inv.p, two64.p, bn_ctx());
  return words_bn(inv, 1)[0];
}

static long const_w(Tb& tb, uint64_t n0) {
  tb.mem[BASE_N] = n0;
  std::vector<uint64_t> before = tb.mem;
  Cmd c;
  c.unit = UNIT_CONST;
  c.op = CONST_W;
  c.m = static_cast<int>(tb.rng() & 127);
  c.a = BASE_N;
  c.d = BASE_D + 7;
  tb.writes.clear();
  long lat = tb.run(c, LIMIT);
  char tag[64];
  std::snprintf(tag, sizeof tag, "W n0=%016llx", static_cast<unsigned long long>(n0));
  tb.check(lat == 64, std::string(tag) + ": latency " + std::to_string(lat));
  check_writes(tb, BASE_D + 7, 1, tag);
  uint64_t e = expect_w(n0);
  tb.check(tb.mem[BASE_D + 7] == e, std::string(tag) + ": value");
  before[BASE_D + 7] = tb.mem[BASE_D + 7];
  tb.check(before == tb.mem, std::string(tag) + ": memory outside d changed");
  return lat;
}

static long const_rmodn(Tb& tb, const Bn& n, long m, const std::string& name) {
  tb.put(BASE_N, words_bn(n, m));
  std::vector<uint64_t> before = tb.mem;
  Cmd c;
  c.unit = UNIT_CONST;
  c.op = CONST_RMODN;
  c.m = static_cast<int>(m);
  c.a = BASE_N;
  c.d = BASE_D;
  tb.writes.clear();
  long lat = tb.run(c, LIMIT);
  std::string tag = "RMODN " + name + " m=" + std::to_string(m);
  tb.check(lat == t_rmodn(m), tag + ": latency " + std::to_string(lat));
  check_writes(tb, BASE_D, m, tag);
  Bn e = bn_pow2(64 * m);
  BN_nnmod(e.p, e.p, n.p, bn_ctx());
  Bn got = bn_words(tb.get(BASE_D, m));
  tb.check(BN_cmp(got.p, e.p) == 0, tag + ": value " + bn_str(got) + " expected " + bn_str(e));
  for (long i = 0; i < m; i++) before[BASE_D + i] = tb.mem[BASE_D + i];
  tb.check(before == tb.mem, tag + ": memory outside d changed");
  return lat;
}

static long const_r2(Tb& tb, MmModel& mm, const Bn& n, long m, const std::string& name,
                     long intrude_at = -1) {
  tb.put(BASE_N, words_bn(n, m));
  mm.n = n;
  mm.m = m;
  mm.loads = 0;
  mm.muls = 0;
  mm.bad = 0;
  mm.done_at = -1;
  mm.expect_mm = static_cast<int>(tb.rng() & 1);
  mm.expect_a = BASE_S;
  mm.expect_m = m;
  mm.issue_cycles.clear();
  mm.ops.clear();
  mm.sels.clear();
  Cmd c;
  c.unit = UNIT_CONST;
  c.op = CONST_R2;
  c.m = static_cast<int>(m);
  c.a = BASE_N;
  c.d = BASE_S;
  c.sel = mm.expect_mm | (static_cast<int>(tb.rng()) & 0x1e);
  long faults = tb.faults_cmd;
  long lanes_done = 0;
  long start = tb.cycle;
  Bn lane_value = bn_words(rand_words(tb, m));
  tb.put(BASE_A, words_bn(lane_value, m));
  tb.issue(c);
  long lat = -1;
  while (tb.cycle - start < 100000 && lat < 0) {
    if (tb.cycle - start == intrude_at) {
      // lane 0 stays free for the bus while the constant unit doubles
      Cmd x;
      x.unit = UNIT_LANE0;
      x.op = LANE_COPY;
      x.m = static_cast<int>(m);
      x.a = BASE_A;
      x.d = BASE_D;
      tb.drive(x);
    } else {
      tb.idle_bus();
    }
    tb.step();
    if (tb.done0 || tb.done1) lanes_done++;
    if (tb.donec) lat = tb.cycle - 1 - start;
  }
  std::string tag = "R2 " + name + " m=" + std::to_string(m);
  tb.check(lat == t_r2(m), tag + ": latency " + std::to_string(lat) + " expected " +
                               std::to_string(t_r2(m)));
  tb.check(lanes_done == (intrude_at >= 0 ? 1 : 0), tag + ": lane done count");
  tb.check(tb.faults_cmd == faults, tag + ": fault_cmd count");
  if (intrude_at >= 0) {
    tb.check(BN_cmp(bn_words(tb.get(BASE_D, m)).p, lane_value.p) == 0,
             tag + ": lane command beside R2");
  }
  tb.check(mm.loads == 2 && mm.muls == 7 && mm.bad == 0, tag + ": multiplier commands");
  // load of all four stores, six squarings, load of YA and YB, one product,
  // each issued in the cycle after the previous done
  bool spaced = mm.issue_cycles.size() == 9;
  for (size_t i = 0; spaced && i < mm.issue_cycles.size(); i++) {
    bool load = i == 0 || i == 7;
    spaced = mm.ops[i] == (load ? MM_LOAD : MM_MUL) &&
             (!load || mm.sels[i] == (i == 0 ? 0x1e : 0x14));
    if (i > 0) {
      long gap = (mm.ops[i - 1] == MM_LOAD ? t_mm_load(m) : t_mm_mul(m)) + 1;
      spaced = spaced && mm.issue_cycles[i] - mm.issue_cycles[i - 1] == gap;
    }
  }
  tb.check(spaced, tag + ": multiplier command order and spacing");
  Bn z = bn_pow2(64 * (m - 1));
  Bn got = bn_words(tb.get(BASE_S, m));
  tb.check(BN_cmp(got.p, z.p) == 0, tag + ": scratch holds 2^(64(m-1))");
  Bn r2 = bn_pow2(128 * m);
  BN_nnmod(r2.p, r2.p, n.p, bn_ctx());
  bool all = true;
  for (int s = 1; s < 5; s++) all = all && BN_cmp(mm.store[s].p, r2.p) == 0;
  tb.check(all, tag + ": model multiplier holds R^2 mod N in all four stores");
  return lat;
}

// the first half of R^2 alone: x at d, congruent to 2^(m+1) R and below R,
// and 2^(64(m-1)) at d + m
static long const_r2prep(Tb& tb, const Bn& n, long m, const std::string& name) {
  tb.put(BASE_N, words_bn(n, m));
  std::vector<uint64_t> before = tb.mem;
  Cmd c;
  c.unit = UNIT_CONST;
  c.op = CONST_R2PREP;
  c.m = static_cast<int>(m);
  c.a = BASE_N;
  c.d = BASE_S;
  c.sel = static_cast<int>(tb.rng() & 31);
  tb.writes.clear();
  long lat = tb.run(c, LIMIT);
  std::string tag = "R2PREP " + name + " m=" + std::to_string(m);
  tb.check(lat == t_r2prep(m), tag + ": latency " + std::to_string(lat));
  check_writes(tb, BASE_S, 2 * m, tag);
  Bn x = bn_words(tb.get(BASE_S, m));
  Bn e = bn_pow2(64 * m + m + 1);
  BN_nnmod(e.p, e.p, n.p, bn_ctx());
  Bn xr;
  BN_nnmod(xr.p, x.p, n.p, bn_ctx());
  tb.check(BN_cmp(xr.p, e.p) == 0, tag + ": x congruent to 2^(m+1) R");
  Bn z = bn_pow2(64 * (m - 1));
  tb.check(BN_cmp(bn_words(tb.get(BASE_S + static_cast<int>(m), m)).p, z.p) == 0,
           tag + ": 2^(64(m-1)) after x");
  for (long i = 0; i < 2 * m; i++) before[BASE_S + i] = tb.mem[BASE_S + i];
  tb.check(before == tb.mem, tag + ": memory outside d changed");
  return lat;
}

static long const_wmac(Tb& tb, long m, const Bn& a, uint64_t w, const Bn& b, int d) {
  tb.put(BASE_A, words_bn(a, m));
  tb.put(BASE_B, words_bn(b, m));
  tb.mem[BASE_N] = w;
  std::vector<uint64_t> before = tb.mem;
  Cmd c;
  c.unit = UNIT_CONST;
  c.op = CONST_WMAC;
  c.m = static_cast<int>(m);
  c.a = BASE_A;
  c.b = BASE_B;
  c.n = BASE_N;
  c.d = d;
  tb.writes.clear();
  long lat = tb.run(c, LIMIT);
  std::string tag = "WMAC m=" + std::to_string(m);
  tb.check(lat == t_wmac(m), tag + ": latency " + std::to_string(lat));
  check_writes(tb, d, m + 1, tag);
  Bn e, wb;
  BN_set_word(wb.p, w);
  BN_mul(e.p, a.p, wb.p, bn_ctx());
  BN_add(e.p, e.p, b.p);
  Bn got = bn_words(tb.get(d, m + 1));
  tb.check(BN_cmp(got.p, e.p) == 0, tag + ": value " + bn_str(got) + " expected " + bn_str(e));
  for (long i = 0; i <= m; i++) before[(d + i) & 2047] = tb.mem[(d + i) & 2047];
  tb.check(before == tb.mem, tag + ": memory outside d changed");
  return lat;
}

struct Curve {
  const char* name;
  long m;
  const char* hex;
};

// FIPS 186-4 D.1.2 (P-256, P-384, P-521), RFC 7748 and RFC 8032 (Curve25519)
static const Curve CURVES[] = {
    {"P-256 p", 4, "FFFFFFFF00000001000000000000000000000000FFFFFFFFFFFFFFFFFFFFFFFF"},
    {"P-256 n", 4, "FFFFFFFF00000000FFFFFFFFFFFFFFFFBCE6FAADA7179E84F3B9CAC2FC632551"},
    {"P-384 p", 6,
     "FFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFEFFFFFFFF0000000000000000"
     "FFFFFFFF"},
    {"P-384 n", 6,
     "FFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFC7634D81F4372DDF581A0DB248B0A77AECEC196A"
     "CCC52973"},
    {"P-521 p", 9,
     "01FF"
     "FFFFFFFF" "FFFFFFFF" "FFFFFFFF" "FFFFFFFF" "FFFFFFFF" "FFFFFFFF" "FFFFFFFF" "FFFFFFFF"
     "FFFFFFFF" "FFFFFFFF" "FFFFFFFF" "FFFFFFFF" "FFFFFFFF" "FFFFFFFF" "FFFFFFFF" "FFFFFFFF"},
    {"P-521 n", 9,
     "01FF"
     "FFFFFFFF" "FFFFFFFF" "FFFFFFFF" "FFFFFFFF" "FFFFFFFF" "FFFFFFFF" "FFFFFFFF" "FFFFFFFA"
     "51868783" "BF2F966B" "7FCC0148" "F709A5D0" "3BB5C9B8" "899C47AE" "BB6FB71E" "91386409"},
    {"X25519 p", 4, "7FFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFFED"},
    {"X25519 l", 4, "1000000000000000000000000000000014DEF9DEA2F79CD65812631A5CF5D3ED"},
};

// RSA moduli have 64m or 64m-1 bits, the +wide run takes the others
static bool in_contract(const Bn& n, long m) {
  int bits = BN_num_bits(n.p);
  return bits == 64 * m || bits == 64 * m - 1;
}

static void check_curve_constants(Tb& tb) {
  Bn p25519 = bn_pow2(255);
  BN_sub_word(p25519.p, 19);
  Bn l = bn_pow2(252);
  Bn add;
  BIGNUM* t = nullptr;
  BN_dec2bn(&t, "27742317777372353535851937790883648493");
  BN_add(l.p, l.p, t);
  BN_free(t);
  Bn p521 = bn_pow2(521);
  BN_sub_word(p521.p, 1);
  tb.check(BN_cmp(bn_hex(CURVES[6].hex).p, p25519.p) == 0, "curve table: 2^255 - 19");
  tb.check(BN_cmp(bn_hex(CURVES[7].hex).p, l.p) == 0, "curve table: l");
  tb.check(BN_cmp(bn_hex(CURVES[4].hex).p, p521.p) == 0, "curve table: 2^521 - 1");
  const int nids[] = {NID_X9_62_prime256v1, NID_secp384r1, NID_secp521r1};
  for (int c = 0; c < 3; c++) {
    EC_GROUP* g = EC_GROUP_new_by_curve_name(nids[c]);
    Bn p, a, b;
    EC_GROUP_get_curve(g, p.p, a.p, b.p, bn_ctx());
    tb.check(BN_cmp(bn_hex(CURVES[2 * c].hex).p, p.p) == 0, "curve table: p against libcrypto");
    tb.check(BN_cmp(bn_hex(CURVES[2 * c + 1].hex).p, EC_GROUP_get0_order(g)) == 0,
             "curve table: n against libcrypto");
    EC_GROUP_free(g);
  }
  for (int i = 0; i < 8; i++) {
    Bn v = bn_hex(CURVES[i].hex);
    tb.check(BN_is_odd(v.p) && BN_num_bits(v.p) <= 64 * CURVES[i].m, "curve table: width");
  }
}

int main(int argc, char** argv) {
  VerilatedContext* ctx = new VerilatedContext;
  ctx->commandArgs(argc, argv);
  bool figures = false;
  bool wide = false;
  for (int i = 1; i < argc; i++) {
    if (!std::strcmp(argv[i], "+figures")) figures = true;
    if (!std::strcmp(argv[i], "+wide")) wide = true;
  }
  Tb tb(ctx, 0x6d6f64617269ULL, "modarith");
  // a fault pulse out of reset would raise a false alarm at the fault monitor
  tb.check(tb.faults_cmd == 0 && tb.faults_swap == 0, "no fault in the first cycle after reset");
  MmModel mm;
  mm.attach(&tb);
  check_curve_constants(tb);

  if (figures) {
    std::printf("modarith latency in cycles, issue to done, measured in simulation\n");
    std::printf("%-12s %7s %7s %7s\n", "operation", "m=4", "m=16", "m=32");
    for (int op = LANE_MODADD; op <= LANE_CONST; op++) {
      std::printf("LANE_%-7s", lane_name(op));
      for (int m : {4, 16, 32}) {
        Bn n = rand_modulus(tb, m, 64 * m);
        std::printf(" %7ld", lane_case(tb, op & 1, op, m, rand_below(tb, n, m),
                                       rand_below(tb, n, m), n, 1, 1, BASE_D));
      }
      std::printf("\n");
    }
    std::printf("%-12s", "CONST_RMODN");
    for (int m : {4, 16, 32}) std::printf(" %7ld", const_rmodn(tb, rand_modulus(tb, m, 64 * m), m, "random"));
    std::printf("\n%-12s", "CONST_WMAC");
    for (int m : {4, 16, 32}) {
      Bn a = bn_words(rand_words(tb, m));
      std::printf(" %7ld", const_wmac(tb, m, a, tb.rng(), a, BASE_D));
    }
    std::printf("\n%-12s %7ld (any m)\n", "CONST_W", const_w(tb, tb.rng() | 1));
    tb.check(ctx->gotError() == false, "assertions");
    tb.score.report();
    return tb.score.errors ? 1 : 0;
  }

  if (wide) {
    // curve moduli shorter than 64m - 1 bits, then random ones down to a top word of 1
    for (const Curve& cv : CURVES) {
      Bn n = bn_hex(cv.hex);
      if (in_contract(n, cv.m)) continue;
      const_rmodn(tb, n, cv.m, cv.name);
      const_r2(tb, mm, n, cv.m, cv.name);
    }
    for (int m : M_SET) const_r2prep(tb, rand_modulus(tb, m, 64 * (m - 1) + 1), m, "top word 1");
    for (int m : M_SET) {
      for (long bits : {64L * (m - 1) + 1, 64L * (m - 1) + 2, 64L * m - 2,
                        64L * (m - 1) + 1 + static_cast<long>(tb.rng() % 62)}) {
        Bn n = rand_modulus(tb, m, bits);
        std::string name = "random " + std::to_string(bits) + " bits";
        const_rmodn(tb, n, m, name);
        if (m <= 32 || bits == 64L * (m - 1) + 1) const_r2(tb, mm, n, m, name);
      }
    }
    tb.score.report();
    std::printf("%s\n", tb.score.errors ? "FAILED" : "PASSED");
    return tb.score.errors ? 1 : 0;
  }

  lane_random(tb);
  lane_directed(tb);
  lane_parallel(tb);
  lane_ent(tb);
  faults(tb);

  // W, with the edge values of n0
  const_w(tb, 1);
  const_w(tb, ~0ULL);
  const_w(tb, 3);
  const_w(tb, 0x8000000000000001ULL);
  for (int i = 0; i < 200; i++) const_w(tb, tb.rng() | 1);

  // R mod N, random and at the edges of each RSA class
  for (int m : M_SET) {
    const_rmodn(tb, rand_modulus(tb, m, 64 * m), m, "random");
    const_rmodn(tb, rand_modulus(tb, m, 64 * m - 1), m, "random, top bit clear");
  }
  for (long m = 8; m <= 64; m += 8) {
    Bn lo = bn_pow2(64 * m - 2);
    BN_add_word(lo.p, 1);
    Bn hi = bn_pow2(64 * m);
    BN_sub_word(hi.p, 1);
    const_rmodn(tb, lo, m, "class minimum");
    const_rmodn(tb, hi, m, "class maximum");
    const_r2(tb, mm, lo, m, "class minimum");
    const_r2(tb, mm, hi, m, "class maximum");
  }
  for (const Curve& cv : CURVES) {
    Bn n = bn_hex(cv.hex);
    const_rmodn(tb, n, cv.m, cv.name);
    const_r2(tb, mm, n, cv.m, cv.name);
  }

  for (int m : M_SET) {
    const_r2prep(tb, rand_modulus(tb, m, 64 * m), m, "random");
    const_r2prep(tb, rand_modulus(tb, m, 64 * m - 1 - static_cast<long>(tb.rng() % 63)), m,
                 "random short");
  }
  for (const Curve& cv : CURVES) const_r2prep(tb, bn_hex(cv.hex), cv.m, cv.name);

  // a bus command to lane 0 during the doubling passes of R2
  {
    Bn n = rand_modulus(tb, 6, 384);
    const_r2(tb, mm, n, 6, "lane 0 beside the doublings", 2 * 6 + 8);
  }

  // vector by word plus vector
  for (int m : M_SET) {
    for (int rep = 0; rep < 3; rep++) {
      Bn a = bn_words(rand_words(tb, m));
      Bn b = bn_words(rand_words(tb, m));
      const_wmac(tb, m, a, tb.rng(), b, rep == 2 ? BASE_B : BASE_D);
    }
    Bn all = bn_pow2(64 * m);
    BN_sub_word(all.p, 1);
    const_wmac(tb, m, all, ~0ULL, all, BASE_A);
    Bn zero;
    BN_zero(zero.p);
    const_wmac(tb, m, zero, 0, all, BASE_D);
  }

  zeroize_case(tb);

  tb.check(ctx->gotError() == false, "assertions");
  tb.score.report();
  std::printf("%s\n", tb.score.errors ? "FAILED" : "PASSED");
  return tb.score.errors ? 1 : 0;
}
