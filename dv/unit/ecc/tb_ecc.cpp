#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include <openssl/err.h>
#include <openssl/rand.h>

#include "Vtb_ecc.h"
#include "ecc_ref.h"
#include "ecdsa_ref.h"
#include "verilated.h"

namespace {

// layout and codes
constexpr int kLayIn0 = 0;
constexpr int kLayY = 16;
constexpr int kLayKey = 96;
constexpr int kLayRes = 112;
constexpr int kLayIn1 = 32;
constexpr int kLayIn2 = 64;
constexpr int kLayEnt = 144;
constexpr int kLayEntC = 160;
constexpr int kLayResS = 128;
constexpr int kLayLast = 383;
constexpr int kMemWords = 2048;
constexpr uint8_t kOpSign = 0x10;
constexpr uint8_t kOpVerify = 0x11;
constexpr uint8_t kOpEcdh = 0x12;
constexpr uint8_t kOpX25519 = 0x13;
constexpr uint8_t kMmMul = 2;
constexpr uint8_t kErrOk = 0x00;
constexpr uint8_t kErrBadPoint = 0x0b;
constexpr uint8_t kErrBadScalar = 0x0c;
constexpr uint8_t kErrBadSignature = 0x0d;
constexpr uint8_t kErrCheck = 0x0f;
constexpr uint8_t kErrBadNonce = 0x17;
constexpr uint8_t kGateOpen = 0x96;
constexpr uint8_t kGateShut = 0x69;
constexpr int kZeroizeBound = 2100;
constexpr int kZeroizeHoldMin = 2;

const char* kFaultNames[] = {"ecc fault_state", "ecc fault_counter", "ecc fault_swap",
                             "ecc fault_parity", "ecc fault_cmd",    "arith fault_swap",
                             "arith fault_cmd"};
constexpr int kFaultBits = 7;

int fieldWords(int curve) { return curve == 3 ? 9 : (curve == 2 ? 6 : 4); }

const char* opName(uint8_t op) {
  switch (op) {
    case kOpSign: return "SIGN";
    case kOpVerify: return "VERIFY";
    case kOpEcdh: return "ECDH";
    case kOpX25519: return "X25519";
    default: return "?";
  }
}

const char* curveName(int curve) {
  static const char* names[] = {"?", "P-256", "P-384", "P-521", "Curve25519"};
  return curve >= 1 && curve <= 4 ? names[curve] : names[0];
}

const char* errName(uint8_t e) {
  switch (e) {
    case kErrOk: return "OK";
    case kErrBadPoint: return "BAD_POINT";
    case kErrBadScalar: return "BAD_SCALAR";
    case kErrBadSignature: return "BAD_SIGNATURE";
    case kErrCheck: return "CHECK_FAILED";
    case kErrBadNonce: return "BAD_NONCE";
    default: return "other";
  }
}

struct Job {
  std::string name;
  uint8_t opcode = kOpEcdh;
  int curve = 1;
  bool slot = false;
  Words x, y, key;
  // expected
  uint8_t err = kErrOk;
  Words res;
  bool imm = true;
  // entropy source empty for the whole job
  bool ent_stall = false;
  // the scalar as the ladder takes it (X25519 clamped, the nonce of a signature)
  // and the blinding constant
  Words scalar, blind;
  // entropy words delivered first (r, Z, then c of a signature), the source's own
  // words after them, and whether a shut gate is also right
  Words ent_words;
  bool may_fail_check = false;
  // ECDSA_VERIFY: the public point and the signature
  Words qx, qy, sig_r, sig_s;
};

// d + r BLIND, without its zero words at the top
Words blindedScalar(const Job& j, uint64_t r) {
  Bn k = bnFromWords(j.scalar);
  Bn b = bnFromWords(j.blind);
  Bn rr = bnNew();
  BN_set_word(rr.get(), r);
  BN_CTX* c = BN_CTX_new();
  BN_mul(b.get(), b.get(), rr.get(), c);
  BN_add(k.get(), k.get(), b.get());
  BN_CTX_free(c);
  const int words = (BN_num_bits(k.get()) + 63) / 64;
  return wordsFromBn(k.get(), words > 0 ? words : 1);
}

// whether the words of v stood at consecutive addresses at some point of the job
bool writtenSomewhere(const std::vector<std::pair<int, uint64_t>>& writes, const Words& v) {
  std::vector<uint64_t> shadow(kMemWords, 0);
  std::vector<bool> touched(kMemWords, false);
  const int len = static_cast<int>(v.size());
  for (const auto& w : writes) {
    shadow[w.first] = w.second;
    touched[w.first] = true;
    for (int k = 0; k < len; ++k) {
      if (v[k] != w.second) continue;
      const int base = w.first - k;
      if (base < 0 || base + len > kMemWords) continue;
      bool same = true;
      for (int i = 0; i < len && same; ++i) same = touched[base + i] && shadow[base + i] == v[i];
      if (same) return true;
    }
  }
  return false;
}

// one cycle of the ports that must not depend on operand values
struct Event {
  uint32_t offset;
  uint64_t cmd;
  uint64_t cmd2;
  uint64_t ports;
  bool operator==(const Event& o) const {
    return offset == o.offset && cmd == o.cmd && cmd2 == o.cmd2 && ports == o.ports;
  }
};

std::string describe(const Event* e) {
  if (!e) return "nothing";
  char buf[300];
  int n = snprintf(buf, sizeof buf, "cycle %u", e->offset);
  if (e->cmd >> 63)
    n += snprintf(buf + n, sizeof buf - n, " cmd unit %d op %d m %d a %d b %d n %d d %d sel %02llx yone %llu imm %llu",
                  static_cast<int>((e->cmd >> 56) & 7), static_cast<int>((e->cmd >> 52) & 15),
                  static_cast<int>((e->cmd >> 44) & 127), static_cast<int>((e->cmd >> 33) & 2047),
                  static_cast<int>((e->cmd >> 22) & 2047), static_cast<int>((e->cmd >> 11) & 2047),
                  static_cast<int>(e->cmd & 2047), static_cast<unsigned long long>(e->cmd2 >> 8),
                  static_cast<unsigned long long>((e->cmd2 >> 4) & 3),
                  static_cast<unsigned long long>(e->cmd2 & 1));
  if (e->ports >> 63)
    n += snprintf(buf + n, sizeof buf - n, " load mm %d sel %02x quad %d", static_cast<int>((e->ports >> 62) & 1),
                  static_cast<int>((e->ports >> 56) & 31), static_cast<int>((e->ports >> 52) & 15));
  if ((e->ports >> 40) & 1)
    n += snprintf(buf + n, sizeof buf - n, " mem %s %d", ((e->ports >> 39) & 1) ? "write" : "read",
                  static_cast<int>((e->ports >> 24) & 2047));
  if ((e->ports >> 4) & 3) n += snprintf(buf + n, sizeof buf - n, " result stream %d", static_cast<int>((e->ports >> 4) & 3));
  if (e->ports & 1) snprintf(buf + n, sizeof buf - n, " entropy pop");
  return buf;
}

struct Outcome {
  bool finished = false;
  long cycles = 0;
  uint8_t err = 0;
  uint8_t gate = 0;
  uint8_t gate_n = 0;
  Words res;
  Words ent_mem;
  std::vector<uint64_t> ent;
  uint32_t faults = 0;
  std::vector<long> marks;
  // first cycle at which the sequencer's program counter held each word, or -1
  std::vector<long> pc_first;
  // products issued: cycle, multiplier and the registers that capture contexts A and B
  std::vector<std::array<long, 4>> products;
  std::vector<std::pair<int, uint64_t>> writes;
  // a hash of every quad of the result streams, with its cycle
  std::vector<std::pair<uint32_t, uint64_t>> quads;
};

class Bench {
 public:
  explicit Bench(VerilatedContext* ctx, unsigned seed)
      : ctx_(ctx), top_(new Vtb_ecc{ctx}), ent_rng_(seed * 7919u + 1u) {}
  ~Bench() { top_->final(); }

  void tick() {
    top_->clk = 0;
    top_->eval();
    sample();
    ctx_->timeInc(1);
    top_->clk = 1;
    top_->eval();
    ctx_->timeInc(1);
    ++cycle_;
    if (ent_advance_) {
      top_->ent_data = nextEntropy();
      ent_advance_ = false;
    }
  }

  void reset() {
    top_->rst_n = 0;
    top_->alarm = 0;
    top_->start = 0;
    top_->zeroize = 0;
    top_->bd_we = 0;
    top_->bd_clear = 0;
    top_->bd_bank = 0;
    top_->active_bank = 0;
    top_->ent_valid = 1;
    top_->ent_data = ent_rng_();
    top_->key_inline = 1;
    for (int i = 0; i < 8; ++i) tick();
    top_->rst_n = 1;
    tick();
    long waited = 0;
    while (top_->ecc_zeroize_busy || top_->arith_zeroize_busy) {
      tick();
      if (++waited > kZeroizeBound) fail("zeroize_busy stays high after reset");
    }
  }

  // the bank clear between jobs, and words above the layout set to noise
  void clearBank(std::mt19937_64& rng) {
    top_->bd_bank = bank_;
    top_->bd_clear = 1;
    tick();
    top_->bd_clear = 0;
    for (int a = kLayLast + 1; a < kMemWords; a += 97) writeWord(a, noise ? rng() : 0);
  }
  bool noise = true;

  void writeWord(int addr, uint64_t value) {
    top_->bd_bank = bank_;
    top_->bd_we = 1;
    top_->bd_addr = addr;
    top_->bd_wdata = value;
    tick();
    top_->bd_we = 0;
  }

  void writeVec(int addr, const Words& w) {
    for (size_t i = 0; i < w.size(); ++i) writeWord(addr + static_cast<int>(i), w[i]);
  }

  Words readVec(int addr, int count) {
    Words out;
    top_->bd_bank = bank_;
    for (int i = 0; i < count; ++i) {
      top_->bd_addr = addr + i;
      top_->eval();
      out.push_back(top_->bd_rdata);
    }
    return out;
  }

  void forceEntropy(const Words& w) {
    ent_forced_.assign(w.begin(), w.end());
    if (!ent_forced_.empty()) top_->ent_data = nextEntropy();
  }

