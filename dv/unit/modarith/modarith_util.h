#ifndef MODARITH_UTIL_H
#define MODARITH_UTIL_H

#include <openssl/bn.h>

#include <cstdint>
#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "tb_util.h"

// mirrors of the unit codes and latency formulas of rpk_defs.vh
enum { UNIT_MM0 = 0, UNIT_MM1 = 1, UNIT_LANE0 = 2, UNIT_LANE1 = 3, UNIT_CONST = 4 };
enum {
  LANE_MODADD = 0,
  LANE_MODSUB = 1,
  LANE_ADD = 2,
  LANE_SUB = 3,
  LANE_CMP = 4,
  LANE_COPY = 5,
  LANE_SEL = 6,
  LANE_DBL = 7,
  LANE_PROBE = 8,
  LANE_CONST = 9,
  LANE_ENT = 10
};
enum { CONST_W = 0, CONST_RMODN = 1, CONST_R2 = 2, CONST_WMAC = 3, CONST_R2PREP = 4 };
enum { MM_LOAD = 0, MM_LOADW = 1, MM_MUL = 2, MM_LADDER = 3, MM_MUL_OUT = 4 };
enum { FLAG_LT = 1, FLAG_EQ = 2, FLAG_CARRY = 4, FLAG_REST_NZ = 8 };

inline long ceil4(long m) { return (m + 3) / 4; }
inline long mm_row(long m) { return 2 * ceil4(m) > 6 ? 2 * ceil4(m) : 6; }
inline long t_mm_load(long m) { return m + 4; }
inline long t_mm_mul(long m) { return m * mm_row(m) + 2 * ceil4(m) + 14 - mm_row(m); }
inline long t_mm_out(long m) { return t_mm_mul(m) + 2 * m + 2; }
inline long t_rmodn(long m) { return 67 * m + 6; }
inline long t_r2(long m) {
  return m * m + 4 * m + 6 + 2 * (t_mm_load(m) + 1) + 7 * (t_mm_mul(m) + 1);
}
inline long t_wmac(long m) { return 3 * m + 13; }
inline long t_r2prep(long m) { return m * m + 5 * m + 6; }

inline long lane_latency(int op, long m) {
  switch (op) {
    case LANE_MODADD:
    case LANE_MODSUB:
      return 4 * m + 6;
    case LANE_ADD:
    case LANE_SUB:
    case LANE_DBL:
    case LANE_SEL:
      return 3 * m + 6;
    case LANE_CMP:
    case LANE_COPY:
      return 2 * m + 6;
    default:
      return m + 6;
  }
}

inline const char* lane_name(int op) {
  static const char* names[] = {"MODADD", "MODSUB", "ADD",  "SUB",   "CMP",
                                "COPY",   "SEL",    "DBL",  "PROBE", "CONST", "ENT"};
  return names[op];
}

// bignum helpers, little-endian 64-bit words
struct Bn {
  BIGNUM* p;
  Bn() : p(BN_new()) {}
  Bn(const Bn& o) : p(BN_dup(o.p)) {}
  Bn& operator=(const Bn& o) {
    if (this != &o) BN_copy(p, o.p);
    return *this;
  }
  ~Bn() { BN_free(p); }
};

inline BN_CTX* bn_ctx() {
  static BN_CTX* ctx = BN_CTX_new();
  return ctx;
}

inline Bn bn_words(const std::vector<uint64_t>& w) {
  Bn r;
  std::vector<unsigned char> bytes(w.size() * 8);
  for (size_t i = 0; i < w.size(); i++)
    for (int b = 0; b < 8; b++) bytes[i * 8 + b] = static_cast<unsigned char>(w[i] >> (8 * b));
  BN_lebin2bn(bytes.data(), static_cast<int>(bytes.size()), r.p);
  return r;
}

inline std::vector<uint64_t> words_bn(const Bn& v, long m) {
  std::vector<unsigned char> bytes(m * 8);
  std::vector<uint64_t> w(m, 0);
  if (BN_bn2lebinpad(v.p, bytes.data(), static_cast<int>(bytes.size())) < 0) {
    std::printf("FAIL value wider than %ld words\n", m);
    std::exit(1);
  }
  for (long i = 0; i < m; i++)
    for (int b = 0; b < 8; b++) w[i] |= static_cast<uint64_t>(bytes[i * 8 + b]) << (8 * b);
  return w;
}

inline Bn bn_hex(const char* hex) {
  Bn r;
  BIGNUM* t = nullptr;
  BN_hex2bn(&t, hex);
  BN_copy(r.p, t);
  BN_free(t);
  return r;
}

inline Bn bn_pow2(long bits) {
  Bn r;
  BN_zero(r.p);
  BN_set_bit(r.p, static_cast<int>(bits));
  return r;
}

inline std::string bn_str(const Bn& v) {
  char* s = BN_bn2hex(v.p);
  std::string r(s);
  OPENSSL_free(s);
  return r;
}

#endif
