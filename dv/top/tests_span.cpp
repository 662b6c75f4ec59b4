#include <cstdio>
#include <string>
#include <vector>

#include "jobs.h"
#include "tests.h"

namespace rpk {

namespace {

struct Outcome {
  std::string what;
  Job* job = nullptr;
  uint8_t code = kOk;
};

// the job's code, a span of its full schedule, and no alarm
void expect_own_end(Bench& b, const Outcome& seen) {
  const char* what = seen.what.c_str();
  Job* job = seen.job;
  if (!b.check(job && job->done, "%s: no completion record", what)) return;
  b.check(job->code == seen.code, "%s: posted %s, expected %s", what, code_name(job->code), code_name(seen.code));
  const JobPrediction& p = job->pred;
  if (b.check(p.span_known, "%s: the model gives no span", what))
    b.check(job->span == p.fill + p.val + p.seq + p.drain,
            "%s: span %llu, the full schedule T_FILL %llu + T_VAL %llu + T_SEQ %llu + T_DRAIN %llu expected", what,
            (unsigned long long)job->span, (unsigned long long)p.fill, (unsigned long long)p.val,
            (unsigned long long)p.seq, (unsigned long long)p.drain);
  b.info("%s: %s after %llu cycles", what, code_name(job->code), (unsigned long long)job->span);
}

void expect_no_alarm(Bench& b, const char* when) {
  uint32_t status = b.read(reg::kStatus);
  uint32_t alarm = b.read(reg::kAlarm);
  b.check(!(status & reg::kStatusAlarm) && alarm == 0, "%s: STATUS 0x%08x, ALARM 0x%08x, no alarm expected", when,
          status, alarm);
}

// a rejected input, an entropy stall past its bound and a ring abort in mid-sequencer each end the job with its
// own code after its full schedule, and none of them raises the span alarm; the DRBG is silent from reset
void span_own_errors(Bench& b) {
  start(b);
  std::vector<Outcome> seen;

  RsaOperands rejected = random_rsa(b.rng(), 1);
  rejected.message = rejected.modulus;
  seen.push_back({"RSA_PUBLIC class 1 with m = N", place_rsa(b, 0, 1, rejected).job, kBadOperand});
  run(b, 0, 1, rsa_timeout(1, 1));
  expect_no_alarm(b, "after the rejected input");

  DhKey dh = make_dh_key(b.rng(), 1);
  if (b.check(!dh.prime.empty(), "no class 1 DH prime")) {
    BIGNUM* prime = from_bytes(dh.prime);
    BIGNUM* base = random_below(b.rng(), prime);
    std::vector<uint8_t> message = to_bytes(base, dh.prime.size());
    BN_free(base);
    BN_free(prime);
    b.model.entropy_code = kEntropyStall;
    PrivateJob starved = place_private(b, 0, kOpDhModexp, 1, message, dh_block(dh, dh_pair_random(b.rng(), dh)));
    seen.push_back({"DH_MODEXP class 1 with a silent DRBG", starved.job, kEntropyStall});
    run(b, 0, 1, private_timeout(1, 1) + 4 * kEntropyStallBound);
    b.entropy().stall = 0;
    b.model.entropy_code = kOk;
    expect_no_alarm(b, "after the entropy stall");
  }

  // the abort lands halfway through the sequencer
  RsaJob running = place_rsa(b, 0, 2, random_rsa(b.rng(), 2));
  b.doorbell(0, 1);
  b.wait_until([&] { return running.job->fetched; }, 1000);
  const JobPrediction& p = running.job->pred;
  uint64_t middle = running.job->t0 + p.fill + p.val + p.seq / 2;
  if (middle > b.cycle()) b.tick(unsigned(middle - b.cycle()));
  b.abort_ring(0);
  bool ended = b.wait_until([&] { return b.read(reg::ring(0, reg::kRingCtrl)) == 0; }, rsa_timeout(2, 2));
  b.check(ended, "ring abort did not complete");
  b.ring(0).aborting = false;
  b.ring(0).enabled = false;
  b.wait_jobs(rsa_timeout(2, 1));
  seen.push_back({"RSA_PUBLIC class 2 aborted in mid-sequencer", running.job, kAborted});
  expect_no_alarm(b, "after the ring abort");

  for (const Outcome& outcome : seen) expect_own_end(b, outcome);

  // the engine still runs jobs
  b.check(b.enable_ring(0) == kRespOkay, "ring 0 enable after the abort");
  RsaJob after = place_rsa(b, 0, 1, random_rsa(b.rng(), 1));
  run(b, 0, 1, rsa_timeout(1, 1));
  b.check(after.job->code == kOk, "job after the errors posted %s", code_name(after.job->code));
  expect_no_alarm(b, "at the end");
  b.check_rings();
  b.check_counters();
  b.check_irq();
}

}  // namespace

const std::vector<TestCase>& span_test_cases() {
  static const std::vector<TestCase> cases = {
      {"span-own-errors", [](BenchOptions& options) { options.entropy_stall = 1.0; }, span_own_errors},
  };
  return cases;
}

}  // namespace rpk