  void setSlotKey(const Words& d) {
    for (int i = 0; i < 18; ++i) top_->key_slot_d[i] = 0;
    for (size_t i = 0; i < d.size() && i < 9; ++i) {
      top_->key_slot_d[2 * i] = static_cast<uint32_t>(d[i]);
      top_->key_slot_d[2 * i + 1] = static_cast<uint32_t>(d[i] >> 32);
    }
  }

  // alarm_at > 0 raises the alarm and zeroize that many cycles after the start
  Outcome run(uint8_t opcode, int curve, long limit, std::vector<Event>* trace, long alarm_at = 0, int tail = 8) {
    Outcome o;
    top_->opcode = opcode;
    top_->curve = curve;
    ent_log_.clear();
    faults_ = 0;
    marks_.clear();
    pc_first_.assign(1 << 10, -1);
    products_.clear();
    writes_.clear();
    quads_.clear();
    trace_ = trace;
    top_->start = 1;
    start_cycle_ = cycle_;
    running_ = true;
    tick();
    top_->start = 0;
    top_->eval();
    while (!top_->done) {
      if (alarm_at > 0 && static_cast<long>(cycle_ - start_cycle_) == alarm_at) {
        running_ = false;
        trace_ = nullptr;
        return o;
      }
      if (static_cast<long>(cycle_ - start_cycle_) > limit) {
        running_ = false;
        trace_ = nullptr;
        o.cycles = static_cast<long>(cycle_ - start_cycle_);
        return o;
      }
      tick();
    }
    o.finished = true;
    o.cycles = static_cast<long>(cycle_ - start_cycle_);
    o.err = top_->err;
    o.gate = top_->gate;
    o.gate_n = top_->gate_n;
    tick();
    running_ = false;
    trace_ = nullptr;
    // a few quiet cycles catch late commands and faults
    for (int i = 0; i < tail; ++i) {
      if (top_->cmd_valid) late_commands_++;
      tick();
    }
    o.faults = faults_;
    o.ent = ent_log_;
    o.marks = marks_;
    o.pc_first = pc_first_;
    o.products = products_;
    o.writes = writes_;
    o.quads = quads_;
    return o;
  }

  // zeroize held as the fault monitor holds it; returns the busy cycles, or -1
  long zeroize(bool with_alarm, std::string& problem) {
    top_->zeroize = 1;
    if (with_alarm) top_->alarm = 1;
    long n = 0;
    bool seen_busy = false;
    bool held_out = false;
    bool fault_in_reset = false;
    while (true) {
      tick();
      ++n;
      if (top_->faults && !fault_in_reset) {
        fault_in_reset = true;
        problem += " a fault flag is high while zeroize is held;";
      }
      if (top_->ecc_zeroize_busy) seen_busy = true;
      if (n == kZeroizeHoldMin && !seen_busy) problem = "zeroize_busy not high by the second cycle of zeroize";
      if (n >= kZeroizeHoldMin && !top_->ecc_zeroize_busy) break;
      if (n > kZeroizeBound) {
        held_out = true;
        break;
      }
    }
    top_->zeroize = 0;
    tick();
    // the data registers must read zero once zeroize has fallen
    if (!(top_->zero_flags_named & 1)) {
      problem += " no zero flag of the file is named (ECC_FRF_ZERO);";
    } else if (!top_->frf_zero) {
      problem += " a data register of the file is not zero after zeroize;";
    }
    if (!(top_->zero_flags_named & 2)) {
      problem += " no zero flag of the sequencer is named (ECC_SEQ_ZERO);";
    } else if (!top_->seq_zero) {
      problem += " a data register of the sequencer is not zero after zeroize;";
    }
    if (held_out) {
      // how long the busy output stays up once zeroize falls, for the report
      long after = 0;
      while (top_->ecc_zeroize_busy && after <= kZeroizeBound) {
        tick();
        ++after;
      }
      problem += " zeroize_busy still high " + std::to_string(kZeroizeBound) + " cycles into a held zeroize; " +
                (top_->ecc_zeroize_busy ? std::string("still high ") + std::to_string(after) + " cycles after it fell"
                                        : "falls " + std::to_string(after + 1) + " cycles after it fell");
      n = -1;
    }
    for (long w = 0; top_->arith_zeroize_busy; ++w) {
      if (w > kZeroizeBound) {
        problem += " the arithmetic unit's zeroize_busy stays high after zeroize fell";
        n = -1;
        break;
      }
      tick();
    }
    if (with_alarm) {
      // the alarm ends with a reset of the engine
      top_->rst_n = 0;
      top_->alarm = 0;
      for (int i = 0; i < 4; ++i) {
        tick();
        if (top_->faults && !fault_in_reset) {
          fault_in_reset = true;
          problem += " a fault flag is high during reset;";
        }
      }
      top_->rst_n = 1;
      tick();
      long waited = 0;
      while (top_->ecc_zeroize_busy || top_->arith_zeroize_busy) {
        tick();
        if (++waited > kZeroizeBound) {
          problem += " zeroize_busy stays high after the reset";
          return -1;
        }
      }
    }
    return n;
  }

  Vtb_ecc* top() { return top_.get(); }
  // the bank of the backdoor, and the bank of the arithmetic port
  void useBank(int bank) { bank_ = bank; }
  void activeBank(int bank) { top_->active_bank = bank; }
  void seedEntropy(uint64_t s) {
    ent_rng_.seed(s);
    top_->ent_data = ent_rng_();
  }
  long lateCommands() const { return late_commands_; }
  long idleCommands() const { return idle_commands_; }

  [[noreturn]] void fail(const char* what) {
    fprintf(stderr, "FATAL: %s at cycle %llu\n", what, static_cast<unsigned long long>(cycle_));
    exit(1);
  }

 private:
  uint64_t nextEntropy() {
    if (ent_forced_.empty()) return ent_rng_();
    const uint64_t w = ent_forced_.front();
    ent_forced_.pop_front();
    return w;
  }

  void sample() {
    if (top_->ent_pop && top_->ent_valid) {
      ent_log_.push_back(top_->ent_data);
      ent_advance_ = true;
    }
    if (!running_) {
      if (top_->rst_n && !top_->alarm && top_->cmd_valid) idle_commands_++;
      return;
    }
    faults_ |= top_->faults;
    if (top_->mem_en && top_->mem_we && !top_->key_mem_active) writes_.push_back({top_->mem_addr, top_->mem_wdata});
    const uint32_t offset = static_cast<uint32_t>(cycle_ - start_cycle_);
    if (top_->step_mark) marks_.push_back(offset);
    if (pc_first_[top_->seq_pc] < 0) pc_first_[top_->seq_pc] = offset;
    if (top_->cmd_valid && top_->cmd_unit <= 1 && top_->cmd_op == kMmMul)
      products_.push_back({static_cast<long>(offset), top_->cmd_unit, top_->cmd_d, top_->cmd_b});
    for (int mm = 0; mm < 2; ++mm) {
      if (!((top_->fr_res_valid >> mm) & 1)) continue;
      uint64_t h = 1469598103934665603ULL + mm;
      for (int i = 0; i < 8; ++i) {
        h ^= top_->fr_res_data[8 * mm + i];
        h *= 1099511628211ULL;
      }
      const uint32_t tag = offset | (static_cast<uint32_t>(mm) << 31) |
                           (static_cast<uint32_t>((top_->fr_res_ctx >> mm) & 1) << 30) |
                           (static_cast<uint32_t>((top_->fr_res_quad >> (4 * mm)) & 15) << 26);
      quads_.push_back({tag, h});
    }
    if (!trace_) return;
    Event e{};
    e.offset = offset;
    if (top_->cmd_valid) {
      const bool key = top_->cmd_unit == 5;
      e.cmd = (1ULL << 63) | (static_cast<uint64_t>(top_->cmd_unit) << 56) |
              (static_cast<uint64_t>(top_->cmd_op) << 52) | (static_cast<uint64_t>(top_->cmd_m) << 44) |
              (static_cast<uint64_t>(top_->cmd_a) << 33) | (static_cast<uint64_t>(top_->cmd_b) << 22) |
              (static_cast<uint64_t>(top_->cmd_n) << 11) | top_->cmd_d;
      e.cmd2 = (static_cast<uint64_t>(top_->cmd_sel) << 8) | (static_cast<uint64_t>(top_->cmd_yone) << 4) |
               (key ? 0 : top_->cmd_imm);
    }
    if (top_->fr_load_valid) {
      e.ports |= (1ULL << 63) | (static_cast<uint64_t>(top_->fr_load_mm) << 62) |
                 (static_cast<uint64_t>(top_->fr_load_sel) << 56) |
                 (static_cast<uint64_t>(top_->fr_load_quad) << 52);
    }
    // the key unit's writes follow the key source, not the schedule
    if (top_->mem_en && !top_->key_mem_active) {
      e.ports |= (1ULL << 40) | (static_cast<uint64_t>(top_->mem_we) << 39) |
                 (static_cast<uint64_t>(top_->mem_addr) << 24);
    }
    e.ports |= static_cast<uint64_t>(top_->fr_res_valid) << 4;
    e.ports |= top_->ent_pop ? 1 : 0;
    if (e.cmd || e.cmd2 || e.ports) trace_->push_back(e);
  }

  VerilatedContext* ctx_;
  std::unique_ptr<Vtb_ecc> top_;
  std::mt19937_64 ent_rng_;
  uint64_t cycle_ = 0;
  uint64_t start_cycle_ = 0;
  bool running_ = false;
  bool ent_advance_ = false;
  std::deque<uint64_t> ent_forced_;
  std::vector<uint64_t> ent_log_;
  uint32_t faults_ = 0;
  std::vector<long> marks_;
  std::vector<long> pc_first_ = std::vector<long>(1 << 10, -1);
  std::vector<std::array<long, 4>> products_;
  std::vector<std::pair<int, uint64_t>> writes_;
  std::vector<std::pair<uint32_t, uint64_t>> quads_;
  std::vector<Event>* trace_ = nullptr;
  long late_commands_ = 0;
  long idle_commands_ = 0;
  int bank_ = 0;
};

struct Failure {
  std::string job;
  std::string what;
};

class Checker {
 public:
  void expect(bool ok, const Job& j, const std::string& what) {
    ++checks_;
    if (!ok) {
      failures_.push_back({j.name, what});
      printf("FAIL %s: %s\n", j.name.c_str(), what.c_str());
      // a mutant run sets RPK_FIRST_FAIL: its verdict is known at the first failure
      if (getenv("RPK_FIRST_FAIL")) {
        fflush(stdout);
        std::_Exit(1);
      }
    }
  }
  long checks() const { return checks_; }
  const std::vector<Failure>& failures() const { return failures_; }

