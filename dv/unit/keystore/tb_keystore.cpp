// Unit tests of the key store against the model in ks_model.h.
#include <array>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <memory>
#include <random>
#include <vector>

#include "Vrpk_keystore.h"
#include "Vrpk_keystore___024root.h"
#include "ks_model.h"
#include "verilated.h"

namespace {

using ks::Vec;

constexpr int kZeroizeBound = 2100;
constexpr int kSlotZeroizeBound = 2612;
constexpr int kYield = 512;
constexpr int kSlotWords = 512;
constexpr int kOffN = 160;
constexpr int kOffE = 224;
constexpr int kOffAm = 256;
constexpr int kScratch = 896;

// the (72,64) check columns, rebuilt from the code's definition
uint8_t secded_check(uint64_t data) {
  static uint8_t cols[64];
  static bool built = false;
  if (!built) {
    int n = 0;
    for (int a = 0; a < 8; a++)
      for (int b = a + 1; b < 8; b++)
        for (int c = b + 1; c < 8; c++) cols[n++] = (1u << a) | (1u << b) | (1u << c);
    for (int s = 0; s < 8; s++) cols[n++] = static_cast<uint8_t>((0x1fu << s) | (0x1fu >> (8 - s)));
    built = true;
  }
  uint8_t check = 0;
  for (int i = 0; i < 64; i++)
    if ((data >> i) & 1) check ^= cols[i];
  return check;
}

// a load presented on the key port alongside everything else
struct Source {
  bool active = false;
  int slot = 0;
  Vec words;
  size_t at = 0;
  bool gaps = false;
  bool holding = false;
  bool header_taken = false;
  bool finished = false;
};

struct Bench {
  std::unique_ptr<Vrpk_keystore> dut{new Vrpk_keystore};
  Vrpk_keystore___024root* root = nullptr;
  ks::Model model;
  std::array<uint64_t, 2048> opm{};
  std::mt19937_64 rng{0x5eed};
  Source src;
  uint64_t read1 = 0;
  uint64_t read2 = 0;
  long cycle = 0;
  int failures = 0;
  int checks = 0;
  int ecc_faults = 0;
  int state_faults = 0;
  int done_pulses = 0;
  long reset_cycle = 0;
  int lost_commands = 0;
  uint8_t zeroize_next = 0;

  Bench() { root = dut->rootp; }

  void check(bool ok, const char* what, long seen = 0, long want = 0) {
    ++checks;
    if (!ok) {
      ++failures;
      std::printf("FAIL %s (seen %ld, expected %ld) at cycle %ld\n", what, seen, want, cycle);
    }
  }

  void idle() {
    dut->s_key_valid = 0;
    dut->s_key_slot = 0;
    dut->s_key_data = 0;
    dut->s_key_last = 0;
    dut->zeroize_slots = 0;
    dut->zeroize_all = 0;
    dut->job_slot = 0;
    dut->job_inline = 0;
    dut->job_type = 1;
    dut->job_class = 1;
    dut->job_gen = 0;
    dut->job_end = 0;
    dut->pair_commit = 0;
    dut->pair_drop = 0;
    dut->cmd_valid = 0;
    dut->cmd_unit = 0;
    dut->cmd_op = 0;
    dut->cmd_d = 0;
    dut->cmd_imm = 0;
    dut->mem_rdata = 0;
  }

  // one clock: drive the source, sample the outputs, serve the operand memory
  void step() {
    if (src.active && !src.finished) {
      if (!src.holding && src.gaps && (rng() % 4 == 0)) {
        dut->s_key_valid = 0;
      } else {
        dut->s_key_valid = 1;
        dut->s_key_slot = src.slot;
        dut->s_key_data = src.words[src.at];
        dut->s_key_last = src.at + 1 == src.words.size();
      }
    } else {
      dut->s_key_valid = 0;
      dut->s_key_last = 0;
    }
    dut->zeroize_slots = zeroize_next;
    zeroize_next = 0;
    dut->mem_rdata = read2;
    dut->clk = 0;
    dut->eval();

    if (!dut->rst_n) check(!dut->s_key_ready, "key port ready in reset");
    if (dut->zeroize_busy || dut->zeroize_all) check(!dut->s_key_ready, "ready during zeroization");
    // flags are registers and mean nothing before the first edge in reset
    if (dut->rst_n) {
      if (dut->done) ++done_pulses;
      if (dut->fault_ecc) ++ecc_faults;
      if (dut->fault_state) ++state_faults;
    }

    uint64_t read = 0;
    if (dut->key_mem_en) {
      if (dut->key_mem_we) {
        opm[dut->key_mem_addr] = dut->key_mem_wdata;
      } else {
        read = opm[dut->key_mem_addr];
      }
    }
    read2 = read1;
    read1 = read;

    bool fire = dut->s_key_valid && dut->s_key_ready && dut->rst_n;
    src.holding = dut->s_key_valid && !fire;
    if (fire) {
      if (src.at == 0) {
        src.header_taken = true;
        model.load_begin(src.slot, src.words[0], src.words.size() == 1);
      }
      if (src.at + 1 == src.words.size()) {
        src.finished = true;
        src.active = false;
        if (src.words.size() > 1) model.load_end(src.slot, src.words);
      }
      ++src.at;
    }

    dut->clk = 1;
    dut->eval();
    ++cycle;
  }

  void steps(int n) {
    for (int i = 0; i < n; ++i) step();
  }

  void reset(int cycles = 2) {
    dut->rst_n = 0;
    src = Source();
    steps(cycles);
    dut->rst_n = 1;
    model.reset();
    read1 = read2 = 0;
    reset_cycle = cycle;
  }

  // cycles until post-reset zeroization completes
  int wait_zeroized() {
    int n = 0;
    dut->eval();
    while (!dut->zeroized && n < 3 * kZeroizeBound) {
      step();
      ++n;
    }
    return n;
  }

  int wait_idle() {
    int n = 0;
    dut->eval();
    while (dut->zeroize_busy && n < 3 * kZeroizeBound) {
      step();
      ++n;
    }
    return n;
  }

  void start_load(int slot, const Vec& words, bool gaps = false) {
    src = Source();
    src.active = true;
    src.slot = slot;
    src.words = words;
    src.gaps = gaps;
  }

  // one whole load, waiting for any erase that the header starts
  void load(int slot, const Vec& words, bool gaps = false) {
    start_load(slot, words, gaps);
    for (int n = 0; n < 20000 && !src.finished; ++n) step();
    check(src.finished, "load finished");
    step();
  }

  void load_key(int slot, const ks::Key& k) { load(slot, k.words()); }

  uint32_t status(int s) {
    dut->eval();
    return static_cast<uint32_t>(dut->slot_status[s]);
  }

  void check_status(const char* what) {
    for (int s = 0; s < ks::kSlots; ++s) {
      uint32_t seen = status(s);
      uint32_t want = model.status(s);
      if (seen != want) std::printf("  slot %d status 0x%08x, model 0x%08x\n", s, seen, want);
      check(seen == want, what, seen, want);
    }
  }

