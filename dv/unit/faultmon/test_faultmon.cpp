#include <cstdint>
#include <cstdio>
#include <cstring>
#include <memory>
#include <random>

#include "Vtb_faultmon.h"
#include "fm_model.h"
#include "tb_util.h"

namespace {

std::mt19937_64 rng(0xfa017);

bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; }
int pick(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }

const char* kCauseNames[] = {"state", "counter", "swap", "ecc", "gate", "parity", "cmd", "span"};

struct Tb {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vtb_faultmon> dut;
  Score score{"faultmon"};
  FmModel model;
  long cycle = 0;
  long alarms = 0;
  long zeroizations = 0;
  long longest_zeroize = 0;
  long zeroize_len = 0;
  long upsets = 0;
  long clears = 0;

  Tb(int argc, char** argv) {
    context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    dut = std::make_unique<Vtb_faultmon>(context.get());
  }

  // model flag bit f (0 state .. 7 span) sits at port bit 7 - f
  static unsigned port_flags(unsigned flags) {
    unsigned p = 0;
    for (int f = 0; f < kCauses; f++)
      if ((flags >> f) & 1) p |= 1u << (kCauses - 1 - f);
    return p;
  }

  // one cycle; an upset names a register (0..9) of the monitor, or -1
  void step(unsigned flags = 0, bool busy = false, int upset = -1, int upset_bit = 0, bool reset = false) {
    dut->rst_n = reset ? 0 : 1;
    dut->flags = port_flags(flags);
    dut->zeroize_busy = busy;
    dut->upset_en = upset >= 0;
    dut->upset_sel = upset < 0 ? 0 : upset;
    dut->upset_bit = upset_bit;
    dut->clk = 0;
    dut->eval();

    bool was_alarm = model.alarm;
    if (reset) {
      score.expect(!dut->alarm && dut->alarm_cause == 0 && !dut->zeroize, "outputs low in reset", cycle);
    } else if (upset >= 0) {
      // outputs in the upset cycle itself may already show it, but never drop an alarm
      if (was_alarm) score.expect(dut->alarm, "alarm held through an upset", cycle);
    } else {
      char what[128];
      std::snprintf(what, sizeof what, "alarm %d cause %d zeroize %d clear %d, model %d %d %d %d", dut->alarm,
                    dut->alarm_cause, dut->zeroize, dut->clear, model.alarm, model.cause_out(), model.zeroize,
                    model.clear_out());
      score.expect(dut->alarm == model.alarm && dut->alarm_cause == model.cause_out() &&
                       dut->zeroize == model.zeroize && dut->clear == model.clear_out(),
                   what, cycle);
    }
    if (!reset && dut->clear) clears++;
    if (!reset && dut->zeroize) {
      zeroize_len++;
    } else if (zeroize_len) {
      zeroizations++;
      if (zeroize_len > longest_zeroize) longest_zeroize = zeroize_len;
      zeroize_len = 0;
    }

    dut->clk = 1;
    dut->eval();
    cycle++;
    if (reset) {
      model.reset();
    } else {
      bool cause_upset = upset == 2 || upset == 3;
      model.step(flags, busy, upset >= 0 && !cause_upset, cause_upset, upset == 4 || upset == 5,
                 upset == 8 || upset == 9);
      if (model.alarm && !was_alarm) alarms++;
      if (upset >= 0) upsets++;
    }
  }

  void reset(int cycles = 3) {
    for (int i = 0; i < cycles; i++) step(0, false, -1, 0, true);
    zeroize_len = 0;
  }

  // stores' busy: rises the cycle after zeroize rises and lasts len cycles
  void run_zeroize(int len) {
    int left = -1;
    for (int i = 0; i < len + 8; i++) {
      if (dut->zeroize && left < 0) left = len;
      bool busy = left > 0 && i > 0;
      if (left > 0 && i > 0) left--;
      step(0, busy);
    }
  }
};

// each cause alone, at a random cycle after reset
void test_each_cause(Tb& tb) {
  std::printf("each cause alone\n");
  for (int f = 0; f < kCauses; f++) {
    tb.reset();
    for (int i = pick(1, 30); i > 0; i--) tb.step();
    tb.score.expect(!tb.dut->alarm, "no alarm before a fault", tb.cycle);
    tb.step(1u << f);
    char what[64];
    std::snprintf(what, sizeof what, "cause %s latched with code %d", kCauseNames[f], f + 1);
    tb.score.expect(tb.dut->alarm && tb.dut->alarm_cause == f + 1 && tb.dut->zeroize, what, tb.cycle);
    tb.run_zeroize(pick(0, 40));
    tb.score.expect(tb.dut->alarm && !tb.dut->zeroize, "alarm held after zeroization", tb.cycle);
  }
}

