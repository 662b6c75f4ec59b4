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

// a mutant run sets RPK_FIRST_FAIL: its verdict is known at the first failure
static void stopAtFirstFailure() {
  if (!getenv("RPK_FIRST_FAIL")) return;
  printf("FAIL: stopped at the first failure (RPK_FIRST_FAIL)\n");
  fflush(stdout);
  std::_Exit(1);
}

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
constexpr int kFaultBits = 8;
constexpr int kFaultCounter = 0;
constexpr int kFaultSeqState = 1;
constexpr int kFaultValState = 2;
constexpr int kFaultCmd = 3;
constexpr int kFaultSwap = 4;
constexpr int kFaultDed = 6;
constexpr int kFaultExpBits = 7;

// latencies as the specification gives them
long ceil4(long m) { return (m + 3) / 4; }
long rowCycles(long m) { return 2 * ceil4(m) > 6 ? 2 * ceil4(m) : 6; }
long tProbe(long m) { return m + 6; }
long tCmp(long m) { return 2 * m + 6; }
long tConstW() { return 64; }
long tLoad(long m) { return m + 4; }
long tLoadW() { return 5; }
long tMul(long m) { return m * rowCycles(m) + 2 * ceil4(m) + 14 - rowCycles(m); }
long tMulOut(long m) { return tMul(m) + 2 * m + 2; }
long tR2(long m) { return m * m + 4 * m + 6 + 2 * (tLoad(m) + 1) + 7 * (tMul(m) + 1); }
long tR2prep(long m) { return m * m + 5 * m + 6; }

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
    top_->seq_start = 0;
    top_->ent_word0 = 0;
    top_->ent_word1 = 0;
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

  // a private job starts the sequencer directly; hook runs every cycle until it returns true
  Outcome runPrivate(uint8_t opcode, int cls, uint64_t ent0, uint64_t ent1,
                     const std::function<bool(Vtb_expseq*, uint64_t)>& hook = nullptr,
                     uint64_t limit = 40000000) {
    Outcome o;
    top_->opcode = opcode;
    top_->job_class = cls;
    top_->ent_word0 = ent0;
    top_->ent_word1 = ent1;
    top_->seq_start = 1;
    const uint64_t start_cycle = cycle_;
    tick();
    top_->seq_start = 0;
    top_->eval();
    bool hooked = hook == nullptr;
    while (true) {
      if (!hooked) hooked = hook(top_.get(), cycle_ - start_cycle);
      if (top_->exp_done) {
        o.t_seq = static_cast<long>(cycle_ - start_cycle);
        o.gate = top_->gate;
        o.gate_n = top_->gate_n;
        o.finished = true;
        tick();
        break;
      }
      if (cycle_ - start_cycle > limit) break;
      tick();
    }
    ent_popped_ = top_->ent_popped;
    key_issues_ = top_->key_issues;
    key_overlap_ = top_->key_overlap;
    return o;
  }

  // a private job run until pred holds, then left for a reset; the cycles it took, or -1
  long runPrivateUntil(uint8_t opcode, int cls, uint64_t ent0, uint64_t ent1,
                       const std::function<bool(Vtb_expseq*)>& pred, uint64_t limit) {
    top_->opcode = opcode;
    top_->job_class = cls;
    top_->ent_word0 = ent0;
    top_->ent_word1 = ent1;
    top_->seq_start = 1;
    const uint64_t start_cycle = cycle_;
    tick();
    top_->seq_start = 0;
    top_->eval();
    while (cycle_ - start_cycle <= limit) {
      if (pred(top_.get())) return static_cast<long>(cycle_ - start_cycle);
      if (top_->exp_done) return -1;
      tick();
    }
    return -1;
  }

  // one backdoor write in a cycle the arithmetic port leaves free
  bool pokeWhenFree(int addr, uint64_t value) {
    if (top_->port_busy) return false;
    writeWord(addr, value);
    return true;
  }

  Vtb_expseq* top() { return top_.get(); }
  int entPopped() const { return ent_popped_; }
  int keyIssues() const { return key_issues_; }
  bool keyOverlap() const { return key_overlap_; }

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
  int ent_popped_ = 0;
  int key_issues_ = 0;
  bool key_overlap_ = false;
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


