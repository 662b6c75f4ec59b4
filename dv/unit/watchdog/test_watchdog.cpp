#include <cstdint>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_watchdog.h"
#include "rpk_model.h"
#include "tb_util.h"

namespace {

struct Spans {
  uint8_t opcode = 0;
  uint8_t cls = 0;
  uint64_t val = 0;
  uint64_t seq = 0;
};

// T_VAL and T_SEQ of every opcode and class or curve, from the model
bool model_spans(uint8_t opcode, uint8_t cls, Spans* spans, std::string* why) {
  spans->opcode = opcode;
  spans->cls = cls;
  if (opcode == rpk::kOpRsaPublic) {
    spans->val = rpk::timing::rsa_public_val(cls);
    spans->seq = rpk::timing::rsa_public_seq(cls);
    return true;
  }
  if (opcode == rpk::kOpRsaPrivateCrt || opcode == rpk::kOpDhModexp)
    return rpk::timing::private_schedule(opcode, cls, &spans->val, &spans->seq);
  spans->val = 1;
  return rpk::timing::ecc_seq(opcode, cls, &spans->seq, why);
}

std::vector<std::pair<uint8_t, uint8_t>> every_job() {
  std::vector<std::pair<uint8_t, uint8_t>> jobs;
  for (uint8_t op : {rpk::kOpRsaPublic, rpk::kOpRsaPrivateCrt, rpk::kOpDhModexp})
    for (uint8_t cls = 1; cls <= 8; cls++) jobs.push_back({op, cls});
  for (uint8_t op : {rpk::kOpEcdh, rpk::kOpEcdsaSign, rpk::kOpEcdsaVerify})
    for (uint8_t curve = 1; curve <= 3; curve++) jobs.push_back({op, curve});
  jobs.push_back({rpk::kOpX25519, 4});
  return jobs;
}

enum class Done { kOwn, kOther, kNone };

struct Tb {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vtb_watchdog> dut;
  Score score{"watchdog"};
  long cycle = 0;
  long first_fault = -1;

  Tb(int argc, char** argv) : context(new VerilatedContext) {
    context->commandArgs(argc, argv);
    dut.reset(new Vtb_watchdog(context.get()));
  }

  void quiet() {
    dut->start = 0;
    dut->val_done = 0;
    dut->exp_done = 0;
    dut->ecc_done = 0;
    dut->alarm = 0;
    dut->upset = 0;
  }

  void step() {
    dut->clk = 0;
    dut->eval();
    if (dut->fault_span && first_fault < 0) first_fault = cycle;
    dut->clk = 1;
    dut->eval();
    cycle++;
  }

  void idle(long cycles) {
    for (long i = 0; i < cycles; i++) {
      quiet();
      step();
    }
  }

  void reset() {
    quiet();
    dut->rst_n = 0;
    for (int i = 0; i < 3; i++) step();
    dut->rst_n = 1;
    idle(2);
    first_fault = -1;
  }

  void start(const Spans& job) {
    dut->start = 1;
    dut->start_opcode = job.opcode;
    dut->start_class = job.cls;
    dut->start_ecc = rpk::Model::is_ecc(job.opcode);
  }

  void seq_done(const Spans& job, Done which) {
    bool ecc = rpk::Model::is_ecc(job.opcode);
    if (which == Done::kOwn) (ecc ? dut->ecc_done : dut->exp_done) = 1;
    if (which == Done::kOther) (ecc ? dut->exp_done : dut->ecc_done) = 1;
  }

