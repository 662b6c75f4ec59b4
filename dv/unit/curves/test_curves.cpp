// Curve constant table against values computed with OpenSSL.
#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/obj_mac.h>

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <map>
#include <memory>
#include <random>
#include <vector>

#include "Vrpk_ecc_curves.h"
#include "verilated.h"

namespace {

constexpr int kTableWords = 12;
constexpr int kQuadWords = 4;
constexpr int kConstants = 16;

// RPK_EK_* codes
enum Index {
  kP = 0,
  kN,
  kBM,
  kGX,
  kPad,
  kR2P,
  kR2N,
  kOneP,
  kOneN,
  kWP,
  kWN,
  kPM2,
  kFold,
  kBlind,
  kGXM,
  kGYM
};

const char* const kIndexNames[kConstants] = {"P",    "N",    "B_M", "GX", "PAD", "R2P",
                                             "R2N",  "ONEP", "ONEN", "WP", "WN", "PM2",
                                             "FOLD", "BLIND", "GX_M", "GY_M"};

using Words = std::array<uint64_t, 16>;

struct Bn {
  BIGNUM* v = BN_new();
  Bn() {}
  Bn(const Bn&) = delete;
  Bn& operator=(const Bn&) = delete;
  ~Bn() { BN_free(v); }
};

Words words_of(const BIGNUM* value) {
  Words words{};
  int bytes = BN_num_bytes(value);
  if (bytes > kTableWords * 8) {
    std::printf("FAIL an expected constant is wider than twelve words\n");
    std::exit(1);
  }
  std::vector<unsigned char> le(kTableWords * 8, 0);
  BN_bn2lebinpad(value, le.data(), static_cast<int>(le.size()));
  for (int w = 0; w < kTableWords; w++)
    for (int b = 0; b < 8; b++) words[w] |= static_cast<uint64_t>(le[w * 8 + b]) << (8 * b);
  return words;
}

void must(int ok, const char* what) {
  if (!ok) {
    std::printf("FAIL openssl: %s\n", what);
    std::exit(1);
  }
}

struct Expected {
  // [curve code 0..5][index] words; codes 0 and 5 stay zero
  std::array<std::array<Words, kConstants>, 6> table{};
};

// the Montgomery and inverse constants shared by every curve
void fill_common(std::array<Words, kConstants>& out, const BIGNUM* p, const BIGNUM* n, int m,
                 BN_CTX* ctx) {
  Bn r, r2, two64, inv, value, two;
  BN_zero(r.v);
  must(BN_set_bit(r.v, 64 * m), "set R");
  BN_zero(two64.v);
  must(BN_set_bit(two64.v, 64), "set 2^64");
  must(BN_set_word(two.v, 2), "set 2");

  must(BN_mod_sqr(r2.v, r.v, p, ctx), "R^2 mod p");
  out[kR2P] = words_of(r2.v);
  must(BN_mod_sqr(r2.v, r.v, n, ctx), "R^2 mod n");
  out[kR2N] = words_of(r2.v);
  must(BN_nnmod(value.v, r.v, p, ctx), "R mod p");
  out[kOneP] = words_of(value.v);
  must(BN_nnmod(value.v, r.v, n, ctx), "R mod n");
  out[kOneN] = words_of(value.v);

  must(BN_mod_inverse(inv.v, p, two64.v, ctx) != nullptr, "p^-1 mod 2^64");
  must(BN_sub(value.v, two64.v, inv.v), "-p^-1");
  out[kWP] = words_of(value.v);
  must(BN_mod_inverse(inv.v, n, two64.v, ctx) != nullptr, "n^-1 mod 2^64");
  must(BN_sub(value.v, two64.v, inv.v), "-n^-1");
  out[kWN] = words_of(value.v);

  must(BN_sub(value.v, p, two.v), "p - 2");
  out[kPM2] = words_of(value.v);
  out[kP] = words_of(p);
  out[kN] = words_of(n);
}

// a value times R, reduced mod p
Words montgomery(const BIGNUM* value, const BIGNUM* p, int m, BN_CTX* ctx) {
  Bn r, product;
  BN_zero(r.v);
  must(BN_set_bit(r.v, 64 * m), "set R");
  must(BN_mod_mul(product.v, value, r.v, p, ctx), "x R mod p");
  return words_of(product.v);
}

// the least multiple of blind at or above 2^(64 words), less 2^(64 words)
Words ladder_pad(const BIGNUM* blind, int words, BN_CTX* ctx) {
  Bn top, rem, pad;
  BN_zero(top.v);
  must(BN_set_bit(top.v, 64 * words), "set 2^L");
  must(BN_mod(rem.v, top.v, blind, ctx), "2^L mod blind");
  if (BN_is_zero(rem.v)) return words_of(rem.v);
  must(BN_sub(pad.v, blind, rem.v), "blind - 2^L mod blind");
  return words_of(pad.v);
}

void fill_nist(std::array<Words, kConstants>& out, int nid, int m, int ladder_words, BN_CTX* ctx) {
  EC_GROUP* group = EC_GROUP_new_by_curve_name(nid);
  must(group != nullptr, "EC_GROUP_new_by_curve_name");
  Bn p, a, b, gx, gy;
  must(EC_GROUP_get_curve(group, p.v, a.v, b.v, ctx), "EC_GROUP_get_curve");
  const BIGNUM* n = EC_GROUP_get0_order(group);
  must(EC_POINT_get_affine_coordinates(group, EC_GROUP_get0_generator(group), gx.v, gy.v, ctx),
       "generator");

  fill_common(out, p.v, n, m, ctx);
  out[kBM] = montgomery(b.v, p.v, m, ctx);
  out[kGX] = words_of(gx.v);
  out[kPad] = ladder_pad(n, ladder_words, ctx);
  out[kGXM] = montgomery(gx.v, p.v, m, ctx);
  out[kGYM] = montgomery(gy.v, p.v, m, ctx);
  out[kBlind] = words_of(n);

  // 2^(64m) mod (n - 1), and 2^s in word m for the s that brings the top bit of n - 1 to
  // bit 64m - 1
  Bn nm1, rem, fold;
  must(BN_copy(nm1.v, n) != nullptr, "n");
  must(BN_sub_word(nm1.v, 1), "n - 1");
  BN_zero(fold.v);
  must(BN_set_bit(fold.v, 64 * m), "2^(64m)");
  must(BN_nnmod(rem.v, fold.v, nm1.v, ctx), "2^(64m) mod (n - 1)");
  must(BN_set_bit(rem.v, 64 * m + (64 * m - BN_num_bits(nm1.v))), "2^s");
  out[kFold] = words_of(rem.v);
  EC_GROUP_free(group);
}

int fill_x25519(std::array<Words, kConstants>& out, BN_CTX* ctx) {
  const int m = 4;
  Bn p, l, nineteen, twist, eight_l, twist_prime, blind, a24, u, zero, rem, four, big_a;
  BIGNUM* l_ptr = l.v;

  // p = 2^255 - 19, l = 2^252 + 27742317777372353535851937790883648493
  BN_zero(p.v);
  must(BN_set_bit(p.v, 255), "2^255");
  must(BN_set_word(nineteen.v, 19), "19");
  must(BN_sub(p.v, p.v, nineteen.v), "p");
  must(BN_dec2bn(&l_ptr, "27742317777372353535851937790883648493") != 0, "l low");
  must(BN_set_bit(l.v, 252), "l");

  // the twist has order 2p + 2 - 8l = 4 l'
  must(BN_lshift1(twist.v, p.v), "2p");
  must(BN_add_word(twist.v, 2), "2p + 2");
  must(BN_lshift(eight_l.v, l.v, 3), "8l");
  must(BN_sub(twist.v, twist.v, eight_l.v), "twist order");
  must(BN_set_word(four.v, 4), "4");
  must(BN_div(twist_prime.v, rem.v, twist.v, four.v, ctx), "l'");
  int bad = 0;
  if (!BN_is_zero(rem.v)) {
    std::printf("FAIL the twist order is not a multiple of 4\n");
    ++bad;
  }
  if (BN_check_prime(twist_prime.v, ctx, nullptr) != 1 || BN_check_prime(l.v, ctx, nullptr) != 1) {
    std::printf("FAIL l or l' is not prime\n");
    ++bad;
  }

  fill_common(out, p.v, l.v, m, ctx);
  // a24 = (A - 2) / 4 with A = 486662
  must(BN_set_word(big_a.v, 486662), "A");
  must(BN_sub_word(big_a.v, 2), "A - 2");
  must(BN_div(a24.v, rem.v, big_a.v, four.v, ctx), "a24");
  out[kBM] = montgomery(a24.v, p.v, m, ctx);
  must(BN_set_word(u.v, 9), "u");
  BN_zero(zero.v);
  out[kGX] = words_of(u.v);
  out[kGXM] = montgomery(u.v, p.v, m, ctx);
  out[kGYM] = words_of(zero.v);
  must(BN_mul(blind.v, eight_l.v, twist_prime.v, ctx), "8 l l'");
  out[kBlind] = words_of(blind.v);
  out[kPad] = ladder_pad(blind.v, 9, ctx);
  return bad;
}

struct Bench {
  std::unique_ptr<Vrpk_ecc_curves> dut{new Vrpk_ecc_curves};
  std::mt19937_64 rng{0xc0ffee};
  int checks = 0;
  int failures = 0;