namespace {

// layout of the private operations
constexpr int kPrvMsg = 0;
constexpr int kPrvN = 64;
constexpr int kPrvE = 128;
constexpr int kPrvP = 192;
constexpr int kPrvQ = 256;
constexpr int kPrvDp = 320;
constexpr int kPrvDq = 384;
constexpr int kPrvQinv = 448;
constexpr int kPrvAm = 512;
constexpr int kPrvBm = 576;
constexpr int kPrvRes = 640;
constexpr int kPrvAmNew = 704;
constexpr int kPrvBmNew = 768;
constexpr int kPrvEnt = 832;
constexpr int kPrvScr = 896;
constexpr int kPrvLast = 2047;
constexpr uint8_t kOpRsaCrt = 0x02;
constexpr uint8_t kOpDh = 0x03;

Bn bnNew() { return Bn(BN_new()); }
Bn bnDup(const BIGNUM* v) { return Bn(BN_dup(v)); }

Bn bnRandBelow(const BIGNUM* n) {
  Bn r = bnNew();
  BN_rand_range(r.get(), n);
  return r;
}

// R = 2^(64 m) for the Montgomery domain of an m-word modulus
Bn montR(int m) {
  Bn r = bnNew();
  BN_set_bit(r.get(), 64 * m);
  return r;
}

Bn modMul(const BIGNUM* a, const BIGNUM* b, const BIGNUM* n, BN_CTX* c) {
  Bn r = bnNew();
  BN_mod_mul(r.get(), a, b, n, c);
  return r;
}

Bn modExp(const BIGNUM* a, const BIGNUM* e, const BIGNUM* n, BN_CTX* c) {
  Bn r = bnNew();
  BN_mod_exp(r.get(), a, e, n, c);
  return r;
}

Bn modInv(const BIGNUM* a, const BIGNUM* n, BN_CTX* c) { return Bn(BN_mod_inverse(nullptr, a, n, c)); }

// a private job, with its inputs as the memory holds them and the expected outputs
struct PrivJob {
  std::string name;
  int cls = 1;
  bool crt = true;
  Bn n, e, p, q, dp, dq, qinv, x;
  Bn msg, am, bm;
  uint64_t k0 = 0, k1 = 0;
  bool expect_pass = true;
  // expected results
  Bn res, am_new, bm_new;
};

// the model of the blinding pair refresh: both values squared in the Montgomery domain
void refreshPair(PrivJob& j, BN_CTX* c) {
  const int m = 8 * j.cls;
  Bn r = montR(m);
  Bn rinv = modInv(r.get(), j.n.get(), c);
  Bn a = modMul(j.am.get(), rinv.get(), j.n.get(), c);
  Bn b = modMul(j.bm.get(), rinv.get(), j.n.get(), c);
  Bn a2 = modMul(a.get(), a.get(), j.n.get(), c);
  Bn b2 = modMul(b.get(), b.get(), j.n.get(), c);
  j.am_new = modMul(a2.get(), r.get(), j.n.get(), c);
  j.bm_new = modMul(b2.get(), r.get(), j.n.get(), c);
}

Bn genPrime(int bits) {
  Bn p = bnNew();
  // two top bits set keep the product at its full length
  do {
    BN_generate_prime_ex(p.get(), bits, 0, nullptr, nullptr, nullptr);
  } while (!BN_is_bit_set(p.get(), bits - 2));
  return p;
}

// an RSA key of class L with primes of pbits and qbits and public exponent e
bool makeCrtKey(PrivJob& j, int pbits, int qbits, unsigned long e, BN_CTX* c) {
  for (int tries = 0; tries < 50; ++tries) {
    j.p = genPrime(pbits);
    j.q = genPrime(qbits);
    if (BN_cmp(j.p.get(), j.q.get()) == 0) continue;
    j.n = bnNew();
    BN_mul(j.n.get(), j.p.get(), j.q.get(), c);
    Bn pm1 = bnDup(j.p.get());
    BN_sub_word(pm1.get(), 1);
    Bn qm1 = bnDup(j.q.get());
    BN_sub_word(qm1.get(), 1);
    j.e = bnNew();
    BN_set_word(j.e.get(), e);
    Bn dp(BN_mod_inverse(nullptr, j.e.get(), pm1.get(), c));
    Bn dq(BN_mod_inverse(nullptr, j.e.get(), qm1.get(), c));
    if (!dp || !dq) continue;
    j.dp = std::move(dp);
    j.dq = std::move(dq);
    j.qinv = modInv(j.q.get(), j.p.get(), c);
    return true;
  }
  return false;
}

void makePair(PrivJob& j, BN_CTX* c, bool consistent = true) {
  const int m = 8 * j.cls;
  Bn r = bnRandBelow(j.n.get());
  Bn rr = montR(m);
  Bn a = modExp(r.get(), j.e.get(), j.n.get(), c);
  Bn b = modInv(r.get(), j.n.get(), c);
  if (!consistent) {
    Bn two = bnNew();
    BN_set_word(two.get(), 2);
    b = modMul(b.get(), two.get(), j.n.get(), c);
  }
  j.am = modMul(a.get(), rr.get(), j.n.get(), c);
  j.bm = modMul(b.get(), rr.get(), j.n.get(), c);
}

// f = 1 mod p and f = -1 mod q by Garner's formula, a square root of 1 other than 1
Bn rootOfOne(const PrivJob& j, BN_CTX* c) {
  Bn minus_one = bnDup(j.q.get());
  BN_sub_word(minus_one.get(), 1);
  Bn diff = bnDup(minus_one.get());
  BN_sub_word(diff.get(), 1);
  Bn pinv = modInv(j.p.get(), j.q.get(), c);
  Bn t = modMul(diff.get(), pinv.get(), j.q.get(), c);
  Bn f = bnNew();
  BN_mul(f.get(), j.p.get(), t.get(), c);
  BN_add_word(f.get(), 1);
  Bn f_p = bnNew();
  Bn f_q = bnNew();
  BN_mod(f_p.get(), f.get(), j.p.get(), c);
  BN_mod(f_q.get(), f.get(), j.q.get(), c);
  Bn f2 = modMul(f.get(), f.get(), j.n.get(), c);
  if (!BN_is_one(f_p.get()) || BN_cmp(f_q.get(), minus_one.get()) != 0 || !BN_is_one(f2.get()) ||
      BN_is_one(f.get())) {
    fprintf(stderr, "no square root of one for %s\n", j.name.c_str());
    exit(2);
  }
  return f;
}

void expectCrt(PrivJob& j, BN_CTX* c) {
  Bn pm1 = bnDup(j.p.get());
  BN_sub_word(pm1.get(), 1);
  Bn qm1 = bnDup(j.q.get());
  BN_sub_word(qm1.get(), 1);
  Bn phi = bnNew();
  BN_mul(phi.get(), pm1.get(), qm1.get(), c);
  Bn d = modInv(j.e.get(), phi.get(), c);
  j.res = modExp(j.msg.get(), d.get(), j.n.get(), c);
  refreshPair(j, c);
}

PrivJob crtJob(const std::string& name, int cls, Rng& rng, BN_CTX* c, int pbits = 0, int qbits = 0,
               unsigned long e = 65537) {
  PrivJob j;
  j.name = name;
  j.cls = cls;
  j.crt = true;
  if (!pbits) pbits = qbits = 256 * cls;
  if (!makeCrtKey(j, pbits, qbits, e, c)) {
    fprintf(stderr, "no key for %s\n", name.c_str());
    exit(2);
  }
  j.msg = bnRandBelow(j.n.get());
  makePair(j, c);
  j.k0 = rng.word();
  j.k1 = rng.word();
  return j;
}

PrivJob dhJob(const std::string& name, int cls, Rng& rng, BN_CTX* c, const BIGNUM* prime) {
  PrivJob j;
  j.name = name;
  j.cls = cls;
  j.crt = false;
  const int m = 8 * cls;
  j.n = bnDup(prime);
  j.x = bnRandBelow(j.n.get());
  j.msg = bnRandBelow(j.n.get());
  Bn r = bnRandBelow(j.n.get());
  Bn rr = montR(m);
  Bn s = modExp(r.get(), j.x.get(), j.n.get(), c);
  s = modInv(s.get(), j.n.get(), c);
  j.am = modMul(r.get(), rr.get(), j.n.get(), c);
  j.bm = modMul(s.get(), rr.get(), j.n.get(), c);
  j.k0 = rng.word();
  j.k1 = 0;
  return j;
}

void expectDh(PrivJob& j, BN_CTX* c) {
  j.res = modExp(j.msg.get(), j.x.get(), j.n.get(), c);
  refreshPair(j, c);
}

// T_SEQ of the private operations as the specification gives it
long tLane3(long m) { return 4 * m + 6; }
long tLane2(long m) { return 3 * m + 6; }
long tLane0(long m) { return m + 6; }
long tWmac(long m) { return 3 * m + 13; }
long tKey(long w) { return w + 6; }

long tDelay(long m) { return 2 * m + 2; }
// a compare longer than a lane command runs as two, the words above the limit second
long tCmpSplit(long m) { return m <= 64 ? tCmp(m) + 1 : (tCmp(64) + 1) + (tCmp(m - 64) + 1); }

// a product and its output on multiplier 0, the loads and output of multiplier 1 behind it
long pairOut(long m) { return 1 + 2 * (tLoad(m) + 1) + (tMulOut(m) + 1); }
// an output on multiplier 0, the delay, and the output of multiplier 1
long delayedOut(long m) { return 1 + (tDelay(m) + 1) + (tMulOut(m) + 1); }

long expectedPrivateTSeq(bool crt, long cls) {
  const long mm = 8 * cls;
  if (crt) {
    const long k = 4 * cls;
    const long steps = 64 * (k + 1) + 1;
    long t = 1 + (tProbe(1) + 1) + 3 * (tConstW() + 1) + 2 * (tLoad(mm) + 1) + 2 * (tLoadW() + 1);
    t += 2 * (tLoad(mm) + 1) + pairOut(mm) + 2 * (tCmp(mm) + 1);
    t += (tLane3(mm) + 1) + 2 * (tLoad(mm) + 1) + pairOut(mm) + 2 * (tCmp(mm) + 1) + (tLane3(mm) + 1);
    t += (tLane3(mm) + 1) + (tCmp(mm) + 1);
    t += 2 * (tLoad(k) + 1) + 2 * (tLoadW() + 1) + 2 * (tR2prep(k) + 1) + 3 * (tLoad(k) + 1) +
         7 * (tMul(k) + 1);
    t += delayedOut(k) + 2 * (tLoad(k) + 1) + delayedOut(k);
    t += (tLane0(2) + 1) + (tLane0(k) + 1) + 2 * (tLane2(k) + 1) + 2 * (tWmac(k) + 1);
    t += 2 * (tWmac(k) + 1) + 2 * (tCmp(k + 1) + 1);
    t += 8 * (tLoad(k) + 1) + delayedOut(k) + 2 * (tLane3(k) + 1) + 4 * (tLoad(k) + 1) + (tProbe(k + 2) + 1) + 1;
    t += steps * (tMul(k) + 1) + 1 + (tProbe(k + 2) + 1);
    t += (tLoad(k) + 1) + (tMulOut(k) + 1) + 2 * (tLoad(k) + 1) + (tMulOut(k) + 1) + (tLane3(k) + 1) +
         2 * (tLoad(k) + 1) + (tMulOut(k) + 1) + k * (tWmac(k) + 1);
    t += 2 * (tLoad(mm) + 1) + 2 * (tLoadW() + 1) + 4 * (tLoad(mm) + 1) + 1 +
         18 * (tMul(mm) + 1) + 1 + 1 + delayedOut(mm) + 2 * (tCmp(mm) + 1);
    t += 2 * (tLoad(mm) + 1) + 1 + 2 * (tLoad(mm) + 1) + (tMul(mm) + 1) + (tMulOut(mm) + 1) +
         (tCmp(mm) + 1) + 1;
    return t;
  }
  const long steps = 64 * (mm + 1) + 1;
  long t = 1 + (tConstW() + 1) + 2 * (tLoad(mm) + 1) + 2 * (tLoadW() + 1);
  t += 2 * (tLoad(mm) + 1) + pairOut(mm) + 2 * (tCmp(mm) + 1);
  t += (tLane3(mm) + 1) + 2 * (tLoad(mm) + 1) + pairOut(mm) + 2 * (tCmp(mm) + 1) + (tLane3(mm) + 1);
  t += (tLane3(mm) + 1) + (tCmp(mm) + 1);
  t += (tR2(mm) + 1) + (tMulOut(mm) + 1) + (tLoad(mm) + 1) + (tMulOut(mm) + 1);
  t += (tLane0(1) + 1) + (tLane0(mm) + 1) + (tLane2(mm) + 1) + (tWmac(mm) + 1);
  t += (tWmac(mm) + 1) + tCmpSplit(mm + 1);
  t += 2 * (tLoad(mm) + 1) + (tMulOut(mm) + 1);
  t += 4 * (tLoad(mm) + 1) + (tProbe(1) + 1) + 1;
  t += steps * (tMul(mm) + 1) + 1 + (tProbe(1) + 1);
  t += (tLoad(mm) + 1) + (tMulOut(mm) + 1);
  t += 3 * (tLoad(mm) + 1) + (tMulOut(mm) + 1) + 2 * (tCmp(mm) + 1);
  t += (tLoad(mm) + 1) + (tMul(mm) + 1) + (tMulOut(mm) + 1);
  t += 2 * (tLoad(mm) + 1) + (tMul(mm) + 1) + (tMulOut(mm) + 1) + (tCmp(mm) + 1) + 1;
  return t;
}

}  // namespace


