#include <openssl/bn.h>

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_expseq.h"
#include "Vtb_expseq___024root.h"
#include "verilated.h"

namespace {

// layout and codes of the public job
constexpr int kLayMsg = 0;
constexpr int kLayN = 64;
constexpr int kLayE = 128;
constexpr int kLayScr = 192;
constexpr int kLayW = 256;
constexpr int kLayRes = 320;
constexpr int kVecWords = 64;
constexpr int kEWords = 2;
constexpr uint8_t kOpRsaPublic = 0x01;
constexpr uint8_t kErrOk = 0x00;
constexpr uint8_t kErrBadModulus = 0x08;
constexpr uint8_t kErrBadOperand = 0x09;
constexpr uint8_t kErrBadExponent = 0x0a;
constexpr uint8_t kGateOpen = 0x96;
constexpr uint8_t kGateShut = 0x69;
constexpr uint64_t kTimeout = 2000000;

// bits of the testbench's fault vector
constexpr int kFaultBits = 7;
constexpr int kFaultCounter = 0;
constexpr int kFaultSeqState = 1;
constexpr int kFaultValState = 2;
constexpr int kFaultCmd = 3;
constexpr int kFaultSwap = 4;

// latencies as the specification gives them
long ceil4(long m) { return (m + 3) / 4; }
long rowCycles(long m) { return 2 * ceil4(m) > 6 ? 2 * ceil4(m) : 6; }
long tProbe(long m) { return m + 6; }
long tCmp(long m) { return 2 * m + 6; }
long tDbl(long m) { return 3 * m + 6; }
long tConstW() { return 64; }
long tRmodn(long m) { return 8 * m + 16; }
long tLoad(long m) { return m + 4; }
long tLoadW() { return 5; }
long tMul(long m) { return m * rowCycles(m) + 2 * ceil4(m) + 14 - rowCycles(m); }
long tMulOut(long m) { return tMul(m) + 2 * m + 2; }
long tR2(long m) {
  return tRmodn(m) + 1 + m * (tDbl(m) + 1) + tLoad(m) + 1 + 6 * (tMul(m) + 1);
}

long expectedTVal(long m) {
  return (tProbe(m) + 1) + (tCmp(m) + 1) + (tProbe(2) + 1) + 1;
}

long expectedTSeq(long m) {
  return (tConstW() + 1) + (tLoad(m) + 1) + (tLoadW() + 1) + (tR2(m) + 1) + (tLoad(m) + 1) +
         18 * (tMul(m) + 1) + (tMulOut(m) + 1) + 1;
}

using Words = std::vector<uint64_t>;

struct BnDeleter {
  void operator()(BIGNUM* b) const { BN_free(b); }
};
using Bn = std::unique_ptr<BIGNUM, BnDeleter>;

Bn bnFromWords(const Words& w) {
  std::vector<unsigned char> bytes(w.size() * 8);
  for (size_t i = 0; i < w.size(); ++i) {
    for (int b = 0; b < 8; ++b) bytes[i * 8 + b] = static_cast<unsigned char>(w[i] >> (8 * b));
  }
  return Bn(BN_lebin2bn(bytes.data(), static_cast<int>(bytes.size()), nullptr));
}

Words wordsFromBn(const BIGNUM* v, int m) {
  std::vector<unsigned char> bytes(m * 8);
  if (BN_bn2lebinpad(v, bytes.data(), m * 8) < 0) {
    fprintf(stderr, "value does not fit in %d words\n", m);
    exit(2);
  }
  Words w(m, 0);
  for (int i = 0; i < m; ++i) {
    for (int b = 0; b < 8; ++b) w[i] |= static_cast<uint64_t>(bytes[i * 8 + b]) << (8 * b);
  }
  return w;
}

std::string hexOf(const BIGNUM* v) {
  char* s = BN_bn2hex(v);
  std::string out(s);
  OPENSSL_free(s);
  return out;
}

struct Job {
  std::string name;
  int cls;
  Words msg;
  Words n;
  Words e;
};

class Bench {
 public:
  explicit Bench(VerilatedContext* ctx) : ctx_(ctx), top_(new Vtb_expseq{ctx}) {}
  ~Bench() { top_->final(); }

