#include <openssl/bn.h>
#include <openssl/ec.h>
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
#include "tests.h"

#ifdef RPK_FAULT_BUILD
#include "keys_fault.h"
#include "verilated.h"
#endif

namespace rpk {

namespace {

#ifdef RPK_FAULT_BUILD

using Bytes = std::vector<uint8_t>;

// one condition of an arm, register&mask=value
struct Condition {
  std::string name;
  uint64_t mask = ~uint64_t(0);
  uint64_t value = 0;
  Signal signal;
};

// one upset of dv/tests/cases/dma_upsets.txt
struct Row {
  unsigned line = 0;
  std::string name;
  std::string job;
  std::string path;
  std::vector<unsigned> bits;
  std::string phase;
  std::vector<Condition> arm;
  uint8_t code = kOk;
  unsigned cause = 0;
  std::string description;
};

const char* const kJobs[] = {"rsa", "rsa-slverr", "rsa-decerr", "ecdh521"};
// a bound on T_SEQ where the model gives none, about twice P-521 ECDH's
const uint64_t kSeqBound = 900000;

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

bool parse_arm(const std::string& text, std::vector<Condition>* arm) {
  if (text == "-") return true;
  std::istringstream list(text);
  std::string item;
  while (std::getline(list, item, ',')) {
    Condition c;
    size_t equals = item.find('=');
    size_t amp = item.find('&');
    if (equals == std::string::npos || !number(item.substr(equals + 1), &c.value)) return false;
    if (amp != std::string::npos && amp < equals && !number(item.substr(amp + 1, equals - amp - 1), &c.mask))
      return false;
    c.name = item.substr(0, std::min(equals, amp));
    arm->push_back(c);
  }
  return !arm->empty();
}

// name, job, register, bits, phase, arm, outcome, description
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
    std::string bits, arm, outcome;
    if (!(fields >> row.job >> row.path >> bits >> row.phase >> arm >> outcome)) {
      *error = where + "expected a name, a job, a register, bits, a phase, an arm condition and an outcome";
      return false;
    }
    if (std::find_if(std::begin(kJobs), std::end(kJobs), [&](const char* j) { return row.job == j; }) ==
        std::end(kJobs)) {
      *error = where + "unknown job '" + row.job + "'";
      return false;
    }
    if (row.phase != "fill" && row.phase != "drain") {
      *error = where + "phase '" + row.phase + "' is not fill or drain";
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
    if (!parse_arm(arm, &row.arm)) {
      *error = where + "arm '" + arm + "' is not a list of register=value or register&mask=value";
      return false;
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

// a P-521 ECDH job with an inline key, whose 66-byte result ends in a beat of two bytes
Job* place_ecdh521(Bench& b, uint64_t* dst, uint64_t* dst_bytes) {
  const unsigned field = 66;
  const unsigned y_offset = 80;
  EC_GROUP* group = EC_GROUP_new_by_curve_name(NID_secp521r1);
  BN_CTX* ctx = BN_CTX_new();
  const BIGNUM* n = EC_GROUP_get0_order(group);
  BIGNUM* d = random_below(b.rng(), n);
  BIGNUM* k = random_below(b.rng(), n);
  if (BN_is_zero(d)) BN_one(d);
  if (BN_is_zero(k)) BN_one(k);
  EC_POINT* q = EC_POINT_new(group);
  BIGNUM* x = BN_new();
  BIGNUM* y = BN_new();
  EC_POINT_mul(group, q, k, nullptr, nullptr, ctx);
  EC_POINT_get_affine_coordinates(group, q, x, y, ctx);
  Bytes point(y_offset + field, 0);
  Bytes xb = bn_be(x, field), yb = bn_be(y, field);
  std::copy(xb.begin(), xb.end(), point.begin());
  std::copy(yb.begin(), yb.end(), point.begin() + y_offset);
  Bytes key = bn_be(d, field);
  for (BIGNUM* value : {d, k, x, y}) BN_clear_free(value);
  EC_POINT_free(q);
  BN_CTX_free(ctx);
  EC_GROUP_free(group);

  *dst_bytes = field;
  uint64_t src0 = b.alloc(0, point.size());
  uint64_t keyptr = b.alloc(0, key.size());
  *dst = b.alloc(0, 80);
  b.put(src0, point);
  b.put(keyptr, key);
  Bytes stale(80);
  for (auto& byte : stale) byte = uint8_t(b.rng()());
  b.put(*dst, stale);
  Descriptor desc;
  desc.opcode = kOpEcdh;
  desc.cls = 3;
  desc.flags = kFlagKeyInline;
  desc.tag = uint32_t(b.rng()());
  desc.keyptr = keyptr;
  desc.src0 = src0;
  desc.src1 = b.rng()() & ~uint64_t(15);
  desc.src2 = b.rng()() & ~uint64_t(15);
  desc.dst = *dst;
  return b.place(0, desc);
}

// RSA_PUBLIC of class 1, with a read error on a message beat or a modulus beat where the job names one
Job* place_row_job(Bench& b, const std::string& kind, uint64_t* dst, uint64_t* dst_bytes) {
  if (kind == "ecdh521") return place_ecdh521(b, dst, dst_bytes);
  RsaJob job = place_rsa(b, 0, 1, random_rsa(b.rng(), 1));
  if (kind == "rsa-slverr") b.memory().faults.read[job.src0 + 16] = kRespSlvErr;
  if (kind == "rsa-decerr") b.memory().faults.read[job.src1 + 32] = kRespDecErr;
  *dst = job.dst;
  *dst_bytes = 64;
  return job.job;
}

// a hook ahead of the bench's own on every AXI write beat, removed with its scope
class BeatHook {
 public:
  using Callback = std::function<void(uint64_t cycle, uint64_t addr, const uint8_t* data, uint16_t strobe)>;
  BeatHook(Bench& b, const Callback& hook) : memory_(b.memory()), previous_(b.memory().on_write_beat) {
    auto previous = previous_;
    memory_.on_write_beat = [hook, previous](uint64_t cycle, uint64_t addr, const uint8_t* data, uint16_t strobe) {
      hook(cycle, addr, data, strobe);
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

// One flip into a job that runs alone, once its phase has begun (fill from its fetch, drain from its first result
// write command) and every condition of the arm holds in one cycle. The job must post the row's code, with the
// row's alarm cause for FAULT and without the alarm otherwise, and its destination must read zeros.
void upset_round(Bench& b, Row& row) {
  start(b, 1);
  Verilated::threadContextp()->assertOn(true);
  for (uint8_t opcode : {kOpRsaPublic, kOpEcdh}) b.model.support(opcode);
  b.alarm_expected = false;
  b.check_spans = true;
  b.memory().faults.read.clear();
  uint64_t dst = 0, dst_bytes = 0;
  Job* job = place_row_job(b, row.job, &dst, &dst_bytes);
  if (!job) return;
  const char* name = row.name.c_str();

  Signal target, alarm, cause, wr_valid;
  bool named = b.check(target.resolve(row.path), "line %u: '%s' does not resolve", row.line, row.path.c_str());
  for (Condition& c : row.arm)
    named &= b.check(c.signal.resolve(c.name), "line %u: arm '%s' does not resolve", row.line, c.name.c_str());
  named &= b.check(alarm.resolve("alarm") && cause.resolve("alarm_cause"), "alarm pins do not resolve");
  named &= b.check(wr_valid.resolve("u_dma.u_wr.cmd_valid_reg"), "write command valid does not resolve");
  if (!named) return;

  // after the alarm the destination is written again with zeros from its first beat, so each beat counts once
  BeatHook rewrite(b, [job, &alarm](uint64_t, uint64_t addr, const uint8_t*, uint16_t) {
    if (!alarm.low_bits() || !job->pred.dst.holds_beat(addr)) return;
    auto it = job->dst_count.find(addr);
    if (it != job->dst_count.end() && it->second > 0) it->second--;
  });

  b.doorbell(0, 1);
  if (!b.check(b.wait_until([&] { return job->fetched; }, 4000), "%s: job never fetched", name)) return;
  const JobPrediction& p = job->pred;
  uint64_t seq = p.seq ? p.seq : kSeqBound;
  uint64_t end = job->t0 + p.fill + p.val + seq + p.drain;
  if (row.phase == "drain") {
    // a job alone writes nothing before its result
    bool writing = b.wait_until([&] { return wr_valid.low_bits() == 1; }, end - b.cycle());
    if (!b.check(writing, "%s: no write command in the drain (job %s, T_FILL %llu, T_SEQ %llu)", name,
                 job->done ? code_name(job->code) : "running", (unsigned long long)p.fill, (unsigned long long)seq))
      return;
  }
  bool armed = b.wait_until(
      [&] {
        for (const Condition& c : row.arm)
          if ((c.signal.low_bits() & c.mask) != c.value) return false;
        return true;
      },
      end + 2000 - b.cycle());
  if (!b.check(armed, "%s: the arm never held before the job's end", name)) return;
  if (!b.check(!job->done, "%s: the job ended before the flip", name)) return;

  // the bound checkers hold invariants that the flipped register breaks, so they stay off until the next reset
  Verilated::threadContextp()->assertOn(false);
  b.alarm_expected = true;
  std::string error;
  uint64_t flipped_at = b.cycle();
  if (!b.check(target.flip(row.bits, &error), "%s: %s", name, error.c_str())) return;
  b.info("%s: flipped %s at t0 + %llu (T_FILL %llu, T_VAL %llu, T_SEQ %llu, T_DRAIN %llu)", name,
         target.path().c_str(), (unsigned long long)(flipped_at - job->t0), (unsigned long long)p.fill,
         (unsigned long long)p.val, (unsigned long long)p.seq, (unsigned long long)p.drain);
  uint8_t predicted = job->pred.code;
  job->pred.code = row.code;
  b.check_spans = row.code != kFault && row.code != kIntegrity;

  uint64_t limit = end - std::min(end, b.cycle()) + 4 * reg::kZeroizeBound + 20000;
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

  Bytes result = b.get(dst, dst_bytes);
  b.info("%s: %s (model without the upset %s), alarm %d cause 0x%02llx (%s)", name, code_name(job->code),
         code_name(predicted), alarmed, (unsigned long long)cause.low_bits(), row.description.c_str());
  b.check(job->code == row.code, "%s: posted %s, %s expected", name, code_name(job->code), code_name(row.code));
  if (row.code == kFault)
    b.check(alarmed && cause.low_bits() == row.cause, "%s: alarm %d with cause 0x%02llx, cause 0x%02x expected", name,
            alarmed, (unsigned long long)cause.low_bits(), row.cause);
  else
    b.check(!alarmed, "%s: alarm with cause 0x%02llx, %s alone expected", name, (unsigned long long)cause.low_bits(),
            code_name(row.code));
  b.check(result == Bytes(dst_bytes, 0), "%s: destination not zeroed after %s", name, code_name(job->code));
  b.wait_until([&] { return b.memory().writes_outstanding() == 0; }, 4000);
}

// the rows whose names begin with the group's prefix
void upset_rounds(Bench& b, const std::string& group) {
  std::vector<Row> rows;
  std::string error;
  bool read = read_rows(plusarg("dma-upsets=", "dv/tests/cases/dma_upsets.txt"), &rows, &error);
  if (!b.check(read, "%s", error.c_str())) return;
  unsigned rounds = 0;
  for (Row& row : rows) {
    if (row.name.rfind(group + "_", 0) != 0) continue;
    upset_round(b, row);
    rounds++;
  }
  b.check(rounds > 0, "no %s_ row in the upset list", group.c_str());
  b.memory().faults.read.clear();
  start(b, 1);
  Verilated::threadContextp()->assertOn(true);
  b.alarm_expected = false;
}

// An engine abort against a result write whose first beat has left, and an upset that clears the abort register in its first cycle or some
// cycles later. The flush must hold from the upset until the alarm's zeroize takes it over: no write address is
// raised and no beat leaves with a strobe on in between, and no beat of the destination that leaves after the
// upset carries data under its strobes. The alarm's cause is PARITY, and the
// job in flight posts FAULT or, when the abort has already dropped it, nothing. The bench is not told of the abort,
// so that it holds the job to the alarm's rules.
void abort_upset_round(Bench& b, unsigned delay) {
  start(b, 1);
  Verilated::threadContextp()->assertOn(true);
  b.alarm_expected = false;
  b.check_spans = true;
  RsaJob job = place_rsa(b, 0, 2, random_rsa(b.rng(), 2));
  Signal target, alarm, cause;
  bool named = b.check(target.resolve("u_regs.engine_abort_reg"), "engine abort register does not resolve") &&
               b.check(alarm.resolve("alarm") && cause.resolve("alarm_cause"), "alarm pins do not resolve");
  if (!named) return;

  uint64_t flipped_at = ~uint64_t(0);
  uint64_t alarm_at = ~uint64_t(0);
  unsigned data_beats = 0, window_addrs = 0, window_strobes = 0, beats_after = 0;
  Job* j = job.job;
  bool result_beat = false;
  BeatHook watch(b, [&](uint64_t cycle, uint64_t addr, const uint8_t* data, uint16_t strobe) {
    result_beat |= j->pred.dst.holds_beat(addr) && strobe != 0;
    if (alarm.low_bits() && j->pred.dst.holds_beat(addr)) {
      auto it = j->dst_count.find(addr);
      if (it != j->dst_count.end() && it->second > 0) it->second--;
    }
    // a beat presented at the upset must stay as it was, so the window starts a cycle later
    bool flipped = flipped_at != ~uint64_t(0);
    bool window = flipped && cycle > flipped_at + 1 && (alarm_at == ~uint64_t(0) || cycle <= alarm_at + 2);
    if (window && strobe != 0 && window_strobes++ == 0)
      b.info("abort upset %u: beat at 0x%llx strobe 0x%04x leaves %llu cycles after the upset", delay,
             (unsigned long long)addr, strobe, (unsigned long long)(cycle - flipped_at));
    if (cycle <= flipped_at || !j->pred.dst.holds_beat(addr)) return;
    beats_after++;
    bool zero = true;
    for (unsigned i = 0; i < kBeatBytes; i++) zero &= !(strobe >> i & 1) || data[i] == 0;
    if (!zero && data_beats++ == 0)
      b.info("abort upset %u: beat at 0x%llx strobe 0x%04x carries data %llu cycles after the upset", delay,
             (unsigned long long)addr, strobe, (unsigned long long)(cycle - flipped_at));
  });
  auto previous_addr = b.memory().on_write_addr;
  b.memory().on_write_addr = [&, previous_addr](uint64_t cycle, uint64_t valid_cycle, uint64_t addr, unsigned beats) {
    if (valid_cycle > flipped_at && valid_cycle <= alarm_at) window_addrs++;
    previous_addr(cycle, valid_cycle, addr, beats);
  };

  b.doorbell(0, 1);
  bool fetched = b.wait_until([&] { return j->fetched; }, 4000);
  const JobPrediction& p = j->pred;
  // the abort meets the result's beats on their way out
  bool draining = fetched && b.wait_until([&] { return result_beat; }, p.fill + p.val + p.seq + p.drain + 4000);
  if (b.check(draining, "abort upset %u: no result write", delay)) {
    b.axil().start_write(reg::kCtrl, 1u << 0);
    bool aborting = b.wait_until([&] { return target.low_bits() == 1; }, 200);
    b.check(aborting, "abort upset %u: the engine abort register never set", delay);
    b.tick(delay);
    Verilated::threadContextp()->assertOn(false);
    b.alarm_expected = true;
    b.check_spans = false;
    j->pred.code = kFault;
    std::string error;
    flipped_at = b.cycle();
    b.check(target.low_bits() == 1, "abort upset %u: engine abort register reads 0 before the upset", delay);
    b.check(target.flip({0}, &error), "abort upset %u: %s", delay, error.c_str());
    bool alarmed = b.wait_until([&] { return alarm.low_bits() != 0; }, 16);
    alarm_at = b.cycle();
    b.wait_until([&] { return !b.axil().busy(); }, 2000);
    b.check(b.axil().write_resp == kRespOkay, "abort upset %u: engine abort answered %u", delay, b.axil().write_resp);
    b.check(alarmed && cause.low_bits() == 0x06, "abort upset %u: alarm %d cause 0x%02llx, PARITY (0x06) expected",
            delay, alarmed, (unsigned long long)cause.low_bits());
    b.wait_until([&] { return j->done; }, 4 * reg::kZeroizeBound + 8000);
    b.info("abort upset %u: flipped at cycle %llu, alarm %llu cycles later, %u destination beats after it, job %s",
           delay, (unsigned long long)flipped_at, (unsigned long long)(alarm_at - flipped_at), beats_after,
           j->done ? code_name(j->code) : "posted nothing");
    b.check(window_addrs == 0, "abort upset %u: %u write addresses raised between the upset and the alarm", delay,
            window_addrs);
    b.check(window_strobes == 0, "abort upset %u: %u write beats with strobes on left between the upset and the "
            "alarm's zeroization", delay, window_strobes);
    b.check(data_beats == 0, "abort upset %u: %u destination beats with strobes on carry data after the upset", delay,
            data_beats);
    if (j->done) b.check(j->code == kFault, "abort upset %u: job posted %s, FAULT expected", delay, code_name(j->code));
  }
  b.wait_until([&] { return b.memory().writes_outstanding() == 0; }, 4000);
  b.memory().on_write_addr = previous_addr;
}

void abort_upsets(Bench& b) {
  for (unsigned delay : {0u, 1u, 2u, 6u}) abort_upset_round(b, delay);
  start(b, 1);
  Verilated::threadContextp()->assertOn(true);
  b.alarm_expected = false;
}

#endif

}  // namespace

const std::vector<TestCase>& dma_upset_test_cases() {
  static const std::vector<TestCase> cases = {
#ifdef RPK_FAULT_BUILD
      {"dma-upsets-read", nullptr, [](Bench& b) { upset_rounds(b, "read"); }},
      {"dma-upsets-pack", nullptr, [](Bench& b) { upset_rounds(b, "pack"); }},
      {"dma-upsets-write", nullptr, [](Bench& b) { upset_rounds(b, "write"); }},
      {"dma-upsets-strobes", nullptr, [](Bench& b) { upset_rounds(b, "strobes"); }},
      {"dma-upsets-records", nullptr, [](Bench& b) { upset_rounds(b, "records"); }},
      {"dma-upsets-counts", nullptr, [](Bench& b) { upset_rounds(b, "counts"); }},
      {"dma-upsets-p521", nullptr, [](Bench& b) { upset_rounds(b, "p521"); }},
      {"dma-upsets-abort", nullptr, abort_upsets},
#endif
  };
  return cases;
}

}  // namespace rpk
