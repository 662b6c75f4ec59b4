#include <cstring>
#include <functional>
#include <map>

#include "Vtb_val.h"
#include "modarith_util.h"
#include "verilated.h"

// validator programs of RSA_PRIVATE_CRT and DH_MODEXP on the arithmetic
// complex, with a key store that only counts (inline keys): error code,
// poison, dummy substitution and the exact schedule length per class; the
// ecc opcodes pass in one cycle without a command

enum { OP_CRT = 0x02, OP_DH = 0x03, OP_SIGN = 0x10, OP_VERIFY = 0x11, OP_ECDH = 0x12, OP_X25519 = 0x13 };
enum { KEY_PUB = 0, KEY_SEC = 1 };
enum {
  ERR_OK = 0x00,
  ERR_BAD_MODULUS = 0x08,
  ERR_BAD_OPERAND = 0x09,
  ERR_BAD_EXPONENT = 0x0a
};
enum { UNIT_KEY = 5 };

// job layout of the private operations
enum {
  LAY_MSG = 0,
  LAY_N = 64,
  LAY_E = 128,
  LAY_P = 192,
  LAY_Q = 256,
  LAY_DP = 320,
  LAY_DQ = 384,
  LAY_QINV = 448,
  LAY_AM = 512,
  LAY_BM = 576
};

static long t_key(long w) { return w + 6; }
static long probe(long m) { return m + 6; }
static long cmp(long m) { return 2 * m + 6; }
static long sub(long m) { return 3 * m + 6; }
static long sel(long m) { return 3 * m + 6; }
static long lconst(long m) { return m + 6; }

// the T_VAL formulas of the interface specification
static long t_val_crt(long l) {
  long m = 8 * l, h = 4 * l;
  return (t_key(8 * l + 1) + 1) + (probe(m) + 1) + (cmp(m) + 1) + (probe(2) + 1) +
         (t_key(36 * l) + 1) + (lconst(m) + 1) + 5 * (sel(h) + 1) + 2 * (sel(m) + 1) +
         2 * (probe(h) + 1) + 2 * ((probe(h) + 1) + (sub(h) + 1) + (probe(h) + 1)) +
         (probe(h) + 1) + (cmp(h) + 1) + 2 * ((probe(m) + 1) + (cmp(m) + 1)) + 1;
}

static long t_val_dh(long l) {
  long m = 8 * l;
  return (t_key(8 * l + 1) + 1) + 2 * (probe(m) + 1) + (sub(m) + 1) + (probe(m) + 1) +
         (t_key(36 * l) + 1) + (lconst(m) + 1) + 3 * (sel(m) + 1) + (probe(m) + 1) +
         (sub(m) + 1) + (probe(m) + 1) + 2 * ((probe(m) + 1) + (cmp(m) + 1)) + 1;
}

struct Tb {
  VerilatedContext* ctx;
  Vtb_val* top;
  std::mt19937_64 rng;
  std::vector<uint64_t> mem;
  uint64_t rd_data[2] = {0, 0};
  bool rd_valid[2] = {false, false};
  long cycle = 0;
  Score score;
  long key_due = -1;
  int cls = 1;
  int sec_imm = -1;
  long faults = 0;
  long bad_units = 0;
  long commands = 0;
  long mem_writes = 0;

  Tb(VerilatedContext* c, uint64_t seed)
      : ctx(c), top(new Vtb_val(c)), rng(seed), mem(2048, 0), score("validator") {
    for (auto& w : mem) w = rng();
    top->clk = 0;
    top->rst_n = 0;
    top->start = 0;
    top->key_done = 0;
    for (int i = 0; i < 4; i++) step();
    top->rst_n = 1;
    step();
  }

  ~Tb() {
    top->final();
    delete top;
  }

  void step() {
    top->mem_rdata = rd_valid[1] ? rd_data[1] : rng();
    top->key_done = (cycle == key_due);
    top->eval();
    if (top->rst_n) {
      if (top->faults) faults++;
      if (top->mem_en && top->mem_we) mem_writes++;
      if (top->cmd_valid) {
        commands++;
        if (top->cmd_unit == UNIT_KEY) {
          long w = top->cmd_op == KEY_PUB ? 8 * cls + 1 : 36 * cls;
          key_due = cycle + t_key(w);
          if (top->cmd_op == KEY_SEC) sec_imm = top->cmd_imm;
        } else if (top->cmd_unit != UNIT_LANE0) {
          bad_units++;
        }
      }
    }
    bool en = top->mem_en;
    bool we = top->mem_we;
    int addr = top->mem_addr;
    uint64_t wdata = top->mem_wdata;
    ctx->timeInc(1);
    top->clk = 1;
    top->eval();
    rd_data[1] = rd_data[0];
    rd_valid[1] = rd_valid[0];
    rd_valid[0] = en && !we;
    rd_data[0] = rd_valid[0] ? mem[addr] : 0;
    if (en && we) mem[addr] = wdata;
    ctx->timeInc(1);
    top->clk = 0;
    top->eval();
    cycle++;
  }