namespace {

void putBn(Bench& bench, int addr, const BIGNUM* v, int words) {
  bench.writeVec(addr, wordsFromBn(v, words));
}

void loadPrivate(Bench& bench, Rng& rng, const PrivJob& j) {
  const int m = 8 * j.cls;
  const int k = 4 * j.cls;
  for (int a = 0; a <= kPrvLast; a += kVecWords) bench.writeVec(a, rng.words(kVecWords));
  putBn(bench, kPrvMsg, j.msg.get(), m);
  putBn(bench, kPrvN, j.n.get(), m);
  if (j.crt) {
    putBn(bench, kPrvE, j.e.get(), 1);
    putBn(bench, kPrvP, j.p.get(), k);
    putBn(bench, kPrvQ, j.q.get(), k);
    putBn(bench, kPrvDp, j.dp.get(), k);
    putBn(bench, kPrvDq, j.dq.get(), k);
    putBn(bench, kPrvQinv, j.qinv.get(), k);
  } else {
    putBn(bench, kPrvE, j.x.get(), m);
  }
  putBn(bench, kPrvAm, j.am.get(), m);
  putBn(bench, kPrvBm, j.bm.get(), m);
  bench.clearFaults();
}

// blinded exponent d + k (p - 1) as the sequencer writes it, words from 0
Words blindedExponent(const BIGNUM* d, const BIGNUM* p, uint64_t k, int words, BN_CTX* c) {
  Bn pm1 = bnDup(p);
  BN_sub_word(pm1.get(), 1);
  Bn kb = bnNew();
  BN_set_word(kb.get(), k);
  Bn v = bnNew();
  BN_mul(v.get(), pm1.get(), kb.get(), c);
  BN_add(v.get(), v.get(), d);
  return wordsFromBn(v.get(), words);
}

struct PrivCheck {
  bool expect_pass = true;
  uint32_t allowed_faults = 0;
  uint32_t required_faults = 0;
  bool expect_finish = true;
};

class PrivateSuite {
 public:
  PrivateSuite(Bench& bench, Rng& rng, BN_CTX* c, int& passed, int& failed)
      : bench_(bench), rng_(rng), c_(c), passed_(passed), failed_(failed) {}