 private:
  long checks_ = 0;
  std::vector<Failure> failures_;
};

std::string fmt(const char* f, long a, long b = 0) {
  char buf[200];
  snprintf(buf, sizeof buf, f, a, b);
  return buf;
}

struct Reference {
  std::vector<Event> trace;
  long cycles = 0;
  std::string job;
};

// the expected code and r, s of a signature, from the entropy words the bench delivered
void signExpect(Job& j, const std::vector<uint64_t>& ent, BN_CTX* c) {
  NistCurve k = nistCurve(j.curve, c);
  const int m = k.m;
  Words cw(m + 1, 0);
  for (int i = 0; i <= m; ++i)
    if (m + 1 + i < static_cast<int>(ent.size())) cw[i] = ent[m + 1 + i];
  Bn d = bnFromWords(j.key);
  Bn f = bnFromWords(j.x);
  Bn kn = nonceFromWords(k, cw, c);
  j.scalar = wordsFromBn(kn.get(), m);
  j.blind = wordsFromBn(k.n.get(), m);
  j.res.clear();
  if (BN_is_zero(d.get()) || BN_cmp(d.get(), k.n.get()) >= 0) {
    j.err = kErrBadScalar;
  } else {
    Bn e = digestE(k, f.get(), c);
    Bn r = nonceR(k, kn.get(), c);
    Bn s = formulaS(k, d.get(), e.get(), kn.get(), r.get(), c);
    if (BN_is_zero(r.get()) || BN_is_zero(s.get())) {
      j.err = kErrBadNonce;
    } else {
      Bn ro, so;
      if (!opensslSign(k, d.get(), f.get(), kn.get(), ro, so, c) || BN_cmp(ro.get(), r.get()) != 0 ||
          BN_cmp(so.get(), s.get()) != 0) {
        fprintf(stderr, "OpenSSL and the formula disagree on %s\n", j.name.c_str());
        exit(2);
      }
      j.err = kErrOk;
      j.res = wordsFromBn(ro.get(), m);
      const Words sw = wordsFromBn(so.get(), m);
      j.res.insert(j.res.end(), sw.begin(), sw.end());
    }
  }
  EC_GROUP_free(k.group);
}

// OpenSSL's verdict on the signature that the engine wrote
bool signVerifies(const Job& j, const Words& res, BN_CTX* c) {
  NistCurve k = nistCurve(j.curve, c);
  const int m = k.m;
  Bn r = bnFromWords(Words(res.begin(), res.begin() + m));
  Bn s = bnFromWords(Words(res.begin() + m, res.end()));
  Bn d = bnFromWords(j.key);
  Bn f = bnFromWords(j.x);
  const bool ok = opensslVerify(k, d.get(), f.get(), r.get(), s.get(), c) == 1;
  EC_GROUP_free(k.group);
  return ok;
}

// microcode words whose first cycle in each job is printed (+pcs=a,b,...), for the phase figures
std::vector<int> phase_pcs;

struct Runner {
  Bench& bench;
  Checker& check;
  std::mt19937_64& rng;
  long limit;
  BN_CTX* bn;
  std::map<std::pair<int, int>, Reference> refs;
  std::map<std::pair<int, int>, std::vector<long>> steps;
  std::map<std::pair<int, int>, long> first_mark, last_mark, mark_count;
  // the products of the middle ladder step, from its mark
  std::map<std::pair<int, int>, std::vector<std::array<long, 4>>> schedule;

  Outcome last;

  Words readResult(const Job& j, int m) {
    Words res = bench.readVec(kLayRes, m);
    if (j.opcode == kOpSign) {
      const Words s = bench.readVec(kLayResS, m);
      res.insert(res.end(), s.begin(), s.end());
    }
    return res;
  }

  void runJob(const Job& j) {
    bench.useBank(0);
    bench.activeBank(0);
    load(j);
    exec(j, 8);
  }

  // inputs into the backdoor's bank
  void load(const Job& j) {
    bench.clearBank(rng);
    if (j.opcode == kOpEcdh) {
      bench.writeVec(kLayIn0, j.x);
      bench.writeVec(kLayIn0 + kLayY, j.y);
    } else {
      bench.writeVec(kLayIn0, j.x);
    }
    if (j.opcode == kOpVerify) {
      bench.writeVec(kLayIn1, j.qx);
      bench.writeVec(kLayIn1 + kLayY, j.qy);
      bench.writeVec(kLayIn2, j.sig_r);
      bench.writeVec(kLayIn2 + kLayY, j.sig_s);
    }
    if (!j.slot) bench.writeVec(kLayKey, j.key);
  }

