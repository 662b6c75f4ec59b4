#include <openssl/bn.h>

#include <cstdio>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "Vrpk_top__Dpi.h"
#include "jobs.h"
#include "keys_slots.h"
#include "svdpi.h"
#include "tests.h"
#include "verilated.h"

namespace rpk {

namespace {

// one multiplier command seen by the leakage probe
struct LeakOp {
  unsigned unit = 0;
  unsigned op = 0;
  unsigned m = 0;
  uint64_t issue = 0;
  int64_t start = 0;
  int64_t sum = 0;
  bool done = false;
};

struct LeakRecord {
  Bench* bench = nullptr;
  std::vector<LeakOp> ops;
  std::deque<size_t> pending[2];
  std::map<const void*, int> units;
  uint64_t stray_dones = 0;
  uint64_t unknown_scopes = 0;
};

LeakRecord leak;

// the probe's scope names the multiplier instance
int scope_unit() {
  svScope scope = svGetScope();
  auto found = leak.units.find(scope);
  if (found != leak.units.end()) return found->second;
  std::string name = scope ? svGetNameFromScope(scope) : "";
  int unit = -1;
  if (name.find("u_arith.u_mm0.") != std::string::npos) unit = 0;
  if (name.find("u_arith.u_mm1.") != std::string::npos) unit = 1;
  leak.units[scope] = unit;
  return unit;
}

}  // namespace
}  // namespace rpk

extern "C" void rpk_leak_issue(int op, int m, long long total) {
  using rpk::leak;
  int unit = rpk::scope_unit();
  if (unit < 0) {
    leak.unknown_scopes++;
    return;
  }
  rpk::LeakOp entry;
  entry.unit = unsigned(unit);
  entry.op = unsigned(op);
  entry.m = unsigned(m);
  entry.issue = leak.bench ? leak.bench->cycle() : 0;
  entry.start = total;
  leak.pending[unit].push_back(leak.ops.size());
  leak.ops.push_back(entry);
}

extern "C" void rpk_leak_done(long long total) {
  using rpk::leak;
  int unit = rpk::scope_unit();
  if (unit < 0) {
    leak.unknown_scopes++;
    return;
  }
  if (leak.pending[unit].empty()) {
    leak.stray_dones++;
    return;
  }
  rpk::LeakOp& entry = leak.ops[leak.pending[unit].front()];
  leak.pending[unit].pop_front();
  entry.sum = total - entry.start;
  entry.done = true;
}

