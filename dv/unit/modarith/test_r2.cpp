#include <cstring>

#include "Vtb_r2.h"
#include "modarith_harness.h"
#include "verilated.h"

typedef Harness<Vtb_r2> Tb;

static const int BASE_N = 0;
static const int BASE_W = 100;
static const int BASE_S = 128;
static const int BASE_D = 256;
static const int BASE_B = 384;
static const int SEL_N = 1;

static long clashes = 0;
static bool mm_done = false;

// outputs of the current cycle, sampled ahead of its rising edge
static void sample(Tb& tb) {
  mm_done = tb.top->done_mm;
  if (tb.top->port_clash) clashes++;
}

static long run_mm(Tb& tb, Cmd c, int yone, long limit) {
  c.unit = UNIT_MM0;
  tb.top->cmd_yone = yone;
  long start = tb.cycle;
  tb.issue(c);
  tb.top->cmd_yone = 0;
  while (tb.cycle - start < limit) {
    tb.step();
    if (mm_done) return tb.cycle - 1 - start;
  }
  return -1;
}

static long run_unit(Tb& tb, const Cmd& c, long limit) {
  long start = tb.cycle;
  tb.issue(c);
  while (tb.cycle - start < limit) {
    tb.step();
    if (tb.done_of(c.unit)) return tb.cycle - 1 - start;
  }
  return -1;
}

struct R2Result {
  long w_latency;
  long r2_latency;
  bool ok;
};

// W and R^2 through the constant unit, read back with one MM_MUL_OUT in which
// context A multiplies by 1: A = XA/R = R mod N and B = XB YB/R = R^3 mod N
static R2Result r2_case(Tb& tb, const Bn& n, long m, const std::string& name) {
  R2Result res;
  long errors = tb.score.errors;
  long faults = tb.faults_cmd + tb.faults_swap;
  std::string tag = name + " m=" + std::to_string(m);
  tb.put(BASE_N, words_bn(n, m));

  Cmd w;
  w.unit = UNIT_CONST;
  w.op = CONST_W;
  w.m = static_cast<int>(m);
  w.a = BASE_N;
  w.d = BASE_W;
  res.w_latency = run_unit(tb, w, 1000);
  tb.check(res.w_latency == 64, tag + ": W latency");
  Bn two64 = bn_pow2(64);
  Bn inv;
  Bn n0;
  BN_set_word(n0.p, words_bn(n, m)[0]);
  BN_mod_inverse(inv.p, n0.p, two64.p, bn_ctx());
  BN_sub(inv.p, two64.p, inv.p);
  tb.check(tb.mem[BASE_W] == words_bn(inv, 1)[0], tag + ": W value");

  Cmd load;
  load.op = MM_LOAD;
  load.m = static_cast<int>(m);
  load.a = BASE_N;
  load.sel = SEL_N;
  tb.check(run_mm(tb, load, 0, 1000) == t_mm_load(m), tag + ": MM_LOAD latency");
  Cmd loadw;
  loadw.op = MM_LOADW;
  loadw.m = static_cast<int>(m);
  loadw.a = BASE_W;
  tb.check(run_mm(tb, loadw, 0, 1000) == 5, tag + ": MM_LOADW latency");

  Cmd r2;
  r2.unit = UNIT_CONST;
  r2.op = CONST_R2;
  r2.m = static_cast<int>(m);
  r2.a = BASE_N;
  r2.d = BASE_S;
  r2.sel = 0;
  res.r2_latency = run_unit(tb, r2, 200000);
  tb.check(res.r2_latency == t_r2(m), tag + ": R2 latency " + std::to_string(res.r2_latency) +
                                          " expected " + std::to_string(t_r2(m)));
  Bn scratch = bn_pow2(64 * (m - 1));
  tb.check(BN_cmp(bn_words(tb.get(BASE_S, m)).p, scratch.p) == 0, tag + ": scratch 2^(64(m-1))");

  Cmd out;
  out.op = MM_MUL_OUT;
  out.m = static_cast<int>(m);
  out.d = BASE_D;
  out.b = BASE_B;
  tb.check(run_mm(tb, out, 1, 200000) == t_mm_out(m), tag + ": MM_MUL_OUT latency");
  Bn r1 = bn_pow2(64 * m);
  BN_nnmod(r1.p, r1.p, n.p, bn_ctx());
  Bn r3 = bn_pow2(192 * m);
  BN_nnmod(r3.p, r3.p, n.p, bn_ctx());
  Bn a = bn_words(tb.get(BASE_D, m));
  Bn b = bn_words(tb.get(BASE_B, m));
  tb.check(BN_cmp(a.p, r1.p) == 0, tag + ": XA R^-1 = R mod N, so XA = R^2 mod N");
  tb.check(BN_cmp(b.p, r3.p) == 0, tag + ": XB YB R^-1 = R^3 mod N, so XB = YB = R^2 mod N");
  tb.check(tb.faults_cmd + tb.faults_swap == faults, tag + ": fault raised");
  res.ok = tb.score.errors == errors;
  return res;
}

