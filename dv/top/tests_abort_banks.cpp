#include <algorithm>
#include <cstdio>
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

constexpr unsigned kClass = 1;
// the third job's doorbell ahead of the second job's release, so its fill holds the first job's bank when the
// second job's clear is requested
constexpr uint64_t kBellLead = 130;
// outstanding bursts at the abort: eight reads and eight writes of 16 beats each, at the longest latency
constexpr uint64_t kBusDrain = 2 * (AxiMemory::kMaxOutstanding * 16 + AxiMemory::kMaxLatency);
// first abort response of the full sweep, after the first job's descriptor read
constexpr uint64_t kSweepFirst = 16;

std::string plusarg(const char* name, const char* fallback) {
  std::string match = Verilated::threadContextp()->commandArgsPlusMatch(name);
  std::string prefix = std::string("+") + name;
  return match.size() > prefix.size() ? match.substr(prefix.size()) : fallback;
}

// operand memory probes

struct BankProbe {
  unsigned bank = 0;
  ZeroizeProbe probe;
  Signal signal;
};

bool bank_probes(Bench& b, std::vector<BankProbe>* out) {
  std::vector<ZeroizeProbe> probes;
  std::string error;
  bool read = read_zeroize_probes(plusarg("zeroize-probes=", "dv/tests/cases/zeroize_probes.txt"), &probes, &error);
  if (!b.check(read, "%s", error.c_str())) return false;
  const std::string prefix = "u_opmem.gen_bank[";
  const std::string memory = ".u_macro.mem";
  for (const ZeroizeProbe& probe : probes) {
    const std::string& name = probe.name;
    if (name.compare(0, prefix.size(), prefix) != 0 || name.size() < memory.size() ||
        name.compare(name.size() - memory.size(), memory.size(), memory) != 0)
      continue;
    BankProbe entry;
    entry.bank = unsigned(name[prefix.size()] - '0');
    entry.probe = probe;
    if (!b.check(entry.signal.resolve(name), "zeroize probe line %u: '%s' does not resolve", probe.line, name.c_str()))
      return false;
    out->push_back(entry);
  }
  unsigned per_bank[2] = {};
  for (const BankProbe& entry : *out)
    if (entry.bank < 2) per_bank[entry.bank]++;
  return b.check(per_bank[0] == 2 && per_bank[1] == 2 && out->size() == 4,
                 "the zeroization probes name %u and %u macros of banks 0 and 1, two each expected", per_bank[0],
                 per_bank[1]);
}

bool bank_zero(std::vector<BankProbe>& probes, unsigned bank, std::string* first_set) {
  for (BankProbe& entry : probes)
    if (entry.bank == bank && !entry.signal.zero(entry.probe, first_set)) return false;
  return true;
}

// Cycles of one arrangement, from a run without an abort, counted from the first job's t0. The clears follow
// the job timing rules: a bank's clear starts three cycles after the last result response of its job, or in
// the cycle after the other bank's clear ends, and lasts the model's clear length.
struct Timeline {
  unsigned jobs = 1;
  uint64_t fetch[3] = {};
  uint64_t response[3] = {};
  uint64_t bell = 0;
  uint64_t write_cycles = 0;
  uint64_t clear_start[2] = {};
  uint64_t clear_end[2] = {};
  unsigned clear_bank[2] = {};
};

struct Window {
  const char* name;
  unsigned clear;
  bool end;
};

struct Verdict {
  uint64_t at = 0;
  std::string label;
  uint64_t errors = 0;
  std::string seen;
};

void fresh_start(Bench& b) {
  b.memory().faults.read.clear();
  b.memory().faults.write.clear();
  b.memory().configure(AxiMemoryConfig{});
  start(b, 1);
  Verilated::threadContextp()->assertOn(true);
  b.alarm_expected = false;
  b.check_spans = true;
}

std::vector<Job*> place_jobs(Bench& b, unsigned count) {
  std::vector<Job*> jobs;
  for (unsigned i = 0; i < count; i++) jobs.push_back(place_rsa(b, 0, kClass, random_rsa(b.rng(), kClass)).job);
  return jobs;
}

void tick_to(Bench& b, uint64_t cycle) {
  if (cycle > b.cycle()) b.tick(unsigned(cycle - b.cycle()));
}