  void put(int addr, const Bn& v, long m) {
    std::vector<uint64_t> w = words_bn(v, m);
    for (long i = 0; i < m; i++) mem[addr + i] = w[i];
  }

  Bn get(int addr, long m) const {
    return bn_words(std::vector<uint64_t>(mem.begin() + addr, mem.begin() + addr + m));
  }
};

struct Vec {
  int at;
  long words;
  bool secret;
  Bn value;
};

struct Job {
  int op;
  int l;
  std::map<std::string, Vec> v;
  // a slot key holds e in one word, and the word above it is left from earlier jobs
  bool inline_key = true;
};

static Bn rand_bits(Tb& tb, long bits, bool odd) {
  std::vector<uint64_t> w((bits + 63) / 64);
  for (auto& x : w) x = tb.rng();
  Bn n = bn_words(w);
  BN_mask_bits(n.p, static_cast<int>(bits));
  BN_set_bit(n.p, static_cast<int>(bits - 1));
  if (odd) BN_set_bit(n.p, 0);
  return n;
}

static Bn rand_range(Tb& tb, const Bn& lo, const Bn& hi) {
  Bn span;
  BN_sub(span.p, hi.p, lo.p);
  BN_add_word(span.p, 1);
  std::vector<uint64_t> w(BN_num_bits(span.p) / 64 + 2);
  for (auto& x : w) x = tb.rng();
  Bn r = bn_words(w);
  BN_nnmod(r.p, r.p, span.p, bn_ctx());
  BN_add(r.p, r.p, lo.p);
  return r;
}

static Bn word(uint64_t x) {
  Bn b;
  BN_set_word(b.p, x);
  return b;
}

static Bn minus(const Bn& a, uint64_t k) {
  Bn r = a;
  BN_sub_word(r.p, k);
  return r;
}

// a job that passes every check
static Job valid_job(Tb& tb, int op, int l) {
  Job j;
  j.op = op;
  j.l = l;
  long m = 8 * l, h = 4 * l;
  Bn one = word(1);
  if (op == OP_CRT) {
    Bn p = rand_bits(tb, 64 * h - (tb.rng() & 1), true);
    Bn q = rand_bits(tb, 64 * h, true);
    Bn n;
    BN_mul(n.p, p.p, q.p, bn_ctx());
    j.v["N"] = {LAY_N, m, false, n};
    j.v["MSG"] = {LAY_MSG, m, false, rand_range(tb, word(0), minus(n, 1))};
    j.v["E"] = {LAY_E, 2, false, word(65537)};
    j.v["P"] = {LAY_P, h, true, p};
    j.v["Q"] = {LAY_Q, h, true, q};
    j.v["DP"] = {LAY_DP, h, true, rand_range(tb, one, minus(p, 2))};
    j.v["DQ"] = {LAY_DQ, h, true, rand_range(tb, one, minus(q, 2))};
    j.v["QINV"] = {LAY_QINV, h, true, rand_range(tb, one, minus(p, 1))};
    j.v["AM"] = {LAY_AM, m, true, rand_range(tb, one, minus(n, 1))};
    j.v["BM"] = {LAY_BM, m, true, rand_range(tb, one, minus(n, 1))};
  } else {
    Bn p = rand_bits(tb, 64 * m - (tb.rng() & 1), true);
    j.v["N"] = {LAY_N, m, false, p};
    j.v["MSG"] = {LAY_MSG, m, false, rand_range(tb, word(2), minus(p, 2))};
    j.v["E"] = {LAY_E, m, true, rand_range(tb, one, minus(p, 2))};
    j.v["AM"] = {LAY_AM, m, true, rand_range(tb, one, minus(p, 1))};
    j.v["BM"] = {LAY_BM, m, true, rand_range(tb, one, minus(p, 1))};
  }
  return j;
}