  void run(const PrivJob& j, const PrivCheck& want = PrivCheck(),
           const std::function<bool(Vtb_expseq*, uint64_t)>& hook = nullptr) {
    const int m = 8 * j.cls;
    loadPrivate(bench_, rng_, j);
    const auto o = bench_.runPrivate(j.crt ? kOpRsaCrt : kOpDh, j.cls, j.k0, j.k1, hook,
                                     want.expect_finish ? 40000000 : 200000);
    std::vector<std::string> problems;
    char line[256];
    const char* op = j.crt ? "CRT" : "DH";
    if (!want.expect_finish) {
      if (o.finished) problems.push_back("sequencer finished after a state fault");
    } else if (!o.finished) {
      problems.push_back("job did not finish");
    }
    if (o.finished) {
      const long want_t = expectedPrivateTSeq(j.crt, j.cls);
      if (want_t >= 0 && o.t_seq != want_t) {
        snprintf(line, sizeof line, "T_SEQ %ld, expected %ld", o.t_seq, want_t);
        problems.push_back(line);
      }
      auto key = std::make_pair(j.crt, j.cls);
      auto it = spans_.find(key);
      if (it == spans_.end()) {
        spans_[key] = o.t_seq;
      } else if (it->second != o.t_seq) {
        snprintf(line, sizeof line, "T_SEQ %ld differs from the class's first job %ld", o.t_seq,
                 it->second);
        problems.push_back(line);
      }
      const uint8_t gate = want.expect_pass ? kGateOpen : kGateShut;
      if (o.gate != gate || o.gate_n != static_cast<uint8_t>(~gate)) {
        snprintf(line, sizeof line, "gate %02x/%02x, expected %s", o.gate, o.gate_n,
                 want.expect_pass ? "open" : "shut");
        problems.push_back(line);
      }
      if (bench_.entPopped() != (j.crt ? 2 : 1)) {
        problems.push_back("entropy words taken: " + std::to_string(bench_.entPopped()));
      }
      if (bench_.keyIssues() != (j.crt ? 1 : 0)) {
        problems.push_back("KEY_PAIR commands: " + std::to_string(bench_.keyIssues()));
      }
      if (bench_.keyOverlap()) problems.push_back("arithmetic port used during KEY_PAIR");
    }
    if (bench_.faults() & ~(want.allowed_faults | want.required_faults)) {
      snprintf(line, sizeof line, "fault outputs %02x", bench_.faults());
      problems.push_back(line);
    }
    if ((bench_.faults() & want.required_faults) != want.required_faults) {
      snprintf(line, sizeof line, "fault outputs %02x, expected %02x among them", bench_.faults(),
               want.required_faults);
      problems.push_back(line);
    }
    if (o.finished && want.expect_pass) {
      const Words res = bench_.readVec(kPrvRes, m);
      const Words am = bench_.readVec(kPrvAmNew, m);
      const Words bm = bench_.readVec(kPrvBmNew, m);
      Bn got = bnFromWords(res);
      Bn got_am = bnFromWords(am);
      Bn got_bm = bnFromWords(bm);
      if (BN_cmp(got.get(), j.res.get()) != 0)
        problems.push_back("result " + hexOf(got.get()) + ", expected " + hexOf(j.res.get()));
      if (BN_cmp(got_am.get(), j.am_new.get()) != 0)
        problems.push_back("AM_NEW " + hexOf(got_am.get()) + ", expected " + hexOf(j.am_new.get()));
      if (BN_cmp(got_bm.get(), j.bm_new.get()) != 0)
        problems.push_back("BM_NEW " + hexOf(got_bm.get()) + ", expected " + hexOf(j.bm_new.get()));
    }
    if (problems.empty()) {
      ++passed_;
      printf("PASS %s L=%d %-28s T_SEQ %ld gate %s\n", op, j.cls, j.name.c_str(), o.t_seq,
             o.gate == kGateOpen ? "open" : "shut");
    } else {
      ++failed_;
      printf("FAIL %s L=%d %s T_SEQ %ld\n", op, j.cls, j.name.c_str(), o.t_seq);
      auto* r = bench_.top()->rootp;
      printf("    check codes");
      for (int i = 0; i < 7; ++i) printf(" %02x", r->tb_expseq__DOT__u_expseq__DOT__u_run__DOT__code_reg[i]);
      printf(", bad %d\n", r->tb_expseq__DOT__u_expseq__DOT__u_run__DOT__bad_reg);
      for (const auto& pr : problems) printf("    %s\n", pr.c_str());
      stopAtFirstFailure();
    }
    fflush(stdout);
    if (!want.expect_finish) bench_.reset();
  }

 private:
  Bench& bench_;
  Rng& rng_;
  BN_CTX* c_;
  int& passed_;
  int& failed_;
  std::map<std::pair<bool, int>, long> spans_;
};

}  // namespace