  // one job from its start; val_shift and seq_shift move the dones off their due cycles, a seq_shift of
  // kNever leaves the sequencer's done out, alarm_at raises the alarm that many cycles after the start
  static constexpr long kNever = 1L << 40;
  long run(const Spans& job, long val_shift, long seq_shift, Done which = Done::kOwn, long alarm_at = -1) {
    reset();
    long t_start = cycle;
    long val_at = t_start + long(job.val) + val_shift;
    long seq_at = val_at + long(job.seq) + seq_shift;
    long end = std::min(seq_at, val_at + long(job.seq) + 1) + 8;
    quiet();
    start(job);
    step();
    while (cycle < end) {
      quiet();
      if (cycle == val_at) dut->val_done = 1;
      if (cycle == seq_at) seq_done(job, which);
      if (alarm_at >= 0 && cycle >= t_start + alarm_at) dut->alarm = 1;
      step();
    }
    return first_fault < 0 ? -1 : first_fault - t_start;
  }
};

constexpr long kNever = Tb::kNever;

void check_table(Tb& tb) {
  std::printf("span table against the model\n");
  unsigned rows = 0;
  for (auto [op, cls] : every_job()) {
    Spans model;
    std::string why;
    char what[200];
    bool known = model_spans(op, cls, &model, &why);
    std::snprintf(what, sizeof what, "opcode 0x%02x class %u: the model has no span: %s", op, cls, why.c_str());
    if (!tb.score.expect(known, what, tb.cycle)) continue;
    tb.dut->table_opcode = op;
    tb.dut->table_class = cls;
    tb.dut->eval();
    std::snprintf(what, sizeof what, "opcode 0x%02x class %u: table T_VAL %u T_SEQ %u, model %llu %llu", op, cls,
                  tb.dut->table_val, tb.dut->table_seq, (unsigned long long)model.val,
                  (unsigned long long)model.seq);
    tb.score.expect(tb.dut->table_val == model.val && tb.dut->table_seq == model.seq, what, tb.cycle);
    rows++;
  }
  std::printf("  %u rows compared\n", rows);
  tb.dut->table_opcode = rpk::kOpEcdh;
  tb.dut->table_class = 4;
  tb.dut->eval();
  tb.score.expect(tb.dut->table_val == 0, "ECDH on curve 4 gives no span", tb.cycle);
}

void expect_fault(Tb& tb, long got, long want, const char* what) {
  char text[200];
  std::snprintf(text, sizeof text, "%s: SPAN %ld cycles after the start, expected %ld", what, got, want);
  tb.score.expect(got == want, text, tb.cycle);
}

void check_rule(Tb& tb, const Spans& job) {
  std::printf("rule on opcode 0x%02x class %u (T_VAL %llu, T_SEQ %llu)\n", job.opcode, job.cls,
              (unsigned long long)job.val, (unsigned long long)job.seq);
  long val = long(job.val), end = long(job.val + job.seq);
  // the flag is registered, so it follows the done or the due cycle by one
  expect_fault(tb, tb.run(job, 0, 0), -1, "on time");
  if (val > 1) expect_fault(tb, tb.run(job, -1, 0), val, "validator done a cycle early");
  expect_fault(tb, tb.run(job, 1, 0), val + 1, "validator done a cycle late");
  expect_fault(tb, tb.run(job, 0, -1), end, "sequencer done a cycle early");
  expect_fault(tb, tb.run(job, 0, 1), end + 1, "sequencer done a cycle late");
  expect_fault(tb, tb.run(job, 0, kNever), end + 1, "sequencer never done");
  expect_fault(tb, tb.run(job, 0, 0, Done::kOther), end + 1, "the other sequencer's done");
  expect_fault(tb, tb.run(job, 0, kNever, Done::kOwn, val + 5), -1, "alarm in mid-sequencer, no done");
}

// a second start in the cycle of the first job's done, a start over a running job, a stray done, an upset
void check_edges(Tb& tb, const Spans& a, const Spans& b) {
  std::printf("back to back, misplaced starts and dones, upsets\n");
  tb.reset();
  long t = tb.cycle;
  tb.quiet();
  tb.start(a);
  tb.step();
  long a_end = t + long(a.val + a.seq);
  long b_end = a_end + long(b.val + b.seq);
  while (tb.cycle < b_end + 8) {
    tb.quiet();
    if (tb.cycle == t + long(a.val) || tb.cycle == a_end + long(b.val)) tb.dut->val_done = 1;
    if (tb.cycle == a_end) {
      tb.seq_done(a, Done::kOwn);
      tb.start(b);
    }
    if (tb.cycle == b_end) tb.seq_done(b, Done::kOwn);
    tb.step();
  }
  expect_fault(tb, tb.first_fault < 0 ? -1 : tb.first_fault - t, -1, "second job started on the first one's done");

  tb.reset();
  t = tb.cycle;
  tb.quiet();
  tb.start(a);
  tb.step();
  tb.idle(3);
  tb.start(b);
  tb.step();
  tb.idle(3);
  expect_fault(tb, tb.first_fault < 0 ? -1 : tb.first_fault - t, 5, "start over a running job");

  for (int unit = 0; unit < 3; unit++) {
    tb.reset();
    t = tb.cycle;
    tb.quiet();
    (unit == 0 ? tb.dut->val_done : unit == 1 ? tb.dut->exp_done : tb.dut->ecc_done) = 1;
    tb.step();
    tb.idle(3);
    expect_fault(tb, tb.first_fault < 0 ? -1 : tb.first_fault - t, 1, "done with no job");
  }

  // the mismatch lasts from the upset to the next edge, at which the monitor samples it
  tb.reset();
  tb.quiet();
  tb.dut->upset = 1;
  tb.dut->clk = 0;
  tb.dut->eval();
  tb.score.expect(tb.dut->fault_state, "upset of the complemented phase gives a STATE fault", tb.cycle);
  tb.dut->clk = 1;
  tb.dut->eval();
  tb.quiet();
  tb.step();
}

}  // namespace

int main(int argc, char** argv) {
  Tb tb(argc, argv);
  check_table(tb);

  std::string why;
  Spans pub, dh, ecdh;
  bool known = model_spans(rpk::kOpRsaPublic, 1, &pub, &why) && model_spans(rpk::kOpDhModexp, 1, &dh, &why) &&
               model_spans(rpk::kOpEcdh, 1, &ecdh, &why);
  if (tb.score.expect(known, ("the model has no span for the rule's jobs: " + why).c_str(), tb.cycle)) {
    check_rule(tb, pub);
    check_rule(tb, dh);
    check_rule(tb, ecdh);
    check_edges(tb, pub, ecdh);
  }
  tb.dut->final();

  long errors = tb.score.errors;
  tb.score.report();
  if (tb.context->gotError()) {
    std::printf("FAIL assertion failures reported\n");
    errors++;
  }
  std::printf("%s: %ld errors\n", errors ? "FAILED" : "PASSED", errors);
  return errors ? 1 : 0;
}