  // the job on the active bank, checked through the backdoor's bank; tail 0
  // returns in the cycle after done, in which the next job can start; the
  // expected words of a signature follow from the entropy that it took
  void exec(Job j, int tail) {
    const int m = fieldWords(j.curve);
    bench.top()->key_inline = j.slot ? 0 : 1;
    bench.top()->ent_valid = j.ent_stall ? 0 : 1;
    bench.setSlotKey(j.slot ? j.key : Words{});
    bench.forceEntropy(j.ent_words);

    const auto key = std::make_pair(static_cast<int>(j.opcode), j.curve);
    auto found = refs.find(key);
    const bool first = found == refs.end();
    std::vector<Event> trace;
    Outcome& o = last;
    o = bench.run(j.opcode, j.curve, limit, &trace, 0, tail);
    Vtb_ecc* t = bench.top();
    t->ent_valid = 1;

    if (j.opcode == kOpSign && o.finished) signExpect(j, o.ent, bn);

    printf("%-34s %-10s %6s %8ld cycles  err %-12s gate %02x\n", j.name.c_str(), curveName(j.curve),
           j.slot ? "slot" : "inline", o.cycles, o.finished ? errName(o.err) : "-", o.gate);
    for (int pc : phase_pcs)
      if (pc >= 0 && pc < static_cast<int>(o.pc_first.size()))
        printf("  first cycle at word %d: %ld\n", pc, o.pc_first[pc]);
    fflush(stdout);
    check.expect(o.finished, j, fmt("no done within %ld cycles", limit));
    if (!o.finished) {
      // a hung job leaves the bench out of step, so the watchdog ends the run
      printf("\nthe cycle watchdog ended the run: %ld checks, %zu failures\n", check.checks(),
             check.failures().size());
      std::exit(1);
    }

    char buf[300];
    if (j.ent_stall) {
      const auto& r = refs.find(key);
      if (r != refs.end()) {
        snprintf(buf, sizeof buf, "%ld cycles, %ld in %s", o.cycles, r->second.cycles, r->second.job.c_str());
        check.expect(o.cycles == r->second.cycles, j, buf);
      }
      snprintf(buf, sizeof buf, "%ld entropy words taken from an empty source", static_cast<long>(o.ent.size()));
      check.expect(o.ent.empty(), j, buf);
      snprintf(buf, sizeof buf, "gate_n %02x is not the complement of gate %02x", o.gate_n, o.gate);
      check.expect(static_cast<uint8_t>(~o.gate) == o.gate_n, j, buf);
      if (o.gate == kGateOpen) {
        const Words res = readResult(j, m);
        check.expect(j.err == kErrOk && res == j.res, j, "gate open on zero entropy with RES " + hexWords(res));
      } else {
        check.expect(o.gate == kGateShut, j, "gate neither open nor shut");
      }
      for (int b = 0; b < kFaultBits; ++b)
        check.expect(!((o.faults >> b) & 1), j, std::string(kFaultNames[b]) + " raised");
      return;
    }

    // code and gate
    snprintf(buf, sizeof buf, "err %02x (%s), expected %02x (%s)", o.err, errName(o.err), j.err,
             errName(j.err));
    // a zero Z can also fail the point group of a signature, whose code comes
    // ahead of CHECK_FAILED
    const bool allowed_check =
        j.may_fail_check && (o.err == kErrCheck || (j.opcode == kOpSign && o.err == kErrBadNonce));
    check.expect(o.err == j.err || allowed_check, j, buf);
    const uint8_t want_gate = j.err == kErrOk && !allowed_check ? kGateOpen : kGateShut;
    snprintf(buf, sizeof buf, "gate %02x, expected %02x", o.gate, want_gate);
    check.expect(o.gate == want_gate, j, buf);
    snprintf(buf, sizeof buf, "gate_n %02x is not the complement of gate %02x", o.gate_n, o.gate);
    check.expect(static_cast<uint8_t>(~o.gate) == o.gate_n, j, buf);

    // result
    if (j.opcode == kOpVerify) {
      const Words res = bench.readVec(kLayRes, 32);
      check.expect(res == Words(32, 0), j, "verify wrote into RES: " + hexWords(res));
    } else if (j.err == kErrOk && !allowed_check) {
      const Words res = readResult(j, m);
      check.expect(res == j.res, j, "RES " + hexWords(res) + ", expected " + hexWords(j.res));
      if (j.opcode == kOpSign)
        check.expect(signVerifies(j, res, bn), j, "OpenSSL rejects the signature " + hexWords(res));
    }

    // faults
    for (int b = 0; b < kFaultBits; ++b)
      check.expect(!((o.faults >> b) & 1), j, std::string(kFaultNames[b]) + " raised");

    // key unit, unused by ECDSA_VERIFY
    const int want_keys = j.opcode == kOpVerify ? 0 : 1;
    snprintf(buf, sizeof buf, "KEY_PUB issued %d times, KEY_SEC %d times, other key operations %d",
             t->key_pub_count, t->key_sec_count, t->key_other_count);
    check.expect(t->key_pub_count == want_keys && t->key_sec_count == want_keys && t->key_other_count == 0, j,
                 buf);
    if (j.opcode != kOpVerify) {
      check.expect(!t->key_order_error, j, "KEY_SEC before KEY_PUB or repeated");
      check.expect(!t->key_busy_error, j, "key command issued while the key unit was busy");
      snprintf(buf, sizeof buf, "KEY_SEC cmd_d %d, expected %d", t->key_sec_d, kLayKey);
      check.expect(t->key_sec_d == kLayKey, j, buf);
      snprintf(buf, sizeof buf, "KEY_SEC cmd_imm %d, expected %d", t->key_sec_imm, j.imm ? 1 : 0);
      check.expect(t->key_sec_imm == (j.imm ? 1 : 0), j, buf);
    }

    // entropy: one blinding word and m words of Z in ENT, then for a signature
    // the m + 1 words of the nonce at ENT + 16
    const bool sign = j.opcode == kOpSign;
    const int want_ent = sign ? 2 * m + 2 : (j.opcode == kOpVerify ? 0 : 1 + m);
    snprintf(buf, sizeof buf, "%ld entropy words taken, expected %ld", static_cast<long>(o.ent.size()),
             static_cast<long>(want_ent));
    check.expect(static_cast<int>(o.ent.size()) == want_ent, j, buf);
    if (want_ent > 0 && static_cast<int>(o.ent.size()) == want_ent) {
      Words ent_mem = bench.readVec(kLayEnt, 1 + m);
      if (sign) {
        const Words c = bench.readVec(kLayEntC, 1 + m);
        ent_mem.insert(ent_mem.end(), c.begin(), c.end());
      }
      check.expect(ent_mem == Words(o.ent.begin(), o.ent.end()), j,
                   "ENT holds " + hexWords(ent_mem) + ", delivered " +
                       hexWords(Words(o.ent.begin(), o.ent.end())));
    }

    // the ladder's scalar is the blinded one, and a rejected point never gets the secret
    if (!o.ent.empty()) {
      const Words kb = blindedScalar(j, o.ent[0]);
      const bool seen = writtenSomewhere(o.writes, kb);
      if (j.err == kErrOk && !allowed_check)
        check.expect(seen, j, "blinded scalar d + r BLIND (" + hexWords(kb) + ") never written to the operand memory");
      if (j.err == kErrBadPoint && !j.slot)
        check.expect(!seen, j, "the inline scalar was blinded although the point was rejected");
    }

    // writes stay inside the layout that the bank clear covers
    snprintf(buf, sizeof buf, "%d writes above word %d", t->high_writes, kLayLast);
    check.expect(t->high_writes == 0, j, buf);

    // schedule equal to the first job of this opcode and curve
    if (first) {
      refs[key] = Reference{std::move(trace), o.cycles, j.name};
    } else {
      const Reference& r = found->second;
      snprintf(buf, sizeof buf, "%ld cycles, %ld in %s", o.cycles, r.cycles, r.job.c_str());
      check.expect(o.cycles == r.cycles, j, buf);
      size_t i = 0;
      while (i < trace.size() && i < r.trace.size() && trace[i] == r.trace[i]) ++i;
      if (i < trace.size() || i < r.trace.size()) {
        const Event* a = i < trace.size() ? &trace[i] : nullptr;
        const Event* b = i < r.trace.size() ? &r.trace[i] : nullptr;
        check.expect(false, j,
                     "port trace differs from " + r.job + " at event " + std::to_string(i) + ": " + describe(a) +
                         ", reference " + describe(b));
      } else {
        check.expect(true, j, "port trace");
      }
    }
    for (size_t i = 1; i < o.marks.size(); ++i) steps[key].push_back(o.marks[i] - o.marks[i - 1]);
    if (!o.marks.empty()) {
      first_mark[key] = o.marks.front();
      last_mark[key] = o.marks.back();
      mark_count[key] = static_cast<long>(o.marks.size());
    }
    if (o.marks.size() > 2 && !schedule.count(key)) {
      const size_t mid = o.marks.size() / 2;
      std::vector<std::array<long, 4>>& s = schedule[key];
      for (const auto& p : o.products)
        if (p[0] >= o.marks[mid] && p[0] < o.marks[mid + 1]) s.push_back({p[0] - o.marks[mid], p[1], p[2], p[3]});
    }
  }
};

// ECDH jobs --------------------------------------------------------------

Job ecdhJob(const std::string& name, const NistCurve& k, const BIGNUM* x, const BIGNUM* y,
            const BIGNUM* d, bool slot, BN_CTX* c) {
  Job j;
  j.name = name;
  j.opcode = kOpEcdh;
  j.curve = k.curve;
  j.slot = slot;
  const int m = k.m;
  j.x = wordsFromBn(x, m);
  j.y = wordsFromBn(y, m);
  j.key = wordsFromBn(d, m);
  j.scalar = j.key;
  j.blind = wordsFromBn(k.n.get(), m);
  // checks in the specification's order
  const bool point_ok = BN_cmp(x, k.p.get()) < 0 && BN_cmp(y, k.p.get()) < 0 && onCurve(k, x, y, c);
  const bool scalar_ok = !BN_is_zero(d) && BN_cmp(d, k.n.get()) < 0;
  j.imm = point_ok;
  if (!point_ok) {
    j.err = kErrBadPoint;
  } else if (!scalar_ok) {
    j.err = kErrBadScalar;
  } else {
    Bn rx;
    if (!ecdhX(k, x, y, d, rx, c)) {
      fprintf(stderr, "reference refused %s\n", name.c_str());
      exit(2);
    }
    j.res = wordsFromBn(rx.get(), m);
  }
  return j;
}

Words randomWords(std::mt19937_64& rng, int m) {
  Words w(m);
  for (auto& v : w) v = rng();
  return w;
}

// 1 .. n - 1 from the bench's own generator, so that a seed repeats a run
Bn randomScalar(const NistCurve& k, std::mt19937_64& rng, BN_CTX* c) {
  Bn d = bnNew();
  do {
    Bn w = bnFromWords(randomWords(rng, k.m + 1));
    BN_mod(d.get(), w.get(), k.n.get(), c);
  } while (BN_is_zero(d.get()));
  return d;
}

void randomPoint(const NistCurve& k, Bn& x, Bn& y, std::mt19937_64& rng, BN_CTX* c) {
  Bn s = randomScalar(k, rng, c);
  EC_POINT* r = EC_POINT_new(k.group);
  EC_POINT_mul(k.group, r, s.get(), nullptr, nullptr, c);
  x = bnNew();
  y = bnNew();
  EC_POINT_get_affine_coordinates(k.group, r, x.get(), y.get(), c);
  EC_POINT_free(r);
}

// a point with the smallest x of the curve, so that x + p still fits the field words
void smallXPoint(const NistCurve& k, Bn& x, Bn& y, BN_CTX* c) {
  x = bnNew();
  y = bnNew();
  for (unsigned long v = 0;; ++v) {
    BN_set_word(x.get(), v);
    Bn rhs = bnNew();
    BN_mod_sqr(rhs.get(), x.get(), k.p.get(), c);
    BN_mod_add(rhs.get(), rhs.get(), k.a.get(), k.p.get(), c);
    BN_mod_mul(rhs.get(), rhs.get(), x.get(), k.p.get(), c);
    BN_mod_add(rhs.get(), rhs.get(), k.b.get(), k.p.get(), c);
    ERR_set_mark();
    BIGNUM* r = BN_mod_sqrt(nullptr, rhs.get(), k.p.get(), c);
    ERR_pop_to_mark();
    if (r) {
      BN_copy(y.get(), r);
      BN_free(r);
      if (onCurve(k, x.get(), y.get(), c)) return;
    }
  }
}

bool fitsWords(const BIGNUM* v, int m) { return BN_num_bits(v) <= 64 * m; }

std::vector<Job> ecdhJobs(const NistCurve& k, int randoms, bool directed, std::mt19937_64& rng, BN_CTX* c) {
  std::vector<Job> jobs;
  const std::string tag = std::string(curveName(k.curve)) + " ";
  for (int i = 0; i < randoms; ++i) {
    Bn x, y;
    randomPoint(k, x, y, rng, c);
    Bn d = randomScalar(k, rng, c);
    jobs.push_back(ecdhJob(tag + "random " + std::to_string(i), k, x.get(), y.get(), d.get(), i % 2 == 1, c));
  }
  if (!directed) return jobs;

  Bn x, y;
  randomPoint(k, x, y, rng, c);
  Bn d = randomScalar(k, rng, c);

  // scalars at the edges of the range
  Bn one = bnWord(1);
  Bn nm1 = bnDup(k.n.get());
  BN_sub_word(nm1.get(), 1);
  Bn zero = bnWord(0);
  jobs.push_back(ecdhJob(tag + "scalar 1", k, x.get(), y.get(), one.get(), false, c));
  jobs.push_back(ecdhJob(tag + "scalar n-1", k, x.get(), y.get(), nm1.get(), true, c));
  jobs.push_back(ecdhJob(tag + "scalar 0", k, x.get(), y.get(), zero.get(), false, c));
  jobs.push_back(ecdhJob(tag + "scalar n", k, x.get(), y.get(), k.n.get(), false, c));
  jobs.push_back(ecdhJob(tag + "scalar 0 slot", k, x.get(), y.get(), zero.get(), true, c));
  Bn top = bnNew();
  BN_set_bit(top.get(), 64 * k.m);
  BN_sub_word(top.get(), 1);
  jobs.push_back(ecdhJob(tag + "scalar all ones", k, x.get(), y.get(), top.get(), false, c));

  // points off the curve or out of range
  Bn y1 = bnDup(y.get());
  BN_add_word(y1.get(), 1);
  if (BN_cmp(y1.get(), k.p.get()) >= 0) BN_sub(y1.get(), y1.get(), k.p.get());
  jobs.push_back(ecdhJob(tag + "off curve", k, x.get(), y1.get(), d.get(), false, c));
  jobs.push_back(ecdhJob(tag + "off curve slot", k, x.get(), y1.get(), d.get(), true, c));
  jobs.push_back(ecdhJob(tag + "point (0,0)", k, zero.get(), zero.get(), d.get(), false, c));
  jobs.push_back(ecdhJob(tag + "x = p", k, k.p.get(), y.get(), d.get(), false, c));
  jobs.push_back(ecdhJob(tag + "y = p", k, x.get(), k.p.get(), d.get(), false, c));
  // a point on the curve moved up by p, which a reduction would accept
  Bn sx, sy;
  smallXPoint(k, sx, sy, c);
  Bn xp = bnNew();
  BN_add(xp.get(), sx.get(), k.p.get());
  if (fitsWords(xp.get(), k.m))
    jobs.push_back(ecdhJob(tag + "x + p of a point", k, xp.get(), sy.get(), d.get(), false, c));
  Bn yp = bnNew();
  BN_add(yp.get(), y.get(), k.p.get());
  if (fitsWords(yp.get(), k.m))
    jobs.push_back(ecdhJob(tag + "y + p of a point", k, x.get(), yp.get(), d.get(), false, c));
  // both checks fail: BAD_POINT ranks first
  jobs.push_back(ecdhJob(tag + "off curve and scalar 0", k, x.get(), y1.get(), zero.get(), false, c));
  return jobs;
}

// ECDSA_SIGN jobs --------------------------------------------------------

// the digest field of e: e itself, or e moved up by 7 bits into the 66-byte field
Bn fieldOfE(const NistCurve& k, const BIGNUM* e) {
  Bn f = bnDup(e);
  if (k.curve == 3) BN_lshift(f.get(), e, 7);
  return f;
}

Job signJob(const std::string& name, const NistCurve& k, const BIGNUM* f, const BIGNUM* d, bool slot) {
  Job j;
  j.name = name;
  j.opcode = kOpSign;
  j.curve = k.curve;
  j.slot = slot;
  j.x = wordsFromBn(f, k.m);
  j.key = wordsFromBn(d, k.m);
  j.imm = true;
  return j;
}

Bn randomField(const NistCurve& k, std::mt19937_64& rng) {
  const int bits = 8 * fieldBytes(k.curve);
  Bn f = bnFromWords(randomWords(rng, (bits + 63) / 64));
  BN_mask_bits(f.get(), bits);
  return f;
}

std::vector<Job> signJobs(const NistCurve& k, int randoms, bool directed, std::mt19937_64& rng, BN_CTX* c) {
  std::vector<Job> jobs;
  const std::string tag = std::string(curveName(k.curve)) + " sign ";
  for (int i = 0; i < randoms; ++i) {
    Bn f = randomField(k, rng);
    Bn d = randomScalar(k, rng, c);
    jobs.push_back(signJob(tag + "random " + std::to_string(i), k, f.get(), d.get(), i % 2 == 1));
  }
  if (!directed) return jobs;

  Bn f = randomField(k, rng);
  Bn d = randomScalar(k, rng, c);
  Bn one = bnWord(1);
  Bn zero = bnWord(0);
  Bn nm1 = bnDup(k.n.get());
  BN_sub_word(nm1.get(), 1);

  // key range
  jobs.push_back(signJob(tag + "d = 1", k, f.get(), one.get(), false));
  jobs.push_back(signJob(tag + "d = n-1", k, f.get(), nm1.get(), true));
  jobs.push_back(signJob(tag + "d = 0", k, f.get(), zero.get(), false));
  jobs.push_back(signJob(tag + "d = n", k, f.get(), k.n.get(), false));
  jobs.push_back(signJob(tag + "d = 0 slot", k, f.get(), zero.get(), true));

  // digests at and above n, all ones, and zero
  Bn fn = fieldOfE(k, k.n.get());
  jobs.push_back(signJob(tag + "e = n", k, fn.get(), d.get(), false));
  Bn ones = bnNew();
  BN_set_bit(ones.get(), 8 * fieldBytes(k.curve));
  BN_sub_word(ones.get(), 1);
  jobs.push_back(signJob(tag + "digest all ones", k, ones.get(), d.get(), true));
  jobs.push_back(signJob(tag + "digest 0", k, zero.get(), d.get(), false));

  // nonces at the ends of the range, and c with every bit set
  Job j = signJob(tag + "c = 0, k = 1", k, f.get(), d.get(), false);
  j.ent_words = Words(k.m + 1, 0);
  j.ent_words.resize(2 * k.m + 2, 0);
  for (int i = 0; i <= k.m; ++i) j.ent_words[i] = 0x9e3779b97f4a7c15ULL * (i + 1);
  jobs.push_back(j);
  Job jn = j;
  jn.name = tag + "c = n-2, k = n-1";
  const Words top = wordsForNonce(k, nm1.get());
  std::copy(top.begin(), top.end(), jn.ent_words.begin() + k.m + 1);
  jobs.push_back(jn);
  Job ja = j;
  ja.name = tag + "c all ones";
  std::fill(ja.ent_words.begin() + k.m + 1, ja.ent_words.end(), ~uint64_t{0});
  jobs.push_back(ja);
  Job jw = j;
  jw.name = tag + "c = n-1 wraps to k = 1";
  const Words wrap = wordsFromBn(nm1.get(), k.m + 1);
  std::copy(wrap.begin(), wrap.end(), jw.ent_words.begin() + k.m + 1);
  jobs.push_back(jw);
  Job jd = j;
  jd.name = tag + "c = 2(n-1) wraps to k = 1";
  Bn twice = bnDup(nm1.get());
  BN_lshift1(twice.get(), twice.get());
  const Words wrap2 = wordsFromBn(twice.get(), k.m + 1);
  std::copy(wrap2.begin(), wrap2.end(), jd.ent_words.begin() + k.m + 1);
  jobs.push_back(jd);

  // s = 0: a chosen nonce and e = -r d mod n
  Bn kn = randomScalar(k, rng, c);
  Bn r = nonceR(k, kn.get(), c);
  Bn e = bnNew();
  BN_mod_mul(e.get(), r.get(), d.get(), k.n.get(), c);
  BN_mod_sub(e.get(), k.n.get(), e.get(), k.n.get(), c);
  Bn fe = fieldOfE(k, e.get());
  Job z = signJob(tag + "s = 0", k, fe.get(), d.get(), false);
  z.ent_words = j.ent_words;
  const Words kw = wordsForNonce(k, kn.get());
  std::copy(kw.begin(), kw.end(), z.ent_words.begin() + k.m + 1);
  jobs.push_back(z);
  return jobs;
}

// ECDSA_VERIFY jobs ------------------------------------------------------

Job verifyJob(const std::string& name, const NistCurve& k, const BIGNUM* f, const BIGNUM* qx, const BIGNUM* qy,
              const BIGNUM* r, const BIGNUM* s, BN_CTX* c) {
  Job j;
  j.name = name;
  j.opcode = kOpVerify;
  j.curve = k.curve;
  const int m = k.m;
  j.x = wordsFromBn(f, m);
  j.qx = wordsFromBn(qx, m);
  j.qy = wordsFromBn(qy, m);
  j.sig_r = wordsFromBn(r, m);
  j.sig_s = wordsFromBn(s, m);
  const bool point_ok = BN_cmp(qx, k.p.get()) < 0 && BN_cmp(qy, k.p.get()) < 0 && onCurve(k, qx, qy, c);
  auto in_range = [&](const BIGNUM* v) { return !BN_is_zero(v) && BN_cmp(v, k.n.get()) < 0; };
  if (!point_ok) {
    j.err = kErrBadPoint;
  } else if (!in_range(r) || !in_range(s)) {
    j.err = kErrBadSignature;
  } else {
    int v = opensslVerifyQ(k, qx, qy, f, r, s);
    // OpenSSL reports an error rather than a mismatch when R is the point at infinity
    if (v < 0 && verifyAtInfinity(k, qx, qy, f, r, s, c)) v = 0;
    if (v < 0) {
      fprintf(stderr, "OpenSSL could not verify %s\n", name.c_str());
      exit(2);
    }
    j.err = v == 1 ? kErrOk : kErrBadSignature;
  }
  return j;
}

std::vector<Job> verifyJobs(const NistCurve& k, int randoms, bool directed, std::mt19937_64& rng, BN_CTX* c) {
  std::vector<Job> jobs;
  const std::string tag = std::string(curveName(k.curve)) + " verify ";
  auto pubOf = [&](const BIGNUM* d, Bn& qx, Bn& qy) {
    EC_POINT* q = EC_POINT_new(k.group);
    EC_POINT_mul(k.group, q, d, nullptr, nullptr, c);
    qx = bnNew();
    qy = bnNew();
    EC_POINT_get_affine_coordinates(k.group, q, qx.get(), qy.get(), c);
    EC_POINT_free(q);
  };
  // signatures made by OpenSSL with its own nonces
  for (int i = 0; i < randoms; ++i) {
    Bn f = randomField(k, rng);
    Bn d = randomScalar(k, rng, c);
    Bn qx, qy, r, s;
    pubOf(d.get(), qx, qy);
    opensslSignRandom(k, d.get(), f.get(), r, s, c);
    jobs.push_back(verifyJob(tag + "random " + std::to_string(i), k, f.get(), qx.get(), qy.get(), r.get(),
                             s.get(), c));
  }
  if (!directed) return jobs;

  Bn f = randomField(k, rng);
  Bn d = randomScalar(k, rng, c);
  Bn qx, qy, r, s;
  pubOf(d.get(), qx, qy);
  opensslSignRandom(k, d.get(), f.get(), r, s, c);
  Bn zero = bnWord(0);

  // a changed digest, r or s
  Bn f1 = bnDup(f.get());
  BN_add_word(f1.get(), 1 << 7);
  jobs.push_back(verifyJob(tag + "other digest", k, f1.get(), qx.get(), qy.get(), r.get(), s.get(), c));
  Bn r1 = bnDup(r.get());
  BN_add_word(r1.get(), 1);
  if (BN_cmp(r1.get(), k.n.get()) >= 0) BN_one(r1.get());
  jobs.push_back(verifyJob(tag + "r + 1", k, f.get(), qx.get(), qy.get(), r1.get(), s.get(), c));
  Bn s1 = bnDup(s.get());
  BN_add_word(s1.get(), 1);
  if (BN_cmp(s1.get(), k.n.get()) >= 0) BN_one(s1.get());
  jobs.push_back(verifyJob(tag + "s + 1", k, f.get(), qx.get(), qy.get(), r.get(), s1.get(), c));
  // n - s is the other valid s of the same signature
  Bn sn = bnNew();
  BN_sub(sn.get(), k.n.get(), s.get());
  jobs.push_back(verifyJob(tag + "n - s", k, f.get(), qx.get(), qy.get(), r.get(), sn.get(), c));

  // r and s out of range
  jobs.push_back(verifyJob(tag + "r = 0", k, f.get(), qx.get(), qy.get(), zero.get(), s.get(), c));
  jobs.push_back(verifyJob(tag + "s = 0", k, f.get(), qx.get(), qy.get(), r.get(), zero.get(), c));
  jobs.push_back(verifyJob(tag + "r = n", k, f.get(), qx.get(), qy.get(), k.n.get(), s.get(), c));
  jobs.push_back(verifyJob(tag + "s = n", k, f.get(), qx.get(), qy.get(), r.get(), k.n.get(), c));

  // Q off the curve or out of range, and both checks failing
  Bn qy1 = bnDup(qy.get());
  BN_add_word(qy1.get(), 1);
  if (BN_cmp(qy1.get(), k.p.get()) >= 0) BN_sub(qy1.get(), qy1.get(), k.p.get());
  jobs.push_back(verifyJob(tag + "Q off curve", k, f.get(), qx.get(), qy1.get(), r.get(), s.get(), c));
  jobs.push_back(verifyJob(tag + "Q x = p", k, f.get(), k.p.get(), qy.get(), r.get(), s.get(), c));
  jobs.push_back(verifyJob(tag + "Q (0,0)", k, f.get(), zero.get(), zero.get(), r.get(), s.get(), c));
  jobs.push_back(verifyJob(tag + "Q off curve and r = 0", k, f.get(), qx.get(), qy1.get(), zero.get(), s.get(), c));

  // digest at and above n
  Bn ones = bnNew();
  BN_set_bit(ones.get(), 8 * fieldBytes(k.curve));
  BN_sub_word(ones.get(), 1);
  Bn ro, so;
  opensslSignRandom(k, d.get(), ones.get(), ro, so, c);
  jobs.push_back(verifyJob(tag + "digest all ones", k, ones.get(), qx.get(), qy.get(), ro.get(), so.get(), c));

  // u1 G = u2 Q, so the last addition doubles: e = r d and s = k^-1 2 r d
  Bn kn = randomScalar(k, rng, c);
  Bn rk = nonceR(k, kn.get(), c);
  Bn e = bnNew();
  BN_mod_mul(e.get(), rk.get(), d.get(), k.n.get(), c);
  Bn fe = fieldOfE(k, e.get());
  Bn sk = formulaS(k, d.get(), e.get(), kn.get(), rk.get(), c);
  jobs.push_back(verifyJob(tag + "u1 G = u2 Q", k, fe.get(), qx.get(), qy.get(), rk.get(), sk.get(), c));

  // u1 G = -u2 Q, so R is the point at infinity: e = -r d, any s
  Bn en = bnNew();
  BN_mod_sub(en.get(), k.n.get(), e.get(), k.n.get(), c);
  Bn fn = fieldOfE(k, en.get());
  jobs.push_back(verifyJob(tag + "R at infinity", k, fn.get(), qx.get(), qy.get(), rk.get(), s.get(), c));
  return jobs;
}

// X25519 jobs ------------------------------------------------------------

Job x25519Job(const std::string& name, const Words& k, const Words& u, bool slot, const Curve25519& cv,
              BN_CTX* c) {
  Job j;
  j.name = name;
  j.opcode = kOpX25519;
  j.curve = 4;
  j.slot = slot;
  j.x = u;
  j.key = k;
  j.imm = true;
  j.scalar = Curve25519::clamp(k);
  j.blind = cv.blind;
  Words evp;
  const bool ok = x25519Evp(k, u, evp);
  const Words model = cv.x25519(k, u, c);
  const bool zero = model == Words(4, 0);
  if (ok == zero || (ok && evp != model)) {
    fprintf(stderr, "OpenSSL and the model disagree on %s: %s / %s\n", name.c_str(),
            ok ? hexWords(evp).c_str() : "refused", hexWords(model).c_str());
    exit(2);
  }
  if (zero) {
    j.err = kErrCheck;
  } else {
    j.res = model;
  }
  return j;
}

// u-coordinates of points of order 8, from the curve equation: l times a random
// point of the curve leaves its component in the subgroup of order 8
std::vector<Words> orderEightU(const Curve25519& cv, std::mt19937_64& rng, BN_CTX* c) {
  std::vector<Words> found;
  Bn pm1h = bnDup(cv.p.get());
  BN_sub_word(pm1h.get(), 1);
  BN_rshift1(pm1h.get(), pm1h.get());
  Bn pm2 = bnDup(cv.p.get());
  BN_sub_word(pm2.get(), 2);
  Bn a = bnWord(486662);
  for (int tries = 0; tries < 200 && found.size() < 2; ++tries) {
    Words w = randomWords(rng, 4);
    w[3] &= ~(uint64_t{1} << 63);
    Bn u = bnFromWords(w);
    BN_mod(u.get(), u.get(), cv.p.get(), c);
    // on the curve when u^3 + A u^2 + u is a square
    Bn v = bnNew(), t = bnNew();
    BN_mod_sqr(t.get(), u.get(), cv.p.get(), c);
    BN_mod_mul(v.get(), t.get(), u.get(), cv.p.get(), c);
    BN_mod_mul(t.get(), t.get(), a.get(), cv.p.get(), c);
    BN_mod_add(v.get(), v.get(), t.get(), cv.p.get(), c);
    BN_mod_add(v.get(), v.get(), u.get(), cv.p.get(), c);
    BN_mod_exp(t.get(), v.get(), pm1h.get(), cv.p.get(), c);
    if (!BN_is_one(t.get())) continue;
    Bn x2, z2;
    cv.ladder(cv.l.get(), 256, u.get(), x2, z2, c);
    if (BN_is_zero(z2.get())) continue;
    Bn zi = bnNew(), tu = bnNew();
    BN_mod_exp(zi.get(), z2.get(), pm2.get(), cv.p.get(), c);
    BN_mod_mul(tu.get(), x2.get(), zi.get(), cv.p.get(), c);
    // order 8: four times the point is (0, 0), not the neutral element
    Bn four = bnWord(4);
    Bn x4, z4;
    cv.ladder(four.get(), 3, tu.get(), x4, z4, c);
    if (BN_is_zero(z4.get()) || !BN_is_zero(x4.get())) continue;
    Words tw = wordsFromBn(tu.get(), 4);
    bool dup = false;
    for (const auto& f : found) dup = dup || f == tw;
    if (!dup) found.push_back(tw);
  }
  return found;
}

std::vector<Job> x25519Jobs(int randoms, bool directed, const Curve25519& cv, std::mt19937_64& rng,
                            BN_CTX* c) {
  std::vector<Job> jobs;
  const std::string tag = "X25519 ";
  for (int i = 0; i < randoms; ++i) {
    Words k = randomWords(rng, 4);
    Words u = randomWords(rng, 4);
    u[3] &= ~(uint64_t{1} << 63);
    jobs.push_back(x25519Job(tag + "random " + std::to_string(i), k, u, i % 2 == 1, cv, c));
  }
  if (!directed) return jobs;

  // RFC 7748, section 5.2, the two single-call vectors; the second u has bit 255 set
  struct Vec {
    const char *k, *u, *out;
  };
  const Vec vecs[] = {
      {"a546e36bf0527c9d3b16154b82465edd62144c0ac1fc5a18506a2244ba449ac4",
       "e6db6867583030db3594c1a424b15f7c726624ec26b3353b10a903a6d0ab1c4c",
       "c3da55379de9c6908e94ea4df28d084f32eccf03491c71f754b4075577a28552"},
      {"4b66e9d4d1b4673c5ad22691957d6af5c11b6421e0ea01d42ca4169e7918ba0d",
       "e5210f12786811d3f4b7959d0538ae2c31dbe7106fc03c3efc4cd549c715a493",
       "95cbde9476e8907d7aade45cb4b873f88b595a68799fa152e6f8f7647aac7957"},
      // section 5.2, the iteration with k = u = 9, after one round
      {"0900000000000000000000000000000000000000000000000000000000000000",
       "0900000000000000000000000000000000000000000000000000000000000000",
       "422c8e7a6227d7bca1350b3e2bb7279f7897b87bb6854b783c60e80311ae3079"},
  };
  for (int i = 0; i < 3; ++i) {
    Job j = x25519Job(tag + "RFC 7748 5.2 vector " + std::to_string(i + 1), wordsFromLeHex(vecs[i].k),
                      wordsFromLeHex(vecs[i].u), i == 1, cv, c);
    if (j.res != wordsFromLeHex(vecs[i].out)) {
      fprintf(stderr, "the reference does not give the RFC's output for %s\n", j.name.c_str());
      exit(2);
    }
    jobs.push_back(j);
  }

  const Words k = randomWords(rng, 4);
  // bit 255 of u is ignored
  Words u = randomWords(rng, 4);
  u[3] |= uint64_t{1} << 63;
  jobs.push_back(x25519Job(tag + "u bit 255 set", k, u, false, cv, c));
  // u at or above p is reduced: p + 9 acts as 9, 2^255 - 1 as 18
  Words p9 = wordsFromBn(cv.p.get(), 4);
  p9[0] += 9;
  jobs.push_back(x25519Job(tag + "u = p + 9", k, p9, false, cv, c));
  Words top(4, ~uint64_t{0});
  top[3] >>= 1;
  jobs.push_back(x25519Job(tag + "u = 2^255 - 1", k, top, true, cv, c));

  // low-order u: 0, 1, p - 1, p, p + 1 and the two of order 8
  Words lo0(4, 0);
  Words lo1(4, 0);
  lo1[0] = 1;
  Words pw = wordsFromBn(cv.p.get(), 4);
  Words pm1 = pw;
  pm1[0] -= 1;
  Words pp1 = pw;
  pp1[0] += 1;
  jobs.push_back(x25519Job(tag + "low order u = 0", k, lo0, false, cv, c));
  jobs.push_back(x25519Job(tag + "low order u = 1", k, lo1, true, cv, c));
  jobs.push_back(x25519Job(tag + "low order u = p - 1", k, pm1, false, cv, c));
  jobs.push_back(x25519Job(tag + "low order u = p", k, pw, false, cv, c));
  jobs.push_back(x25519Job(tag + "low order u = p + 1", k, pp1, false, cv, c));
  const std::vector<Words> eight = orderEightU(cv, rng, c);
  if (eight.size() != 2) {
    fprintf(stderr, "found %zu u-coordinates of order 8, expected 2\n", eight.size());
    exit(2);
  }
  for (size_t i = 0; i < eight.size(); ++i)
    jobs.push_back(x25519Job(tag + "order 8 u " + std::to_string(i + 1), k, eight[i], i == 1, cv, c));
  // scalar 0 and all ones, both clamped to valid scalars
  jobs.push_back(x25519Job(tag + "scalar 0", Words(4, 0), u, false, cv, c));
  jobs.push_back(x25519Job(tag + "scalar all ones", Words(4, ~uint64_t{0}), u, true, cv, c));
  return jobs;
}

// T_SEQ of the ECC opcodes from the specification's table; -1 where it gives none
std::map<std::pair<int, int>, long> specTSeq(const std::string& path, std::string& problem) {
  std::map<std::pair<int, int>, long> out;
  FILE* f = fopen(path.c_str(), "r");
  if (!f) {
    problem = "cannot read " + path;
    return out;
  }
  char line[512];
  bool in_table = false;
  while (fgets(line, sizeof line, f)) {
    const std::string l(line);
    if (l.find("Opcode") == 0 && l.find("P-256") != std::string::npos &&
        l.find("Curve25519") != std::string::npos) {
      in_table = true;
      continue;
    }
    if (!in_table) continue;
    int op = 0;
    if (l.find("ECDH ") == 0) op = kOpEcdh;
    if (l.find("X25519 ") == 0) op = kOpX25519;
    if (l.find("ECDSA_SIGN ") == 0) op = kOpSign;
    if (l.find("ECDSA_VERIFY ") == 0) op = kOpVerify;
    if (l.find("=====") == 0 && !out.empty()) break;
    if (!op) continue;
    std::vector<std::string> cols;
    std::string cur;
    for (char ch : l.substr(l.find(' '))) {
      if (ch == ' ' || ch == '\n') {
        if (!cur.empty()) cols.push_back(cur);
        cur.clear();
      } else if (ch != ',') {
        cur += ch;
      }
    }
    for (int c = 0; c < 4 && c < static_cast<int>(cols.size()); ++c) {
      char* end = nullptr;
      const long v = strtol(cols[c].c_str(), &end, 10);
      out[{op, c + 1}] = (end && *end == 0 && !cols[c].empty()) ? v : -1;
    }
  }
  fclose(f);
  if (out.empty()) problem = "no ECC rows in the T_SEQ table of " + path;
  return out;
}

// the jobs that only the long run takes, to keep test-ecc short; P-384 and
// P-521 take a few cases in the short run because their jobs are long
bool shortSkips(const std::string& name, int curve) {
  auto has = [&](const char* s) { return name.find(s) != std::string::npos; };
  switch (curve) {
    case 1: return has("all ones") || has("y = p");
    case 2: return !(has("random 0") || has("off curve slot"));
    case 3: return !(has("random 0") || has("x + p"));
    default:
      return has("2^255 - 1") || (name.size() >= 5 && name.compare(name.size() - 5, 5, "u = p") == 0) ||
             has("u = p + 1") || has("all ones") || has("order 8 u 2");
  }
}

}  // namespace