// several causes in one cycle, the lowest code wins
void test_simultaneous(Tb& tb) {
  std::printf("simultaneous causes\n");
  for (int n = 0; n < 60; n++) {
    tb.reset();
    unsigned flags = 0;
    while (__builtin_popcount(flags) < 2) flags = static_cast<unsigned>(pick(1, kAllFlags));
    tb.step(0);
    tb.step(flags);
    tb.score.expect(tb.dut->alarm_cause == lowest_cause(flags), "lowest code of simultaneous causes", tb.cycle);
    tb.run_zeroize(pick(0, 5));
  }
}

// later faults change nothing, and zeroize is not raised again
void test_sticky(Tb& tb) {
  std::printf("stickiness\n");
  tb.reset();
  tb.step(1u << 4);
  int first = tb.dut->alarm_cause;
  tb.run_zeroize(10);
  long zeroizations = tb.zeroizations;
  for (int i = 0; i < 2000; i++) tb.step(chance(0.2) ? static_cast<unsigned>(pick(1, kAllFlags)) : 0, chance(0.5));
  tb.score.expect(tb.dut->alarm && tb.dut->alarm_cause == first, "first cause kept", tb.cycle);
  tb.score.expect(tb.zeroizations == zeroizations && !tb.dut->zeroize, "later faults do not zeroize again",
                  tb.cycle);
}

// reset clears the alarm, also in mid-zeroization
void test_reset(Tb& tb) {
  std::printf("reset\n");
  tb.reset();
  tb.step(1u << 1);
  for (int i = 0; i < 5; i++) tb.step(0, true);
  tb.score.expect(tb.dut->zeroize, "zeroize held while busy", tb.cycle);
  tb.reset(1);
  tb.step();
  tb.score.expect(!tb.dut->alarm && !tb.dut->zeroize && tb.dut->alarm_cause == 0, "reset clears everything",
                  tb.cycle);
  tb.step(1u << 6);
  tb.score.expect(tb.dut->alarm && tb.dut->alarm_cause == 7, "new alarm after reset", tb.cycle);
  tb.run_zeroize(3);
}

// zeroize length: the minimum, short and long busy, and a busy that drops and rises again
void test_zeroize_hold(Tb& tb) {
  std::printf("zeroize hold\n");
  const int lengths[] = {0, 1, 2, 3, 17, 2048, 2090};
  for (int len : lengths) {
    tb.reset();
    tb.longest_zeroize = 0;
    tb.step(1u << 3);
    long z0 = tb.zeroizations;
    tb.run_zeroize(len);
    long want = len == 0 ? kHoldMin : len + 2;
    char what[96];
    std::snprintf(what, sizeof what, "zeroize of %ld cycles for a busy of %d cycles (seen %ld)", want, len,
                  tb.longest_zeroize);
    tb.score.expect(tb.zeroizations == z0 + 1 && tb.longest_zeroize == want, what, tb.cycle);
  }
  // a measured length, busy held on and off
  tb.reset();
  tb.step(1u << 2);
  long start = tb.cycle;
  for (int i = 0; i < 10; i++) tb.step(0, true);
  tb.step(0, false);
  tb.score.expect(!tb.dut->zeroize, "zeroize falls the cycle after busy is seen low", tb.cycle);
  tb.score.expect(tb.cycle - start == 11, "zeroize length with a ten-cycle busy", tb.cycle);
}