static bool full_odd(const Bn& v, long words) {
  int bits = BN_num_bits(v.p);
  return BN_is_odd(v.p) && (bits == 64 * words || bits == 64 * words - 1);
}

static bool in_range(const Bn& v, const Bn& lo, const Bn& hi) {
  return BN_cmp(v.p, lo.p) >= 0 && BN_cmp(v.p, hi.p) <= 0;
}

struct Expect {
  int err;
  bool poison;
  std::map<std::string, Bn> after;
};

// reference model of the checks, written from the specification
static Expect model(const Job& j) {
  Expect e;
  auto val = [&j](const char* k) { return j.v.at(k).value; };
  Bn n = val("N");
  Bn one = word(1);
  bool mod_ok = full_odd(n, 8 * j.l);
  bool op_ok, exp_ok = true;
  if (j.op == OP_CRT) {
    op_ok = BN_cmp(val("MSG").p, n.p) < 0;
    Bn ee = val("E");
    exp_ok = BN_is_odd(ee.p) && BN_cmp(ee.p, word(3).p) >= 0 && BN_num_bits(ee.p) <= 17;
  } else {
    op_ok = in_range(val("MSG"), word(2), minus(n, 2)) && BN_cmp(n.p, word(2).p) >= 0;
  }
  e.err = !mod_ok ? ERR_BAD_MODULUS : !op_ok ? ERR_BAD_OPERAND : !exp_ok ? ERR_BAD_EXPONENT : ERR_OK;
  for (auto& kv : j.v) e.after[kv.first] = kv.second.secret && e.err != ERR_OK ? one : kv.second.value;
  auto a = [&e](const char* k) { return e.after.at(k); };
  bool ok;
  if (j.op == OP_CRT) {
    Bn p = a("P"), q = a("Q");
    long h = 4 * j.l;
    // the upper bounds are differences that must not borrow
    auto at_most = [](const Bn& x, const Bn& top, uint64_t k) {
      Bn d;
      BN_sub(d.p, top.p, x.p);
      return !BN_is_negative(d.p) && BN_cmp(d.p, word(k).p) >= 0;
    };
    ok = full_odd(p, h) && full_odd(q, h) && !BN_is_zero(a("DP").p) && at_most(a("DP"), p, 2) &&
         !BN_is_zero(a("DQ").p) && at_most(a("DQ"), q, 2) && !BN_is_zero(a("QINV").p) &&
         at_most(a("QINV"), p, 1) && !BN_is_zero(a("AM").p) && at_most(a("AM"), n, 1) &&
         !BN_is_zero(a("BM").p) && at_most(a("BM"), n, 1);
  } else {
    Bn d;
    BN_sub(d.p, n.p, a("E").p);
    ok = !BN_is_zero(a("E").p) && !BN_is_negative(d.p) && BN_cmp(d.p, word(2).p) >= 0 &&
         !BN_is_zero(a("AM").p) && BN_cmp(a("AM").p, n.p) < 0 && !BN_is_zero(a("BM").p) &&
         BN_cmp(a("BM").p, n.p) < 0;
  }
  e.poison = !ok;
  return e;
}

static void run_job(Tb& tb, const Job& j, const std::string& name) {
  std::string tag = std::string(j.op == OP_CRT ? "CRT" : "DH") + " L=" + std::to_string(j.l) +
                    " " + name;
  for (auto& kv : j.v) {
    // every vector is stored with its zero words up to 64 words, as the fill does
    std::vector<uint64_t> w = words_bn(kv.second.value, 64);
    for (long i = 0; i < (kv.second.words <= 2 ? kv.second.words : 64); i++) tb.mem[kv.second.at + i] = w[i];
  }
  if (!j.inline_key) tb.mem[LAY_E + 1] = tb.rng() | 1;
  Expect e = model(j);
  tb.cls = j.l;
  tb.sec_imm = -1;
  long faults = tb.faults;
  long bad_units = tb.bad_units;
  tb.top->opcode = j.op;
  tb.top->job_class = j.l;
  tb.top->key_inline = j.inline_key;
  tb.top->start = 1;
  long start = tb.cycle;
  tb.step();
  tb.top->start = 0;
  long done_at = -1;
  while (done_at < 0 && tb.cycle - start < 100000) {
    tb.top->eval();
    if (tb.top->done) done_at = tb.cycle;
    tb.step();
  }
  long want = j.op == OP_CRT ? t_val_crt(j.l) : t_val_dh(j.l);
  tb.score.expect(done_at - start == want,
                  (tag + ": T_VAL " + std::to_string(done_at - start) + " expected " +
                   std::to_string(want)).c_str(), tb.cycle);
  tb.score.expect(tb.top->err == e.err, (tag + ": err " + std::to_string(tb.top->err) +
                                         " expected " + std::to_string(e.err)).c_str(), tb.cycle);
  tb.score.expect(tb.top->poison == e.poison, (tag + ": poison").c_str(), tb.cycle);
  tb.score.expect(tb.sec_imm == (e.err == ERR_OK ? 1 : 0), (tag + ": KEY_SEC cmd_imm").c_str(),
                  tb.cycle);
  tb.score.expect(tb.faults == faults, (tag + ": fault").c_str(), tb.cycle);
  tb.score.expect(tb.bad_units == bad_units, (tag + ": command outside lane 0 and the key store").c_str(),
                  tb.cycle);
  for (auto& kv : j.v) {
    Bn got = tb.get(kv.second.at, kv.second.words);
    tb.score.expect(BN_cmp(got.p, e.after[kv.first].p) == 0,
                    (tag + ": " + kv.first + " after the validator").c_str(), tb.cycle);
  }
  for (int i = 0; i < 5; i++) tb.step();
}

