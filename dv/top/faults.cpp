#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/ecdsa.h>
#include <openssl/evp.h>
#include <openssl/obj_mac.h>

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include <fcntl.h>
#include <sys/wait.h>
#include <unistd.h>

#include "Vrpk_top.h"
#include "jobs.h"
#include "rpk_model_ecdsa.h"
#include "verilated.h"
#include "verilated_syms.h"
#include "vpi_user.h"

namespace rpk {
namespace {

using Bytes = std::vector<uint8_t>;

constexpr double kTarget = 99.5;

// job kinds of the campaign and their share of the draw
struct Kind {
  const char* name;
  uint8_t opcode;
  uint8_t cls;
  unsigned weight;
};

const std::vector<Kind>& kinds() {
  static const std::vector<Kind> list = {
      {"RSA_PRIVATE_CRT-1", kOpRsaPrivateCrt, 1, 480}, {"DH_MODEXP-1", kOpDhModexp, 1, 300},
      {"X25519", kOpX25519, 4, 60},                    {"ECDH-P256", kOpEcdh, 1, 60},
      {"ECDSA_SIGN-P256", kOpEcdsaSign, 1, 60},        {"ECDH-P384", kOpEcdh, 2, 24},
      {"ECDH-P521", kOpEcdh, 3, 16},
  };
  return list;
}

// scopes in the draw, first match wins; a register under none of them is not drawn
struct Scope {
  const char* unit;
  const char* path;
  const char* prefix;
};

const std::vector<Scope>& scopes() {
  static const std::vector<Scope> list = {
      {"MM0", ".u_arith.u_mm0.", ""},
      {"MM1", ".u_arith.u_mm1.", ""},
      {"arithmetic", ".u_arith.", ""},
      {"field register file", ".u_ecc.u_frf.", ""},
      {"ECC sequencer", ".u_ecc.", ""},
      {"exponentiation sequencer", ".u_expseq.", ""},
      {"validator", ".u_validator.", ""},
      {"release gate", ".u_job.u_table.", "gate"},
      {"release gate", ".u_dma.u_wr.u_data.", "w_gate"},
      {"release gate", ".u_dma.u_wr.u_data.", "w_kind"},
      {"release gate", ".u_dma.u_wr.u_data.", "w_keep"},
      {"release gate", ".u_dma.u_wr.u_data.", "fault_gate"},
      {"release gate", ".u_dma.u_wr.u_data.", "gate_fault"},
      {"DMA data path", ".u_dma.u_wr.u_data.", ""},
      {"DMA data path", ".u_dma.u_rd.u_beat_fifo.", ""},
      {"DMA data path", ".u_dma.u_rd.", "pk_"},
      {"DMA data path", ".u_dma.u_rd.", "rdd_"},
  };
  return list;
}

// one register of the draw; an array word counts as one register
struct Target {
  std::string path;
  std::string unit;
  unsigned width = 0;
};

const char* unit_of(const std::string& scope, const std::string& name) {
  std::string dotted = scope + ".";
  for (const Scope& s : scopes()) {
    size_t at = dotted.find(s.path);
    if (at == std::string::npos) continue;
    // the path must name the scope itself or a scope below it
    std::string below = dotted.substr(at + strlen(s.path) - 1);
    if (*s.prefix && (below != "." || name.compare(0, strlen(s.prefix), s.prefix))) continue;
    return s.unit;
  }
  return nullptr;
}

vpiHandle handle_of(const std::string& path) {
  return vpi_handle_by_name(const_cast<PLI_BYTE8*>(path.c_str()), nullptr);
}

std::string binary(vpiHandle handle) {
  s_vpi_value value;
  value.format = vpiBinStrVal;
  vpi_get_value(handle, &value);
  return value.value.str ? std::string(value.value.str) : std::string();
}

// registers named *_reg under the scopes above, from the model's own scope table
std::vector<Target> discover(std::string* note) {
  std::vector<Target> out;
  unsigned outside = 0, shapes = 0;
  const VerilatedScopeNameMap* map = Verilated::threadContextp()->scopeNameMap();
  for (const auto& entry : *map) {
    const VerilatedScope* scope = entry.second;
    if (!scope->varsp()) continue;
    std::string name = scope->name();
    for (const auto& var : *scope->varsp()) {
      std::string leaf = var.first;
      if (leaf.size() < 4 || leaf.compare(leaf.size() - 4, 4, "_reg")) continue;
      const char* unit = unit_of(name, leaf);
      if (!unit) {
        outside++;
        continue;
      }
      std::string path = name + "." + leaf;
      int udims = var.second.udims();
      if (udims > 1) {
        shapes++;
        continue;
      }
      if (udims == 0) {
        vpiHandle h = handle_of(path);
        if (!h) {
          shapes++;
          continue;
        }
        out.push_back({path, unit, unsigned(vpi_get(vpiSize, h))});
        continue;
      }
      int low = var.second.low(1), high = var.second.high(1);
      for (int index = low; index <= high; index++) {
        std::string word = path + "[" + std::to_string(index) + "]";
        vpiHandle h = handle_of(word);
        if (!h) {
          shapes++;
          continue;
        }
        out.push_back({word, unit, unsigned(vpi_get(vpiSize, h))});
      }
    }
  }
  std::sort(out.begin(), out.end(), [](const Target& a, const Target& b) { return a.path < b.path; });
  char text[160];
  snprintf(text, sizeof text, "%zu registers in scope, %u public registers outside the scopes, %u not reachable",
           out.size(), outside, shapes);
  *note = text;
  return out;
}

bool flip(const std::string& path, unsigned bit, std::string* error) {
  vpiHandle h = handle_of(path);
  if (!h) {
    *error = path + " does not resolve";
    return false;
  }
  std::string value = binary(h);
  if (bit >= value.size()) {
    *error = path + " has " + std::to_string(value.size()) + " bits";
    return false;
  }
  char& c = value[value.size() - 1 - bit];
  c = c == '1' ? '0' : '1';
  s_vpi_value put;
  put.format = vpiBinStrVal;
  put.value.str = const_cast<PLI_BYTE8*>(value.c_str());
  vpi_put_value(h, &put, nullptr, vpiNoDelay);
  if (binary(h) != value) {
    *error = path + " did not take the flipped value";
    return false;
  }
  return true;
}

// inputs and OpenSSL results of one job, made once per kind from the campaign seed
struct Inputs {
  Kind kind;
  Bytes src0, key, expected;
  Bytes digest, d, q;
  unsigned dst_bytes = 0;
  unsigned dst_region = 0;
};

Bytes bn_be(const BIGNUM* value, size_t bytes) {
  Bytes out(bytes, 0);
  BN_bn2binpad(value, out.data(), int(bytes));
  return out;
}

uint64_t padded(uint64_t bytes) { return (bytes + 15) / 16 * 16; }

EC_GROUP* nist_group(uint8_t c) {
  static const int nids[4] = {0, NID_X9_62_prime256v1, NID_secp384r1, NID_secp521r1};
  return EC_GROUP_new_by_curve_name(nids[c]);
}

Bytes random_scalar(std::mt19937_64& rng, uint8_t c) {
  EC_GROUP* group = nist_group(c);
  BIGNUM* d = random_below(rng, EC_GROUP_get0_order(group));
  if (BN_is_zero(d)) BN_one(d);
  Bytes out = bn_be(d, Model::field_bytes(c));
  BN_clear_free(d);
  EC_GROUP_free(group);
  return out;
}

Inputs make_inputs(const Kind& kind, uint64_t seed) {
  std::mt19937_64 rng(seed * 1000003 + kind.opcode * 16 + kind.cls);
  Inputs in;
  in.kind = kind;
  BN_CTX* ctx = BN_CTX_new();
  if (kind.opcode == kOpRsaPrivateCrt) {
    CrtKey key = make_crt_key(rng, kind.cls);
    in.key = crt_block(key, crt_pair_random(rng, key));
    BIGNUM* n = from_bytes(key.n);
    BIGNUM* c = random_below(rng, n);
    in.src0 = to_bytes(c, key.n.size());
    in.expected = crt_expected(key, in.src0);
    BN_free(n);
    BN_free(c);
    in.dst_bytes = in.dst_region = 64 * kind.cls;
  } else if (kind.opcode == kOpDhModexp) {
    DhKey key = make_dh_key(rng, kind.cls);
    if (!key.prime.empty()) {
      in.key = dh_block(key, dh_pair_random(rng, key));
      BIGNUM* p = from_bytes(key.prime);
      BIGNUM* g = random_below(rng, p);
      BIGNUM* x = from_bytes(key.x);
      BIGNUM* y = BN_new();
      in.src0 = to_bytes(g, key.prime.size());
      BN_mod_exp(y, g, x, p, ctx);
      in.expected = to_bytes(y, key.prime.size());
      for (BIGNUM* v : {p, g, x, y}) BN_free(v);
    }
    in.dst_bytes = in.dst_region = 64 * kind.cls;
  } else if (kind.opcode == kOpEcdh) {
    uint8_t c = kind.cls;
    unsigned f = Model::field_bytes(c);
    EC_GROUP* group = nist_group(c);
    in.key = random_scalar(rng, c);
    Bytes k = random_scalar(rng, c);
    BIGNUM* kb = BN_bin2bn(k.data(), int(f), nullptr);
    BIGNUM* db = BN_bin2bn(in.key.data(), int(f), nullptr);
    EC_POINT* q = EC_POINT_new(group);
    EC_POINT* shared = EC_POINT_new(group);
    BIGNUM* x = BN_new();
    BIGNUM* y = BN_new();
    EC_POINT_mul(group, q, kb, nullptr, nullptr, ctx);
    EC_POINT_get_affine_coordinates(group, q, x, y, ctx);
    in.src0.assign(padded(f) + f, 0);
    Bytes xb = bn_be(x, f), yb = bn_be(y, f);
    std::copy(xb.begin(), xb.end(), in.src0.begin());
    std::copy(yb.begin(), yb.end(), in.src0.begin() + long(padded(f)));
    EC_POINT_mul(group, shared, nullptr, q, db, ctx);
    EC_POINT_get_affine_coordinates(group, shared, x, y, ctx);
    in.expected = bn_be(x, f);
    for (BIGNUM* v : {kb, db, x, y}) BN_clear_free(v);
    EC_POINT_free(q);
    EC_POINT_free(shared);
    EC_GROUP_free(group);
    in.dst_bytes = f;
    in.dst_region = unsigned(padded(f));
  } else if (kind.opcode == kOpX25519) {
    in.key.resize(32);
    in.src0.resize(32);
    for (auto& byte : in.key) byte = uint8_t(rng());
    for (auto& byte : in.src0) byte = uint8_t(rng());
    in.src0[31] &= 0x7f;
    EVP_PKEY* own = EVP_PKEY_new_raw_private_key(EVP_PKEY_X25519, nullptr, in.key.data(), 32);
    EVP_PKEY* peer = EVP_PKEY_new_raw_public_key(EVP_PKEY_X25519, nullptr, in.src0.data(), 32);
    EVP_PKEY_CTX* derive = EVP_PKEY_CTX_new(own, nullptr);
    in.expected.assign(32, 0);
    size_t length = 32;
    bool ok = derive && EVP_PKEY_derive_init(derive) == 1 && EVP_PKEY_derive_set_peer(derive, peer) == 1 &&
              EVP_PKEY_derive(derive, in.expected.data(), &length) == 1;
    if (!ok) in.expected.clear();
    EVP_PKEY_CTX_free(derive);
    EVP_PKEY_free(own);
    EVP_PKEY_free(peer);
    in.dst_bytes = in.dst_region = 32;
  } else {
    uint8_t c = kind.cls;
    unsigned f = Model::field_bytes(c);
    in.key = random_scalar(rng, c);
    in.d = in.key;
    in.digest.resize(f);
    for (auto& byte : in.digest) byte = uint8_t(rng());
    in.src0 = in.digest;
    in.q = ecdsa::public_point(c, in.d);
    in.dst_bytes = f;
    in.dst_region = unsigned(padded(f) + f);
  }
  BN_CTX_free(ctx);
  return in;
}

// OpenSSL's verify of a signature field, r then s from a 16-byte boundary
bool signature_valid(const Inputs& in, const Bytes& field) {
  unsigned f = Model::field_bytes(in.kind.cls);
  EC_KEY* key = EC_KEY_new();
  EC_GROUP* group = nist_group(in.kind.cls);
  EC_KEY_set_group(key, group);
  BIGNUM* x = BN_bin2bn(in.q.data(), int(f), nullptr);
  BIGNUM* y = BN_bin2bn(in.q.data() + padded(f), int(f), nullptr);
  int result = -1;
  if (EC_KEY_set_public_key_affine_coordinates(key, x, y) == 1) {
    ECDSA_SIG* sig = ECDSA_SIG_new();
    ECDSA_SIG_set0(sig, BN_bin2bn(field.data(), int(f), nullptr), BN_bin2bn(field.data() + padded(f), int(f), nullptr));
    result = ECDSA_do_verify(in.digest.data(), int(f), sig, key);
    ECDSA_SIG_free(sig);
  }
  BN_free(x);
  BN_free(y);
  EC_GROUP_free(group);
  EC_KEY_free(key);
  return result == 1;
}

struct Upset {
  unsigned index = 0;
  size_t kind = 0;
  std::string path;
  std::string unit;
  unsigned bit = 0;
  double position = 0;
  uint64_t offset = 0;
};

struct Outcome {
  bool finished = false;
  bool done = false;
  uint8_t code = 0;
  bool alarm = false;
  uint64_t cause = 0;
  uint64_t t0 = 0;
  uint64_t end = 0;
  uint64_t alarm_rise = 0;
  uint64_t outputs_resp = 0;
  uint64_t errors = 0;
  Bytes dst, pair, pair_before;
  std::string failure;
};

enum class Verdict { kUnchanged, kDetected, kMissed };

const char* verdict_name(Verdict v) {
  return v == Verdict::kUnchanged ? "unchanged" : v == Verdict::kDetected ? "detected" : "missed";
}

bool all_zero(const Bytes& bytes, size_t count) {
  for (size_t i = 0; i < count && i < bytes.size(); i++)
    if (bytes[i]) return false;
  return true;
}

// the destination fields only, without the padding between and after them
Bytes fields_of(const Inputs& in, const Bytes& region) {
  if (in.kind.opcode != kOpEcdsaSign) return Bytes(region.begin(), region.begin() + in.dst_bytes);
  Bytes out(region.begin(), region.begin() + in.dst_bytes);
  out.insert(out.end(), region.begin() + long(padded(in.dst_bytes)), region.begin() + long(padded(in.dst_bytes) + in.dst_bytes));
  return out;
}

// the fault-free outputs: the model's prediction, checked against OpenSSL before any upset runs
struct Expected {
  Bytes fields;
  Bytes pair;
};

Verdict classify(const Inputs& in, const Expected& expected, const Outcome& seen, std::string* reason) {
  if (!seen.finished || !seen.done) {
    *reason = seen.alarm ? "hang after the alarm" : "hang";
    return Verdict::kMissed;
  }
  Bytes fields = fields_of(in, seen.dst);
  if (seen.code == kOk) {
    if (fields == expected.fields && seen.pair == expected.pair) {
      *reason = seen.alarm ? "alarm after an unchanged result" : "";
      return Verdict::kUnchanged;
    }
    *reason = fields != expected.fields ? "wrong result with OK" : "wrong pair with OK";
    return Verdict::kMissed;
  }
  // An alarm from the third cycle after the last response of the destination and pair area finds the job's
  // bank given up, and the job posts FAULT over the outputs it wrote. With the fault-free outputs that is
  // the specified end, so the upset counts as detected.
  bool late = seen.alarm_rise && seen.outputs_resp && seen.alarm_rise >= seen.outputs_resp + 3;
  if (seen.code == kFault && late && fields == expected.fields && seen.pair == expected.pair) {
    *reason = "FAULT after the outputs were written";
    return Verdict::kDetected;
  }
  if (!all_zero(fields, fields.size())) {
    *reason = "destination not zeroed after " + std::string(code_name(seen.code));
    return Verdict::kMissed;
  }
  if (seen.pair != seen.pair_before) {
    *reason = "pair area changed after " + std::string(code_name(seen.code));
    return Verdict::kMissed;
  }
  *reason = code_name(seen.code);
  return Verdict::kDetected;
}

struct Options {
  int argc = 0;
  char** argv = nullptr;
  uint64_t seed = 1;
};

// one job in a fresh bench; the engine's random state, memory latencies and DRBG words come from the bench seed
struct Run {
  std::unique_ptr<Bench> bench;
  Job* job = nullptr;
  uint64_t dst = 0;
  Field pair;
  Bytes pair_before;
  uint64_t errors_before = 0;
};

void place(const Options& options, const Inputs& in, Run* run) {
  BenchOptions bench_options;
  bench_options.seed = options.seed;
  run->bench = std::make_unique<Bench>(options.argc, options.argv, bench_options);
  Bench& b = *run->bench;
  start(b, 1);
  uint8_t opcode = in.kind.opcode, c = in.kind.cls;
  b.model.support(opcode);
  if (opcode == kOpEcdsaSign) {
    // the job takes its words from the start of the buffer, which the reset emptied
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
  }

  if (opcode == kOpRsaPrivateCrt || opcode == kOpDhModexp) {
    PrivateJob placed = place_private(b, 0, opcode, c, in.src0, in.key);
    run->job = placed.job;
    run->dst = placed.dst;
    run->pair = placed.pair;
  } else {
    uint64_t src0 = b.alloc(0, in.src0.size());
    uint64_t keyptr = b.alloc(0, in.key.size());
    run->dst = b.alloc(0, in.dst_region);
    b.put(src0, in.src0);
    b.put(keyptr, in.key);
    Bytes stale(padded(in.dst_region));
    for (auto& byte : stale) byte = uint8_t(b.rng()() | 1);
    b.put(run->dst, stale);
    Descriptor desc;
    desc.opcode = opcode;
    desc.cls = c;
    desc.flags = kFlagKeyInline;
    desc.tag = uint32_t(b.rng()());
    desc.keyptr = keyptr;
    desc.src0 = src0;
    desc.src1 = b.rng()() & ~uint64_t(15);
    desc.src2 = b.rng()() & ~uint64_t(15);
    desc.dst = run->dst;
    run->job = b.place(0, desc);
  }
  if (run->pair.bytes) run->pair_before = b.get(run->pair.addr, run->pair.bytes);
  run->errors_before = b.errors();
  b.doorbell(0, 1);
}

Outcome finish(const Inputs& in, Run* run, uint64_t timeout) {
  Bench& b = *run->bench;
  Outcome out;
  out.finished = b.wait_jobs(timeout);
  out.done = run->job->done;
  out.code = run->job->code;
  out.t0 = run->job->t0;
  out.end = run->job->cpl_valid;
  out.dst = b.get(run->dst, in.dst_region);
  out.pair_before = run->pair_before;
  if (run->pair.bytes) out.pair = b.get(run->pair.addr, run->pair.bytes);
  out.alarm = b.alarm();
  out.cause = b.alarm_cause();
  out.alarm_rise = b.alarm_rise();
  out.outputs_resp = run->job->result_resp;
  out.errors = b.errors() - run->errors_before;
  return out;
}

std::string hex(const Bytes& bytes) {
  std::string out = "x";
  char digits[3];
  for (uint8_t byte : bytes) {
    snprintf(digits, sizeof digits, "%02x", byte);
    out += digits;
  }
  return out;
}

Bytes unhex(const std::string& text) {
  Bytes out;
  for (size_t i = 1; i + 1 < text.size(); i += 2) out.push_back(uint8_t(strtoul(text.substr(i, 2).c_str(), nullptr, 16)));
  return out;
}

std::string encode(const Outcome& o) {
  char head[200];
  snprintf(head, sizeof head, "%d %d %u %d %llu %llu %llu %llu %llu %llu ", int(o.finished), int(o.done),
           unsigned(o.code), int(o.alarm), (unsigned long long)o.cause, (unsigned long long)o.t0,
           (unsigned long long)o.end, (unsigned long long)o.alarm_rise, (unsigned long long)o.outputs_resp,
           (unsigned long long)o.errors);
  return head + hex(o.dst) + " " + hex(o.pair) + " " + hex(o.pair_before) + " " + o.failure;
}

bool decode(const std::string& text, Outcome* o) {
  std::istringstream in(text);
  int finished = 0, done = 0, alarm = 0;
  unsigned code = 0;
  unsigned long long cause = 0, t0 = 0, end = 0, rise = 0, outputs = 0, errors = 0;
  std::string dst, pair, before;
  if (!(in >> finished >> done >> code >> alarm >> cause >> t0 >> end >> rise >> outputs >> errors >> dst >> pair >>
        before))
    return false;
  o->finished = finished;
  o->done = done;
  o->code = uint8_t(code);
  o->alarm = alarm;
  o->cause = cause;
  o->t0 = t0;
  o->end = end;
  o->alarm_rise = rise;
  o->outputs_resp = outputs;
  o->errors = errors;
  o->dst = unhex(dst);
  o->pair = unhex(pair);
  o->pair_before = unhex(before);
  std::getline(in, o->failure);
  if (!o->failure.empty() && o->failure[0] == ' ') o->failure.erase(0, 1);
  return true;
}

bool prediction_valid(const Inputs& in, const JobPrediction& pred, Expected* expected, std::string* why) {
  unsigned need = in.kind.opcode == kOpEcdsaSign ? unsigned(padded(in.dst_bytes) + in.dst_bytes) : in.dst_bytes;
  if (pred.code != kOk || pred.dst_data.size() < need) {
    *why = "the model predicts " + std::string(code_name(pred.code)) + " for the fault-free job";
    return false;
  }
  expected->fields = fields_of(in, pred.dst_data);
  expected->pair = pred.pair_data;
  bool result = in.kind.opcode == kOpEcdsaSign ? signature_valid(in, pred.dst_data)
                                               : expected->fields == in.expected;
  if (!result) {
    *why = "the model's result differs from OpenSSL";
    return false;
  }
  return true;
}

using Report = std::function<void(const Upset&, const Outcome&, const Expected&)>;

// the fault-free job of one kind, forked at the cycle of each upset; the child flips its bit and runs the job to
// its end, and the trunk runs on unchanged and must end with the expected outputs
bool run_kind(const Options& options, const Inputs& in, std::vector<Upset>* upsets, const Report& report,
              Outcome* reference, std::string* failure) {
  Run run;
  place(options, in, &run);
  Bench& b = *run.bench;
  Job* job = run.job;
  if (!b.wait_until([&] { return job->fetched; }, 200000)) {
    *failure = "the job was not fetched";
    return false;
  }
  Expected expected;
  if (!prediction_valid(in, job->pred, &expected, failure)) return false;
  uint64_t span = job->pred.span;
  if (!span || !job->pred.span_known) {
    *failure = "the model gives no span for the job";
    return false;
  }
  std::sort(upsets->begin(), upsets->end(), [](const Upset& x, const Upset& y) { return x.position < y.position; });
  for (Upset& u : *upsets) {
    u.offset = uint64_t(u.position * double(span));
    if (!b.wait_until([&] { return job->done || b.cycle() >= job->t0 + u.offset; }, span + 200000) || job->done) {
      *failure = "the fault-free job ended before the cycle of upset " + std::to_string(u.index);
      return false;
    }
    fflush(stdout);
    int fds[2];
    if (pipe(fds)) {
      *failure = "no pipe";
      return false;
    }
    pid_t child = fork();
    if (child < 0) {
      *failure = "fork failed";
      return false;
    }
    if (child == 0) {
      close(fds[0]);
      int null = open("/dev/null", O_WRONLY);
      dup2(null, 1);
      b.alarm_expected = true;
      Outcome out;
      std::string error;
      if (flip(u.path, u.bit, &error))
        out = finish(in, &run, span - u.offset + 60000);
      else
        out.failure = error;
      std::string text = encode(out) + "\n";
      size_t written = 0;
      while (written < text.size()) {
        ssize_t n = write(fds[1], text.data() + written, text.size() - written);
        if (n <= 0) break;
        written += size_t(n);
      }
      _exit(written == text.size() ? 0 : 1);
    }
    close(fds[1]);
    std::string text;
    char buffer[4096];
    ssize_t n;
    while ((n = read(fds[0], buffer, sizeof buffer)) > 0) text.append(buffer, size_t(n));
    close(fds[0]);
    int status = 0;
    waitpid(child, &status, 0);
    Outcome out;
    if (!WIFEXITED(status) || WEXITSTATUS(status) != 0 || !decode(text, &out)) {
      out = Outcome();
      out.failure = "the run of the upset stopped with status " + std::to_string(status);
    }
    report(u, out, expected);
  }
  *reference = finish(in, &run, span + 200000);
  if (reference->finished && reference->done && reference->code == kOk &&
      (fields_of(in, reference->dst) != expected.fields || reference->pair != expected.pair)) {
    *failure = "the fault-free job's outputs differ from the model's prediction";
    return false;
  }
  return true;
}

// the fault-free run against the model (the bench's own checks) and OpenSSL
bool check_reference(const Inputs& in, const Outcome& ref, std::string* why) {
  char text[200];
  if (in.src0.empty() || (in.kind.opcode != kOpEcdsaSign && in.expected.empty())) {
    *why = "no inputs or no OpenSSL result";
    return false;
  }
  if (!ref.finished || !ref.done || ref.code != kOk || ref.alarm) {
    snprintf(text, sizeof text, "fault-free run ended %s with code %s, alarm %d", ref.finished ? "" : "(hang)",
             code_name(ref.code), int(ref.alarm));
    *why = text;
    return false;
  }
  if (ref.errors) {
    snprintf(text, sizeof text, "fault-free run disagrees with the model in %llu checks",
             (unsigned long long)ref.errors);
    *why = text;
    return false;
  }
  bool result = in.kind.opcode == kOpEcdsaSign ? signature_valid(in, ref.dst)
                                               : Bytes(ref.dst.begin(), ref.dst.begin() + in.dst_bytes) == in.expected;
  if (!result) {
    *why = "fault-free result differs from OpenSSL";
    return false;
  }
  return true;
}

uint64_t mix(uint64_t seed, uint64_t index) {
  uint64_t z = seed * 0x9e3779b97f4a7c15ull + index + 0x632be59bd9b4e019ull;
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

Upset draw(uint64_t seed, unsigned index, const std::vector<Target>& targets, const std::vector<size_t>& allowed) {
  std::mt19937_64 rng(mix(seed, index));
  Upset u;
  u.index = index;
  unsigned total = 0;
  for (size_t k : allowed) total += kinds()[k].weight;
  unsigned pick = unsigned(rng() % total);
  for (size_t k : allowed) {
    if (pick < kinds()[k].weight) {
      u.kind = k;
      break;
    }
    pick -= kinds()[k].weight;
  }
  const Target& t = targets[rng() % targets.size()];
  u.path = t.path;
  u.unit = t.unit;
  u.bit = unsigned(rng() % t.width);
  u.position = double(rng() >> 11) / double(1ull << 53);
  return u;
}

std::string plus_arg(int argc, char** argv, const char* name, const char* fallback) {
  size_t length = strlen(name);
  for (int i = 1; i < argc; i++)
    if (!strncmp(argv[i], name, length) && argv[i][length] == '=') return argv[i] + length + 1;
  return fallback;
}

struct Totals {
  unsigned upsets = 0, unchanged = 0, detected = 0, missed = 0;
  void add(Verdict v) {
    upsets++;
    if (v == Verdict::kUnchanged) unchanged++;
    if (v == Verdict::kDetected) detected++;
    if (v == Verdict::kMissed) missed++;
  }
};

void print_totals(const char* title, const std::map<std::string, Totals>& totals) {
  printf("%-26s %7s %9s %8s %6s\n", title, "upsets", "unchanged", "detected", "missed");
  for (const auto& t : totals)
    printf("%-26s %7u %9u %8u %6u\n", t.first.c_str(), t.second.upsets, t.second.unchanged, t.second.detected,
           t.second.missed);
}

// the classifier on made-up outcomes, so that a wrong verdict fails the short run
unsigned classifier_errors(const Inputs& in, const Outcome& ref) {
  Expected expected{fields_of(in, ref.dst), ref.pair};
  unsigned errors = 0;
  std::string reason;
  Outcome wrong = ref;
  wrong.dst[0] ^= 1;
  errors += classify(in, expected, wrong, &reason) != Verdict::kMissed;
  Outcome zeroed = ref;
  zeroed.code = kCheckFailed;
  zeroed.pair = ref.pair_before;
  std::fill(zeroed.dst.begin(), zeroed.dst.end(), 0);
  errors += classify(in, expected, zeroed, &reason) != Verdict::kDetected;
  Outcome leaked = ref;
  leaked.code = kFault;
  errors += classify(in, expected, leaked, &reason) != Verdict::kMissed;
  Outcome hung = ref;
  hung.finished = false;
  errors += classify(in, expected, hung, &reason) != Verdict::kMissed;
  // FAULT over the written outputs, with the alarm on the first cycle that leaves them and on the cycle before
  Outcome late = leaked;
  late.alarm = true;
  late.alarm_rise = ref.outputs_resp + 3;
  errors += classify(in, expected, late, &reason) != Verdict::kDetected;
  late.alarm_rise--;
  errors += classify(in, expected, late, &reason) != Verdict::kMissed;
  late.alarm_rise++;
  late.dst[0] ^= 1;
  errors += classify(in, expected, late, &reason) != Verdict::kMissed;
  errors += classify(in, expected, ref, &reason) != Verdict::kUnchanged;
  if (!ref.pair.empty()) {
    Outcome pair = zeroed;
    pair.pair[0] ^= 1;
    errors += classify(in, expected, pair, &reason) != Verdict::kMissed;
  }
  return errors;
}

std::vector<std::string> split(const std::string& text) {
  std::vector<std::string> out;
  std::string item;
  std::istringstream in(text);
  while (std::getline(in, item, ','))
    if (!item.empty()) out.push_back(item);
  return out;
}

int campaign(int argc, char** argv, bool short_run) {
  Options options;
  options.argc = argc;
  options.argv = argv;
  options.seed = strtoull(plus_arg(argc, argv, "+seed", "1").c_str(), nullptr, 0);
  uint64_t draw_seed = strtoull(plus_arg(argc, argv, "+faults-seed", "1").c_str(), nullptr, 0);
  unsigned count = unsigned(strtoul(plus_arg(argc, argv, "+faults-count", short_run ? "20" : "5000").c_str(), nullptr, 0));
  unsigned shard = unsigned(strtoul(plus_arg(argc, argv, "+faults-shard", "0").c_str(), nullptr, 0));
  unsigned shards = unsigned(strtoul(plus_arg(argc, argv, "+faults-shards", "1").c_str(), nullptr, 0));
  unsigned round = unsigned(strtoul(plus_arg(argc, argv, "+faults-round", "10").c_str(), nullptr, 0));
  std::string only = plus_arg(argc, argv, "+faults-kind", short_run ? "RSA_PRIVATE_CRT-1" : "");
  std::vector<std::string> mine = split(plus_arg(argc, argv, "+faults-kinds", ""));
  std::string list = plus_arg(argc, argv, "+faults-list", "");
  if (shards == 0 || shard >= shards || round == 0) {
    printf("FAIL: shard %u of %u, rounds of %u\n", shard, shards, round);
    return 1;
  }

  std::vector<size_t> allowed;
  for (size_t k = 0; k < kinds().size(); k++)
    if (only.empty() || only == kinds()[k].name) allowed.push_back(k);
  if (allowed.empty()) {
    printf("FAIL: no job kind named '%s'\n", only.c_str());
    return 1;
  }
  for (const std::string& name : mine)
    if (std::none_of(kinds().begin(), kinds().end(), [&](const Kind& k) { return name == k.name; })) {
      printf("FAIL: no job kind named '%s'\n", name.c_str());
      return 1;
    }

  std::vector<Target> targets;
  {
    BenchOptions bench_options;
    Bench probe(argc, argv, bench_options);
    std::string note;
    targets = discover(&note);
    printf("registers: %s\n", note.c_str());
  }
  if (targets.empty()) {
    printf("FAIL: no register in scope is public in this build\n");
    return 1;
  }
  if (!plus_arg(argc, argv, "+faults-registers", "").empty()) {
    for (const Target& t : targets) printf("register\t%s\t%s\t%u\n", t.unit.c_str(), t.path.c_str(), t.width);
    return 0;
  }

  FILE* results = list.empty() ? nullptr : fopen(list.c_str(), "w");
  if (!list.empty() && !results) {
    printf("FAIL: cannot write %s\n", list.c_str());
    return 1;
  }

  // a shard takes the upsets of its kinds, or every shards-th upset when it names none
  std::map<size_t, std::vector<Upset>> queue;
  for (unsigned index = 0; index < count; index++) {
    Upset u = draw(draw_seed, index, targets, allowed);
    bool taken = mine.empty() ? index % shards == shard
                              : std::find(mine.begin(), mine.end(), kinds()[u.kind].name) != mine.end();
    if (taken) queue[u.kind].push_back(u);
  }
  // a state register whose complement the fault monitor compares every cycle, in the middle of the ladder
  Upset directed;
  if (short_run) {
    directed.index = count;
    directed.kind = allowed[0];
    directed.unit = "exponentiation sequencer";
    directed.position = 0.5;
    for (const Target& t : targets)
      if (t.path.size() > 19 && !t.path.compare(t.path.size() - 19, 19, ".u_expseq.state_reg")) directed.path = t.path;
    if (directed.path.empty()) {
      printf("FAIL: the exponentiation sequencer's state register is not in the draw\n");
      return 1;
    }
    queue[directed.kind].insert(queue[directed.kind].begin(), directed);
  }

  std::map<std::string, Totals> by_unit, by_kind;
  Totals all;
  unsigned failures = 0;
  bool directed_seen = false;
  std::map<size_t, Inputs> inputs;
  std::map<size_t, size_t> next;
  bool classifier_checked = false;

  Report report = [&](const Upset& u, const Outcome& o, const Expected& expected) {
    const char* name = kinds()[u.kind].name;
    if (!o.failure.empty()) {
      printf("FAIL: upset %u (%s bit %u at t0 + %llu): %s\n", u.index, u.path.c_str(), u.bit,
             (unsigned long long)u.offset, o.failure.c_str());
      failures++;
      return;
    }
    std::string reason;
    Verdict v = classify(inputs[u.kind], expected, o, &reason);
    char line[512];
    snprintf(line, sizeof line, "%u\t%s\t%s\t%s\t%u\t%llu\t%s\t%s\t0x%02llx\t%s", u.index, name, u.unit.c_str(),
             u.path.c_str(), u.bit, (unsigned long long)u.offset, verdict_name(v), o.done ? code_name(o.code) : "none",
             (unsigned long long)(o.alarm ? o.cause : 0), reason.c_str());
    if (short_run && u.index == directed.index) {
      directed_seen = true;
      printf("directed flip of %s bit %u at t0 + %llu: %s %s\n", u.path.c_str(), u.bit, (unsigned long long)u.offset,
             verdict_name(v), reason.c_str());
      if (v == Verdict::kUnchanged) {
        printf("FAIL: the directed flip left the job unchanged\n");
        failures++;
      }
      return;
    }
    if (results) {
      fprintf(results, "%s\n", line);
      fflush(results);
    }
    if (v == Verdict::kMissed) printf("MISS %s\n", line);
    by_unit[u.unit].add(v);
    by_kind[name].add(v);
    all.add(v);
    fflush(stdout);
  };

  // rounds of a few upsets per kind in turn, each on a fault-free job of its own, so that a run cut short is
  // still spread over kinds and cycles
  for (bool more = true; more;) {
    more = false;
    for (auto& entry : queue) {
      size_t k = entry.first;
      std::vector<Upset>& all_of_kind = entry.second;
      size_t from = next[k];
      if (from >= all_of_kind.size()) continue;
      more = true;
      size_t to = std::min(all_of_kind.size(), from + round);
      next[k] = to;
      if (!inputs.count(k)) inputs[k] = make_inputs(kinds()[k], draw_seed);
      std::vector<Upset> batch(all_of_kind.begin() + long(from), all_of_kind.begin() + long(to));
      Outcome ref;
      std::string why;
      if (!run_kind(options, inputs[k], &batch, report, &ref, &why) || !check_reference(inputs[k], ref, &why)) {
        printf("FAIL: %s: %s\n", kinds()[k].name, why.c_str());
        failures++;
        continue;
      }
      if (from == 0)
        printf("reference %s: span %llu cycles, result equals the model and OpenSSL\n", kinds()[k].name,
               (unsigned long long)(ref.end - ref.t0));
      if (short_run && !classifier_checked) {
        classifier_checked = true;
        unsigned wrong = classifier_errors(inputs[k], ref);
        if (wrong) {
          printf("FAIL: the classifier gave %u wrong verdicts on made-up outcomes\n", wrong);
          failures++;
        }
      }
      printf("%s: %zu of %zu upsets run\n", kinds()[k].name, to, all_of_kind.size());
      fflush(stdout);
    }
  }
  if (results) fclose(results);
  if (short_run && !directed_seen) {
    printf("FAIL: the directed flip did not run\n");
    failures++;
  }

  print_totals("unit", by_unit);
  print_totals("job", by_kind);
  unsigned changed = all.detected + all.missed;
  printf("upsets %u, unchanged %u, detected %u, missed %u\n", all.upsets, all.unchanged, all.detected, all.missed);
  if (changed)
    printf("detected %u of %u that changed the result: %.2f%% (target %.1f%%)\n", all.detected, changed,
           100.0 * all.detected / changed, kTarget);
  if (failures) {
    printf("FAIL: %u harness failures\n", failures);
    return 1;
  }
  if (short_run) {
    printf("PASS: %u upsets and the directed flip classified\n", all.upsets);
    return 0;
  }
  printf("shard %u of %u done\n", shard, shards);
  return 0;
}

}  // namespace
}  // namespace rpk

int main(int argc, char** argv) {
  std::string name = rpk::plus_arg(argc, argv, "+test", "");
  if (name == "faults") return rpk::campaign(argc, argv, false);
  if (name == "faults-short") return rpk::campaign(argc, argv, true);
  fprintf(stderr, "unknown test '%s'; tests: faults faults-short\n", name.c_str());
  return 2;
}
