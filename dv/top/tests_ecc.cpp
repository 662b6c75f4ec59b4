#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/err.h>
#include <openssl/evp.h>
#include <openssl/obj_mac.h>

#include <algorithm>
#include <cstdio>
#include <fstream>
#include <map>
#include <set>
#include <sstream>
#include <string>

#include "jobs.h"
#include "keys_slots.h"
#include "tests.h"

#ifdef RPK_FAULT_BUILD
#include "keys_fault.h"
#include "verilated.h"
#endif

namespace rpk {

namespace {

using Bytes = std::vector<uint8_t>;

const char* curve_name(uint8_t c) {
  static const char* names[5] = {"curve 0", "P-256", "P-384", "P-521", "Curve25519"};
  return c <= 4 ? names[c] : "curve ?";
}

unsigned field_length(uint8_t opcode, uint8_t c) { return opcode == kOpX25519 ? 32 : Model::field_bytes(c); }
uint64_t padded(uint64_t bytes) { return (bytes + 15) / 16 * 16; }
bool all_zero(const Bytes& bytes) {
  return std::all_of(bytes.begin(), bytes.end(), [](uint8_t byte) { return byte == 0; });
}

// the specified span, or a generous bound per curve while the T_SEQ table is empty
uint64_t ecc_timeout(uint8_t opcode, uint8_t c, unsigned jobs = 1) {
  uint64_t seq = 0;
  if (timing::ecc_seq(opcode, c, &seq))
    return (2 * (timing::ecc_fill(opcode, c) + 1 + seq + timing::ecc_drain(opcode, c)) + 20000) * jobs;
  static const uint64_t bound[5] = {0, 800000, 1600000, 4000000, 800000};
  return bound[c <= 4 ? c : 0] * jobs;
}

// cycles from t0 to the middle of the scalar multiplication
uint64_t into_ladder(uint8_t opcode, uint8_t c) {
  uint64_t seq = 0;
  bool known = timing::ecc_seq(opcode, c, &seq);
  return timing::ecc_fill(opcode, c) + 1 + (known ? seq / 2 : 20000);
}

void begin(Bench& b, unsigned rings = 1) {
  start(b, rings);
  b.model.support(kOpEcdh);
  b.model.support(kOpX25519);
}

void final_checks(Bench& b) {
  b.check_rings();
  b.check_counters();
  b.check_irq();
}

Bytes hex_bytes(const std::string& text) {
  Bytes out;
  for (size_t i = 0; i + 1 < text.size(); i += 2) out.push_back(uint8_t(std::stoi(text.substr(i, 2), nullptr, 16)));
  return out;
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

Bytes reversed(Bytes bytes) {
  std::reverse(bytes.begin(), bytes.end());
  return bytes;
}

Bytes bn_be(const BIGNUM* value, size_t bytes) {
  Bytes out(bytes, 0);
  if (BN_num_bytes(value) <= int(bytes)) BN_bn2binpad(value, out.data(), int(bytes));
  return out;
}

// OpenSSL references
EC_GROUP* nist_group(uint8_t c) {
  static const int nids[4] = {0, NID_X9_62_prime256v1, NID_secp384r1, NID_secp521r1};
  return EC_GROUP_new_by_curve_name(nids[c]);
}

struct Point {
  Bytes x, y;
};

// x then y, each F bytes big-endian from a 16-byte boundary
Bytes point_field(const Point& q) {
  Bytes out(padded(q.x.size()) + q.y.size(), 0);
  std::copy(q.x.begin(), q.x.end(), out.begin());
  std::copy(q.y.begin(), q.y.end(), out.begin() + padded(q.x.size()));
  return out;
}

BIGNUM* random_bits(std::mt19937_64& rng, unsigned bits) {
  Bytes bytes((bits + 7) / 8);
  for (auto& byte : bytes) byte = uint8_t(rng());
  BIGNUM* value = BN_bin2bn(bytes.data(), int(bytes.size()), nullptr);
  BN_mask_bits(value, int(bits));
  return value;
}

// a scalar in 1 to n-1
Bytes random_scalar(Bench& b, uint8_t c) {
  EC_GROUP* group = nist_group(c);
  const BIGNUM* n = EC_GROUP_get0_order(group);
  BN_CTX* ctx = BN_CTX_new();
  BIGNUM* d = random_bits(b.rng(), unsigned(BN_num_bits(n)) + 64);
  BN_mod(d, d, n, ctx);
  if (BN_is_zero(d)) BN_one(d);
  Bytes out = bn_be(d, Model::field_bytes(c));
  BN_clear_free(d);
  BN_CTX_free(ctx);
  EC_GROUP_free(group);
  return out;
}

// k G for a random k
Point random_point(Bench& b, uint8_t c) {
  EC_GROUP* group = nist_group(c);
  BN_CTX* ctx = BN_CTX_new();
  BIGNUM* k = BN_bin2bn(random_scalar(b, c).data(), int(Model::field_bytes(c)), nullptr);
  EC_POINT* q = EC_POINT_new(group);
  EC_POINT_mul(group, q, k, nullptr, nullptr, ctx);
  BIGNUM* x = BN_new();
  BIGNUM* y = BN_new();
  EC_POINT_get_affine_coordinates(group, q, x, y, ctx);
  Point out{bn_be(x, Model::field_bytes(c)), bn_be(y, Model::field_bytes(c))};
  for (BIGNUM* value : {k, x, y}) BN_free(value);
  EC_POINT_free(q);
  BN_CTX_free(ctx);
  EC_GROUP_free(group);
  return out;
}

// x of d Q by EC_POINT_mul, empty when OpenSSL refuses the point
Bytes openssl_ecdh(uint8_t c, const Point& q, const Bytes& d) {
  EC_GROUP* group = nist_group(c);
  BN_CTX* ctx = BN_CTX_new();
  BIGNUM* x = BN_bin2bn(q.x.data(), int(q.x.size()), nullptr);
  BIGNUM* y = BN_bin2bn(q.y.data(), int(q.y.size()), nullptr);
  BIGNUM* k = BN_bin2bn(d.data(), int(d.size()), nullptr);
  EC_POINT* peer = EC_POINT_new(group);
  EC_POINT* shared = EC_POINT_new(group);
  Bytes out;
  if (EC_POINT_set_affine_coordinates(group, peer, x, y, ctx) == 1 &&
      EC_POINT_mul(group, shared, nullptr, peer, k, ctx) == 1 && !EC_POINT_is_at_infinity(group, shared) &&
      EC_POINT_get_affine_coordinates(group, shared, x, y, ctx) == 1)
    out = bn_be(x, Model::field_bytes(c));
  for (BIGNUM* value : {x, y, k}) BN_clear_free(value);
  EC_POINT_free(peer);
  EC_POINT_free(shared);
  BN_CTX_free(ctx);
  EC_GROUP_free(group);
  return out;
}

// EVP_PKEY_X25519 derive on little-endian k and u, empty when OpenSSL refuses (an all-zero result)
Bytes openssl_x25519(const Bytes& k, const Bytes& u) {
  EVP_PKEY* own = EVP_PKEY_new_raw_private_key(EVP_PKEY_X25519, nullptr, k.data(), k.size());
  EVP_PKEY* peer = EVP_PKEY_new_raw_public_key(EVP_PKEY_X25519, nullptr, u.data(), u.size());
  EVP_PKEY_CTX* ctx = own ? EVP_PKEY_CTX_new(own, nullptr) : nullptr;
  Bytes out(32, 0);
  size_t length = out.size();
  bool ok = ctx && peer && EVP_PKEY_derive_init(ctx) == 1 && EVP_PKEY_derive_set_peer(ctx, peer) == 1 &&
            EVP_PKEY_derive(ctx, out.data(), &length) == 1 && length == 32;
  EVP_PKEY_CTX_free(ctx);
  EVP_PKEY_free(own);
  EVP_PKEY_free(peer);
  return ok ? out : Bytes{};
}

Bytes random_bytes(Bench& b, size_t count) {
  Bytes out(count);
  for (auto& byte : out) byte = uint8_t(b.rng()());
  return out;
}

// a u below 2^255 that OpenSSL accepts (not of low order)
Bytes random_u(Bench& b) {
  Bytes u = random_bytes(b, 32);
  u[31] &= 0x7f;
  return u;
}

// 32 little-endian bytes of a big-endian value
Bytes le32(const BIGNUM* value) {
  Bytes out(32, 0);
  BN_bn2lebinpad(value, out.data(), 32);
  return out;
}

BIGNUM* x25519_p() {
  BIGNUM* p = BN_new();
  BN_set_bit(p, 255);
  BN_sub_word(p, 19);
  return p;
}

struct LowOrder {
  Bytes u;
  std::string what;
};

// u-coordinates whose multiples by 8 vanish: 0, 1 and p-1 (orders 2 and 4), the same plus p, and the two points
// of order 8 from the curve equation. A point P of order 8 on v^2 = u^3 + A u^2 + u has 2P of order 4, and the
// doubling u(2P) = (u^2 - 1)^2 / (4u (u^2 + A u + 1)) equals s = 1 or -1 there. With t = u + 1/u that is
// t^2 - 4 s t - 4 - 4 s A = 0, and then u^2 - t u + 1 = 0.
std::vector<LowOrder> low_order_u(Bench& b) {
  BN_CTX* ctx = BN_CTX_new();
  BIGNUM* p = x25519_p();
  std::vector<LowOrder> out;
  BIGNUM* value = BN_new();
  auto add = [&](const BIGNUM* v, const char* what) { out.push_back({le32(v), what}); };
  BN_zero(value);
  add(value, "u = 0");
  BN_one(value);
  add(value, "u = 1");
  BN_sub(value, p, BN_value_one());
  add(value, "u = p - 1");
  add(p, "u = p");
  BN_add(value, p, BN_value_one());
  add(value, "u = p + 1");

  BIGNUM* a = BN_new();
  BN_set_word(a, 486662);
  BIGNUM* inv2 = BN_new();
  BIGNUM* two = BN_new();
  BN_set_word(two, 2);
  BN_mod_inverse(inv2, two, p, ctx);
  std::set<std::string> found;
  for (int s : {1, -1}) {
    // t = 2 s +- sqrt(4 + 4 + 4 s A) / 2 ... written as t = 2 s +- 2 sqrt(2 + s A)
    BIGNUM* radicand = BN_new();
    BN_copy(radicand, a);
    if (s < 0) BN_mod_sub(radicand, p, radicand, p, ctx);
    BN_mod_add(radicand, radicand, two, p, ctx);
    BIGNUM* root = BN_mod_sqrt(nullptr, radicand, p, ctx);
    BN_free(radicand);
    if (!root) {
      ERR_clear_error();
      continue;
    }
    for (int sign_t : {1, -1}) {
      BIGNUM* t = BN_new();
      BN_mod_add(t, root, root, p, ctx);
      if (sign_t < 0) BN_mod_sub(t, p, t, p, ctx);
      BIGNUM* two_s = BN_new();
      BN_set_word(two_s, 2);
      if (s < 0) BN_mod_sub(two_s, p, two_s, p, ctx);
      BN_mod_add(t, t, two_s, p, ctx);
      // u = (t +- sqrt(t^2 - 4)) / 2
      BIGNUM* disc = BN_new();
      BIGNUM* four = BN_new();
      BN_set_word(four, 4);
      BN_mod_sqr(disc, t, p, ctx);
      BN_mod_sub(disc, disc, four, p, ctx);
      BIGNUM* droot = BN_mod_sqrt(nullptr, disc, p, ctx);
      if (!droot) ERR_clear_error();
      for (int sign_u : {1, -1}) {
        if (!droot) break;
        BIGNUM* u = BN_new();
        BN_copy(u, droot);
        if (sign_u < 0) BN_mod_sub(u, p, u, p, ctx);
        BN_mod_add(u, u, t, p, ctx);
        BN_mod_mul(u, u, inv2, p, ctx);
        // only points on the curve itself: the twist has no point of order 8
        BIGNUM* rhs = BN_new();
        BIGNUM* tmp = BN_new();
        BN_mod_add(rhs, u, a, p, ctx);
        BN_mod_mul(rhs, rhs, u, p, ctx);
        BN_mod_add(rhs, rhs, BN_value_one(), p, ctx);
        BN_mod_mul(rhs, rhs, u, p, ctx);
        BIGNUM* v = BN_mod_sqrt(nullptr, rhs, p, ctx);
        if (!v) ERR_clear_error();
        bool on_curve = v && (BN_mod_sqr(tmp, v, p, ctx), BN_cmp(tmp, rhs) == 0);
        std::string key = hex_of(le32(u));
        if (on_curve && found.insert(key).second) add(u, "order 8");
        BN_free(v);
        BN_free(rhs);
        BN_free(tmp);
        BN_free(u);
      }
      for (BIGNUM* x : {t, two_s, disc, four, droot}) BN_free(x);
    }
    BN_free(root);
  }
  b.check(found.size() == 2, "the curve equation gave %zu u-coordinates of order 8, two expected", found.size());
  for (BIGNUM* x : {p, value, a, inv2, two}) BN_free(x);
  BN_CTX_free(ctx);
  return out;
}

// the RFC 7748 vectors of the case file: name, k, u, output
struct Vector {
  std::string name;
  Bytes k, u, output;
};

std::vector<Vector> rfc7748_vectors(Bench& b) {
  const char* path = "dv/tests/fixtures/rfc7748_vectors.txt";
  std::ifstream file(path);
  std::vector<Vector> out;
  if (!b.check(bool(file), "cannot open %s", path)) return out;
  std::string line;
  unsigned number = 0;
  while (std::getline(file, line)) {
    number++;
    line = line.substr(0, line.find('#'));
    std::istringstream fields(line);
    Vector v;
    std::string k, u, output;
    if (!(fields >> v.name)) continue;
    bool ok = bool(fields >> k >> u >> output) && k.size() == 64 && u.size() == 64 && output.size() == 64;
    if (!b.check(ok, "%s:%u: expected a name and three 32-byte hex fields", path, number)) continue;
    v.k = hex_bytes(k);
    v.u = hex_bytes(u);
    v.output = hex_bytes(output);
    out.push_back(v);
  }
  b.check(out.size() == 7, "%s holds %zu vectors, seven expected", path, out.size());
  return out;
}

// a job with its expectation from OpenSSL and the specification, apart from the model
struct EccJob {
  Job* job = nullptr;
  uint8_t opcode = kOpEcdh;
  uint8_t curve = 1;
  uint64_t src0 = 0;
  uint64_t keyptr = 0;
  uint64_t dst = 0;
  unsigned dst_bytes = 0;
  uint8_t code = kOk;
  Bytes result;
  Bytes stale;
  bool slot_key = false;
  std::string what;
};

// a key left empty takes the scalar from the slot
EccJob place_ecc_at(Bench& b, unsigned r, uint8_t opcode, uint8_t c, uint64_t src0, uint64_t keyptr, uint64_t dst,
                    const Bytes& input, const Bytes& key, uint8_t slot, uint8_t flags = 0) {
  EccJob job;
  job.opcode = opcode;
  job.curve = c;
  job.src0 = src0;
  job.keyptr = keyptr;
  job.dst = dst;
  job.dst_bytes = field_length(opcode, c);
  job.slot_key = key.empty();
  if (!input.empty()) b.put(src0, input);
  if (!key.empty()) b.put(keyptr, key);
  // the padding of the last beat is stale as well, the engine must leave it
  job.stale = random_bytes(b, padded(job.dst_bytes));
  b.put(dst, job.stale);
  job.stale.resize(job.dst_bytes);

  Descriptor desc;
  desc.opcode = opcode;
  desc.cls = c;
  desc.flags = uint8_t(flags | (key.empty() ? 0 : kFlagKeyInline));
  desc.slot = slot;
  desc.tag = uint32_t(b.rng()());
  desc.keyptr = keyptr;
  desc.src0 = src0;
  desc.src1 = b.rng()() & ~uint64_t(15);
  desc.src2 = b.rng()() & ~uint64_t(15);
  desc.dst = dst;
  job.job = b.place(r, desc);
  return job;
}

EccJob place_ecc(Bench& b, unsigned r, uint8_t opcode, uint8_t c, const Bytes& input, const Bytes& key,
                 uint8_t slot = 0, uint8_t flags = 0) {
  uint64_t src0 = b.alloc(r, input.size());
  // a slot job's KEYPTR points at memory no field covers, so a read of it is caught
  uint64_t keyptr = b.alloc(r, key.empty() ? 80 : key.size());
  uint64_t dst = b.alloc(r, field_length(opcode, c));
  return place_ecc_at(b, r, opcode, c, src0, keyptr, dst, input, key, slot, flags);
}

EccJob place_ecdh(Bench& b, unsigned r, uint8_t c, const Point& q, const Bytes& d, uint8_t slot, uint8_t code,
                  const std::string& what) {
  EccJob job = place_ecc(b, r, kOpEcdh, c, point_field(q), d, slot);
  job.code = code;
  job.what = what;
  return job;
}

EccJob place_x25519(Bench& b, unsigned r, const Bytes& u, const Bytes& k, uint8_t slot, uint8_t code,
                    const std::string& what) {
  EccJob job = place_ecc(b, r, kOpX25519, 4, u, k, slot);
  job.code = code;
  job.what = what;
  return job;
}

// code and destination against the test's own expectation
void expect(Bench& b, const EccJob& job) {
  const char* what = job.what.c_str();
  if (!b.check(job.job->done, "%s: no completion record", what)) return;
  if (!b.check(job.job->code == job.code, "%s: %s completed with %s, expected %s", what, curve_name(job.curve),
               code_name(job.job->code), code_name(job.code)))
    return;
  Bytes seen = b.get(job.dst, job.dst_bytes);
  // the memory drops a burst it answers with an error, so a WRITE_BUS destination holds no defined value
  if (job.code == kWriteBus) {
  } else if (job.code == kOk)
    b.check(seen == job.result, "%s: destination %s, expected %s", what, hex_of(seen).c_str(),
            hex_of(job.result).c_str());
  else
    b.check(all_zero(seen), "%s: destination of the failed job is not zeros", what);
  Bytes tail = b.get(job.dst + job.dst_bytes, padded(job.dst_bytes) - job.dst_bytes);
  Bytes stale_tail(tail.size());
  for (size_t i = 0; i < tail.size(); i++) stale_tail[i] = b.reference().read_byte(job.dst + job.dst_bytes + i);
  b.check(tail == stale_tail, "%s: the padding after the destination field was written", what);
}

// spans per opcode and curve, single jobs only; all equal and equal to the model
class SpanBook {
 public:
  void add(const EccJob& job) {
    if (!job.job->done || !job.job->first) return;
    char text[160];
    snprintf(text, sizeof text, "%s, %s key, %s", job.what.c_str(), job.slot_key ? "slot" : "inline",
             code_name(job.job->code));
    spans_[{job.opcode, job.curve}][job.job->span].push_back(text);
  }

  void report(Bench& b) {
    for (auto& [key, spans] : spans_) {
      auto [opcode, c] = key;
      const char* name = opcode == kOpX25519 ? "X25519" : "ECDH";
      uint64_t seq = 0;
      std::string why;
      bool known = timing::ecc_seq(opcode, c, &seq, &why);
      uint64_t model = timing::ecc_fill(opcode, c) + 1 + seq + timing::ecc_drain(opcode, c);
      size_t jobs = 0;
      for (auto& [span, whats] : spans) jobs += whats.size();
      if (spans.size() != 1) {
        std::string list;
        for (auto& [span, whats] : spans) list += " " + std::to_string(span) + " (" + whats.front() + ")";
        b.check(false, "%s %s: %zu different spans over %zu jobs:%s", name, curve_name(c), spans.size(), jobs,
                list.c_str());
      }
      uint64_t span = spans.begin()->first;
      if (known) {
        b.check(span == model, "%s %s: span %llu, model %llu", name, curve_name(c), (unsigned long long)span,
                (unsigned long long)model);
        b.info("%s %s: span %llu over %zu jobs, model %llu", name, curve_name(c), (unsigned long long)span, jobs,
               (unsigned long long)model);
      } else {
        b.check(false, "%s %s: span %llu over %zu jobs cannot be compared: %s", name, curve_name(c),
                (unsigned long long)span, jobs, why.c_str());
      }
    }
  }

 private:
  std::map<std::pair<uint8_t, uint8_t>, std::map<uint64_t, std::vector<std::string>>> spans_;
};

// one job alone, so its span is exact
void run_alone(Bench& b, EccJob& job, SpanBook* book = nullptr) {
  run(b, job.job->ring, 1, ecc_timeout(job.opcode, job.curve));
  expect(b, job);
  if (book) book->add(job);
}

// slot scalars over the key port, least significant word first
std::vector<uint64_t> key_words(uint8_t c, const Bytes& key) {
  Bytes le = c == 4 ? key : reversed(key);
  unsigned words = scalar_words(c);
  le.resize(8 * words, 0);
  std::vector<uint64_t> out(words, 0);
  for (unsigned w = 0; w < words; w++)
    for (int i = 7; i >= 0; i--) out[w] = out[w] << 8 | le[8 * w + i];
  return out;
}

// loads slot s with an ECC scalar and shares it with the model
bool load_scalar(Bench& b, uint8_t s, uint8_t c, const std::vector<uint64_t>& scalar, const char* what) {
  std::vector<uint64_t> words{key_header(kKeyEcc, c)};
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

// the model alone against OpenSSL, RFC 7748 and the curve equation
void ecc_model(Bench& b) {
  for (uint8_t c = 1; c <= 3; c++) {
    for (unsigned i = 0; i < 4; i++) {
      Point q = random_point(b, c);
      Bytes d = random_scalar(b, c);
      EccResult got = Model::ecdh(c, point_field(q), d);
      Bytes want = openssl_ecdh(c, q, d);
      b.check(got.code == kOk && got.result == want, "model ECDH %s differs from EC_POINT_mul", curve_name(c));
    }
    Point q = random_point(b, c);
    Bytes n = order_of(c), p = curve::prime(c);
    Bytes one(n.size(), 0);
    one.back() = 1;
    struct Case {
      Point q;
      Bytes d;
      uint8_t code;
      const char* what;
    };
    Bytes ones(n.size(), 0xff);
    std::vector<Case> cases = {
        {q, one, kOk, "d = 1"},
        {q, add_small(n, -1), kOk, "d = n - 1"},
        {q, Bytes(n.size(), 0), kBadScalar, "d = 0"},
        {q, n, kBadScalar, "d = n"},
        {q, ones, kBadScalar, "d all ones"},
        {{p, q.y}, one, kBadPoint, "x = p"},
        {{q.x, p}, one, kBadPoint, "y = p"},
        {{ones, q.y}, one, kBadPoint, "x all ones"},
        {{q.x, add_small(q.y, 1)}, one, kBadPoint, "y + 1"},
        {{Bytes(n.size(), 0), Bytes(n.size(), 0)}, one, kBadPoint, "x = y = 0"},
        {{q.x, add_small(q.y, 1)}, Bytes(n.size(), 0), kBadPoint, "y + 1 and d = 0"},
    };
    for (const Case& test : cases) {
      EccResult got = Model::ecdh(c, point_field(test.q), test.d);
      b.check(got.code == test.code, "model ECDH %s %s: %s, expected %s", curve_name(c), test.what,
              code_name(got.code), code_name(test.code));
      if (test.code == kOk)
        b.check(got.result == openssl_ecdh(c, test.q, test.d) && got.result == q.x,
                "model ECDH %s %s: x differs from OpenSSL or from x of Q", curve_name(c), test.what);
      else
        b.check(all_zero(got.result), "model ECDH %s %s: result not zero", curve_name(c), test.what);
    }
  }

  for (unsigned i = 0; i < 16; i++) {
    Bytes k = random_bytes(b, 32), u = random_u(b);
    EccResult got = Model::x25519(k, u);
    Bytes want = openssl_x25519(k, u);
    b.check(got.code == kOk && got.result == want, "model X25519 differs from OpenSSL for k %s u %s",
            hex_of(k).c_str(), hex_of(u).c_str());
    Bytes high = u;
    high[31] |= 0x80;
    b.check(Model::x25519(k, high).result == got.result, "model X25519 does not ignore bit 255 of u");
  }
  for (const Vector& v : rfc7748_vectors(b)) {
    EccResult got = Model::x25519(v.k, v.u);
    b.check(got.code == kOk && got.result == v.output, "model X25519 %s gives %s", v.name.c_str(),
            hex_of(got.result).c_str());
    Bytes masked = v.u;
    masked[31] &= 0x7f;
    b.check(openssl_x25519(v.k, masked) == v.output, "OpenSSL X25519 %s disagrees with the case file",
            v.name.c_str());
  }
  Bytes nine(32, 0);
  nine[0] = 9;
  BIGNUM* p = x25519_p();
  BIGNUM* above = BN_new();
  BN_add_word(BN_copy(above, p), 9);
  Bytes k = random_bytes(b, 32);
  b.check(Model::x25519(k, le32(above)).result == Model::x25519(k, nine).result, "model X25519: p + 9 is not 9");
  for (const LowOrder& low : low_order_u(b)) {
    EccResult got = Model::x25519(random_bytes(b, 32), low.u);
    b.check(got.code == kCheckFailed && all_zero(got.result), "model X25519 %s: %s", low.what.c_str(),
            code_name(got.code));
    b.check(openssl_x25519(random_bytes(b, 32), low.u).empty(), "OpenSSL accepts the low-order %s",
            low.what.c_str());
  }

  // l and l' prime, l the order of u = 9
  BN_CTX* ctx = BN_CTX_new();
  Bytes l = curve::order(4);
  BIGNUM* order = BN_bin2bn(l.data(), 32, nullptr);
  Bytes factor = curve::blind_factor(4);
  BIGNUM* blind = BN_bin2bn(factor.data(), int(factor.size()), nullptr);
  BIGNUM* twist = BN_new();
  BIGNUM* rest = BN_new();
  BN_div(twist, rest, blind, order, ctx);
  b.check(BN_is_zero(rest) && BN_rshift(twist, twist, 3) && BN_check_prime(twist, ctx, nullptr) == 1 &&
              BN_check_prime(order, ctx, nullptr) == 1,
          "8 l l' is not a product of the primes l and l' with 8");
  // 8 l + 4 l' = 2 (p + 1)
  BIGNUM* sum = BN_new();
  BIGNUM* twice = BN_new();
  BN_lshift(sum, order, 3);
  BN_lshift(rest, twist, 2);
  BN_add(sum, sum, rest);
  BN_copy(twice, p);
  BN_add_word(twice, 1);
  BN_lshift1(twice, twice);
  b.check(BN_cmp(sum, twice) == 0, "8 l + 4 l' differs from 2 (p + 1)");
  b.check(all_zero(Model::x25519_ladder(l, reversed(nine))), "the model ladder does not give l 9 = O");
  b.check(Model::x25519_ladder(add_small(l, 1), reversed(nine)) == reversed(nine),
          "the model ladder does not give (l + 1) 9 = 9");
  for (BIGNUM* value : {p, above, order, blind, twist, rest, sum, twice}) BN_free(value);
  BN_CTX_free(ctx);

  // the blinded scalar is base + r factor in whole words
  Bytes base = random_scalar(b, 3), n = order_of(3);
  uint64_t r = b.rng()();
  Bytes blinded = Model::blinded(base, n, r, 10);
  b.check(blinded.size() % 8 == 0 && blinded.size() >= 80, "blinded P-521 scalar of %zu bytes", blinded.size());

  // what the model predicts for a decoded job, and the state of the specified T_SEQ table
  for (uint8_t opcode : {kOpEcdh, kOpX25519})
    for (uint8_t c = opcode == kOpX25519 ? 4 : 1; c <= (opcode == kOpX25519 ? 4 : 3); c++) {
      uint64_t seq = 0;
      std::string why;
      bool known = timing::ecc_seq(opcode, c, &seq, &why);
      b.info("%s %s: T_FILL %llu, T_VAL 1, T_DRAIN %llu, entropy words %u, T_SEQ %s",
             opcode == kOpX25519 ? "X25519" : "ECDH", curve_name(c),
             (unsigned long long)timing::ecc_fill(opcode, c), (unsigned long long)timing::ecc_drain(opcode, c),
             Model::entropy_words(opcode, c), known ? std::to_string(seq).c_str() : why.c_str());
    }
  b.check(timing::ecc_fill(kOpEcdh, 1) == 180 && timing::ecc_fill(kOpEcdh, 3) == 198 &&
              timing::ecc_fill(kOpX25519, 4) == 176 && timing::ecc_drain(kOpEcdh, 2) == 102 &&
              timing::ecc_drain(kOpX25519, 4) == 100,
          "fill and drain terms differ from the beats table");
}

// ECDH at every curve, inline and slot keys, against EC_POINT_mul
void ecc_ecdh(Bench& b, bool full) {
  b.keys().seed(b.rng()());
  begin(b);
  SpanBook book;
  // one random job a curve inline and one from a slot, ecc-ecdh-full two of each on P-256
  unsigned p256_jobs = full ? 2u : 1u;
  for (uint8_t c = 1; c <= 3; c++) {
    for (unsigned i = 0; i < (c == 1 ? p256_jobs : 1u); i++) {
      Point q = random_point(b, c);
      Bytes d = random_scalar(b, c);
      EccJob job = place_ecdh(b, 0, c, q, d, 0, kOk, std::string("ECDH inline ") + curve_name(c));
      job.result = openssl_ecdh(c, q, d);
      run_alone(b, job, &book);
    }
    Bytes d = random_scalar(b, c);
    uint8_t s = uint8_t(c - 1);
    if (!load_scalar(b, s, c, key_words(c, d), "ECDH scalar")) continue;
    for (unsigned i = 0; i < (c == 1 ? p256_jobs : 1u); i++) {
      Point q = random_point(b, c);
      EccJob job = place_ecdh(b, 0, c, q, {}, s, kOk, std::string("ECDH slot ") + curve_name(c));
      job.result = openssl_ecdh(c, q, d);
      run_alone(b, job, &book);
    }
  }
  book.report(b);
  final_checks(b);
}

// one inline ECDH job on P-256, short enough for the gate-level netlist
void ecc_ecdh_p256(Bench& b) {
  b.keys().seed(b.rng()());
  begin(b);
  SpanBook book;
  Point q = random_point(b, 1);
  Bytes d = random_scalar(b, 1);
  EccJob job = place_ecdh(b, 0, 1, q, d, 0, kOk, "ECDH inline P-256");
  job.result = openssl_ecdh(1, q, d);
  run_alone(b, job, &book);
  book.report(b);
  final_checks(b);
}

// X25519 against EVP derive and the RFC 7748 vectors, inline and slot keys
void ecc_x25519(Bench& b, bool full) {
  b.keys().seed(b.rng()());
  begin(b);
  SpanBook book;
  // one random job inline and one from the slot, ecc-x25519-full three and two
  for (unsigned i = 0; i < (full ? 3u : 1u); i++) {
    Bytes k = random_bytes(b, 32), u = random_u(b);
    EccJob job = place_x25519(b, 0, u, k, 0, kOk, "X25519 inline");
    job.result = openssl_x25519(k, u);
    run_alone(b, job, &book);
  }
  for (const Vector& v : rfc7748_vectors(b)) {
    EccJob job = place_x25519(b, 0, v.u, v.k, 0, kOk, "X25519 " + v.name);
    job.result = v.output;
    run_alone(b, job, &book);
  }

  // bit 255 of u ignored, u at or above p reduced
  Bytes k = random_bytes(b, 32), u = random_u(b);
  Bytes high = u;
  high[31] |= 0x80;
  EccJob top_bit = place_x25519(b, 0, high, k, 0, kOk, "X25519 u with bit 255 set");
  top_bit.result = openssl_x25519(k, u);
  run_alone(b, top_bit, &book);
  BIGNUM* p = x25519_p();
  BN_add_word(p, 9);
  Bytes nine(32, 0);
  nine[0] = 9;
  EccJob above = place_x25519(b, 0, le32(p), k, 0, kOk, "X25519 u = p + 9");
  above.result = openssl_x25519(k, nine);
  run_alone(b, above, &book);
  BN_free(p);

  Bytes slot_k = random_bytes(b, 32);
  if (load_scalar(b, 3, 4, key_words(4, slot_k), "X25519 scalar")) {
    for (unsigned i = 0; i < (full ? 2u : 1u); i++) {
      Bytes peer = random_u(b);
      EccJob job = place_x25519(b, 0, peer, {}, 3, kOk, "X25519 slot");
      job.result = openssl_x25519(slot_k, peer);
      run_alone(b, job, &book);
    }
  }
  book.report(b);
  final_checks(b);
}

// public rejections and their codes, low-order u, and valid edge scalars, with equal spans
void ecc_reject(Bench& b, const std::set<uint8_t>& curves, bool full = true) {
  begin(b);
  SpanBook book;
  for (uint8_t c = 1; c <= 3; c++) {
    if (!curves.count(c)) continue;
    Point q = random_point(b, c);
    Bytes n = order_of(c), p = curve::prime(c);
    size_t bytes = n.size();
    Bytes one(bytes, 0), zero(bytes, 0), ones(bytes, 0xff);
    one.back() = 1;
    Bytes d = random_scalar(b, c);
    struct Case {
      Point q;
      Bytes d;
      uint8_t code;
      const char* what;
    };
    std::vector<Case> cases;
    if (c == 1) {
      // a scalar whose shared x has a zero top byte, so the leading result byte is 0
      Bytes small_x;
      do small_x = random_scalar(b, c);
      while (openssl_ecdh(c, q, small_x)[0] != 0);
      cases = {{q, one, kOk, "d = 1"},
               {q, small_x, kOk, "x of d Q below 2^248"},
               {q, add_small(n, -1), kOk, "d = n - 1"},
               {q, zero, kBadScalar, "d = 0"},
               {q, n, kBadScalar, "d = n"},
               {q, ones, kBadScalar, "d all ones"},
               {{p, q.y}, d, kBadPoint, "x = p"},
               {{q.x, p}, d, kBadPoint, "y = p"},
               {{ones, q.y}, d, kBadPoint, "x all ones"},
               {{q.x, add_small(q.y, 1)}, d, kBadPoint, "Q off the curve"},
               {{zero, zero}, d, kBadPoint, "x = y = 0"},
               {{q.x, add_small(q.y, 1)}, zero, kBadPoint, "Q off the curve and d = 0"}};
    } else {
      Bytes beyond(bytes, 0);
      beyond[0] = c == 3 ? 0x02 : 0;
      if (c != 3) beyond = ones;
      cases = {{{q.x, add_small(q.y, 1)}, d, kBadPoint, "Q off the curve"},
               {q, n, kBadScalar, "d = n"},
               {{beyond, q.y}, d, kBadPoint, "x at or above p, inside the field bytes"}};
      // test-top-ecc-spans rejects a point off the curve with a slot key on these curves
      if (!full) cases.erase(cases.begin());
    }
    for (const Case& test : cases) {
      EccJob job = place_ecdh(b, 0, c, test.q, test.d, 0, test.code,
                              std::string("ECDH ") + curve_name(c) + " " + test.what);
      if (test.code == kOk) job.result = openssl_ecdh(c, test.q, test.d);
      b.check(test.code != kOk || job.result == Model::ecdh(c, point_field(test.q), test.d).result,
              "%s: model and OpenSSL disagree", job.what.c_str());
      run_alone(b, job, &book);
    }
  }

  if (curves.count(4)) {
    for (const LowOrder& low : low_order_u(b)) {
      EccJob job =
          place_x25519(b, 0, low.u, random_bytes(b, 32), 0, kCheckFailed, "X25519 low order " + low.what);
      run_alone(b, job, &book);
    }
    Bytes one_high(32, 0);
    one_high[0] = 1;
    one_high[31] = 0x80;
    EccJob masked = place_x25519(b, 0, one_high, random_bytes(b, 32), 0, kCheckFailed, "X25519 u = 2^255 + 1");
    run_alone(b, masked, &book);
    Bytes k = random_bytes(b, 32), u = random_u(b);
    EccJob valid = place_x25519(b, 0, u, k, 0, kOk, "X25519 random u");
    valid.result = openssl_x25519(k, u);
    run_alone(b, valid, &book);
  }
  book.report(b);
  final_checks(b);
}

// per curve: valid and rejected inputs with inline and slot keys, and a slot of another curve
void ecc_spans(Bench& b, bool full) {
  b.keys().seed(b.rng()());
  begin(b);
  SpanBook book;
  for (uint8_t c = 1; c <= 4; c++) {
    bool x = c == 4;
    uint8_t s = uint8_t(c - 1), other = uint8_t(4 + c % 4);
    Bytes key = x ? random_bytes(b, 32) : random_scalar(b, c);
    bool loaded = load_scalar(b, s, c, key_words(c, key), "scalar");
    uint8_t other_curve = uint8_t(c % 4 + 1);
    Bytes other_key = other_curve == 4 ? random_bytes(b, 32) : random_scalar(b, other_curve);
    loaded &= load_scalar(b, other, other_curve, key_words(other_curve, other_key), "scalar of another curve");
    if (!loaded) continue;

    auto job_for = [&](const Bytes& k, uint8_t slot, bool bad_input, uint8_t code, const std::string& what) {
      std::string name = std::string(curve_name(c)) + " " + what;
      if (x) {
        Bytes u = bad_input ? Bytes(32, 0) : random_u(b);
        EccJob job = place_x25519(b, 0, u, k, slot, code, name);
        if (code == kOk) job.result = openssl_x25519(k.empty() ? key : k, u);
        return job;
      }
      Point q = random_point(b, c);
      if (bad_input) q.y = add_small(q.y, 1);
      EccJob job = place_ecdh(b, 0, c, q, k, slot, code, name);
      if (code == kOk) job.result = openssl_ecdh(c, q, k.empty() ? key : k);
      return job;
    };
    Bytes fresh = x ? random_bytes(b, 32) : random_scalar(b, c);
    uint8_t rejected = x ? kCheckFailed : kBadPoint;
    // P-384 and P-521 run only the cases that test-top-ecc-ecdh and test-top-ecc-reject-wide leave out
    bool wide = c == 2 || c == 3;
    std::vector<EccJob> jobs;
    if (!wide) {
      jobs.push_back(job_for(fresh, 0, false, kOk, "valid, inline key"));
      run_alone(b, jobs.back(), &book);
      jobs.push_back(job_for({}, s, false, kOk, "valid, slot key"));
      run_alone(b, jobs.back(), &book);
      jobs.push_back(job_for(fresh, 0, true, rejected, "rejected, inline key"));
      run_alone(b, jobs.back(), &book);
    }
    jobs.push_back(job_for({}, s, true, rejected, "rejected, slot key"));
    run_alone(b, jobs.back(), &book);
    // the slot of another curve on P-384 and P-521 runs in ecc-spans-full
    if (!wide || full) {
      jobs.push_back(job_for({}, other, false, kKeySlot, "slot of another curve"));
      run_alone(b, jobs.back(), &book);
    }
    if (c == 1) {
      // a slot scalar of n is refused by the scalar check
      if (load_scalar(b, s, c, key_words(c, order_of(c)), "scalar n")) {
        jobs.push_back(job_for({}, s, false, kBadScalar, "slot scalar n"));
        run_alone(b, jobs.back(), &book);
      }
    }
  }
  book.report(b);
  final_checks(b);
}

// a silent DRBG gives ENTROPY_STALL with zeros, words that arrive later let the same jobs pass
void ecc_entropy(Bench& b) {
  begin(b);
  b.check_spans = false;
  b.model.entropy_code = kEntropyStall;
  Point q = random_point(b, 1);
  Bytes d = random_scalar(b, 1);
  EccJob ecdh = place_ecdh(b, 0, 1, q, d, 0, kEntropyStall, "starved ECDH P-256");
  run(b, 0, 1, ecc_timeout(kOpEcdh, 1) + 4 * kEntropyStallBound);
  expect(b, ecdh);
  if (ecdh.job->done) b.info("starved ECDH P-256: span %llu", (unsigned long long)ecdh.job->span);
  Bytes k = random_bytes(b, 32), u = random_u(b);
  EccJob x = place_x25519(b, 0, u, k, 0, kEntropyStall, "starved X25519");
  run(b, 0, 1, ecc_timeout(kOpX25519, 4) + 4 * kEntropyStallBound);
  expect(b, x);

  RsaJob public_job = place_rsa(b, 0, 1, random_rsa(b.rng(), 1));
  run(b, 0, 1, rsa_timeout(1, 1));
  b.check(public_job.job->code == kOk, "RSA_PUBLIC with a starved DRBG posted %s", code_name(public_job.job->code));

  b.entropy().stall = 0;
  b.model.entropy_code = kOk;
  b.check_spans = true;
  b.tick(200);
  EccJob retry = place_ecc_at(b, 0, kOpEcdh, 1, ecdh.src0, ecdh.keyptr, ecdh.dst, point_field(q), d, 0);
  retry.what = "ECDH retry after ENTROPY_STALL";
  retry.result = openssl_ecdh(1, q, d);
  run_alone(b, retry);
  EccJob x_retry = place_x25519(b, 0, u, k, 0, kOk, "X25519 retry after ENTROPY_STALL");
  x_retry.result = openssl_x25519(k, u);
  run_alone(b, x_retry);
  final_checks(b);
}

// SLVERR and DECERR on operand reads and a result write: the job's code, zeros, the span, then a clean retry
void ecc_bus(Bench& b) {
  b.keys().seed(b.rng()());
  begin(b);
  AxiMemory& memory = b.memory();
  Bytes slot_k = random_bytes(b, 32);
  bool loaded = load_scalar(b, 0, 4, key_words(4, slot_k), "X25519 scalar");

  Point q = random_point(b, 1);
  Bytes d = random_scalar(b, 1);
  EccJob y_error = place_ecdh(b, 0, 1, q, d, 0, kReadBus, "ECDH with SLVERR on y");
  memory.faults.read[y_error.src0 + 32 + 16] = kRespSlvErr;
  run_alone(b, y_error);
  memory.faults.read.clear();

  Bytes k = random_bytes(b, 32), u = random_u(b);
  EccJob key_error = place_x25519(b, 0, u, k, 0, kReadBus, "X25519 with DECERR on k");
  memory.faults.read[key_error.keyptr + 16] = kRespDecErr;
  run_alone(b, key_error);
  memory.faults.read.clear();

  Point off = q;
  off.y = add_small(q.y, 1);
  EccJob both = place_ecdh(b, 0, 1, off, d, 0, kReadBus, "ECDH off the curve with SLVERR on d");
  memory.faults.read[both.keyptr] = kRespSlvErr;
  run_alone(b, both);
  memory.faults.read.clear();

  if (loaded) {
    EccJob slot_error = place_x25519(b, 0, u, {}, 0, kReadBus, "X25519 on a slot with SLVERR on u");
    memory.faults.read[slot_error.src0 + 16] = kRespSlvErr;
    run_alone(b, slot_error);
    memory.faults.read.clear();
  }

  EccJob write_error = place_ecdh(b, 0, 1, q, d, 0, kWriteBus, "ECDH with SLVERR on the second result beat");
  memory.faults.write[write_error.dst + 16] = kRespSlvErr;
  run_alone(b, write_error);
  memory.faults.write.clear();

  EccJob retry = place_ecc_at(b, 0, kOpEcdh, 1, y_error.src0, y_error.keyptr, y_error.dst, point_field(q), d, 0);
  retry.what = "ECDH retry after the bus errors";
  retry.result = openssl_ecdh(1, q, d);
  run_alone(b, retry);
  final_checks(b);
}

// the model predicted the job from the slot at its decode; a zeroize or reload since then refuses it
void expect_refused(Bench& b, EccJob& job) {
  job.code = kKeySlot;
  JobPrediction& p = job.job->pred;
  if (!job.job->fetched || p.early) return;
  p.code = kKeySlot;
  p.dst_data.assign(job.dst_bytes, 0);
  p.dst_checked = true;
  b.reference().write(job.dst, p.dst_data);
}

uint32_t slot_status(Bench& b, unsigned s) { return b.read(uint16_t(reg::kSlotStatus + 4 * s)); }

// zeroize and reload of an ECC slot against queued and running jobs
void ecc_slots(Bench& b) {
  b.keys().seed(b.rng()());
  begin(b);
  Bytes d = random_scalar(b, 1), fresh = random_scalar(b, 1);
  uint8_t s = 2;

  // zeroize once the job holds the lock: the job completes with the old scalar and the slot stays empty
  if (load_scalar(b, s, 1, key_words(1, d), "P-256 scalar")) {
    Point q = random_point(b, 1);
    EccJob running = place_ecdh(b, 0, 1, q, {}, s, kOk, "ECDH slot zeroized after its key copy");
    running.result = openssl_ecdh(1, q, d);
    b.doorbell(0, 1);
    bool locked = b.wait_until([&] { return running.job->done || (slot_status(b, s) & slot_bits::kLocked); },
                               ecc_timeout(kOpEcdh, 1));
    b.check(locked && !running.job->done, "SLOT_STATUS[%u] never showed the slot locked by its ECDH job", s);
    b.expect_write(reg::kSlotZeroize, 1u << s, kRespOkay, "SLOT_ZEROIZE with the ECDH job running");
    b.model.slots[s] = SlotKey{};
    b.wait_jobs(ecc_timeout(kOpEcdh, 1));
    expect(b, running);
    b.check(!(slot_status(b, s) & slot_bits::kValid), "slot %u valid after its zeroize", s);
    EccJob after = place_ecdh(b, 0, 1, random_point(b, 1), {}, s, kKeySlot, "ECDH on the zeroized slot");
    run_alone(b, after);
  }

  // zeroize between the decode and the key copy of a job queued behind a long one
  if (load_scalar(b, s, 1, key_words(1, d), "P-256 scalar again")) {
    RsaJob ahead = place_rsa(b, 0, 8, random_rsa(b.rng(), 8));
    EccJob queued = place_ecdh(b, 0, 1, random_point(b, 1), {}, s, kKeySlot, "ECDH slot zeroized before its copy");
    b.doorbell(0, 2);
    bool decoded = b.wait_until([&] { return queued.job->fetched; }, 4000);
    b.check(decoded && !ahead.job->done, "ECDH slot job not decoded behind the class 8 job");
    b.expect_write(reg::kSlotZeroize, 1u << s, kRespOkay, "SLOT_ZEROIZE with the ECDH job queued");
    b.model.slots[s] = SlotKey{};
    expect_refused(b, queued);
    b.wait_jobs(rsa_timeout(8, 1) + ecc_timeout(kOpEcdh, 1));
    b.check(ahead.job->code == kOk, "class 8 job ahead posted %s", code_name(ahead.job->code));
    expect(b, queued);
  }

  // a reload while a decoded job waits: that job fails, the next one uses the new scalar
  if (load_scalar(b, s, 1, key_words(1, d), "P-256 scalar before the reload")) {
    RsaJob ahead = place_rsa(b, 0, 8, random_rsa(b.rng(), 8));
    EccJob queued = place_ecdh(b, 0, 1, random_point(b, 1), {}, s, kKeySlot, "ECDH slot reloaded before its copy");
    b.doorbell(0, 2);
    bool decoded = b.wait_until([&] { return queued.job->fetched; }, 4000);
    b.check(decoded && !ahead.job->done, "ECDH slot job not decoded behind the class 8 job");
    bool reloaded = load_scalar(b, s, 1, key_words(1, fresh), "P-256 reload");
    b.check(!ahead.job->done, "the reload did not finish while the class 8 job ran");
    if (reloaded) expect_refused(b, queued);
    b.wait_jobs(rsa_timeout(8, 1) + ecc_timeout(kOpEcdh, 1));
    expect(b, queued);
    Point q = random_point(b, 1);
    EccJob next = place_ecdh(b, 0, 1, q, {}, s, kOk, "ECDH on the reloaded slot");
    next.result = openssl_ecdh(1, q, fresh);
    run_alone(b, next);
  }
  final_checks(b);
}

// ring abort, engine abort and reset in the middle of the scalar multiplication
void ecc_aborts(Bench& b) {
  // ring abort: the job runs its schedule with the gate shut and writes zeros, the other ring is served
  begin(b, 2);
  Point q = random_point(b, 1);
  Bytes d = random_scalar(b, 1);
  EccJob running = place_ecdh(b, 0, 1, q, d, 0, kAborted, "ECDH P-256 under a ring abort");
  Bytes k = random_bytes(b, 32), u = random_u(b);
  EccJob neighbour = place_x25519(b, 1, u, k, 0, kOk, "X25519 on the other ring");
  neighbour.result = openssl_x25519(k, u);
  b.doorbell(0, 1);
  b.doorbell(1, 1);
  b.wait_until([&] { return running.job->fetched; }, 2000);
  b.tick(unsigned(into_ladder(kOpEcdh, 1)));
  b.check(!running.job->done, "ring abort: the job ended before the abort");
  b.abort_ring(0);
  bool done = b.wait_until([&] { return b.read(reg::ring(0, reg::kRingCtrl)) == 0; }, ecc_timeout(kOpEcdh, 1, 2));
  b.check(done, "ring abort did not complete");
  b.ring(0).aborting = false;
  b.ring(0).enabled = false;
  b.wait_jobs(ecc_timeout(kOpX25519, 4, 2));
  expect(b, running);
  expect(b, neighbour);
  b.check(b.enable_ring(0) == kRespOkay, "ring 0 enable after the abort");
  EccJob again = place_ecdh(b, 0, 1, q, d, 0, kOk, "ECDH after the ring abort");
  again.result = openssl_ecdh(1, q, d);
  run_alone(b, again);
  final_checks(b);

  // engine abort: no record and no write, the job runs again from its descriptor
  begin(b, 1);
  EccJob flying = place_ecdh(b, 0, 1, q, d, 0, kOk, "ECDH P-256 after an engine abort");
  flying.result = openssl_ecdh(1, q, d);
  b.doorbell(0, 1);
  b.wait_until([&] { return flying.job->fetched; }, 2000);
  b.tick(unsigned(into_ladder(kOpEcdh, 1)));
  b.check(!flying.job->done, "engine abort: the job ended before the abort");
  b.engine_abort();
  bool idle = b.wait_until(
      [&] {
        uint32_t status = b.read(reg::kStatus);
        return !(status & reg::kStatusAborting) && (status & reg::kStatusDmaIdle);
      },
      ecc_timeout(kOpEcdh, 1));
  b.check(idle, "ABORTING did not clear with DMA_IDLE set");
  b.check(b.ring(0).tail == 0, "a record was posted after the engine abort");
  b.check(b.get(flying.dst, flying.dst_bytes) == flying.stale, "engine abort in the ladder wrote the destination");
  b.engine_abort_settled();
  b.check(b.enable_ring(0) == kRespOkay, "ring 0 enable after the engine abort");
  b.wait_jobs(ecc_timeout(kOpEcdh, 1));
  expect(b, flying);
  final_checks(b);

  // reset in the ladder: nothing written, the engine answers in the first cycle after it, the job runs again
  for (uint8_t opcode : {kOpEcdh, kOpX25519}) {
    begin(b, 1);
    bool x = opcode == kOpX25519;
    uint8_t c = x ? 4 : 1;
    EccJob cut = x ? place_x25519(b, 0, u, k, 0, kOk, "X25519 cut by reset")
                   : place_ecdh(b, 0, 1, q, d, 0, kOk, "ECDH cut by reset");
    b.doorbell(0, 1);
    b.wait_until([&] { return cut.job->fetched; }, 2000);
    b.tick(unsigned(into_ladder(opcode, c)));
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
    b.check(b.memory().reads_outstanding() == 0 && b.memory().writes_outstanding() == 0, "bursts survived reset");
    b.check(b.get(cut.dst, cut.dst_bytes) == cut.stale, "reset in the ladder wrote the destination");
    b.configure_ring(0, standard_ring(0));
    b.check(b.enable_ring(0) == kRespOkay, "ring 0 enable after reset");
    b.model.support(kOpEcdh);
    b.model.support(kOpX25519);
    EccJob after = place_ecc_at(b, 0, opcode, c, cut.src0, cut.keyptr, cut.dst, x ? u : point_field(q), x ? k : d, 0);
    after.what = x ? "X25519 after reset" : "ECDH after reset";
    after.result = x ? openssl_x25519(k, u) : openssl_ecdh(1, q, d);
    run_alone(b, after);
    final_checks(b);
  }
}

// ECC jobs on two rings with slot and inline keys, register reads throughout, DRBG stalls
void ecc_scan(Bench& b) {
  b.keys().seed(b.rng()());
  b.entropy().stall = 0.2;
  begin(b, 2);
  Bytes slot_d = random_scalar(b, 1), slot_k = random_bytes(b, 32);
  bool loaded = load_scalar(b, 0, 1, key_words(1, slot_d), "P-256 scalar");
  loaded &= load_scalar(b, 1, 4, key_words(4, slot_k), "X25519 scalar");
  std::vector<EccJob> jobs;
  for (unsigned i = 0; i < 6; i++) {
    unsigned r = i % 2;
    bool slot = loaded && (i == 1 || i == 2 || i == 5);
    if (i % 2 == 0) {
      uint8_t c = i == 4 ? 2 : 1;
      Point q = random_point(b, c);
      Bytes d = slot && c == 1 ? Bytes{} : random_scalar(b, c);
      jobs.push_back(place_ecdh(b, r, c, q, d, 0, kOk, "scanned ECDH"));
      jobs.back().result = openssl_ecdh(c, q, d.empty() ? slot_d : d);
    } else {
      Bytes u = random_u(b), k = slot ? Bytes{} : random_bytes(b, 32);
      jobs.push_back(place_x25519(b, r, u, k, 1, kOk, "scanned X25519"));
      jobs.back().result = openssl_x25519(k.empty() ? slot_k : k, u);
    }
  }
  b.doorbell(0, 3);
  b.doorbell(1, 3);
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
      ecc_timeout(kOpEcdh, 2, 8));
  b.wait_jobs(ecc_timeout(kOpEcdh, 2, 2));
  for (const EccJob& job : jobs) expect(b, job);
  b.check(most > 100, "only %zu scalar and blinded-scalar words tracked by the scanner", most);
  b.check(b.job_secret_words() == 0, "%zu words still tracked after the jobs", b.job_secret_words());
  b.info("words tracked at most %zu, register reads %u, write beats scanned %llu", most, reads,
         (unsigned long long)(b.memory().write_beats() - beats));
  final_checks(b);
}

// queued ECC jobs on two rings at random latencies with rejections (outside make test)
void ecc_random(Bench& b) {
  b.keys().seed(b.rng()());
  begin(b, 2);
  Bytes slot_d = random_scalar(b, 1);
  bool loaded = load_scalar(b, 2, 1, key_words(1, slot_d), "P-256 scalar");
  for (unsigned round = 0; round < 2; round++) {
    AxiMemoryConfig config = b.memory().config;
    config.read_latency = 1 + unsigned(b.rng()() % 32);
    config.write_latency = 1 + unsigned(b.rng()() % 32);
    // the span rule assumes memory that holds ready high, so spans are not judged under stalls
    double pressure = round == 1 ? 0.2 : 0;
    config.ar_stall = config.aw_stall = config.w_stall = config.r_stall = config.b_stall = pressure;
    b.check_spans = pressure == 0;
    b.memory().configure(config);
    std::vector<EccJob> jobs;
    for (unsigned i = 0; i < 6; i++) {
      unsigned r = unsigned(b.rng()() % 2);
      unsigned kind = unsigned(b.rng()() % 4);
      if (kind == 3) {
        Bytes u = random_u(b), k = random_bytes(b, 32);
        bool low = b.rng()() % 4 == 0;
        if (low) u = Bytes(32, 0);
        jobs.push_back(place_x25519(b, r, u, k, 0, low ? kCheckFailed : kOk, "random X25519"));
        if (!low) jobs.back().result = openssl_x25519(k, u);
        continue;
      }
      uint8_t c = uint8_t(1 + kind % 3);
      Point q = random_point(b, c);
      bool slot = loaded && c == 1 && b.rng()() % 2;
      bool off = b.rng()() % 4 == 0;
      Bytes d = slot ? Bytes{} : random_scalar(b, c);
      Point input = q;
      if (off) input.y = add_small(q.y, 1);
      jobs.push_back(place_ecdh(b, r, c, input, d, 2, off ? kBadPoint : kOk, "random ECDH"));
      if (!off) jobs.back().result = openssl_ecdh(c, q, slot ? slot_d : d);
    }
    // RSA_PUBLIC jobs between them, whose operand banks clear in the same 386 cycles
    std::vector<Job*> public_jobs;
    for (unsigned i = 0; i < 2; i++) public_jobs.push_back(place_rsa(b, i, 1, random_rsa(b.rng(), 1)).job);
    unsigned count[2] = {0, 0};
    for (const EccJob& job : jobs) count[job.job->ring]++;
    for (Job* job : public_jobs) count[job->ring]++;
    for (unsigned r = 0; r < 2; r++)
      if (count[r]) b.doorbell(r, count[r]);
    b.wait_jobs(ecc_timeout(kOpEcdh, 3, 6));
    for (const EccJob& job : jobs) expect(b, job);
    for (Job* job : public_jobs) b.check(job->done && job->code == kOk, "RSA_PUBLIC among the ECC jobs posted %s",
                                         job->done ? code_name(job->code) : "nothing");
  }
  final_checks(b);
}

// ECDH per curve and X25519, measured span beside the model
void ecc_cycles(Bench& b) {
  begin(b);
  b.info("%-8s %-11s %-10s %-10s", "opcode", "curve", "measured", "model");
  for (uint8_t c = 1; c <= 4; c++) {
    bool x = c == 4;
    uint8_t opcode = x ? kOpX25519 : kOpEcdh;
    EccJob job;
    if (x) {
      Bytes k = random_bytes(b, 32), u = random_u(b);
      job = place_x25519(b, 0, u, k, 0, kOk, "X25519");
      job.result = openssl_x25519(k, u);
    } else {
      Point q = random_point(b, c);
      Bytes d = random_scalar(b, c);
      job = place_ecdh(b, 0, c, q, d, 0, kOk, std::string("ECDH ") + curve_name(c));
      job.result = openssl_ecdh(c, q, d);
    }
    run_alone(b, job);
    uint64_t seq = 0;
    std::string model = "unspecified";
    if (timing::ecc_seq(opcode, c, &seq))
      model = std::to_string(timing::ecc_fill(opcode, c) + 1 + seq + timing::ecc_drain(opcode, c));
    b.info("%-8s %-11s %-10llu %-10s", x ? "X25519" : "ECDH", curve_name(c),
           (unsigned long long)(job.job->done ? job.job->span : 0), model.c_str());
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
  std::string name;
  std::string path;
  unsigned bit = 0;
  uint64_t offset = 0;
  uint8_t code = 0;
  unsigned cause = 0;
  std::string description;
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

bool cause_of(const std::string& text, unsigned* cause) {
  static const char* names[] = {"", "STATE", "COUNTER", "SWAP", "ECC", "GATE", "PARITY", "CMD"};
  for (unsigned c = 1; c < 8; c++)
    if (text == names[c]) {
      *cause = c;
      return true;
    }
  char* end = nullptr;
  unsigned long value = strtoul(text.c_str(), &end, 0);
  if (text.empty() || *end || value == 0 || value > 0xff) return false;
  *cause = unsigned(value);
  return true;
}

// name, path, bit, cycle offset from the sequencer start, expected code, then an optional alarm cause and a
// description that may name the cause instead; commas count as separators
bool read_upsets(const std::string& path, std::vector<Upset>* upsets, std::string* error) {
  std::ifstream file(path);
  if (!file) {
    *error = "cannot open " + path + ": the sequencer's flip points are not listed yet";
    return false;
  }
  std::string text;
  unsigned line = 0;
  while (std::getline(file, text)) {
    line++;
    text = text.substr(0, text.find('#'));
    // commas separate the leading fields and the cause, the rest of the description keeps its own
    size_t at = 0;
    for (unsigned field = 0; field < 6 && at < text.size(); field++) {
      at = text.find_first_not_of(" \t,", at);
      if (at == std::string::npos) break;
      size_t end = text.find_first_of(" \t,", at);
      if (end == std::string::npos) break;
      if (text[end] == ',') text[end] = ' ';
      at = end;
    }
    std::istringstream fields(text);
    Upset upset;
    upset.line = line;
    std::string bit, offset, code;
    if (!(fields >> upset.name)) continue;
    char* end = nullptr;
    bool ok = bool(fields >> upset.path >> bit >> offset >> code);
    if (ok) {
      upset.bit = unsigned(strtoul(bit.c_str(), &end, 0));
      ok = !bit.empty() && !*end;
    }
    if (ok) {
      upset.offset = strtoull(offset.c_str(), &end, 0);
      ok = !offset.empty() && !*end;
    }
    ok = ok && code_of(code, &upset.code);
    if (!ok) {
      *error = path + ":" + std::to_string(line) + ": expected a name, a path, a bit, a cycle offset and a code";
      return false;
    }
    std::string next;
    if (fields >> next) {
      if (!cause_of(next, &upset.cause)) upset.description = next;
    }
    std::string rest;
    std::getline(fields, rest);
    upset.description += rest;
    // a cause may also be named in the description as "cause 0xNN"
    size_t named = upset.description.find("cause 0x");
    if (!upset.cause && named != std::string::npos)
      cause_of(upset.description.substr(named + 6, 4), &upset.cause);
    upsets->push_back(upset);
  }
  if (upsets->empty()) {
    *error = path + " lists no flip point";
    return false;
  }
  return true;
}

// one flip into a P-256 ECDH job, or an X25519 job for an x25519_ row, at a cycle counted from the
// sequencer's start
void upset_round(Bench& b, const Upset& upset) {
  begin(b);
  b.check_spans = true;
  b.alarm_expected = upset.code == kFault;
  const bool x25519 = upset.name.rfind("x25519_", 0) == 0;
  const uint8_t opcode = x25519 ? kOpX25519 : kOpEcdh;
  const uint8_t curve = x25519 ? curve::kCurve25519 : curve::kP256;
  EccJob job = x25519 ? place_x25519(b, 0, random_u(b), random_bytes(b, 32), 0, upset.code, "upset " + upset.name)
                      : place_ecdh(b, 0, 1, random_point(b, 1), random_scalar(b, 1), 0, upset.code,
                                   "upset " + upset.name);
  b.doorbell(0, 1);
  b.wait_until([&] { return job.job->fetched; }, 2000);
  if (!b.check(job.job->fetched, "line %u: the job was not fetched", upset.line)) return;
  job.job->pred.code = upset.code;
  job.job->pred.dst_data.assign(job.dst_bytes, 0);
  b.reference().write(job.dst, job.job->pred.dst_data);
  if (upset.code == kFault) b.check_spans = false;

  Signal target;
  if (!b.check(target.resolve(upset.path), "line %u: '%s' does not resolve in the built model", upset.line,
               upset.path.c_str()))
    return;
  uint64_t at = job.job->t0 + timing::ecc_fill(opcode, curve) + 1 + upset.offset;
  if (!b.check(at >= b.cycle(), "line %u: cycle offset %llu lies before the present cycle", upset.line,
               (unsigned long long)upset.offset))
    return;
  b.tick(unsigned(at - b.cycle()));
  std::string error;
  if (!b.check(!job.job->done, "line %u: the job ended before the flip", upset.line)) return;
  bool flipped = target.flip({upset.bit}, &error);
  if (!b.check(flipped, "line %u: %s", upset.line, error.c_str())) return;
  b.info("line %u: flipped bit %u of %s at sequencer start + %llu (%s)", upset.line, upset.bit,
         target.path().c_str(), (unsigned long long)upset.offset, upset.description.c_str());

  Signal alarm, cause;
  b.check(alarm.resolve("alarm") && cause.resolve("alarm_cause"), "alarm pins do not resolve");
  b.wait_jobs(ecc_timeout(opcode, curve));
  expect(b, job);
  if (upset.code == kFault) {
    b.check(alarm.low_bits() == 1, "line %u: no alarm after the flip", upset.line);
    if (upset.cause)
      b.check(cause.low_bits() == upset.cause, "line %u: alarm_cause 0x%02llx, expected 0x%02x", upset.line,
              (unsigned long long)cause.low_bits(), upset.cause);
    else
      b.info("line %u: alarm cause 0x%02llx", upset.line, (unsigned long long)cause.low_bits());
  } else {
    b.check(alarm.low_bits() == 0, "line %u: alarm raised, cause 0x%02llx", upset.line,
            (unsigned long long)cause.low_bits());
  }
  b.alarm_expected = false;
}

void ecc_upsets(Bench& b) {
  std::vector<Upset> upsets;
  std::string error;
  bool listed = read_upsets(plusarg("ecc-upsets=", "dv/tests/cases/ecc_upsets.txt"), &upsets, &error);
  if (!b.check(listed, "%s", error.c_str())) return;
  // the ecdsa_ rows need ECDSA jobs and run in tests_ecdsa.cpp
  unsigned rounds = 0;
  for (const Upset& upset : upsets) {
    if (upset.name.rfind("ecdsa_", 0) == 0) continue;
    upset_round(b, upset);
    rounds++;
  }
  b.check(rounds > 0, "no ECDH or X25519 row in the upset list");
}

// the ECC sequencer's commands to the arithmetic complex and to its file, by cycle from the descriptor read;
// the swap rails are data by design and are left out
struct Command {
  uint64_t at = 0;
  std::vector<uint64_t> fields;
  bool operator==(const Command& other) const { return at == other.at && fields == other.fields; }
};

const char* const kPortFields[] = {"cmd_unit", "cmd_op", "cmd_m",   "cmd_a",  "cmd_b",  "cmd_n",
                                   "cmd_d",    "cmd_sel", "cmd_yone", "cmd_imm"};
const char* const kFileFields[] = {"frf_unit", "frf_op", "frf_q", "frf_m", "frf_d", "frf_a", "frf_b", "frf_k",
                                   "frf_addr", "frf_mm", "frf_sel"};

// runs one job alone and returns its commands; an empty list means the job or a signal failed
std::vector<Command> traced_run(Bench& b, EccJob& job) {
  std::vector<Command> trace;
  Signal port_valid, file_valid;
  std::vector<Signal> port(std::size(kPortFields)), file(std::size(kFileFields));
  bool ok = port_valid.resolve("u_ecc.u_seq.cmd_valid") && file_valid.resolve("u_ecc.u_seq.frf_valid");
  for (size_t i = 0; i < port.size(); i++) ok &= port[i].resolve(std::string("u_ecc.u_seq.") + kPortFields[i]);
  for (size_t i = 0; i < file.size(); i++) ok &= file[i].resolve(std::string("u_ecc.u_seq.") + kFileFields[i]);
  if (!b.check(ok, "%s: a command signal of the ECC sequencer does not resolve", job.what.c_str())) return trace;
  b.doorbell(job.job->ring, 1);
  bool done = b.wait_until(
      [&] {
        // the command signals are settled in the cycle that the bench is about to clock
        if (port_valid.low_bits()) {
          Command c{b.cycle(), {0}};
          for (Signal& s : port) c.fields.push_back(s.low_bits());
          trace.push_back(c);
        }
        if (file_valid.low_bits()) {
          Command c{b.cycle(), {1}};
          for (Signal& s : file) c.fields.push_back(s.low_bits());
          trace.push_back(c);
        }
        return job.job->done;
      },
      ecc_timeout(job.opcode, job.curve));
  if (!b.check(done, "%s: no completion", job.what.c_str())) return {};
  b.wait_jobs(ecc_timeout(job.opcode, job.curve));
  expect(b, job);
  for (Command& c : trace) c.at -= job.job->t0;
  return trace;
}

// scalars 1, n - 1 and a random one (X25519: clamped 0, all ones and a random one) give the same span and
// the same commands in the same cycles
void ecc_trace(Bench& b) {
  begin(b);
  for (uint8_t c : {uint8_t(1), uint8_t(4)}) {
    bool x = c == 4;
    std::vector<std::pair<Bytes, std::string>> scalars;
    if (x) {
      scalars = {{Bytes(32, 0), "k = 0 before clamping"}, {Bytes(32, 0xff), "k all ones"},
                 {random_bytes(b, 32), "random k"}};
    } else {
      Bytes one(32, 0);
      one[31] = 1;
      scalars = {{one, "d = 1"}, {add_small(order_of(c), -1), "d = n - 1"}, {random_scalar(b, c), "random d"}};
    }
    std::vector<Command> first;
    uint64_t first_span = 0;
    std::string first_name;
    for (auto& [k, what] : scalars) {
      std::string name = std::string(curve_name(c)) + " " + what;
      EccJob job;
      if (x) {
        Bytes u = random_u(b);
        job = place_x25519(b, 0, u, k, 0, kOk, name);
        job.result = openssl_x25519(k, u);
      } else {
        Point q = random_point(b, c);
        job = place_ecdh(b, 0, c, q, k, 0, kOk, name);
        job.result = openssl_ecdh(c, q, k);
      }
      std::vector<Command> trace = traced_run(b, job);
      if (!b.check(!trace.empty(), "%s: no commands recorded", name.c_str())) return;
      if (first.empty()) {
        first = trace;
        first_span = job.job->span;
        first_name = name;
        b.info("%s: %zu commands, span %llu", name.c_str(), trace.size(), (unsigned long long)first_span);
        continue;
      }
      b.check(job.job->span == first_span, "%s: span %llu, %s took %llu", name.c_str(),
              (unsigned long long)job.job->span, first_name.c_str(), (unsigned long long)first_span);
      size_t i = 0;
      while (i < trace.size() && i < first.size() && trace[i] == first[i]) ++i;
      bool same = i == trace.size() && i == first.size();
      if (same) {
        b.info("%s: the same %zu commands in the same cycles as %s", name.c_str(), trace.size(), first_name.c_str());
      } else {
        b.check(false, "%s: command %zu differs from %s (cycle %llu against %llu)", name.c_str(), i,
                first_name.c_str(), (unsigned long long)(i < trace.size() ? trace[i].at : 0),
                (unsigned long long)(i < first.size() ? first[i].at : 0));
      }
    }
  }
  final_checks(b);
}

#endif

}  // namespace

const std::vector<TestCase>& ecc_test_cases() {
  static const std::vector<TestCase> cases = {
      {"ecc-model", nullptr, ecc_model},
      {"ecc-ecdh", nullptr, [](Bench& b) { ecc_ecdh(b, false); }},
      {"ecc-ecdh-full", nullptr, [](Bench& b) { ecc_ecdh(b, true); }},
      {"ecc-ecdh-p256", nullptr, ecc_ecdh_p256},
      {"ecc-x25519", nullptr, [](Bench& b) { ecc_x25519(b, false); }},
      {"ecc-x25519-full", nullptr, [](Bench& b) { ecc_x25519(b, true); }},
      {"ecc-reject", nullptr, [](Bench& b) { ecc_reject(b, {1, 4}); }},
      {"ecc-reject-wide", nullptr, [](Bench& b) { ecc_reject(b, {2, 3}, false); }},
      {"ecc-reject-wide-full", nullptr, [](Bench& b) { ecc_reject(b, {2, 3}); }},
      {"ecc-spans", nullptr, [](Bench& b) { ecc_spans(b, false); }},
      {"ecc-spans-full", nullptr, [](Bench& b) { ecc_spans(b, true); }},
      {"ecc-entropy", [](BenchOptions& options) { options.entropy_stall = 1.0; }, ecc_entropy},
      {"ecc-bus", nullptr, ecc_bus},
      {"ecc-slots", nullptr, ecc_slots},
      {"ecc-aborts", nullptr, ecc_aborts},
      {"ecc-scan", nullptr, ecc_scan},
      {"ecc-random", nullptr, ecc_random},
      {"ecc-cycles", nullptr, ecc_cycles},
#ifdef RPK_FAULT_BUILD
      {"ecc-upsets", nullptr, ecc_upsets},
      {"ecc-trace", nullptr, ecc_trace},
#endif
  };
  return cases;
}

}  // namespace rpk
