// Weighted round-robin of the ring scheduler against a model of the rule.
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>

#include "Vrpk_ring_sched.h"
#include "verilated.h"

namespace {

struct Model {
  int current = 0;
  int count = 0;
  // returns the granted ring or -1
  int grant(unsigned eligible, const int* weight, bool take) {
    int pick = -1;
    bool stay = ((eligible >> current) & 1) && count < weight[current];
    if (stay) {
      pick = current;
    } else {
      for (int k = 1; k <= 4; ++k) {
        int r = (current + k) % 4;
        if ((eligible >> r) & 1) {
          pick = r;
          break;
        }
      }
    }
    if (take && pick >= 0) {
      if (stay) {
        ++count;
      } else {
        current = pick;
        count = 1;
      }
    }
    return pick;
  }
};

struct Bench {
  std::unique_ptr<Vrpk_ring_sched> dut{new Vrpk_ring_sched};
  int failures = 0;

  void set_weights(const int* w) {
    dut->weight = 0;
    for (int r = 0; r < 4; ++r) dut->weight |= uint32_t(w[r] & 31) << (5 * r);
  }

  int cycle(unsigned eligible, bool take) {
    dut->eligible = eligible;
    dut->take = take;
    dut->clk = 0;
    dut->eval();
    int got = dut->grant_valid ? int(dut->grant_ring) : -1;
    dut->clk = 1;
    dut->eval();
    return got;
  }

  void reset() {
    dut->rst_n = 0;
    cycle(0, false);
    cycle(0, false);
    dut->rst_n = 1;
  }
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench tb;

  // shares under saturation
  const int weights[4][4] = {{1, 1, 1, 1}, {1, 2, 3, 4}, {16, 1, 8, 2}, {5, 5, 16, 1}};
  for (const auto& w : weights) {
    tb.set_weights(w);
    tb.reset();
    int sum = w[0] + w[1] + w[2] + w[3];
    int counts[4] = {0, 0, 0, 0};
    int rounds = 50;
    int expected_first[64];
    int n = 0;
    for (int r = 0; r < 4; ++r)
      for (int k = 0; k < w[r]; ++k) expected_first[n++] = r;
    bool order_ok = true;
    for (int i = 0; i < rounds * sum; ++i) {
      int g = tb.cycle(0xf, true);
      if (g < 0) {
        order_ok = false;
        break;
      }
      ++counts[g];
      if (g != expected_first[i % sum]) order_ok = false;
    }
    bool share_ok = true;
    for (int r = 0; r < 4; ++r) share_ok &= counts[r] == rounds * w[r];
    std::printf("%s weights %d %d %d %d: grants %d %d %d %d of %d\n",
                share_ok && order_ok ? "PASS" : "FAIL", w[0], w[1], w[2], w[3], counts[0],
                counts[1], counts[2], counts[3], rounds * sum);
    if (!share_ok || !order_ok) ++tb.failures;
  }

  // random eligibility and takes against the model
  const int w[4] = {3, 1, 4, 2};
  tb.set_weights(w);
  tb.reset();
  Model model;
  uint32_t lfsr = 0xace1u;
  int mismatches = 0;
  for (int i = 0; i < 200000; ++i) {
    lfsr = lfsr * 1103515245u + 12345u;
    unsigned eligible = (lfsr >> 16) & 0xf;
    bool take = (lfsr >> 24) & 1;
    int want = model.grant(eligible, w, take);
    int got = tb.cycle(eligible, take);
    if (got != want && mismatches++ < 5)
      std::printf("FAIL cycle %d eligible %x take %d: granted %d, expected %d\n", i, eligible,
                  int(take), got, want);
  }
  std::printf("%s random eligibility, %d mismatches\n", mismatches ? "FAIL" : "PASS", mismatches);
  if (mismatches) ++tb.failures;

  // ring 0 first after reset, and a lone ring keeps its grants
  tb.reset();
  int first = tb.cycle(0xf, true);
  int lone = 0;
  for (int i = 0; i < 40; ++i) lone += tb.cycle(0x4, true) == 2;
  bool ok = first == 0 && lone == 40;
  std::printf("%s ring 0 first after reset, lone ring granted every time\n", ok ? "PASS" : "FAIL");
  if (!ok) ++tb.failures;

  tb.dut->final();
  std::printf("%s: %d failures\n", tb.failures ? "FAILED" : "PASSED", tb.failures);
  return tb.failures ? 1 : 0;
}
