#include "keys_slots.h"

#include <openssl/ec.h>
#include <openssl/obj_mac.h>

#include <stdexcept>

namespace rpk {

static BIGNUM* random_prime(std::mt19937_64& rng, unsigned bits, BN_CTX* ctx) {
  std::vector<uint8_t> bytes((bits + 7) / 8);
  for (auto& byte : bytes) byte = uint8_t(rng());
  BIGNUM* p = BN_bin2bn(bytes.data(), int(bytes.size()), nullptr);
  BN_mask_bits(p, int(bits));
  BN_set_bit(p, int(bits - 1));
  BN_set_bit(p, int(bits - 2));
  BN_set_bit(p, 0);
  while (BN_check_prime(p, ctx, nullptr) != 1) BN_add_word(p, 2);
  return p;
}

// p and q of 256L bits with their top two bits set give N of exactly 512L bits
RsaCrtKey::RsaCrtKey(std::mt19937_64& rng, unsigned cls, uint64_t e) : cls_(cls), e_(e) {
  BN_CTX* ctx = BN_CTX_new();
  BIGNUM* exponent = BN_new();
  BN_set_word(exponent, e);
  BIGNUM* p1 = BN_new();
  BIGNUM* q1 = BN_new();
  BIGNUM* phi = BN_new();
  for (;;) {
    BN_free(p_);
    BN_free(q_);
    p_ = random_prime(rng, 256 * cls, ctx);
    q_ = random_prime(rng, 256 * cls, ctx);
    if (BN_cmp(p_, q_) == 0) continue;
    if (BN_cmp(p_, q_) < 0) std::swap(p_, q_);
    BN_sub(p1, p_, BN_value_one());
    BN_sub(q1, q_, BN_value_one());
    BN_mul(phi, p1, q1, ctx);
    BN_free(d_);
    d_ = BN_mod_inverse(nullptr, exponent, phi, ctx);
    if (d_) break;
  }
  n_ = BN_new();
  BN_mul(n_, p_, q_, ctx);
  dp_ = BN_new();
  dq_ = BN_new();
  BN_mod(dp_, d_, p1, ctx);
  BN_mod(dq_, d_, q1, ctx);
  qinv_ = BN_mod_inverse(nullptr, q_, p_, ctx);

  BIGNUM* r = BN_new();
  do {
    std::vector<uint8_t> bytes(64 * cls);
    for (auto& byte : bytes) byte = uint8_t(rng());
    BN_bin2bn(bytes.data(), int(bytes.size()), r);
    BN_mod(r, r, n_, ctx);
  } while (BN_is_zero(r) || BN_is_one(r));
  set_pair(r);

  BN_free(r);
  BN_free(exponent);
  BN_free(p1);
  BN_free(q1);
  BN_free(phi);
  BN_CTX_free(ctx);
}

RsaCrtKey::~RsaCrtKey() {
  for (BIGNUM* value : {p_, q_, n_, d_, dp_, dq_, qinv_, a_, b_}) BN_clear_free(value);
}

void RsaCrtKey::set_pair(const BIGNUM* r) {
  BN_CTX* ctx = BN_CTX_new();
  BIGNUM* exponent = BN_new();
  BN_set_word(exponent, e_);
  BIGNUM* a = BN_new();
  BN_mod_exp(a, r, exponent, n_, ctx);
  BIGNUM* b = BN_mod_inverse(nullptr, r, n_, ctx);
  if (!b) throw std::runtime_error("blinding value has no inverse");
  set_pair(a, b);
  BN_free(a);
  BN_free(b);
  BN_free(exponent);
  BN_CTX_free(ctx);
}

void RsaCrtKey::set_pair(const BIGNUM* a, const BIGNUM* b) {
  BN_free(a_);
  BN_free(b_);
  a_ = BN_dup(a);
  b_ = BN_dup(b);
}

std::vector<uint64_t> bn_words(const BIGNUM* value, unsigned words) {
  std::vector<uint8_t> bytes(8 * words);
  BN_bn2lebinpad(value, bytes.data(), int(bytes.size()));
  std::vector<uint64_t> out(words);
  for (unsigned w = 0; w < words; w++)
    for (int i = 7; i >= 0; i--) out[w] = out[w] << 8 | bytes[8 * w + i];
  return out;
}

uint64_t key_header(uint8_t type, uint8_t cls) { return uint64_t(type) | uint64_t(cls) << 8; }

std::vector<uint64_t> RsaCrtKey::words() const {
  BN_CTX* ctx = BN_CTX_new();
  BIGNUM* r = BN_new();
  BN_set_bit(r, int(512 * cls_));
  BIGNUM* a_m = BN_new();
  BIGNUM* b_m = BN_new();
  BN_mod_mul(a_m, a_, r, n_, ctx);
  BN_mod_mul(b_m, b_, r, n_, ctx);

  std::vector<uint64_t> out{key_header(kKeyRsaCrt, uint8_t(cls_))};
  auto add = [&out](const std::vector<uint64_t>& field) { out.insert(out.end(), field.begin(), field.end()); };
  for (const BIGNUM* half : {p_, q_, dp_, dq_, qinv_}) add(bn_words(half, 4 * cls_));
  add(bn_words(n_, 8 * cls_));
  out.push_back(e_);
  add(bn_words(a_m, 8 * cls_));
  add(bn_words(b_m, 8 * cls_));

  BN_free(r);
  BN_clear_free(a_m);
  BN_clear_free(b_m);
  BN_CTX_free(ctx);
  return out;
}

std::vector<uint8_t> RsaCrtKey::inline_block() const {
  BN_CTX* ctx = BN_CTX_new();
  BIGNUM* r = BN_new();
  BN_set_bit(r, int(512 * cls_));
  BIGNUM* a_m = BN_new();
  BIGNUM* b_m = BN_new();
  BN_mod_mul(a_m, a_, r, n_, ctx);
  BN_mod_mul(b_m, b_, r, n_, ctx);
  BIGNUM* e = BN_new();
  BN_set_word(e, e_);

  std::vector<uint8_t> block;
  auto add = [&block](const BIGNUM* value, size_t bytes) {
    std::vector<uint8_t> field(bytes);
    BN_bn2binpad(value, field.data(), int(bytes));
    block.insert(block.end(), field.begin(), field.end());
  };
  for (const BIGNUM* half : {p_, q_, dp_, dq_, qinv_}) add(half, 32 * cls_);
  add(n_, 64 * cls_);
  add(e, 16);
  add(a_m, 64 * cls_);
  add(b_m, 64 * cls_);

  for (BIGNUM* value : {r, a_m, b_m, e}) BN_clear_free(value);
  BN_CTX_free(ctx);
  return block;
}

std::vector<uint64_t> RsaCrtKey::refreshed_pair_words(unsigned refreshes) const {
  BN_CTX* ctx = BN_CTX_new();
  BIGNUM* r = BN_new();
  BN_set_bit(r, int(512 * cls_));
  BIGNUM* a = BN_dup(a_);
  BIGNUM* b = BN_dup(b_);
  BIGNUM* montgomery = BN_new();
  std::vector<uint64_t> out;
  for (unsigned i = 0; i < refreshes; i++) {
    BN_mod_sqr(a, a, n_, ctx);
    BN_mod_sqr(b, b, n_, ctx);
    for (const BIGNUM* value : {a, b}) {
      BN_mod_mul(montgomery, value, r, n_, ctx);
      std::vector<uint64_t> words = bn_words(montgomery, 8 * cls_);
      out.insert(out.end(), words.begin(), words.end());
    }
  }
  for (BIGNUM* value : {r, a, b, montgomery}) BN_clear_free(value);
  BN_CTX_free(ctx);
  return out;
}

// N and e are public, the header is not a key word
std::vector<bool> RsaCrtKey::secret_words() const {
  std::vector<bool> secret(1 + 5 * 4 * cls_, true);
  secret[0] = false;
  secret.insert(secret.end(), 8 * cls_ + 1, false);
  secret.insert(secret.end(), 16 * cls_, true);
  return secret;
}

std::vector<uint8_t> RsaCrtKey::sign(const std::vector<uint8_t>& message) const {
  BN_CTX* ctx = BN_CTX_new();
  BIGNUM* m = BN_bin2bn(message.data(), int(message.size()), nullptr);
  BIGNUM* s = BN_new();
  BN_mod_exp(s, m, d_, n_, ctx);
  std::vector<uint8_t> out(64 * cls_);
  BN_bn2binpad(s, out.data(), int(out.size()));
  BN_free(m);
  BN_free(s);
  BN_CTX_free(ctx);
  return out;
}

bool RsaCrtKey::blinded_sign(const std::vector<uint8_t>& message, std::vector<uint8_t>* signature) const {
  BN_CTX* ctx = BN_CTX_new();
  BIGNUM* m = BN_bin2bn(message.data(), int(message.size()), nullptr);
  BIGNUM* blinded = BN_new();
  BIGNUM* sp = BN_new();
  BIGNUM* sq = BN_new();
  BIGNUM* h = BN_new();
  BIGNUM* s = BN_new();
  BIGNUM* check = BN_new();
  BIGNUM* exponent = BN_new();
  BN_set_word(exponent, e_);

  // Garner recombination, s' = s_q + q (q_inv (s_p - s_q) mod p)
  BN_mod_mul(blinded, m, a_, n_, ctx);
  BN_mod_exp(sp, blinded, dp_, p_, ctx);
  BN_mod_exp(sq, blinded, dq_, q_, ctx);
  BN_mod_sub(h, sp, sq, p_, ctx);
  BN_mod_mul(h, h, qinv_, p_, ctx);
  BN_mul(s, h, q_, ctx);
  BN_add(s, s, sq);
  BN_mod_mul(s, s, b_, n_, ctx);
  BN_mod_exp(check, s, exponent, n_, ctx);
  bool passed = BN_cmp(check, m) == 0;

  signature->assign(64 * cls_, 0);
  BN_bn2binpad(s, signature->data(), int(signature->size()));
  for (BIGNUM* value : {m, blinded, sp, sq, h, s, check, exponent}) BN_clear_free(value);
  BN_CTX_free(ctx);
  return passed;
}

void RsaCrtKey::square_pair() {
  BN_CTX* ctx = BN_CTX_new();
  BN_mod_sqr(a_, a_, n_, ctx);
  BN_mod_sqr(b_, b_, n_, ctx);
  BN_CTX_free(ctx);
}

std::vector<uint8_t> RsaCrtKey::random_message(std::mt19937_64& rng) const {
  BN_CTX* ctx = BN_CTX_new();
  std::vector<uint8_t> bytes(64 * cls_);
  for (auto& byte : bytes) byte = uint8_t(rng());
  BIGNUM* m = BN_bin2bn(bytes.data(), int(bytes.size()), nullptr);
  BN_mod(m, m, n_, ctx);
  BN_bn2binpad(m, bytes.data(), int(bytes.size()));
  BN_free(m);
  BN_CTX_free(ctx);
  return bytes;
}

unsigned curve_bits(uint8_t curve) {
  static const unsigned bits[5] = {0, 256, 384, 521, 255};
  return curve >= 1 && curve <= 4 ? bits[curve] : 0;
}

unsigned scalar_words(uint8_t curve) { return (curve_bits(curve) + 63) / 64; }

// a scalar in 1 to n-1 for the NIST curves, any 32 bytes for X25519, which the engine clamps
std::vector<uint64_t> ecc_scalar_words(std::mt19937_64& rng, uint8_t curve) {
  unsigned words = scalar_words(curve);
  std::vector<uint64_t> out{key_header(kKeyEcc, curve)};
  if (curve == 4) {
    for (unsigned w = 0; w < words; w++) out.push_back(rng());
    return out;
  }
  static const int nids[4] = {0, NID_X9_62_prime256v1, NID_secp384r1, NID_secp521r1};
  EC_GROUP* group = EC_GROUP_new_by_curve_name(nids[curve]);
  BN_CTX* ctx = BN_CTX_new();
  BIGNUM* d = BN_new();
  do {
    std::vector<uint8_t> bytes(8 * words);
    for (auto& byte : bytes) byte = uint8_t(rng());
    BN_bin2bn(bytes.data(), int(bytes.size()), d);
    BN_mod(d, d, EC_GROUP_get0_order(group), ctx);
  } while (BN_is_zero(d));
  std::vector<uint64_t> scalar = bn_words(d, words);
  out.insert(out.end(), scalar.begin(), scalar.end());
  BN_clear_free(d);
  BN_CTX_free(ctx);
  EC_GROUP_free(group);
  return out;
}

uint32_t SlotModel::mask(unsigned s) const {
  // type and class after a failed load are not defined
  return slot[s].known ? 0xffffffffu : 0xffff000fu;
}

uint32_t SlotModel::status(unsigned s) const {
  const Slot& k = slot[s];
  uint32_t value = uint32_t(k.generation) << 16;
  if (k.valid) value |= slot_bits::kValid | uint32_t(k.type) << 4 | uint32_t(k.cls) << 8;
  if (k.error) value |= slot_bits::kError;
  return value;
}

}  // namespace rpk
