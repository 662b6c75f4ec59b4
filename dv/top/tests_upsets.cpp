#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/ecdsa.h>
#include <openssl/evp.h>
#include <openssl/obj_mac.h>

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <functional>
#include <sstream>
#include <string>
#include <vector>

#include "jobs.h"
#include "rpk_model_ecdsa.h"
#include "tests.h"

#ifdef RPK_FAULT_BUILD
#include "keys_fault.h"
#include "verilated.h"
#include "vpi_user.h"
#endif

namespace rpk {

namespace {

#ifdef RPK_FAULT_BUILD

using Bytes = std::vector<uint8_t>;

// one upset of dv/tests/cases/miss_upsets.txt
struct Row {
  unsigned line = 0;
  std::string name;
  std::string job;
  std::string path;
  std::vector<unsigned> bits;
  std::string base;
  uint64_t offset = 0;
  // every condition must hold in one cycle
  struct Arm {
    std::string path;
    uint64_t mask = ~uint64_t(0);
    uint64_t value = 0;
  };
  std::string arm;
  std::vector<Arm> arms;
  // FAULT with an alarm cause, or another code without the alarm
  uint8_t code = kOk;
  unsigned cause = 0;
  std::string description;
};

std::string plusarg(const char* name, const char* fallback) {
  std::string match = Verilated::threadContextp()->commandArgsPlusMatch(name);
  std::string prefix = std::string("+") + name;
  return match.size() > prefix.size() ? match.substr(prefix.size()) : fallback;
}

bool number(const std::string& text, uint64_t* value) {
  if (text.empty()) return false;
  char* end = nullptr;
  *value = strtoull(text.c_str(), &end, 0);
  return *end == '\0';
}

bool parse_outcome(const std::string& text, Row* row) {
  uint64_t cause = 0;
  if (text.rfind("FAULT:", 0) == 0) {
    row->code = kFault;
    if (!number(text.substr(6), &cause) || cause == 0 || cause > 0xff) return false;
    row->cause = unsigned(cause);
    return true;
  }
  for (unsigned c = 1; c < kCodes; c++)
    if (text == code_name(c) && c != kFault) {
      row->code = uint8_t(c);
      return true;
    }
  return false;
}

// name, job, register, bits, moment, arm, outcome, description
bool read_rows(const std::string& path, std::vector<Row>* rows, std::string* error) {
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
    std::istringstream fields(text);
    Row row;
    row.line = line;
    if (!(fields >> row.name)) continue;
    std::string where = path + ":" + std::to_string(line) + ": ";
    std::string bits, moment, outcome;
    if (!(fields >> row.job >> row.path >> bits >> moment >> row.arm >> outcome)) {
      *error = where + "expected a name, a job, a register, bits, a moment, an arm condition and an outcome";
      return false;
    }
    if (row.job != "crt" && row.job != "dh" && row.job != "x25519" && row.job != "ecdh" && row.job != "sign") {
      *error = where + "unknown job '" + row.job + "'";
      return false;
    }
    std::istringstream list(bits);
    std::string bit;
    while (std::getline(list, bit, ',')) {
      uint64_t value = 0;
      if (!number(bit, &value)) {
        *error = where + "bit '" + bit + "' is not a number";
        return false;
      }
      row.bits.push_back(unsigned(value));
    }
    size_t plus = moment.find('+');
    row.base = moment.substr(0, plus);
    if (plus == std::string::npos || (row.base != "t0" && row.base != "seq" && row.base != "drain") ||
        !number(moment.substr(plus + 1), &row.offset)) {
      *error = where + "moment '" + moment + "' is not t0+N, seq+N or drain+N";
      return false;
    }
    if (row.arm != "-") {
      std::istringstream conditions(row.arm);
      std::string condition;
      while (std::getline(conditions, condition, ',')) {
        Row::Arm arm;
        size_t equals = condition.find('=');
        size_t amp = condition.find('&');
        bool parsed = equals != std::string::npos && number(condition.substr(equals + 1), &arm.value);
        if (parsed && amp != std::string::npos && amp < equals)
          parsed = number(condition.substr(amp + 1, equals - amp - 1), &arm.mask);
        if (!parsed) {
          *error = where + "arm condition '" + condition + "' is not register=value or register&mask=value";
          return false;
        }
        arm.path = condition.substr(0, std::min(equals, amp));
        row.arms.push_back(arm);
      }
    }
    if (row.bits.empty() || !parse_outcome(outcome, &row)) {
      *error = where + "no bit, or outcome '" + outcome + "' is not FAULT:cause or a code name";
      return false;
    }
    std::getline(fields, row.description);
    size_t first = row.description.find_first_not_of(" \t");
    row.description = first == std::string::npos ? "" : row.description.substr(first);
    rows->push_back(row);
  }
  if (rows->empty()) {
    *error = path + " lists no upset";
    return false;
  }
  return true;
}

Bytes bn_be(const BIGNUM* value, size_t bytes) {
  Bytes out(bytes, 0);
  BN_bn2binpad(value, out.data(), int(bytes));
  return out;
}

Bytes random_bytes(Bench& b, size_t count) {
  Bytes out(count);
  for (auto& byte : out) byte = uint8_t(b.rng()());
  return out;
}

// a P-256 job: d below n, Q = k G, and x of d Q
struct EcdhInputs {
  Bytes d, point, x;
};

EcdhInputs ecdh_inputs(Bench& b) {
  EcdhInputs in;
  EC_GROUP* group = EC_GROUP_new_by_curve_name(NID_X9_62_prime256v1);
  BN_CTX* ctx = BN_CTX_new();
  const BIGNUM* n = EC_GROUP_get0_order(group);
  BIGNUM* d = random_below(b.rng(), n);
  BIGNUM* k = random_below(b.rng(), n);
  if (BN_is_zero(d)) BN_one(d);
  if (BN_is_zero(k)) BN_one(k);
  EC_POINT* q = EC_POINT_new(group);
  EC_POINT* shared = EC_POINT_new(group);
  BIGNUM* x = BN_new();
  BIGNUM* y = BN_new();
  EC_POINT_mul(group, q, k, nullptr, nullptr, ctx);
  EC_POINT_get_affine_coordinates(group, q, x, y, ctx);
  in.point.assign(64, 0);
  Bytes xb = bn_be(x, 32), yb = bn_be(y, 32);
  std::copy(xb.begin(), xb.end(), in.point.begin());
  std::copy(yb.begin(), yb.end(), in.point.begin() + 32);
  EC_POINT_mul(group, shared, nullptr, q, d, ctx);
  EC_POINT_get_affine_coordinates(group, shared, x, y, ctx);
  in.d = bn_be(d, 32);
  in.x = bn_be(x, 32);
  for (BIGNUM* value : {d, k, x, y}) BN_clear_free(value);
  EC_POINT_free(q);
  EC_POINT_free(shared);
  BN_CTX_free(ctx);
  EC_GROUP_free(group);
  return in;
}

// k and u little-endian, empty when OpenSSL refuses the pair
Bytes x25519_result(const Bytes& k, const Bytes& u) {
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

Bytes modexp(const Bytes& base, const Bytes& exponent, const Bytes& modulus) {
  BN_CTX* ctx = BN_CTX_new();
  BIGNUM* g = from_bytes(base);
  BIGNUM* x = from_bytes(exponent);
  BIGNUM* p = from_bytes(modulus);
  BIGNUM* y = BN_new();
  BN_mod_exp(y, g, x, p, ctx);
  Bytes out = to_bytes(y, modulus.size());
  for (BIGNUM* value : {g, x, p, y}) BN_clear_free(value);
  BN_CTX_free(ctx);
  return out;
}

// OpenSSL's verify of a P-256 signature, r then s, against Q = x then y
bool p256_signature_valid(const Bytes& digest, const Bytes& q, const Bytes& signature) {
  EC_GROUP* group = EC_GROUP_new_by_curve_name(NID_X9_62_prime256v1);
  EC_KEY* key = EC_KEY_new();
  EC_KEY_set_group(key, group);
  BIGNUM* x = BN_bin2bn(q.data(), 32, nullptr);
  BIGNUM* y = BN_bin2bn(q.data() + 32, 32, nullptr);
  int result = -1;
  if (signature.size() >= 64 && EC_KEY_set_public_key_affine_coordinates(key, x, y) == 1) {
    ECDSA_SIG* sig = ECDSA_SIG_new();
    ECDSA_SIG_set0(sig, BN_bin2bn(signature.data(), 32, nullptr), BN_bin2bn(signature.data() + 32, 32, nullptr));
    result = ECDSA_do_verify(digest.data(), int(digest.size()), sig, key);
    ECDSA_SIG_free(sig);
  }
  BN_free(x);
  BN_free(y);
  EC_KEY_free(key);
  EC_GROUP_free(group);
  return result == 1;
}

// The job of a row with an inline key, as the fault campaign runs it, and its result from OpenSSL. A signature
// depends on the nonce, so it is checked with OpenSSL's verify against Q instead.
struct Placed {
  Job* job = nullptr;
  uint64_t dst = 0;
  uint64_t dst_bytes = 0;
  Field pair;
  Bytes pair_before;
  Bytes openssl;
  Bytes digest;
  Bytes q;
  bool signature = false;
};

// the fault-free result of a placed job, as the model predicts it, against OpenSSL
bool openssl_agrees(const Placed& placed, const Bytes& predicted) {
  if (predicted.size() < placed.dst_bytes) return false;
  Bytes result(predicted.begin(), predicted.begin() + long(placed.dst_bytes));
  if (placed.signature) return p256_signature_valid(placed.digest, placed.q, result);
  return result == placed.openssl;
}

Placed place_row_job(Bench& b, const std::string& kind) {
  Placed placed;
  if (kind == "crt" || kind == "dh") {
    PrivateJob job;
    if (kind == "crt") {
      CrtKey key = make_crt_key(b.rng(), 1);
      BIGNUM* n = from_bytes(key.n);
      BIGNUM* c = random_below(b.rng(), n);
      Bytes message = to_bytes(c, key.n.size());
      BN_free(n);
      BN_free(c);
      job = place_private(b, 0, kOpRsaPrivateCrt, 1, message, crt_block(key, crt_pair_random(b.rng(), key)));
      placed.openssl = crt_expected(key, message);
    } else {
      DhKey key = make_dh_key(b.rng(), 1);
      if (!b.check(!key.prime.empty(), "no class 1 DH prime")) return placed;
      BIGNUM* p = from_bytes(key.prime);
      BIGNUM* g = random_below(b.rng(), p);
      Bytes base = to_bytes(g, key.prime.size());
      BN_free(p);
      BN_free(g);
      job = place_private(b, 0, kOpDhModexp, 1, base, dh_block(key, dh_pair_random(b.rng(), key)));
      placed.openssl = modexp(base, key.x, key.prime);
    }
    placed.job = job.job;
    placed.dst = job.dst;
    placed.dst_bytes = 64;
    placed.pair = job.pair;
    placed.pair_before = b.get(job.pair.addr, job.pair.bytes);
    return placed;
  }

  Bytes key, source;
  Descriptor desc;
  if (kind == "sign") {
    // the job takes its nonce words from the start of the entropy buffer, which the reset emptied
    const std::vector<uint64_t>& cycles = b.entropy().delivered_cycle;
    size_t words_from = cycles.size();
    while (words_from > 0 && cycles[words_from - 1] >= b.reset_release()) words_from--;
    Bench* bench = &b;
    b.model.sign_entropy = [bench, words_from](const Descriptor& d, std::vector<uint64_t>* words) {
      const std::vector<uint64_t>& delivered = bench->entropy().delivered;
      size_t need = ecdsa::nonce_words(d.cls);
      if (delivered.size() < words_from + need) return false;
      words->assign(delivered.begin() + long(words_from), delivered.begin() + long(words_from + need));
      return true;
    };
    EcdhInputs in = ecdh_inputs(b);
    key = in.d;
    source = random_bytes(b, 32);
    placed.digest = source;
    placed.q = ecdsa::public_point(1, key);
    placed.signature = true;
    desc.opcode = kOpEcdsaSign;
    desc.cls = 1;
    placed.dst_bytes = 64;
  } else if (kind == "ecdh") {
    EcdhInputs in = ecdh_inputs(b);
    key = in.d;
    source = in.point;
    placed.openssl = in.x;
    desc.opcode = kOpEcdh;
    desc.cls = 1;
  } else {
    key = random_bytes(b, 32);
    source = random_bytes(b, 32);
    source[31] &= 0x7f;
    placed.openssl = x25519_result(key, source);
    desc.opcode = kOpX25519;
    desc.cls = 4;
  }
  if (!placed.dst_bytes) placed.dst_bytes = 32;
  uint64_t src0 = b.alloc(0, source.size());
  uint64_t keyptr = b.alloc(0, key.size());
  placed.dst = b.alloc(0, placed.dst_bytes);
  b.put(src0, source);
  b.put(keyptr, key);
  b.put(placed.dst, random_bytes(b, placed.dst_bytes));
  desc.flags = kFlagKeyInline;
  desc.tag = uint32_t(b.rng()());
  desc.keyptr = keyptr;
  desc.src0 = src0;
  desc.src1 = b.rng()() & ~uint64_t(15);
  desc.src2 = b.rng()() & ~uint64_t(15);
  desc.dst = placed.dst;
  placed.job = b.place(0, desc);
  return placed;
}

// a hook ahead of the bench's own on every AXI write beat, removed with its scope
class BeatHook {
 public:
  using Callback = std::function<void(uint64_t addr)>;
  BeatHook(Bench& b, const Callback& hook) : memory_(b.memory()), previous_(b.memory().on_write_beat) {
    auto previous = previous_;
    memory_.on_write_beat = [hook, previous](uint64_t cycle, uint64_t addr, const uint8_t* data, uint16_t strobe) {
      hook(addr);
      previous(cycle, addr, data, strobe);
    };
  }
  BeatHook(const BeatHook&) = delete;
  BeatHook& operator=(const BeatHook&) = delete;
  ~BeatHook() { memory_.on_write_beat = previous_; }

 private:
  AxiMemory& memory_;
  std::function<void(uint64_t, uint64_t, const uint8_t*, uint16_t)> previous_;
};

// a register keeps its flipped bits, a net of logic is held flipped for one cycle, as a transient of its driver
bool transient(const std::string& path) {
  return path.size() < 4 || path.compare(path.size() - 4, 4, "_reg") != 0;
}

// The net must be forceable in dv/top/keys_fault.vlt. The flipped value is forced across one clock edge and then
// released, so its driver takes it back.
bool force_cycle(Bench& b, const Signal& target, const std::vector<unsigned>& bits, std::string* error) {
  vpiHandle handle = vpi_handle_by_name(const_cast<PLI_BYTE8*>(target.path().c_str()), nullptr);
  if (!handle) {
    *error = target.path() + " does not resolve";
    return false;
  }
  s_vpi_value value;
  value.format = vpiBinStrVal;
  vpi_get_value(handle, &value);
  std::string bits_now = value.value.str ? value.value.str : "";
  std::string flipped = bits_now;
  for (unsigned bit : bits) {
    if (bit >= flipped.size()) {
      *error = target.path() + " has " + std::to_string(flipped.size()) + " bits, bit " + std::to_string(bit) +
               " asked";
      return false;
    }
    char& c = flipped[flipped.size() - 1 - bit];
    c = c == '1' ? '0' : '1';
  }
  value.format = vpiBinStrVal;
  value.value.str = const_cast<PLI_BYTE8*>(flipped.c_str());
  vpi_put_value(handle, &value, nullptr, vpiForceFlag);
  s_vpi_value seen;
  seen.format = vpiBinStrVal;
  vpi_get_value(handle, &seen);
  bool taken = seen.value.str && std::string(seen.value.str) == flipped;
  b.tick();
  s_vpi_value released;
  released.format = vpiBinStrVal;
  vpi_put_value(handle, &released, nullptr, vpiReleaseFlag);
  if (!taken) *error = target.path() + " did not take the forced value";
  return taken;
}

// One flip into a job that runs alone, at its moment once the arm condition holds. The job must post the row's
// code, with the row's alarm cause for FAULT and without the alarm otherwise, zeros over its destination and its
// pair area kept. A job that posts nothing within the bound is a hang and fails.
void upset_round(Bench& b, const Row& row) {
  start(b, 1);
  Verilated::threadContextp()->assertOn(true);
  for (uint8_t opcode : {kOpRsaPrivateCrt, kOpDhModexp, kOpEcdh, kOpX25519, kOpEcdsaSign}) b.model.support(opcode);
  b.alarm_expected = false;
  b.check_spans = true;
  Placed placed = place_row_job(b, row.job);
  Job* job = placed.job;
  if (!job) return;
  const char* name = row.name.c_str();

  Signal target, alarm, cause;
  std::vector<Signal> arms(row.arms.size());
  bool named = b.check(target.resolve(row.path), "line %u: '%s' does not resolve", row.line, row.path.c_str());
  for (size_t i = 0; i < row.arms.size(); i++)
    named &= b.check(arms[i].resolve(row.arms[i].path), "line %u: arm '%s' does not resolve", row.line,
                     row.arms[i].path.c_str());
  named &= b.check(alarm.resolve("alarm") && cause.resolve("alarm_cause"), "alarm pins do not resolve");
  if (!named) return;

  // after the alarm the destination is written again with zeros from its first beat, so each beat counts once
  BeatHook rewrite(b, [job, &alarm](uint64_t addr) {
    if (!alarm.low_bits() || !job->pred.dst.holds_beat(addr)) return;
    auto it = job->dst_count.find(addr);
    if (it != job->dst_count.end() && it->second > 0) it->second--;
  });

  b.doorbell(0, 1);
  if (!b.check(b.wait_until([&] { return job->fetched; }, 4000), "%s: job never fetched", name)) return;
  const JobPrediction& p = job->pred;
  b.check(p.code == kOk && openssl_agrees(placed, p.dst_data), "%s: the model's fault-free result differs from OpenSSL",
          name);

  uint64_t from = job->t0 + (row.base == "t0" ? 0 : p.fill + p.val) + (row.base == "drain" ? p.seq : 0) + row.offset;
  uint64_t end = job->t0 + p.fill + p.val + p.seq + p.drain;
  // a job that the alarm meets before its fill has ended may hold no bank and then writes nothing
  if (!b.check(from >= job->t0 + p.fill && from < end,
               "%s: t0 + %llu lies outside the job's run (t0 + %llu to t0 + %llu)", name,
               (unsigned long long)(from - job->t0), (unsigned long long)p.fill, (unsigned long long)(end - job->t0)))
    return;
  b.tick(unsigned(from - b.cycle()));
  if (!row.arms.empty()) {
    auto met = [&] {
      for (size_t i = 0; i < row.arms.size(); i++)
        if ((arms[i].low_bits() & row.arms[i].mask) != row.arms[i].value) return false;
      return true;
    };
    bool armed = b.wait_until(met, end - b.cycle());
    if (!b.check(armed, "%s: %s never held before the job's end", name, row.arm.c_str())) return;
  }
  if (!b.check(!job->done, "%s: the job ended before the flip", name)) return;

  // the bound checkers hold invariants that the flipped register breaks, so they stay off until the next reset
  Verilated::threadContextp()->assertOn(false);
  b.alarm_expected = true;
  std::string error;
  uint64_t flipped_at = b.cycle();
  if (!b.check(transient(row.path) ? force_cycle(b, target, row.bits, &error) : target.flip(row.bits, &error),
               "%s: %s", name, error.c_str()))
    return;
  b.info("%s: flipped %s at t0 + %llu (T_FILL %llu, T_VAL %llu, T_SEQ %llu, T_DRAIN %llu)", name,
         target.path().c_str(), (unsigned long long)(flipped_at - job->t0), (unsigned long long)p.fill,
         (unsigned long long)p.val, (unsigned long long)p.seq, (unsigned long long)p.drain);
  job->pred.code = row.code;
  // a destination that fails its place check on the bus is written again, so the span grows
  b.check_spans = row.code != kFault && row.code != kIntegrity;

  // the rest of the schedule, the zeroization after an alarm and the rewrite, with room to spare
  uint64_t limit = end - b.cycle() + 4 * reg::kZeroizeBound + 20000;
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
      limit);
  if (!b.check(done, "%s: hang, no completion %llu cycles after the flip", name, (unsigned long long)limit)) return;

  Bytes dst = b.get(placed.dst, placed.dst_bytes);
  Bytes pair = placed.pair.bytes ? b.get(placed.pair.addr, placed.pair.bytes) : Bytes{};
  b.info("%s: %s, alarm %d cause 0x%02llx (%s)", name, code_name(job->code), alarmed,
         (unsigned long long)cause.low_bits(), row.description.c_str());
  b.check(job->code == row.code, "%s: posted %s, %s expected", name, code_name(job->code), code_name(row.code));
  if (job->code == kOk) b.info("%s: OK with %s result", name, openssl_agrees(placed, dst) ? "the correct" : "a wrong");
  if (row.code == kFault)
    b.check(alarmed && cause.low_bits() == row.cause, "%s: alarm %d with cause 0x%02llx, cause 0x%02x expected", name,
            alarmed, (unsigned long long)cause.low_bits(), row.cause);
  else
    b.check(!alarmed, "%s: alarm with cause 0x%02llx, %s alone expected", name, (unsigned long long)cause.low_bits(),
            code_name(row.code));
  b.check(dst == Bytes(placed.dst_bytes, 0), "%s: destination not zeroed after %s", name, code_name(job->code));
  b.check(pair == placed.pair_before, "%s: pair area changed after %s", name, code_name(job->code));
  b.wait_until([&] { return b.memory().writes_outstanding() == 0; }, 4000);
}

// the rows whose names begin with the group's prefix
void upset_rounds(Bench& b, const std::string& group) {
  std::vector<Row> rows;
  std::string error;
  bool read = read_rows(plusarg("upsets=", "dv/tests/cases/miss_upsets.txt"), &rows, &error);
  if (!b.check(read, "%s", error.c_str())) return;
  unsigned rounds = 0;
  for (const Row& row : rows) {
    if (row.name.rfind(group + "_", 0) != 0) continue;
    upset_round(b, row);
    rounds++;
  }
  b.check(rounds > 0, "no %s_ row in the upset list", group.c_str());
  start(b, 1);
  Verilated::threadContextp()->assertOn(true);
  b.alarm_expected = false;
}

#endif

}  // namespace

const std::vector<TestCase>& upset_test_cases() {
  static const std::vector<TestCase> cases = {
#ifdef RPK_FAULT_BUILD
      {"upsets-place", nullptr, [](Bench& b) { upset_rounds(b, "place"); }},
      {"upsets-pending", nullptr, [](Bench& b) { upset_rounds(b, "pending"); }},
      {"upsets-quotient", nullptr, [](Bench& b) { upset_rounds(b, "quotient"); }},
      {"upsets-rowop", nullptr, [](Bench& b) { upset_rounds(b, "rowop"); }},
      {"upsets-cmd", nullptr, [](Bench& b) { upset_rounds(b, "cmd"); }},
      {"upsets-eccjob", nullptr, [](Bench& b) { upset_rounds(b, "eccjob"); }},
      {"upsets-prog", nullptr, [](Bench& b) { upset_rounds(b, "prog"); }},
#endif
  };
  return cases;
}

}  // namespace rpk