int main(int argc, char** argv) {
  auto ctx = std::make_unique<VerilatedContext>();
  ctx->commandArgs(argc, argv);
  unsigned seed = 1;
  int randoms = -1;
  bool directed = true;
  bool long_run = false;
  bool no_noise = false;
  std::string curves = "1234";
  // d ECDH, x X25519, s ECDSA_SIGN, v ECDSA_VERIFY
  std::string opcodes = "dx";
  long limit = 3000000;
  bool steps = false;
  bool zeroize_checks = true;
  long alarm_at = 0;
  std::string spec = "doc/interface.rst";
  for (int i = 1; i < argc; ++i) {
    if (!strncmp(argv[i], "+seed=", 6)) seed = static_cast<unsigned>(atoi(argv[i] + 6));
    if (!strncmp(argv[i], "+randoms=", 9)) randoms = atoi(argv[i] + 9);
    if (!strncmp(argv[i], "+curves=", 8)) curves = argv[i] + 8;
    if (!strncmp(argv[i], "+opcodes=", 9)) opcodes = argv[i] + 9;
    if (!strncmp(argv[i], "+limit=", 7)) limit = atol(argv[i] + 7);
    if (!strncmp(argv[i], "+alarm=", 7)) alarm_at = atol(argv[i] + 7);
    if (!strncmp(argv[i], "+spec=", 6)) spec = argv[i] + 6;
    if (!strcmp(argv[i], "+nodirected")) directed = false;
    if (!strcmp(argv[i], "+long")) long_run = true;
    if (!strcmp(argv[i], "+nonoise")) no_noise = true;
    if (!strcmp(argv[i], "+steps")) steps = true;
    if (!strcmp(argv[i], "+nozeroize")) zeroize_checks = false;
    if (!strncmp(argv[i], "+pcs=", 5))
      for (const char* at = argv[i] + 5; *at;) {
        char* end = nullptr;
        const long pc = strtol(at, &end, 0);
        if (end == at) break;
        phase_pcs.push_back(static_cast<int>(pc));
        at = *end == ',' ? end + 1 : end;
      }
  }
  printf("seed %u\n", seed);
  std::mt19937_64 rng(seed);
  BN_CTX* bn = BN_CTX_new();
  // OpenSSL's own random numbers follow the seed too
  {
    unsigned char s[32];
    for (auto& b : s) b = static_cast<unsigned char>(rng());
    RAND_seed(s, sizeof s);
  }

  std::vector<Job> jobs;
  Curve25519 cv;
  for (char ch : curves) {
    const int curve = ch - '0';
    const bool want_ecdh = opcodes.find('d') != std::string::npos;
    const bool want_sign = opcodes.find('s') != std::string::npos;
    // the long fields get one random job and the s = 0 or R at infinity case outside long runs
    const bool full = directed && (curve == 1 || long_run);
    const int ecdsa_randoms = randoms >= 0 ? randoms : (full ? 2 : 1);
    if (curve >= 1 && curve <= 3 && want_sign) {
      NistCurve k = nistCurve(curve, bn);
      auto v = signJobs(k, ecdsa_randoms, full, rng, bn);
      if (directed && !full) {
        auto d = signJobs(k, 0, true, rng, bn);
        for (auto& j : d)
          if (j.name.find("s = 0") != std::string::npos) v.push_back(j);
      }
      jobs.insert(jobs.end(), v.begin(), v.end());
      EC_GROUP_free(k.group);
    }
    if (curve >= 1 && curve <= 3 && opcodes.find('v') != std::string::npos) {
      NistCurve k = nistCurve(curve, bn);
      auto v = verifyJobs(k, ecdsa_randoms, full, rng, bn);
      if (directed && !full) {
        auto d = verifyJobs(k, 0, true, rng, bn);
        for (auto& j : d)
          if (j.name.find("R at infinity") != std::string::npos) v.push_back(j);
      }
      jobs.insert(jobs.end(), v.begin(), v.end());
      EC_GROUP_free(k.group);
    }
    if (curve >= 1 && curve <= 3 && want_ecdh) {
      NistCurve k = nistCurve(curve, bn);
      const int count = randoms >= 0 ? randoms : (curve == 1 ? 2 : 1);
      for (auto& j : ecdhJobs(k, count, directed, rng, bn))
        if (long_run || !shortSkips(j.name, curve)) jobs.push_back(j);
      EC_GROUP_free(k.group);
    } else if (curve == 4 && opcodes.find('x') != std::string::npos) {
      for (auto& j : x25519Jobs(randoms >= 0 ? randoms : 2, directed, cv, rng, bn))
        if (long_run || !shortSkips(j.name, curve)) jobs.push_back(j);
    }
  }

  Bench bench(ctx.get(), seed);
  bench.reset();
  bench.noise = !no_noise;
  Checker check;
  Runner runner{bench, check, rng, limit, bn};

  // each job takes its own entropy stream, so it can be run again
  auto entropySeed = [&](size_t index) { return seed * 1000003ULL + index * 7919ULL + 17ULL; };
  // ECDSA_VERIFY runs its ladders with Z = 1, so it has no randomized products
  std::map<std::pair<int, int>, std::pair<size_t, Outcome>> kept;
  for (size_t i = 0; i < jobs.size(); ++i) {
    bench.seedEntropy(entropySeed(i));
    runner.runJob(jobs[i]);
    const auto key = std::make_pair(static_cast<int>(jobs[i].opcode), jobs[i].curve);
    if (jobs[i].err == kErrOk && jobs[i].opcode != kOpVerify && jobs[i].ent_words.empty() && !kept.count(key))
      kept[key] = {i, runner.last};
  }

  // an empty entropy source: same schedule, and no result leaves without its check
  if (directed) {
    std::map<std::pair<int, int>, bool> done_curves;
    for (const Job& j : jobs) {
      const auto key = std::make_pair(static_cast<int>(j.opcode), j.curve);
      if (j.err != kErrOk || done_curves[key]) continue;
      if (!long_run && j.curve != 1) continue;
      if (j.opcode == kOpVerify) continue;
      done_curves[key] = true;
      Job s = j;
      s.name = j.name + " entropy empty";
      s.ent_stall = true;
      runner.runJob(s);
    }
  }

  // entropy at its edges: r and Z all ones (Z above p), Z = p (zero modulo p,
  // where a shut gate is also right), and r = 0 with Z = 1
  if (directed) {
    std::map<std::pair<int, int>, bool> done_curves;
    for (const Job& j : jobs) {
      const auto key = std::make_pair(static_cast<int>(j.opcode), j.curve);
      if (j.err != kErrOk || j.opcode == kOpVerify || done_curves[key]) continue;
      if (!long_run && j.curve != 1 && j.curve != 4) continue;
      done_curves[key] = true;
      const int m = fieldWords(j.curve);
      Job e = j;
      e.name = j.name + " r, Z all ones";
      e.ent_words = Words(1 + m, ~uint64_t{0});
      runner.runJob(e);
      e.name = j.name + " Z = p";
      e.ent_words = Words{0x0123456789abcdefULL};
      if (j.curve == 4) {
        for (uint64_t w : wordsFromBn(cv.p.get(), 4)) e.ent_words.push_back(w);
      } else {
        NistCurve k = nistCurve(j.curve, bn);
        for (uint64_t w : wordsFromBn(k.p.get(), m)) e.ent_words.push_back(w);
        EC_GROUP_free(k.group);
      }
      e.may_fail_check = true;
      runner.runJob(e);
      if (long_run) {
        e.name = j.name + " r = 0, Z = 1";
        e.ent_words = Words(1 + m, 0);
        e.ent_words[1] = 1;
        e.may_fail_check = false;
        runner.runJob(e);
      }
    }
  }

  // the same job twice with the same entropy gives the same result streams, and
  // with other entropy the ladder's products differ, because Z randomizes them
  if (directed) {
    for (const auto& kv : kept) {
      if (!long_run && (kv.first.second == 2 || kv.first.second == 3)) continue;
      const Job& j = jobs[kv.second.first];
      const Outcome& first = kv.second.second;
      Job a = j;
      a.name = j.name + " same entropy";
      bench.seedEntropy(entropySeed(kv.second.first));
      runner.runJob(a);
      const Outcome again = runner.last;
      a.name = j.name + " other entropy";
      bench.seedEntropy(entropySeed(kv.second.first) ^ 0x5555aaaa5555aaaaULL);
      runner.runJob(a);
      const Outcome other = runner.last;
      check.expect(first.ent == again.ent, a, "the entropy source repeated other words");
      const long from = first.marks.empty() ? 0 : first.marks.front();
      const long to = first.marks.empty() ? 0 : first.marks.back();
      // inside the ladder every quad must repeat; outside it a product of a
      // context that the job did not load may carry the previous job's data,
      // which is printed but not failed
      check.expect(first.quads.size() == again.quads.size(), a, "result streams of different length under the same entropy");
      for (size_t i = 0; i < first.quads.size() && i < again.quads.size(); ++i) {
        if (first.quads[i] == again.quads[i]) continue;
        const long at = first.quads[i].first & 0x3ffffff;
        const std::string where = "quad " + std::to_string(i) + " (cycle " + std::to_string(at) + ", multiplier " +
                                  std::to_string(first.quads[i].first >> 31) + ", context " +
                                  (((first.quads[i].first >> 30) & 1) ? "B" : "A") + ", quad " +
                                  std::to_string((first.quads[i].first >> 26) & 15) + ")";
        if (at >= from && at <= to) {
          check.expect(false, a, "ladder result stream differs between two runs with the same entropy at " + where);
          break;
        }
        printf("  note: result stream differs outside the ladder under the same entropy at %s\n", where.c_str());
      }
      // R0 starts as the neutral element, which Z does not randomize, and stays
      // there over the leading zero bits of the blinded scalar; the second half
      // of the ladder is past them
      const long middle = first.marks.empty() ? 0 : first.marks[first.marks.size() / 2];
      long window = 0, same = 0, whole = 0, whole_same = 0;
      for (size_t i = 0; i < first.quads.size() && i < other.quads.size(); ++i) {
        const long at = first.quads[i].first & 0x3ffffff;
        if (at < from || at > to) continue;
        const bool equal = first.quads[i].second == other.quads[i].second;
        ++whole;
        whole_same += equal;
        if (at < middle) continue;
        ++window;
        same += equal;
      }
      // the last step in which a quarter of the quads repeat under other entropy
      long last_constant_step = -1;
      {
        std::vector<long> per_total(first.marks.size(), 0), per_same(first.marks.size(), 0);
        size_t step = 0;
        for (size_t i = 0; i < first.quads.size() && i < other.quads.size(); ++i) {
          const long at = first.quads[i].first & 0x3ffffff;
          if (at < from || at > to) continue;
          while (step + 1 < first.marks.size() && at >= first.marks[step + 1]) ++step;
          per_total[step]++;
          per_same[step] += first.quads[i].second == other.quads[i].second;
        }
        for (size_t k = 0; k < per_total.size(); ++k)
          if (per_total[k] > 0 && per_same[k] * 4 >= per_total[k]) last_constant_step = static_cast<long>(k);
      }
      printf("  ladder result quads equal under other entropy: %ld of %ld, in its second half %ld of %ld, "
             "last step with a quarter equal %ld of %zu\n",
             whole_same, whole, same, window, last_constant_step, first.marks.size());
      check.expect(window > 0, a, "no result quads inside the ladder");
      check.expect(same * 100 <= window, a,
                   fmt("%ld of %ld result quads of the ladder's second half equal under other entropy", same,
                       window));
    }
  }

  // back to back: the next job starts in the cycle after done, on the other bank
  if (directed) {
    auto firstValid = [&](int curve, size_t skip) {
      for (size_t i = 0; i < jobs.size(); ++i)
        if (jobs[i].curve == curve && jobs[i].err == kErrOk && i != skip) return i;
      return jobs.size();
    };
    std::vector<std::pair<size_t, size_t>> pairs;
    for (int a : {1, 2, 3, 4}) {
      if (!long_run && a != 1) continue;
      const int b = a == 4 ? 1 : 4;
      const size_t ia = firstValid(a, jobs.size());
      const size_t ib = firstValid(b, ia);
      if (ia < jobs.size() && ib < jobs.size()) pairs.push_back({ia, ib});
    }
    // a signature then a verify on P-256
    auto firstOf = [&](uint8_t opcode) {
      for (size_t i = 0; i < jobs.size(); ++i)
        if (jobs[i].opcode == opcode && jobs[i].curve == 1 && jobs[i].err == kErrOk) return i;
      return jobs.size();
    };
    const size_t is = firstOf(kOpSign);
    const size_t iv = firstOf(kOpVerify);
    if (is < jobs.size() && iv < jobs.size()) pairs.push_back({is, iv});
    for (const auto& pr : pairs) {
      Job first = jobs[pr.first];
      Job second = jobs[pr.second];
      first.name += " then at once";
      second.name += " at once after";
      bench.useBank(1);
      runner.load(second);
      bench.useBank(0);
      runner.load(first);
      bench.activeBank(0);
      runner.exec(first, 0);
      bench.activeBank(1);
      bench.useBank(1);
      runner.exec(second, 8);
      bench.useBank(0);
      bench.activeBank(0);
    }
  }

  // zeroize after the jobs, then a job must still run
  if (zeroize_checks && !jobs.empty()) {
    Job z;
    z.name = "zeroize";
    std::string problem;
    const long n = bench.zeroize(false, problem);
    check.expect(problem.empty(), z, problem);
    printf("zeroize held %ld cycles\n", n);
    runner.runJob(jobs.front());
    if (alarm_at > 0) {
      // an alarm in the middle of a job, then a reset and a job
      const Job& j = jobs.front();
      Job a;
      a.name = "alarm at cycle " + std::to_string(alarm_at);
      bench.clearBank(rng);
      bench.run(j.opcode, j.curve, limit, nullptr, alarm_at);
      problem.clear();
      const long za = bench.zeroize(true, problem);
      check.expect(problem.empty(), a, problem);
      printf("alarm zeroize held %ld cycles\n", za);
      runner.runJob(j);
    }
  }

  Job late;
  late.name = "after the jobs";
  check.expect(bench.lateCommands() == 0, late,
               fmt("%ld commands issued after done", bench.lateCommands()));
  check.expect(bench.idleCommands() == 0, late,
               fmt("%ld commands issued while no job ran", bench.idleCommands()));

  // cycles per opcode and curve, against the specification's table
  std::string problem;
  const auto table = specTSeq(spec, problem);
  Job tseq;
  tseq.name = "T_SEQ";
  check.expect(problem.empty(), tseq, problem);
  printf("\nT_SEQ (start to done)         measured  specified\n");
  for (const auto& kv : runner.refs) {
    const auto it = table.find(kv.first);
    const long want = it == table.end() ? -1 : it->second;
    printf("  %-7s %-10s          %8ld  %9s\n", opName(static_cast<uint8_t>(kv.first.first)),
           curveName(kv.first.second), kv.second.cycles, want < 0 ? "none" : std::to_string(want).c_str());
    tseq.name = std::string("T_SEQ ") + opName(static_cast<uint8_t>(kv.first.first)) + " " +
                curveName(kv.first.second);
    if (want < 0)
      check.expect(false, tseq, "the specification gives no T_SEQ");
    else
      check.expect(kv.second.cycles == want, tseq, fmt("measured %ld, specified %ld", kv.second.cycles, want));
  }
  if (steps) {
    printf("\nladder step, cycles between consecutive step marks\n");
    bool any = false;
    for (const auto& kv : runner.steps) {
      if (kv.second.empty()) continue;
      any = true;
      std::map<long, long> hist;
      for (long s : kv.second) hist[s]++;
      printf("  %-7s %-10s", opName(static_cast<uint8_t>(kv.first.first)), curveName(kv.first.second));
      for (const auto& h : hist) printf("  %ld cycles x %ld", h.first, h.second);
      printf(", %ld marks from cycle %ld to %ld\n", runner.mark_count[kv.first], runner.first_mark[kv.first],
             runner.last_mark[kv.first]);
    }
    printf("\nproducts of the middle ladder step: cycle from its mark, multiplier, registers of contexts A and B\n");
    for (const auto& kv : runner.schedule) {
      printf("  %-7s %-10s", opName(static_cast<uint8_t>(kv.first.first)), curveName(kv.first.second));
      for (const auto& p : kv.second) printf(" %ld:MM%ld(%ld,%ld)", p[0], p[1], p[2], p[3]);
      printf("\n");
    }
    if (!any) {
      Job s;
      s.name = "ladder step";
      check.expect(false, s, "no step marks seen (build with ECC_STEP_MARK naming the sequencer's signal)");
    }
  }

  printf("\n%ld checks, %zu failures\n", check.checks(), check.failures().size());
  BN_CTX_free(bn);
  return check.failures().empty() ? 0 : 1;
}