  void tick() {
    top_->clk = 0;
    top_->eval();
    ctx_->timeInc(1);
    top_->clk = 1;
    top_->eval();
    ctx_->timeInc(1);
    ++cycle_;
    faults_seen_ |= top_->faults;
    for (int b = 0; b < kFaultBits; ++b) fault_cycles_[b] += (top_->faults >> b) & 1;
  }

  void reset() {
    top_->rst_n = 0;
    top_->start = 0;
    top_->bd_en = 0;
    top_->bd_we = 0;
    for (int i = 0; i < 8; ++i) tick();
    top_->rst_n = 1;
    tick();
    uint64_t waited = 0;
    while (top_->mem_busy) {
      tick();
      if (++waited > 10000) fail("operand memory stays busy after reset");
    }
  }

  void writeWord(int addr, uint64_t value) {
    top_->bd_en = 1;
    top_->bd_we = 1;
    top_->bd_addr = addr;
    top_->bd_wdata = value;
    tick();
    top_->bd_en = 0;
    top_->bd_we = 0;
  }

  void writeVec(int addr, const Words& w) {
    for (size_t i = 0; i < w.size(); ++i) writeWord(addr + static_cast<int>(i), w[i]);
  }

  // pipelined reads, each word two edges after its address
  Words readVec(int addr, int count) {
    Words out;
    for (int i = 0; i <= count; ++i) {
      top_->bd_en = i < count;
      top_->bd_we = 0;
      top_->bd_addr = addr + (i < count ? i : 0);
      tick();
      if (i >= 1) out.push_back(top_->bd_rdata);
    }
    top_->bd_en = 0;
    return out;
  }

  struct Outcome {
    bool finished = false;
    long t_val = 0;
    long t_seq = 0;
    uint8_t err = 0;
    uint64_t exp_word = 0;
    uint8_t gate = 0;
    uint8_t gate_n = 0;
  };

  // inject runs once, offset cycles after the start or the validator's done
  Outcome run(uint8_t opcode, int cls, uint64_t limit = kTimeout,
              const std::function<void(Vtb_expseq___024root*)>& inject = nullptr,
              uint64_t offset = 0, bool after_validator = false) {
    Outcome o;
    bool injected = false;
    top_->opcode = opcode;
    top_->job_class = cls;
    top_->start = 1;
    const uint64_t start_cycle = cycle_;
    tick();
    top_->start = 0;
    top_->eval();
    uint64_t val_done = 0;
    while (true) {
      if (inject && !injected) {
        const bool armed = after_validator ? val_done != 0 : true;
        const uint64_t base = after_validator ? val_done : start_cycle;
        if (armed && cycle_ - base == offset) {
          inject(top_->rootp);
          injected = true;
        }
      }
      if (top_->val_done) {
        if (val_done) fail("second validator done");
        val_done = cycle_;
        o.err = top_->val_err;
        o.exp_word = top_->val_exp_word;
      }
      if (top_->exp_done) {
        if (!val_done) fail("sequencer done before the validator");
        o.t_val = static_cast<long>(val_done - start_cycle);
        o.t_seq = static_cast<long>(cycle_ - val_done);
        o.gate = top_->gate;
        o.gate_n = top_->gate_n;
        o.finished = true;
        tick();
        break;
      }
      if (cycle_ - start_cycle > limit) {
        if (limit == kTimeout) fail("job did not finish");
        break;
      }
      tick();
    }
    return o;
  }

  uint32_t faults() const { return faults_seen_; }
  uint64_t faultCycles(int bit) const { return fault_cycles_[bit]; }
  void clearFaults() {
    faults_seen_ = 0;
    for (auto& c : fault_cycles_) c = 0;
  }

  [[noreturn]] void fail(const char* what) {
    fprintf(stderr, "FATAL: %s at cycle %llu\n", what, static_cast<unsigned long long>(cycle_));
    exit(1);
  }

 private:
  VerilatedContext* ctx_;
  std::unique_ptr<Vtb_expseq> top_;
  uint64_t cycle_ = 0;
  uint32_t faults_seen_ = 0;
  uint64_t fault_cycles_[kFaultBits] = {};
};

}  // namespace