bool calibrate(Bench& b, unsigned count, Timeline* t) {
  fresh_start(b);
  t->jobs = count;
  std::vector<Job*> jobs = place_jobs(b, count);
  b.doorbell(0, count == 1 ? 1 : 2);
  bool fetched = b.wait_until([&] { return jobs[0]->fetched && (count == 1 || jobs[1]->fetched); }, 8000);
  if (!b.check(fetched, "calibration of %u jobs: the first jobs were not fetched", count)) return false;
  uint64_t t0 = jobs[0]->t0;
  if (count == 3) {
    const JobPrediction& first = jobs[0]->pred;
    const JobPrediction& second = jobs[1]->pred;
    uint64_t first_done = t0 + first.fill + first.val + first.seq;
    uint64_t release = std::max(jobs[1]->t0 + second.fill, first_done) + second.val + second.seq;
    t->bell = release - kBellLead - t0;
    tick_to(b, t0 + t->bell);
    uint64_t before = b.cycle();
    b.check(b.doorbell(0, 1) == kRespOkay, "calibration: third doorbell refused");
    t->write_cycles = b.cycle() - before;
  }
  b.wait_jobs(rsa_timeout(kClass, count));
  for (unsigned i = 0; i < count; i++) {
    Job* job = jobs[i];
    if (!b.check(job->done && job->code == kOk, "calibration of %u jobs: job %u ended with %s", count, i,
                 code_name(job->code)))
      return false;
    t->fetch[i] = job->t0 - t0;
    t->response[i] = job->result_resp - t0;
  }
  uint64_t clear = jobs[0]->pred.bank_clear;
  t->clear_start[0] = t->response[0] + 3;
  t->clear_end[0] = t->clear_start[0] + clear - 1;
  t->clear_bank[0] = unsigned(jobs[0]->bank);
  if (count == 3) {
    t->clear_start[1] = std::max(t->response[1] + 3, t->clear_end[0] + 1);
    t->clear_end[1] = t->clear_start[1] + clear - 1;
    t->clear_bank[1] = unsigned(jobs[1]->bank);
    // the second job holds the other bank through the first clear, the third the first bank through the second
    b.check(jobs[1]->bank != jobs[0]->bank && t->response[1] > t->clear_end[0],
            "calibration: the second job does not hold the other bank through the first clear");
    b.check(jobs[2]->bank == jobs[0]->bank && jobs[2]->first_read - t0 < t->clear_start[1] &&
                jobs[2]->cpl_valid - t0 > t->clear_start[1],
            "calibration: the third job does not hold the first bank when the second clear starts");
  }
  b.info("calibration of %u jobs: fetches at t0+%llu, t0+%llu, t0+%llu, result responses at t0+%llu, t0+%llu, "
         "t0+%llu, clears t0+%llu..%llu and t0+%llu..%llu, third doorbell at t0+%llu", count,
         (unsigned long long)t->fetch[0], (unsigned long long)t->fetch[1], (unsigned long long)t->fetch[2],
         (unsigned long long)t->response[0], (unsigned long long)t->response[1], (unsigned long long)t->response[2],
         (unsigned long long)t->clear_start[0], (unsigned long long)t->clear_end[0],
         (unsigned long long)t->clear_start[1], (unsigned long long)t->clear_end[1], (unsigned long long)t->bell);
  return true;
}