void runPrivateSuite(Bench& bench, Rng& rng, BN_CTX* c, int first, int last, bool short_run,
                     bool with_crt, int dh_last, int& passed, int& failed) {
  PrivateSuite suite(bench, rng, c, passed, failed);
  for (int cls = first; cls <= last; ++cls) {
    const int m = 8 * cls;
    const bool every = !short_run;
    const bool with_dh = cls <= dh_last;
    if (!with_crt) goto dh;
    {

    // random CRT jobs, then chosen messages on one key
    PrivJob j = crtJob("random", cls, rng, c);
    expectCrt(j, c);
    suite.run(j);
    if (every) {
      PrivJob r = crtJob("random e", cls, rng, c, 0, 0, (rng.word() & 0x1fffe) | 0x10001);
      expectCrt(r, c);
      suite.run(r);
    }
    Bn rr = montR(m);
    Bn rinv = modInv(rr.get(), j.n.get(), c);
    auto with_msg = [&](const std::string& name, Bn msg) {
      PrivJob v = std::move(j);
      v.name = name;
      v.msg = std::move(msg);
      makePair(v, c);
      expectCrt(v, c);
      suite.run(v);
      j = std::move(v);
    };
    Bn nm1 = bnDup(j.n.get());
    BN_sub_word(nm1.get(), 1);
    with_msg("c=N-1", std::move(nm1));
    if (every) {
      with_msg("c=R^-1 (Montgomery 1)", bnDup(rinv.get()));
      // Montgomery value R - 1 mod N, every bit set
      Bn ones = bnDup(rr.get());
      BN_sub_word(ones.get(), 1);
      BN_mod(ones.get(), ones.get(), j.n.get(), c);
      with_msg("c_M all ones", modMul(ones.get(), rinv.get(), j.n.get(), c));
      Bn two = bnNew();
      BN_set_word(two.get(), 2);
      with_msg("c_M=2", modMul(two.get(), rinv.get(), j.n.get(), c));
      Bn zero = bnNew();
      BN_zero(zero.get());
      with_msg("c=0", std::move(zero));
      Bn one = bnNew();
      BN_one(one.get());
      with_msg("c=1", std::move(one));
      // zero runs in the message, and k = 0 leaves the top word of both exponents zero
      Bn sparse = bnNew();
      BN_set_bit(sparse.get(), 3);
      BN_set_bit(sparse.get(), 64 * m - 300);
      PrivJob z = std::move(j);
      z.k0 = 0;
      z.k1 = 0;
      j = std::move(z);
      with_msg("zero runs, k=0", std::move(sparse));
      j.k0 = rng.word();
      j.k1 = rng.word();
      // p below q, and p above q
      PrivJob lo = crtJob("p<q", cls, rng, c);
      if (BN_cmp(lo.p.get(), lo.q.get()) > 0) {
        std::swap(lo.p, lo.q);
        lo.qinv = modInv(lo.q.get(), lo.p.get(), c);
        std::swap(lo.dp, lo.dq);
      }
      expectCrt(lo, c);
      suite.run(lo);
      PrivJob hi = crtJob("p>q", cls, rng, c);
      if (BN_cmp(hi.p.get(), hi.q.get()) < 0) {
        std::swap(hi.p, hi.q);
        hi.qinv = modInv(hi.q.get(), hi.p.get(), c);
        std::swap(hi.dp, hi.dq);
      }
      expectCrt(hi, c);
      suite.run(hi);
    }
    if (cls == 4) {
      PrivJob s = crtJob("2047-bit N, p<q", 4, rng, c, 1023, 1024);
      if (BN_cmp(s.p.get(), s.q.get()) > 0) {
        std::swap(s.p, s.q);
        s.qinv = modInv(s.q.get(), s.p.get(), c);
        std::swap(s.dp, s.dq);
      }
      if (BN_num_bits(s.n.get()) != 2047) printf("note: 2047-bit case has %d bits\n", BN_num_bits(s.n.get()));
      expectCrt(s, c);
      suite.run(s);
    }

    // an inconsistent pair is caught by the pair check
    if (short_run) goto dh;
    PrivJob bad = crtJob("pair A*B^e != 1", cls, rng, c);
    makePair(bad, c, false);
    expectCrt(bad, c);
    PrivCheck bad_shut;
    bad_shut.expect_pass = false;
    suite.run(bad, bad_shut);

    // A f B^e = f with f^2 = 1, which only the input pair shows
    PrivJob bad_a = crtJob("pair A_M f, f^2=1", cls, rng, c);
    Bn f_a = rootOfOne(bad_a, c);
    bad_a.am = modMul(bad_a.am.get(), f_a.get(), bad_a.n.get(), c);
    expectCrt(bad_a, c);
    suite.run(bad_a, bad_shut);
    PrivJob bad_b = crtJob("pair B_M f, f^2=1", cls, rng, c);
    Bn f_b = rootOfOne(bad_b, c);
    bad_b.bm = modMul(bad_b.bm.get(), f_b.get(), bad_b.n.get(), c);
    expectCrt(bad_b, c);
    suite.run(bad_b, bad_shut);
    }
  dh:
    if (!with_dh) continue;

    PrivCheck shut;
    shut.expect_pass = false;
    Bn prime = genPrime(512 * cls);
    PrivJob d = dhJob("random", cls, rng, c, prime.get());
    expectDh(d, c);
    suite.run(d);
    if (every) {
      PrivJob d2 = dhJob("g=P-1", cls, rng, c, prime.get());
      d2.msg = bnDup(prime.get());
      BN_sub_word(d2.msg.get(), 1);
      expectDh(d2, c);
      suite.run(d2);
      PrivJob d3 = dhJob("g_M=1, k=0", cls, rng, c, prime.get());
      Bn r = montR(m);
      d3.msg = modInv(r.get(), prime.get(), c);
      d3.k0 = 0;
      expectDh(d3, c);
      suite.run(d3);
    }
    if (short_run) continue;
    // a pair written half: r^2 in place, r^-x still the old one
    PrivJob half = dhJob("half-updated pair", cls, rng, c, prime.get());
    {
      Bn r = montR(m);
      Bn rinv = modInv(r.get(), prime.get(), c);
      Bn rv = modMul(half.am.get(), rinv.get(), prime.get(), c);
      Bn r2 = modMul(rv.get(), rv.get(), prime.get(), c);
      half.am = modMul(r2.get(), r.get(), prime.get(), c);
    }
    expectDh(half, c);
    suite.run(half, shut);

    // r^x (-s) = -1, whose square is 1
    PrivJob negated = dhJob("s_M=P-s_M", cls, rng, c, prime.get());
    BN_sub(negated.bm.get(), prime.get(), negated.bm.get());
    expectDh(negated, c);
    suite.run(negated, shut);
  }
}

