// Curve constant table against values computed with OpenSSL.
#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/obj_mac.h>

#include <array>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <vector>

#include "Vrpk_ecc_curves.h"
#include "verilated.h"

namespace {

constexpr int kTableWords = 9;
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
  kNM2,
  kBlind,
  kGXM,
  kGYM
};

const char* const kIndexNames[kConstants] = {"P",    "N",    "B_M", "GX", "PAD", "R2P",
                                             "R2N",  "ONEP", "ONEN", "WP", "WN", "PM2",
                                             "NM2",  "BLIND", "GX_M", "GY_M"};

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
    std::printf("FAIL an expected constant is wider than nine words\n");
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
  must(BN_sub(value.v, n, two.v), "n - 2");
  out[kNM2] = words_of(value.v);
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

void drive(Bench& tb, int qc, int qk, int qi, int wc, int wk, int wi) {
  tb.dut->quad_curve = qc;
  tb.dut->quad_k = qk;
  tb.dut->quad_index = qi;
  tb.dut->word_curve = wc;
  tb.dut->word_k = wk;
  tb.dut->word_index = wi;
}

void compare(Bench& tb, const Expected& e, int qc, int qk, int qi, int wc, int wk, int wi) {
  const Words& quad = lookup(e, qc, qk);
  for (int w = 0; w < kQuadWords; w++) {
    int at = qi * kQuadWords + w;
    uint64_t want = at < kTableWords ? quad[at] : 0;
    tb.check(tb.quad_word(w) == want, "quad", qc, qk, qi, w, tb.quad_word(w), want);
  }
  const Words& word = lookup(e, wc, wk);
  uint64_t want = wi < kTableWords ? word[wi] : 0;
  tb.check(tb.dut->word_data == want, "word", wc, wk, wi, 0, tb.dut->word_data, want);
}

// every curve code 0 to 5 and two far codes, every constant and index
void test_sweep(Bench& tb, const Expected& e) {
  const int curves[] = {0, 1, 2, 3, 4, 5, 0x81, 0xff};
  for (int curve : curves)
    for (int k = 0; k < kConstants; k++)
      for (int qi = 0; qi < 4; qi++)
        for (int wi = 0; wi < 16; wi++) {
          // the word port reads a different constant so that the ports show no crosstalk
          int wk = (k + 5) % kConstants;
          drive(tb, curve, k, qi, curve, wk, wi);
          tb.tick();
          compare(tb, e, curve, k, qi, curve, wk, wi);
        }
}

// data follows the address by exactly one edge and holds without one
void test_timing(Bench& tb, const Expected& e) {
  drive(tb, 1, kP, 0, 3, kN, 8);
  tb.tick();
  compare(tb, e, 1, kP, 0, 3, kN, 8);
  drive(tb, 3, kPad, 2, 2, kGX, 5);
  tb.dut->clk = 0;
  tb.dut->eval();
  compare(tb, e, 1, kP, 0, 3, kN, 8);
  tb.dut->clk = 1;
  tb.dut->eval();
  compare(tb, e, 3, kPad, 2, 2, kGX, 5);
}

// random addresses on both ports every cycle
void test_random(Bench& tb, const Expected& e) {
  for (int n = 0; n < 4000; n++) {
    int qc = static_cast<int>(tb.rng() % 6), wc = static_cast<int>(tb.rng() % 6);
    int qk = static_cast<int>(tb.rng() % kConstants), wk = static_cast<int>(tb.rng() % kConstants);
    int qi = static_cast<int>(tb.rng() % 4), wi = static_cast<int>(tb.rng() % 16);
    drive(tb, qc, qk, qi, wc, wk, wi);
    tb.tick();
    compare(tb, e, qc, qk, qi, wc, wk, wi);
  }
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
  BN_CTX_free(ctx);

  Bench tb;
  test_timing(tb, e);
  test_sweep(tb, e);
  test_random(tb, e);
  tb.dut->final();

  int failures = tb.failures + model_failures;
  std::printf("%s: %d checks, %d failures\n", failures ? "FAILED" : "PASSED", tb.checks, failures);
  return failures ? 1 : 0;
}
