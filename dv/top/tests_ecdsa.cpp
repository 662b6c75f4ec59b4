#define OPENSSL_SUPPRESS_DEPRECATED
#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/ecdsa.h>
#include <openssl/obj_mac.h>

#include <algorithm>
#include <cstdio>
#include <fstream>
#include <map>
#include <memory>
#include <set>
#include <sstream>
#include <string>

#include "jobs.h"
#include "keys_slots.h"
#include "rpk_model_ecdsa.h"
#include "tests.h"

#ifdef RPK_FAULT_BUILD
#include "keys_fault.h"
#include "verilated.h"
#endif

namespace rpk {

namespace {

using Bytes = std::vector<uint8_t>;
using Words = std::vector<uint64_t>;

const char* curve_name(uint8_t c) {
  static const char* names[5] = {"curve 0", "P-256", "P-384", "P-521", "Curve25519"};
  return c <= 4 ? names[c] : "curve ?";
}

const char* opcode_name(uint8_t opcode) { return opcode == kOpEcdsaSign ? "ECDSA_SIGN" : "ECDSA_VERIFY"; }

uint64_t padded(uint64_t bytes) { return (bytes + 15) / 16 * 16; }
unsigned field(uint8_t c) { return Model::field_bytes(c); }
uint64_t pair_bytes(uint8_t c) { return padded(field(c)) + field(c); }

bool all_zero(const Bytes& bytes) {
  return std::all_of(bytes.begin(), bytes.end(), [](uint8_t byte) { return byte == 0; });
}

std::string hex_of(const Bytes& bytes) {
  std::string out;
  char digits[3];
  for (uint8_t byte : bytes) {
    snprintf(digits, sizeof digits, "%02x", byte);
    out += digits;
  }
  return out;
}

Bytes bn_be(const BIGNUM* value, size_t bytes) {
  Bytes out(bytes, 0);
  if (BN_num_bytes(value) <= int(bytes)) BN_bn2binpad(value, out.data(), int(bytes));
  return out;
}

Bytes random_bytes(Bench& b, size_t count) {
  Bytes out(count);
  for (auto& byte : out) byte = uint8_t(b.rng()());
  return out;
}

Bytes order_of(uint8_t c) { return curve::order(c); }

Bytes add_small(const Bytes& value, long delta) {
  BIGNUM* v = BN_bin2bn(value.data(), int(value.size()), nullptr);
  if (delta >= 0)
    BN_add_word(v, static_cast<BN_ULONG>(delta));
  else
    BN_sub_word(v, static_cast<BN_ULONG>(-delta));
  Bytes out = bn_be(v, value.size());
  BN_free(v);
  return out;
}

Bytes flip_bit(Bytes value, unsigned bit) {
  value[value.size() - 1 - bit / 8] ^= uint8_t(1u << (bit % 8));
  return value;
}

// a scalar in 1 to n-1
Bytes random_scalar(Bench& b, uint8_t c) {
  Bytes n = order_of(c);
  BIGNUM* order = BN_bin2bn(n.data(), int(n.size()), nullptr);
  BIGNUM* d = random_below(b.rng(), order);
  if (BN_is_zero(d)) BN_one(d);
  Bytes out = bn_be(d, n.size());
  BN_clear_free(d);
  BN_free(order);
  return out;
}

EC_GROUP* nist_group(uint8_t c) {
  static const int nids[4] = {0, NID_X9_62_prime256v1, NID_secp384r1, NID_secp521r1};
  return EC_GROUP_new_by_curve_name(nids[c]);
}

// OpenSSL's own verify of r and s for Q, with the digest field as the engine takes it
int openssl_verify(uint8_t c, const Bytes& digest, const Bytes& q, const Bytes& r, const Bytes& s) {
  unsigned bytes = field(c);
  EC_KEY* key = EC_KEY_new();
  EC_GROUP* group = nist_group(c);
  EC_KEY_set_group(key, group);
  BIGNUM* x = BN_bin2bn(q.data(), int(bytes), nullptr);
  BIGNUM* y = BN_bin2bn(q.data() + padded(bytes), int(bytes), nullptr);
  int result = -1;
  if (EC_KEY_set_public_key_affine_coordinates(key, x, y) == 1) {
    ECDSA_SIG* sig = ECDSA_SIG_new();
    ECDSA_SIG_set0(sig, BN_bin2bn(r.data(), int(r.size()), nullptr), BN_bin2bn(s.data(), int(s.size()), nullptr));
    result = ECDSA_do_verify(digest.data(), int(digest.size()), sig, key);
    ECDSA_SIG_free(sig);
  }
  BN_free(x);
  BN_free(y);
  EC_GROUP_free(group);
  EC_KEY_free(key);
  return result;
}

// ECDSA_do_sign over the digest field, r then s
bool openssl_sign(uint8_t c, const Bytes& digest, const Bytes& d, Bytes* r, Bytes* s, const BIGNUM* kinv = nullptr,
                  const BIGNUM* rp = nullptr) {
  EC_KEY* key = EC_KEY_new();
  EC_GROUP* group = nist_group(c);
  EC_KEY_set_group(key, group);
  BIGNUM* priv = BN_bin2bn(d.data(), int(d.size()), nullptr);
  EC_KEY_set_private_key(key, priv);
  BN_CTX* ctx = BN_CTX_new();
  EC_POINT* pub = EC_POINT_new(group);
  EC_POINT_mul(group, pub, priv, nullptr, nullptr, ctx);
  EC_KEY_set_public_key(key, pub);
  ECDSA_SIG* sig = kinv ? ECDSA_do_sign_ex(digest.data(), int(digest.size()), kinv, rp, key)
                        : ECDSA_do_sign(digest.data(), int(digest.size()), key);
  if (sig) {
    const BIGNUM* sr = nullptr;
    const BIGNUM* ss = nullptr;
    ECDSA_SIG_get0(sig, &sr, &ss);
    *r = bn_be(sr, field(c));
    *s = bn_be(ss, field(c));
    ECDSA_SIG_free(sig);
  }
  EC_POINT_free(pub);
  BN_CTX_free(ctx);
  BN_clear_free(priv);
  EC_GROUP_free(group);
  EC_KEY_free(key);
  return sig != nullptr;
}

Bytes field_at(const Bytes& pair, uint8_t c, unsigned which) {
  auto at = pair.begin() + (which ? padded(field(c)) : 0);
  return Bytes(at, at + field(c));
}

// slot scalars over the key port, least significant word first
Words key_words(uint8_t c, const Bytes& key) {
  Bytes le(key.rbegin(), key.rend());
  unsigned words = scalar_words(c);
  le.resize(8 * words, 0);
  Words out(words, 0);
  for (unsigned w = 0; w < words; w++)
    for (int i = 7; i >= 0; i--) out[w] = out[w] << 8 | le[8 * w + i];
  return out;
}

bool load_scalar(Bench& b, uint8_t s, uint8_t c, const Bytes& key, const char* what) {
  Words scalar = key_words(c, key);
  Words words{key_header(kKeyEcc, c)};
  words.insert(words.end(), scalar.begin(), scalar.end());
  size_t id = b.keys().load(s, words);
  uint64_t timeout = 8 * words.size() + 3 * reg::kZeroizeBound + 4 * 294;
  bool done = b.wait_until([&] { return b.keys().loads[id].finished; }, timeout);
  if (!b.check(done, "%s: slot %u load took %zu of %zu words in %llu cycles", what, s, b.keys().loads[id].sent,
               words.size(), (unsigned long long)timeout)) {
    b.keys().drop();
    return false;
  }
  b.tick(2);
  SlotKey& slot = b.model.slots[s];
  slot = SlotKey{};
  slot.valid = true;
  slot.type = kKeyEcc;
  slot.cls = c;
  slot.scalar_words = scalar;
  return true;
}

uint64_t model_span(uint8_t opcode, uint8_t c, bool* known, std::string* why = nullptr) {
  uint64_t seq = 0;
  *known = timing::ecc_seq(opcode, c, &seq, why);
  return timing::ecc_fill(opcode, c) + 1 + seq + timing::ecc_drain(opcode, c);
}

// the specified span, or a bound per curve while the T_SEQ table is empty
uint64_t ecdsa_timeout(uint8_t opcode, uint8_t c, unsigned jobs = 1) {
  bool known = false;
  uint64_t span = model_span(opcode, c, &known);
  if (known) return (2 * span + 20000) * jobs;
  static const uint64_t bound[4] = {0, 1000000, 2000000, 4000000};
  return bound[c <= 3 ? c : 0] * jobs;
}

uint64_t into_sequence(uint8_t opcode, uint8_t c) {
  uint64_t seq = 0;
  bool known = timing::ecc_seq(opcode, c, &seq);
  return timing::ecc_fill(opcode, c) + 1 + (known ? seq / 2 : 20000);
}

// the entropy words each sign job takes: the words are taken in order from the buffer, which a reset empties
class Nonces {
 public:
  struct State {
    Bench* bench = nullptr;
    size_t next = 0;
    bool known = true;
    std::map<uint32_t, size_t> start;
  };