  void tick() {
    dut->clk = 0;
    dut->eval();
    dut->clk = 1;
    dut->eval();
  }

  void check(bool ok, const char* port, int curve, int k, int index, int word, uint64_t seen,
             uint64_t want) {
    ++checks;
    if (!ok && failures++ < 20)
      std::printf("FAIL %s curve %d %s index %d word %d: seen %016llx, expected %016llx\n", port,
                  curve, k < kConstants ? kIndexNames[k] : "?", index, word,
                  static_cast<unsigned long long>(seen), static_cast<unsigned long long>(want));
  }

  uint64_t quad_word(int word) const {
    return static_cast<uint64_t>(dut->quad_data[2 * word]) |
           (static_cast<uint64_t>(dut->quad_data[2 * word + 1]) << 32);
  }
};

const Words& lookup(const Expected& e, int curve, int k) {
  static const Words zero{};
  if (curve < 1 || curve > 4) return zero;
  return e.table[curve][k];
}

void drive(Bench& tb, int qc, int qk, int qi) {
  tb.dut->quad_curve = qc;
  tb.dut->quad_k = qk;
  tb.dut->quad_index = qi;
}

void compare(Bench& tb, const Expected& e, int qc, int qk, int qi) {
  const Words& quad = lookup(e, qc, qk);
  for (int w = 0; w < kQuadWords; w++) {
    int at = qi * kQuadWords + w;
    uint64_t want = at < kTableWords ? quad[at] : 0;
    tb.check(tb.quad_word(w) == want, "quad", qc, qk, qi, w, tb.quad_word(w), want);
  }
}

// every curve code 0 to 5 and two far codes, every constant and index
void test_sweep(Bench& tb, const Expected& e) {
  const int curves[] = {0, 1, 2, 3, 4, 5, 0x81, 0xff};
  for (int curve : curves)
    for (int k = 0; k < kConstants; k++)
      for (int qi = 0; qi < 4; qi++) {
        drive(tb, curve, k, qi);
        tb.tick();
        compare(tb, e, curve, k, qi);
      }
}

// data follows the address by exactly one edge and holds without one
void test_timing(Bench& tb, const Expected& e) {
  drive(tb, 1, kP, 0);
  tb.tick();
  compare(tb, e, 1, kP, 0);
  drive(tb, 3, kPad, 2);
  tb.dut->clk = 0;
  tb.dut->eval();
  compare(tb, e, 1, kP, 0);
  tb.dut->clk = 1;
  tb.dut->eval();
  compare(tb, e, 3, kPad, 2);
}

// random addresses every cycle
void test_random(Bench& tb, const Expected& e) {
  for (int n = 0; n < 4000; n++) {
    int qc = static_cast<int>(tb.rng() % 6);
    int qk = static_cast<int>(tb.rng() % kConstants);
    int qi = static_cast<int>(tb.rng() % 4);
    drive(tb, qc, qk, qi);
    tb.tick();
    compare(tb, e, qc, qk, qi);
  }
}

// a round of the chain port: p in the low 13 bits, n above
constexpr int kOpBits = 13;
constexpr int kRounds = 1024;
enum Mode { kIdle = 0, kSquare, kMul, kStart };

struct ChainOp {
  int mode, source, capture, target;
};

ChainOp op_of(uint32_t word, int chain) {
  uint32_t op = (word >> (chain * kOpBits)) & ((1u << kOpBits) - 1);
  return {static_cast<int>(op & 3), static_cast<int>((op >> 2) & 31), static_cast<int>((op >> 7) & 1),
          static_cast<int>((op >> 8) & 31)};
}

BIGNUM* word_bn(uint64_t v) {
  BIGNUM* b = BN_new();
  must(BN_set_word(b, v), "set word");
  return b;
}

// runs each chain of a curve on exponents: the product starts at x (exponent 1 in the
// chain's first table register), a square doubles it, a product adds a table entry, a
// restart doubles a table entry, and a capture writes the product's exponent to a table
// register. A loaded register must have been written at least two rounds before.
int check_chains(Bench& tb, int curve, const BIGNUM* p, const BIGNUM* n, BN_CTX* ctx) {
  const int first_reg[2] = {6, 18};
  const char* names[2] = {"p", "n"};
  int bad = 0;
  tb.dut->chain_curve = curve;
  tb.dut->eval();
  int last[2] = {static_cast<int>(tb.dut->chain_last_p), static_cast<int>(tb.dut->chain_last_n)};
  int last_pn = static_cast<int>(tb.dut->chain_last_pn);
  const bool has_n = curve != 4;
  ++tb.checks;
  if (last_pn != std::max(last[0], has_n ? last[1] : 0)) {
    std::printf("FAIL curve %d: last round of both chains %d, of p %d, of n %d\n", curve, last_pn,
                last[0], last[1]);
    ++bad;
  }

  std::vector<uint32_t> words(kRounds);
  for (int r = 0; r < kRounds; r++) {
    tb.dut->chain_round = r;
    tb.tick();
    words[r] = tb.dut->chain_data;
  }

  for (int chain = 0; chain < 2; chain++) {
    // Curve25519 has no inversion modulo l
    if (chain == 1 && !has_n) {
      ++tb.checks;
      if (last[1] != 0) {
        std::printf("FAIL curve 4 gives an n chain of %d rounds\n", last[1] + 1);
        ++bad;
      }
      continue;
    }
    const BIGNUM* modulus = chain ? n : p;
    Bn want, power;
    must(BN_copy(want.v, modulus) != nullptr, "modulus");
    must(BN_sub_word(want.v, 2), "modulus - 2");
    must(BN_one(power.v), "1");
    std::map<int, BIGNUM*> table;
    table[first_reg[chain]] = word_bn(1);
    int captured = -1;
    int hazards = 0, ranges = 0, idle = 0;
    for (int r = 0; r <= last[chain]; r++) {
      ChainOp op = op_of(words[r], chain);
      if (op.mode == kIdle) ++idle;
      if (op.mode == kMul || op.mode == kStart) {
        if (op.source == captured || table.find(op.source) == table.end()) {
          ++hazards;
          continue;
        }
      }
      if (op.mode == kSquare) must(BN_lshift1(power.v, power.v), "square");
      if (op.mode == kMul) must(BN_add(power.v, power.v, table[op.source]), "multiply");
      if (op.mode == kStart) must(BN_lshift1(power.v, table[op.source]), "restart");
      captured = op.capture ? op.target : -1;
      if (op.capture) {
        if (op.target < first_reg[chain] || op.target > first_reg[chain] + 8) ++ranges;
        if (table.count(op.target)) BN_free(table[op.target]);
        table[op.target] = BN_dup(power.v);
      }
    }
    // the chain is idle in the rounds that the longer chain adds
    int after = 0;
    for (int r = last[chain] + 1; r <= last_pn; r++)
      if (op_of(words[r], chain).mode != kIdle) ++after;
    tb.checks += 4;
    if (BN_cmp(power.v, want.v) != 0) {
      char* got = BN_bn2hex(power.v);
      std::printf("FAIL curve %d chain %s gives the exponent %s\n", curve, names[chain], got);
      OPENSSL_free(got);
      ++bad;
    }
    if (hazards || ranges || idle || after) {
      std::printf("FAIL curve %d chain %s: %d loads too early, %d captures outside the table, "
                  "%d idle rounds inside, %d rounds after the last\n",
                  curve, names[chain], hazards, ranges, idle, after);
      ++bad;
    }
    for (auto& kv : table) BN_free(kv.second);
    std::printf("curve %d chain %s: %d rounds\n", curve, names[chain], last[chain] + 1);
  }
  (void)ctx;
  return bad;
}

// data of the chain port follows its round by one edge
int check_chain_timing(Bench& tb) {
  tb.dut->chain_curve = 1;
  tb.dut->chain_round = 0;
  tb.tick();
  uint32_t first = tb.dut->chain_data;
  tb.dut->chain_round = 300;
  tb.tick();
  uint32_t later = tb.dut->chain_data;
  tb.dut->chain_round = 0;
  tb.dut->clk = 0;
  tb.dut->eval();
  tb.checks += 2;
  int bad = tb.dut->chain_data != later;
  tb.dut->clk = 1;
  tb.dut->eval();
  bad += tb.dut->chain_data != first;
  if (bad) std::printf("FAIL the chain port does not follow its round by one edge\n");
  return bad;
}

// the nonce reduction as the sequencer runs it, on the table's FOLD words and fold count,
// against c mod (n - 1)
int check_fold(Bench& tb, int curve, int m, const BIGNUM* n, BN_CTX* ctx) {
  tb.dut->chain_curve = curve;
  tb.dut->eval();
  // the first fold runs ahead of the loop
  int passes = static_cast<int>(tb.dut->fold_last) + 2;
  Words fold_words{};
  for (int qi = 0; qi < 3; qi++) {
    drive(tb, curve, kFold, qi);
    tb.tick();
    for (int w = 0; w < kQuadWords; w++) fold_words[qi * kQuadWords + w] = tb.quad_word(w);
  }
  Bn f, shift, nm1, neg, r, r1, c, v, hi, t, q, want, tmp;
  BN_zero(f.v);
  for (int w = m - 1; w >= 0; w--) {
    must(BN_lshift(f.v, f.v, 64), "shift");
    must(BN_add_word(f.v, fold_words[w]), "word");
  }
  must(BN_set_word(shift.v, fold_words[m]), "2^s");
  must(BN_copy(nm1.v, n) != nullptr, "n");
  must(BN_sub_word(nm1.v, 1), "n - 1");
  BN_zero(r.v);
  must(BN_set_bit(r.v, 64 * m), "R");
  BN_zero(r1.v);
  must(BN_set_bit(r1.v, 64 * (m + 1)), "R 2^64");
  must(BN_sub(neg.v, r.v, nm1.v), "R - (n - 1)");

  // edge values of c, then random ones
  std::vector<BIGNUM*> cases;
  auto add = [&](const BIGNUM* value) { cases.push_back(BN_dup(value)); };
  BN_zero(tmp.v);
  add(tmp.v);
  must(BN_sub(tmp.v, nm1.v, BN_value_one()), "n - 2");
  add(tmp.v);
  add(nm1.v);
  must(BN_lshift1(tmp.v, nm1.v), "2 (n - 1)");
  add(tmp.v);
  must(BN_sub(tmp.v, r1.v, BN_value_one()), "all ones");
  add(tmp.v);
  must(BN_sub(tmp.v, r.v, BN_value_one()), "2^(64m) - 1");
  add(tmp.v);
  Bn top;
  must(BN_div(top.v, nullptr, r1.v, nm1.v, ctx), "largest multiple");
  must(BN_mul(tmp.v, top.v, nm1.v, ctx), "k (n - 1)");
  add(tmp.v);
  must(BN_sub(tmp.v, tmp.v, BN_value_one()), "k (n - 1) - 1");
  add(tmp.v);
  for (int i = 0; i < 2000; i++) {
    must(BN_rand_range(tmp.v, r1.v), "random c");
    if (i % 4 == 1) must(BN_set_bit(tmp.v, 64 * (m + 1) - 1), "top bit");
    if (i % 4 == 2) {
      // all ones in the top word, and ones from the top of word m - 1 downwards
      for (int b = 64 * m; b < 64 * (m + 1); b++) must(BN_set_bit(tmp.v, b), "top word");
      for (int b = 64 * m - 1; b >= 64 * m - (i % 200); b--) must(BN_set_bit(tmp.v, b), "ones");
    }
    add(tmp.v);
  }

  int bad = 0;
  for (BIGNUM* value : cases) {
    must(BN_copy(v.v, value) != nullptr, "c");
    bool fits = true;
    for (int pass = 0; pass < passes; pass++) {
      must(BN_rshift(hi.v, v.v, 64 * m), "top word");
      BN_mask_bits(v.v, 64 * m);
      must(BN_mul(t.v, hi.v, f.v, ctx), "hi F");
      must(BN_add(v.v, v.v, t.v), "fold");
      if (BN_num_bits(hi.v) > 64 || BN_cmp(v.v, r1.v) >= 0) fits = false;
    }
    // the quotient step reads m words of c
    if (BN_cmp(v.v, r.v) >= 0) fits = false;
    must(BN_mul(t.v, v.v, shift.v, ctx), "c 2^s");
    must(BN_rshift(q.v, t.v, 64 * m), "q");
    must(BN_mul(t.v, q.v, nm1.v, ctx), "q (n - 1)");
    must(BN_sub(v.v, v.v, t.v), "c - q (n - 1)");
    if (BN_is_negative(v.v) || BN_cmp(v.v, r.v) >= 0) fits = false;
    if (BN_cmp(v.v, nm1.v) >= 0) must(BN_sub(v.v, v.v, nm1.v), "subtraction");
    must(BN_nnmod(want.v, value, nm1.v, ctx), "c mod (n - 1)");
    ++tb.checks;
    if (!fits || BN_cmp(v.v, want.v) != 0) {
      if (bad++ < 5) {
        char* text = BN_bn2hex(value);
        std::printf("FAIL curve %d: the nonce reduction of c = %s is wrong\n", curve, text);
        OPENSSL_free(text);
      }
    }
    BN_free(value);
  }
  (void)neg;
  std::printf("curve %d nonce fold: %d passes, %zu values of c\n", curve, passes, cases.size());
  return bad;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  BN_CTX* ctx = BN_CTX_new();
  must(ctx != nullptr, "BN_CTX_new");

  Expected e;
  fill_nist(e.table[1], NID_X9_62_prime256v1, 4, 5, ctx);
  fill_nist(e.table[2], NID_secp384r1, 6, 8, ctx);
  fill_nist(e.table[3], NID_secp521r1, 9, 10, ctx);
  int model_failures = fill_x25519(e.table[4], ctx);

  Bench tb;
  test_timing(tb, e);
  test_sweep(tb, e);
  test_random(tb, e);

  // inversion chains and the nonce fold of every curve
  int chain_failures = check_chain_timing(tb);
  const int nids[4] = {NID_X9_62_prime256v1, NID_secp384r1, NID_secp521r1, 0};
  const int words[4] = {4, 6, 9, 4};
  for (int curve = 1; curve <= 4; curve++) {
    Bn p, n;
    BIGNUM* n_ptr = n.v;
    if (curve < 4) {
      EC_GROUP* group = EC_GROUP_new_by_curve_name(nids[curve - 1]);
      must(group != nullptr, "EC_GROUP_new_by_curve_name");
      must(EC_GROUP_get_curve(group, p.v, nullptr, nullptr, ctx), "EC_GROUP_get_curve");
      must(BN_copy(n.v, EC_GROUP_get0_order(group)) != nullptr, "order");
      EC_GROUP_free(group);
    } else {
      BN_zero(p.v);
      must(BN_set_bit(p.v, 255), "2^255");
      must(BN_sub_word(p.v, 19), "p");
      must(BN_dec2bn(&n_ptr, "27742317777372353535851937790883648493") != 0, "l low");
      must(BN_set_bit(n.v, 252), "l");
    }
    chain_failures += check_chains(tb, curve, p.v, n.v, ctx);
    if (curve < 4) chain_failures += check_fold(tb, curve, words[curve - 1], n.v, ctx);
  }
  BN_CTX_free(ctx);
  tb.dut->final();

  int failures = tb.failures + model_failures + chain_failures;
  std::printf("%s: %d checks, %d failures\n", failures ? "FAILED" : "PASSED", tb.checks, failures);
  return failures ? 1 : 0;
}