// an ecc job: done in the cycle after the start, OK, no poison, nothing issued or written
static void run_ecc(Tb& tb, int op, int curve) {
  std::string tag = "opcode " + std::to_string(op) + " curve " + std::to_string(curve);
  std::vector<uint64_t> before = tb.mem;
  long faults = tb.faults;
  long commands = tb.commands;
  long writes = tb.mem_writes;
  tb.top->opcode = op;
  tb.top->job_class = curve;
  tb.top->start = 1;
  long start = tb.cycle;
  tb.step();
  tb.top->start = 0;
  long done_at = -1;
  long dones = 0;
  while (tb.cycle - start < 200) {
    tb.top->eval();
    if (tb.top->done) {
      dones++;
      if (done_at < 0) {
        done_at = tb.cycle;
        tb.score.expect(tb.top->err == ERR_OK, (tag + ": err " + std::to_string(tb.top->err)).c_str(), tb.cycle);
        tb.score.expect(!tb.top->poison, (tag + ": poison").c_str(), tb.cycle);
      }
    }
    tb.step();
  }
  tb.score.expect(done_at - start == 1,
                  (tag + ": T_VAL " + std::to_string(done_at - start) + " expected 1").c_str(), tb.cycle);
  tb.score.expect(dones == 1, (tag + ": one done pulse").c_str(), tb.cycle);
  tb.score.expect(tb.commands == commands, (tag + ": no command").c_str(), tb.cycle);
  tb.score.expect(tb.mem_writes == writes && tb.mem == before, (tag + ": memory untouched").c_str(), tb.cycle);
  tb.score.expect(tb.faults == faults, (tag + ": fault").c_str(), tb.cycle);
}

