#ifndef TB_UTIL_H
#define TB_UTIL_H

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>

#include "verilated.h"

struct Word72 {
  uint64_t lo = 0;
  uint8_t hi = 0;
  bool operator==(const Word72& o) const { return lo == o.lo && hi == o.hi; }
  bool operator!=(const Word72& o) const { return !(*this == o); }
};

inline void put72(VlWide<3>& w, const Word72& v) {
  w[0] = static_cast<uint32_t>(v.lo);
  w[1] = static_cast<uint32_t>(v.lo >> 32);
  w[2] = v.hi;
}

inline Word72 get72(const VlWide<3>& w) {
  Word72 v;
  v.lo = static_cast<uint64_t>(w[0]) | (static_cast<uint64_t>(w[1]) << 32);
  v.hi = static_cast<uint8_t>(w[2] & 0xff);
  return v;
}

inline Word72 mask72(const Word72& v, int width) {
  Word72 r = v;
  if (width < 64) {
    r.lo &= (1ULL << width) - 1;
    r.hi = 0;
  } else if (width < 72) {
    r.hi &= static_cast<uint8_t>((1u << (width - 64)) - 1);
  }
  return r;
}

inline Word72 flip72(Word72 v, int bit) {
  if (bit < 64) {
    v.lo ^= 1ULL << bit;
  } else {
    v.hi ^= static_cast<uint8_t>(1u << (bit - 64));
  }
  return v;
}

// the (72,64) hsiao check matrix, rebuilt here from its definition: the 56
// weight-3 columns in lexicographic order, then the eight rotations of 0x1f
inline const uint8_t* secded_columns() {
  static uint8_t cols[64];
  static bool built = false;
  if (!built) {
    int n = 0;
    for (int a = 0; a < 8; a++)
      for (int b = a + 1; b < 8; b++)
        for (int c = b + 1; c < 8; c++) cols[n++] = (1u << a) | (1u << b) | (1u << c);
    for (int s = 0; s < 8; s++) cols[n++] = static_cast<uint8_t>((0x1fu << s) | (0x1fu >> (8 - s)));
    built = true;
  }
  return cols;
}

inline Word72 secded_encode(uint64_t data) {
  const uint8_t* cols = secded_columns();
  uint8_t check = 0;
  for (int i = 0; i < 64; i++)
    if ((data >> i) & 1) check ^= cols[i];
  Word72 w;
  w.lo = data;
  w.hi = check;
  return w;
}

// fold of an operand-memory place into the check bits: a constant of weight
// seven and one even-weight column per word address bit, then one for the bank
inline uint8_t opm_fold(int bank, int addr) {
  static const uint8_t cols[12] = {0x27, 0x77, 0x0f, 0x87, 0x56, 0x8b, 0x50, 0x5f, 0x6a, 0x1d, 0xff, 0xe2};
  uint8_t fold = 0x7f;
  int place = (bank & 1) << 11 | (addr & 0x7ff);
  for (int i = 0; i < 12; i++)
    if ((place >> i) & 1) fold ^= cols[i];
  return fold;
}

// a word as the operand memory stores it at its place
inline Word72 opm_encode(uint64_t data, int bank, int addr) {
  Word72 w = secded_encode(data);
  w.hi ^= opm_fold(bank, addr);
  return w;
}

struct Score {
  const char* name;
  long checks = 0;
  long errors = 0;
  explicit Score(const char* n) : name(n) {}
  bool expect(bool ok, const char* what, long cycle) {
    checks++;
    if (!ok) {
      errors++;
      if (errors <= 20) std::printf("FAIL %s: %s (cycle %ld)\n", name, what, cycle);
    }
    return ok;
  }
  void report() const {
    std::printf("%-14s %8ld checks %4ld errors\n", name, checks, errors);
  }
};

#endif
