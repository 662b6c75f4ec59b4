#include <deque>
#include <memory>

#include "Vrpk_entropy.h"
#include "tb_util.h"

namespace {

constexpr int kDepth = 32;
constexpr long kBound = 2048;

std::mt19937_64 rng(0x5eed0003);

bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; }

struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vrpk_entropy> top;
  Score score{"entropy"};
  long cycle = 0;

  // model
  std::deque<uint64_t> fifo;
  bool last_valid = false;
  uint64_t last = 0;
  bool fail_next = false;
  bool reserved = false;
  int need = 0;
  long timer = 0;
  bool in_reset_prev = true;

  // source and job
  bool source_valid = false;
  uint64_t source_data = 0;
  uint64_t previous_word = 1;
  double p_source = 0.5;
  double p_repeat = 0.0;
  double p_pop = 0.7;
  long stalls = 0;
  long discarded = 0;
  long fails = 0;
  long popped = 0;
  long reserves = 0;
  long stall_cycle = -1;
  long reserve_cycle = -1;

  Bench(int argc, char** argv) : context(new VerilatedContext) {
    context->commandArgs(argc, argv);
    top.reset(new Vrpk_entropy(context.get()));
  }

  bool words_ready() const { return reserved && static_cast<int>(fifo.size()) >= need; }

  void source(bool allow) {
    if (!source_valid && allow && chance(p_source)) {
      source_valid = true;
      source_data = chance(p_repeat) ? previous_word : rng();
    }
    top->s_entropy_valid = source_valid;
    top->s_entropy_data = source_data;
  }

  void step() {
    bool in_reset = !top->rst_n;
    top->clk = 0;
    top->eval();

    bool ready_model = !in_reset && top->enable && !top->zeroize && fifo.size() < kDepth;
    score.expect(top->s_entropy_ready == ready_model, "input ready", cycle);
    bool ready = top->s_entropy_ready;
    bool take = false;
    bool stall_now = false;
    if (!in_reset && !in_reset_prev) {
      bool wr = words_ready();
      score.expect(top->reserved == reserved, "reservation held", cycle);
      score.expect(top->words_ready == wr, "words ready", cycle);
      stall_now = reserved && !wr && timer == kBound;
      score.expect(top->stall == stall_now, "stall", cycle);
      score.expect(top->fail == fail_next, "fail", cycle);
      take = top->pop && wr;
      uint64_t want = take ? fifo.front() : 0;
      score.expect(top->pop_data == want, take ? "popped word" : "no word without a pop", cycle);
    }
    stalls += top->stall;
    fails += top->fail;
    if (top->stall) stall_cycle = cycle;

    bool accept = top->s_entropy_valid && ready;
    if (in_reset) {
      fifo.clear();
      last_valid = false;
      fail_next = false;
      reserved = false;
      source_valid = false;
    } else {
      bool repeated = accept && last_valid && top->s_entropy_data == last;
      bool clear = top->zeroize || repeated;
      // an unmet reservation drops the buffer and the word arriving with it, but keeps the reference
      bool discard = stall_now || (top->cancel && reserved);
      if (clear) {
        fifo.clear();
        last_valid = false;
      } else if (discard) {
        fifo.clear();
        discarded++;
        if (accept) {
          last_valid = true;
          last = top->s_entropy_data;
        }
      } else {
        if (take) {
          fifo.pop_front();
          popped++;
        }
        if (accept) {
          fifo.push_back(top->s_entropy_data);
          last_valid = true;
          last = top->s_entropy_data;
        }
      }
      fail_next = repeated;
      if (clear || top->cancel || stall_now) {
        reserved = false;
      } else if (top->reserve) {
        reserved = top->reserve_words != 0;
        need = top->reserve_words;
        timer = 1;
        reserves++;
        reserve_cycle = cycle;
      } else if (reserved) {
        if (timer < kBound) timer++;
        if (take && --need == 0) reserved = false;
      }
    }
    if (accept) {
      previous_word = top->s_entropy_data;
      source_valid = false;
    }
    in_reset_prev = in_reset;

    top->clk = 1;
    top->eval();
    cycle++;
  }

  void idle_job() {
    top->reserve = 0;
    top->reserve_words = 0;
    top->pop = 0;
    top->cancel = 0;
    top->zeroize = 0;
  }

  void traffic(long cycles, bool allow_zeroize) {
    for (long i = 0; i < cycles; i++) {
      idle_job();
      source(true);
      if (!reserved && chance(0.05)) {
        top->reserve = 1;
        top->reserve_words = chance(0.05) ? 0 : 1 + rng() % kDepth;
      } else if (words_ready() && chance(p_pop)) {
        top->pop = 1;
      } else if (reserved && chance(0.001)) {
        top->cancel = 1;
      }
      if (allow_zeroize && chance(0.0005)) top->zeroize = 1;
      step();
    }
  }

  // reserve n words with n-1 buffered and deliver the last one at the given cycle offset
  bool starve(int n, long last_offset) {
    // the pins keep the last word offered, so each step offers the source's present one
    idle_job();
    while (reserved) {
      top->pop = words_ready();
      source(false);
      step();
    }
    idle_job();
    top->zeroize = 1;
    source(false);
    step();
    idle_job();
    while (static_cast<int>(fifo.size()) < n - 1) {
      source(true);
      step();
    }
    top->s_entropy_valid = 0;
    source_valid = false;
    top->reserve = 1;
    top->reserve_words = n;
    long t0 = cycle;
    step();
    top->reserve = 0;
    stall_cycle = -1;
    while (cycle < t0 + kBound + 4) {
      if (cycle >= t0 + last_offset && static_cast<int>(fifo.size()) < n && !source_valid) {
        source_valid = true;
        source_data = rng();
      }
      source(false);
      step();
    }
    if (std::getenv("ENTROPY_DEBUG"))
      std::printf("starve n %d offset %ld: stall at %ld, held %d\n", n, last_offset,
                  stall_cycle < 0 ? -1 : stall_cycle - t0, static_cast<int>(fifo.size()));
    return stall_cycle >= 0 ? stall_cycle - t0 == kBound : false;
  }
};

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  auto& top = bench.top;
  long errors = 0;

  top->rst_n = 0;
  top->enable = 1;
  for (int i = 0; i < 4; i++) {
    bench.idle_job();
    bench.source(true);
    bench.step();
  }

  // a word in the first cycle after reset
  top->rst_n = 1;
  bench.idle_job();
  bench.source_valid = true;
  bench.source_data = 0x0123456789abcdefULL;
  bench.source(false);
  bench.step();
  bench.score.expect(bench.fifo.size() == 1, "word accepted in the first cycle", bench.cycle);

  // enable low holds the stream
  top->enable = 0;
  bench.traffic(200, false);
  top->enable = 1;

  bench.p_repeat = 0.0;
  bench.traffic(20000, true);
  long fails_before = bench.fails;
  bench.p_repeat = 0.02;
  bench.traffic(20000, true);
  long repeats = bench.fails - fails_before;
  bench.p_repeat = 0.0;

  // starvation at the bound
  long stalls_before = bench.stalls;
  bool exact = bench.starve(10, kBound);
  bench.score.expect(exact, "stall exactly at the bound when a word is late", bench.cycle);
  bool none = !bench.starve(10, kBound - 1) && bench.stall_cycle < 0;
  bench.score.expect(none, "no stall when the last word comes at the bound", bench.cycle);
  bool empty = bench.starve(1, 3 * kBound);
  bench.score.expect(empty, "stall on a dry stream", bench.cycle);
  std::printf("starvation: %ld stalls, late word %s, word in time %s\n",
              bench.stalls - stalls_before, exact ? "stalls at 2048" : "WRONG",
              none ? "no stall" : "WRONG");

  // the nine words buffered for a stalled reservation of ten are not offered to the next one
  bool dry = bench.starve(10, 3 * kBound);
  bench.score.expect(dry, "stall with nine words buffered", bench.cycle);
  bench.idle_job();
  top->reserve = 1;
  top->reserve_words = 9;
  bench.step();
  bool offered = false;
  for (int i = 0; i < 20; i++) {
    bench.idle_job();
    bench.source(false);
    bench.step();
    offered = offered || top->words_ready;
  }
  bench.score.expect(!offered, "words of a stalled reservation offered again", bench.cycle);
  bench.idle_job();
  top->cancel = 1;
  bench.step();
  std::printf("stalled words: %s\n", offered ? "OFFERED AGAIN" : "discarded");

  // reset in the middle of traffic
  bench.p_source = 0.3;
  bench.traffic(3000, false);
  top->rst_n = 0;
  for (int i = 0; i < 3; i++) {
    bench.idle_job();
    bench.source(true);
    bench.step();
  }
  top->rst_n = 1;
  bench.p_source = 0.95;
  bench.p_pop = 0.2;
  bench.traffic(10000, true);
  top->final();

  errors += bench.score.errors;
  bench.score.report();
  std::printf("%ld reservations, %ld words popped, %ld stalls, %ld fails (%ld from repeats), %ld discards\n",
              bench.reserves, bench.popped, bench.stalls, bench.fails, repeats, bench.discarded);
  if (repeats < 20 || bench.popped < 5000) {
    std::printf("FAIL too little traffic\n");
    errors++;
  }
  if (bench.context->gotError()) {
    std::printf("FAIL assertion failures reported\n");
    errors++;
  }
  std::printf("%s: %ld errors\n", errors ? "FAILED" : "PASSED", errors);
  return errors ? 1 : 0;
}