int main(int argc, char** argv) {
  VerilatedContext* ctx = new VerilatedContext;
  ctx->commandArgs(argc, argv);
  Tb tb(ctx, 0x76616c6964617465ULL);
  typedef std::function<void(Job&)> Edit;

  for (int curve = 1; curve <= 3; curve++) {
    run_ecc(tb, OP_ECDH, curve);
    run_ecc(tb, OP_SIGN, curve);
    run_ecc(tb, OP_VERIFY, curve);
  }
  run_ecc(tb, OP_X25519, 4);

  for (int l = 1; l <= 8; l++) {
    long m = 8 * l;
    // an ecc job between the private ones leaves no state behind
    run_ecc(tb, l % 2 ? OP_ECDH : OP_X25519, l % 2 ? 1 + l % 3 : 4);
    std::vector<std::pair<std::string, Edit>> crt = {
        {"valid", [](Job&) {}},
        {"N even", [](Job& j) { BN_clear_bit(j.v["N"].value.p, 0); }},
        {"N short", [](Job& j) { BN_rshift(j.v["N"].value.p, j.v["N"].value.p, 2); BN_set_bit(j.v["N"].value.p, 0); }},
        {"c = N", [](Job& j) { j.v["MSG"].value = j.v["N"].value; }},
        {"c = N - 1", [](Job& j) { j.v["MSG"].value = minus(j.v["N"].value, 1); }},
        {"e even", [](Job& j) { j.v["E"].value = word(65536); }},
        {"e = 1", [](Job& j) { j.v["E"].value = word(1); }},
        {"e = 3", [](Job& j) { j.v["E"].value = word(3); }},
        {"e = 2^17 + 1", [](Job& j) { j.v["E"].value = word((1 << 17) + 1); }},
        {"e = 2^17 - 1", [](Job& j) { j.v["E"].value = word((1 << 17) - 1); }},
        {"e = 2^64 + 65537", [](Job& j) { BN_set_bit(j.v["E"].value.p, 64); }},
        {"e = 2^127 + 3", [](Job& j) { j.v["E"].value = word(3); BN_set_bit(j.v["E"].value.p, 127); }},
        {"slot key, e = 65537", [](Job& j) { j.inline_key = false; j.v["E"].words = 1; }},
        {"slot key, e = 2^17 + 1", [](Job& j) {
           j.inline_key = false;
           j.v["E"].words = 1;
           j.v["E"].value = word((1 << 17) + 1);
         }},
        {"p even", [](Job& j) { BN_clear_bit(j.v["P"].value.p, 0); }},
        {"q short", [](Job& j) { BN_rshift(j.v["Q"].value.p, j.v["Q"].value.p, 2); }},
        {"dp = 0", [](Job& j) { j.v["DP"].value = word(0); }},
        {"dp = p - 2", [](Job& j) { j.v["DP"].value = minus(j.v["P"].value, 2); }},
        {"dp = p - 1", [](Job& j) { j.v["DP"].value = minus(j.v["P"].value, 1); }},
        {"dq = q", [](Job& j) { j.v["DQ"].value = j.v["Q"].value; }},
        {"qinv = 0", [](Job& j) { j.v["QINV"].value = word(0); }},
        {"qinv = p - 1", [](Job& j) { j.v["QINV"].value = minus(j.v["P"].value, 1); }},
        {"qinv = p", [](Job& j) { j.v["QINV"].value = j.v["P"].value; }},
        {"A_M = 0", [](Job& j) { j.v["AM"].value = word(0); }},
        {"B_M = N", [](Job& j) { j.v["BM"].value = j.v["N"].value; }},
        {"B_M = N - 1", [](Job& j) { j.v["BM"].value = minus(j.v["N"].value, 1); }},
        {"c = N and dp = 0", [](Job& j) { j.v["MSG"].value = j.v["N"].value; j.v["DP"].value = word(0); }},
    };
    std::vector<std::pair<std::string, Edit>> dh = {
        {"valid", [](Job&) {}},
        {"P even", [](Job& j) { BN_clear_bit(j.v["N"].value.p, 0); }},
        {"base = 1", [](Job& j) { j.v["MSG"].value = word(1); }},
        {"base = 2", [](Job& j) { j.v["MSG"].value = word(2); }},
        {"base = P - 2", [](Job& j) { j.v["MSG"].value = minus(j.v["N"].value, 2); }},
        {"base = P - 1", [](Job& j) { j.v["MSG"].value = minus(j.v["N"].value, 1); }},
        {"base above P", [](Job& j) { j.v["MSG"].value = j.v["N"].value; BN_add_word(j.v["MSG"].value.p, 5); }},
        {"x = 0", [](Job& j) { j.v["E"].value = word(0); }},
        {"x = P - 2", [](Job& j) { j.v["E"].value = minus(j.v["N"].value, 2); }},
        {"x = P - 1", [](Job& j) { j.v["E"].value = minus(j.v["N"].value, 1); }},
        {"r_M = P", [](Job& j) { j.v["AM"].value = j.v["N"].value; }},
        {"s_M = 0", [](Job& j) { j.v["BM"].value = word(0); }},
    };
    for (auto& c : crt) {
      Job j = valid_job(tb, OP_CRT, l);
      c.second(j);
      run_job(tb, j, c.first);
    }
    for (auto& c : dh) {
      Job j = valid_job(tb, OP_DH, l);
      if (c.first == "base above P") {
        // room above P inside m words, with P still of full length
        BN_clear_bit(j.v["N"].value.p, static_cast<int>(64 * m - 1));
        BN_set_bit(j.v["N"].value.p, static_cast<int>(64 * m - 2));
      }
      c.second(j);
      run_job(tb, j, c.first);
    }
  }

  tb.score.expect(!ctx->gotError(), "assertions", tb.cycle);
  tb.score.report();
  std::printf("%s\n", tb.score.errors ? "FAILED" : "PASSED");
  return tb.score.errors ? 1 : 0;
}