// CONST_R2PREP and the multiplier steps issued from the bus, the sequence a
// sequencer runs to overlap the constants of two moduli
static long r2prep_case(Tb& tb, const Bn& n, long m, const std::string& name) {
  std::string tag = name + " prep m=" + std::to_string(m);
  tb.put(BASE_N, words_bn(n, m));
  Cmd w;
  w.unit = UNIT_CONST;
  w.op = CONST_W;
  w.m = static_cast<int>(m);
  w.a = BASE_N;
  w.d = BASE_W;
  run_unit(tb, w, 1000);
  Cmd load;
  load.op = MM_LOAD;
  load.m = static_cast<int>(m);
  load.a = BASE_N;
  load.sel = SEL_N;
  run_mm(tb, load, 0, 1000);
  Cmd loadw;
  loadw.op = MM_LOADW;
  loadw.m = static_cast<int>(m);
  loadw.a = BASE_W;
  run_mm(tb, loadw, 0, 1000);

  long start = tb.cycle;
  Cmd prep;
  prep.unit = UNIT_CONST;
  prep.op = CONST_R2PREP;
  prep.m = static_cast<int>(m);
  prep.a = BASE_N;
  prep.d = BASE_S;
  tb.check(run_unit(tb, prep, 200000) == t_r2prep(m), tag + ": R2PREP latency");
  load.a = BASE_S;
  load.sel = 0x1e;
  tb.check(run_mm(tb, load, 0, 1000) == t_mm_load(m), tag + ": load x");
  Cmd mul;
  mul.op = MM_MUL;
  mul.m = static_cast<int>(m);
  for (int i = 0; i < 6; i++) run_mm(tb, mul, 0, 200000);
  load.a = BASE_S + static_cast<int>(m);
  load.sel = 0x14;
  run_mm(tb, load, 0, 1000);
  run_mm(tb, mul, 0, 200000);
  long total = tb.cycle - start;
  tb.check(total == t_r2prep(m) + 1 + 2 * (t_mm_load(m) + 1) + 7 * (t_mm_mul(m) + 1),
           tag + ": sequence length " + std::to_string(total));

  Cmd out;
  out.op = MM_MUL_OUT;
  out.m = static_cast<int>(m);
  out.d = BASE_D;
  out.b = BASE_B;
  run_mm(tb, out, 1, 200000);
  Bn r1 = bn_pow2(64 * m);
  BN_nnmod(r1.p, r1.p, n.p, bn_ctx());
  Bn r3 = bn_pow2(192 * m);
  BN_nnmod(r3.p, r3.p, n.p, bn_ctx());
  tb.check(BN_cmp(bn_words(tb.get(BASE_D, m)).p, r1.p) == 0, tag + ": XA = R^2 mod N");
  tb.check(BN_cmp(bn_words(tb.get(BASE_B, m)).p, r3.p) == 0, tag + ": XB = YB = R^2 mod N");
  return total;
}

struct Curve {
  const char* name;
  long m;
  const char* hex;
};

// FIPS 186-4 D.1.2 and RFC 7748; test_modarith checks these against libcrypto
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