namespace rpk {

namespace {

constexpr uint8_t kWelchSlot = 2;
constexpr unsigned kWelchClass = 1;

const char* mm_op_name(unsigned op) {
  static const char* names[] = {"LOAD", "LOADW", "MUL", "LADDER", "MUL_OUT"};
  return op < 5 ? names[op] : "OTHER";
}

std::string plusarg(const char* name, const char* fallback) {
  std::string match = Verilated::threadContextp()->commandArgsPlusMatch(name);
  std::string prefix = std::string("+") + name;
  return match.size() > prefix.size() ? match.substr(prefix.size()) : fallback;
}

uint64_t plusarg_number(const char* name, uint64_t fallback) {
  std::string text = plusarg(name, "");
  return text.empty() ? fallback : strtoull(text.c_str(), nullptr, 0);
}

uint64_t mix(uint64_t seed, uint64_t index) {
  uint64_t z = seed + 0x9e3779b97f4a7c15ull * (index + 1);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

// half of the jobs fixed and half random, in an order drawn from the seed alone
std::vector<bool> fixed_order(uint64_t seed, unsigned jobs) {
  std::vector<bool> fixed(jobs);
  for (unsigned j = 0; j < jobs; j++) fixed[j] = j < jobs / 2;
  std::mt19937_64 rng(mix(seed, 0x5eed));
  for (unsigned j = jobs; j > 1; j--) {
    unsigned k = unsigned(rng() % j);
    bool held = fixed[j - 1];
    fixed[j - 1] = fixed[k];
    fixed[k] = held;
  }
  return fixed;
}

void share_slot(Bench& b, const RsaCrtKey& key) {
  std::vector<uint8_t> block = key.inline_block();
  SlotKey& copy = b.model.slots[kWelchSlot];
  copy = {};
  copy.valid = true;
  copy.type = kKeyRsaCrt;
  copy.cls = uint8_t(key.cls());
  size_t at = 0;
  auto take = [&block, &at](size_t bytes) {
    std::vector<uint8_t> field(block.begin() + at, block.begin() + at + bytes);
    at += bytes;
    return field;
  };
  size_t half = 32 * key.cls(), full = 64 * key.cls();
  copy.p = take(half);
  copy.q = take(half);
  copy.dp = take(half);
  copy.dq = take(half);
  copy.qinv = take(half);
  copy.n = take(full);
  copy.e = take(16);
  copy.am = take(full);
  copy.bm = take(full);
}

bool load_key(Bench& b, const RsaCrtKey& key) {
  b.keys().watch(key.refreshed_pair_words(8));
  size_t id = b.keys().load(kWelchSlot, key.words(), key.secret_words());
  bool loaded = b.wait_until([&b, id] { return b.keys().loads[id].finished; }, 200000);
  b.tick(64);
  return b.check(loaded, "slot %u load did not finish", kWelchSlot);
}

Job* place_job(Bench& b, const std::vector<uint8_t>& message, uint64_t* dst) {
  uint64_t src0 = b.alloc(0, message.size());
  *dst = b.alloc(0, message.size());
  b.put(src0, message);
  std::vector<uint8_t> stale(message.size());
  for (auto& byte : stale) byte = uint8_t(b.rng()());
  b.put(*dst, stale);
  Descriptor desc;
  desc.opcode = kOpRsaPrivateCrt;
  desc.cls = kWelchClass;
  desc.flags = 0;
  desc.slot = kWelchSlot;
  desc.tag = uint32_t(b.rng()());
  desc.keyptr = src0;
  desc.src0 = src0;
  desc.dst = *dst;
  return b.place(0, desc);
}

// a shard of the fixed-versus-random campaign: jobs first to first + count - 1 of the seed's order, one at a
// time, each job's multiplier operations written as one trace line
void welch(Bench& b) {
  uint64_t seed = plusarg_number("seed=", 1);
  unsigned jobs = unsigned(plusarg_number("welch-jobs=", 2000));
  unsigned first = unsigned(plusarg_number("welch-first=", 0));
  unsigned count = unsigned(plusarg_number("welch-count=", jobs - first));
  std::string path = plusarg("welch-out=", "welch.txt");
  if (!b.check(jobs >= 2 && first + count <= jobs && count > 0, "job range %u+%u outside %u jobs", first, count,
               jobs))
    return;

  leak.bench = &b;
  b.entropy().seed(mix(seed, 0xe000 + first));
  b.keys().seed(mix(seed, 0xc000 + first));
  b.rng().seed(mix(seed, 0xb000 + first));
  b.reset();
  b.wait_zeroized();
  b.configure_ring(0, standard_ring(0));
  b.check(b.enable_ring(0) == kRespOkay, "ring 0 enable refused");

  // one key for every shard, and a blinding pair of the shard's own
  std::mt19937_64 key_rng(mix(seed, 0x4b));
  RsaCrtKey key(key_rng, kWelchClass);
  std::vector<uint8_t> fixed_message = key.random_message(key_rng);
  std::mt19937_64 pair_rng(mix(seed, 0xa000 + first));
  std::vector<uint8_t> r_bytes = key.random_message(pair_rng);
  BIGNUM* r = BN_bin2bn(r_bytes.data(), int(r_bytes.size()), nullptr);
  if (BN_is_zero(r) || BN_is_one(r)) BN_set_word(r, 3);
  key.set_pair(r);
  BN_clear_free(r);
  if (!load_key(b, key)) return;
  share_slot(b, key);

  FILE* out = fopen(path.c_str(), "w");
  if (!b.check(out != nullptr, "cannot write %s", path.c_str())) return;
  fprintf(out, "welch seed %llu jobs %u class %u\n", (unsigned long long)seed, jobs, kWelchClass);

  std::vector<bool> fixed = fixed_order(seed, jobs);
  std::vector<LeakOp> reference;
  unsigned written = 0;
  for (unsigned j = first; j < first + count; j++) {
    std::mt19937_64 message_rng(mix(seed, 0x10000 + j));
    std::vector<uint8_t> message = fixed[j] ? fixed_message : key.random_message(message_rng);
    uint64_t dst = 0;
    Job* job = place_job(b, message, &dst);
    leak.ops.clear();
    run(b, 0, 1, private_timeout(kWelchClass, 1));
    if (!b.check(job->done && job->code == kOk, "job %u ended with %s", j, code_name(job->code))) break;
    b.check(b.get(dst, message.size()) == key.sign(message), "job %u result differs from OpenSSL", j);
    b.check(leak.pending[0].empty() && leak.pending[1].empty(), "job %u left %zu and %zu operations without done",
            j, leak.pending[0].size(), leak.pending[1].size());
    if (!b.check(!leak.ops.empty(), "job %u: the probe saw no multiplier operation", j)) break;

    // every job must run the same operations at the same offsets, or its samples do not line up
    uint64_t origin = leak.ops.front().issue;
    if (reference.empty()) {
      reference = leak.ops;
      fprintf(out, "ops %zu\n", reference.size());
      for (size_t i = 0; i < reference.size(); i++)
        fprintf(out, "op %zu MM%u %s %u %llu\n", i, reference[i].unit, mm_op_name(reference[i].op), reference[i].m,
                (unsigned long long)(reference[i].issue - origin));
    }
    bool aligned = leak.ops.size() == reference.size();
    for (size_t i = 0; aligned && i < reference.size(); i++) {
      const LeakOp& seen = leak.ops[i];
      const LeakOp& first_seen = reference[i];
      aligned = seen.done && seen.unit == first_seen.unit && seen.op == first_seen.op && seen.m == first_seen.m &&
                seen.issue - origin == first_seen.issue - reference.front().issue;
    }
    if (!b.check(aligned, "job %u: %zu multiplier operations, not the %zu of the first job at the same offsets", j,
                 leak.ops.size(), reference.size()))
      break;

    fprintf(out, "job %u %s", j, fixed[j] ? "fixed" : "random");
    for (const LeakOp& entry : leak.ops) fprintf(out, " %lld", (long long)entry.sum);
    fprintf(out, "\n");
    fflush(out);
    written++;
  }
  fclose(out);

  b.check(leak.stray_dones == 0, "%llu done pulses without a command", (unsigned long long)leak.stray_dones);
  b.check(leak.unknown_scopes == 0, "%llu probe calls from outside u_arith.u_mm0 and u_mm1",
          (unsigned long long)leak.unknown_scopes);
  b.check(written == count, "%u of %u traces written", written, count);
  b.info("%u traces of %zu operations written to %s", written, reference.size(), path.c_str());
  leak.bench = nullptr;
}

}  // namespace

const std::vector<TestCase>& welch_test_cases() {
  static const std::vector<TestCase> cases = {
      {"welch", nullptr, welch},
  };
  return cases;
}

}  // namespace rpk