  explicit Nonces(Bench& b) : state_(std::make_shared<State>()) {
    state_->bench = &b;
    std::shared_ptr<State> state = state_;
    b.model.sign_entropy = [state](const Descriptor& d, Words* words) {
      size_t need = ecdsa::nonce_words(d.cls);
      const Words& delivered = state->bench->entropy().delivered;
      size_t at = state->next;
      state->start[d.tag] = at;
      state->next += need;
      if (!state->known || delivered.size() < at + need) return false;
      words->assign(delivered.begin() + long(at), delivered.begin() + long(at + need));
      return true;
    };
  }

  // the first word delivered after the last reset
  void restart() {
    Bench& b = *state_->bench;
    const Words& cycles = b.entropy().delivered_cycle;
    size_t at = cycles.size();
    while (at > 0 && cycles[at - 1] >= b.reset_release()) at--;
    state_->next = at;
    state_->known = true;
  }

  // after an abort or a stall the buffer's contents are not known
  void lose() { state_->known = false; }
  bool known() const { return state_->known; }

  bool words_of(uint32_t tag, uint8_t c, Words* words) const {
    auto it = state_->start.find(tag);
    const Words& delivered = state_->bench->entropy().delivered;
    size_t need = ecdsa::nonce_words(c);
    if (it == state_->start.end() || delivered.size() < it->second + need) return false;
    words->assign(delivered.begin() + long(it->second), delivered.begin() + long(it->second + need));
    return true;
  }

  size_t start_of(uint32_t tag) const {
    auto it = state_->start.find(tag);
    return it == state_->start.end() ? 0 : it->second;
  }

 private:
  std::shared_ptr<State> state_;
};

struct EcdsaJob {
  Job* job = nullptr;
  uint8_t opcode = kOpEcdsaSign;
  uint8_t curve = 1;
  uint64_t src0 = 0, src1 = 0, src2 = 0, keyptr = 0, dst = 0;
  Bytes digest, d, q, signature;
  Bytes stale;
  bool slot_key = false;
  uint8_t code = kOk;
  std::string what;
};

void begin(Bench& b, Nonces& nonces, unsigned rings = 1) {
  start(b, rings);
  b.model.support(kOpEcdsaSign);
  b.model.support(kOpEcdsaVerify);
  nonces.restart();
}

void final_checks(Bench& b) {
  b.check_rings();
  b.check_counters();
  b.check_irq();
}

Descriptor descriptor(Bench& b, uint8_t opcode, uint8_t c) {
  Descriptor desc;
  desc.opcode = opcode;
  desc.cls = c;
  desc.tag = uint32_t(b.rng()());
  desc.keyptr = b.rng()() & ~uint64_t(15);
  desc.src1 = b.rng()() & ~uint64_t(15);
  desc.src2 = b.rng()() & ~uint64_t(15);
  desc.dst = b.rng()() & ~uint64_t(15);
  return desc;
}

// a key left empty takes the scalar from the slot, whose value the test passes as d
EcdsaJob place_sign(Bench& b, unsigned r, uint8_t c, const Bytes& digest, const Bytes& d, bool slot_key,
                    uint8_t slot, uint8_t code, const std::string& what) {
  EcdsaJob job;
  job.opcode = kOpEcdsaSign;
  job.curve = c;
  job.digest = digest;
  job.d = d;
  job.slot_key = slot_key;
  job.code = code;
  job.what = what;
  job.src0 = b.alloc(r, field(c));
  job.keyptr = b.alloc(r, slot_key ? 80 : field(c));
  job.dst = b.alloc(r, pair_bytes(c));
  b.put(job.src0, digest);
  if (!slot_key) b.put(job.keyptr, d);
  job.stale = random_bytes(b, padded(pair_bytes(c)));
  b.put(job.dst, job.stale);

  Descriptor desc = descriptor(b, kOpEcdsaSign, c);
  desc.flags = slot_key ? 0 : kFlagKeyInline;
  desc.slot = slot;
  desc.src0 = job.src0;
  desc.keyptr = job.keyptr;
  desc.dst = job.dst;
  job.job = b.place(r, desc);
  return job;
}

EcdsaJob place_verify(Bench& b, unsigned r, uint8_t c, const Bytes& digest, const Bytes& q, const Bytes& signature,
                      uint8_t code, const std::string& what) {
  EcdsaJob job;
  job.opcode = kOpEcdsaVerify;
  job.curve = c;
  job.digest = digest;
  job.q = q;
  job.signature = signature;
  job.code = code;
  job.what = what;
  job.src0 = b.alloc(r, field(c));
  job.src1 = b.alloc(r, pair_bytes(c));
  job.src2 = b.alloc(r, pair_bytes(c));
  b.put(job.src0, digest);
  b.put(job.src1, q);
  b.put(job.src2, signature);

  Descriptor desc = descriptor(b, kOpEcdsaVerify, c);
  desc.src0 = job.src0;
  desc.src1 = job.src1;
  desc.src2 = job.src2;
  job.job = b.place(r, desc);
  return job;
}

// a start index and word order of the delivered words that reproduce the engine's signature
std::string find_nonce(Bench& b, const EcdsaJob& job, const Bytes& r, const Bytes& s, bool* found = nullptr) {
  if (found) *found = false;
  const Words& delivered = b.entropy().delivered;
  size_t need = ecdsa::nonce_words(job.curve);
  size_t last = delivered.size() >= need ? delivered.size() - need : 0;
  size_t first = last > 4000 ? last - 4000 : 0;
  for (size_t at = first; at <= last && delivered.size() >= need; at++)
    for (ecdsa::WordOrder order : {ecdsa::WordOrder::kFirstLow, ecdsa::WordOrder::kFirstHigh}) {
      Words words(delivered.begin() + long(at), delivered.begin() + long(at + need));
      ecdsa::Signature guess = ecdsa::sign(job.curve, job.digest, job.d, words, order);
      if (guess.r != r || guess.s != s) continue;
      if (found) *found = order == ecdsa::WordOrder::kFirstLow;
      return "the signature matches the words from delivered word " + std::to_string(at) +
               (order == ecdsa::WordOrder::kFirstLow ? " with the first word of c lowest"
                                                     : " with the first word of c highest");
    }
  return "no run of " + std::to_string(need) + " delivered words reproduces it";
}

// code, destination and padding against the test's own expectation; r and s against OpenSSL and the model
void expect(Bench& b, const Nonces& nonces, const EcdsaJob& job) {
  const char* what = job.what.c_str();
  uint8_t c = job.curve;
  if (!b.check(job.job->done, "%s: no completion record", what)) return;
  if (!b.check(job.job->code == job.code, "%s: %s %s completed with %s, expected %s", what, opcode_name(job.opcode),
               curve_name(c), code_name(job.job->code), code_name(job.code)))
    return;
  if (job.opcode == kOpEcdsaVerify) return;

  unsigned bytes = field(c);
  Bytes r = b.get(job.dst, bytes), s = b.get(job.dst + padded(bytes), bytes);
  // padding between r and s and after s stays as it was
  Bytes gap = b.get(job.dst + bytes, padded(bytes) - bytes);
  Bytes tail = b.get(job.dst + padded(bytes) + bytes, padded(bytes) - bytes);
  b.check(gap == Bytes(job.stale.begin() + bytes, job.stale.begin() + padded(bytes)) &&
              tail == Bytes(job.stale.begin() + padded(bytes) + bytes, job.stale.end()),
          "%s: padding after r or after s was written", what);
  if (job.code == kWriteBus) return;
  if (job.code != kOk) {
    b.check(all_zero(r) && all_zero(s), "%s: destination of the failed job is not zeros", what);
    return;
  }

  Bytes q = ecdsa::public_point(c, job.d);
  int verified = openssl_verify(c, job.digest, q, r, s);
  b.check(verified == 1, "%s: ECDSA_do_verify gives %d for r %s s %s", what, verified, hex_of(r).c_str(),
          hex_of(s).c_str());
  // after a stall or an abort the buffer's contents are unknown, so any run of delivered words may be the job's
  Words words;
  if (!nonces.known() || !nonces.words_of(job.job->desc.tag, c, &words)) {
    bool found = false;
    std::string where = find_nonce(b, job, r, s, &found);
    if (b.check(found, "%s: r %s s %s: %s", what, hex_of(r).c_str(), hex_of(s).c_str(), where.c_str()))
      b.info("%s: %s", what, where.c_str());
    return;
  }
  ecdsa::Signature model = ecdsa::sign(c, job.digest, job.d, words);
  b.check(model.r == r && model.s == s, "%s: r %s s %s, the model gives r %s s %s from delivered words %zu on; %s",
          what, hex_of(r).c_str(), hex_of(s).c_str(), hex_of(model.r).c_str(), hex_of(model.s).c_str(),
          nonces.start_of(job.job->desc.tag), find_nonce(b, job, r, s).c_str());
}

// spans per opcode and curve of jobs alone; all equal and equal to the model
class SpanBook {
 public:
  void add(const EcdsaJob& job) {
    if (!job.job->done || !job.job->first || job.job->pred.early) return;
    char text[200];
    snprintf(text, sizeof text, "%s, %s", job.what.c_str(), code_name(job.job->code));
    spans_[{job.opcode, job.curve}][job.job->span].push_back(text);
  }