// One run from a fresh reset with the engine abort's response at t0 + at. ABORTING must clear within the
// remaining schedules of the jobs in flight, the bursts outstanding and two bank clears, with both banks at
// zero and no assertion; the ring enabled again then runs every job to the model's result.
Verdict abort_run(Bench& b, std::vector<BankProbe>& probes, const Timeline& t, uint64_t at, const std::string& label) {
  Verdict verdict;
  verdict.at = at;
  verdict.label = label;
  uint64_t errors = b.errors();
  VerilatedContext* context = Verilated::threadContextp();
  int asserts = context->errorCount();
  const char* what = label.c_str();
  auto note = [&](const std::string& text) { verdict.seen += (verdict.seen.empty() ? "" : "; ") + text; };

  fresh_start(b);
  std::vector<Job*> jobs = place_jobs(b, t.jobs);
  b.doorbell(0, t.jobs == 1 ? 1 : 2);
  if (!b.check(b.wait_until([&] { return jobs[0]->fetched; }, 8000), "%s: first job not fetched", what)) {
    note("first job not fetched");
    verdict.errors = b.errors() - errors;
    return verdict;
  }
  uint64_t t0 = jobs[0]->t0;
  bool bell_first = t.jobs == 3 && t.bell + 2 * t.write_cycles + 2 <= at;
  if (bell_first) {
    tick_to(b, t0 + t.bell);
    b.check(b.doorbell(0, 1) == kRespOkay, "%s: third doorbell refused", what);
  }

  uint64_t abort_at = t0 + at;
  b.engine_abort(abort_at);
  for (unsigned i = 0; i < t.jobs; i++) {
    Job* job = jobs[i];
    if (job->fetched && job->t0 <= abort_at)
      b.check(job->t0 - t0 == t.fetch[i], "%s: job %u fetched at t0+%llu, t0+%llu without the abort", what, i,
              (unsigned long long)(job->t0 - t0), (unsigned long long)t.fetch[i]);
    if (job->result_resp && job->result_resp <= abort_at)
      b.check(job->result_resp - t0 == t.response[i], "%s: job %u result response at t0+%llu, t0+%llu without the "
              "abort", what, i, (unsigned long long)(job->result_resp - t0), (unsigned long long)t.response[i]);
  }

  // ABORTING bound
  uint64_t bound = kBusDrain;
  for (Job* job : b.in_flight()) bound += job->pred.val + job->pred.seq;
  bound += 2 * (jobs[0]->pred.bank_clear + 3);
  uint32_t status = 0;
  do {
    status = b.read(reg::kStatus);
  } while ((status & reg::kStatusAborting) && b.cycle() - abort_at <= bound);
  uint64_t cleared = b.cycle() - abort_at;

  if (!b.check(!(status & reg::kStatusAborting), "%s: STATUS 0x%08x, ABORTING still set %llu cycles after the "
               "engine abort's response (bound %llu)", what, status, (unsigned long long)cleared,
               (unsigned long long)bound)) {
    char text[160];
    uint8_t enable = b.enable_ring(0);
    uint8_t again = b.write(reg::kCtrl, 1);
    b.tick(64);
    uint32_t later = b.read(reg::kStatus);
    snprintf(text, sizeof text, "STATUS 0x%08x after %llu cycles, ENABLE answers %s, a second abort %s, STATUS 0x%08x",
             status, (unsigned long long)cleared, enable == kRespOkay ? "OKAY" : "SLVERR",
             again == kRespOkay ? "OKAY" : "refused", later);
    note(text);
  } else {
    for (unsigned bank = 0; bank < 2; bank++) {
      std::string first_set;
      bool zero = bank_zero(probes, bank, &first_set);
      if (!b.check(zero, "%s: ABORTING read clear %llu cycles after the abort while operand bank %u holds data: %s",
                   what, (unsigned long long)cleared, bank, first_set.c_str()))
        note("bank " + std::to_string(bank) + " not cleared: " + first_set);
    }
    b.check(status & reg::kStatusDmaIdle, "%s: STATUS 0x%08x, ABORTING clear without DMA_IDLE", what, status);
    b.check(!(status & reg::kStatusAlarm), "%s: STATUS 0x%08x shows the alarm", what, status);
  }
  if (!b.check(context->errorCount() == asserts, "%s: %d assertions failed", what, context->errorCount() - asserts))
    note(std::to_string(context->errorCount() - asserts) + " assertion(s) failed");
  asserts = context->errorCount();

  // ring enabled again
  if (!(status & reg::kStatusAborting)) {
    b.engine_abort_settled();
    uint8_t enable = b.enable_ring(0);
    if (!b.check(enable == kRespOkay, "%s: ring enable after the abort answered %u", what, enable)) {
      note("ring enable refused after ABORTING cleared");
    } else {
      if (t.jobs == 3 && !bell_first) b.doorbell(0, 1);
      jobs.push_back(place_rsa(b, 0, kClass, random_rsa(b.rng(), kClass)).job);
      b.doorbell(0, 1);
      b.wait_jobs(rsa_timeout(kClass, unsigned(jobs.size())));
      unsigned failed = 0;
      for (Job* job : jobs)
        failed += !b.check(job->done && job->code == kOk, "%s: ring 0 job %u ended %s after the ring was enabled "
                           "again", what, job->k, job->done ? code_name(job->code) : "never");
      if (failed) note(std::to_string(failed) + " job(s) did not complete after the ring was enabled again");
      b.check(context->errorCount() == asserts, "%s: assertions failed after the ring was enabled again", what);
    }
  }
  verdict.errors = b.errors() - errors;
  if (verdict.errors && verdict.seen.empty()) note("bench checks failed, see above");
  return verdict;
}