// one upset of each register of the monitor, idle and after an alarm
void test_upsets(Tb& tb) {
  std::printf("upsets of the monitor's own state\n");
  for (int reg = 0; reg < 10; reg++) {
    int width = (reg == 2 || reg == 3) ? 8 : 1;
    for (int b = 0; b < width; b += (width == 8 ? 3 : 1)) {
      tb.reset();
      for (int i = pick(0, 10); i > 0; i--) tb.step();
      tb.step(0, false, reg, b);
      tb.step();
      tb.score.expect(tb.dut->alarm && tb.dut->alarm_cause == kCauseState && tb.dut->zeroize,
                      "idle upset raises a STATE alarm and zeroizes", tb.cycle);
      tb.run_zeroize(pick(0, 20));

      // an upset in the same cycle as another cause is the lower code
      tb.reset();
      tb.step(1u << pick(1, 6), false, reg, b);
      tb.step();
      tb.score.expect(tb.dut->alarm_cause == kCauseState, "upset wins over a flag of the same cycle", tb.cycle);
      tb.run_zeroize(pick(0, 5));

      tb.reset();
      tb.step(1u << 5);
      tb.run_zeroize(pick(0, 20));
      tb.step(0, false, reg, b);
      tb.step();
      bool cause_reg = reg == 2 || reg == 3;
      tb.score.expect(tb.dut->alarm && tb.dut->zeroize, "upset after the alarm zeroizes again", tb.cycle);
      tb.score.expect(tb.dut->alarm_cause == (cause_reg ? kCauseState : 6),
                      cause_reg ? "cause upset reads STATE" : "other upsets keep the first cause", tb.cycle);
      tb.run_zeroize(pick(0, 20));

      // during the alarm's zeroization the upset drops zeroize for one cycle, so the stores see it rise again
      tb.reset();
      tb.step(1u << 5);
      for (int i = pick(1, 30); i > 0; i--) tb.step(0, true);
      tb.step(0, true, reg, b);
      tb.score.expect(tb.dut->alarm && !tb.dut->zeroize, "upset during the zeroization drops zeroize", tb.cycle);
      tb.step(0, true);
      tb.score.expect(tb.dut->alarm && tb.dut->zeroize && tb.dut->clear,
                      "zeroize rises again with a clear after the drop", tb.cycle);
      for (int i = pick(3, 30); i > 0; i--) tb.step(0, true);
      tb.score.expect(tb.dut->zeroize, "zeroize held while the stores are busy again", tb.cycle);
      tb.run_zeroize(pick(0, 20));
    }
  }
}

// random faults, busy and upsets against the model
void test_random(Tb& tb) {
  std::printf("random soak\n");
  for (int run = 0; run < 40; run++) {
    tb.reset(pick(1, 3));
    double p_fault = chance(0.5) ? 0.002 : 0.05;
    int busy_left = 0;
    bool prev_zeroize = false;
    for (int i = 0; i < 3000; i++) {
      unsigned flags = chance(p_fault) ? static_cast<unsigned>(pick(1, kAllFlags)) : 0;
      if (tb.dut->zeroize && !prev_zeroize) busy_left = pick(0, 600);
      prev_zeroize = tb.dut->zeroize;
      bool busy = busy_left > 0 ? true : chance(0.02);
      if (busy_left > 0) busy_left--;
      int upset = chance(0.001) ? pick(0, 9) : -1;
      tb.step(flags, busy, upset, pick(0, 7));
    }
  }
}

// a store busy past the bound must trip the bound assertion
void test_negative(Tb& tb) {
  std::printf("negative: store busy past RPK_ZEROIZE_BOUND\n");
  tb.reset();
  tb.step(1u << 0);
  for (int i = 0; i < kZeroizeBound + 20; i++) tb.step(0, true);
}

}  // namespace

int main(int argc, char** argv) {
  Tb tb(argc, argv);
  bool negative = false;
  for (int i = 1; i < argc; i++)
    if (std::strcmp(argv[i], "+negative") == 0) negative = true;
  if (negative) {
    test_negative(tb);
    tb.dut->final();
    std::printf("negative run ended without the bound assertion\n");
    return 0;
  }
  test_each_cause(tb);
  test_simultaneous(tb);
  test_sticky(tb);
  test_reset(tb);
  test_zeroize_hold(tb);
  test_upsets(tb);
  test_random(tb);
  std::printf("  %ld alarms, %ld zeroizations (longest %ld cycles), %ld clears, %ld upsets, %ld cycles\n",
              tb.alarms, tb.zeroizations, tb.longest_zeroize, tb.clears, tb.upsets, tb.cycle);
  tb.score.expect(tb.alarms > 100 && tb.upsets > 50, "soak raised alarms and upsets", tb.cycle);
  tb.score.expect(tb.clears >= tb.zeroizations && tb.clears > 100, "each zeroization starts with a clear",
                  tb.cycle);
  tb.score.report();
  tb.dut->final();
  if (tb.score.errors != 0) {
    std::printf("FAIL test-faultmon\n");
    return 1;
  }
  std::printf("PASS test-faultmon\n");
  return 0;
}