  void report(Bench& b) {
    for (auto& [key, spans] : spans_) {
      auto [opcode, c] = key;
      bool known = false;
      std::string why;
      uint64_t model = model_span(opcode, c, &known, &why);
      size_t jobs = 0;
      for (auto& [span, whats] : spans) jobs += whats.size();
      if (spans.size() != 1) {
        std::string list;
        for (auto& [span, whats] : spans) list += " " + std::to_string(span) + " (" + whats.front() + ")";
        b.check(false, "%s %s: %zu different spans over %zu jobs:%s", opcode_name(opcode), curve_name(c),
                spans.size(), jobs, list.c_str());
      }
      uint64_t span = spans.begin()->first;
      if (known) {
        b.check(span == model, "%s %s: span %llu, model %llu", opcode_name(opcode), curve_name(c),
                (unsigned long long)span, (unsigned long long)model);
        b.info("%s %s: span %llu over %zu jobs, model %llu", opcode_name(opcode), curve_name(c),
               (unsigned long long)span, jobs, (unsigned long long)model);
      } else {
        b.check(false, "%s %s: span %llu over %zu jobs cannot be compared: %s", opcode_name(opcode), curve_name(c),
                (unsigned long long)span, jobs, why.c_str());
      }
    }
  }

 private:
  std::map<std::pair<uint8_t, uint8_t>, std::map<uint64_t, std::vector<std::string>>> spans_;
};

void run_alone(Bench& b, const Nonces& nonces, EcdsaJob& job, SpanBook* book = nullptr) {
  run(b, job.job->ring, 1, ecdsa_timeout(job.opcode, job.curve));
  expect(b, nonces, job);
  if (book) book->add(job);
}

// a signature by OpenSSL of a random digest under a random key
struct Signed {
  Bytes digest, d, q, signature;
};

Signed openssl_signed(Bench& b, uint8_t c) {
  Signed out;
  out.digest = random_bytes(b, field(c));
  out.d = random_scalar(b, c);
  out.q = ecdsa::public_point(c, out.d);
  Bytes r, s;
  b.check(openssl_sign(c, out.digest, out.d, &r, &s), "ECDSA_do_sign failed on %s", curve_name(c));
  out.signature = ecdsa::signature_field(r, s);
  return out;
}

// a valid signature whose R = u1 G + u2 Q has x in [n, p), so r = x - n: R is found on the curve first, s and e
// are random, and Q = u2^-1 (R - u1 G) with u1 = e s^-1 and u2 = r s^-1; *x_of_r returns x(R)
Signed high_x_signed(Bench& b, uint8_t c, Bytes* x_of_r) {
  Signed out;
  unsigned bytes = field(c);
  EC_GROUP* group = nist_group(c);
  BN_CTX* ctx = BN_CTX_new();
  BIGNUM *p = BN_bin2bn(curve::prime(c).data(), int(bytes), nullptr), *n = BN_new(), *gap = BN_new(),
         *x = BN_new(), *r = BN_new(), *s = BN_new(), *e = BN_new(), *w = BN_new(), *u1 = BN_new(),
         *u2 = BN_new(), *qx = BN_new(), *qy = BN_new(), *seed = BN_new();
  BN_copy(n, EC_GROUP_get0_order(group));
  BN_sub(gap, p, n);
  EC_POINT *point_r = EC_POINT_new(group), *t = EC_POINT_new(group), *q = EC_POINT_new(group);
  bool found = false;
  for (int tries = 0; tries < 200 && !found; tries++) {
    Bytes pick = random_bytes(b, bytes);
    BN_bin2bn(pick.data(), int(bytes), seed);
    BN_mod(x, seed, gap, ctx);
    BN_add(x, x, n);
    found = !BN_is_zero(x) && BN_cmp(x, n) > 0 &&
            EC_POINT_set_compressed_coordinates(group, point_r, x, int(b.rng()() & 1), ctx) == 1;
  }
  b.check(found, "no point with x in [n, p) on %s", curve_name(c));
  Bytes pick_s = random_bytes(b, bytes), pick_e = random_bytes(b, bytes);
  BN_bin2bn(pick_s.data(), int(bytes), seed);
  BN_mod(s, seed, n, ctx);
  if (BN_is_zero(s)) BN_one(s);
  BN_bin2bn(pick_e.data(), int(bytes), e);
  BN_mod(e, e, n, ctx);
  BN_sub(r, x, n);
  BN_mod_inverse(w, s, n, ctx);
  BN_mod_mul(u1, e, w, n, ctx);
  BN_mod_mul(u2, r, w, n, ctx);
  BIGNUM* u2_inverse = BN_mod_inverse(nullptr, u2, n, ctx);
  EC_POINT_mul(group, t, u1, nullptr, nullptr, ctx);
  EC_POINT_invert(group, t, ctx);
  EC_POINT_add(group, t, point_r, t, ctx);
  EC_POINT_mul(group, q, nullptr, t, u2_inverse, ctx);
  b.check(!EC_POINT_is_at_infinity(group, q) && EC_POINT_get_affine_coordinates(group, q, qx, qy, ctx) == 1,
          "Q of the x(R) >= n signature on %s is the point at infinity", curve_name(c));
  out.digest = bn_be(e, bytes);
  out.q = ecdsa::signature_field(bn_be(qx, bytes), bn_be(qy, bytes));
  out.signature = ecdsa::signature_field(bn_be(r, bytes), bn_be(s, bytes));
  *x_of_r = bn_be(x, bytes);
  for (BIGNUM* v : {p, n, gap, x, r, s, e, w, u1, u2, qx, qy, seed, u2_inverse}) BN_free(v);
  EC_POINT_free(point_r);
  EC_POINT_free(t);
  EC_POINT_free(q);
  BN_CTX_free(ctx);
  EC_GROUP_free(group);
  return out;
}

// the model alone against OpenSSL
void ecdsa_model(Bench& b) {
  for (uint8_t c = 1; c <= 3; c++) {
    unsigned bytes = field(c), m = curve::words(c);
    Bytes n = order_of(c);
    BIGNUM* order = BN_bin2bn(n.data(), int(n.size()), nullptr);
    BN_CTX* ctx = BN_CTX_new();
    b.check(ecdsa::nonce_words(c) == 2 * m + 2 && Model::entropy_words(kOpEcdsaSign, c) == 2 * m + 2 &&
                Model::entropy_words(kOpEcdsaVerify, c) == 0,
            "%s: entropy words of sign or verify differ from 2m + 2 and 0", curve_name(c));

    for (unsigned i = 0; i < 4; i++) {
      Bytes digest = random_bytes(b, bytes), d = random_scalar(b, c);
      Words words(2 * m + 2);
      for (auto& word : words) word = b.rng()();
      ecdsa::Signature sig = ecdsa::sign(c, digest, d, words);
      Bytes q = ecdsa::public_point(c, d);
      b.check(sig.code == kOk && openssl_verify(c, digest, q, sig.r, sig.s) == 1,
              "model signature on %s does not verify with OpenSSL", curve_name(c));
      b.check(ecdsa::verify(c, digest, q, ecdsa::signature_field(sig.r, sig.s)) == kOk,
              "model verify refuses its own signature on %s", curve_name(c));

      // the same s from ECDSA_do_sign_ex with the model's k^-1 and r
      BIGNUM* kinv = BN_bin2bn(sig.k_inverse.data(), int(sig.k_inverse.size()), nullptr);
      BIGNUM* rp = BN_bin2bn(sig.r.data(), int(sig.r.size()), nullptr);
      Bytes r_ossl, s_ossl;
      bool signed_ok = openssl_sign(c, digest, d, &r_ossl, &s_ossl, kinv, rp);
      b.check(signed_ok && r_ossl == sig.r && s_ossl == sig.s, "model s on %s differs from ECDSA_do_sign_ex",
              curve_name(c));
      BN_free(kinv);
      BN_free(rp);

      // k = (c mod (n - 1)) + 1 with c from words m + 1 to 2m + 1, the first of them lowest
      BIGNUM* value = BN_new();
      BN_zero(value);
      for (unsigned w = 2 * m + 1; w >= m + 1; w--) {
        BN_lshift(value, value, 64);
        BIGNUM* word = BN_new();
        Bytes word_bytes(8);
        for (unsigned byte = 0; byte < 8; byte++) word_bytes[byte] = uint8_t(words[w] >> (56 - 8 * byte));
        BN_bin2bn(word_bytes.data(), 8, word);
        BN_add(value, value, word);
        BN_free(word);
      }
      BIGNUM* n1 = BN_dup(order);
      BN_sub_word(n1, 1);
      BN_mod(value, value, n1, ctx);
      BN_add_word(value, 1);
      b.check(bn_be(value, bytes) == ecdsa::nonce(c, words), "model nonce on %s differs from (c mod (n - 1)) + 1",
              curve_name(c));
      BN_free(value);
      BN_free(n1);

      // OpenSSL signatures verify in the model, a flipped bit does not
      Signed other = openssl_signed(b, c);
      b.check(ecdsa::verify(c, other.digest, other.q, other.signature) == kOk,
              "model refuses an OpenSSL signature on %s", curve_name(c));
      Bytes flipped = other.signature;
      flipped[3] ^= 0x10;
      b.check(ecdsa::verify(c, other.digest, other.q, flipped) == kBadSignature,
              "model accepts a flipped r on %s", curve_name(c));
    }

    // the P-521 digest is the field shifted right by 7, as OpenSSL converts a 66-byte digest
    Bytes digest = random_bytes(b, bytes), d = random_scalar(b, c);
    Bytes low = digest;
    low.back() ^= 0x7f;
    Words words(2 * m + 2, 0x0123456789abcdefull);
    ecdsa::Signature plain = ecdsa::sign(c, digest, d, words), other = ecdsa::sign(c, low, d, words);
    b.check((plain.s == other.s) == (c == 3), "%s: the low 7 bits of the digest field %s", curve_name(c),
            c == 3 ? "change s" : "do not change s");
    Bytes ones(bytes, 0xff);
    ecdsa::Signature top = ecdsa::sign(c, ones, d, words);
    b.check(openssl_verify(c, ones, ecdsa::public_point(c, d), top.r, top.s) == 1,
            "%s: signature of an all-ones digest does not verify with OpenSSL", curve_name(c));

    // scalar range, r or s of 0 and n, Q off the curve and at p
    Bytes zero(bytes, 0), p = curve::prime(c);
    b.check(ecdsa::sign(c, digest, zero, words).code == kBadScalar && ecdsa::sign(c, digest, n, words).code ==
                kBadScalar && ecdsa::sign(c, digest, add_small(n, -1), words).code == kOk,
            "%s: model scalar range", curve_name(c));
    Signed good = openssl_signed(b, c);
    Bytes r = field_at(good.signature, c, 0), s = field_at(good.signature, c, 1);
    Bytes gx = field_at(good.q, c, 0), gy = field_at(good.q, c, 1);
    struct Case {
      Bytes q, signature;
      uint8_t code;
      const char* what;
    };
    std::vector<Case> cases = {{good.q, ecdsa::signature_field(zero, s), kBadSignature, "r = 0"},
                               {good.q, ecdsa::signature_field(r, zero), kBadSignature, "s = 0"},
                               {good.q, ecdsa::signature_field(n, s), kBadSignature, "r = n"},
                               {good.q, ecdsa::signature_field(r, n), kBadSignature, "s = n"},
                               {ecdsa::signature_field(gx, add_small(gy, 1)), good.signature, kBadPoint, "Q off"},
                               {ecdsa::signature_field(p, gy), good.signature, kBadPoint, "x = p"},
                               {ecdsa::signature_field(gx, p), good.signature, kBadPoint, "y = p"},
                               {ecdsa::signature_field(gx, add_small(gy, 1)), ecdsa::signature_field(zero, s),
                                kBadPoint, "Q off and r = 0"}};
    for (const Case& test : cases)
      b.check(ecdsa::verify(c, good.digest, test.q, test.signature) == test.code, "model verify %s %s: expected %s",
              curve_name(c), test.what, code_name(test.code));

    // s = 0 when e = -r d mod n
    Bytes k = random_scalar(b, c);
    ecdsa::Signature probe = ecdsa::sign_with_nonce(c, digest, d, k);
    BIGNUM* rr = BN_bin2bn(probe.r.data(), int(probe.r.size()), nullptr);
    BIGNUM* dd = BN_bin2bn(d.data(), int(d.size()), nullptr);
    BIGNUM* e = BN_new();
    BN_mod_mul(e, rr, dd, order, ctx);
    BN_mod_sub(e, order, e, order, ctx);
    if (c == 3) BN_lshift(e, e, 7);
    b.check(ecdsa::sign_with_nonce(c, bn_be(e, bytes), d, k).code == kBadNonce, "%s: e = -r d does not give BAD_NONCE",
            curve_name(c));
    for (BIGNUM* v : {rr, dd, e, order}) BN_free(v);
    BN_CTX_free(ctx);

    for (uint8_t opcode : {kOpEcdsaSign, kOpEcdsaVerify}) {
      bool known = false;
      std::string why;
      uint64_t span = model_span(opcode, c, &known, &why);
      b.info("%s %s: T_FILL %llu, T_VAL 1, T_DRAIN %llu, entropy words %u, span %s", opcode_name(opcode),
             curve_name(c), (unsigned long long)timing::ecc_fill(opcode, c),
             (unsigned long long)timing::ecc_drain(opcode, c), Model::entropy_words(opcode, c),
             known ? std::to_string(span).c_str() : why.c_str());
    }
  }
  static const uint64_t fill[2][4] = {{0, 176, 180, 188}, {0, 188, 198, 218}};
  static const uint64_t drain[2][4] = {{0, 104, 108, 116}, {0, 96, 96, 96}};
  for (uint8_t c = 1; c <= 3; c++)
    for (unsigned v = 0; v < 2; v++) {
      uint8_t opcode = v ? kOpEcdsaVerify : kOpEcdsaSign;
      b.check(timing::ecc_fill(opcode, c) == fill[v][c] && timing::ecc_drain(opcode, c) == drain[v][c],
              "%s %s: fill and drain differ from the specification's table", opcode_name(opcode), curve_name(c));
    }
}

// signatures of random keys and digests, inline and slot keys, against OpenSSL and the model
void ecdsa_sign(Bench& b, const std::vector<uint8_t>& curves) {
  b.keys().seed(b.rng()());
  Nonces nonces(b);
  begin(b, nonces);
  SpanBook book;
  for (uint8_t c : curves) {
    unsigned count = c == 1 ? 2 : 1;
    for (unsigned i = 0; i < count; i++) {
      Bytes d = random_scalar(b, c);
      EcdsaJob job = place_sign(b, 0, c, random_bytes(b, field(c)), d, false, 0, kOk,
                                std::string("sign inline ") + curve_name(c));
      run_alone(b, nonces, job, &book);
    }
    Bytes d = random_scalar(b, c);
    uint8_t s = uint8_t(c + 1);
    if (!load_scalar(b, s, c, d, "ECDSA scalar")) continue;
    for (unsigned i = 0; i < count; i++) {
      EcdsaJob job = place_sign(b, 0, c, random_bytes(b, field(c)), d, true, s, kOk,
                                std::string("sign slot ") + curve_name(c));
      run_alone(b, nonces, job, &book);
    }
  }
  book.report(b);
  final_checks(b);
}

// OpenSSL signatures verify on the engine, altered ones fail with the specified codes; each curve runs the
// cases named in its list
void ecdsa_verify(Bench& b, const std::map<uint8_t, std::set<std::string>>& plan) {
  Nonces nonces(b);
  begin(b, nonces);
  SpanBook book;
  for (auto& [c, wanted] : plan) {
    unsigned bytes = field(c);
    Signed good = openssl_signed(b, c), other = openssl_signed(b, c);
    Bytes r = field_at(good.signature, c, 0), s = field_at(good.signature, c, 1);
    Bytes qx = field_at(good.q, c, 0), qy = field_at(good.q, c, 1);
    Bytes n = order_of(c), p = curve::prime(c), zero(bytes, 0);
    // x(R) at or above n exists wherever n < p, which holds on all three curves; P-521 is not run for time
    Bytes high_x;
    Signed high = high_x_signed(b, c, &high_x);
    unsigned top = c == 3 ? 520 : 8 * bytes - 1;
    auto any_bit = [&](unsigned below) { return unsigned(b.rng()() % below); };
    struct Case {
      std::string key;
      Bytes digest, q, signature;
      uint8_t code;
      std::string what;
    };
    // the low 7 bits of a P-521 digest field lie below e
    std::vector<Case> cases = {
        {"ok", good.digest, good.q, good.signature, kOk, "OpenSSL signature"},
        {"ok2", other.digest, other.q, other.signature, kOk, "a second OpenSSL signature"},
        {"r", good.digest, good.q, ecdsa::signature_field(flip_bit(r, any_bit(top)), s), kBadSignature,
         "a flipped bit in r"},
        {"s", good.digest, good.q, ecdsa::signature_field(r, flip_bit(s, any_bit(top))), kBadSignature,
         "a flipped bit in s"},
        {"e", flip_bit(good.digest, (c == 3 ? 7 : 0) + any_bit(200)), good.q, good.signature, kBadSignature,
         "a flipped bit in the digest"},
        {"e-low", flip_bit(good.digest, any_bit(7)), good.q, good.signature, c == 3 ? kOk : kBadSignature,
         "a flipped bit among the digest's low 7 bits"},
        {"q", good.digest, ecdsa::signature_field(qx, flip_bit(qy, any_bit(200))), good.signature, kBadPoint,
         "a flipped bit in y of Q"},
        {"other-q", good.digest, other.q, good.signature, kBadSignature, "another key's Q"},
        {"r0", good.digest, good.q, ecdsa::signature_field(zero, s), kBadSignature, "r = 0"},
        {"s0", good.digest, good.q, ecdsa::signature_field(r, zero), kBadSignature, "s = 0"},
        {"rn", good.digest, good.q, ecdsa::signature_field(n, s), kBadSignature, "r = n"},
        {"sn", good.digest, good.q, ecdsa::signature_field(r, n), kBadSignature, "s = n"},
        {"xp", good.digest, ecdsa::signature_field(p, qy), good.signature, kBadPoint, "x of Q = p"},
        {"yp", good.digest, ecdsa::signature_field(qx, p), good.signature, kBadPoint, "y of Q = p"},
        {"off-r0", good.digest, ecdsa::signature_field(qx, add_small(qy, 1)), ecdsa::signature_field(zero, s),
         kBadPoint, "Q off the curve and r = 0"},
        {"xr-high", high.digest, high.q, high.signature, kOk, "x(R) in [n, p), r = x(R) - n"},
        {"xr-high-r", high.digest, high.q, ecdsa::signature_field(high_x, field_at(high.signature, c, 1)),
         kBadSignature, "x(R) in [n, p), r = x(R)"},
    };
    for (const Case& test : cases) {
      if (!wanted.count(test.key)) continue;
      std::string what = std::string("verify ") + curve_name(c) + " " + test.what;
      b.check(ecdsa::verify(c, test.digest, test.q, test.signature) == test.code, "%s: the model disagrees",
              what.c_str());
      if (test.code == kOk || test.key == "e" || test.key == "r" || test.key == "s" || test.key == "xr-high-r")
        b.check(openssl_verify(c, test.digest, test.q, field_at(test.signature, c, 0),
                               field_at(test.signature, c, 1)) == (test.code == kOk ? 1 : 0),
                "%s: OpenSSL disagrees", what.c_str());
      EcdsaJob job = place_verify(b, 0, c, test.digest, test.q, test.signature, test.code, what);
      run_alone(b, nonces, job, &book);
    }
  }
  book.report(b);
  final_checks(b);
}

// digests of 0, n - 1, n and all ones, a P-521 digest beyond the order's length, d of 0, 1, n - 1 and n
void ecdsa_edges(Bench& b, uint8_t c) {
  Nonces nonces(b);
  begin(b, nonces);
  SpanBook book;
  unsigned bytes = field(c);
  Bytes n = order_of(c), zero(bytes, 0), ones(bytes, 0xff), one(bytes, 0);
  one.back() = 1;
  Bytes d = random_scalar(b, c);
  // the P-521 field holds e in its top 521 bits
  auto as_field = [&](const Bytes& e) {
    if (c != 3) return e;
    BIGNUM* v = BN_bin2bn(e.data(), int(e.size()), nullptr);
    BN_lshift(v, v, 7);
    Bytes out = bn_be(v, bytes);
    BN_free(v);
    return out;
  };
  struct Case {
    Bytes digest, d;
    uint8_t code;
    const char* what;
  };
  std::vector<Case> cases;
  if (c == 1) {
    cases = {{zero, d, kOk, "digest 0"},
             {n, d, kOk, "digest n"},
             {add_small(n, -1), d, kOk, "digest n - 1"},
             {ones, d, kOk, "digest all ones"},
             {random_bytes(b, bytes), zero, kBadScalar, "d = 0"},
             {random_bytes(b, bytes), n, kBadScalar, "d = n"},
             {random_bytes(b, bytes), ones, kBadScalar, "d all ones"},
             {random_bytes(b, bytes), one, kOk, "d = 1"},
             {random_bytes(b, bytes), add_small(n, -1), kOk, "d = n - 1"}};
  } else {
    Bytes low = random_bytes(b, bytes);
    low.back() |= 0x7f;
    cases = {{ones, d, kOk, "digest all ones, above n in its top 521 bits"},
             {as_field(n), d, kOk, "digest n"},
             {low, d, kOk, "digest with its low 7 bits set"},
             {random_bytes(b, bytes), n, kBadScalar, "d = n"}};
  }
  for (const Case& test : cases) {
    EcdsaJob job = place_sign(b, 0, c, test.digest, test.d, false, 0, test.code,
                              std::string("sign ") + curve_name(c) + " " + test.what);
    run_alone(b, nonces, job, &book);
  }
  book.report(b);
  final_checks(b);
}

// s = 0 through e = -r d mod n from the nonce the test knows in advance, then a retry with a new nonce
void ecdsa_nonce(Bench& b) {
  Nonces nonces(b);
  begin(b, nonces);
  SpanBook book;
  uint8_t c = 1;
  unsigned bytes = field(c);
  size_t need = ecdsa::nonce_words(c);
  Bytes d = random_scalar(b, c), n = order_of(c);
  b.wait_until([&] { return b.entropy_buffer().count() >= need; }, 2000);
  Words words;
  EcdsaJob probe = place_sign(b, 0, c, Bytes(bytes, 0), d, false, 0, kBadNonce, "sign P-256 with s = 0");
  // the job's words are the next ones in the buffer, already delivered
  size_t at = 0;
  {
    const Words& cycles = b.entropy().delivered_cycle;
    at = cycles.size();
    while (at > 0 && cycles[at - 1] >= b.reset_release()) at--;
  }
  const Words& delivered = b.entropy().delivered;
  if (!b.check(delivered.size() >= at + need, "only %zu entropy words delivered", delivered.size() - at)) return;
  words.assign(delivered.begin() + long(at), delivered.begin() + long(at + need));
  Bytes k = ecdsa::nonce(c, words);
  ecdsa::Signature first = ecdsa::sign_with_nonce(c, Bytes(bytes, 0), d, k);
  BN_CTX* ctx = BN_CTX_new();
  BIGNUM* order = BN_bin2bn(n.data(), int(n.size()), nullptr);
  BIGNUM* r = BN_bin2bn(first.r.data(), int(first.r.size()), nullptr);
  BIGNUM* dd = BN_bin2bn(d.data(), int(d.size()), nullptr);
  BIGNUM* e = BN_new();
  BN_mod_mul(e, r, dd, order, ctx);
  BN_mod_sub(e, order, e, order, ctx);
  probe.digest = bn_be(e, bytes);
  b.put(probe.src0, probe.digest);
  for (BIGNUM* v : {order, r, dd, e}) BN_free(v);
  BN_CTX_free(ctx);
  b.check(ecdsa::sign(c, probe.digest, d, words).code == kBadNonce, "the model does not give s = 0");
  run_alone(b, nonces, probe, &book);

  EcdsaJob retry = place_sign(b, 0, c, probe.digest, d, false, 0, kOk, "sign P-256 retry after BAD_NONCE");
  run_alone(b, nonces, retry, &book);
  book.report(b);
  final_checks(b);
}

// per curve: valid and rejected jobs, inline and slot keys, a slot of another curve
void ecdsa_spans(Bench& b) {
  b.keys().seed(b.rng()());
  Nonces nonces(b);
  begin(b, nonces);
  SpanBook book;
  for (uint8_t c = 1; c <= 3; c++) {
    unsigned bytes = field(c);
    Bytes d = random_scalar(b, c), other = random_scalar(b, uint8_t(c % 3 + 1));
    uint8_t s = uint8_t(c - 1), wrong = uint8_t(4 + c);
    bool loaded = load_scalar(b, s, c, d, "ECDSA scalar");
    loaded &= load_scalar(b, wrong, uint8_t(c % 3 + 1), other, "scalar of another curve");
    std::string name = curve_name(c);
    auto go = [&](EcdsaJob job) { run_alone(b, nonces, job, &book); };
    go(place_sign(b, 0, c, random_bytes(b, bytes), Bytes(bytes, 0), false, 0, kBadScalar,
                  "sign " + name + " d = 0, inline"));
    if (loaded)
      go(place_sign(b, 0, c, random_bytes(b, bytes), other, true, wrong, kKeySlot,
                    "sign " + name + " slot of another curve"));
    // P-384 and P-521 run valid slot jobs in test-top-ecdsa-sign and -sign-p521
    if (c != 1) continue;
    if (loaded) go(place_sign(b, 0, c, random_bytes(b, bytes), d, true, s, kOk, "sign " + name + " slot"));
    if (load_scalar(b, s, c, order_of(c), "scalar n"))
      go(place_sign(b, 0, c, random_bytes(b, bytes), order_of(c), true, s, kBadScalar,
                    "sign " + name + " slot scalar n"));
    Signed good = openssl_signed(b, c);
    Bytes qx = field_at(good.q, c, 0), qy = field_at(good.q, c, 1);
    go(place_verify(b, 0, c, good.digest, ecdsa::signature_field(qx, add_small(qy, 1)), good.signature, kBadPoint,
                    "verify " + name + " Q off the curve"));
  }
  book.report(b);
  final_checks(b);
}

// a DRBG that never delivers, then one that stops short of a job's words: ENTROPY_STALL and zeros; verify
// takes no words and passes; retries pass once words arrive
void ecdsa_entropy(Bench& b) {
  Nonces nonces(b);
  begin(b, nonces);
  b.check_spans = false;
  b.model.entropy_code = kEntropyStall;
  Bytes d = random_scalar(b, 1), digest = random_bytes(b, 32);
  EcdsaJob silent = place_sign(b, 0, 1, digest, d, false, 0, kEntropyStall, "sign P-256 with a silent DRBG");
  run(b, 0, 1, ecdsa_timeout(kOpEcdsaSign, 1) + 4 * kEntropyStallBound);
  nonces.lose();
  expect(b, nonces, silent);
  if (silent.job->done) b.info("starved sign P-256: span %llu", (unsigned long long)silent.job->span);

  Signed good = openssl_signed(b, 1);
  b.model.entropy_code = kOk;
  b.check_spans = true;
  EcdsaJob verify = place_verify(b, 0, 1, good.digest, good.q, good.signature, kOk, "verify with a silent DRBG");
  run_alone(b, nonces, verify);

  // six words, four fewer than a P-256 signature takes
  begin(b, nonces);
  b.entropy().stall = 0;
  size_t base = b.entropy().delivered.size();
  b.wait_until(
      [&] {
        if (b.entropy().delivered.size() >= base + 6) b.entropy().stall = 1.0;
        return b.entropy().stall == 1.0;
      },
      4000);
  b.tick(50);
  b.info("DRBG stopped after %zu words", b.entropy().delivered.size() - base);
  b.check_spans = false;
  b.model.entropy_code = kEntropyStall;
  EcdsaJob partial = place_sign(b, 0, 1, digest, d, false, 0, kEntropyStall, "sign P-256 with six words buffered");
  run(b, 0, 1, ecdsa_timeout(kOpEcdsaSign, 1) + 4 * kEntropyStallBound);
  nonces.lose();
  expect(b, nonces, partial);

  b.entropy().stall = 0;
  b.model.entropy_code = kOk;
  b.tick(400);
  EcdsaJob retry = place_sign(b, 0, 1, digest, d, false, 0, kOk, "sign P-256 retry after ENTROPY_STALL");
  run(b, 0, 1, ecdsa_timeout(kOpEcdsaSign, 1));
  expect(b, nonces, retry);
  final_checks(b);
}

// a signature that stalls with six of its ten words buffered, then one whose nonce must come from words
// delivered after those six: the stalled job's words are discarded and offered to no later job
void ecdsa_entropy_fresh(Bench& b) {
  Nonces nonces(b);
  begin(b, nonces);
  uint8_t c = 1;
  Bytes d = random_scalar(b, c), digest = random_bytes(b, 32);
  b.entropy().stall = 0;
  size_t base = b.entropy().delivered.size();
  b.wait_until(
      [&] {
        if (b.entropy().delivered.size() >= base + 6) b.entropy().stall = 1.0;
        return b.entropy().stall == 1.0;
      },
      4000);
  b.tick(50);
  size_t stale_end = b.entropy().delivered.size();
  b.check(stale_end > base && stale_end - base < ecdsa::nonce_words(c), "%zu words buffered ahead of the stall",
          stale_end - base);

  b.check_spans = false;
  b.model.entropy_code = kEntropyStall;
  EcdsaJob stalled = place_sign(b, 0, c, digest, d, false, 0, kEntropyStall, "sign P-256 with six words buffered");
  run(b, 0, 1, ecdsa_timeout(kOpEcdsaSign, c) + 4 * kEntropyStallBound);
  nonces.lose();
  expect(b, nonces, stalled);
  b.check(b.entropy().delivered.size() == stale_end, "the DRBG delivered %zu words while it was stopped",
          b.entropy().delivered.size() - stale_end);

  b.entropy().stall = 0;
  b.model.entropy_code = kOk;
  b.check_spans = true;
  b.tick(400);
  EcdsaJob retry = place_sign(b, 0, c, digest, d, false, 0, kOk, "sign P-256 after the stall");
  run(b, 0, 1, ecdsa_timeout(kOpEcdsaSign, c));
  expect(b, nonces, retry);

  // the first delivered word of the run of words that reproduces the retry's signature
  unsigned bytes = field(c);
  Bytes r = b.get(retry.dst, bytes), s = b.get(retry.dst + padded(bytes), bytes);
  const Words& delivered = b.entropy().delivered;
  size_t need = ecdsa::nonce_words(c);
  size_t first = delivered.size();
  for (size_t at = base; at + need <= delivered.size() && first == delivered.size(); at++) {
    Words words(delivered.begin() + long(at), delivered.begin() + long(at + need));
    ecdsa::Signature guess = ecdsa::sign(c, digest, d, words);
    if (guess.r == r && guess.s == s) first = at;
  }
  if (b.check(first < delivered.size(), "no run of delivered words reproduces the retry's signature"))
    b.check(first >= stale_end, "the retry's nonce starts at delivered word %zu, one of the %zu words buffered for "
            "the stalled job (%zu to %zu)", first, stale_end - base, base, stale_end - 1);
  b.info("stalled job's words %zu to %zu, retry's nonce from word %zu", base, stale_end - 1, first);
  final_checks(b);
}

// SLVERR and DECERR on operand reads and on the s beat: the job's code, zeros, the span, then clean retries
void ecdsa_bus(Bench& b) {
  b.keys().seed(b.rng()());
  Nonces nonces(b);
  begin(b, nonces);
  SpanBook book;
  AxiMemory& memory = b.memory();
  uint8_t c = 1;
  Bytes d = random_scalar(b, c), digest = random_bytes(b, 32);
  bool loaded = load_scalar(b, 1, c, d, "P-256 scalar");

  EcdsaJob digest_error = place_sign(b, 0, c, digest, d, false, 0, kReadBus, "sign with SLVERR on the digest");
  memory.faults.read[digest_error.src0 + 16] = kRespSlvErr;
  run_alone(b, nonces, digest_error, &book);
  memory.faults.read.clear();

  EcdsaJob key_error = place_sign(b, 0, c, digest, Bytes(32, 0), false, 0, kReadBus,
                                  "sign with DECERR on d = 0 (READ_BUS ahead of BAD_SCALAR)");
  memory.faults.read[key_error.keyptr] = kRespDecErr;
  run_alone(b, nonces, key_error, &book);
  memory.faults.read.clear();

  if (loaded) {
    EcdsaJob slot_error = place_sign(b, 0, c, digest, d, true, 1, kReadBus, "sign on a slot with SLVERR on the digest");
    memory.faults.read[slot_error.src0] = kRespSlvErr;
    run_alone(b, nonces, slot_error, &book);
    memory.faults.read.clear();
  }

  EcdsaJob write_error = place_sign(b, 0, c, digest, d, false, 0, kWriteBus, "sign with SLVERR on the last s beat");
  memory.faults.write[write_error.dst + 48] = kRespSlvErr;
  run_alone(b, nonces, write_error, &book);
  memory.faults.write.clear();

  Signed good = openssl_signed(b, c);
  EcdsaJob q_error = place_verify(b, 0, c, good.digest, good.q, good.signature, kReadBus, "verify with SLVERR on y of Q");
  memory.faults.read[q_error.src1 + 32 + 16] = kRespSlvErr;
  run_alone(b, nonces, q_error, &book);
  memory.faults.read.clear();

  EcdsaJob retry = place_sign(b, 0, c, digest, d, false, 0, kOk, "sign retry after the bus errors");
  run_alone(b, nonces, retry, &book);
  EcdsaJob verify_retry = place_verify(b, 0, c, good.digest, good.q, good.signature, kOk,
                                       "verify retry after the bus errors");
  run_alone(b, nonces, verify_retry, &book);
  book.report(b);
  final_checks(b);
}

// ring abort, engine abort and reset in the middle of a signature
void ecdsa_aborts(Bench& b) {
  Nonces nonces(b);
  uint8_t c = 1;
  Bytes d = random_scalar(b, c), digest = random_bytes(b, 32);

  begin(b, nonces, 2);
  EcdsaJob running = place_sign(b, 0, c, digest, d, false, 0, kAborted, "sign P-256 under a ring abort");
  Signed good = openssl_signed(b, c);
  EcdsaJob neighbour = place_verify(b, 1, c, good.digest, good.q, good.signature, kOk, "verify on the other ring");
  b.doorbell(0, 1);
  b.doorbell(1, 1);
  b.wait_until([&] { return running.job->fetched; }, 2000);
  b.tick(unsigned(into_sequence(kOpEcdsaSign, c)));
  b.check(!running.job->done, "ring abort: the job ended before the abort");
  b.abort_ring(0);
  bool done = b.wait_until([&] { return b.read(reg::ring(0, reg::kRingCtrl)) == 0; },
                           ecdsa_timeout(kOpEcdsaSign, c, 2));
  b.check(done, "ring abort did not complete");
  b.ring(0).aborting = false;
  b.ring(0).enabled = false;
  b.wait_jobs(ecdsa_timeout(kOpEcdsaVerify, c, 2));
  expect(b, nonces, running);
  expect(b, nonces, neighbour);
  b.check(b.enable_ring(0) == kRespOkay, "ring 0 enable after the abort");
  EcdsaJob again = place_sign(b, 0, c, digest, d, false, 0, kOk, "sign after the ring abort");
  run_alone(b, nonces, again);
  final_checks(b);

  // engine abort: no record and no write, the job runs again from its descriptor
  begin(b, nonces, 1);
  EcdsaJob flying = place_sign(b, 0, c, digest, d, false, 0, kOk, "sign P-256 after an engine abort");
  b.doorbell(0, 1);
  b.wait_until([&] { return flying.job->fetched; }, 2000);
  b.tick(unsigned(into_sequence(kOpEcdsaSign, c)));
  b.check(!flying.job->done, "engine abort: the job ended before the abort");
  b.engine_abort();
  nonces.lose();
  bool idle = b.wait_until(
      [&] {
        uint32_t status = b.read(reg::kStatus);
        return !(status & reg::kStatusAborting) && (status & reg::kStatusDmaIdle);
      },
      ecdsa_timeout(kOpEcdsaSign, c));
  b.check(idle, "ABORTING did not clear with DMA_IDLE set");
  b.check(b.ring(0).tail == 0, "a record was posted after the engine abort");
  b.check(b.get(flying.dst, pair_bytes(c)) == Bytes(flying.stale.begin(), flying.stale.begin() + long(pair_bytes(c))),
          "engine abort in the signature wrote the destination");
  b.engine_abort_settled();
  b.check(b.enable_ring(0) == kRespOkay, "ring 0 enable after the engine abort");
  b.wait_jobs(ecdsa_timeout(kOpEcdsaSign, c));
  expect(b, nonces, flying);
  final_checks(b);

  // reset in the signature: nothing written, the engine answers in the first cycle after it, the job runs again
  begin(b, nonces, 1);
  EcdsaJob cut = place_sign(b, 0, c, digest, d, false, 0, kOk, "sign P-256 cut by reset");
  b.doorbell(0, 1);
  b.wait_until([&] { return cut.job->fetched; }, 2000);
  b.tick(unsigned(into_sequence(kOpEcdsaSign, c)));
  b.check(!cut.job->done, "reset: the job ended before the reset");
  b.assert_reset();
  b.tick(3);
  b.release_reset();
  uint64_t first = b.reset_release();
  b.axil().start_read(reg::kId);
  b.tick();
  while (b.axil().busy() && b.cycle() < first + 100) b.tick();
  b.check(b.axil().read_accept_cycle == first, "read in the first cycle after reset accepted at +%llu",
          (unsigned long long)(b.axil().read_accept_cycle - first));
  b.wait_zeroized();
  nonces.restart();
  b.check(b.memory().reads_outstanding() == 0 && b.memory().writes_outstanding() == 0, "bursts survived reset");
  b.check(b.get(cut.dst, pair_bytes(c)) == Bytes(cut.stale.begin(), cut.stale.begin() + long(pair_bytes(c))),
          "reset in the signature wrote the destination");
  b.configure_ring(0, standard_ring(0));
  b.check(b.enable_ring(0) == kRespOkay, "ring 0 enable after reset");
  b.model.support(kOpEcdsaSign);
  b.model.support(kOpEcdsaVerify);
  EcdsaJob after = place_sign(b, 0, c, digest, d, false, 0, kOk, "sign P-256 after reset");
  run_alone(b, nonces, after);
  final_checks(b);
}

// sign jobs on two rings with slot and inline keys, register reads throughout, DRBG stalls
void ecdsa_scan(Bench& b) {
  b.keys().seed(b.rng()());
  b.entropy().stall = 0.2;
  Nonces nonces(b);
  begin(b, nonces, 2);
  Bytes slot_d = random_scalar(b, 1);
  bool loaded = load_scalar(b, 0, 1, slot_d, "P-256 scalar");
  std::vector<EcdsaJob> jobs;
  for (unsigned i = 0; i < 4; i++) {
    unsigned r = i % 2;
    uint8_t c = i == 3 ? 2 : 1;
    bool slot = loaded && i == 1;
    Bytes d = slot ? slot_d : random_scalar(b, c);
    jobs.push_back(place_sign(b, r, c, random_bytes(b, field(c)), d, slot, 0, kOk, "scanned sign"));
  }
  Signed good = openssl_signed(b, 1);
  jobs.push_back(place_verify(b, 0, 1, good.digest, good.q, good.signature, kOk, "scanned verify"));
  b.doorbell(0, 3);
  b.doorbell(1, 2);
  size_t most = 0;
  unsigned reads = 0;
  const uint16_t polled[] = {reg::kStatus, reg::ring(0, reg::kRingStatus), reg::ring(1, reg::kTail), reg::kAlarm,
                             reg::kSlotStatus, reg::ring(1, reg::kIrqStatus)};
  uint64_t beats = b.memory().write_beats();
  b.wait_until(
      [&] {
        most = std::max(most, b.job_secret_words());
        b.read(polled[reads++ % 6]);
        return b.completed().size() >= jobs.size();
      },
      ecdsa_timeout(kOpEcdsaSign, 2, 6));
  b.wait_jobs(ecdsa_timeout(kOpEcdsaSign, 2, 2));
  for (const EcdsaJob& job : jobs) expect(b, nonces, job);
  b.check(most > 40, "only %zu key, nonce and blinded-nonce words tracked by the scanner", most);
  b.check(b.job_secret_words() == 0, "%zu words still tracked after the jobs", b.job_secret_words());
  b.info("words tracked at most %zu, register reads %u, write beats scanned %llu", most, reads,
         (unsigned long long)(b.memory().write_beats() - beats));
  final_checks(b);
}

// queued sign and verify jobs on two rings at random latencies with rejections (outside make test)
void ecdsa_random(Bench& b) {
  b.keys().seed(b.rng()());
  Nonces nonces(b);
  begin(b, nonces, 2);
  Bytes slot_d = random_scalar(b, 1);
  bool loaded = load_scalar(b, 2, 1, slot_d, "P-256 scalar");
  for (unsigned round = 0; round < 2; round++) {
    AxiMemoryConfig config = b.memory().config;
    config.read_latency = 1 + unsigned(b.rng()() % 32);
    config.write_latency = 1 + unsigned(b.rng()() % 32);
    double pressure = round == 1 ? 0.2 : 0;
    config.ar_stall = config.aw_stall = config.w_stall = config.r_stall = config.b_stall = pressure;
    b.check_spans = pressure == 0;
    b.memory().configure(config);
    std::vector<EcdsaJob> jobs;
    for (unsigned i = 0; i < 6; i++) {
      unsigned r = unsigned(b.rng()() % 2);
      uint8_t c = uint8_t(1 + b.rng()() % 3);
      bool bad = b.rng()() % 4 == 0;
      if (b.rng()() % 2) {
        Signed good = openssl_signed(b, c);
        Bytes signature = bad ? ecdsa::signature_field(field_at(good.signature, c, 0), order_of(c)) : good.signature;
        jobs.push_back(place_verify(b, r, c, good.digest, good.q, signature, bad ? kBadSignature : kOk,
                                    "random verify"));
        continue;
      }
      bool slot = loaded && c == 1 && b.rng()() % 2;
      Bytes d = slot ? slot_d : bad ? order_of(c) : random_scalar(b, c);
      jobs.push_back(place_sign(b, r, c, random_bytes(b, field(c)), d, slot, 2, bad && !slot ? kBadScalar : kOk,
                                "random sign"));
    }
    unsigned count[2] = {0, 0};
    for (const EcdsaJob& job : jobs) count[job.job->ring]++;
    for (unsigned r = 0; r < 2; r++)
      if (count[r]) b.doorbell(r, count[r]);
    b.wait_jobs(ecdsa_timeout(kOpEcdsaVerify, 3, 6));
    for (const EcdsaJob& job : jobs) expect(b, nonces, job);
  }
  final_checks(b);
}

// one P-256 signature alone against the requirement's target
void ecdsa_sign_target(Bench& b) {
  Nonces nonces(b);
  begin(b, nonces);
  constexpr uint64_t kSignTarget = 90000;
  EcdsaJob job = place_sign(b, 0, 1, random_bytes(b, field(1)), random_scalar(b, 1), false, 0, kOk, "sign P-256");
  run_alone(b, nonces, job);
  uint64_t span = job.job->done ? job.job->span : 0;
  b.info("P-256 ECDSA_SIGN span %llu, target at most %llu", (unsigned long long)span,
         (unsigned long long)kSignTarget);
  b.check(job.job->code == kOk && span <= kSignTarget,
          "P-256 ECDSA_SIGN span %llu (%s) against the target of at most %llu cycles", (unsigned long long)span,
          code_name(job.job->code), (unsigned long long)kSignTarget);
}

// sign and verify per curve, measured span beside the model, and the P-256 signature against its target
void ecdsa_cycles(Bench& b) {
  Nonces nonces(b);
  begin(b, nonces);
  constexpr uint64_t kSignTarget = 90000;
  b.info("%-13s %-6s %-10s %-10s", "opcode", "curve", "measured", "model");
  for (uint8_t c = 1; c <= 3; c++)
    for (uint8_t opcode : {kOpEcdsaSign, kOpEcdsaVerify}) {
      EcdsaJob job;
      if (opcode == kOpEcdsaSign) {
        job = place_sign(b, 0, c, random_bytes(b, field(c)), random_scalar(b, c), false, 0, kOk,
                         std::string("sign ") + curve_name(c));
      } else {
        Signed good = openssl_signed(b, c);
        job = place_verify(b, 0, c, good.digest, good.q, good.signature, kOk, std::string("verify ") + curve_name(c));
      }
      run_alone(b, nonces, job);
      bool known = false;
      uint64_t model = model_span(opcode, c, &known);
      uint64_t span = job.job->done ? job.job->span : 0;
      b.info("%-13s %-6s %-10llu %-10s", opcode_name(opcode), curve_name(c), (unsigned long long)span,
             known ? std::to_string(model).c_str() : "unspecified");
      if (opcode == kOpEcdsaSign && c == 1)
        b.check(job.job->code == kOk && span <= kSignTarget,
                "P-256 ECDSA_SIGN span %llu (%s) against the target of at most %llu cycles",
                (unsigned long long)span, code_name(job.job->code), (unsigned long long)kSignTarget);
    }
}

#ifdef RPK_FAULT_BUILD

std::string plusarg(const char* name, const char* fallback) {
  std::string match = Verilated::threadContextp()->commandArgsPlusMatch(name);
  std::string prefix = std::string("+") + name;
  return match.size() > prefix.size() ? match.substr(prefix.size()) : fallback;
}

struct Upset {
  unsigned line = 0;
  std::string name, path, description;
  unsigned bit = 0;
  uint64_t offset = 0;
  uint8_t code = 0;
  unsigned cause = 0;
  uint8_t opcode = kOpEcdsaSign;
};

bool code_of(const std::string& text, uint8_t* code) {
  for (unsigned c = 0; c < kCodes; c++)
    if (text == code_name(c)) {
      *code = uint8_t(c);
      return true;
    }
  char* end = nullptr;
  unsigned long value = strtoul(text.c_str(), &end, 0);
  if (text.empty() || *end || value >= kCodes) return false;
  *code = uint8_t(value);
  return true;
}

// rows of the ECC upset list named ecdsa_sign_* or ecdsa_verify_*, in the list's own format
bool read_upsets(const std::string& path, std::vector<Upset>* upsets, std::string* error) {
  std::ifstream file(path);
  if (!file) {
    *error = "cannot open " + path;
    return false;
  }
  std::string text;
  unsigned line = 0;
  while (std::getline(file, text)) {
    line++;
    text = text.substr(0, text.find('#'));
    for (char& ch : text)
      if (ch == ',') ch = ' ';
    std::istringstream fields(text);
    Upset upset;
    upset.line = line;
    if (!(fields >> upset.name)) continue;
    bool sign = upset.name.rfind("ecdsa_sign_", 0) == 0, verify = upset.name.rfind("ecdsa_verify_", 0) == 0;
    if (!sign && !verify) continue;
    upset.opcode = sign ? kOpEcdsaSign : kOpEcdsaVerify;
    std::string bit, offset, code;
    char* end = nullptr;
    bool ok = bool(fields >> upset.path >> bit >> offset >> code);
    if (ok) {
      upset.bit = unsigned(strtoul(bit.c_str(), &end, 0));
      ok = !*end;
    }
    if (ok) {
      upset.offset = strtoull(offset.c_str(), &end, 0);
      ok = !*end;
    }
    ok = ok && code_of(code, &upset.code);
    if (!ok) {
      *error = path + ":" + std::to_string(line) + ": expected a name, a path, a bit, a cycle offset and a code";
      return false;
    }
    std::getline(fields, upset.description);
    size_t named = upset.description.find("cause 0x");
    if (named != std::string::npos) upset.cause = unsigned(strtoul(upset.description.c_str() + named + 6, nullptr, 0));
    upsets->push_back(upset);
  }
  if (upsets->empty()) {
    *error = path + " lists no ecdsa_sign_ or ecdsa_verify_ row: the ECDSA flip points are not listed yet";
    return false;
  }
  return true;
}

// one flip into a P-256 job at a cycle counted from the sequencer's start
void upset_round(Bench& b, Nonces& nonces, const Upset& upset) {
  begin(b, nonces);
  b.alarm_expected = upset.code == kFault;
  uint8_t c = 1;
  EcdsaJob job;
  if (upset.opcode == kOpEcdsaSign) {
    job = place_sign(b, 0, c, random_bytes(b, 32), random_scalar(b, c), false, 0, upset.code, "upset " + upset.name);
  } else {
    Signed good = openssl_signed(b, c);
    job = place_verify(b, 0, c, good.digest, good.q, good.signature, upset.code, "upset " + upset.name);
  }
  b.doorbell(0, 1);
  b.wait_until([&] { return job.job->fetched; }, 2000);
  if (!b.check(job.job->fetched, "line %u: the job was not fetched", upset.line)) return;
  JobPrediction& p = job.job->pred;
  p.code = upset.code;
  if (upset.opcode == kOpEcdsaSign) {
    p.dst_data.assign(pair_bytes(c), 0);
    p.dst_checked = false;
  }
  b.check_spans = upset.code != kFault;

  Signal target;
  if (!b.check(target.resolve(upset.path), "line %u: '%s' does not resolve in the built model", upset.line,
               upset.path.c_str()))
    return;
  uint64_t at = job.job->t0 + timing::ecc_fill(upset.opcode, c) + 1 + upset.offset;
  if (!b.check(at >= b.cycle(), "line %u: cycle offset %llu lies before the present cycle", upset.line,
               (unsigned long long)upset.offset))
    return;
  b.tick(unsigned(at - b.cycle()));
  if (!b.check(!job.job->done, "line %u: the job ended before the flip", upset.line)) return;
  std::string error;
  bool flipped = target.flip({upset.bit}, &error);
  if (!b.check(flipped, "line %u: %s", upset.line, error.c_str())) return;
  b.info("line %u: flipped bit %u of %s at sequencer start + %llu (%s)", upset.line, upset.bit, target.path().c_str(),
         (unsigned long long)upset.offset, upset.description.c_str());

  Signal alarm, cause;
  b.check(alarm.resolve("alarm") && cause.resolve("alarm_cause"), "alarm pins do not resolve");
  b.wait_jobs(ecdsa_timeout(upset.opcode, c));
  expect(b, nonces, job);
  if (upset.code == kFault) {
    b.check(alarm.low_bits() == 1, "line %u: no alarm after the flip", upset.line);
    if (upset.cause)
      b.check(cause.low_bits() == upset.cause, "line %u: alarm_cause 0x%02llx, expected 0x%02x", upset.line,
              (unsigned long long)cause.low_bits(), upset.cause);
  } else {
    b.check(alarm.low_bits() == 0, "line %u: alarm raised, cause 0x%02llx", upset.line,
            (unsigned long long)cause.low_bits());
  }
  b.alarm_expected = false;
}

void ecdsa_upsets(Bench& b, uint8_t opcode) {
  std::vector<Upset> upsets;
  std::string error;
  bool listed = read_upsets(plusarg("ecc-upsets=", "dv/tests/cases/ecc_upsets.txt"), &upsets, &error);
  if (!b.check(listed, "%s", error.c_str())) return;
  Nonces nonces(b);
  unsigned rounds = 0;
  for (const Upset& upset : upsets)
    if (upset.opcode == opcode) {
      upset_round(b, nonces, upset);
      rounds++;
    }
  b.check(rounds > 0, "the upset list has no %s row", opcode == kOpEcdsaSign ? "ecdsa_sign_" : "ecdsa_verify_");
}

#endif

}  // namespace

const std::vector<TestCase>& ecdsa_test_cases() {
  static const std::vector<TestCase> cases = {
      {"ecdsa-model", nullptr, ecdsa_model},
      {"ecdsa-sign", nullptr, [](Bench& b) { ecdsa_sign(b, {1, 2}); }},
      {"ecdsa-sign-p521", nullptr, [](Bench& b) { ecdsa_sign(b, {3}); }},
      {"ecdsa-verify", nullptr,
       [](Bench& b) { ecdsa_verify(b, {{1, {"ok", "r", "s", "e", "q", "other-q", "xr-high", "xr-high-r"}}}); }},
      {"ecdsa-verify-full", nullptr,
       [](Bench& b) {
         ecdsa_verify(b, {{1, {"ok", "ok2", "r", "s", "e", "e-low", "q", "other-q", "xr-high", "xr-high-r"}}});
       }},
      {"ecdsa-verify-reject", nullptr,
       [](Bench& b) { ecdsa_verify(b, {{1, {"r0", "sn", "xp", "yp", "off-r0"}}}); }},
      {"ecdsa-verify-reject-full", nullptr,
       [](Bench& b) { ecdsa_verify(b, {{1, {"r0", "s0", "rn", "sn", "xp", "yp", "off-r0"}}}); }},
      {"ecdsa-verify-p384", nullptr,
       [](Bench& b) { ecdsa_verify(b, {{2, {"q", "sn", "xr-high", "xr-high-r"}}}); }},
      {"ecdsa-verify-p384-full", nullptr,
       [](Bench& b) { ecdsa_verify(b, {{2, {"ok", "e", "q", "sn", "xr-high", "xr-high-r"}}}); }},
      {"ecdsa-verify-p521", nullptr, [](Bench& b) { ecdsa_verify(b, {{3, {"ok", "e", "e-low"}}}); }},
      {"ecdsa-edges", nullptr, [](Bench& b) { ecdsa_edges(b, 1); }},
      {"ecdsa-edges-p521", nullptr, [](Bench& b) { ecdsa_edges(b, 3); }},
      {"ecdsa-nonce", nullptr, ecdsa_nonce},
      {"ecdsa-spans", nullptr, ecdsa_spans},
      {"ecdsa-entropy", [](BenchOptions& options) { options.entropy_stall = 1.0; }, ecdsa_entropy},
      {"ecdsa-entropy-fresh", [](BenchOptions& options) { options.entropy_stall = 1.0; }, ecdsa_entropy_fresh},
      {"ecdsa-bus", nullptr, ecdsa_bus},
      {"ecdsa-aborts", nullptr, ecdsa_aborts},
      {"ecdsa-scan", nullptr, ecdsa_scan},
      {"ecdsa-random", nullptr, ecdsa_random},
      {"ecdsa-cycles", nullptr, ecdsa_cycles},
      {"ecdsa-sign-target", nullptr, ecdsa_sign_target},
#ifdef RPK_FAULT_BUILD
      {"ecdsa-upsets-sign", nullptr, [](Bench& b) { ecdsa_upsets(b, kOpEcdsaSign); }},
      {"ecdsa-upsets-verify", nullptr, [](Bench& b) { ecdsa_upsets(b, kOpEcdsaVerify); }},
#endif
  };
  return cases;
}

}  // namespace rpk