void sweep(Bench& b, std::vector<BankProbe>& probes, unsigned count, bool full, std::vector<Verdict>* failed) {
  Timeline t;
  if (!calibrate(b, count, &t)) return;
  std::vector<std::pair<uint64_t, std::string>> points;
  char label[96];
  if (full) {
    // +sweep-at=N repeats the run of one cycle
    uint64_t only = std::stoull(plusarg("sweep-at=", "0"));
    uint64_t last = t.clear_end[count == 3 ? 1 : 0] + 8;
    for (uint64_t at = kSweepFirst; at <= last; at++) {
      if (only && at != only) continue;
      snprintf(label, sizeof label, "%u job%s, abort at t0+%llu", count, count == 1 ? "" : "s",
               (unsigned long long)at);
      points.push_back({at, label});
    }
  } else {
    const int span = 3;
    for (unsigned clear = 0; clear < (count == 3 ? 2u : 1u); clear++)
      for (bool end : {false, true})
        for (int d = -span; d <= span; d++) {
          uint64_t at = (end ? t.clear_end[clear] : t.clear_start[clear]) + d;
          snprintf(label, sizeof label, "%u job%s, abort at t0+%llu (clear of bank %u %s %+d)", count,
                   count == 1 ? "" : "s", (unsigned long long)at, t.clear_bank[clear], end ? "end" : "start", d);
          points.push_back({at, label});
        }
  }
  // the full sweep may be split over processes, each taking every shards-th cycle
  unsigned shard = unsigned(std::stoul(plusarg("sweep-shard=", "0")));
  unsigned shards = std::max(1u, unsigned(std::stoul(plusarg("sweep-shards=", "1"))));
  unsigned bad = 0, runs = 0;
  for (size_t i = shard; i < points.size(); i += shards) {
    const auto& [at, name] = points[i];
    runs++;
    Verdict verdict = abort_run(b, probes, t, at, name);
    if (verdict.errors) {
      bad++;
      failed->push_back(verdict);
    }
    if (!full || verdict.errors) b.info("%s: %s", name.c_str(), verdict.errors ? verdict.seen.c_str() : "pass");
    if (full && runs % 100 == 0) b.info("%u job%s: %u runs up to t0+%llu, %u failed", count, count == 1 ? "" : "s",
                                        runs, (unsigned long long)at, bad);
    // a shard's log is a file, so each line is flushed to keep a stopped sweep readable
    fflush(stdout);
  }
  b.info("%u job%s: %u of %u abort cycles failed", count, count == 1 ? "" : "s", bad, runs);
}

void engine_abort_banks(Bench& b, bool full) {
  VerilatedContext* context = Verilated::threadContextp();
  // an assertion counts against its own run instead of stopping the sweep
  int limit = context->errorLimit();
  context->errorLimit(1 << 30);
  std::vector<BankProbe> probes;
  fresh_start(b);
  if (!bank_probes(b, &probes)) return;
  std::vector<Verdict> failed;
  sweep(b, probes, 1, full, &failed);
  sweep(b, probes, 3, full, &failed);
  for (const Verdict& verdict : failed)
    b.info("failed: %s: %s", verdict.label.c_str(), verdict.seen.c_str());
  context->errorLimit(limit);
}

#endif

}  // namespace

const std::vector<TestCase>& abort_banks_test_cases() {
  static const std::vector<TestCase> cases = {
#ifdef RPK_FAULT_BUILD
      {"engine-abort-banks", nullptr, [](Bench& b) { engine_abort_banks(b, false); }},
      {"engine-abort-banks-full", nullptr, [](Bench& b) { engine_abort_banks(b, true); }},
#endif
  };
  return cases;
}

}  // namespace rpk
