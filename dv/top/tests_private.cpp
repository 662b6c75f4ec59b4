#include <openssl/bn.h>

#include <cstdio>
#include <functional>
#include <set>

#include "jobs.h"
#include "tests.h"

#ifdef RPK_FAULT_BUILD
#include "keys_fault.h"
#include "verilated.h"
#endif

namespace rpk {

namespace {

constexpr uint64_t kCrtTarget = 180000;

unsigned private_jobs_of_class(unsigned cls) {
  static const unsigned count[9] = {0, 3, 3, 2, 2, 1, 1, 1, 1};
  return count[cls];
}

void begin(Bench& b, unsigned rings = 1) {
  start(b, rings);
  b.model.support(kOpRsaPrivateCrt);
  b.model.support(kOpDhModexp);
}

void final_checks(Bench& b) {
  b.check_rings();
  b.check_counters();
  b.check_irq();
}

// each half of a pair squared in the Montgomery domain: X_M^2 / R mod modulus
std::vector<uint8_t> refreshed(const std::vector<uint8_t>& pair, const std::vector<uint8_t>& modulus) {
  BN_CTX* ctx = BN_CTX_new();
  BIGNUM* n = from_bytes(modulus);
  BIGNUM* r_inv = BN_new();
  BN_set_bit(r_inv, int(8 * modulus.size()));
  BN_mod_inverse(r_inv, r_inv, n, ctx);
  std::vector<uint8_t> out;
  for (size_t half = 0; half < 2; half++) {
    BIGNUM* x = from_bytes(std::vector<uint8_t>(pair.begin() + half * modulus.size(),
                                                pair.begin() + (half + 1) * modulus.size()));
    BN_mod_sqr(x, x, n, ctx);
    BN_mod_mul(x, x, r_inv, n, ctx);
    std::vector<uint8_t> bytes = to_bytes(x, modulus.size());
    out.insert(out.end(), bytes.begin(), bytes.end());
    BN_free(x);
  }
  BN_free(n);
  BN_free(r_inv);
  BN_CTX_free(ctx);
  return out;
}

std::vector<uint8_t> dh_expected(const DhKey& key, const std::vector<uint8_t>& base) {
  BN_CTX* ctx = BN_CTX_new();
  BIGNUM* p = from_bytes(key.prime);
  BIGNUM* x = from_bytes(key.x);
  BIGNUM* g = from_bytes(base);
  BIGNUM* y = BN_new();
  BN_mod_exp(y, g, x, p, ctx);
  std::vector<uint8_t> out = to_bytes(y, key.prime.size());
  for (BIGNUM* v : {p, x, g, y}) BN_free(v);
  BN_CTX_free(ctx);
  return out;
}

std::vector<uint8_t> random_below_bytes(Bench& b, const std::vector<uint8_t>& limit) {
  BIGNUM* n = from_bytes(limit);
  BIGNUM* v = random_below(b.rng(), n);
  std::vector<uint8_t> out = to_bytes(v, limit.size());
  BN_free(n);
  BN_free(v);
  return out;
}

std::vector<uint8_t> value_bytes(const BIGNUM* value, size_t bytes) { return to_bytes(value, bytes); }

std::vector<uint8_t> word_bytes(unsigned long value, size_t bytes) {
  BIGNUM* v = BN_new();
  BN_set_word(v, value);
  std::vector<uint8_t> out = to_bytes(v, bytes);
  BN_free(v);
  return out;
}

std::vector<uint8_t> add_word(const std::vector<uint8_t>& value, long delta) {
  BIGNUM* v = from_bytes(value);
  if (delta >= 0)
    BN_add_word(v, static_cast<BN_ULONG>(delta));
  else
    BN_sub_word(v, static_cast<BN_ULONG>(-delta));
  std::vector<uint8_t> out = to_bytes(v, value.size());
  BN_free(v);
  return out;
}

void replace(std::vector<uint8_t>& block, uint64_t offset, const std::vector<uint8_t>& field) {
  std::copy(field.begin(), field.end(), block.begin() + offset);
}

std::vector<uint8_t> slice_of(const std::vector<uint8_t>& block, uint64_t offset, size_t bytes) {
  return std::vector<uint8_t>(block.begin() + offset, block.begin() + offset + bytes);
}

std::vector<uint8_t> pair_of(const std::vector<uint8_t>& block, uint64_t offset, unsigned cls) {
  return std::vector<uint8_t>(block.begin() + offset, block.begin() + offset + 128 * cls);
}

// code, destination and pair area in memory after a job, against values computed outside the model
void expect_outcome(Bench& b, const PrivateJob& job, uint8_t code, const std::vector<uint8_t>& result,
                    const std::vector<uint8_t>& pair_before, const std::vector<uint8_t>& modulus, const char* what) {
  b.check(job.job->done && job.job->code == code, "%s: class %u posted %s, expected %s", what, job.cls,
          job.job->done ? code_name(job.job->code) : "nothing", code_name(code));
  std::vector<uint8_t> dst = b.get(job.dst, 64 * job.cls);
  if (code == kWriteBus) {
    // the memory drops the failed burst, so the destination holds no defined value
  } else if (code == kOk)
    b.check(dst == result, "%s: class %u result differs from OpenSSL", what, job.cls);
  else
    b.check(dst == std::vector<uint8_t>(64 * job.cls, 0), "%s: class %u destination not zeroed", what, job.cls);
  if (pair_before.empty()) return;
  std::vector<uint8_t> pair = b.get(job.pair.addr, job.pair.bytes);
  if (code == kOk)
    b.check(pair == refreshed(pair_before, modulus), "%s: class %u pair area is not the refreshed pair", what,
            job.cls);
  else
    b.check(pair == pair_before, "%s: class %u pair area changed by a failed job", what, job.cls);
}

void report_spans(Bench& b, const char* name, unsigned cls, const std::set<uint64_t>& spans, uint8_t opcode) {
  uint64_t val = 0, seq = 0;
  bool known = timing::private_schedule(opcode, cls, &val, &seq);
  uint64_t model = timing::private_fill(opcode, cls) + val + seq + timing::private_drain(opcode, cls);
  b.check(spans.size() == 1, "%s class %u: %zu different spans", name, cls, spans.size());
  if (spans.empty()) return;
  if (known)
    b.info("%s class %u: span %llu, model %llu", name, cls, (unsigned long long)*spans.begin(),
           (unsigned long long)model);
  else
    b.info("%s class %u: span %llu, model not specified", name, cls, (unsigned long long)*spans.begin());
}

// every class against the full private exponent, pairs refreshed from job to job
void crt_classes(Bench& b, unsigned first_class, unsigned last_class) {
  begin(b);
  b.set_irq_enable(0, reg::kIrqDone | reg::kIrqError);
  for (unsigned cls = first_class; cls <= last_class; cls++) {
    CrtKey key = make_crt_key(b.rng(), cls);
    std::vector<uint8_t> pair = crt_pair_random(b.rng(), key);
    std::vector<uint8_t> block = crt_block(key, pair);
    std::set<uint64_t> spans;
    uint64_t keyptr = 0;
    for (unsigned i = 0; i < private_jobs_of_class(cls); i++) {
      std::vector<uint8_t> message = random_below_bytes(b, key.n);
      uint8_t flags = kFlagKeyInline | (i % 2 ? kFlagIrq : 0);
      PrivateJob job = i == 0 ? place_private(b, 0, kOpRsaPrivateCrt, cls, message, block, flags)
                              : place_private_at(b, 0, kOpRsaPrivateCrt, cls, b.alloc(0, 64 * cls), keyptr,
                                                 b.alloc(0, 64 * cls), message, {}, flags);
      keyptr = job.keyptr;
      std::vector<uint8_t> expected = crt_expected(key, message);
      b.check(Model::rsa_private_crt(cls, message, b.get(keyptr, layout::crt_block(cls))).result == expected,
              "class %u: model CRT result differs from c^d mod N", cls);
      run(b, 0, 1, private_timeout(cls, 1));
      expect_outcome(b, job, kOk, expected, pair, key.n, "RSA_PRIVATE_CRT");
      if (job.job->code == kOk) pair = refreshed(pair, key.n);
      spans.insert(job.job->span);
    }
    report_spans(b, "RSA_PRIVATE_CRT", cls, spans, kOpRsaPrivateCrt);
  }
  final_checks(b);
}

void dh_classes(Bench& b, unsigned first_class, unsigned last_class) {
  begin(b);
  b.set_irq_enable(0, reg::kIrqDone | reg::kIrqError);
  for (unsigned cls = first_class; cls <= last_class; cls++) {
    DhKey key = make_dh_key(b.rng(), cls);
    if (!b.check(!key.prime.empty(), "class %u: no prime in dv/tests/cases/dh_primes.txt", cls)) continue;
    std::vector<uint8_t> pair = dh_pair_random(b.rng(), key);
    std::vector<uint8_t> block = dh_block(key, pair);
    std::set<uint64_t> spans;
    uint64_t keyptr = 0;
    static const unsigned dh_jobs[9] = {0, 3, 2, 1, 1, 1, 1, 1, 1};
    unsigned count = dh_jobs[cls];
    for (unsigned i = 0; i < count; i++) {
      std::vector<uint8_t> base = random_below_bytes(b, key.prime);
      uint8_t flags = kFlagKeyInline | (i % 2 ? kFlagIrq : 0);
      PrivateJob job = i == 0 ? place_private(b, 0, kOpDhModexp, cls, base, block, flags)
                              : place_private_at(b, 0, kOpDhModexp, cls, b.alloc(0, 64 * cls), keyptr,
                                                 b.alloc(0, 64 * cls), base, {}, flags);
      keyptr = job.keyptr;
      run(b, 0, 1, private_timeout(cls, 1));
      expect_outcome(b, job, kOk, dh_expected(key, base), pair, key.prime, "DH_MODEXP");
      if (job.job->code == kOk) pair = refreshed(pair, key.prime);
      spans.insert(job.job->span);
    }
    report_spans(b, "DH_MODEXP", cls, spans, kOpDhModexp);
  }
  final_checks(b);
}

// chosen messages, pairs and keys, one span per class
void crt_chosen(Bench& b, bool full) {
  begin(b);
  for (unsigned cls : {1u, 4u}) {
    std::set<uint64_t> spans;
    struct Chosen {
      const char* what;
      CrtKeyOptions options;
    };
    std::vector<Chosen> keys = {{"random key", {}}, {"p < q", {}}, {"zero runs in d_p and d_q", {}}};
    keys[1].options.p_below_q = true;
    keys[2].options.sparse_exponents = true;
    if (cls == 4) {
      keys.push_back({"2,047-bit modulus", {}});
      keys.back().options.short_modulus = true;
    }
    for (const Chosen& chosen : keys) {
      CrtKey key = make_crt_key(b.rng(), cls, chosen.options);
      BIGNUM* n = from_bytes(key.n);
      size_t bytes = 64 * cls;
      std::vector<std::pair<const char*, std::vector<uint8_t>>> messages;
      auto mont_out = [&](const std::vector<uint8_t>& value) { return montgomery(value, key.n, false); };
      BIGNUM* ones = BN_new();
      BN_set_bit(ones, BN_num_bits(n) - 1);
      BN_sub_word(ones, 1);
      BIGNUM* runs = BN_new();
      BN_set_bit(runs, BN_num_bits(n) - 2);
      BN_set_bit(runs, 0);
      std::vector<uint8_t> minus_one = add_word(key.n, -1);
      messages.push_back({"N-1", minus_one});
      // the short modulus at class 4 runs five of the nine messages, crt-chosen-full all nine
      bool all_messages = cls == 1 || (full && chosen.options.short_modulus);
      if (all_messages || chosen.options.short_modulus) {
        messages.push_back({"R^-1", mont_out(word_bytes(1, bytes))});
        if (all_messages) messages.push_back({"2 R^-1", mont_out(word_bytes(2, bytes))});
        messages.push_back({"-R^-1", mont_out(minus_one)});
        if (all_messages) messages.push_back({"all ones R^-1", mont_out(value_bytes(ones, bytes))});
        messages.push_back({"all ones", value_bytes(ones, bytes)});
        if (all_messages) messages.push_back({"zero run", value_bytes(runs, bytes)});
        messages.push_back({"0", word_bytes(0, bytes)});
        if (all_messages) messages.push_back({"1", word_bytes(1, bytes)});
      }
      if (cls == 4 && !chosen.options.short_modulus) messages.resize(1);

      // chosen A_M values: 1, 2, N-1 and all ones
      std::vector<std::vector<uint8_t>> pairs = {crt_pair_random(b.rng(), key)};
      if (cls == 1 && !chosen.options.sparse_exponents)
        for (const std::vector<uint8_t>& am :
             {word_bytes(1, bytes), word_bytes(2, bytes), minus_one, value_bytes(ones, bytes)}) {
          BIGNUM* value = from_bytes(am);
          pairs.push_back(crt_pair_with_am(key, value));
          BN_free(value);
        }

      for (size_t m = 0; m < messages.size(); m++) {
        for (size_t k = 0; k < (m == 0 ? pairs.size() : 1); k++) {
          std::vector<uint8_t> block = crt_block(key, pairs[k]);
          PrivateJob job = place_private(b, 0, kOpRsaPrivateCrt, cls, messages[m].second, block);
          run(b, 0, 1, private_timeout(cls, 1));
          char what[120];
          snprintf(what, sizeof what, "%s, message %s, pair %zu", chosen.what, messages[m].first, k);
          expect_outcome(b, job, kOk, crt_expected(key, messages[m].second), pairs[k], key.n, what);
          spans.insert(job.job->span);
        }
      }
      BN_free(ones);
      BN_free(runs);
      BN_free(n);
    }
    report_spans(b, "RSA_PRIVATE_CRT chosen", cls, spans, kOpRsaPrivateCrt);
  }
  final_checks(b);
}

struct PrivateCase {
  const char* what;
  std::vector<uint8_t> input;
  std::vector<uint8_t> block;
  uint8_t code;
};

std::vector<uint8_t> with(const std::vector<uint8_t>& block, uint64_t offset, const std::vector<uint8_t>& field) {
  std::vector<uint8_t> out = block;
  replace(out, offset, field);
  return out;
}

std::vector<uint8_t> shorter(const std::vector<uint8_t>& modulus) {
  std::vector<uint8_t> out(modulus.size(), 0);
  std::copy(modulus.begin(), modulus.end() - 1, out.begin() + 1);
  out.back() |= 1;
  return out;
}

// a pair value times f, where f = 1 mod one prime and -1 mod the other, so A B^e = f and not 1
std::vector<uint8_t> pair_defect(const CrtKey& key, const std::vector<uint8_t>& value, bool minus_mod_p) {
  BN_CTX* ctx = BN_CTX_new();
  BIGNUM* p = from_bytes(minus_mod_p ? key.p : key.q);
  BIGNUM* q = from_bytes(minus_mod_p ? key.q : key.p);
  BIGNUM* n = from_bytes(key.n);
  BIGNUM* f = BN_mod_inverse(nullptr, q, p, ctx);
  BN_lshift1(f, f);
  BN_mod_sub(f, p, f, p, ctx);
  BN_mul(f, f, q, ctx);
  BN_add_word(f, 1);
  BIGNUM* v = from_bytes(value);
  BN_mod_mul(v, v, f, n, ctx);
  std::vector<uint8_t> out = to_bytes(v, value.size());
  for (BIGNUM* x : {p, q, n, f, v}) BN_free(x);
  BN_CTX_free(ctx);
  return out;
}

// malformed inputs of one RSA key, the first and the last valid
std::vector<PrivateCase> crt_cases(Bench& b, const CrtKey& key, const std::vector<uint8_t>& good,
                                   const std::vector<uint8_t>& message) {
  unsigned cls = key.cls;
  size_t full = 64 * cls, half = 32 * cls;
  std::vector<uint8_t> even_n = key.n;
  even_n.back() &= 0xfe;
  std::vector<uint8_t> even_p = key.p;
  even_p.back() &= 0xfe;
  std::vector<uint8_t> other = crt_pair_random(b.rng(), key);
  return {
      {"valid reference", message, good, kOk},
      {"even N", message, with(good, layout::crt_n(cls), even_n), kBadModulus},
      {"N eight bits short", word_bytes(5, full), with(good, layout::crt_n(cls), shorter(key.n)), kBadModulus},
      {"c = N", key.n, good, kBadOperand},
      {"c all ones", std::vector<uint8_t>(full, 0xff), good, kBadOperand},
      {"e even", message, with(good, layout::crt_e(cls), exponent_bytes(65536)), kBadExponent},
      {"e = 1", message, with(good, layout::crt_e(cls), exponent_bytes(1)), kBadExponent},
      {"e = 2^17", message, with(good, layout::crt_e(cls), exponent_bytes(1u << 17)), kBadExponent},
      {"even N and c >= N", key.n, with(good, layout::crt_n(cls), even_n), kBadModulus},
      {"even p", message, with(good, layout::crt_p(cls), even_p), kCheckFailed},
      {"c >= N and even p", key.n, with(good, layout::crt_p(cls), even_p), kBadOperand},
      {"e = 2^17 and B_M = N", message,
       with(with(good, layout::crt_e(cls), exponent_bytes(1u << 17)), layout::crt_bm(cls), key.n), kBadExponent},
      {"d_p = p", message, with(good, layout::crt_dp(cls), key.p), kCheckFailed},
      {"d_p all ones", message, with(good, layout::crt_dp(cls), std::vector<uint8_t>(half, 0xff)), kCheckFailed},
      {"d_q = 0", message, with(good, layout::crt_dq(cls), word_bytes(0, half)), kCheckFailed},
      {"q_inv + 1", message, with(good, layout::crt_qinv(cls), add_word(key.qinv, 1)), kCheckFailed},
      {"A_M = 0", message, with(good, layout::crt_am(cls), word_bytes(0, full)), kCheckFailed},
      {"B_M = N", message, with(good, layout::crt_bm(cls), key.n), kCheckFailed},
      {"A_M = N", message, with(good, layout::crt_am(cls), key.n), kCheckFailed},
      {"A B^e != 1", message,
       with(good, layout::crt_bm(cls), std::vector<uint8_t>(other.begin() + full, other.end())), kCheckFailed},
      {"e other than the key's", message, with(good, layout::crt_e(cls), exponent_bytes(3)), kCheckFailed},
      {"A_M times -1 mod p", message,
       with(good, layout::crt_am(cls), pair_defect(key, slice_of(good, layout::crt_am(cls), full), true)),
       kCheckFailed},
      {"A_M times -1 mod q", message,
       with(good, layout::crt_am(cls), pair_defect(key, slice_of(good, layout::crt_am(cls), full), false)),
       kCheckFailed},
      {"B_M times -1 mod p", message,
       with(good, layout::crt_bm(cls), pair_defect(key, slice_of(good, layout::crt_bm(cls), full), true)),
       kCheckFailed},
      {"valid after the failures", message, good, kOk},
  };
}

std::vector<uint8_t> negated(const std::vector<uint8_t>& value, const std::vector<uint8_t>& modulus) {
  BIGNUM* v = from_bytes(value);
  BIGNUM* n = from_bytes(modulus);
  BN_sub(v, n, v);
  std::vector<uint8_t> out = to_bytes(v, value.size());
  BN_free(v);
  BN_free(n);
  return out;
}

std::vector<PrivateCase> dh_cases(Bench& b, const DhKey& key, const BIGNUM* r, const std::vector<uint8_t>& base) {
  unsigned cls = key.cls;
  size_t full = 64 * cls;
  std::vector<uint8_t> pair = dh_pair(key, r);
  std::vector<uint8_t> good = dh_block(key, pair);
  std::vector<uint8_t> even_p = key.prime;
  even_p.back() &= 0xfe;
  DhKey wide = key;
  wide.x = add_word(key.prime, 2);
  std::vector<uint8_t> other = dh_pair_random(b.rng(), key);
  std::vector<uint8_t> next = refreshed(pair, key.prime);
  return {
      {"valid reference", base, good, kOk},
      {"even P", base, with(good, layout::dh_p(cls), even_p), kBadModulus},
      {"P eight bits short", word_bytes(3, full), with(good, layout::dh_p(cls), shorter(key.prime)), kBadModulus},
      {"base = P", key.prime, good, kBadOperand},
      {"base = P + 1", add_word(key.prime, 1), good, kBadOperand},
      {"base all ones", std::vector<uint8_t>(full, 0xff), good, kBadOperand},
      {"base = P and r_M = 0", key.prime, with(good, layout::dh_rm(cls), word_bytes(0, full)), kBadOperand},
      // x above P with a pair that matches it, so only the range check can refuse it
      {"x = P + 2", base, dh_block(wide, dh_pair(wide, r)), kCheckFailed},
      {"r_M = 0", base, with(good, layout::dh_rm(cls), word_bytes(0, full)), kCheckFailed},
      {"s_M = P", base, with(good, layout::dh_sm(cls), key.prime), kCheckFailed},
      {"r^x s != 1", base,
       with(good, layout::dh_sm(cls), std::vector<uint8_t>(other.begin() + full, other.end())), kCheckFailed},
      {"s_M negated", base,
       with(good, layout::dh_sm(cls), negated(slice_of(good, layout::dh_sm(cls), full), key.prime)),
       kCheckFailed},
      // a pair cut short after its first burst: r^2 written, r^-x old
      {"half-updated pair", base,
       with(good, layout::dh_rm(cls), std::vector<uint8_t>(next.begin(), next.begin() + full)), kCheckFailed},
      {"refreshed pair", base, dh_block(key, next), kOk},
  };
}

BIGNUM* dh_blinding(Bench& b, const DhKey& key) {
  BIGNUM* prime = from_bytes(key.prime);
  BN_sub_word(prime, 2);
  BIGNUM* r = random_below(b.rng(), prime);
  BN_add_word(r, 2);
  BN_free(prime);
  return r;
}

// a result released where CHECK_FAILED was due: which prime it is right for, and whether gcd(s^e - c, N) splits N
void note_released(Bench& b, const CrtKey& key, const std::vector<uint8_t>& message, const std::vector<uint8_t>& seen,
                   const char* what) {
  BN_CTX* ctx = BN_CTX_new();
  BIGNUM* s = from_bytes(seen);
  BIGNUM* good = from_bytes(crt_expected(key, message));
  BIGNUM* n = from_bytes(key.n);
  bool right[2];
  const std::vector<uint8_t>* primes[2] = {&key.p, &key.q};
  for (int i = 0; i < 2; i++) {
    BIGNUM* prime = from_bytes(*primes[i]);
    BIGNUM* x = BN_new();
    BIGNUM* y = BN_new();
    BN_mod(x, s, prime, ctx);
    BN_mod(y, good, prime, ctx);
    right[i] = BN_cmp(x, y) == 0;
    for (BIGNUM* v : {prime, x, y}) BN_free(v);
  }
  BIGNUM* e = BN_new();
  BN_set_word(e, key.e);
  BIGNUM* g = BN_new();
  BN_mod_exp(g, s, e, n, ctx);
  BIGNUM* c = from_bytes(message);
  BN_mod_sub(g, g, c, n, ctx);
  BN_gcd(g, g, n, ctx);
  bool splits = !BN_is_one(g) && BN_cmp(g, n) != 0;
  b.info("%s: released result %s mod p, %s mod q, gcd(s^e - c, N) %s", what, right[0] ? "right" : "wrong",
         right[1] ? "right" : "wrong", splits ? "is a prime factor of N" : "does not split N");
  for (BIGNUM* v : {s, good, n, e, g, c}) BN_free(v);
  BN_CTX_free(ctx);
}

// public checks give their code, secret checks CHECK_FAILED, all with the span of a valid job
void crt_malformed(Bench& b, bool full) {
  begin(b);
  for (unsigned cls : {1u, 2u}) {
    CrtKey key = make_crt_key(b.rng(), cls);
    std::vector<uint8_t> good = crt_block(key, crt_pair_random(b.rng(), key));
    std::set<uint64_t> spans;
    // class 2 runs the first case of each code, crt-malformed-full every case
    std::set<uint8_t> codes;
    for (const PrivateCase& c : crt_cases(b, key, good, random_below_bytes(b, key.n))) {
      if (!codes.insert(c.code).second && cls == 2 && !full) continue;
      PrivateJob job = place_private(b, 0, kOpRsaPrivateCrt, cls, c.input, c.block);
      run(b, 0, 1, private_timeout(cls, 1));
      expect_outcome(b, job, c.code, c.code == kOk ? crt_expected(key, c.input) : std::vector<uint8_t>(),
                     pair_of(c.block, layout::crt_am(cls), cls), key.n, c.what);
      if (job.job->code == kOk && c.code != kOk) note_released(b, key, c.input, b.get(job.dst, 64 * cls), c.what);
      spans.insert(job.job->span);
    }
    b.check(spans.size() == 1, "class %u: malformed inputs give %zu different spans", cls, spans.size());
  }
  final_checks(b);
}

void dh_malformed(Bench& b, bool full) {
  begin(b);
  for (unsigned cls : {1u, 2u}) {
    DhKey key = make_dh_key(b.rng(), cls);
    if (!b.check(!key.prime.empty(), "class %u: no prime in dv/tests/cases/dh_primes.txt", cls)) continue;
    BIGNUM* r = dh_blinding(b, key);
    std::set<uint64_t> spans;
    // class 2 runs the first case of each code, dh-malformed-full every case
    std::set<uint8_t> codes;
    for (const PrivateCase& c : dh_cases(b, key, r, random_below_bytes(b, key.prime))) {
      if (!codes.insert(c.code).second && cls == 2 && !full) continue;
      PrivateJob job = place_private(b, 0, kOpDhModexp, cls, c.input, c.block);
      run(b, 0, 1, private_timeout(cls, 1));
      // the refused wide x runs with another P-sized key, its pair is still compared bytewise
      expect_outcome(b, job, c.code, c.code == kOk ? dh_expected(key, c.input) : std::vector<uint8_t>(),
                     pair_of(c.block, layout::dh_rm(cls), cls), key.prime, c.what);
      if (job.job->code == kOk && c.code != kOk) {
        std::vector<uint8_t> seen = b.get(job.dst, 64 * cls), right = dh_expected(key, c.input);
        b.info("%s: released result %s", c.what,
               seen == right ? "is g^x mod P" : seen == negated(right, key.prime) ? "is -g^x mod P" : "is neither g^x nor -g^x");
      }
      spans.insert(job.job->span);
    }
    b.check(spans.size() == 1, "class %u: malformed DH inputs give %zu different spans", cls, spans.size());
    BN_free(r);
  }
  final_checks(b);
}

// the model alone against OpenSSL: results, refreshed pairs, codes, decode and the fill and drain terms
void private_model(Bench& b) {
  for (unsigned cls = 1; cls <= 8; cls++) {
    CrtKey key = make_crt_key(b.rng(), cls);
    std::vector<uint8_t> pair = crt_pair_random(b.rng(), key);
    std::vector<uint8_t> message = random_below_bytes(b, key.n);
    PrivateResult crt = Model::rsa_private_crt(cls, message, crt_block(key, pair));
    b.check(crt.code == kOk && crt.result == crt_expected(key, message), "class %u: CRT result or code %s", cls,
            code_name(crt.code));
    b.check(crt.pair == refreshed(pair, key.n), "class %u: refreshed RSA pair", cls);
    b.check(crt.secrets.size() >= 14, "class %u: %zu RSA secrets listed", cls, crt.secrets.size());
    b.check(timing::private_fill(kOpRsaPrivateCrt, cls) == 170 + 52 * cls &&
                timing::private_drain(kOpRsaPrivateCrt, cls) == 96 + 24 * cls,
            "class %u: RSA_PRIVATE_CRT fill or drain", cls);
    b.check(timing::private_fill(kOpDhModexp, cls) == 168 + 40 * cls &&
                timing::private_drain(kOpDhModexp, cls) == 96 + 24 * cls,
            "class %u: DH_MODEXP fill or drain", cls);

    DhKey dh = make_dh_key(b.rng(), cls);
    if (!b.check(!dh.prime.empty(), "class %u: no prime in dv/tests/cases/dh_primes.txt", cls)) continue;
    std::vector<uint8_t> dh_old = dh_pair_random(b.rng(), dh);
    std::vector<uint8_t> base = random_below_bytes(b, dh.prime);
    PrivateResult y = Model::dh_modexp(cls, base, dh_block(dh, dh_old));
    b.check(y.code == kOk && y.result == dh_expected(dh, base), "class %u: DH result or code %s", cls,
            code_name(y.code));
    b.check(y.pair == refreshed(dh_old, dh.prime), "class %u: refreshed DH pair", cls);
  }

  for (unsigned cls : {1u, 2u}) {
    CrtKey key = make_crt_key(b.rng(), cls);
    std::vector<uint8_t> good = crt_block(key, crt_pair_random(b.rng(), key));
    for (const PrivateCase& c : crt_cases(b, key, good, random_below_bytes(b, key.n))) {
      PrivateResult out = Model::rsa_private_crt(cls, c.input, c.block);
      b.check(out.code == c.code, "class %u RSA %s: model gives %s", cls, c.what, code_name(out.code));
    }
    DhKey dh = make_dh_key(b.rng(), cls);
    if (dh.prime.empty()) continue;
    BIGNUM* r = dh_blinding(b, dh);
    for (const PrivateCase& c : dh_cases(b, dh, r, random_below_bytes(b, dh.prime))) {
      PrivateResult out = Model::dh_modexp(cls, c.input, c.block);
      b.check(out.code == c.code, "class %u DH %s: model gives %s", cls, c.what, code_name(out.code));
    }
    BN_free(r);
  }

  // decode of the private opcodes, the key block judged whole
  Model model;
  model.support(kOpRsaPrivateCrt);
  model.support(kOpDhModexp);
  Window window{0x10000, 0x20000};
  Descriptor d;
  d.opcode = kOpRsaPrivateCrt;
  d.cls = 2;
  d.flags = kFlagKeyInline;
  d.src0 = 0x10000;
  d.dst = 0x10100;
  d.keyptr = window.limit - layout::crt_block(2);
  d.src1 = 3;
  d.src2 = 5;
  d.slot = 12;
  b.check(model.decode(d, window) == kOk, "key block ending at the limit");
  d.keyptr += 16;
  b.check(model.decode(d, window) == kBadPointer, "key block 16 bytes over the limit");
  d.keyptr = 0x10208;
  b.check(model.decode(d, window) == kBadPointer, "misaligned KEYPTR");
  d.flags = 0;
  b.check(model.decode(d, window) == kBadFlags, "slot 12 with the key from a slot");
  d.slot = 7;
  b.check(model.decode(d, window) == kOk, "KEYPTR unused with the key from slot 7");
  d.opcode = kOpDhModexp;
  d.keyptr = window.limit - layout::dh_block(2);
  d.slot = 12;
  b.check(model.decode(d, window) == kBadFlags, "DH without KEY_INLINE");
  d.flags = kFlagKeyInline;
  b.check(model.decode(d, window) == kOk, "DH key block ending at the limit, SLOT ignored");
  d.keyptr += 16;
  b.check(model.decode(d, window) == kBadPointer, "DH key block over the limit");
  d.keyptr = uint64_t(1) << 48;
  b.check(model.decode(d, window) == kBadPointer, "DH KEYPTR at 2^48");
  Model public_only;
  public_only.supported = {kOpRsaPublic};
  b.check(public_only.decode(Descriptor{kOpDhModexp, 2, kFlagKeyInline, 0, 0, 0x10000, 0x10000, 0, 0, 0x10100},
                             window) == kUnsupported,
          "DH_MODEXP unsupported by a model without it");

  // slot keys: an empty slot, a slot of another class, a loaded slot whose pair is refreshed
  SparseMemory memory;
  CrtKey key = make_crt_key(b.rng(), 1);
  std::vector<uint8_t> pair = crt_pair_random(b.rng(), key);
  std::vector<uint8_t> message = random_below_bytes(b, key.n);
  Descriptor slot_desc{kOpRsaPrivateCrt, 1, 0, 3, 0x1234, 0, 0x10400, 0, 0, 0x10500};
  uint8_t raw[kDescBytes];
  slot_desc.pack(raw);
  memory.write(0x10000, raw, kDescBytes);
  memory.write(0x10400, message);
  JobPrediction empty = model.predict(0x10000, window, memory, BusFaults());
  b.check(empty.code == kKeySlot && !empty.early && !empty.pair_present,
          "empty slot: %s, early %d, pair area %d", code_name(empty.code), empty.early, empty.pair_present);
  SlotKey& slot = model.slots[3];
  slot = SlotKey{true, 1, 2, key.p, key.q, key.dp, key.dq, key.qinv, key.n, exponent_bytes(key.e),
                 std::vector<uint8_t>(pair.begin(), pair.begin() + 64), std::vector<uint8_t>(pair.begin() + 64, pair.end())};
  b.check(model.predict(0x10000, window, memory, BusFaults()).code == kKeySlot, "slot of class 2 for a class 1 job");
  slot.cls = 1;
  JobPrediction loaded = model.predict(0x10000, window, memory, BusFaults());
  std::vector<uint8_t> next = refreshed(pair, key.n);
  b.check(loaded.code == kOk && loaded.dst_data == crt_expected(key, message), "slot key: %s",
          code_name(loaded.code));
  b.check(loaded.span == empty.span, "slot-key span %llu differs from the empty slot's %llu",
          (unsigned long long)loaded.span, (unsigned long long)empty.span);
  b.check(slot.am == std::vector<uint8_t>(next.begin(), next.begin() + 64) &&
              slot.bm == std::vector<uint8_t>(next.begin() + 64, next.end()),
          "slot pair not refreshed");
}

// early errors of the private opcodes against the design, and key blocks that just fit
void private_decode(Bench& b) {
  begin(b);
  const RingSetup& ring = b.ring(0).setup;
  Window window{ring.win_base, ring.win_limit};
  unsigned cls = 2;
  CrtKey key = make_crt_key(b.rng(), cls);
  std::vector<uint8_t> block = crt_block(key, crt_pair_random(b.rng(), key));
  std::vector<uint8_t> message = random_below_bytes(b, key.n);
  PrivateJob valid = place_private(b, 0, kOpRsaPrivateCrt, cls, message, block);
  run(b, 0, 1, private_timeout(cls, 1));
  Descriptor base = valid.job->desc;

  struct Case {
    const char* what;
    Descriptor desc;
  };
  std::vector<Case> cases;
  auto add = [&](const char* what, const std::function<void(Descriptor&)>& change) {
    Descriptor d = base;
    change(d);
    cases.push_back({what, d});
  };
  add("key block over the limit", [&](Descriptor& d) { d.keyptr = ring.win_limit - layout::crt_block(cls) + 16; });
  add("key block below the base", [&](Descriptor& d) { d.keyptr = ring.win_base - 16; });
  add("KEYPTR misaligned", [](Descriptor& d) { d.keyptr += 8; });
  add("KEYPTR above 2^48", [](Descriptor& d) { d.keyptr |= uint64_t(1) << 48; });
  add("reserved flag", [](Descriptor& d) { d.flags |= 0x10; });
  add("slot 8 from a slot", [](Descriptor& d) {
    d.flags = 0;
    d.slot = 8;
  });
  add("class 9", [](Descriptor& d) { d.cls = 9; });
  add("class 0", [](Descriptor& d) { d.cls = 0; });
  add("DST over the limit", [&](Descriptor& d) { d.dst = ring.win_limit - 64 * cls + 16; });
  add("DH key block over the limit", [&](Descriptor& d) {
    d.opcode = kOpDhModexp;
    d.keyptr = ring.win_limit - layout::dh_block(cls) + 16;
  });
  add("DH KEYPTR misaligned", [](Descriptor& d) {
    d.opcode = kOpDhModexp;
    d.keyptr += 4;
  });
  add("DH class 9", [](Descriptor& d) {
    d.opcode = kOpDhModexp;
    d.cls = 9;
  });
  add("DH reserved flag", [](Descriptor& d) {
    d.opcode = kOpDhModexp;
    d.flags = 0x80 | kFlagKeyInline;
  });
  add("DH without KEY_INLINE", [](Descriptor& d) {
    d.opcode = kOpDhModexp;
    d.flags = kFlagIrq;
  });
  add("DH without KEY_INLINE, key block over the limit", [&](Descriptor& d) {
    d.opcode = kOpDhModexp;
    d.flags = 0;
    d.keyptr = ring.win_limit - layout::dh_block(cls) + 16;
  });
  for (auto& c : cases) {
    Job* job = b.place(0, c.desc);
    run(b, 0, 1, 20000);
    uint8_t expected = b.model.decode(c.desc, window);
    b.check(job->done && job->code == expected && expected != kOk, "%s: code %s, model %s", c.what,
            code_name(job->code), code_name(expected));
    b.check(job->span == kDecFailSpan, "%s: span %llu, expected %llu", c.what, (unsigned long long)job->span,
            (unsigned long long)kDecFailSpan);
  }

  // key blocks ending exactly at the window limit, unused pointers and SLOT ignored
  uint64_t edge = ring.win_limit - layout::crt_block(cls);
  PrivateJob fits = place_private_at(b, 0, kOpRsaPrivateCrt, cls, valid.src0, edge, b.alloc(0, 64 * cls), {},
                                     crt_block(key, crt_pair_random(b.rng(), key)));
  fits.job->desc.slot = 200;
  uint8_t bytes[kDescBytes];
  fits.job->desc.pack(bytes);
  b.put(fits.job->desc_addr, std::vector<uint8_t>(bytes, bytes + kCplOffset));
  run(b, 0, 1, private_timeout(cls, 1));
  b.check(fits.job->done && fits.job->code == kOk, "key block at the window limit with SLOT 200: %s",
          code_name(fits.job->code));

  DhKey dh = make_dh_key(b.rng(), cls);
  if (b.check(!dh.prime.empty(), "no class %u DH prime", cls)) {
    PrivateJob dh_fits = place_private_at(b, 0, kOpDhModexp, cls, b.alloc(0, 64 * cls),
                                          ring.win_limit - layout::dh_block(cls) - 0x1000, b.alloc(0, 64 * cls),
                                          random_below_bytes(b, dh.prime), dh_block(dh, dh_pair_random(b.rng(), dh)));
    run(b, 0, 1, private_timeout(cls, 1));
    b.check(dh_fits.job->done && dh_fits.job->code == kOk, "DH with unused SRC1 and SRC2: %s",
            code_name(dh_fits.job->code));
  }
  final_checks(b);
}

// a read error on the message, the key or the pair fails the job, keeps the old pair, and a retry succeeds
void private_retry(Bench& b) {
  begin(b);
  b.set_irq_enable(0, reg::kIrqDone | reg::kIrqError);
  AxiMemory& mem = b.memory();
  unsigned cls = 2;
  CrtKey key = make_crt_key(b.rng(), cls);
  std::vector<uint8_t> pair = crt_pair_random(b.rng(), key);
  std::vector<uint8_t> block = crt_block(key, pair);
  struct Fault {
    const char* what;
    bool on_message;
    uint64_t offset;
    uint8_t resp;
  };
  const Fault faults[] = {{"SLVERR mid-message", true, 32, kRespSlvErr},
                          {"SLVERR on d_q", false, layout::crt_dq(cls) + 16, kRespSlvErr},
                          {"DECERR on q_inv", false, layout::crt_qinv(cls), kRespDecErr},
                          {"SLVERR on B_M", false, layout::crt_bm(cls) + 48, kRespSlvErr},
                          {"SLVERR on A_M", false, layout::crt_am(cls), kRespSlvErr}};
  uint64_t keyptr = 0;
  for (const Fault& fault : faults) {
    std::vector<uint8_t> message = random_below_bytes(b, key.n);
    PrivateJob failed = keyptr ? place_private_at(b, 0, kOpRsaPrivateCrt, cls, b.alloc(0, 64 * cls), keyptr,
                                                  b.alloc(0, 64 * cls), message, {}, kFlagKeyInline | kFlagIrq)
                               : place_private(b, 0, kOpRsaPrivateCrt, cls, message, block, kFlagKeyInline | kFlagIrq);
    keyptr = failed.keyptr;
    uint64_t addr = fault.on_message ? failed.src0 + fault.offset : keyptr + fault.offset;
    mem.faults.read[addr] = fault.resp;
    run(b, 0, 1, private_timeout(cls, 1));
    mem.faults.read.erase(addr);
    expect_outcome(b, failed, kReadBus, {}, pair, key.n, fault.what);

    PrivateJob retry = place_private_at(b, 0, kOpRsaPrivateCrt, cls, failed.src0, keyptr, failed.dst, {}, {},
                                        kFlagKeyInline | kFlagIrq);
    run(b, 0, 1, private_timeout(cls, 1));
    char what[80];
    snprintf(what, sizeof what, "retry after %s", fault.what);
    expect_outcome(b, retry, kOk, crt_expected(key, message), pair, key.n, what);
    if (retry.job->code == kOk) pair = refreshed(pair, key.n);
  }

  // a failed result write: the pair area still gets no strobes
  {
    std::vector<uint8_t> message = random_below_bytes(b, key.n);
    PrivateJob failed = place_private_at(b, 0, kOpRsaPrivateCrt, cls, b.alloc(0, 64 * cls), keyptr,
                                         b.alloc(0, 64 * cls), message, {}, kFlagKeyInline | kFlagIrq);
    uint64_t addr = failed.dst + 64 * cls - 16;
    mem.faults.write[addr] = kRespSlvErr;
    run(b, 0, 1, private_timeout(cls, 1));
    mem.faults.write.erase(addr);
    expect_outcome(b, failed, kWriteBus, {}, pair, key.n, "SLVERR on the last result beat");
    PrivateJob retry = place_private_at(b, 0, kOpRsaPrivateCrt, cls, failed.src0, keyptr, failed.dst, {}, {});
    run(b, 0, 1, private_timeout(cls, 1));
    expect_outcome(b, retry, kOk, crt_expected(key, message), pair, key.n, "retry after WRITE_BUS");
  }

  DhKey dh = make_dh_key(b.rng(), 1);
  if (b.check(!dh.prime.empty(), "no class 1 DH prime")) {
    std::vector<uint8_t> dh_old = dh_pair_random(b.rng(), dh);
    std::vector<uint8_t> base = random_below_bytes(b, dh.prime);
    PrivateJob failed = place_private(b, 0, kOpDhModexp, 1, base, dh_block(dh, dh_old));
    uint64_t addr = failed.keyptr + layout::dh_sm(1) + 16;
    mem.faults.read[addr] = kRespDecErr;
    run(b, 0, 1, private_timeout(1, 1));
    mem.faults.read.erase(addr);
    expect_outcome(b, failed, kReadBus, {}, dh_old, dh.prime, "DH DECERR on s_M");
    PrivateJob retry =
        place_private_at(b, 0, kOpDhModexp, 1, failed.src0, failed.keyptr, failed.dst, {}, {}, kFlagKeyInline);
    run(b, 0, 1, private_timeout(1, 1));
    expect_outcome(b, retry, kOk, dh_expected(dh, base), dh_old, dh.prime, "DH retry");
  }
  final_checks(b);
}

// a pair area cut short by a write error on its last burst is half refreshed, and the next job on it fails its
// pair check
void private_pair_cut(Bench& b) {
  begin(b);
  b.set_irq_enable(0, reg::kIrqDone | reg::kIrqError);
  AxiMemory& mem = b.memory();
  unsigned cls = 3;
  CrtKey key = make_crt_key(b.rng(), cls);
  std::vector<uint8_t> pair = crt_pair_random(b.rng(), key);
  std::vector<uint8_t> message = random_below_bytes(b, key.n);
  PrivateJob cut = place_private(b, 0, kOpRsaPrivateCrt, cls, message, crt_block(key, pair), kFlagKeyInline | kFlagIrq);
  uint64_t addr = cut.pair.end() - kBeatBytes;
  mem.faults.write[addr] = kRespSlvErr;
  run(b, 0, 1, private_timeout(cls, 1));
  mem.faults.write.erase(addr);
  b.check(cut.job->done && cut.job->code == kWriteBus, "SLVERR on the last pair beat posted %s, expected WRITE_BUS",
          cut.job->done ? code_name(cut.job->code) : "nothing");
  std::vector<uint8_t> half = b.get(cut.pair.addr, cut.pair.bytes);
  std::vector<uint8_t> fresh = refreshed(pair, key.n);
  b.check(half != pair && half != fresh && std::equal(half.begin(), half.begin() + kBeatBytes, fresh.begin()),
          "pair area after the cut is not half refreshed");

  PrivateJob next = place_private_at(b, 0, kOpRsaPrivateCrt, cls, b.alloc(0, 64 * cls), cut.keyptr,
                                     b.alloc(0, 64 * cls), random_below_bytes(b, key.n), {}, kFlagKeyInline | kFlagIrq);
  run(b, 0, 1, private_timeout(cls, 1));
  expect_outcome(b, next, kCheckFailed, {}, half, key.n, "job on a half refreshed pair");
  final_checks(b);
}

// a starved DRBG fails the job with ENTROPY_STALL and zeros, the pair stays, and a retry succeeds
void private_entropy(Bench& b) {
  begin(b);
  b.check_spans = false;
  b.model.entropy_code = kEntropyStall;
  CrtKey key = make_crt_key(b.rng(), 1);
  std::vector<uint8_t> pair = crt_pair_random(b.rng(), key);
  std::vector<uint8_t> message = random_below_bytes(b, key.n);
  PrivateJob starved = place_private(b, 0, kOpRsaPrivateCrt, 1, message, crt_block(key, pair));
  run(b, 0, 1, private_timeout(1, 1) + 4 * kEntropyStallBound);
  expect_outcome(b, starved, kEntropyStall, {}, pair, key.n, "starved RSA_PRIVATE_CRT");
  b.info("starved RSA_PRIVATE_CRT class 1: span %llu", (unsigned long long)starved.job->span);

  DhKey dh = make_dh_key(b.rng(), 1);
  std::vector<uint8_t> dh_old;
  PrivateJob dh_starved;
  if (b.check(!dh.prime.empty(), "no class 1 DH prime")) {
    dh_old = dh_pair_random(b.rng(), dh);
    dh_starved = place_private(b, 0, kOpDhModexp, 1, random_below_bytes(b, dh.prime), dh_block(dh, dh_old));
    run(b, 0, 1, private_timeout(1, 1) + 4 * kEntropyStallBound);
    expect_outcome(b, dh_starved, kEntropyStall, {}, dh_old, dh.prime, "starved DH_MODEXP");
  }

  RsaJob public_job = place_rsa(b, 0, 1, random_rsa(b.rng(), 1));
  run(b, 0, 1, rsa_timeout(1, 1));
  b.check(public_job.job->code == kOk, "RSA_PUBLIC with a starved DRBG posted %s", code_name(public_job.job->code));

  b.entropy().stall = 0;
  b.model.entropy_code = kOk;
  b.check_spans = true;
  b.tick(200);
  PrivateJob retry = place_private_at(b, 0, kOpRsaPrivateCrt, 1, starved.src0, starved.keyptr, starved.dst, {}, {});
  run(b, 0, 1, private_timeout(1, 1));
  expect_outcome(b, retry, kOk, crt_expected(key, message), pair, key.n, "retry after ENTROPY_STALL");
  if (dh_starved.job) {
    PrivateJob dh_retry =
        place_private_at(b, 0, kOpDhModexp, 1, dh_starved.src0, dh_starved.keyptr, dh_starved.dst, {}, {});
    run(b, 0, 1, private_timeout(1, 1));
    expect_outcome(b, dh_retry, kOk, dh_expected(dh, b.get(dh_starved.src0, 64)), dh_old, dh.prime,
                   "DH retry after ENTROPY_STALL");
  }
  final_checks(b);
}

// two equal consecutive DRBG words while a job waits for its words fail it with ENTROPY_FAIL and zeros, the
// pair stays, and a retry succeeds
void private_entropy_fail(Bench& b) {
  begin(b);
  b.check_spans = false;

  // the DRBG stays silent between the words sent here, and the last one sent may come again
  auto send = [&b](unsigned count, bool keep_last) {
    size_t before = b.entropy().delivered.size();
    b.entropy().stall = 0;
    for (unsigned i = 0; i < count; i++) {
      b.entropy().repeat = keep_last && i + 1 == count ? 1.0 : 0;
      b.wait_until([&] { return b.entropy().delivered.size() > before + i; }, 200);
    }
    b.entropy().stall = 1.0;
    b.entropy().repeat = 0;
    return b.check(b.entropy().delivered.size() == before + count, "the DRBG sent %zu of %u words",
                   b.entropy().delivered.size() - before, count);
  };
  // the job's words are reserved at T_FILL, and it waits half the stall bound for them
  auto start_waiting = [&b](const PrivateJob& job, uint8_t opcode) {
    b.doorbell(0, 1);
    b.wait_until([&] { return job.job->fetched; }, 2000);
    uint64_t moment = job.job->t0 + timing::private_fill(opcode, job.cls) + kEntropyStallBound / 2;
    b.check(moment > b.cycle(), "the job was fetched after its reservation");
    if (moment > b.cycle()) b.tick(unsigned(moment - b.cycle()));
    b.check(!job.job->done, "the job ended before the DRBG sent a word");
  };
  const std::vector<uint64_t>& words = b.entropy().delivered;

  CrtKey key = make_crt_key(b.rng(), 1);
  std::vector<uint8_t> pair = crt_pair_random(b.rng(), key);
  std::vector<uint8_t> message = random_below_bytes(b, key.n);
  b.model.entropy_code = kEntropyFail;
  PrivateJob failed = place_private(b, 0, kOpRsaPrivateCrt, 1, message, crt_block(key, pair));
  start_waiting(failed, kOpRsaPrivateCrt);
  if (send(1, true) && send(1, false))
    b.check(words[words.size() - 2] == words.back(), "the DRBG did not repeat its word");
  b.wait_jobs(private_timeout(1, 1));
  expect_outcome(b, failed, kEntropyFail, {}, pair, key.n, "RSA_PRIVATE_CRT fed two equal words");

  b.model.entropy_code = kOk;
  PrivateJob retry = place_private_at(b, 0, kOpRsaPrivateCrt, 1, failed.src0, failed.keyptr, failed.dst, {}, {});
  start_waiting(retry, kOpRsaPrivateCrt);
  send(2, true);
  b.wait_jobs(private_timeout(1, 1));
  expect_outcome(b, retry, kOk, crt_expected(key, message), pair, key.n, "retry after ENTROPY_FAIL");

  DhKey dh = make_dh_key(b.rng(), 1);
  if (b.check(!dh.prime.empty(), "no class 1 DH prime")) {
    std::vector<uint8_t> dh_old = dh_pair_random(b.rng(), dh);
    std::vector<uint8_t> base = random_below_bytes(b, dh.prime);
    // DH_MODEXP takes one word, so the word equal to its first is the last word of the retry before it
    b.model.entropy_code = kEntropyFail;
    PrivateJob dh_failed = place_private(b, 0, kOpDhModexp, 1, base, dh_block(dh, dh_old));
    start_waiting(dh_failed, kOpDhModexp);
    if (send(1, false)) b.check(words[words.size() - 2] == words.back(), "the DRBG did not repeat its word");
    b.wait_jobs(private_timeout(1, 1));
    expect_outcome(b, dh_failed, kEntropyFail, {}, dh_old, dh.prime, "DH_MODEXP fed the word before again");

    b.model.entropy_code = kOk;
    b.entropy().stall = 0;
    b.check_spans = true;
    PrivateJob dh_retry =
        place_private_at(b, 0, kOpDhModexp, 1, dh_failed.src0, dh_failed.keyptr, dh_failed.dst, {}, {});
    run(b, 0, 1, private_timeout(1, 1));
    expect_outcome(b, dh_retry, kOk, dh_expected(dh, base), dh_old, dh.prime, "DH retry after ENTROPY_FAIL");
  }
  b.check(b.entropy_buffer().flushes() == 2, "the entropy buffer was flushed %llu times, two expected",
          (unsigned long long)b.entropy_buffer().flushes());
  final_checks(b);
}

// ring abort, engine abort and reset while a private job runs its sequencer
void private_aborts(Bench& b) {
  unsigned cls = 2;
  CrtKey key = make_crt_key(b.rng(), cls);
  std::vector<uint8_t> pair = crt_pair_random(b.rng(), key);
  DhKey dh = make_dh_key(b.rng(), 1);
  b.check(!dh.prime.empty(), "no class 1 DH prime");
  uint64_t into_sequencer = timing::private_fill(kOpRsaPrivateCrt, cls) + 3000;

  // ring abort of a running and a queued job, the other ring untouched
  begin(b, 2);
  std::vector<uint8_t> message = random_below_bytes(b, key.n);
  PrivateJob running = place_private(b, 0, kOpRsaPrivateCrt, cls, message, crt_block(key, pair));
  PrivateJob queued = place_private_at(b, 0, kOpRsaPrivateCrt, cls, b.alloc(0, 64 * cls), running.keyptr,
                                       b.alloc(0, 64 * cls), random_below_bytes(b, key.n), {});
  std::vector<uint8_t> dh_pair_old = dh_pair_random(b.rng(), dh);
  std::vector<uint8_t> base = random_below_bytes(b, dh.prime);
  PrivateJob neighbour = place_private(b, 1, kOpDhModexp, 1, base, dh_block(dh, dh_pair_old));
  std::vector<uint8_t> stale = b.get(queued.dst, 64 * cls);
  b.doorbell(0, 2);
  b.doorbell(1, 1);
  b.wait_until([&] { return running.job->fetched; }, 2000);
  b.tick(into_sequencer);
  b.check(!running.job->done, "ring abort: the job ended before the abort");
  b.abort_ring(0);
  bool done = b.wait_until([&] { return b.read(reg::ring(0, reg::kRingCtrl)) == 0; }, private_timeout(cls, 3));
  b.check(done, "ring abort did not complete");
  b.ring(0).aborting = false;
  b.ring(0).enabled = false;
  b.wait_jobs(private_timeout(cls, 3));
  expect_outcome(b, running, kAborted, {}, pair, key.n, "ring abort of a running job");
  b.check(queued.job->done && queued.job->code == kAborted, "queued job posted %s", code_name(queued.job->code));
  // a prefetched job may have started its fill, and then it writes zeros
  std::vector<uint8_t> queued_dst = b.get(queued.dst, 64 * cls);
  b.check(queued_dst == stale || queued_dst == std::vector<uint8_t>(64 * cls, 0),
          "aborted queued job left its destination neither untouched nor zeroed");
  expect_outcome(b, neighbour, kOk, dh_expected(dh, base), dh_pair_old, dh.prime, "ring 1 DH during the abort");
  b.check(b.enable_ring(0) == kRespOkay, "ring 0 enable after the abort");
  PrivateJob again = place_private_at(b, 0, kOpRsaPrivateCrt, cls, running.src0, running.keyptr, running.dst, {}, {});
  run(b, 0, 1, private_timeout(cls, 1));
  expect_outcome(b, again, kOk, crt_expected(key, message), pair, key.n, "retry after the ring abort");
  if (again.job->code == kOk) pair = refreshed(pair, key.n);
  final_checks(b);

  // engine abort in the sequencer: no record, no write, the job runs again from its descriptor
  begin(b, 1);
  message = random_below_bytes(b, key.n);
  PrivateJob flying = place_private(b, 0, kOpRsaPrivateCrt, cls, message, crt_block(key, pair));
  stale = b.get(flying.dst, 64 * cls);
  b.doorbell(0, 1);
  b.wait_until([&] { return flying.job->fetched; }, 2000);
  b.tick(into_sequencer);
  b.check(!flying.job->done, "engine abort: the job ended before the abort");
  b.engine_abort();
  bool idle = b.wait_until(
      [&] {
        uint32_t status = b.read(reg::kStatus);
        return !(status & reg::kStatusAborting) && (status & reg::kStatusDmaIdle);
      },
      private_timeout(cls, 1));
  b.check(idle, "ABORTING did not clear with DMA_IDLE set");
  b.check(b.ring(0).tail == 0, "a record was posted after the engine abort");
  b.check(b.get(flying.pair.addr, flying.pair.bytes) == pair, "engine abort changed the pair area");
  b.check(b.get(flying.dst, 64 * cls) == stale, "engine abort in the sequencer wrote the destination");
  b.engine_abort_settled();
  b.check(b.enable_ring(0) == kRespOkay, "ring 0 enable after the engine abort");
  b.wait_jobs(private_timeout(cls, 1));
  expect_outcome(b, flying, kOk, crt_expected(key, message), pair, key.n, "second run after the engine abort");
  if (flying.job->code == kOk) pair = refreshed(pair, key.n);
  final_checks(b);

  // reset in the sequencer, a register read in the first cycle after it, then the same key again
  for (uint8_t opcode : {kOpRsaPrivateCrt, kOpDhModexp}) {
    begin(b, 1);
    bool rsa = opcode == kOpRsaPrivateCrt;
    unsigned job_cls = rsa ? cls : 1;
    std::vector<uint8_t> input = rsa ? random_below_bytes(b, key.n) : random_below_bytes(b, dh.prime);
    std::vector<uint8_t> old = rsa ? pair : dh_pair_old;
    PrivateJob cut = place_private(b, 0, opcode, job_cls, input, rsa ? crt_block(key, old) : dh_block(dh, old));
    b.doorbell(0, 1);
    b.wait_until([&] { return cut.job->fetched; }, 2000);
    b.tick(timing::private_fill(opcode, job_cls) + 2000);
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
    b.check(b.axil().read_resp == kRespOkay && b.axil().read_data == reg::kIdValue, "ID after reset 0x%08x",
            b.axil().read_data);
    b.expect_read(reg::ring(0, reg::kTail), 0, "TAIL after reset");
    b.wait_zeroized();
    b.check(b.memory().reads_outstanding() == 0 && b.memory().writes_outstanding() == 0, "bursts survived reset");
    b.check(b.get(cut.pair.addr, cut.pair.bytes) == old, "reset in the sequencer changed the pair area");
    b.configure_ring(0, standard_ring(0));
    b.check(b.enable_ring(0) == kRespOkay, "ring 0 enable after reset");
    // the ring setup starts the allocator afresh, so the job reuses the addresses of the one cut short
    PrivateJob after = place_private_at(b, 0, opcode, job_cls, cut.src0, cut.keyptr, cut.dst, input, {});
    run(b, 0, 1, private_timeout(job_cls, 1));
    expect_outcome(b, after, kOk, rsa ? crt_expected(key, input) : dh_expected(dh, input), old,
                   rsa ? key.n : dh.prime, "job after reset");
    if (after.job->code == kOk) (rsa ? pair : dh_pair_old) = refreshed(old, rsa ? key.n : dh.prime);
    final_checks(b);
  }
}

// private jobs on two rings with register reads throughout; every write beat and read is scanned
void private_scan(Bench& b) {
  b.entropy().stall = 0.2;
  begin(b, 2);
  uint64_t beats = b.memory().write_beats();
  std::vector<PrivateJob> jobs;
  std::vector<std::vector<uint8_t>> expected, pairs, moduli;
  for (unsigned i = 0; i < 6; i++) {
    unsigned r = i % 2, cls = 1 + i % 2;
    if (i % 3 == 2) {
      DhKey dh = make_dh_key(b.rng(), cls);
      if (!b.check(!dh.prime.empty(), "no class %u DH prime", cls)) continue;
      std::vector<uint8_t> pair = dh_pair_random(b.rng(), dh);
      std::vector<uint8_t> base = random_below_bytes(b, dh.prime);
      jobs.push_back(place_private(b, r, kOpDhModexp, cls, base, dh_block(dh, pair), kFlagKeyInline | kFlagIrq));
      expected.push_back(dh_expected(dh, base));
      pairs.push_back(pair);
      moduli.push_back(dh.prime);
    } else {
      CrtKey key = make_crt_key(b.rng(), cls);
      std::vector<uint8_t> pair = crt_pair_random(b.rng(), key);
      std::vector<uint8_t> message = random_below_bytes(b, key.n);
      jobs.push_back(
          place_private(b, r, kOpRsaPrivateCrt, cls, message, crt_block(key, pair), kFlagKeyInline | kFlagIrq));
      expected.push_back(crt_expected(key, message));
      pairs.push_back(pair);
      moduli.push_back(key.n);
    }
  }
  b.doorbell(0, 3);
  b.doorbell(1, 3);
  size_t most = 0;
  unsigned reads = 0;
  const uint16_t polled[] = {reg::kStatus, reg::ring(0, reg::kRingStatus), reg::ring(1, reg::kTail), reg::kAlarm,
                             reg::kSlotStatus, reg::ring(1, reg::kIrqStatus)};
  b.wait_until(
      [&] {
        most = std::max(most, b.job_secret_words());
        b.read(polled[reads++ % 6]);
        return b.completed().size() >= jobs.size();
      },
      private_timeout(2, 8));
  b.wait_jobs(private_timeout(2, 2));
  for (size_t i = 0; i < jobs.size(); i++)
    expect_outcome(b, jobs[i], kOk, expected[i], pairs[i], moduli[i], "scanned job");
  b.check(most > 50, "only %zu key and intermediate words tracked by the scanner", most);
  b.check(b.job_secret_words() == 0, "%zu words still tracked after the jobs", b.job_secret_words());
  b.info("words tracked at most %zu, register reads %u, write beats scanned %llu", most, reads,
         (unsigned long long)(b.memory().write_beats() - beats));
  final_checks(b);
}

// queued private jobs on two rings at random latencies, some failing, each key block refreshed once per success
void private_random(Bench& b) {
  begin(b, 2);
  struct Block {
    unsigned ring;
    uint8_t opcode;
    unsigned cls;
    uint64_t keyptr;
    std::vector<uint8_t> modulus;
    std::vector<uint8_t> pair;
    unsigned successes;
  };
  std::vector<Block> blocks;
  for (unsigned r = 0; r < 2; r++) {
    for (uint8_t opcode : {kOpRsaPrivateCrt, kOpDhModexp}) {
      unsigned cls = 1 + b.rng()() % 2;
      Block block{r, opcode, cls, 0, {}, {}, 0};
      std::vector<uint8_t> bytes;
      if (opcode == kOpRsaPrivateCrt) {
        CrtKey key = make_crt_key(b.rng(), cls);
        block.modulus = key.n;
        block.pair = crt_pair_random(b.rng(), key);
        bytes = crt_block(key, block.pair);
      } else {
        DhKey key = make_dh_key(b.rng(), cls);
        if (!b.check(!key.prime.empty(), "no class %u DH prime", cls)) continue;
        block.modulus = key.prime;
        block.pair = dh_pair_random(b.rng(), key);
        bytes = dh_block(key, block.pair);
      }
      block.keyptr = b.alloc(r, bytes.size());
      b.put(block.keyptr, bytes);
      blocks.push_back(block);
    }
  }

  std::vector<std::pair<Job*, uint8_t>> expected;
  for (unsigned round = 0; round < 3; round++) {
    AxiMemoryConfig cfg = b.memory().config;
    cfg.read_latency = 1 + b.rng()() % 32;
    cfg.write_latency = 1 + b.rng()() % 32;
    double pressure = round == 2 ? 0.2 : 0;
    cfg.ar_stall = cfg.aw_stall = cfg.w_stall = cfg.r_stall = cfg.b_stall = pressure;
    b.memory().configure(cfg);
    b.check_spans = pressure == 0;
    std::vector<uint64_t> faulted;
    unsigned placed[2] = {0, 0};
    for (unsigned i = 0; i < 8; i++) {
      Block& block = blocks[b.rng()() % blocks.size()];
      unsigned variant = b.rng()() % 8;
      std::vector<uint8_t> input = random_below_bytes(b, block.modulus);
      uint8_t code = kOk;
      if (variant == 6) {
        code = kBadOperand;
        input = block.modulus;
      }
      PrivateJob job = place_private_at(b, block.ring, block.opcode, block.cls, b.alloc(block.ring, 64 * block.cls),
                                        block.keyptr, b.alloc(block.ring, 64 * block.cls), input, {},
                                        kFlagKeyInline | (i % 2 ? kFlagIrq : 0));
      if (variant == 7) {
        code = kReadBus;
        uint64_t beat = job.src0 + 16 * (b.rng()() % (4 * block.cls));
        b.memory().faults.read[beat] = kRespSlvErr;
        faulted.push_back(beat);
      }
      if (code == kOk) block.successes++;
      expected.push_back({job.job, code});
      placed[block.ring]++;
    }
    b.set_irq_enable(0, reg::kIrqDone | reg::kIrqError);
    for (unsigned r = 0; r < 2; r++)
      if (placed[r]) b.doorbell(r, placed[r]);
    b.wait_jobs(private_timeout(2, 8 * (pressure ? 3 : 1)));
    for (uint64_t beat : faulted) b.memory().faults.read.erase(beat);
  }
  b.check_spans = true;

  for (auto& [job, code] : expected)
    b.check(job->done && job->code == code, "ring %u job %u posted %s, expected %s", job->ring, job->k,
            job->done ? code_name(job->code) : "nothing", code_name(code));
  for (const Block& block : blocks) {
    std::vector<uint8_t> pair = block.pair;
    for (unsigned i = 0; i < block.successes; i++) pair = refreshed(pair, block.modulus);
    uint64_t offset = block.opcode == kOpRsaPrivateCrt ? layout::crt_am(block.cls) : layout::dh_rm(block.cls);
    b.check(b.get(block.keyptr + offset, 128 * block.cls) == pair,
            "ring %u opcode 0x%02x class %u: pair area is not the pair squared %u times", block.ring, block.opcode,
            block.cls, block.successes);
  }
  final_checks(b);
}

// one RSA-2048 CRT job alone against the requirement's target
void crt_target(Bench& b) {
  begin(b);
  CrtKey key = make_crt_key(b.rng(), 4);
  std::vector<uint8_t> pair = crt_pair_random(b.rng(), key);
  std::vector<uint8_t> message = random_below_bytes(b, key.n);
  PrivateJob job = place_private(b, 0, kOpRsaPrivateCrt, 4, message, crt_block(key, pair));
  run(b, 0, 1, private_timeout(4, 1));
  expect_outcome(b, job, kOk, crt_expected(key, message), pair, key.n, "RSA-2048 CRT");
  uint64_t span = job.job->done ? job.job->span : 0;
  b.info("RSA-2048 CRT span %llu, target at most %llu", (unsigned long long)span, (unsigned long long)kCrtTarget);
  b.check(job.job->done && span <= kCrtTarget, "RSA-2048 CRT span %llu above the target of %llu cycles",
          (unsigned long long)span, (unsigned long long)kCrtTarget);
  final_checks(b);
}

// measured span per class at the ports
void cycles(Bench& b, uint8_t opcode) {
  begin(b);
  bool rsa = opcode == kOpRsaPrivateCrt;
  b.info("%-6s %-6s %-10s %-10s", "class", "bits", "measured", "model");
  for (unsigned cls = 1; cls <= 8; cls++) {
    PrivateJob job;
    if (rsa) {
      CrtKey key = make_crt_key(b.rng(), cls);
      job = place_private(b, 0, opcode, cls, random_below_bytes(b, key.n), crt_block(key, crt_pair_random(b.rng(), key)));
    } else {
      DhKey key = make_dh_key(b.rng(), cls);
      if (!b.check(!key.prime.empty(), "no class %u DH prime", cls)) continue;
      job = place_private(b, 0, opcode, cls, random_below_bytes(b, key.prime), dh_block(key, dh_pair_random(b.rng(), key)));
    }
    run(b, 0, 1, private_timeout(cls, 1));
    b.check(job.job->code == kOk, "class %u posted %s", cls, code_name(job.job->code));
    uint64_t val = 0, seq = 0;
    bool known = timing::private_schedule(opcode, cls, &val, &seq);
    char model[24] = "unspecified";
    if (known)
      snprintf(model, sizeof model, "%llu",
               (unsigned long long)(timing::private_fill(opcode, cls) + val + seq +
                                    timing::private_drain(opcode, cls)));
    b.info("%-6u %-6u %-10llu %-10s", cls, 512 * cls, (unsigned long long)job.job->span, model);
    if (rsa && cls == 4)
      b.check(job.job->done && job.job->span <= kCrtTarget, "RSA-2048 CRT span %llu above the target of %llu cycles",
              (unsigned long long)job.job->span, (unsigned long long)kCrtTarget);
  }
  if (rsa) b.info("target for class 4: at most %llu cycles", (unsigned long long)kCrtTarget);
}

#ifdef RPK_FAULT_BUILD

// program entries of rpk_expseq_prog, each fetched in the cycle after the one before it issues
constexpr uint64_t kDhLadderMm1 = 128 + 46;
constexpr uint64_t kCrtFormEntries[] = {56, 57, 58, 59};
constexpr uint64_t kDhFormEntries[] = {128 + 32, 128 + 33};
// the lane MODSUB that forms c' the first time
constexpr uint64_t kCrtBlindEntry = 25;
constexpr uint64_t kDhBlindEntry = 128 + 22;
constexpr uint64_t kCauseCounter = 0x02;
constexpr uint64_t kCauseCmd = 0x07;
constexpr uint64_t kCheckFail = 0x3c;
// cycles after a ladder step's issue, inside its rows
constexpr unsigned kIntoStep = 21;

// one upset of multiplier 0 in the middle of a DH ladder
struct LadderUpset {
  const char* name;
  unsigned bit;
  // the flip waits until the masked low bits of each named register read their value, and then for settle cycles
  struct Condition {
    const char* name;
    uint64_t mask;
    uint64_t value;
  };
  std::vector<Condition> when;
  unsigned settle;
  // the alarm cause the upset must raise, or 0 when the ladder check must fail without an alarm
  uint64_t cause;
  const char* what;
};

// a lane product is flipped in the cycle in which the accumulator takes it. In a group 0 row the low half of
// lane 1 reaches column 1, which the next row drops as its column 0, since that row's quotient comes from the
// quotient datapath's own copy. A flip that sets a bit adds to the dropped word alone and left the product
// unchanged before the low word check; one that clears a bit also lowers the carry out of that word. In a group 1
// row the flip stays in the product. A column is flipped in the cycle after its write, so the next row reads the
// flipped value.
constexpr uint64_t kAll = ~uint64_t(0);
constexpr uint64_t kBit40 = uint64_t(1) << 40;
const char* const kLane = "u_arith.u_mm0.g_lane[1].u_xy.product_reg";
const LadderUpset kLadderUpsets[] = {
    {kLane,
     40,
     {{"u_arith.u_mm0.pipe_valid[4]", kAll, 1},
      {"u_arith.u_mm0.pipe_group[4]", kAll, 0},
      {"u_arith.u_mm0.pipe_last_row[4]", kAll, 0},
      {kLane, kBit40, 0}},
     0,
     kCauseCounter,
     "product register of x * y lane 1 in a group 0 row, bit set"},
    {kLane,
     40,
     {{"u_arith.u_mm0.pipe_valid[4]", kAll, 1},
      {"u_arith.u_mm0.pipe_group[4]", kAll, 0},
      {"u_arith.u_mm0.pipe_last_row[4]", kAll, 0},
      {kLane, kBit40, kBit40}},
     0,
     kCauseCounter,
     "product register of x * y lane 1 in a group 0 row, bit cleared"},
    {kLane,
     40,
     {{"u_arith.u_mm0.pipe_valid[4]", kAll, 1}, {"u_arith.u_mm0.pipe_group[4]", kAll, 1}},
     0,
     0,
     "product register of x * y lane 1 in a group 1 row"},
    {"u_arith.u_mm0.u_accum.sum_a_reg[2]", 17, {{"u_arith.u_mm0.u_accum.g_column[2].write_a", kAll, 1}}, 1, 0,
     "column 2 of context A in the accumulator"},
    {"u_arith.u_mm0.g_store[2].u_store.g_word[6].word_reg", 9, {}, 0, 0, "word 6 of the YA store"},
    // the mark moves YB's second copy, never loaded in DH_MODEXP and so zero, over the store at the next row
    {"u_arith.u_mm0.pending_reg",
     4,
     {{"u_arith.u_mm0.pending_reg", 0x10, 0}},
     0,
     kCauseCmd,
     "pending mark of the YB store, set while no load waits"},
};

bool resolve_all(Bench& b, std::initializer_list<std::pair<Signal*, const char*>> signals) {
  bool all = true;
  for (const auto& [signal, name] : signals)
    all &= b.check(signal->resolve(name), "'%s' does not resolve in the built model", name);
  return all;
}

// a job in flight until its record, the prediction turned to FAULT once the alarm rises
bool finish_upset_job(Bench& b, Job* job, Signal& alarm) {
  bool alarmed = false;
  bool done = b.wait_until(
      [&] {
        if (!alarmed && alarm.low_bits()) {
          alarmed = true;
          job->pred.code = kFault;
          b.check_spans = false;
        }
        return job->done;
      },
      private_timeout(1, 1));
  b.check(done, "the job posted no record after the upset");
  return alarmed;
}

// the control runs the same kind of job with no flip and must pass
void dh_ladder_round(Bench& b, const LadderUpset* upset) {
  begin(b);
  b.alarm_expected = upset != nullptr;
  b.check_spans = true;
  DhKey key = make_dh_key(b.rng(), 1);
  if (!b.check(!key.prime.empty(), "no class 1 DH prime")) return;
  std::vector<uint8_t> pair = dh_pair_random(b.rng(), key);
  std::vector<uint8_t> base = random_below_bytes(b, key.prime);
  PrivateJob job = place_private(b, 0, kOpDhModexp, 1, base, dh_block(key, pair));
  const char* what = upset ? upset->what : "no upset";

  Signal pc, alarm, cause, check_code, target;
  if (!resolve_all(b, {{&pc, "u_expseq.u_run.pc_reg"}, {&alarm, "alarm"}, {&cause, "alarm_cause"},
                       {&check_code, "u_expseq.u_run.code_reg[6]"}}))
    return;
  if (upset && !resolve_all(b, {{&target, upset->name}})) return;
  std::vector<Signal> conditions(upset ? upset->when.size() : 0);
  for (size_t k = 0; k < conditions.size(); k++)
    if (!resolve_all(b, {{&conditions[k], upset->when[k].name}})) return;

  b.doorbell(0, 1);
  b.wait_until([&] { return job.job->fetched; }, 4000);
  const JobPrediction& p = job.job->pred;
  uint64_t middle = job.job->t0 + p.fill + p.val + p.seq / 2;
  if (middle > b.cycle()) b.tick(unsigned(middle - b.cycle()));
  bool stepped = b.wait_until([&] { return pc.low_bits() == kDhLadderMm1; }, 1000);
  if (!b.check(stepped, "%s: no ladder step of multiplier 0 after mid-sequencer", what)) return;
  b.tick(kIntoStep);
  if (upset) {
    auto met = [&] {
      for (size_t k = 0; k < conditions.size(); k++)
        if ((conditions[k].low_bits() & upset->when[k].mask) != upset->when[k].value) return false;
      return true;
    };
    if (!b.check(b.wait_until(met, 200), "%s: the registers never read the values of its cycle", what)) return;
    if (upset->settle) b.tick(upset->settle);
    std::string error;
    if (!b.check(target.flip({upset->bit}, &error), "%s: %s", what, error.c_str())) return;
    b.info("flipped bit %u of %s at t0 + %llu", upset->bit, target.path().c_str(),
           (unsigned long long)(b.cycle() - job.job->t0));
    job.job->pred.code = kCheckFailed;
  }

  bool alarmed = finish_upset_job(b, job.job, alarm);
  uint64_t code6 = check_code.low_bits();
  if (!upset) {
    expect_outcome(b, job, kOk, dh_expected(key, base), pair, key.prime, "DH_MODEXP without an upset");
    b.check(!alarmed, "alarm without an upset");
    return;
  }
  if (upset->cause) {
    b.check(alarmed && cause.low_bits() == upset->cause, "%s: alarm %d with cause 0x%02llx, 0x%02llx expected",
            what, alarmed, (unsigned long long)cause.low_bits(), (unsigned long long)upset->cause);
    b.check(job.job->done && job.job->code == kFault, "%s: posted %s, FAULT expected", what,
            job.job->done ? code_name(job.job->code) : "nothing");
    b.check(b.get(job.dst, 64) == std::vector<uint8_t>(64, 0), "%s: destination not zeroed", what);
    b.check(b.get(job.pair.addr, job.pair.bytes) == pair, "%s: pair area changed", what);
    b.info("%s: alarm with cause 0x%02llx, %s", what, (unsigned long long)cause.low_bits(),
           job.job->done ? code_name(job.job->code) : "no record");
  } else {
    b.check(!alarmed, "%s: alarm with cause 0x%02llx, CHECK_FAILED without an alarm expected", what,
            (unsigned long long)cause.low_bits());
    expect_outcome(b, job, kCheckFailed, {}, pair, key.prime, what);
    b.check(code6 == kCheckFail, "%s: ladder check code 0x%02llx, the failing code 0x%02llx expected", what,
            (unsigned long long)code6, (unsigned long long)kCheckFail);
    b.info("%s: CHECK_FAILED, ladder check code 0x%02llx", what, (unsigned long long)code6);
  }
}

void dh_ladder_upsets(Bench& b) {
  dh_ladder_round(b, nullptr);
  for (const LadderUpset& upset : kLadderUpsets) dh_ladder_round(b, &upset);
}

// one upset of the word multiply-accumulate's carry while a blinded exponent forms; the two formations differ
void formation_round(Bench& b, uint8_t opcode, uint64_t entry) {
  begin(b);
  b.alarm_expected = true;
  b.check_spans = true;
  std::vector<uint8_t> pair, input, modulus;
  PrivateJob job;
  if (opcode == kOpRsaPrivateCrt) {
    CrtKey key = make_crt_key(b.rng(), 1);
    pair = crt_pair_random(b.rng(), key);
    input = random_below_bytes(b, key.n);
    job = place_private(b, 0, opcode, 1, input, crt_block(key, pair));
  } else {
    DhKey key = make_dh_key(b.rng(), 1);
    if (!b.check(!key.prime.empty(), "no class 1 DH prime")) return;
    pair = dh_pair_random(b.rng(), key);
    input = random_below_bytes(b, key.prime);
    job = place_private(b, 0, opcode, 1, input, dh_block(key, pair));
  }
  const char* name = opcode == kOpRsaPrivateCrt ? "RSA_PRIVATE_CRT" : "DH_MODEXP";

  const char* carry_name = "u_arith.u_modarith.u_const.u_wordmac.carry_word_reg";
  Signal pc, alarm, cause, valid, carry;
  if (!resolve_all(b, {{&pc, "u_expseq.u_run.pc_reg"}, {&alarm, "alarm"}, {&cause, "alarm_cause"},
                       {&valid, "u_arith.u_modarith.u_const.u_wordmac.valid_reg"}, {&carry, carry_name}}))
    return;

  b.doorbell(0, 1);
  b.wait_until([&] { return job.job->fetched; }, 4000);
  bool issued = b.wait_until([&] { return pc.low_bits() == entry + 1; }, private_timeout(1, 1));
  if (!b.check(issued, "%s: entry %llu never issued", name, (unsigned long long)entry)) return;
  // the carry of the first word is written, and the second word has not yet read it
  bool first_word = b.wait_until([&] { return (valid.low_bits() >> 4 & 1) != 0; }, 100);
  if (!b.check(first_word, "%s: the word multiply-accumulate of entry %llu gave no word", name,
               (unsigned long long)entry))
    return;
  b.tick(1);
  std::string error;
  if (!b.check(carry.flip({0}, &error), "%s", error.c_str())) return;
  b.info("%s: flipped bit 0 of %s in entry %llu at t0 + %llu", name, carry_name, (unsigned long long)entry,
         (unsigned long long)(b.cycle() - job.job->t0));

  bool alarmed = finish_upset_job(b, job.job, alarm);
  b.check(alarmed && cause.low_bits() == kCauseCounter, "%s entry %llu: alarm %d with cause 0x%02llx, COUNTER expected",
          name, (unsigned long long)entry, alarmed, (unsigned long long)cause.low_bits());
  b.check(job.job->done && job.job->code == kFault, "%s entry %llu: posted %s, FAULT expected", name,
          (unsigned long long)entry, job.job->done ? code_name(job.job->code) : "nothing");
  b.check(b.get(job.dst, 64) == std::vector<uint8_t>(64, 0), "%s entry %llu: destination not zeroed", name,
          (unsigned long long)entry);
  b.check(b.get(job.pair.addr, job.pair.bytes) == pair, "%s entry %llu: pair area changed", name,
          (unsigned long long)entry);
}

// one upset of lane 0 while its MODSUB forms c' the first time; the second formation from multiplier 1 differs
void blinded_input_round(Bench& b, uint8_t opcode, uint64_t entry) {
  begin(b);
  b.alarm_expected = true;
  b.check_spans = true;
  std::vector<uint8_t> pair;
  PrivateJob job;
  if (opcode == kOpRsaPrivateCrt) {
    CrtKey key = make_crt_key(b.rng(), 1);
    pair = crt_pair_random(b.rng(), key);
    job = place_private(b, 0, opcode, 1, random_below_bytes(b, key.n), crt_block(key, pair));
  } else {
    DhKey key = make_dh_key(b.rng(), 1);
    if (!b.check(!key.prime.empty(), "no class 1 DH prime")) return;
    pair = dh_pair_random(b.rng(), key);
    job = place_private(b, 0, opcode, 1, random_below_bytes(b, key.prime), dh_block(key, pair));
  }
  const char* name = opcode == kOpRsaPrivateCrt ? "RSA_PRIVATE_CRT" : "DH_MODEXP";

  Signal pc, alarm, cause, writing, carry, difference, sum;
  if (!resolve_all(b, {{&pc, "u_expseq.u_run.pc_reg"}, {&alarm, "alarm"}, {&cause, "alarm_cause"},
                       {&writing, "u_arith.u_modarith.u_lane0.port_we_reg"},
                       {&carry, "u_arith.u_modarith.u_lane0.s_carry_reg"},
                       {&difference, "u_arith.u_modarith.u_lane0.s_buf[7]"},
                       {&sum, "u_arith.u_modarith.u_lane0.t_buf[7]"}}))
    return;

  b.doorbell(0, 1);
  b.wait_until([&] { return job.job->fetched; }, 4000);
  bool issued = b.wait_until([&] { return pc.low_bits() == entry + 1; }, private_timeout(1, 1));
  if (!b.check(issued, "%s: entry %llu never issued", name, (unsigned long long)entry)) return;
  bool written = b.wait_until([&] { return writing.low_bits() != 0; }, 200);
  if (!b.check(written, "%s: the MODSUB of entry %llu wrote no word", name, (unsigned long long)entry)) return;

  // the write pass has begun, and the final carry picks the buffer that word 7 leaves from 6 cycles later
  Signal& chosen = carry.low_bits() ? difference : sum;
  std::string error;
  if (!b.check(chosen.flip({0}, &error), "%s", error.c_str())) return;
  b.info("%s: flipped bit 0 of %s in entry %llu at t0 + %llu", name, chosen.path().c_str(), (unsigned long long)entry,
         (unsigned long long)(b.cycle() - job.job->t0));

  bool alarmed = finish_upset_job(b, job.job, alarm);
  b.check(alarmed && cause.low_bits() == kCauseCounter, "%s c': alarm %d with cause 0x%02llx, COUNTER expected", name,
          alarmed, (unsigned long long)cause.low_bits());
  b.check(job.job->done && job.job->code == kFault, "%s c': posted %s, FAULT expected", name,
          job.job->done ? code_name(job.job->code) : "nothing");
  b.check(b.get(job.dst, 64) == std::vector<uint8_t>(64, 0), "%s c': destination not zeroed", name);
  b.check(b.get(job.pair.addr, job.pair.bytes) == pair, "%s c': pair area changed", name);
}

// a bit of lane 0's write register held at 1 from the first MODSUB of c' to the compare, as a lasting fault
// of the lane would; lane 1 forms the second c' and compares, so the two differ
void stuck_lane_round(Bench& b, uint8_t opcode, uint64_t entry, unsigned bit) {
  begin(b);
  b.alarm_expected = true;
  b.check_spans = true;
  std::vector<uint8_t> pair;
  PrivateJob job;
  if (opcode == kOpRsaPrivateCrt) {
    CrtKey key = make_crt_key(b.rng(), 1);
    pair = crt_pair_random(b.rng(), key);
    job = place_private(b, 0, opcode, 1, random_below_bytes(b, key.n), crt_block(key, pair));
  } else {
    DhKey key = make_dh_key(b.rng(), 1);
    if (!b.check(!key.prime.empty(), "no class 1 DH prime")) return;
    pair = dh_pair_random(b.rng(), key);
    job = place_private(b, 0, opcode, 1, random_below_bytes(b, key.prime), dh_block(key, pair));
  }
  const char* name = opcode == kOpRsaPrivateCrt ? "RSA_PRIVATE_CRT" : "DH_MODEXP";

  Signal pc, alarm, cause, writing, word;
  if (!resolve_all(b, {{&pc, "u_expseq.u_run.pc_reg"}, {&alarm, "alarm"}, {&cause, "alarm_cause"},
                       {&writing, "u_arith.u_modarith.u_lane0.port_we_reg"},
                       {&word, "u_arith.u_modarith.u_lane0.port_wdata_reg"}}))
    return;

  b.doorbell(0, 1);
  b.wait_until([&] { return job.job->fetched; }, 4000);
  bool issued = b.wait_until([&] { return pc.low_bits() == entry + 1; }, private_timeout(1, 1));
  if (!b.check(issued, "%s: entry %llu never issued", name, (unsigned long long)entry)) return;

  // entries entry to entry + 2 run while the program counter reads one more
  unsigned bent = 0;
  uint64_t start = b.cycle();
  std::string error;
  while (pc.low_bits() >= entry + 1 && pc.low_bits() <= entry + 3 && b.cycle() - start < 2000) {
    if (writing.low_bits() && !(word.low_bits() >> bit & 1)) {
      if (!b.check(word.flip({bit}, &error), "%s", error.c_str())) return;
      bent++;
    }
    b.tick(1);
  }
  b.check(pc.low_bits() > entry + 3, "%s: the compare after entry %llu did not issue within 2,000 cycles", name,
          (unsigned long long)entry);
  if (!b.check(bent > 0, "%s: the stuck bit %u changed no word of c', so the case was not exercised", name, bit))
    return;
  b.info("%s: bit %u of %s held at 1 over entries %llu to %llu, %u words bent", name, bit, word.path().c_str(),
         (unsigned long long)entry, (unsigned long long)(entry + 2), bent);

  bool alarmed = finish_upset_job(b, job.job, alarm);
  b.check(alarmed && cause.low_bits() == kCauseCounter, "%s stuck lane: alarm %d with cause 0x%02llx, COUNTER expected",
          name, alarmed, (unsigned long long)cause.low_bits());
  b.check(job.job->done && job.job->code == kFault, "%s stuck lane: posted %s, FAULT expected", name,
          job.job->done ? code_name(job.job->code) : "nothing");
  b.check(b.get(job.dst, 64) == std::vector<uint8_t>(64, 0), "%s stuck lane: destination not zeroed", name);
  b.check(b.get(job.pair.addr, job.pair.bytes) == pair, "%s stuck lane: pair area changed", name);
}

void formation_upsets(Bench& b) {
  for (uint64_t entry : kCrtFormEntries) formation_round(b, kOpRsaPrivateCrt, entry);
  for (uint64_t entry : kDhFormEntries) formation_round(b, kOpDhModexp, entry);
  blinded_input_round(b, kOpRsaPrivateCrt, kCrtBlindEntry);
  blinded_input_round(b, kOpDhModexp, kDhBlindEntry);
  stuck_lane_round(b, kOpRsaPrivateCrt, kCrtBlindEntry, 5);
  stuck_lane_round(b, kOpDhModexp, kDhBlindEntry, 17);
}

// bit 2 of multiplier 1's start count in the output words of c A', where the fault campaign found it missed
constexpr uint64_t kStartUpsetCycle = 1024;

void start_upset(Bench& b) {
  begin(b);
  b.alarm_expected = true;
  b.check_spans = true;
  DhKey key = make_dh_key(b.rng(), 1);
  if (!b.check(!key.prime.empty(), "no class 1 DH prime")) return;
  std::vector<uint8_t> pair = dh_pair_random(b.rng(), key);
  std::vector<uint8_t> base = random_below_bytes(b, key.prime);
  PrivateJob job = place_private(b, 0, kOpDhModexp, 1, base, dh_block(key, pair));

  const char* count_name = "u_arith.u_mm1.u_ctrl.start_count_reg";
  Signal alarm, cause, count;
  if (!resolve_all(b, {{&alarm, "alarm"}, {&cause, "alarm_cause"}, {&count, count_name}})) return;

  b.doorbell(0, 1);
  b.wait_until([&] { return job.job->fetched; }, 4000);
  uint64_t at = job.job->t0 + kStartUpsetCycle;
  if (!b.check(at > b.cycle(), "the job was fetched after the cycle of the upset")) return;
  b.tick(unsigned(at - b.cycle()));
  if (!b.check(count.low_bits() == 0, "%s reads %llu, 0 expected", count_name,
               (unsigned long long)count.low_bits()))
    return;
  std::string error;
  if (!b.check(count.flip({2}, &error), "%s", error.c_str())) return;
  b.info("flipped bit 2 of %s at t0 + %llu", count_name, (unsigned long long)(b.cycle() - job.job->t0));
  job.job->pred.code = kCheckFailed;

  bool alarmed = finish_upset_job(b, job.job, alarm);
  b.info("alarm %d with cause 0x%02llx, posted %s", alarmed, (unsigned long long)cause.low_bits(),
         job.job->done ? code_name(job.job->code) : "nothing");
  b.check(alarmed && cause.low_bits() == kCauseCmd, "alarm %d with cause 0x%02llx, CMD expected", alarmed,
          (unsigned long long)cause.low_bits());
  b.check(job.job->done && job.job->code == kFault, "posted %s, FAULT expected",
          job.job->done ? code_name(job.job->code) : "nothing");
  b.check(b.get(job.dst, 64) == std::vector<uint8_t>(64, 0), "destination not zeroed");
  b.check(b.get(job.pair.addr, job.pair.bytes) == pair, "pair area changed");
}

// Upsets of units that an RSA_PRIVATE_CRT job leaves idle, flipped a given number of cycles after the last write
// response of its destination and pair area. The first two are where the fault campaign found FAULT with the
// result left in place. The last raises the alarm on the third cycle after that response, the first that
// finds the job's bank given up.
struct LateUpset {
  const char* name;
  unsigned bit;
  uint64_t after;
  uint64_t cause;
  bool edge;
  bool checkers;
  const char* what;
};

const LateUpset kLateUpsets[] = {
    {"u_arith.u_mm1.mem_en_reg", 0, 13, kCauseCmd, false, false,
     "operand memory enable of multiplier 1, which meets the clear of the job's bank"},
    {"u_ecc.u_seq.up_reg", 5, 35, kCauseCounter, false, true,
     "up-counter of the ECC sequencer, against its down-counter"},
    {"u_ecc.u_seq.up_reg", 5, 1, kCauseCounter, true, true,
     "up-counter of the ECC sequencer, alarm on the third cycle"},
};

void late_round(Bench& b, const LateUpset& upset) {
  begin(b);
  Verilated::threadContextp()->assertOn(true);
  b.alarm_expected = true;
  b.check_spans = true;
  CrtKey key = make_crt_key(b.rng(), 1);
  std::vector<uint8_t> pair = crt_pair_random(b.rng(), key);
  std::vector<uint8_t> message = random_below_bytes(b, key.n);
  PrivateJob job = place_private(b, 0, kOpRsaPrivateCrt, 1, message, crt_block(key, pair));

  Signal alarm, cause, target;
  if (!resolve_all(b, {{&alarm, "alarm"}, {&cause, "alarm_cause"}, {&target, upset.name}})) return;

  b.doorbell(0, 1);
  b.wait_until([&] { return job.job->fetched; }, 4000);
  bool written = b.wait_until([&] { return job.job->result_resp != 0; }, private_timeout(1, 1));
  if (!b.check(written, "%s: the outputs were never acknowledged", upset.what)) return;
  uint64_t response = job.job->result_resp;
  uint64_t at = response + upset.after;
  if (at > b.cycle()) b.tick(unsigned(at - b.cycle()));
  if (!b.check(!job.job->done && !alarm.low_bits() && b.cycle() == at, "%s: the job ended or the alarm rose "
               "before the flip", upset.what))
    return;
  // the stray enable reaches the bank under its clear, which the operand memory's checker stops the run for
  if (!upset.checkers) Verilated::threadContextp()->assertOn(false);
  std::string error;
  if (!b.check(target.flip({upset.bit}, &error), "%s: %s", upset.what, error.c_str())) return;
  b.info("flipped bit %u of %s at t0 + %llu, %llu cycles after the last output response", upset.bit,
         target.path().c_str(), (unsigned long long)(b.cycle() - job.job->t0), (unsigned long long)upset.after);

  bool alarmed = finish_upset_job(b, job.job, alarm);
  uint64_t rise = b.alarm_rise();
  b.info("%s: alarm %d with cause 0x%02llx %llu cycles after the response, posted %s", upset.what, alarmed,
         (unsigned long long)cause.low_bits(), (unsigned long long)(rise - response),
         job.job->done ? code_name(job.job->code) : "nothing");
  b.check(alarmed && cause.low_bits() == upset.cause, "%s: alarm %d with cause 0x%02llx, 0x%02llx expected",
          upset.what, alarmed, (unsigned long long)cause.low_bits(), (unsigned long long)upset.cause);
  b.check(upset.edge ? rise == response + 3 : rise >= response + 3, "%s: alarm %llu cycles after the response, %s3 "
          "expected", upset.what, (unsigned long long)(rise - response), upset.edge ? "" : "at least ");
  b.check(job.job->done && job.job->code == kFault, "%s: posted %s, FAULT expected", upset.what,
          job.job->done ? code_name(job.job->code) : "nothing");
  b.check(b.get(job.dst, 64) == crt_expected(key, message), "%s: destination is not c^d mod N", upset.what);
  b.check(b.get(job.pair.addr, job.pair.bytes) == refreshed(pair, key.n), "%s: pair area is not the refreshed pair",
          upset.what);
}

void late_upsets(Bench& b) {
  for (const LateUpset& upset : kLateUpsets) late_round(b, upset);
  Verilated::threadContextp()->assertOn(true);
}

#endif

}  // namespace

const std::vector<TestCase>& private_test_cases() {
  static const std::vector<TestCase> cases = {
      {"crt-classes", nullptr, [](Bench& b) { crt_classes(b, 1, 6); }},
      {"crt-classes-large", nullptr, [](Bench& b) { crt_classes(b, 7, 8); }},
      {"crt-class-1", nullptr, [](Bench& b) { crt_classes(b, 1, 1); }},
      {"crt-chosen", nullptr, [](Bench& b) { crt_chosen(b, false); }},
      {"crt-chosen-full", nullptr, [](Bench& b) { crt_chosen(b, true); }},
      {"crt-malformed", nullptr, [](Bench& b) { crt_malformed(b, false); }},
      {"crt-malformed-full", nullptr, [](Bench& b) { crt_malformed(b, true); }},
      {"private-model", nullptr, private_model},
      {"private-decode", nullptr, private_decode},
      {"dh-classes", nullptr, [](Bench& b) { dh_classes(b, 1, 4); }},
      {"dh-classes-5", nullptr, [](Bench& b) { dh_classes(b, 5, 5); }},
      {"dh-classes-large", nullptr, [](Bench& b) { dh_classes(b, 6, 8); }},
      {"dh-malformed", nullptr, [](Bench& b) { dh_malformed(b, false); }},
      {"dh-malformed-full", nullptr, [](Bench& b) { dh_malformed(b, true); }},
      {"private-retry", nullptr, private_retry},
      {"private-pair-cut", nullptr, private_pair_cut},
      {"private-entropy", [](BenchOptions& options) { options.entropy_stall = 1.0; }, private_entropy},
      {"private-entropy-fail", [](BenchOptions& options) { options.entropy_stall = 1.0; }, private_entropy_fail},
      {"private-aborts", nullptr, private_aborts},
      {"private-scan", nullptr, private_scan},
      {"private-random", nullptr, private_random},
      {"crt-target", nullptr, crt_target},
      {"rsa-crt-cycles", nullptr, [](Bench& b) { cycles(b, kOpRsaPrivateCrt); }},
      {"dh-cycles", nullptr, [](Bench& b) { cycles(b, kOpDhModexp); }},
#ifdef RPK_FAULT_BUILD
      {"private-upsets-ladder", nullptr, dh_ladder_upsets},
      {"private-upsets-blinding", nullptr, formation_upsets},
      {"private-upsets-start", nullptr, start_upset},
      {"private-upsets-late", nullptr, late_upsets},
#endif
  };
  return cases;
}

}  // namespace rpk
