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

// RSA_PUBLIC of class 2 for every job of a row
constexpr unsigned kClass = 2;

// one upset of dv/tests/cases/job_upsets.txt
struct Row {
  unsigned line = 0;
  std::string name;
  unsigned jobs = 2;
  std::string path;
  std::vector<unsigned> bits;
  std::string base;
  uint64_t offset = 0;
  std::string arm;
  uint64_t arm_mask = ~uint64_t(0);
  uint64_t arm_value = 0;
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

// name, jobs, register, bits, moment, arm, outcome, description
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
    std::string jobs, bits, moment, outcome;
    if (!(fields >> jobs >> row.path >> bits >> moment >> row.arm >> outcome)) {
      *error = where + "expected a name, a job count, a register, bits, a moment, an arm condition and an outcome";
      return false;
    }
    uint64_t count = 0;
    if (!number(jobs, &count) || count < 2 || count > 3) {
      *error = where + "job count '" + jobs + "' is not 2 or 3";
      return false;
    }
    row.jobs = unsigned(count);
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
      size_t equals = row.arm.find('=');
      size_t amp = row.arm.find('&');
      bool parsed = equals != std::string::npos && number(row.arm.substr(equals + 1), &row.arm_value);
      if (parsed && amp != std::string::npos && amp < equals)
        parsed = number(row.arm.substr(amp + 1, equals - amp - 1), &row.arm_mask);
      if (!parsed) {
        *error = where + "arm condition '" + row.arm + "' is not register=value or register&mask=value";
        return false;
      }
      row.arm = row.arm.substr(0, std::min(equals, amp));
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

// One flip into the first of the row's queued RSA_PUBLIC jobs, at its moment once the arm condition holds. The
// first job must post the row's code, with the row's alarm cause for FAULT and without the alarm otherwise, and
// zeros over its destination. Every job fetched before an alarm must post, FAULT after the alarm, and the bench
// holds each to its fields, its span without the alarm and its place in the order. A job that posts nothing within
// the bound is a hang.
void upset_round(Bench& b, const Row& row) {
  start(b, 1);
  Verilated::threadContextp()->assertOn(true);
  b.alarm_expected = false;
  b.check_spans = true;
  std::vector<RsaJob> placed;
  for (unsigned j = 0; j < row.jobs; j++) placed.push_back(place_rsa(b, 0, kClass, random_rsa(b.rng(), kClass)));
  Job* job = placed[0].job;
  const uint64_t dst_bytes = 64 * kClass;
  const char* name = row.name.c_str();

  Signal target, arm, alarm, cause;
  bool named = b.check(target.resolve(row.path), "line %u: '%s' does not resolve", row.line, row.path.c_str());
  if (row.arm != "-")
    named &= b.check(arm.resolve(row.arm), "line %u: arm '%s' does not resolve", row.line, row.arm.c_str());
  named &= b.check(alarm.resolve("alarm") && cause.resolve("alarm_cause"), "alarm pins do not resolve");
  if (!named) return;

  // after the alarm a destination is written again with zeros from its first beat, so each beat counts once
  BeatHook rewrite(b, [&placed, &alarm](uint64_t addr) {
    if (!alarm.low_bits()) return;
    for (const RsaJob& queued : placed) {
      Job* j = queued.job;
      if (!j->pred.dst.holds_beat(addr)) continue;
      auto it = j->dst_count.find(addr);
      if (it != j->dst_count.end() && it->second > 0) it->second--;
    }
  });

  b.doorbell(0, row.jobs);
  if (!b.check(b.wait_until([&] { return job->fetched; }, 4000), "%s: job never fetched", name)) return;
  const JobPrediction& p = job->pred;
  uint64_t from = job->t0 + (row.base == "t0" ? 0 : p.fill + p.val) + (row.base == "drain" ? p.seq : 0) + row.offset;
  uint64_t end = job->t0 + p.fill + p.val + p.seq + p.drain;
  if (!b.check(from < end, "%s: t0 + %llu lies past the job's end at t0 + %llu", name,
               (unsigned long long)(from - job->t0), (unsigned long long)(end - job->t0)))
    return;
  if (from > b.cycle()) b.tick(unsigned(from - b.cycle()));
  if (row.arm != "-") {
    bool armed = b.wait_until([&] { return (arm.low_bits() & row.arm_mask) == row.arm_value; }, end - b.cycle());
    if (!b.check(armed, "%s: %s&0x%llx never read 0x%llx before the job's end", name, row.arm.c_str(),
                 (unsigned long long)row.arm_mask, (unsigned long long)row.arm_value))
      return;
  }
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
  job->pred.code = row.code;
  b.check_spans = row.code != kFault;

  // every job's schedule, the zeroization after an alarm and the rewrites, with room to spare
  uint64_t span = p.fill + p.val + p.seq + p.drain;
  uint64_t limit = end - b.cycle() + row.jobs * span + 4 * reg::kZeroizeBound + 20000;
  // after the alarm no descriptor is fetched, so a job still unfetched then posts nothing
  bool alarmed = false;
  uint64_t alarm_at = 0;
  std::vector<bool> owed(row.jobs, true);
  bool done = b.wait_until(
      [&] {
        if (!alarmed && alarm.low_bits()) {
          alarmed = true;
          alarm_at = b.cycle();
          for (unsigned j = 0; j < row.jobs; j++) {
            Job* queued = placed[j].job;
            owed[j] = queued->done || queued->fetched;
            if (!queued->done) queued->pred.code = kFault;
          }
          b.check_spans = false;
        }
        for (unsigned j = 0; j < row.jobs; j++)
          if (owed[j] && !placed[j].job->done) return false;
        return true;
      },
      limit);
  std::string posted;
  for (unsigned j = 0; j < row.jobs; j++) {
    const Job* queued = placed[j].job;
    char text[80];
    snprintf(text, sizeof text, "%sjob %u %s span %llu", j ? ", " : "", j,
             queued->done ? code_name(queued->code) : owed[j] ? "posted nothing" : "unfetched at the alarm",
             (unsigned long long)queued->span);
    posted += text;
  }
  Bytes dst = b.get(placed[0].dst, dst_bytes);
  bool zeroed = dst == Bytes(dst_bytes, 0);
  // an alarm after the job's last output response leaves its result, which the bench compares with the model
  bool kept = job->done && b.outputs_kept(job);
  b.info("%s: %s, alarm %d %llu cycles after the flip, cause 0x%02llx, job 0 destination %s (%s)", name,
         posted.c_str(), alarmed, (unsigned long long)(alarmed ? alarm_at - flipped_at : 0),
         (unsigned long long)cause.low_bits(), kept ? "kept" : zeroed ? "zeros" : "not zeros", row.description.c_str());
  if (!b.check(done, "%s: hang, a job posted nothing %llu cycles after the flip", name, (unsigned long long)limit))
    return;
  for (unsigned j = 0; j < row.jobs; j++)
    b.check(owed[j] || !placed[j].job->done, "%s: job %u posted though it was not fetched before the alarm", name, j);
  b.check(job->code == row.code, "%s: posted %s, %s expected", name, code_name(job->code), code_name(row.code));
  if (row.code == kFault)
    b.check(alarmed && cause.low_bits() == row.cause, "%s: alarm %d with cause 0x%02llx, cause 0x%02x expected", name,
            alarmed, (unsigned long long)cause.low_bits(), row.cause);
  else
    b.check(!alarmed, "%s: alarm with cause 0x%02llx, %s alone expected", name, (unsigned long long)cause.low_bits(),
            code_name(row.code));
  b.check(zeroed || kept, "%s: job 0 destination not zeroed after %s", name, code_name(job->code));
  b.wait_until([&] { return b.memory().writes_outstanding() == 0; }, 4000);
}

// the rows whose names begin with the group's prefix
void upset_rounds(Bench& b, const std::string& group) {
  std::vector<Row> rows;
  std::string error;
  bool read = read_rows(plusarg("job-upsets=", "dv/tests/cases/job_upsets.txt"), &rows, &error);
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

const std::vector<TestCase>& job_upset_test_cases() {
  static const std::vector<TestCase> cases = {
#ifdef RPK_FAULT_BUILD
      {"job-upsets-order", nullptr, [](Bench& b) { upset_rounds(b, "order"); }},
      {"job-upsets-slot", nullptr, [](Bench& b) { upset_rounds(b, "slot"); }},
      {"job-upsets-marks", nullptr, [](Bench& b) { upset_rounds(b, "marks"); }},
      {"job-upsets-record", nullptr, [](Bench& b) { upset_rounds(b, "record"); }},
#endif
  };
  return cases;
}

}  // namespace rpk
