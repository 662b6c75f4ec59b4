#include "jobs.h"

#include <cstdio>
#include <cstring>

namespace rpk {

std::vector<uint8_t> to_bytes(const BIGNUM* value, size_t bytes) {
  std::vector<uint8_t> out(bytes);
  BN_bn2binpad(value, out.data(), int(bytes));
  return out;
}

BIGNUM* from_bytes(const std::vector<uint8_t>& bytes) { return BN_bin2bn(bytes.data(), int(bytes.size()), nullptr); }

std::vector<uint8_t> exponent_bytes(uint64_t e) {
  std::vector<uint8_t> out(16, 0);
  for (int i = 0; i < 8; i++) out[15 - i] = uint8_t(e >> (8 * i));
  return out;
}

static BIGNUM* random_bits(std::mt19937_64& rng, unsigned bits) {
  std::vector<uint8_t> bytes((bits + 7) / 8);
  for (auto& byte : bytes) byte = uint8_t(rng());
  BIGNUM* value = from_bytes(bytes);
  BN_mask_bits(value, int(bits));
  return value;
}

BIGNUM* random_modulus(std::mt19937_64& rng, unsigned bits) {
  BIGNUM* n = random_bits(rng, bits);
  BN_set_bit(n, int(bits - 1));
  BN_set_bit(n, 0);
  return n;
}

RsaOperands rsa_with(const BIGNUM* n, const BIGNUM* m, uint64_t e, unsigned cls) {
  RsaOperands op;
  op.modulus = to_bytes(n, 64 * cls);
  op.message = to_bytes(m, 64 * cls);
  op.exponent = exponent_bytes(e);
  return op;
}

RsaOperands random_rsa(std::mt19937_64& rng, unsigned cls, uint64_t e) {
  BIGNUM* n = random_modulus(rng, 512 * cls);
  BIGNUM* m = random_bits(rng, 512 * cls);
  BN_CTX* ctx = BN_CTX_new();
  BN_nnmod(m, m, n, ctx);
  BN_CTX_free(ctx);
  if (e == 0) e = (rng() % 2) ? 65537 : ((rng() % ((1u << 17) - 3)) | 1) + 2;
  RsaOperands op = rsa_with(n, m, e, cls);
  BN_free(n);
  BN_free(m);
  return op;
}

// ring r gets a 16 MiB window, ring 3 above 4 GiB so the high halves are used
RingSetup standard_ring(unsigned r, unsigned size_log2, unsigned weight) {
  RingSetup setup;
  setup.win_base = r == 3 ? 0x00ab'c000'0000ull : 0x0000'1000'0000ull + 0x0100'0000ull * r;
  setup.win_limit = setup.win_base + 0x0100'0000ull;
  setup.base = setup.win_base + 0x40 * 4;
  setup.size_log2 = size_log2;
  setup.weight = weight;
  return setup;
}

void start(Bench& bench, unsigned rings, unsigned size_log2) {
  bench.reset();
  bench.wait_zeroized();
  for (unsigned r = 0; r < rings; r++) {
    bench.configure_ring(r, standard_ring(r, size_log2));
    bench.check(bench.enable_ring(r) == kRespOkay, "ring %u enable refused", r);
  }
}

RsaJob place_rsa(Bench& bench, unsigned r, unsigned cls, const RsaOperands& operands, uint8_t flags, uint32_t tag,
                 bool cross_page) {
  uint64_t src0 = bench.alloc(r, 64 * cls, cross_page);
  uint64_t src1 = bench.alloc(r, 64 * cls + 16, cross_page);
  uint64_t dst = bench.alloc(r, 64 * cls, cross_page);
  RsaJob job = place_rsa_at(bench, r, cls, operands, src0, src1, dst, flags);
  if (tag) {
    job.job->desc.tag = tag;
    uint8_t bytes[kDescBytes];
    job.job->desc.pack(bytes);
    bench.put(job.job->desc_addr, std::vector<uint8_t>(bytes, bytes + kCplOffset));
  }
  return job;
}

// operands at chosen addresses, a message or key left empty keeps what memory holds
RsaJob place_rsa_at(Bench& bench, unsigned r, unsigned cls, const RsaOperands& operands, uint64_t src0, uint64_t src1,
                    uint64_t dst, uint8_t flags) {
  RsaJob job;
  job.src0 = src0;
  job.src1 = src1;
  job.dst = dst;
  std::vector<uint8_t> key = operands.modulus;
  key.insert(key.end(), operands.exponent.begin(), operands.exponent.end());
  if (!operands.message.empty()) bench.put(job.src0, operands.message);
  if (!operands.modulus.empty()) bench.put(job.src1, key);
  std::vector<uint8_t> stale(64 * cls);
  for (auto& byte : stale) byte = uint8_t(bench.rng()());
  bench.put(job.dst, stale);

  Descriptor desc;
  desc.opcode = kOpRsaPublic;
  desc.cls = uint8_t(cls);
  desc.flags = flags;
  desc.tag = uint32_t(bench.rng()());
  desc.src0 = job.src0;
  desc.src1 = job.src1;
  desc.dst = job.dst;
  job.job = bench.place(r, desc);
  return job;
}

Job* place_early(Bench& bench, unsigned r, uint8_t opcode, uint8_t cls, uint8_t flags, uint32_t tag) {
  Descriptor desc;
  desc.opcode = opcode;
  desc.cls = cls;
  desc.flags = flags;
  desc.tag = tag ? tag : uint32_t(bench.rng()());
  uint64_t area = bench.alloc(r, 4096);
  desc.keyptr = area;
  desc.src0 = area + 0x400;
  desc.src1 = area + 0x500;
  desc.src2 = area + 0x600;
  desc.dst = area + 0x700;
  return bench.place(r, desc);
}

bool run(Bench& bench, unsigned r, unsigned count, uint64_t timeout) {
  uint8_t resp = bench.doorbell(r, count);
  bench.check(resp == kRespOkay, "ring %u doorbell of %u answered %u", r, count, resp);
  return bench.wait_jobs(timeout);
}

uint64_t rsa_timeout(unsigned cls, unsigned jobs) { return (timing::rsa_public_span(cls) * 2 + 4000) * jobs; }

BIGNUM* random_below(std::mt19937_64& rng, const BIGNUM* limit) {
  BIGNUM* value = random_bits(rng, unsigned(BN_num_bits(limit)) + 64);
  BN_CTX* ctx = BN_CTX_new();
  BN_nnmod(value, value, limit, ctx);
  BN_CTX_free(ctx);
  return value;
}

// next prime from an odd start, small factors sieved first
static void next_prime(BIGNUM* candidate, BN_CTX* ctx) {
  static std::vector<BN_ULONG> small;
  if (small.empty())
    for (BN_ULONG n = 3; n < 20000; n += 2) {
      bool prime = true;
      for (BN_ULONG f = 3; f * f <= n && prime; f += 2) prime = n % f != 0;
      if (prime) small.push_back(n);
    }
  std::vector<BN_ULONG> residue(small.size());
  for (size_t i = 0; i < small.size(); i++) residue[i] = BN_mod_word(candidate, small[i]);
  for (BN_ULONG step = 0;; step += 2) {
    bool sieved = false;
    for (size_t i = 0; i < small.size() && !sieved; i++) sieved = (residue[i] + step) % small[i] == 0;
    if (sieved) continue;
    BIGNUM* trial = BN_dup(candidate);
    BN_add_word(trial, step);
    bool prime = BN_check_prime(trial, ctx, nullptr) == 1;
    if (prime) BN_copy(candidate, trial);
    BN_free(trial);
    if (prime) return;
  }
}

// a prime of the given bits with its top bits forced, so products land on an exact length
static BIGNUM* random_prime(std::mt19937_64& rng, unsigned bits, bool short_product, BN_CTX* ctx) {
  BIGNUM* p = random_bits(rng, bits);
  BN_set_bit(p, int(bits - 1));
  if (short_product) {
    BN_clear_bit(p, int(bits - 2));
    BN_clear_bit(p, int(bits - 3));
  } else {
    BN_set_bit(p, int(bits - 2));
  }
  BN_set_bit(p, 0);
  next_prime(p, ctx);
  return p;
}

// p - 1 = (e d_p - 1) / k with d_p = 2^(bits-1) + t, so d_p keeps a zero run below its top bit
static BIGNUM* sparse_prime(std::mt19937_64& rng, unsigned bits, uint64_t e, BN_CTX* ctx) {
  for (;;) {
    uint64_t k = e / 2 + 1 + rng() % (e * 7 / 10 - e / 2 - 1);
    BIGNUM* big_e = BN_new();
    BIGNUM* big_k = BN_new();
    BN_set_word(big_e, e);
    BN_set_word(big_k, k);
    BIGNUM* inverse = BN_mod_inverse(nullptr, big_e, big_k, ctx);
    BIGNUM* dp = BN_new();
    BN_set_bit(dp, int(bits - 1));
    BIGNUM* t = BN_new();
    BN_mod_sub(t, inverse, dp, big_k, ctx);
    BN_add(dp, dp, t);
    BIGNUM* p = BN_new();
    BIGNUM* rem = BN_new();
    bool found = false;
    for (unsigned j = 0; j < 20000 && !found; j++, BN_add(dp, dp, big_k)) {
      BN_mul(p, dp, big_e, ctx);
      BN_sub_word(p, 1);
      BN_div(p, rem, p, big_k, ctx);
      if (!BN_is_zero(rem) || BN_is_odd(p)) continue;
      BN_add_word(p, 1);
      found = BN_num_bits(p) == int(bits) && BN_check_prime(p, ctx, nullptr) == 1;
    }
    for (BIGNUM* v : {big_e, big_k, inverse, dp, t, rem}) BN_free(v);
    if (found) return p;
    BN_free(p);
  }
}

CrtKey make_crt_key(std::mt19937_64& rng, unsigned cls, const CrtKeyOptions& options) {
  unsigned half = 256 * cls;
  BN_CTX* ctx = BN_CTX_new();
  BIGNUM* e = BN_new();
  BN_set_word(e, options.e);
  BIGNUM *p = nullptr, *q = nullptr;
  BIGNUM* n = BN_new();
  BIGNUM* g = BN_new();
  BIGNUM* p1 = BN_new();
  BIGNUM* q1 = BN_new();
  unsigned want = options.short_modulus ? 512 * cls - 1 : 512 * cls;
  for (;;) {
    BN_free(p);
    BN_free(q);
    p = options.sparse_exponents ? sparse_prime(rng, half, options.e, ctx)
                                 : random_prime(rng, half, options.short_modulus, ctx);
    q = options.sparse_exponents ? sparse_prime(rng, half, options.e, ctx)
                                 : random_prime(rng, half, options.short_modulus, ctx);
    if (BN_cmp(p, q) == 0) continue;
    BN_mul(n, p, q, ctx);
    BN_sub(p1, p, BN_value_one());
    BN_sub(q1, q, BN_value_one());
    BN_gcd(g, e, p1, ctx);
    if (!BN_is_one(g)) continue;
    BN_gcd(g, e, q1, ctx);
    if (!BN_is_one(g)) continue;
    if (BN_num_bits(n) == int(want)) break;
  }
  if ((BN_cmp(p, q) < 0) != options.p_below_q) std::swap(p, q);
  BN_sub(p1, p, BN_value_one());
  BN_sub(q1, q, BN_value_one());

  BIGNUM* lambda = BN_new();
  BN_gcd(g, p1, q1, ctx);
  BN_mul(lambda, p1, q1, ctx);
  BN_div(lambda, nullptr, lambda, g, ctx);
  BIGNUM* d = BN_mod_inverse(nullptr, e, lambda, ctx);
  BIGNUM* dp = BN_new();
  BIGNUM* dq = BN_new();
  BN_mod(dp, d, p1, ctx);
  BN_mod(dq, d, q1, ctx);
  BIGNUM* qinv = BN_mod_inverse(nullptr, q, p, ctx);

  CrtKey key;
  key.cls = cls;
  key.e = options.e;
  key.p = to_bytes(p, 32 * cls);
  key.q = to_bytes(q, 32 * cls);
  key.dp = to_bytes(dp, 32 * cls);
  key.dq = to_bytes(dq, 32 * cls);
  key.qinv = to_bytes(qinv, 32 * cls);
  key.n = to_bytes(n, 64 * cls);
  key.d = to_bytes(d, 64 * cls);
  for (BIGNUM* v : {e, p, q, n, g, p1, q1, lambda, d, dp, dq, qinv}) BN_free(v);
  BN_CTX_free(ctx);
  return key;
}

// value R or value R^-1 modulo the modulus, R = 2^(8 * modulus bytes)
std::vector<uint8_t> montgomery(const std::vector<uint8_t>& value, const std::vector<uint8_t>& modulus, bool into) {
  BN_CTX* ctx = BN_CTX_new();
  BIGNUM* n = from_bytes(modulus);
  BIGNUM* v = from_bytes(value);
  BIGNUM* r = BN_new();
  BN_set_bit(r, int(8 * modulus.size()));
  if (!into) BN_mod_inverse(r, r, n, ctx);
  BN_mod_mul(v, v, r, n, ctx);
  std::vector<uint8_t> out = to_bytes(v, modulus.size());
  for (BIGNUM* x : {n, v, r}) BN_free(x);
  BN_CTX_free(ctx);
  return out;
}

std::vector<uint8_t> crt_pair(const CrtKey& key, const BIGNUM* r) {
  BN_CTX* ctx = BN_CTX_new();
  BIGNUM* n = from_bytes(key.n);
  BIGNUM* e = BN_new();
  BN_set_word(e, key.e);
  BIGNUM* a = BN_new();
  BN_mod_exp(a, r, e, n, ctx);
  BIGNUM* b = BN_mod_inverse(nullptr, r, n, ctx);
  std::vector<uint8_t> pair = montgomery(to_bytes(a, key.n.size()), key.n, true);
  std::vector<uint8_t> b_mont = montgomery(to_bytes(b, key.n.size()), key.n, true);
  pair.insert(pair.end(), b_mont.begin(), b_mont.end());
  for (BIGNUM* v : {n, e, a, b}) BN_free(v);
  BN_CTX_free(ctx);
  return pair;
}

std::vector<uint8_t> crt_pair_random(std::mt19937_64& rng, const CrtKey& key) {
  BIGNUM* n = from_bytes(key.n);
  BIGNUM* r = random_below(rng, n);
  if (BN_num_bits(r) < 2) BN_set_word(r, 3);
  std::vector<uint8_t> pair = crt_pair(key, r);
  BN_free(n);
  BN_free(r);
  return pair;
}

// a pair whose A_M is chosen: A = A_M R^-1, r = A^d, so r^e = A
std::vector<uint8_t> crt_pair_with_am(const CrtKey& key, const BIGNUM* am) {
  BN_CTX* ctx = BN_CTX_new();
  BIGNUM* n = from_bytes(key.n);
  BIGNUM* d = from_bytes(key.d);
  BIGNUM* a = from_bytes(montgomery(to_bytes(am, key.n.size()), key.n, false));
  BIGNUM* r = BN_new();
  BN_mod_exp(r, a, d, n, ctx);
  std::vector<uint8_t> pair = crt_pair(key, r);
  for (BIGNUM* v : {n, d, a, r}) BN_free(v);
  BN_CTX_free(ctx);
  return pair;
}

std::vector<uint8_t> crt_block(const CrtKey& key, const std::vector<uint8_t>& pair) {
  std::vector<uint8_t> block;
  for (const std::vector<uint8_t>* field : {&key.p, &key.q, &key.dp, &key.dq, &key.qinv, &key.n})
    block.insert(block.end(), field->begin(), field->end());
  std::vector<uint8_t> e = exponent_bytes(key.e);
  block.insert(block.end(), e.begin(), e.end());
  block.insert(block.end(), pair.begin(), pair.end());
  return block;
}

// c^d mod N with the full private exponent
std::vector<uint8_t> crt_expected(const CrtKey& key, const std::vector<uint8_t>& message) {
  BN_CTX* ctx = BN_CTX_new();
  BIGNUM* n = from_bytes(key.n);
  BIGNUM* d = from_bytes(key.d);
  BIGNUM* c = from_bytes(message);
  BIGNUM* s = BN_new();
  BN_mod_exp(s, c, d, n, ctx);
  std::vector<uint8_t> out = to_bytes(s, key.n.size());
  for (BIGNUM* v : {n, d, c, s}) BN_free(v);
  BN_CTX_free(ctx);
  return out;
}

// the DH primes are kept as test inputs, a 4,096-bit prime takes too long to find in every run
bool dh_prime(unsigned cls, std::vector<uint8_t>* prime) {
  FILE* file = fopen("dv/tests/cases/dh_primes.txt", "r");
  if (!file) return false;
  char line[2048];
  bool found = false;
  while (!found && fgets(line, sizeof line, file)) {
    unsigned at = 0;
    char hex[1100];
    if (line[0] == '#' || sscanf(line, "%u %1099s", &at, hex) != 2 || at != cls) continue;
    BIGNUM* p = nullptr;
    found = BN_hex2bn(&p, hex) > 0 && BN_num_bits(p) == int(512 * cls);
    if (found) *prime = to_bytes(p, 64 * cls);
    BN_free(p);
  }
  fclose(file);
  return found;
}

DhKey make_dh_key(std::mt19937_64& rng, unsigned cls) {
  DhKey key;
  key.cls = cls;
  if (!dh_prime(cls, &key.prime)) return key;
  BIGNUM* p = from_bytes(key.prime);
  BN_sub_word(p, 3);
  BIGNUM* x = random_below(rng, p);
  BN_add_word(x, 2);
  key.x = to_bytes(x, 64 * cls);
  BN_free(p);
  BN_free(x);
  return key;
}

std::vector<uint8_t> dh_pair(const DhKey& key, const BIGNUM* r) {
  BN_CTX* ctx = BN_CTX_new();
  BIGNUM* p = from_bytes(key.prime);
  BIGNUM* x = from_bytes(key.x);
  BIGNUM* s = BN_new();
  BN_mod_exp(s, r, x, p, ctx);
  BN_mod_inverse(s, s, p, ctx);
  std::vector<uint8_t> pair = montgomery(to_bytes(r, key.prime.size()), key.prime, true);
  std::vector<uint8_t> s_mont = montgomery(to_bytes(s, key.prime.size()), key.prime, true);
  pair.insert(pair.end(), s_mont.begin(), s_mont.end());
  for (BIGNUM* v : {p, x, s}) BN_free(v);
  BN_CTX_free(ctx);
  return pair;
}

std::vector<uint8_t> dh_pair_random(std::mt19937_64& rng, const DhKey& key) {
  BIGNUM* p = from_bytes(key.prime);
  BN_sub_word(p, 2);
  BIGNUM* r = random_below(rng, p);
  BN_add_word(r, 2);
  std::vector<uint8_t> pair = dh_pair(key, r);
  BN_free(p);
  BN_free(r);
  return pair;
}

std::vector<uint8_t> dh_block(const DhKey& key, const std::vector<uint8_t>& pair) {
  std::vector<uint8_t> block = key.prime;
  block.insert(block.end(), key.x.begin(), key.x.end());
  block.insert(block.end(), pair.begin(), pair.end());
  return block;
}

PrivateJob place_private(Bench& bench, unsigned r, uint8_t opcode, unsigned cls, const std::vector<uint8_t>& message,
                         const std::vector<uint8_t>& block, uint8_t flags) {
  uint64_t src0 = bench.alloc(r, 64 * cls);
  uint64_t keyptr = bench.alloc(r, block.empty() ? 16 : block.size());
  uint64_t dst = bench.alloc(r, 64 * cls);
  return place_private_at(bench, r, opcode, cls, src0, keyptr, dst, message, block, flags);
}

// an empty message or block keeps what memory holds
PrivateJob place_private_at(Bench& bench, unsigned r, uint8_t opcode, unsigned cls, uint64_t src0, uint64_t keyptr,
                            uint64_t dst, const std::vector<uint8_t>& message, const std::vector<uint8_t>& block,
                            uint8_t flags) {
  PrivateJob job;
  job.cls = cls;
  job.src0 = src0;
  job.keyptr = keyptr;
  job.dst = dst;
  if (!message.empty()) bench.put(src0, message);
  if (!block.empty()) bench.put(keyptr, block);
  std::vector<uint8_t> stale(64 * cls);
  for (auto& byte : stale) byte = uint8_t(bench.rng()());
  if (dst != src0) bench.put(dst, stale);

  Descriptor desc;
  desc.opcode = opcode;
  desc.cls = uint8_t(cls);
  desc.flags = flags;
  desc.tag = uint32_t(bench.rng()());
  desc.keyptr = keyptr;
  desc.src0 = src0;
  desc.src1 = bench.rng()() & ~uint64_t(15);
  desc.src2 = bench.rng()() & ~uint64_t(15);
  desc.dst = dst;
  job.job = bench.place(r, desc);
  bench.model.pair_field(desc, &job.pair);
  return job;
}

uint64_t private_timeout(unsigned cls, unsigned jobs) {
  uint64_t val = 0, seq = 0;
  timing::private_schedule(kOpDhModexp, cls, &val, &seq);
  return (2 * (timing::private_fill(kOpDhModexp, cls) + val + seq) + 20000) * jobs;
}

}  // namespace rpk