  ks::Job job(int slot, bool inline_key = false) {
    ks::Job j;
    j.slot = slot;
    j.inline_key = inline_key;
    j.type = model.slots[slot].valid ? model.slots[slot].type : ks::kTypeRsa;
    j.cls = model.slots[slot].valid ? model.slots[slot].cls : 1;
    j.gen = model.slots[slot].gen;
    return j;
  }

  // issue one command and check its done cycle, key_err and every operand word
  // with maybe_lost the command may also meet a zeroize sweep of its ram, and
  // either outcome of the model is accepted
  // each, when given, runs before every clock of the wait with the cycle count and done
  void command(int op, bool imm, const ks::Job& j, int d = kScratch, int excused = -1,
               bool maybe_lost = false, const std::function<void(int, bool)>& each = nullptr) {
    bool waiting = src.active && !src.header_taken && src.slot == j.slot && !src.finished;
    std::vector<ks::Write> writes;
    ks::Model lost_model = model;
    auto want_opm = opm;
    auto lost_opm = opm;
    bool want_err = model.command(op, imm, d, j, waiting, opm, writes);
    for (const auto& w : writes) want_opm[w.addr] = w.data;
    lost_model.command(op, imm, d, j, waiting, opm, writes, true);
    for (const auto& w : writes) lost_opm[w.addr] = w.data;

    dut->job_slot = j.slot;
    dut->job_inline = j.inline_key;
    dut->job_type = j.type;
    dut->job_class = j.cls;
    dut->job_gen = j.gen;
    dut->cmd_valid = 1;
    dut->cmd_unit = 5;
    dut->cmd_op = op;
    dut->cmd_imm = imm;
    dut->cmd_d = d;
    int before = done_pulses;
    step();
    dut->cmd_valid = 0;
    int latency = 0;
    bool err = false;
    for (int n = 1; n < 400; ++n) {
      dut->clk = 0;
      dut->eval();
      bool done = dut->done;
      err = dut->key_err;
      if (each) each(n, done);
      step();
      if (done) {
        latency = n;
        break;
      }
    }
    int want_latency = ks::command_latency(op, j.type, j.cls);
    check(latency == want_latency, "done exactly T_KEY(w) after issue", latency, want_latency);
    check(done_pulses == before + 1, "one done per command", done_pulses - before, 1);
    // a sweep that starts or ends inside the command turns away only some words
    bool partial = maybe_lost && err;
    for (int a = 0; a < 2048 && partial; ++a) partial = opm[a] == want_opm[a] || opm[a] == lost_opm[a];
    if (partial) {
      model = lost_model;
      ++lost_commands;
      return;
    }
    check(err == want_err, "key_err", err, want_err);
    int diffs = 0;
    for (int a = 0; a < 2048; ++a) {
      if (opm[a] != want_opm[a] && a != excused) {
        if (diffs < 4)
          std::printf("  opm[%d] = %016llx, model %016llx\n", a,
                      static_cast<unsigned long long>(opm[a]),
                      static_cast<unsigned long long>(want_opm[a]));
        ++diffs;
      }
    }
    check(diffs == 0, "operand memory matches the model", diffs, 0);
  }

  void pulse_job_end() {
    dut->job_end = 1;
    step();
    dut->job_end = 0;
    model.job_end();
  }

  void pulse_commit() {
    dut->pair_commit = 1;
    step();
    dut->pair_commit = 0;
    model.commit();
  }

  void pulse_drop() {
    dut->pair_drop = 1;
    step();
    dut->pair_drop = 0;
    model.drop();
  }

  void zeroize_slot(int s) {
    zeroize_next = static_cast<uint8_t>(1u << s);
    step();
    model.zeroize(s);
  }

  // stored codeword of a slot word, as the two macro columns hold it
  VlUnpacked<QData, 2048>& column(int s, int c) {
    if (s < 4) {
      return c ? root->rpk_keystore__DOT__u_mem__DOT__gen_ram__BRA__0__KET____DOT__u_ram__DOT__gen_macro__DOT__gen_row__BRA__0__KET____DOT__gen_col__BRA__1__KET____DOT__u_macro__DOT__mem
               : root->rpk_keystore__DOT__u_mem__DOT__gen_ram__BRA__0__KET____DOT__u_ram__DOT__gen_macro__DOT__gen_row__BRA__0__KET____DOT__gen_col__BRA__0__KET____DOT__u_macro__DOT__mem;
    }
    return c ? root->rpk_keystore__DOT__u_mem__DOT__gen_ram__BRA__1__KET____DOT__u_ram__DOT__gen_macro__DOT__gen_row__BRA__0__KET____DOT__gen_col__BRA__1__KET____DOT__u_macro__DOT__mem
             : root->rpk_keystore__DOT__u_mem__DOT__gen_ram__BRA__1__KET____DOT__u_ram__DOT__gen_macro__DOT__gen_row__BRA__0__KET____DOT__gen_col__BRA__0__KET____DOT__u_macro__DOT__mem;
  }

  int row(int s, int off) { return (s % 4) * kSlotWords + off; }

  void flip(int s, int off, int bit) {
    int c = bit / 39;
    column(s, c)[row(s, off)] ^= 1ULL << (bit % 39);
  }

  // the macros' output latches, which a sweep write fills with the word it overwrites
  bool latches_clear() {
    return !root->rpk_keystore__DOT__u_mem__DOT__gen_ram__BRA__0__KET____DOT__u_ram__DOT__gen_macro__DOT__gen_row__BRA__0__KET____DOT__gen_col__BRA__0__KET____DOT__u_macro__DOT__rd_out &&
           !root->rpk_keystore__DOT__u_mem__DOT__gen_ram__BRA__0__KET____DOT__u_ram__DOT__gen_macro__DOT__gen_row__BRA__0__KET____DOT__gen_col__BRA__1__KET____DOT__u_macro__DOT__rd_out &&
           !root->rpk_keystore__DOT__u_mem__DOT__gen_ram__BRA__1__KET____DOT__u_ram__DOT__gen_macro__DOT__gen_row__BRA__0__KET____DOT__gen_col__BRA__0__KET____DOT__u_macro__DOT__rd_out &&
           !root->rpk_keystore__DOT__u_mem__DOT__gen_ram__BRA__1__KET____DOT__u_ram__DOT__gen_macro__DOT__gen_row__BRA__0__KET____DOT__gen_col__BRA__1__KET____DOT__u_macro__DOT__rd_out;
  }

  bool slot_clear(int s) {
    for (int w = 0; w < kSlotWords; ++w)
      if (column(s, 0)[row(s, w)] || column(s, 1)[row(s, w)]) return false;
    return true;
  }

