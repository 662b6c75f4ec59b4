#include <array>
#include <cstring>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_opmem.h"
#include "tb_util.h"

namespace {

constexpr int kDepth = 2048;
constexpr long kClearBound = kDepth + 8;

std::mt19937_64 rng(0x5eed0002);

bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; }

struct Expect {
  bool a_read = false;
  uint64_t a_data = 0;
  bool k_read = false;
  uint64_t k_data = 0;
  bool d_read = false;
  Word72 d_code;
  int sec = 0;
  bool ded = false;
};

struct Bench {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vtb_opmem> top;
  Score score{"opmem"};
  long cycle = 0;

  // model
  std::array<std::array<uint64_t, kDepth>, 2> data{};
  std::array<std::array<Word72, kDepth>, 2> error{};
  std::array<std::array<bool, kDepth>, 2> misplaced{};
  long misplaced_reads = 0;
  Expect stage1;
  Expect stage2;
  bool conflict_expected = false;
  bool model_zbusy = true;
  bool model_zprev = false;
  long model_zcount = 0;
  bool model_sbusy = false;
  int model_sbank = 0;
  long model_scount = 0;
  long model_slast = 0;
  bool model_sdone = false;
  long sec_seen = 0;
  long ded_seen = 0;
  long sec_expected = 0;
  long ded_expected = 0;
  long reads_compared = 0;
  bool inject_place = false;

  Bench(int argc, char** argv) : context(new VerilatedContext) {
    context->commandArgs(argc, argv);
    top.reset(new Vtb_opmem(context.get()));
  }

  void idle() {
    top->a_en = 0;
    top->a_we = 0;
    top->k_en = 0;
    top->k_we = 0;
    top->d_en = 0;
    top->d_we = 0;
    top->scrub_req = 0;
    top->zeroize = 0;
    top->inject_en = 0;
    inject_place = false;
  }

  void clear_bank(int b) {
    data[b].fill(0);
    error[b].fill(Word72());
    misplaced[b].fill(false);
  }

  void clear_words(int b, long last) {
    for (long a = 0; a <= last; ++a) {
      data[b][a] = 0;
      error[b][a] = Word72();
      misplaced[b][a] = false;
    }
  }

