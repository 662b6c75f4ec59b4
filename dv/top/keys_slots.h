#pragma once

#include <openssl/bn.h>

#include <cstdint>
#include <random>
#include <vector>

namespace rpk {

constexpr unsigned kSlots = 8;
constexpr uint8_t kKeyRsaCrt = 1;
constexpr uint8_t kKeyEcc = 2;

namespace slot_bits {
constexpr uint32_t kValid = 1u << 0;
constexpr uint32_t kError = 1u << 1;
constexpr uint32_t kLoading = 1u << 2;
constexpr uint32_t kLocked = 1u << 3;
}  // namespace slot_bits

// RSA CRT key of class L with its blinding pair (A, B) = (r^e, r^-1) mod N
class RsaCrtKey {
 public:
  RsaCrtKey(std::mt19937_64& rng, unsigned cls, uint64_t e = 65537);
  RsaCrtKey(const RsaCrtKey&) = delete;
  RsaCrtKey& operator=(const RsaCrtKey&) = delete;
  ~RsaCrtKey();

  unsigned cls() const { return cls_; }
  const BIGNUM* n() const { return n_; }
  const BIGNUM* p() const { return p_; }
  const BIGNUM* q() const { return q_; }
  uint64_t e() const { return e_; }

  // sets the pair from r, or from A and B directly
  void set_pair(const BIGNUM* r);
  void set_pair(const BIGNUM* a, const BIGNUM* b);
  const BIGNUM* a() const { return a_; }
  const BIGNUM* b() const { return b_; }

  // header and fields p, q, d_p, d_q, q_inv, N, e, A_M, B_M, least significant word first
  std::vector<uint64_t> words() const;
  // the same fields as an inline key block, big-endian, e in 16 bytes
  std::vector<uint8_t> inline_block() const;
  std::vector<bool> secret_words() const;
  // A_M and B_M after each of the next refreshes
  std::vector<uint64_t> refreshed_pair_words(unsigned refreshes) const;

  // m^d mod N, big-endian in 64L bytes
  std::vector<uint8_t> sign(const std::vector<uint8_t>& message) const;
  // m A through d_p and d_q, times B, then s^e against m; false when that check fails
  bool blinded_sign(const std::vector<uint8_t>& message, std::vector<uint8_t>* signature) const;
  void square_pair();
  std::vector<uint8_t> random_message(std::mt19937_64& rng) const;

 private:
  unsigned cls_;
  uint64_t e_;
  BIGNUM* p_ = nullptr;
  BIGNUM* q_ = nullptr;
  BIGNUM* n_ = nullptr;
  BIGNUM* d_ = nullptr;
  BIGNUM* dp_ = nullptr;
  BIGNUM* dq_ = nullptr;
  BIGNUM* qinv_ = nullptr;
  BIGNUM* a_ = nullptr;
  BIGNUM* b_ = nullptr;
};

// field bits of curves 1 to 4 and the scalar's word count
unsigned curve_bits(uint8_t curve);
unsigned scalar_words(uint8_t curve);
std::vector<uint64_t> ecc_scalar_words(std::mt19937_64& rng, uint8_t curve);

uint64_t key_header(uint8_t type, uint8_t cls);
std::vector<uint64_t> bn_words(const BIGNUM* value, unsigned words);

// SLOT_STATUS predicted from the loads, zeroizes and resets the test has made
class SlotModel {
 public:
  struct Slot {
    bool valid = false;
    bool error = false;
    bool known = true;
    uint8_t type = 0;
    uint8_t cls = 0;
    uint16_t generation = 0;
    std::vector<uint8_t> block;
  };

  Slot slot[kSlots];
  // set on every change, for a copy of the slots kept elsewhere
  bool dirty[kSlots] = {true, true, true, true, true, true, true, true};

  void reset() {
    for (unsigned s = 0; s < kSlots; s++) {
      slot[s] = Slot{};
      dirty[s] = true;
    }
  }
  void loaded(unsigned s, const RsaCrtKey& key) {
    loaded(s, kKeyRsaCrt, uint8_t(key.cls()));
    slot[s].block = key.inline_block();
  }
  void loaded(unsigned s, uint8_t type, uint8_t cls) {
    Slot& k = slot[s];
    dirty[s] = true;
    k.block.clear();
    k.valid = true;
    k.error = false;
    k.known = true;
    k.type = type;
    k.cls = cls;
    k.generation++;
  }
  void failed(unsigned s, unsigned headers = 1) {
    Slot& k = slot[s];
    dirty[s] = true;
    k.block.clear();
    k.valid = false;
    k.error = true;
    k.known = false;
    k.generation = uint16_t(k.generation + headers);
  }
  void zeroized(unsigned s) {
    Slot& k = slot[s];
    dirty[s] = true;
    uint16_t generation = k.generation;
    k = Slot{};
    k.generation = uint16_t(generation + 1);
  }
  void zeroized_all() {
    for (unsigned s = 0; s < kSlots; s++) zeroized(s);
  }

  // the bits a register read must match, and their values
  uint32_t mask(unsigned s) const;
  uint32_t status(unsigned s) const;
};

}  // namespace rpk