  // the stored codeword, checked against the code's own encoding
  bool stored_word(int s, int off, uint64_t want) {
    uint64_t lo = column(s, 0)[row(s, off)];
    uint64_t hi = column(s, 1)[row(s, off)];
    uint64_t data = lo | (hi << 39);
    uint8_t check = static_cast<uint8_t>(hi >> 25);
    return data == want && check == secded_check(want);
  }
};

ks::Key rsa(Bench& tb, int cls) { return ks::random_key(tb.rng, ks::kTypeRsa, cls); }
ks::Key ecc(Bench& tb, int curve) { return ks::random_key(tb.rng, ks::kTypeEcc, curve); }

void test_reset(Bench& tb) {
  std::printf("reset and first cycle\n");
  tb.idle();
  tb.dut->rst_n = 0;
  tb.dut->s_key_valid = 1;
  tb.dut->eval();
  tb.check(!tb.dut->s_key_ready, "ready low before the first edge in reset");
  tb.reset(3);

  // a load and a command presented in the first cycle after reset
  ks::Key k = rsa(tb, 1);
  tb.start_load(2, k.words());
  ks::Job j = tb.job(2);
  tb.command(ks::kOpPub, true, j);
  tb.check(!tb.src.header_taken, "no word taken before zeroization");
  tb.wait_zeroized();
  long n = tb.cycle - tb.reset_cycle;
  std::printf("  zeroized %ld cycles after reset\n", n);
  tb.check(n <= kZeroizeBound, "post-reset zeroization within the bound", n, kZeroizeBound);
  bool all_clear = true;
  for (int s = 0; s < ks::kSlots; ++s) all_clear &= tb.slot_clear(s);
  tb.check(all_clear, "every slot word zero after reset");
  for (int i = 0; i < 2000 && !tb.src.finished; ++i) tb.step();
  tb.check(tb.src.finished, "first-cycle load completes after zeroization");
  tb.step();
  tb.check_status("status after the first load");
}

void test_loads(Bench& tb) {
  std::printf("loads of every class and curve\n");
  for (int cls = 1; cls <= 8; ++cls) {
    int s = cls - 1;
    ks::Key k = rsa(tb, cls);
    tb.load(s, k.words(), cls % 2 == 0);
    tb.check_status("status after an rsa load");
    bool stored = tb.stored_word(s, kOffN, k.n[0]) && tb.stored_word(s, kOffE, k.e) &&
                  tb.stored_word(s, kOffAm + 8 * cls - 1, k.am.back());
    tb.check(stored, "rsa fields at their slot offsets with their check bits");
    ks::Job j = tb.job(s);
    tb.command(ks::kOpPub, false, j);
    tb.command(ks::kOpSec, true, j);
    tb.check_status("status locked after KEY_SEC");
    tb.pulse_job_end();
    tb.check_status("status unlocked at job end");
  }
  for (int curve = 1; curve <= 4; ++curve) {
    int s = curve + 3;
    ks::Key k = ecc(tb, curve);
    tb.load(s, k.words(), curve == 3);
    tb.check_status("status after an ecc load");
    ks::Job j = tb.job(s);
    tb.command(ks::kOpPub, true, j);
    tb.command(ks::kOpSec, true, j, kScratch + 16 * curve);
    tb.command(ks::kOpPair, true, j);
    tb.pulse_commit();
    tb.pulse_job_end();
  }
  tb.check_status("status after every load");
}

void test_bad_loads(Bench& tb) {
  std::printf("rejected loads\n");
  struct Case {
    const char* name;
    int type, cls, delta;
  };
  const Case cases[] = {
      {"one word short", 1, 2, -1}, {"one word long", 1, 2, 1},    {"ecc short", 2, 3, -1},
      {"ecc long", 2, 1, 5},        {"unknown type 0", 0, 1, 0},   {"unknown type 3", 3, 1, 0},
      {"rsa class 0", 1, 0, 0},     {"rsa class 9", 1, 9, 0},      {"ecc curve 0", 2, 0, 0},
      {"ecc curve 5", 2, 5, 0},
  };
  for (const Case& c : cases) {
    int s = 3;
    ks::Key good = rsa(tb, 3);
    tb.load_key(s, good);
    int words = ks::class_fits(c.type, c.cls) ? ks::body_words(c.type, c.cls) : 30;
    Vec w(1 + words + c.delta);
    w[0] = static_cast<uint64_t>(c.type) | (static_cast<uint64_t>(c.cls) << 8);
    for (size_t i = 1; i < w.size(); ++i) w[i] = tb.rng();
    tb.load(s, w);
    tb.check_status(c.name);
    tb.check((tb.status(s) & 3) == 2, c.name, tb.status(s) & 3, 2);
    tb.wait_idle();
    tb.check(tb.slot_clear(s), "failed load leaves no key words in the slot");
    ks::Job j = tb.job(s);
    j.type = ks::kTypeRsa;
    j.cls = 3;
    tb.command(ks::kOpPub, true, j);
  }

  // a header alone
  tb.load(1, Vec{0x0101});
  tb.check_status("header with last");
  tb.check((tb.status(1) & 3) == 2, "header with last is an error");
}

void test_reset_in_load(Bench& tb) {
  std::printf("reset in the middle of a load\n");
  ks::Key k = rsa(tb, 8);
  tb.start_load(6, k.words(), true);
  for (int i = 0; i < 700; ++i) tb.step();
  tb.check(tb.src.header_taken && !tb.src.finished, "load in progress");
  tb.check((tb.status(6) & 4) != 0, "loading shown");
  tb.reset();
  tb.check_status("every slot empty after reset");
  int n = tb.wait_zeroized();
  tb.check(n <= kZeroizeBound, "zeroized within the bound", n, kZeroizeBound);
  tb.check(tb.slot_clear(6), "interrupted load erased");
  tb.check_status("status after zeroization");
}

void test_zeroize(Bench& tb) {
  std::printf("slot and engine zeroize\n");
  for (int s = 0; s < ks::kSlots; ++s) tb.load_key(s, rsa(tb, 1 + s % 8));
  tb.check_status("eight keys");

  // four requests into one ram, spaced out, the last one waits longest
  int start = 0;
  for (int s = 0; s < 4; ++s) {
    tb.zeroize_slot(s);
    tb.check_status("slot empty at once");
    tb.steps(100);
    start += 101;
  }
  int n = tb.wait_idle();
  tb.check(tb.latches_clear(), "read latches zero after the slot zeroizes");
  tb.check(start + n <= 2048 + 8, "four slot zeroizes in one sweep time", start + n, 2048 + 8);
  tb.check(n <= kZeroizeBound, "last request cleared within the bound", n, kZeroizeBound);
  for (int s = 0; s < 4; ++s) tb.check(tb.slot_clear(s), "zeroized slot is zero");
  for (int s = 4; s < 8; ++s) tb.check(!tb.slot_clear(s), "other slots kept");
  tb.check_status("status after slot zeroize");

  // every slot, with the request held as a level
  tb.dut->zeroize_all = 1;
  tb.step();
  for (int s = 0; s < ks::kSlots; ++s) tb.model.zeroize(s);
  tb.steps(3000);
  tb.dut->eval();
  tb.check(!tb.dut->zeroize_busy, "held zeroize_all ends its sweep");
  tb.check(!tb.dut->s_key_ready, "ready low while zeroize_all is held");
  tb.dut->zeroize_all = 0;
  tb.step();
  for (int s = 0; s < ks::kSlots; ++s) tb.check(tb.slot_clear(s), "all-slot zeroize");
  tb.check_status("status after all-slot zeroize");

  // one pulse
  for (int s = 0; s < ks::kSlots; ++s) tb.load_key(s, ecc(tb, 1 + s % 4));
  tb.dut->zeroize_all = 1;
  tb.step();
  tb.dut->zeroize_all = 0;
  for (int s = 0; s < ks::kSlots; ++s) tb.model.zeroize(s);
  n = tb.wait_idle();
  tb.check(n <= kZeroizeBound, "all-slot zeroize within the bound", n, kZeroizeBound);
  tb.check(tb.latches_clear(), "read latches zero after the all-slot zeroize");
  for (int s = 0; s < ks::kSlots; ++s) tb.check(tb.slot_clear(s), "all-slot zeroize");
  tb.check_status("status after the pulse");

  // a zeroize in the middle of a load discards the load
  ks::Key k = rsa(tb, 4);
  tb.start_load(5, k.words(), true);
  for (int i = 0; i < 600; ++i) tb.step();
  tb.check(tb.src.header_taken && !tb.src.finished, "load in progress");
  tb.zeroize_slot(5);
  for (int i = 0; i < 3000 && !tb.src.finished; ++i) tb.step();
  tb.step();
  tb.check_status("load cut by zeroize ends with error");
  tb.wait_idle();
  tb.check(tb.slot_clear(5), "cut load erased");
}

// A second request for every slot in the middle of a sweep, after words it has passed were set again. The
// sweep goes on in its order, so the first request still ends within its bound, and the second one sweeps
// every word once more within the bound counted from it.
void test_zeroize_again(Bench& tb) {
  std::printf("zeroize of every slot again during its sweep\n");
  for (int s = 0; s < ks::kSlots; ++s) tb.load_key(s, rsa(tb, 8));
  tb.dut->zeroize_all = 1;
  tb.step();
  tb.dut->zeroize_all = 0;
  for (int s = 0; s < ks::kSlots; ++s) tb.model.zeroize(s);
  tb.steps(1100);
  tb.dut->eval();
  tb.check(tb.dut->zeroize_busy, "first sweep still running");
  tb.check(tb.slot_clear(0) && tb.slot_clear(4), "first slots of each ram already swept");
  tb.check(!tb.slot_clear(3) && !tb.slot_clear(7), "last slots of each ram not yet swept");
  // passed words of an earlier slot and of the slot being swept
  const int marks[][2] = {{0, 5}, {2, 3}, {4, 300}, {6, 1}};
  for (const auto& m : marks) tb.flip(m[0], m[1], 0);
  tb.dut->zeroize_all = 1;
  tb.step();
  tb.dut->zeroize_all = 0;
  for (int s = 0; s < ks::kSlots; ++s) tb.model.zeroize(s);
  tb.check_status("generation advanced again");
  tb.steps(kZeroizeBound - 1101 - 2);
  tb.check(tb.slot_clear(3) && tb.slot_clear(7), "first request's last slots swept within its bound");
  int n = tb.wait_idle() + kZeroizeBound - 1101 - 1;
  tb.check(n <= kZeroizeBound, "second request swept within the bound", n, kZeroizeBound);
  bool all_clear = true;
  for (int s = 0; s < ks::kSlots; ++s) all_clear &= tb.slot_clear(s);
  tb.check(all_clear, "words set after the sweep passed them are zero again");
  tb.check(tb.latches_clear(), "read latches zero after the second sweep");
  tb.dut->eval();
  tb.check(tb.dut->s_key_ready, "key port open after the second sweep");
}

void test_commands(Bench& tb) {
  std::printf("key commands\n");
  ks::Key k = rsa(tb, 4);
  tb.load_key(2, k);
  ks::Job j = tb.job(2);

  tb.command(ks::kOpSec, false, j);
  tb.check_status("KEY_SEC with a failed public check still locks");
  tb.pulse_job_end();

  // inline keys move nothing
  for (int op = 0; op < 3; ++op) {
    ks::Job in = j;
    in.inline_key = true;
    in.slot = 7;
    for (int cls = 1; cls <= 8; cls += 7) {
      in.cls = cls;
      tb.command(op, true, in);
    }
  }

  // wrong type, class and an undefined operation
  ks::Job wrong = j;
  wrong.cls = 5;
  tb.command(ks::kOpPub, true, wrong);
  tb.command(ks::kOpSec, true, wrong);
  wrong = j;
  wrong.type = ks::kTypeEcc;
  wrong.cls = 4;
  tb.command(ks::kOpSec, true, wrong);
  tb.command(7, true, j);
  tb.command(ks::kOpSec, true, tb.job(6));

  // generation change between decode and copy
  ks::Job stale = tb.job(2);
  tb.load_key(2, rsa(tb, 4));
  tb.command(ks::kOpPub, true, stale);
  tb.command(ks::kOpSec, true, stale);
  stale = tb.job(2);
  tb.zeroize_slot(2);
  tb.wait_idle();
  tb.load_key(2, k);
  tb.command(ks::kOpSec, true, stale);
  tb.check_status("nothing locked after a stale copy");
  tb.command(ks::kOpSec, true, tb.job(2));
  tb.pulse_job_end();
}

void fill_pair(Bench& tb, int cls) {
  for (int i = 0; i < 8 * cls; ++i) {
    tb.opm[ks::kLayAmNew + i] = tb.rng();
    tb.opm[ks::kLayBmNew + i] = tb.rng();
  }
}

void test_pair(Bench& tb) {
  std::printf("pair write-back\n");
  int cls = 3;
  tb.load_key(1, rsa(tb, cls));

  // commit, then the next copy sees the new pair
  for (int round = 0; round < 3; ++round) {
    ks::Job j = tb.job(1);
    tb.command(ks::kOpPub, true, j);
    tb.command(ks::kOpSec, true, j);
    fill_pair(tb, cls);
    tb.command(ks::kOpPair, true, j);
    tb.pulse_commit();
    tb.pulse_job_end();
  }
  tb.command(ks::kOpSec, true, tb.job(1));
  tb.pulse_job_end();

  // drop keeps the old pair
  ks::Job j = tb.job(1);
  tb.command(ks::kOpSec, true, j);
  fill_pair(tb, cls);
  tb.command(ks::kOpPair, true, j);
  tb.pulse_drop();
  tb.pulse_job_end();
  tb.command(ks::kOpSec, true, tb.job(1));
  tb.pulse_job_end();

  // a job end without a verdict drops it too
  j = tb.job(1);
  tb.command(ks::kOpSec, true, j);
  fill_pair(tb, cls);
  tb.command(ks::kOpPair, true, j);
  tb.pulse_job_end();
  tb.command(ks::kOpSec, true, tb.job(1));
  tb.pulse_job_end();

  // KEY_PAIR without the lock writes nothing
  j = tb.job(1);
  fill_pair(tb, cls);
  tb.command(ks::kOpPair, true, j);
  tb.pulse_commit();
  tb.command(ks::kOpSec, true, tb.job(1));
  tb.pulse_job_end();

  // a zeroize of the locked slot changes its generation, so the commit is dropped
  j = tb.job(1);
  tb.command(ks::kOpSec, true, j);
  fill_pair(tb, cls);
  tb.command(ks::kOpPair, true, j);
  uint8_t sel_before = tb.root->rpk_keystore__DOT__sel_reg;
  tb.zeroize_slot(1);
  tb.pulse_commit();
  tb.check(((tb.root->rpk_keystore__DOT__sel_reg >> 1) & 1) == 0, "no pair selected after zeroize",
           tb.root->rpk_keystore__DOT__sel_reg, sel_before & ~2);
  tb.pulse_job_end();
  tb.wait_idle();
  tb.check(tb.slot_clear(1), "zeroized under lock");

  // a zeroize of another slot in the same ram gives way to the write-back, so the pair is kept
  tb.load_key(1, rsa(tb, cls));
  tb.load_key(0, rsa(tb, 1));
  j = tb.job(1);
  tb.command(ks::kOpSec, true, j);
  fill_pair(tb, cls);
  tb.zeroize_next = 1;
  tb.model.zeroize(0);
  sel_before = tb.root->rpk_keystore__DOT__sel_reg;
  tb.command(ks::kOpPair, true, j);
  tb.pulse_commit();
  tb.check(((tb.root->rpk_keystore__DOT__sel_reg ^ sel_before) & 2) != 0, "pair selected beside the sweep",
           tb.root->rpk_keystore__DOT__sel_reg, sel_before ^ 2);
  tb.pulse_job_end();
  tb.wait_idle();
  tb.command(ks::kOpSec, true, tb.job(1));
  tb.pulse_job_end();
  tb.check_status("status after the pair tests");
}

void test_lock(Bench& tb) {
  std::printf("lock and waiting load\n");
  ks::Key k = rsa(tb, 2);
  tb.load_key(4, k);
  tb.load_key(3, rsa(tb, 1));
  ks::Job j = tb.job(4);
  tb.command(ks::kOpSec, true, j);
  tb.check_status("locked");

  // a second KEY_SEC before the job ends fails and does not take the lock
  tb.command(ks::kOpSec, true, tb.job(3));

  // a load of another slot goes ahead
  tb.load_key(5, ecc(tb, 2));
  tb.check_status("other slot loaded under the lock");

  // a load of the locked slot waits for the job end
  ks::Key next = rsa(tb, 2);
  tb.start_load(4, next.words());
  tb.steps(300);
  tb.check(!tb.src.header_taken, "load of a locked slot waits");
  tb.check_status("still locked, load waiting");

  tb.pulse_job_end();
  tb.step();
  tb.check(tb.src.header_taken, "load taken after the job end");
  for (int i = 0; i < 3000 && !tb.src.finished; ++i) tb.step();
  tb.step();
  tb.check_status("reload after the lock");
  tb.command(ks::kOpSec, true, j);
  tb.command(ks::kOpSec, true, tb.job(4));
  tb.pulse_job_end();

  // a waiting load goes ahead of the next copy: hold the port with a sweep, then copy
  ks::Job copy = tb.job(4);
  tb.zeroize_slot(7);
  ks::Key again = rsa(tb, 2);
  tb.start_load(4, again.words());
  tb.steps(5);
  tb.check(!tb.src.header_taken, "load held by the sweep");
  tb.command(ks::kOpSec, true, copy);
  tb.check_status("waiting load kept the slot unlocked");
  for (int i = 0; i < 4000 && !tb.src.finished; ++i) tb.step();
  tb.step();
  tb.check_status("waiting load finished");
  tb.command(ks::kOpSec, true, copy);
  tb.command(ks::kOpSec, true, tb.job(4));
  tb.pulse_job_end();
}

// LOCKED reads 1 only once the secret copy is done, and a zeroize seen before
// that still fails the copy
void test_lock_shown(Bench& tb) {
  std::printf("locked shown after the secret copy\n");
  int cls = 2;
  tb.load_key(2, rsa(tb, cls));
  tb.load_key(3, rsa(tb, cls));

  // a copy that completes
  int early = 0;
  bool shown = false;
  tb.command(ks::kOpSec, true, tb.job(2), kScratch, -1, false, [&](int, bool done) {
    bool locked = (tb.status(2) & 8) != 0;
    if (done) {
      shown = locked;
    } else if (locked) {
      ++early;
    }
  });
  tb.check(early == 0, "LOCKED clear while KEY_SEC walks", early, 0);
  tb.check(shown, "LOCKED set with the KEY_SEC done");
  tb.check_status("locked after the copy");
  tb.pulse_job_end();
  tb.check_status("unlocked at job end");

  // a zeroize in the middle of the copy
  early = 0;
  int before = tb.lost_commands;
  tb.command(ks::kOpSec, true, tb.job(3), kScratch, -1, true, [&](int n, bool done) {
    if (!done && (tb.status(3) & 8)) ++early;
    if (n == 6) {
      tb.zeroize_next = 1u << 3;
    }
  });
  tb.model.zeroize(3);
  tb.check(tb.lost_commands == before + 1, "copy cut by the zeroize fails",
           tb.lost_commands - before, 1);
  tb.check(early == 0, "LOCKED clear while the cut copy walks", early, 0);
  tb.pulse_job_end();
  tb.wait_idle();
  tb.check(tb.slot_clear(3), "slot zeroized during the copy is zero");
  tb.check_status("status after the cut copy");
}

void test_faults(Bench& tb) {
  std::printf("secded and state faults\n");
  tb.check(tb.ecc_faults == 0, "no fault_ecc before injection", tb.ecc_faults, 0);
  tb.check(tb.state_faults == 0, "no fault_state before injection", tb.state_faults, 0);
  ks::Key k = rsa(tb, 2);
  tb.load_key(6, k);
  ks::Job j = tb.job(6);

  tb.flip(6, kOffN + 3, 17);
  int before = tb.ecc_faults;
  tb.command(ks::kOpPub, true, j);
  tb.check(tb.ecc_faults == before, "single error corrected without a fault");

  tb.flip(6, kOffN + 5, 2);
  tb.flip(6, kOffN + 5, 60);
  before = tb.ecc_faults;
  // the decoded value of a double error is not defined, so that one word is excused
  tb.command(ks::kOpPub, true, j, kScratch, ks::kLayN + 5);
  tb.check(tb.ecc_faults == before + 1, "double error raises fault_ecc once", tb.ecc_faults - before,
           1);

  // an upset in either copy stays flagged until it is undone
  uint8_t* copies[] = {&tb.root->rpk_keystore__DOT__valid_n_reg,
                       &tb.root->rpk_keystore__DOT__valid_reg,
                       &tb.root->rpk_keystore__DOT__sel_n_reg};
  for (uint8_t* reg : copies) {
    before = tb.state_faults;
    *reg ^= 0x40;
    tb.steps(10);
    tb.check(tb.state_faults >= before + 9, "complement mismatch flagged every cycle",
             tb.state_faults - before, 9);
    *reg ^= 0x40;
    tb.steps(2);
    int settled = tb.state_faults;
    tb.steps(5);
    tb.check(tb.state_faults == settled, "fault_state clears with the mismatch");
  }
  before = tb.state_faults;
  tb.root->rpk_keystore__DOT__lock_n_reg ^= 1;
  tb.steps(3);
  tb.check(tb.state_faults > before, "lock complement mismatch");
  tb.root->rpk_keystore__DOT__lock_n_reg ^= 1;
  tb.steps(2);
}

// a sweep of a neighbouring slot holds the ram, but KEY_SEC without cmd_imm
// reads no key word, so nothing is refused and the copy passes
void test_sweep_beside_copy(Bench& tb) {
  std::printf("sweep beside a copy that reads no key\n");
  tb.load_key(0, rsa(tb, 2));
  tb.load_key(1, rsa(tb, 2));
  ks::Job j = tb.job(1);
  tb.zeroize_slot(0);
  tb.command(ks::kOpSec, false, j);
  tb.dut->eval();
  tb.check(tb.dut->zeroize_busy, "sweep covers the whole copy");
  tb.check_status("locked beside the sweep");
  tb.pulse_job_end();
  tb.wait_idle();
  tb.check(tb.slot_clear(0), "zeroized slot is zero");
  tb.command(ks::kOpSec, true, tb.job(1));
  tb.pulse_job_end();
}

// copies and write-backs of the other slots of a ram run beside a slot zeroize, whose sweep
// gives way to them and still ends within its bound
void test_copy_beside_zeroize(Bench& tb) {
  std::printf("copies and write-backs beside a slot zeroize\n");
  for (int s = 0; s < 4; ++s) tb.load_key(s, rsa(tb, s == 0 ? 4 : 1));
  tb.zeroize_slot(1);
  long start = tb.cycle;
  int words = 0;
  for (int s : {0, 2, 3}) {
    ks::Job j = tb.job(s);
    tb.dut->eval();
    tb.check(tb.dut->zeroize_busy, "sweep still running at the copy");
    tb.command(ks::kOpPub, true, j);
    tb.command(ks::kOpSec, true, j);
    fill_pair(tb, j.cls);
    uint8_t sel_before = tb.root->rpk_keystore__DOT__sel_reg;
    tb.command(ks::kOpPair, true, j);
    tb.pulse_commit();
    tb.check(((tb.root->rpk_keystore__DOT__sel_reg ^ sel_before) >> s & 1) != 0, "pair committed beside the sweep",
             tb.root->rpk_keystore__DOT__sel_reg, sel_before ^ (1 << s));
    tb.pulse_job_end();
    words += 60 * j.cls + 1;
  }
  tb.check(words <= kYield, "the copies fit the sweep's yield", words, kYield);
  int n = tb.wait_idle();
  tb.check(tb.cycle - start <= kSlotZeroizeBound, "slot zeroize beside the copies within its bound",
           tb.cycle - start, kSlotZeroizeBound);
  tb.check(n > 0 && tb.cycle - start >= kSlotWords + words, "the sweep waited for the copies", tb.cycle - start,
           kSlotWords + words);
  tb.check(tb.slot_clear(1), "zeroized slot is zero");
  for (int s : {0, 2, 3}) {
    tb.command(ks::kOpSec, true, tb.job(s));
    tb.pulse_job_end();
  }
  tb.check_status("status after the copies beside the sweep");
}

// a slot zeroize must not wait behind the erase that a load starts, even when
// key commands keep that ram busy
void test_forced_over_erase(Bench& tb) {
  std::printf("zeroize during a load erase under command traffic\n");
  tb.load_key(0, rsa(tb, 8));
  tb.load_key(2, rsa(tb, 1));
  ks::Job j = tb.job(0);
  tb.start_load(1, rsa(tb, 2).words());
  tb.step();
  tb.check(tb.src.header_taken, "header taken, erase started");
  tb.command(ks::kOpPub, true, j);
  tb.zeroize_slot(2);
  int before = tb.lost_commands;
  for (int n = 0; n < 40; ++n) tb.command(ks::kOpPub, true, j, kScratch, -1, true);
  tb.check(tb.lost_commands > before, "commands met the sweep", tb.lost_commands - before, 1);
  tb.check(tb.lost_commands < before + 40, "commands run again after the sweep");
  for (int i = 0; i < 4000 && !tb.src.finished; ++i) tb.step();
  tb.step();
  tb.check_status("status after the contended sweep");
  tb.check(tb.slot_clear(2), "zeroized slot is zero");
}

// random words around the destination, so a stray or missing write shows
void scramble(Bench& tb, int d) {
  for (int a = d - 4; a < d + 16; ++a) tb.opm[a] = tb.rng();
}

void test_ecc(Bench& tb) {
  std::printf("ecc slots on the command port\n");
  for (int curve = 1; curve <= 4; ++curve) tb.load_key(curve - 1, ecc(tb, curve));
  tb.load_key(4, rsa(tb, 2));
  tb.check_status("ecc slots loaded");

  // copy and public check of every curve, at a few destinations
  const int dests[] = {96, kScratch, 1200, 2048 - 9};
  for (int curve = 1; curve <= 4; ++curve) {
    for (int d : dests) {
      ks::Job j = tb.job(curve - 1);
      scramble(tb, d);
      tb.command(ks::kOpPub, true, j, d);
      scramble(tb, d);
      tb.command(ks::kOpSec, true, j, d);
      tb.check_status("ecc copy locks its slot");
      tb.pulse_job_end();
    }
  }

  // without cmd_imm the scalar 1 goes out, and the slot still locks
  for (int curve = 1; curve <= 4; ++curve) {
    ks::Job j = tb.job(curve - 1);
    scramble(tb, 96);
    tb.command(ks::kOpSec, false, j, 96);
    tb.check_status("KEY_SEC without imm locks");
    // a second copy under the lock fails
    tb.command(ks::kOpSec, true, tb.job(4 - curve), 96);
    tb.pulse_job_end();
  }

  // wrong curve, wrong type both ways, and a curve that does not fit
  for (int curve = 1; curve <= 4; ++curve) {
    ks::Job j = tb.job(curve - 1);
    j.cls = curve % 4 + 1;
    scramble(tb, 96);
    tb.command(ks::kOpPub, true, j, 96);
    scramble(tb, 96);
    tb.command(ks::kOpSec, true, j, 96);
    j = tb.job(curve - 1);
    j.type = ks::kTypeRsa;
    tb.command(ks::kOpPub, true, j, 96);
    tb.command(ks::kOpSec, true, j, 96);
  }
  ks::Job cross = tb.job(4);
  cross.type = ks::kTypeEcc;
  scramble(tb, 96);
  tb.command(ks::kOpPub, true, cross, 96);
  scramble(tb, 96);
  tb.command(ks::kOpSec, true, cross, 96);
  for (int cls : {0, 5, 255}) {
    ks::Job bad = tb.job(0);
    bad.cls = cls;
    scramble(tb, 96);
    tb.command(ks::kOpPub, true, bad, 96);
    scramble(tb, 96);
    tb.command(ks::kOpSec, true, bad, 96);
  }
  tb.check_status("nothing locked by a refused ecc copy");

  // inline keys count the ecc words and move nothing
  for (int curve = 1; curve <= 4; ++curve) {
    ks::Job in = tb.job(curve - 1);
    in.inline_key = true;
    scramble(tb, 96);
    tb.command(ks::kOpPub, true, in, 96);
    tb.command(ks::kOpSec, true, in, 96);
    tb.command(ks::kOpSec, false, in, 96);
  }
  tb.check_status("inline keys take no lock");

  // generation change by a reload and by a zeroize between decode and copy
  ks::Job stale = tb.job(2);
  tb.load_key(2, ecc(tb, 3));
  scramble(tb, 96);
  tb.command(ks::kOpPub, true, stale, 96);
  scramble(tb, 96);
  tb.command(ks::kOpSec, true, stale, 96);
  stale = tb.job(2);
  tb.zeroize_slot(2);
  tb.wait_idle();
  tb.load_key(2, ecc(tb, 3));
  tb.command(ks::kOpSec, true, stale, 96);
  tb.check_status("nothing locked after a stale ecc copy");

  // the lock turns away a second copy and holds a reload of the copied slot
  tb.command(ks::kOpSec, true, tb.job(2), 96);
  tb.command(ks::kOpSec, true, tb.job(1), 200);
  ks::Key next = ecc(tb, 1);
  tb.start_load(2, next.words());
  tb.steps(100);
  tb.check(!tb.src.header_taken, "load of a locked ecc slot waits");
  tb.pulse_job_end();
  for (int i = 0; i < 3000 && !tb.src.finished; ++i) tb.step();
  tb.step();
  tb.check_status("ecc reload after the lock");
  tb.command(ks::kOpSec, true, tb.job(2), 96);
  tb.pulse_job_end();

  // a copy cut by a zeroize of its slot
  int before = tb.lost_commands;
  tb.command(ks::kOpSec, true, tb.job(2), 96, -1, true, [&](int n, bool) {
    if (n == 4) tb.zeroize_next = 1u << 2;
  });
  tb.model.zeroize(2);
  tb.check(tb.lost_commands == before + 1, "ecc copy cut by the zeroize fails",
           tb.lost_commands - before, 1);
  tb.pulse_job_end();
  tb.wait_idle();
  tb.check_status("status after the ecc tests");
}

// copies whose last read is the last cycle of the sweep's allowance are unaffected,
// though the ram is held from the next cycle, before the last copy ends
void test_copy_ends_allowance(Bench& tb) {
  std::printf("copy ending on the sweep's allowance\n");
  tb.load_key(2, rsa(tb, 7));
  tb.load_key(3, rsa(tb, 8));
  tb.wait_idle();
  tb.zeroize_slot(1);
  // one KEY_SEC of class 7 and four KEY_PUB of class 8 read 252 + 4 * 65 words
  int words = 36 * 7;
  ks::Job j = tb.job(2);
  tb.command(ks::kOpSec, true, j);
  tb.pulse_job_end();
  j = tb.job(3);
  bool held_in_tail = false;
  for (int n = 0; n < 4; ++n) {
    bool last = n == 3;
    tb.command(ks::kOpPub, true, j, kScratch, -1, false, [&](int, bool done) {
      if (last && done) held_in_tail = tb.root->rpk_keystore__DOT__ram_held & 1;
    });
    words += 8 * 8 + 1;
  }
  tb.check(words == kYield, "the copies use the whole allowance", words, kYield);
  tb.check(held_in_tail, "ram held before the last copy ends");
  tb.wait_idle();
  tb.check(tb.slot_clear(1), "zeroized slot is zero");
  tb.check_status("status after the copies on the allowance");
}

// requests for the other slots of the ram keep its sweep going while jobs of slot 1 spend the
// allowance, so the third job's write-back is turned away part way
void spend_allowance(Bench& tb, int cls, std::vector<ks::Job>& jobs) {
  tb.wait_idle();
  for (int s : {0, 2, 3}) tb.load_key(s, rsa(tb, 1));
  tb.load_key(1, rsa(tb, cls));
  tb.wait_idle();
  for (int s : {0, 2, 3}) tb.zeroize_slot(s);
  for (int n = 0; n < 2; ++n) {
    ks::Job j = tb.job(1);
    tb.command(ks::kOpPub, true, j);
    tb.command(ks::kOpSec, true, j);
    fill_pair(tb, cls);
    tb.command(ks::kOpPair, true, j);
    tb.pulse_commit();
    tb.pulse_job_end();
    jobs.push_back(j);
  }
  ks::Job j = tb.job(1);
  tb.command(ks::kOpPub, true, j);
  tb.command(ks::kOpSec, true, j);
  tb.dut->eval();
  tb.check(tb.dut->zeroize_busy && !(tb.root->rpk_keystore__DOT__ram_held & 1),
           "sweep running and ram not yet held before the write-back");
  fill_pair(tb, cls);
  jobs.push_back(j);
}

void test_pair_refused(Bench& tb) {
  std::printf("write-back refused past the allowance\n");
  int cls = 3;
  int pair_words = 16 * cls;
  int before_pair = 2 * (60 * cls + 1) + 44 * cls + 1;
  tb.check(before_pair < kYield && before_pair + pair_words > kYield,
           "allowance ends inside the third write-back", before_pair, kYield);

  // slot 1 kept, the job flagged, and a commit still selects nothing
  std::vector<ks::Job> jobs;
  spend_allowance(tb, cls, jobs);
  uint8_t sel_before = tb.root->rpk_keystore__DOT__sel_reg;
  int refused = 0;
  int before = tb.lost_commands;
  tb.command(ks::kOpPair, true, jobs.back(), kScratch, -1, true, [&](int, bool) {
    if (tb.root->rpk_keystore__DOT__pw_valid_reg && (tb.root->rpk_keystore__DOT__ram_held & 1)) ++refused;
  });
  tb.check(refused == before_pair + pair_words - kYield, "write-back words turned away", refused,
           before_pair + pair_words - kYield);
  tb.check(tb.lost_commands == before + 1, "refused write-back raises key_err", tb.lost_commands - before, 1);
  tb.pulse_commit();
  tb.check(tb.root->rpk_keystore__DOT__sel_reg == sel_before, "shadow pair not selected",
           tb.root->rpk_keystore__DOT__sel_reg, sel_before);
  tb.pulse_job_end();
  tb.wait_idle();
  for (int s : {0, 2, 3}) tb.check(tb.slot_clear(s), "zeroized slot is zero");
  tb.command(ks::kOpSec, true, tb.job(1));
  tb.pulse_job_end();
  tb.check_status("status after the refused write-back");

  // the same with the failed job's drop
  jobs.clear();
  spend_allowance(tb, cls, jobs);
  sel_before = tb.root->rpk_keystore__DOT__sel_reg;
  before = tb.lost_commands;
  tb.command(ks::kOpPair, true, jobs.back(), kScratch, -1, true);
  tb.check(tb.lost_commands == before + 1, "refused write-back raises key_err", tb.lost_commands - before, 1);
  tb.pulse_drop();
  tb.pulse_job_end();
  tb.check(tb.root->rpk_keystore__DOT__sel_reg == sel_before, "dropped pair not selected",
           tb.root->rpk_keystore__DOT__sel_reg, sel_before);
  tb.wait_idle();
  tb.command(ks::kOpSec, true, tb.job(1));
  tb.pulse_job_end();

  // a zeroize of the job's own slot in the middle of the refused write-back is not flagged
  jobs.clear();
  spend_allowance(tb, cls, jobs);
  refused = 0;
  tb.command(ks::kOpPair, true, jobs.back(), kScratch, -1, false, [&](int n, bool) {
    if (tb.root->rpk_keystore__DOT__pw_valid_reg && (tb.root->rpk_keystore__DOT__ram_held & 1)) ++refused;
    if (n == pair_words / 2) tb.zeroize_next = 1u << 1;
  });
  tb.model.zeroize(1);
  tb.check(refused > 0, "own-slot case met the held ram", refused, 1);
  tb.pulse_commit();
  tb.pulse_job_end();
  tb.wait_idle();
  tb.check(tb.slot_clear(1), "own slot zeroized during its write-back is zero");
  tb.check_status("status after the own-slot zeroize");

  // own slot zeroized during its write-back with the allowance unspent
  tb.load_key(1, rsa(tb, cls));
  tb.wait_idle();
  ks::Job j = tb.job(1);
  tb.command(ks::kOpSec, true, j);
  fill_pair(tb, cls);
  tb.command(ks::kOpPair, true, j, kScratch, -1, false, [&](int n, bool) {
    if (n == 8) tb.zeroize_next = 1u << 1;
  });
  tb.model.zeroize(1);
  tb.pulse_commit();
  tb.pulse_job_end();
  tb.wait_idle();
  tb.check(tb.slot_clear(1), "own slot zeroized during its write-back is zero");
  tb.check_status("status after the pair refusal tests");
}

// One upset of a refusal rail in the cycle in which the done's key_err is formed. Either rail alone
// still fails the command, fault_state rises, and the pair is not selected. Without a refusal an upset
// fails a good command, which the alarm then explains.
void test_refusal_upsets(Bench& tb) {
  std::printf("upsets of the held refusal\n");
  const int cls = 3;
  auto* r = tb.root;
  struct Upset {
    const char* name;
    bool refused;
    bool complement;
  };
  const Upset upsets[] = {
      {"refusal cleared on the true rail", true, false},
      {"refusal cleared on the complement rail", true, true},
      {"refusal set on the true rail", false, false},
      {"refusal set on the complement rail", false, true},
  };
  for (const Upset& u : upsets) {
    std::printf("  %s\n", u.name);
    tb.wait_idle();
    std::vector<ks::Job> jobs;
    ks::Job j;
    if (u.refused) {
      spend_allowance(tb, cls, jobs);
      j = jobs.back();
    } else {
      tb.load_key(1, rsa(tb, cls));
      tb.wait_idle();
      j = tb.job(1);
      tb.command(ks::kOpSec, true, j);
      fill_pair(tb, cls);
    }
    uint8_t sel_before = r->rpk_keystore__DOT__sel_reg;
    uint8_t* rail = u.complement ? &r->rpk_keystore__DOT__lost_n_reg : &r->rpk_keystore__DOT__lost_reg;
    int lost_before = tb.lost_commands;
    int faults_before = tb.state_faults;
    bool held = false;
    bool flipped = false;
    tb.command(ks::kOpPair, true, j, kScratch, -1, true, [&](int, bool) {
      if (flipped || r->rpk_keystore__DOT__remain_reg != 1) return;
      held = r->rpk_keystore__DOT__lost_reg && !r->rpk_keystore__DOT__lost_n_reg;
      *rail ^= 1;
      flipped = true;
    });
    tb.check(flipped, "rail flipped before the done");
    tb.check(held == u.refused, "refusal held on both rails before the flip", held, u.refused);
    tb.check(tb.lost_commands == lost_before + 1, "the command fails with key_err after the upset",
             tb.lost_commands - lost_before, 1);
    tb.check(tb.state_faults > faults_before, "rail mismatch raises fault_state", tb.state_faults - faults_before, 1);
    if (u.refused) {
      tb.pulse_commit();
    } else {
      tb.pulse_drop();
    }
    tb.check(r->rpk_keystore__DOT__sel_reg == sel_before, "pair not selected after the upset",
             r->rpk_keystore__DOT__sel_reg, sel_before);

    // the rail restored, the mismatch ends
    *rail ^= 1;
    tb.steps(2);
    int settled = tb.state_faults;
    tb.steps(5);
    tb.check(tb.state_faults == settled, "fault_state clears with the mismatch");
    tb.pulse_job_end();
    tb.wait_idle();
    tb.command(ks::kOpSec, true, tb.job(1));
    tb.pulse_job_end();
    tb.check_status("status after the refusal upset");
  }

  // the pair refusal cleared on its true rail between the done and the commit
  tb.wait_idle();
  std::vector<ks::Job> jobs;
  spend_allowance(tb, cls, jobs);
  uint8_t sel_before = r->rpk_keystore__DOT__sel_reg;
  int lost_before = tb.lost_commands;
  tb.command(ks::kOpPair, true, jobs.back(), kScratch, -1, true);
  tb.check(tb.lost_commands == lost_before + 1, "refused write-back raises key_err", tb.lost_commands - lost_before, 1);
  tb.check(r->rpk_keystore__DOT__pair_bad_reg == 1, "pair refusal held", r->rpk_keystore__DOT__pair_bad_reg, 1);
  int faults_before = tb.state_faults;
  r->rpk_keystore__DOT__pair_bad_reg ^= 1;
  tb.pulse_commit();
  tb.step();
  tb.check(r->rpk_keystore__DOT__sel_reg == sel_before, "pair not selected with one rail of its refusal",
           r->rpk_keystore__DOT__sel_reg, sel_before);
  tb.check(tb.state_faults > faults_before, "pair refusal mismatch raises fault_state", tb.state_faults - faults_before,
           1);
  r->rpk_keystore__DOT__pair_bad_reg ^= 1;
  tb.pulse_job_end();
  tb.wait_idle();
  tb.command(ks::kOpSec, true, tb.job(1));
  tb.pulse_job_end();
  tb.check_status("status after the pair refusal upset");
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Bench tb;
  tb.idle();
  test_reset(tb);
  test_loads(tb);
  test_bad_loads(tb);
  test_reset_in_load(tb);
  test_zeroize(tb);
  test_zeroize_again(tb);
  test_commands(tb);
  test_pair(tb);
  test_lock(tb);
  test_sweep_beside_copy(tb);
  test_copy_beside_zeroize(tb);
  test_forced_over_erase(tb);
  test_lock_shown(tb);
  test_faults(tb);
  test_ecc(tb);
  test_copy_ends_allowance(tb);
  test_pair_refused(tb);
  test_refusal_upsets(tb);
  tb.dut->final();
  std::printf("%s: %d checks, %d failures\n", tb.failures ? "FAILED" : "PASSED", tb.checks,
              tb.failures);
  return tb.failures ? 1 : 0;
}