// faults injected into class 1 jobs: each keeps the class's span and shuts the gate
// the program of every class up to its first ladder step, on random odd moduli, so that the
// length check of every command before the ladder runs at every class; the ladder and the
// checks after it repeat lengths of M and K words
void runPrivatePrefixes(Bench& bench, Rng& rng, BN_CTX* c, int& passed, int& failed) {
  constexpr int kCrtLadder = 81;
  constexpr int kDhLadder = 128 + 45;
  auto pc = [](Vtb_expseq* t) { return static_cast<int>(t->rootp->tb_expseq__DOT__u_expseq__DOT__u_run__DOT__pc_reg); };
  for (int cls = 1; cls <= 8; ++cls) {
    const int m = 8 * cls;
    const int k = 4 * cls;
    for (const bool crt : {true, false}) {
      PrivJob j;
      j.name = "prefix";
      j.cls = cls;
      j.crt = crt;
      if (crt) {
        j.p = bnFromWords(makeModulus(rng, k, 64 * k));
        j.q = bnFromWords(makeModulus(rng, k, 64 * k));
        j.n = bnNew();
        BN_mul(j.n.get(), j.p.get(), j.q.get(), c);
        j.e = bnNew();
        BN_set_word(j.e.get(), 65537);
        j.dp = bnRandBelow(j.p.get());
        j.dq = bnRandBelow(j.q.get());
        j.qinv = bnRandBelow(j.p.get());
      } else {
        j.n = bnFromWords(makeModulus(rng, m, 64 * m));
        j.x = bnRandBelow(j.n.get());
      }
      j.msg = bnRandBelow(j.n.get());
      j.am = bnRandBelow(j.n.get());
      j.bm = bnRandBelow(j.n.get());
      loadPrivate(bench, rng, j);
      const int ladder = crt ? kCrtLadder : kDhLadder;
      const long t = bench.runPrivateUntil(crt ? kOpRsaCrt : kOpDh, cls, rng.word(), rng.word(),
                                           [&](Vtb_expseq* top) { return pc(top) == ladder; },
                                           static_cast<uint64_t>(40 * m * m + 40000));
      const char* op = crt ? "CRT" : "DH";
      if (t >= 0 && bench.faults() == 0) {
        ++passed;
        printf("PASS %s L=%d program up to the ladder in %ld cycles\n", op, cls, t);
      } else {
        ++failed;
        printf("FAIL %s L=%d program did not reach the ladder, fault outputs %02x\n", op, cls, bench.faults());
        stopAtFirstFailure();
      }
      fflush(stdout);
      bench.reset();
    }
  }
}