  // one clock cycle: inputs are set by the caller, this checks and predicts
  void step(bool check = true) {
    top->clk = 0;
    top->eval();
    bool in_reset = !top->rst_n;

    // outputs of the previous edge
    if (check && cycle > 0) {
      const Expect& e = stage2;
      score.expect(top->a_rdata == (e.a_read ? e.a_data : 0), "arithmetic read data", cycle);
      score.expect(top->k_rdata == (e.k_read ? e.k_data : 0), "key-copy read data", cycle);
      score.expect(get72(top->d_rcode) == (e.d_read ? e.d_code : Word72()), "dma read codeword",
                   cycle);
      score.expect(top->sec_corrected == e.sec, "corrected flags", cycle);
      score.expect(top->ded_fault == e.ded, "uncorrectable flag", cycle);
      score.expect(top->fault_conflict == conflict_expected, "conflict flag", cycle);
      score.expect(top->zeroize_busy == model_zbusy, "zeroize busy", cycle);
      score.expect(top->scrub_busy == model_sbusy, "scrub busy", cycle);
      score.expect(top->scrub_done == model_sdone, "scrub done", cycle);
      reads_compared += e.a_read + e.k_read + e.d_read;
      sec_expected += (e.sec & 1) + (e.sec >> 1);
      ded_expected += e.ded;
      sec_seen += (top->sec_corrected & 1) + (top->sec_corrected >> 1);
      ded_seen += top->ded_fault;
    }

    // predict this cycle's accesses
    bool clearing = top->zeroize || model_zbusy;
    Expect next;
    // the syndrome of the stored error against the place read: a check or data
    // column is corrected, anything else non-zero is uncorrectable
    auto read_word = [&](int b, int a, bool want_code, uint64_t& out, Word72& code) {
      Word72 good = opm_encode(data[b][a], b, a);
      Word72 err = error[b][a];
      uint8_t syndrome = static_cast<uint8_t>(err.hi ^ secded_encode(err.lo).hi);
      bool column = __builtin_popcount(syndrome) == 1;
      for (int i = 0; i < 64; i++)
        if (secded_columns()[i] == syndrome) column = true;
      if (misplaced[b][a]) misplaced_reads++;
      if (syndrome == 0) {
        out = data[b][a];
        code = good;
      } else if (column) {
        next.sec |= 1 << b;
        out = data[b][a];
        code = good;
      } else {
        next.ded = true;
        out = data[b][a] ^ err.lo;
        code = good;
        code.lo ^= err.lo;
        code.hi ^= err.hi;
      }
      (void)want_code;
    };
    bool conflict_now = false;
    if (!in_reset && !clearing) {
      int act = top->active_bank;
      bool arith = top->a_en || top->k_en;
      conflict_now = (top->a_en && top->k_en) || (arith && top->d_en && top->d_bank == act) ||
                     (model_sbusy && ((arith && act == model_sbank) ||
                                      (top->d_en && top->d_bank == model_sbank)));
      Word72 unused_code;
      if (top->a_en) {
        if (top->a_we) {
          data[act][top->a_addr] = top->a_wdata;
          error[act][top->a_addr] = Word72();
          misplaced[act][top->a_addr] = false;
        } else {
          next.a_read = true;
          read_word(act, top->a_addr, false, next.a_data, unused_code);
        }
      } else if (top->k_en) {
        if (top->k_we) {
          data[act][top->k_addr] = top->k_wdata;
          error[act][top->k_addr] = Word72();
          misplaced[act][top->k_addr] = false;
        } else {
          next.k_read = true;
          read_word(act, top->k_addr, false, next.k_data, unused_code);
        }
      }
      if (top->d_en && !(arith && top->d_bank == act)) {
        if (top->d_we) {
          data[top->d_bank][top->d_addr] = top->d_wdata;
          error[top->d_bank][top->d_addr] = Word72();
          misplaced[top->d_bank][top->d_addr] = false;
        } else {
          uint64_t raw;
          next.d_read = true;
          read_word(top->d_bank, top->d_addr, true, raw, next.d_code);
        }
      }
    }
    // a read still in flight when zeroization starts returns zero and raises no flag
    if (clearing) {
      stage1.a_read = stage1.k_read = stage1.d_read = false;
      stage1.sec = 0;
      stage1.ded = false;
    }
    if (top->inject_en) {
      Word72& e = error[top->inject_bank][top->inject_addr];
      Word72 m = get72(top->inject_mask);
      e.lo ^= m.lo;
      e.hi ^= m.hi;
      if (inject_place) misplaced[top->inject_bank][top->inject_addr] = true;
    }

    // control model
    bool scrub_step = model_sbusy && !clearing && !(top->a_en || top->k_en ?
                                                    top->active_bank == model_sbank : false) &&
                      !(top->d_en && top->d_bank == model_sbank);
    model_sdone = false;
    if (in_reset) {
      model_sbusy = false;
    } else if (!model_sbusy) {
      if (top->scrub_req) {
        model_sbusy = true;
        model_sbank = top->scrub_bank;
        model_scount = 0;
        model_slast = top->scrub_last;
        clear_words(model_sbank, model_slast);
      }
    } else if (scrub_step) {
      if (++model_scount == model_slast + 1) {
        model_sbusy = false;
        model_sdone = true;
      }
    }
    bool zeroize_now = top->zeroize;
    if (in_reset) {
      model_zbusy = true;
      model_zcount = 0;
      clear_bank(0);
      clear_bank(1);
    } else if (model_zbusy) {
      // every word is written, then one is read back to clear the output latches
      if (++model_zcount == kDepth + 1) model_zbusy = false;
    } else if (top->zeroize && !model_zprev) {
      model_zbusy = true;
      model_zcount = 0;
      clear_bank(0);
      clear_bank(1);
    }

    model_zprev = !in_reset && zeroize_now;
    stage2 = in_reset ? Expect() : stage1;
    stage1 = in_reset ? Expect() : next;
    if (in_reset) stage2.sec = 0;
    conflict_expected = !in_reset && conflict_now;

    top->clk = 1;
    top->eval();
    cycle++;
  }

  // read one whole bank through the dma port and the other through the arithmetic port
  void readback() {
    idle();
    while (model_sbusy) step();
    for (int a = 0; a < kDepth + 2; a++) {
      idle();
      if (a < kDepth) {
        top->active_bank = 1;
        top->a_en = 1;
        top->a_addr = a;
        top->d_en = 1;
        top->d_bank = 0;
        top->d_addr = a;
      }
      step();
    }
  }