namespace {

struct Rng {
  std::mt19937_64 gen;
  explicit Rng(unsigned seed) : gen(seed) {}
  uint64_t word() { return gen(); }
  Words words(int count) {
    Words w(count);
    for (auto& x : w) x = word();
    return w;
  }
};

// odd modulus of exactly the given bit length
Words makeModulus(Rng& rng, int m, int bits) {
  Words n = rng.words(m);
  for (int b = bits; b < 64 * m; ++b) n[b / 64] &= ~(uint64_t{1} << (b % 64));
  n[(bits - 1) / 64] |= uint64_t{1} << ((bits - 1) % 64);
  n[0] |= 1;
  return n;
}

Words randomBelow(Rng& rng, const Words& n, BN_CTX* bn_ctx) {
  Bn nb = bnFromWords(n);
  Bn r(BN_new());
  Bn x = bnFromWords(rng.words(static_cast<int>(n.size()) + 1));
  BN_mod(r.get(), x.get(), nb.get(), bn_ctx);
  return wordsFromBn(r.get(), static_cast<int>(n.size()));
}

Words exponent(uint64_t e, uint64_t high = 0) { return Words{e, high}; }

uint64_t randomExponent(Rng& rng) {
  uint64_t e = (rng.word() & 0x1ffff) | 1;
  return e < 3 ? 3 : e;
}

// checks of the specification, in its order
uint8_t expectedErr(const Job& j) {
  const int m = 8 * j.cls;
  Bn n = bnFromWords(j.n);
  Bn msg = bnFromWords(j.msg);
  const int bits = BN_num_bits(n.get());
  if (!BN_is_odd(n.get()) || (bits != 64 * m && bits != 64 * m - 1)) return kErrBadModulus;
  if (BN_cmp(msg.get(), n.get()) >= 0) return kErrBadOperand;
  Bn e = bnFromWords(j.e);
  Bn limit(BN_new());
  BN_set_bit(limit.get(), 17);
  if (!BN_is_odd(e.get()) || BN_is_one(e.get()) || BN_cmp(e.get(), limit.get()) >= 0)
    return kErrBadExponent;
  return kErrOk;
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  unsigned seed = 1;
  int randoms = 3;
  int max_class = 8;
  bool all = false;
  for (int i = 1; i < argc; ++i) {
    if (!strncmp(argv[i], "+seed=", 6)) seed = static_cast<unsigned>(atoi(argv[i] + 6));
    if (!strncmp(argv[i], "+randoms=", 9)) randoms = atoi(argv[i] + 9);
    if (!strncmp(argv[i], "+classes=", 9)) max_class = atoi(argv[i] + 9);
    if (!strcmp(argv[i], "+all")) all = true;
  }
  Rng rng(seed);
  BN_CTX* bn_ctx = BN_CTX_new();
  printf("seed %u\n", seed);

  std::vector<Job> jobs;
  for (int cls = 1; cls <= max_class; ++cls) {
    const int m = 8 * cls;
    const Words n = makeModulus(rng, m, 64 * m);
    const Bn nb = bnFromWords(n);

    // random messages and exponents, fewer for long classes, whose directed
    // and malformed cases are also cut to a subset unless +all is given
    const int count = cls <= 2 ? randoms + 2 : cls <= 4 ? randoms : (randoms + 1) / 2;
    for (int i = 0; i < count; ++i) {
      const Words ni = i == 0 ? n : makeModulus(rng, m, 64 * m - (i & 1));
      jobs.push_back({"random", cls, randomBelow(rng, ni, bn_ctx), ni, exponent(randomExponent(rng))});
    }

    // directed messages
    Words zero(m, 0);
    Words one(m, 0);
    one[0] = 1;
    Bn nm1(BN_dup(nb.get()));
    BN_sub_word(nm1.get(), 1);
    Bn r(BN_new());
    BN_set_bit(r.get(), 64 * m);
    Bn rinv(BN_mod_inverse(nullptr, r.get(), nb.get(), bn_ctx));
    Words sparse(m, 0);
    sparse[0] = rng.word();
    sparse[m - 1] = rng.word() >> 2;
    Words power(m, 0);
    power[m / 2] = uint64_t{1} << 17;
    jobs.push_back({"m=0", cls, zero, n, exponent(65537)});
    const bool every = all || cls <= 4;
    if (every) jobs.push_back({"m=1", cls, one, n, exponent(3)});
    if (every) jobs.push_back({"m=N-1", cls, wordsFromBn(nm1.get(), m), n, exponent(65537)});
    jobs.push_back({"m=N-1 e=2^17-1", cls, wordsFromBn(nm1.get(), m), n, exponent(0x1ffff)});
    jobs.push_back({"m=R^-1", cls, wordsFromBn(rinv.get(), m), n, exponent(65537)});
    if (every) jobs.push_back({"zero run", cls, sparse, n, exponent(0x10001)});
    if (every) jobs.push_back({"power of two", cls, power, n, exponent(0x15555)});

    // malformed inputs
    const Words good_msg = randomBelow(rng, n, bn_ctx);
    Words even_n = n;
    even_n[0] &= ~uint64_t{1};
    Words short_n = makeModulus(rng, m, 64 * m - 2);
    Words above(m, ~uint64_t{0});
    jobs.push_back({"even N", cls, randomBelow(rng, even_n, bn_ctx), even_n, exponent(65537)});
    if (every) jobs.push_back({"short N", cls, randomBelow(rng, short_n, bn_ctx), short_n, exponent(65537)});
    if (every) jobs.push_back({"m=N", cls, n, n, exponent(65537)});
    jobs.push_back({"m>N", cls, above, n, exponent(65537)});
    if (every) jobs.push_back({"e even", cls, good_msg, n, exponent(65536)});
    if (every) jobs.push_back({"e=1", cls, good_msg, n, exponent(1)});
    jobs.push_back({"e=2^17", cls, good_msg, n, exponent(uint64_t{1} << 17)});
    if (every) jobs.push_back({"e high word", cls, good_msg, n, exponent(65537, 1)});
    if (every) jobs.push_back({"e bit 63", cls, good_msg, n, exponent(65537 | (uint64_t{1} << 63))});
    jobs.push_back({"even N, m>N, e even", cls, above, even_n, exponent(4)});
    if (every) jobs.push_back({"m=N, e=1", cls, n, n, exponent(1)});
  }

  // a 2,047-bit modulus runs in class 4
  if (max_class >= 4) {
    const Words n = makeModulus(rng, 32, 2047);
    jobs.push_back({"2047-bit N", 4, randomBelow(rng, n, bn_ctx), n, exponent(65537)});
    jobs.push_back({"2047-bit N, m=N-1", 4,
                    [&] {
                      Bn v = bnFromWords(n);
                      BN_sub_word(v.get(), 1);
                      return wordsFromBn(v.get(), 32);
                    }(),
                    n, exponent(randomExponent(rng))});
  }

  Bench bench(ctx.get());
  bench.reset();

  int passed = 0;
  int failed = 0;
  std::map<int, std::pair<long, long>> class_cycles;
  // operands with junk around them, returns the result slot as written
  auto load = [&](const Job& j) {
    const int m = 8 * j.cls;
    Words msg_slot = rng.words(kVecWords);
    Words n_slot = rng.words(kVecWords);
    Words e_slot = rng.words(kVecWords);
    const Words res_slot = rng.words(kVecWords);
    for (int i = 0; i < m; ++i) {
      msg_slot[i] = j.msg[i];
      n_slot[i] = j.n[i];
    }
    for (int i = 0; i < kEWords; ++i) e_slot[i] = j.e[i];
    bench.writeVec(kLayMsg, msg_slot);
    bench.writeVec(kLayN, n_slot);
    bench.writeVec(kLayE, e_slot);
    bench.writeVec(kLayScr, rng.words(kVecWords));
    bench.writeVec(kLayW, rng.words(kVecWords));
    bench.writeVec(kLayRes, res_slot);
    bench.clearFaults();
    return res_slot;
  };

  for (const Job& j : jobs) {
    const int m = 8 * j.cls;
    const Words res_slot = load(j);

    const Bench::Outcome o = bench.run(kOpRsaPublic, j.cls);
    const Words res = bench.readVec(kLayRes, kVecWords);

    std::vector<std::string> problems;
    char line[512];
    const uint8_t want_err = expectedErr(j);
    if (o.err != want_err) {
      snprintf(line, sizeof line, "err %02x, expected %02x", o.err, want_err);
      problems.push_back(line);
    }
    if (o.t_val != expectedTVal(m)) {
      snprintf(line, sizeof line, "T_VAL %ld, expected %ld", o.t_val, expectedTVal(m));
      problems.push_back(line);
    }
    if (o.t_seq != expectedTSeq(m)) {
      snprintf(line, sizeof line, "T_SEQ %ld, expected %ld", o.t_seq, expectedTSeq(m));
      problems.push_back(line);
    }
    auto it = class_cycles.find(j.cls);
    if (it == class_cycles.end()) {
      class_cycles[j.cls] = {o.t_val, o.t_seq};
    } else if (it->second != std::make_pair(o.t_val, o.t_seq)) {
      snprintf(line, sizeof line, "cycles %ld+%ld differ from the class's first job %ld+%ld",
               o.t_val, o.t_seq, it->second.first, it->second.second);
      problems.push_back(line);
    }
    if (o.gate != kGateOpen || o.gate_n != static_cast<uint8_t>(~kGateOpen)) {
      snprintf(line, sizeof line, "gate %02x/%02x, expected open", o.gate, o.gate_n);
      problems.push_back(line);
    }
    if (bench.faults()) {
      snprintf(line, sizeof line, "fault outputs %02x", bench.faults());
      problems.push_back(line);
    }
    if (want_err == kErrOk && o.exp_word != j.e[0]) {
      snprintf(line, sizeof line, "exponent word %llx, expected %llx",
               static_cast<unsigned long long>(o.exp_word),
               static_cast<unsigned long long>(j.e[0]));
      problems.push_back(line);
    }
    if (want_err == kErrOk) {
      Bn msg = bnFromWords(j.msg);
      Bn n = bnFromWords(j.n);
      Bn e = bnFromWords(j.e);
      Bn want(BN_new());
      BN_mod_exp(want.get(), msg.get(), e.get(), n.get(), bn_ctx);
      Bn got = bnFromWords(Words(res.begin(), res.begin() + m));
      if (BN_cmp(want.get(), got.get()) != 0) {
        problems.push_back("result " + hexOf(got.get()) + ", expected " + hexOf(want.get()) +
                           " (m " + hexOf(msg.get()) + ", N " + hexOf(n.get()) + ", e " +
                           hexOf(e.get()) + ")");
      }
    }
    for (int i = m; i < kVecWords; ++i) {
      if (res[i] != res_slot[i]) {
        snprintf(line, sizeof line, "result word %d above m was overwritten", i);
        problems.push_back(line);
        break;
      }
    }

    if (problems.empty()) {
      ++passed;
      printf("PASS L=%d %-22s err %02x T_VAL %ld T_SEQ %ld\n", j.cls, j.name.c_str(), o.err,
             o.t_val, o.t_seq);
    } else {
      ++failed;
      printf("FAIL L=%d %s\n", j.cls, j.name.c_str());
      for (const auto& p : problems) printf("    %s\n", p.c_str());
    }
    fflush(stdout);
  }

  // fault injection on a class 1 job
  const Words fn = makeModulus(rng, 8, 512);
  const Job fault_job{"fault", 1, randomBelow(rng, fn, bn_ctx), fn, exponent(65537)};
  const long seq1 = expectedTSeq(8);
  const long val1 = expectedTVal(8);
  auto report = [&](const char* name, const std::vector<std::string>& problems) {
    if (problems.empty()) {
      ++passed;
      printf("PASS fault %s\n", name);
    } else {
      ++failed;
      printf("FAIL fault %s\n", name);
      for (const auto& p : problems) printf("    %s\n", p.c_str());
    }
    fflush(stdout);
  };
  auto pulses = [&](std::vector<std::string>& problems, int bit, const char* name) {
    if (bench.faultCycles(bit) != 1) {
      problems.push_back(std::string(name) + " high for " +
                         std::to_string(bench.faultCycles(bit)) + " cycles, expected 1");
    }
  };
  auto others_quiet = [&](std::vector<std::string>& problems, uint32_t allowed) {
    if (bench.faults() & ~allowed) {
      problems.push_back("unexpected fault outputs " + std::to_string(bench.faults()));
    }
  };

  // ladder counter: the job keeps its length and closes its gate
  {
    load(fault_job);
    std::vector<std::string> problems;
    const auto o = bench.run(
        kOpRsaPublic, 1, kTimeout,
        [](Vtb_expseq___024root* r) { r->tb_expseq__DOT__u_expseq__DOT__down_reg ^= 1; },
        seq1 - 400, true);
    pulses(problems, kFaultCounter, "fault_counter");
    others_quiet(problems, 1u << kFaultCounter);
    if (o.t_seq != seq1) problems.push_back("T_SEQ " + std::to_string(o.t_seq));
    if (o.gate != kGateShut || o.gate_n != static_cast<uint8_t>(~kGateShut))
      problems.push_back("gate not shut");
    report("counter", problems);
  }

  // swap rail: the multiplier reports the broken pair
  {
    load(fault_job);
    std::vector<std::string> problems;
    const auto o = bench.run(
        kOpRsaPublic, 1, kTimeout,
        [](Vtb_expseq___024root* r) { r->tb_expseq__DOT__u_expseq__DOT__bits_f_reg ^= 1u << 17; },
        seq1 - 400, true);
    if (!(bench.faults() & (1u << kFaultSwap))) problems.push_back("fault_swap not raised");
    others_quiet(problems, 1u << kFaultSwap);
    if (o.t_seq != seq1) problems.push_back("T_SEQ " + std::to_string(o.t_seq));
    report("swap rail", problems);
  }

  // sequencer state: the job is dropped without a done
  {
    load(fault_job);
    std::vector<std::string> problems;
    const auto o = bench.run(
        kOpRsaPublic, 1, val1 + seq1 + 200,
        [](Vtb_expseq___024root* r) { r->tb_expseq__DOT__u_expseq__DOT__state_n_reg ^= 1; },
        seq1 / 2, true);
    pulses(problems, kFaultSeqState, "sequencer fault_state");
    others_quiet(problems, 1u << kFaultSeqState);
    if (o.finished) problems.push_back("sequencer finished after a state fault");
    report("sequencer state", problems);
    bench.reset();
  }

  // validator state: likewise
  {
    load(fault_job);
    std::vector<std::string> problems;
    const auto o = bench.run(
        kOpRsaPublic, 1, val1 + seq1 + 200,
        [](Vtb_expseq___024root* r) { r->tb_expseq__DOT__u_validator__DOT__state_n_reg ^= 1; },
        val1 / 2, false);
    pulses(problems, kFaultValState, "validator fault_state");
    others_quiet(problems, 1u << kFaultValState);
    if (o.finished) problems.push_back("job finished after a validator state fault");
    report("validator state", problems);
    bench.reset();
  }

  // a clean job after the reset
  {
    load(fault_job);
    std::vector<std::string> problems;
    const auto o = bench.run(kOpRsaPublic, 1);
    const Words res = bench.readVec(kLayRes, 8);
    Bn msg = bnFromWords(fault_job.msg);
    Bn n = bnFromWords(fault_job.n);
    Bn e = bnFromWords(fault_job.e);
    Bn want(BN_new());
    BN_mod_exp(want.get(), msg.get(), e.get(), n.get(), bn_ctx);
    Bn got = bnFromWords(res);
    if (BN_cmp(want.get(), got.get()) != 0) problems.push_back("wrong result");
    if (o.t_val != val1 || o.t_seq != seq1 || o.err != kErrOk || o.gate != kGateOpen)
      problems.push_back("timing, code or gate wrong");
    others_quiet(problems, 0);
    report("recovery", problems);
  }

  BN_CTX_free(bn_ctx);
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