void runPrivateFaults(Bench& bench, Rng& rng, BN_CTX* c, int& passed, int& failed) {
  PrivateSuite suite(bench, rng, c, passed, failed);
  const int k = 4;
  const int dpb = 1792;
  // the main ladder's loop of the CRT schedule, and two fetch points of its compares
  constexpr int kLadderFirst = 81;
  constexpr int kLadderLast = 85;
  constexpr int kCmpV = 24;
  constexpr int kRecheck0 = 86;
  // entries fetched while the second formation of d_p' and of x' runs, a load of the DH tail, and R1 out
  constexpr int kFormAgain = 59;
  constexpr int kDhFormAgain = 128 + 34;
  constexpr int kDhPairCheck = 128 + 53;
  constexpr int kDhR1Out = 896 + 256;
  constexpr int kDhLadderFirst = 128 + 45;
  // entries fetched while c' forms the second time, and c' itself
  constexpr int kBlindAgain = 27;
  constexpr int kDhBlindAgain = 128 + 24;
  constexpr int kBlinded = 896 + 448;
  auto pc = [](Vtb_expseq* t) { return static_cast<int>(t->rootp->tb_expseq__DOT__u_expseq__DOT__u_run__DOT__pc_reg); };
  auto up = [](Vtb_expseq* t) { return static_cast<int>(t->rootp->tb_expseq__DOT__u_expseq__DOT__u_run__DOT__up_reg); };
  auto in_ladder = [&](Vtb_expseq* t) { return pc(t) >= kLadderFirst && pc(t) <= kLadderLast; };
  PrivCheck shut;
  shut.expect_pass = false;

  // a bit of d_p' flips after its first read: the second read disagrees
  {
    PrivJob j = crtJob("d_p' bit flip after read", 1, rng, c);
    expectCrt(j, c);
    const Words dpw = blindedExponent(j.dp.get(), j.p.get(), j.k0, k + 1, c);
    PrivCheck want = shut;
    want.required_faults = 1u << kFaultExpBits;
    suite.run(j, want, [&](Vtb_expseq* t, uint64_t) {
      if (!in_ladder(t) || up(t) != 80) return false;
      return bench.pokeWhenFree(dpb + k - 1, dpw[k - 1] ^ (uint64_t{1} << 37));
    });
  }

  // a bit of d_q' flips before its first read: the result check fails
  {
    PrivJob j = crtJob("d_q' bit flip before read", 1, rng, c);
    expectCrt(j, c);
    const Words dqw = blindedExponent(j.dq.get(), j.q.get(), j.k1, k + 1, c);
    suite.run(j, shut, [&](Vtb_expseq* t, uint64_t) {
      if (!in_ladder(t) || up(t) != 10) return false;
      return bench.pokeWhenFree(dpb + k + 1 + 0, dqw[0] ^ 1);
    });
  }

  // the false rail of the swap flips: the multiplier reports it and the result check fails
  {
    PrivJob j = crtJob("swap rail", 1, rng, c);
    expectCrt(j, c);
    PrivCheck want = shut;
    want.required_faults = 1u << kFaultSwap;
    suite.run(j, want, [&](Vtb_expseq* t, uint64_t) {
      if (!in_ladder(t) || up(t) != 40 || pc(t) != kLadderFirst) return false;
      t->rootp->tb_expseq__DOT__u_expseq__DOT__u_run__DOT__u_bits__DOT__word_q_f_reg ^= uint64_t{1} << 63;
      return true;
    });
  }

  // the blinding product of multiplier 1 is corrupted before its compare; the
  // second formation of c' reads it too and differs from the first
  {
    PrivJob j = crtJob("blinding product on MM1", 1, rng, c);
    expectCrt(j, c);
    PrivCheck want = shut;
    want.required_faults = 1u << kFaultExpBits;
    suite.run(j, want, [&](Vtb_expseq* t, uint64_t) {
      if (pc(t) != kCmpV) return false;
      return bench.pokeWhenFree(896 + 384, 0x5a5a5a5a5a5a5a5aull);
    });
  }

  // the down-counter of the ladder loses a bit
  {
    PrivJob j = crtJob("loop counter", 1, rng, c);
    expectCrt(j, c);
    PrivCheck want = shut;
    want.required_faults = 1u << kFaultCounter;
    suite.run(j, want, [&](Vtb_expseq* t, uint64_t) {
      if (!in_ladder(t) || up(t) != 100) return false;
      t->rootp->tb_expseq__DOT__u_expseq__DOT__u_run__DOT__down_reg ^= 4;
      return true;
    });
  }

  // the program counter and its complement disagree: the job is dropped
  {
    PrivJob j = crtJob("program counter", 1, rng, c);
    expectCrt(j, c);
    PrivCheck want = shut;
    want.expect_finish = false;
    want.required_faults = 1u << kFaultSeqState;
    suite.run(j, want, [&](Vtb_expseq* t, uint64_t) {
      if (pc(t) != kRecheck0) return false;
      t->rootp->tb_expseq__DOT__u_expseq__DOT__u_run__DOT__pc_n_reg ^= 2;
      return true;
    });
  }

  // the unit of MM0's ladder step and its complement disagree: the job runs on with its gate shut. The bound
  // checkers hold the pair, and a flip of the unit itself sends the step to lane 0, so they are off for the job.
  {
    PrivJob j = crtJob("unit register complement", 1, rng, c);
    expectCrt(j, c);
    PrivCheck want = shut;
    want.required_faults = 1u << kFaultSeqState;
    suite.run(j, want, [&](Vtb_expseq* t, uint64_t) {
      if (!in_ladder(t) || up(t) != 60 || pc(t) != kLadderFirst) return false;
      t->contextp()->assertOn(false);
      t->rootp->tb_expseq__DOT__u_expseq__DOT__u_run__DOT__unit_n_reg ^= 4;
      return true;
    });
    bench.top()->contextp()->assertOn(true);
  }
  {
    Bn prime = genPrime(512);
    PrivJob j = dhJob("DH unit register", 1, rng, c, prime.get());
    expectDh(j, c);
    PrivCheck want = shut;
    want.required_faults = 1u << kFaultSeqState;
    suite.run(j, want, [&](Vtb_expseq* t, uint64_t) {
      if (pc(t) != kDhLadderFirst || up(t) != 70) return false;
      t->contextp()->assertOn(false);
      t->rootp->tb_expseq__DOT__u_expseq__DOT__u_run__DOT__unit_reg ^= 2;
      return true;
    });
    bench.top()->contextp()->assertOn(true);
  }

  // A fault ahead of the entry registers writes a field and its complement alike, as a flip of both here: the
  // entry fails its parity with the address it was fetched from, and the job runs on with its gate shut.
  {
    Bn prime = genPrime(512);
    PrivJob j = dhJob("DH unit and its complement alike", 1, rng, c, prime.get());
    expectDh(j, c);
    PrivCheck want = shut;
    want.required_faults = 1u << kFaultSeqState;
    suite.run(j, want, [&](Vtb_expseq* t, uint64_t) {
      if (pc(t) != kDhLadderFirst || up(t) != 70) return false;
      t->contextp()->assertOn(false);
      t->rootp->tb_expseq__DOT__u_expseq__DOT__u_run__DOT__unit_reg ^= 2;
      t->rootp->tb_expseq__DOT__u_expseq__DOT__u_run__DOT__unit_n_reg ^= 2;
      return true;
    });
    bench.top()->contextp()->assertOn(true);
  }
  {
    PrivJob j = crtJob("held parity and its complement alike", 1, rng, c);
    expectCrt(j, c);
    PrivCheck want = shut;
    want.required_faults = 1u << kFaultSeqState;
    suite.run(j, want, [&](Vtb_expseq* t, uint64_t) {
      if (!in_ladder(t) || up(t) != 60 || pc(t) != kLadderFirst) return false;
      t->contextp()->assertOn(false);
      t->rootp->tb_expseq__DOT__u_expseq__DOT__u_run__DOT__parity_reg ^= 1;
      t->rootp->tb_expseq__DOT__u_expseq__DOT__u_run__DOT__parity_n_reg ^= 1;
      return true;
    });
    bench.top()->contextp()->assertOn(true);
  }

  // the ladder length K and its complement disagree: the job runs on with its gate shut
  {
    PrivJob j = crtJob("ladder length complement", 1, rng, c);
    expectCrt(j, c);
    PrivCheck want = shut;
    want.required_faults = 1u << kFaultSeqState;
    suite.run(j, want, [&](Vtb_expseq* t, uint64_t) {
      if (!in_ladder(t) || up(t) != 30) return false;
      t->contextp()->assertOn(false);
      t->rootp->tb_expseq__DOT__u_expseq__DOT__u_run__DOT__len_k_n_reg ^= 1;
      return true;
    });
    // the pair stays split until the next start, so the bit is put back before the checkers resume
    bench.top()->rootp->tb_expseq__DOT__u_expseq__DOT__u_run__DOT__len_k_n_reg ^= 1;
    bench.top()->contextp()->assertOn(true);
  }

  // d_p' of the first formation changes while the second forms: the two disagree
  {
    PrivJob j = crtJob("d_p' against its second formation", 1, rng, c);
    expectCrt(j, c);
    const Words dpw = blindedExponent(j.dp.get(), j.p.get(), j.k0, k + 1, c);
    PrivCheck want = shut;
    want.required_faults = 1u << kFaultExpBits;
    suite.run(j, want, [&](Vtb_expseq* t, uint64_t) {
      if (pc(t) != kFormAgain) return false;
      return bench.pokeWhenFree(dpb + 1, dpw[1] ^ (uint64_t{1} << 11));
    });
  }

  // c' of the first formation changes while the second forms
  {
    PrivJob j = crtJob("c' against its second formation", 1, rng, c);
    expectCrt(j, c);
    PrivCheck want = shut;
    want.required_faults = 1u << kFaultExpBits;
    suite.run(j, want, [&](Vtb_expseq* t, uint64_t) {
      if (pc(t) != kBlindAgain) return false;
      return bench.pokeWhenFree(kBlinded + 2, 0x5a5a5a5a5a5a5a5aull);
    });
  }

  // DH: the same for the blinded base
  {
    Bn prime = genPrime(512);
    PrivJob j = dhJob("DH c' against its second formation", 1, rng, c, prime.get());
    expectDh(j, c);
    PrivCheck want = shut;
    want.required_faults = 1u << kFaultExpBits;
    suite.run(j, want, [&](Vtb_expseq* t, uint64_t) {
      if (pc(t) != kDhBlindAgain) return false;
      return bench.pokeWhenFree(kBlinded + 2, 0x5a5a5a5a5a5a5a5aull);
    });
  }

  // A bit of lane 0 stuck from the first formation of c' to the compare. On the write register it bends
  // every word of c' whose bit differs; on the read register it bends the words read. Lane 1 forms the
  // second c' and compares, so the two differ. Each case must have bent at least one word.
  struct Stuck {
    const char* name;
    bool crt;
    bool read_path;
    int bit;
  };
  const Stuck stuck_cases[] = {
      {"c' with lane 0 write bit stuck", true, false, 5},
      {"c' with lane 0 read bit stuck", true, true, 41},
      {"DH c' with lane 0 write bit stuck", false, false, 17},
  };
  for (const Stuck& sc : stuck_cases) {
    Bn prime = sc.crt ? Bn() : genPrime(512);
    PrivJob j = sc.crt ? crtJob(sc.name, 1, rng, c) : dhJob(sc.name, 1, rng, c, prime.get());
    if (sc.crt)
      expectCrt(j, c);
    else
      expectDh(j, c);
    // fetched while the first formation, the second and the compare run
    const int first = sc.crt ? kBlindAgain - 1 : kDhBlindAgain - 1;
    const int last = first + 2;
    const uint64_t mask = uint64_t{1} << sc.bit;
    int bent = 0;
    bool entered = false;
    PrivCheck want = shut;
    want.required_faults = 1u << kFaultExpBits;
    suite.run(j, want, [&](Vtb_expseq* t, uint64_t) {
      const int p = pc(t);
      if (p < first || p > last) return entered;
      entered = true;
      auto* r = t->rootp;
      if (sc.read_path) {
        uint64_t& word = r->tb_expseq__DOT__u_arith__DOT__u_modarith__DOT__u_lane0__DOT__data_reg;
        if (r->tb_expseq__DOT__u_arith__DOT__u_modarith__DOT__u_lane0__DOT__data_valid_reg && !(word & mask)) ++bent;
        word |= mask;
      } else {
        uint64_t& word = r->tb_expseq__DOT__u_arith__DOT__u_modarith__DOT__u_lane0__DOT__port_wdata_reg;
        if (r->tb_expseq__DOT__u_arith__DOT__u_modarith__DOT__u_lane0__DOT__port_we_reg && !(word & mask)) ++bent;
        word |= mask;
      }
      return false;
    });
    if (bent == 0) {
      ++failed;
      printf("FAIL %s: the stuck bit changed no word, so the case was not exercised\n", sc.name);
    }
  }

  // DH: x' of the first formation changes while the second forms
  {
    Bn prime = genPrime(512);
    PrivJob j = dhJob("x' against its second formation", 1, rng, c, prime.get());
    expectDh(j, c);
    const Words xw = blindedExponent(j.x.get(), prime.get(), j.k0, 9, c);
    PrivCheck want = shut;
    want.required_faults = 1u << kFaultExpBits;
    suite.run(j, want, [&](Vtb_expseq* t, uint64_t) {
      if (pc(t) != kDhFormAgain) return false;
      return bench.pokeWhenFree(dpb + 8, xw[8] ^ 1);
    });
  }

  // DH: R1 out of multiplier 0 is corrupted before the ladder check compares it with R0 b'
  {
    Bn prime = genPrime(512);
    PrivJob j = dhJob("DH ladder check", 1, rng, c, prime.get());
    expectDh(j, c);
    suite.run(j, shut, [&](Vtb_expseq* t, uint64_t) {
      if (pc(t) != kDhPairCheck) return false;
      return bench.pokeWhenFree(kDhR1Out + 3, 0x5a5a5a5a5a5a5a5aull);
    });
  }

  // DH: a bit of x' flips after its first read
  {
    Bn prime = genPrime(512);
    PrivJob j = dhJob("x' bit flip after read", 1, rng, c, prime.get());
    expectDh(j, c);
    const Words xw = blindedExponent(j.x.get(), prime.get(), j.k0, 9, c);
    PrivCheck want = shut;
    want.required_faults = 1u << kFaultExpBits;
    suite.run(j, want, [&](Vtb_expseq* t, uint64_t) {
      const int p = pc(t);
      if (p < kDhLadderFirst || p > kDhLadderFirst + 3 || up(t) != 70) return false;
      return bench.pokeWhenFree(dpb + 7, xw[7] ^ (uint64_t{1} << 3));
    });
  }
}

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  unsigned seed = 1;
  int randoms = 3;
  int max_class = 8;
  bool all = false;
  std::string suite = "all";
  int pfirst = 1;
  int plast = 4;
  bool pshort = false;
  bool pcrt = true;
  int pdh_last = 8;
  bool pfaults = true;
  bool pprefix = true;
  for (int i = 1; i < argc; ++i) {
    if (!strncmp(argv[i], "+seed=", 6)) seed = static_cast<unsigned>(atoi(argv[i] + 6));
    if (!strncmp(argv[i], "+randoms=", 9)) randoms = atoi(argv[i] + 9);
    if (!strncmp(argv[i], "+classes=", 9)) max_class = atoi(argv[i] + 9);
    if (!strcmp(argv[i], "+all")) all = true;
    if (!strncmp(argv[i], "+suite=", 7)) suite = argv[i] + 7;
    if (!strncmp(argv[i], "+pfirst=", 8)) pfirst = atoi(argv[i] + 8);
    if (!strncmp(argv[i], "+plast=", 7)) plast = atoi(argv[i] + 7);
    if (!strcmp(argv[i], "+pshort")) pshort = true;
    if (!strcmp(argv[i], "+nocrt")) pcrt = false;
    if (!strncmp(argv[i], "+dhlast=", 8)) pdh_last = atoi(argv[i] + 8);
    if (!strcmp(argv[i], "+nofaults")) pfaults = false;
    if (!strcmp(argv[i], "+noprefix")) pprefix = false;
  }
  const bool run_public = suite == "all" || suite == "public";
  const bool run_private = suite == "all" || suite == "private";
  if (!run_public) max_class = 0;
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
      stopAtFirstFailure();
    }
    fflush(stdout);
  }

  if (run_public) {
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
      stopAtFirstFailure();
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

  }

  if (run_private) {
    if (pprefix) runPrivatePrefixes(bench, rng, bn_ctx, passed, failed);
    runPrivateSuite(bench, rng, bn_ctx, pfirst, plast, pshort, pcrt, pdh_last, passed, failed);
    if (pfaults) runPrivateFaults(bench, rng, bn_ctx, passed, failed);
  }

  BN_CTX_free(bn_ctx);
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