  long wait_zeroize() {
    long n = 0;
    idle();
    while (top->zeroize_busy && n < 3 * kDepth) {
      step();
      n++;
    }
    // the macros' output latches hold zero data once zeroization is done
    bool latches_clear = true;
    for (int w = 0; w < 4; w++)
      if (top->macro_latch[w] != 0) latches_clear = false;
    score.expect(latches_clear, "macro output latches cleared by zeroization", cycle);
    return n;
  }

  void traffic(long cycles, bool allow_scrub) {
    int window_base = 0;
    for (long i = 0; i < cycles; i++) {
      idle();
      if (i % 700 == 0) {
        window_base = static_cast<int>(rng() % (kDepth - 64));
        if (!model_sbusy) top->active_bank = rng() & 1;
      }
      int act = top->active_bank;
      auto addr = [&]() {
        return chance(0.9) ? window_base + static_cast<int>(rng() % 64)
                           : static_cast<int>(rng() % kDepth);
      };
      if (allow_scrub && !model_sbusy && chance(0.0004)) {
        top->scrub_req = 1;
        top->scrub_bank = !act;
        top->scrub_last = chance(0.5) ? kDepth - 1 : static_cast<int>(rng() % kDepth);
      }
      int scrub_bank = model_sbusy ? model_sbank : (top->scrub_req ? top->scrub_bank : -1);
      bool arith_ok = scrub_bank != act;
      if (arith_ok && chance(0.55)) {
        top->a_en = 1;
        top->a_we = chance(0.4);
        top->a_addr = addr();
        top->a_wdata = rng();
      } else if (arith_ok && chance(0.3)) {
        top->k_en = 1;
        top->k_we = chance(0.4);
        top->k_addr = addr();
        top->k_wdata = rng();
      }
      bool arith = top->a_en || top->k_en;
      if (chance(0.6)) {
        int b = arith ? !act : static_cast<int>(rng() & 1);
        if (b != scrub_bank) {
          top->d_en = 1;
          top->d_we = chance(0.4);
          top->d_bank = b;
          top->d_addr = addr();
          top->d_wdata = rng();
        }
      }
      // errors go into words that no port, scrub or zeroization writes
      if (!model_zbusy && chance(0.02)) {
        int b = rng() & 1;
        int a = addr();
        bool written = (top->a_en && top->a_we && act == b && top->a_addr == a) ||
                       (top->k_en && top->k_we && act == b && top->k_addr == a) ||
                       (top->d_en && top->d_we && top->d_bank == b && top->d_addr == a) ||
                       (b == scrub_bank);
        Word72 e = error[b][a];
        if (!written && e == Word72()) {
          int b0 = static_cast<int>(rng() % 72);
          Word72 m = flip72(Word72(), b0);
          if (chance(0.35)) {
            int b1 = (b0 + 1 + static_cast<int>(rng() % 71)) % 72;
            m = flip72(m, b1);
          }
          // or the word takes the check bits of its data at another place: one
          // bit of the bank or word address apart, or anywhere
          inject_place = chance(0.3);
          if (inject_place) {
            int other = chance(0.7) ? ((b << 11 | a) ^ (1 << (rng() % 12))) : static_cast<int>(rng() % 4096);
            if (other == (b << 11 | a)) other ^= 1;
            m = Word72();
            m.hi = opm_fold(b, a) ^ opm_fold(other >> 11, other & 0x7ff);
          }
          top->inject_en = 1;
          top->inject_bank = b;
          top->inject_addr = a;
          put72(top->inject_mask, m);
        }
      }
      step();
    }
  }
};

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  auto& top = bench.top;
  bool negative = false;
  for (int i = 1; i < argc; i++)
    if (std::string(argv[i]) == "+negative") negative = true;
  long errors = 0;

  // random inputs during reset
  top->rst_n = 0;
  for (int i = 0; i < 4; i++) {
    top->a_en = rng() & 1;
    top->a_we = rng() & 1;
    top->d_en = rng() & 1;
    top->d_we = rng() & 1;
    top->k_en = 0;
    top->a_addr = rng() % kDepth;
    top->d_addr = rng() % kDepth;
    top->d_bank = rng() & 1;
    top->active_bank = !top->d_bank;
    top->scrub_req = 0;
    top->zeroize = 0;
    top->inject_en = 0;
    bench.step(false);
  }
  top->rst_n = 1;

  if (negative) {
    // write the same word of one bank from both sides in one cycle
    bench.context->errorLimit(1000);
    long z = bench.wait_zeroize();
    bench.idle();
    top->active_bank = 0;
    top->a_en = 1;
    top->a_we = 1;
    top->a_addr = 100;
    top->a_wdata = 0x1111222233334444ULL;
    top->d_en = 1;
    top->d_we = 1;
    top->d_bank = 0;
    top->d_addr = 100;
    top->d_wdata = 0x9999888877776666ULL;
    bench.step();
    bench.idle();
    bench.step();
    top->a_en = 1;
    top->a_addr = 100;
    bench.step();
    bench.idle();
    bench.step();
    bench.step();
    bool fired = bench.context->errorCount() > 0;
    std::printf("zeroize %ld cycles, checker errors %d, model mismatches %ld\n", z,
                bench.context->errorCount(), bench.score.errors);
    bool ok = fired && bench.score.errors == 0;
    std::printf("%s: bank conflict %s\n", ok ? "PASSED" : "FAILED",
                fired ? "caught by the checker" : "not caught");
    return ok ? 0 : 1;
  }

  // first cycle after reset: the accesses are ignored and the read returns zero
  bench.idle();
  top->active_bank = 0;
  top->a_en = 1;
  top->a_addr = 5;
  top->d_en = 1;
  top->d_we = 1;
  top->d_bank = 1;
  top->d_addr = 7;
  top->d_wdata = ~0ULL;
  bench.step();
  long z_reset = bench.wait_zeroize() + 1;
  std::printf("zeroize after reset: %ld cycles (bound %ld)\n", z_reset, kClearBound);
  bench.score.expect(z_reset <= kClearBound, "zeroize after reset within the bound", bench.cycle);
  bench.readback();

  // traffic with single and double errors and scrubs
  long scrub_start = -1;
  long scrub_cycles = -1;
  bench.traffic(20000, true);
  bench.idle();
  top->active_bank = 0;
  bench.step();
  while (top->scrub_busy) bench.step();
  for (long last : {long(kDepth - 1), 383L, 0L}) {
    while (top->scrub_busy) bench.step();
    top->scrub_req = 1;
    top->scrub_bank = 1;
    top->scrub_last = last;
    scrub_start = bench.cycle;
    bench.step();
    bench.idle();
    while (!top->scrub_done && bench.cycle - scrub_start < 3 * kDepth) {
      bench.step();
    }
    scrub_cycles = bench.cycle - scrub_start - 1;
    std::printf("scrub of %ld words: done %ld cycles after the request\n", last + 1, scrub_cycles + 1);
    bench.score.expect(scrub_cycles == last + 1, "scrub takes one cycle a word", bench.cycle);
  }
  bench.traffic(20000, true);

  // zeroize in the middle of traffic
  bench.idle();
  top->zeroize = 1;
  long zstart = bench.cycle;
  bench.step();
  bench.traffic(300, false);
  bench.wait_zeroize();
  long z_cmd = bench.cycle - zstart - 1;
  std::printf("zeroize on request: busy for %ld cycles (bound %ld)\n", z_cmd, kClearBound);
  bench.score.expect(z_cmd <= kClearBound, "zeroize on request within the bound", bench.cycle);
  bench.readback();

  // reset in the middle of traffic
  bench.traffic(5000, true);
  top->rst_n = 0;
  for (int i = 0; i < 3; i++) bench.step();
  top->rst_n = 1;
  bench.traffic(100, false);
  long z_again = bench.wait_zeroize() + 100;
  std::printf("zeroize after a reset in traffic: %ld cycles\n", z_again);
  bench.readback();
  bench.traffic(10000, true);
  bench.idle();
  bench.step();
  bench.step();
  bench.step();
  top->final();

  errors += bench.score.errors;
  bench.score.report();
  std::printf("%ld reads compared, corrected %ld (expected %ld), uncorrectable %ld (expected %ld)\n",
              bench.reads_compared, bench.sec_seen, bench.sec_expected, bench.ded_seen,
              bench.ded_expected);
  std::printf("%ld reads of words with the check bits of another place\n", bench.misplaced_reads);
  if (bench.sec_expected < 50 || bench.ded_expected < 20 || bench.misplaced_reads < 20) {
    std::printf("FAIL too few injected errors were read\n");
    errors++;
  }
  if (bench.context->gotError()) {
    std::printf("FAIL assertion failures reported\n");
    errors++;
  }
  std::printf("%s: %ld errors\n", errors ? "FAILED" : "PASSED", errors);
  return errors ? 1 : 0;
}