static bool in_contract(const Bn& n, long m) {
  int bits = BN_num_bits(n.p);
  return bits == 64 * m || bits == 64 * m - 1;
}

static Bn random_modulus(Tb& tb, long m, long bits) {
  std::vector<uint64_t> w(m);
  for (auto& x : w) x = tb.rng();
  Bn n = bn_words(w);
  BN_mask_bits(n.p, static_cast<int>(bits));
  BN_set_bit(n.p, static_cast<int>(bits - 1));
  BN_set_bit(n.p, 0);
  return n;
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
  Tb tb(ctx, 0x72325f7465737431ULL, "modarith-r2");
  tb.top->cmd_yone = 0;
  tb.before_edge = [&tb]() { sample(tb); };

  if (figures) {
    std::printf("CONST_W and CONST_R2 with rpk_mm, cycles from issue to done (simulated)\n");
    std::printf("%-22s %3s %6s %8s %s\n", "modulus", "m", "W", "R2", "R^2 value");
    long bad = 0;
    for (long m = 8; m <= 64; m += 8) {
      Bn n = random_modulus(tb, m, 64 * m);
      R2Result r = r2_case(tb, n, m, "RSA class " + std::to_string(m / 8));
      std::printf("RSA class %-12ld %3ld %6ld %8ld %s\n", m / 8, m, r.w_latency, r.r2_latency,
                  r.ok ? "correct" : "WRONG");
      if (!r.ok) bad++;
    }
    for (const Curve& cv : CURVES) {
      if (std::strstr(cv.name, " p") == nullptr) continue;
      Bn n = bn_hex(cv.hex);
      R2Result r = r2_case(tb, n, cv.m, cv.name);
      std::printf("%-22s %3ld %6ld %8ld %s\n", cv.name, cv.m, r.w_latency, r.r2_latency,
                  r.ok ? "correct" : "WRONG");
      if (!r.ok) bad++;
    }
    if (clashes != 0 || ctx->gotError()) bad++;
    std::printf("%s\n", bad ? "FAILED" : "PASSED");
    return bad ? 1 : 0;
  }

  if (wide) {
    for (const Curve& cv : CURVES) {
      Bn n = bn_hex(cv.hex);
      if (!in_contract(n, cv.m)) r2_case(tb, n, cv.m, cv.name);
    }
    for (long m : {4, 6, 9, 17, 32}) {
      r2_case(tb, random_modulus(tb, m, 64 * (m - 1) + 1), m, "top word 1");
      r2_case(tb, random_modulus(tb, m, 64 * m - 2 - static_cast<long>(tb.rng() % 60)), m,
              "random short");
    }
  } else {
    for (long m = 8; m <= 64; m += 8) {
      Bn lo = bn_pow2(64 * m - 2);
      BN_add_word(lo.p, 1);
      Bn hi = bn_pow2(64 * m);
      BN_sub_word(hi.p, 1);
      r2_case(tb, lo, m, "class minimum");
      r2_case(tb, hi, m, "class maximum");
    }
    for (const Curve& cv : CURVES) {
      Bn n = bn_hex(cv.hex);
      r2_case(tb, n, cv.m, cv.name);
    }
    for (long m : {4, 5, 12, 16}) r2_case(tb, random_modulus(tb, m, 64 * m - 1), m, "random");
    for (long m : {4, 9, 16}) r2_case(tb, random_modulus(tb, m, 64 * (m - 1) + 1), m, "top word 1");
    for (long m : {4, 9, 16, 32}) {
      r2prep_case(tb, random_modulus(tb, m, 64 * m - static_cast<long>(tb.rng() % 64)), m, "random");
    }
    for (const Curve& cv : CURVES) r2prep_case(tb, bn_hex(cv.hex), cv.m, cv.name);
  }

  tb.check(clashes == 0, "memory port clash");
  tb.check(ctx->gotError() == false, "assertions");
  tb.score.report();
  std::printf("%s\n", tb.score.errors ? "FAILED" : "PASSED");
  return tb.score.errors ? 1 : 0;
}
