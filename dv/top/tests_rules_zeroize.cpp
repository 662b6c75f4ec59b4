#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "jobs.h"
#include "keys_slots.h"
#include "tests.h"

#ifdef RPK_FAULT_BUILD
#include "keys_fault.h"
#include "verilated.h"
#include "vpi_user.h"
#endif

namespace rpk {

namespace {

#ifdef RPK_FAULT_BUILD

constexpr uint64_t kSlotZeroizeBound = 2612;
constexpr unsigned kSlotWords = 512;
constexpr unsigned kOpmemWords = 2048;
constexpr unsigned kPairBank0 = 256;
constexpr unsigned kPairBank1 = 384;
constexpr uint16_t kRingAbortingBit = 1u << 2;
constexpr uint64_t kSlotJobTimeout = 1'500'000;

const char* const kParityPoint = "u_regs.base_par_reg";
const char* const kMonitorZeroize = "u_fault_mon.zeroize_reg";

std::string plusarg(const char* name, const char* fallback) {
  std::string match = Verilated::threadContextp()->commandArgsPlusMatch(name);
  std::string prefix = std::string("+") + name;
  return match.size() > prefix.size() ? match.substr(prefix.size()) : fallback;
}

bool read_probes(Bench& b, std::vector<ZeroizeProbe>* probes) {
  std::string error;
  bool read = read_zeroize_probes(plusarg("zeroize-probes=", "dv/tests/cases/zeroize_probes.txt"), probes, &error);
  return b.check(read, "%s", error.c_str());
}

// a row of the fault point list, by its register
const FaultPoint* fault_point(Bench& b, const std::string& name) {
  static std::vector<FaultPoint> points;
  if (points.empty()) {
    std::string error;
    bool read = read_fault_points(plusarg("fault-points=", "dv/tests/cases/fault_points.txt"), &points, &error);
    if (!b.check(read, "%s", error.c_str())) return nullptr;
  }
  for (const FaultPoint& point : points)
    if (point.name == name) return &point;
  b.check(false, "'%s' is not a row of the fault point list", name.c_str());
  return nullptr;
}

Signal named(Bench& b, const std::string& name) {
  Signal signal;
  b.check(signal.resolve(name), "'%s' does not resolve in the built model", name.c_str());
  return signal;
}

// reset, zeroization and the rings enabled, with the checkers on and no alarm expected
void fresh(Bench& b, unsigned rings = 1) {
  start(b, rings);
  Verilated::threadContextp()->assertOn(true);
  b.alarm_expected = false;
  b.check_spans = true;
  b.keys().gap = 0;
  for (SlotKey& slot : b.model.slots) slot = SlotKey{};
}

// every store of the probe list that does not read zero, each reported
unsigned stores_set(Bench& b, const std::vector<ZeroizeProbe>& probes, const char* when) {
  unsigned set = 0;
  for (const ZeroizeProbe& probe : probes) {
    Signal store;
    if (!b.check(store.resolve(probe.name), "zeroize probe line %u: '%s' does not resolve", probe.line,
                 probe.name.c_str())) {
      set++;
      continue;
    }
    std::string first_set;
    if (store.zero(probe, &first_set)) continue;
    set++;
    b.check(false, "%s: %s (%s) not zero: %s", when, probe.name.c_str(), probe.description.c_str(),
            first_set.c_str());
  }
  return set;
}

// the key store keeps slots 0 to 3 in ram 0 and 4 to 7 in ram 1, slot s from word 512 (s mod 4), each word
// split over two macros
class KeyStoreView {
 public:
  bool open(Bench& b) {
    for (unsigned ram = 0; ram < 2; ram++)
      for (unsigned col = 0; col < 2; col++) {
        Signal signal;
        std::string name = "u_keystore.u_mem.gen_ram[" + std::to_string(ram) +
                           "].u_ram.gen_macro.gen_row[0].gen_col[" + std::to_string(col) + "].u_macro.mem";
        if (!b.check(signal.resolve(name), "'%s' does not resolve", name.c_str())) return false;
        macro_[ram][col] = vpi_handle_by_name(const_cast<PLI_BYTE8*>(signal.path().c_str()), nullptr);
        if (!b.check(macro_[ram][col] != nullptr, "'%s' has no handle", name.c_str())) return false;
      }
    for (unsigned ram = 0; ram < 2; ram++) {
      std::string name = "u_keystore.u_mem.gen_ram[" + std::to_string(ram) + "].active_reg";
      if (!b.check(active_[ram].resolve(name), "'%s' does not resolve", name.c_str())) return false;
    }
    return true;
  }

  // words of slot s in [low, high) with a bit set in either macro
  unsigned set_words(unsigned slot, unsigned low, unsigned high, unsigned* first = nullptr) const {
    unsigned count = 0;
    for (unsigned offset = low; offset < high; offset++) {
      unsigned index = kSlotWords * (slot % 4) + offset;
      bool set = false;
      for (unsigned col = 0; col < 2 && !set; col++) {
        // a word that cannot be read counts as set, so that a slot never reads clear by default
        vpiHandle word = vpi_handle_by_index(macro_[slot / 4][col], PLI_INT32(index));
        s_vpi_value value;
        value.format = vpiBinStrVal;
        value.value.str = nullptr;
        if (word) vpi_get_value(word, &value);
        set = !value.value.str || std::string(value.value.str).find_first_not_of('0') != std::string::npos;
      }
      if (set && count++ == 0 && first) *first = offset;
    }
    return count;
  }

  bool sweeping() const { return active_[0].low_bits() || active_[1].low_bits(); }

 private:
  vpiHandle macro_[2][2] = {};
  Signal active_[2];
};

// a slot must read zero over all its words, the shadow pair included
bool slot_clear(Bench& b, const KeyStoreView& store, unsigned slot, const char* when) {
  unsigned first = 0;
  unsigned set = store.set_words(slot, 0, kSlotWords, &first);
  return b.check(set == 0, "%s: slot %u holds %u non-zero words, first at word %u", when, slot, set, first);
}

// a loaded slot holds key words and its loaded pair, and a slot that passed a job its shadow pair as well
void expect_slot_loaded(Bench& b, const KeyStoreView& store, unsigned slot, bool shadow, const char* when) {
  b.check(store.set_words(slot, 0, kPairBank0) > 0, "%s: slot %u key words read zero", when, slot);
  b.check(store.set_words(slot, kPairBank0, kPairBank1) > 0, "%s: slot %u pair bank 0 reads zero", when, slot);
  if (shadow)
    b.check(store.set_words(slot, kPairBank1, kSlotWords) > 0, "%s: slot %u pair bank 1 reads zero", when, slot);
}

// sets a bit of the slot's last word, which a class 1 key leaves at zero, so that only a sweep over the whole slot
// clears it
void mark_last_word(Bench& b, unsigned slot) {
  unsigned index = kSlotWords * (slot % 4) + kSlotWords - 1;
  Signal word = named(b, "u_keystore.u_mem.gen_ram[" + std::to_string(slot / 4) +
                             "].u_ram.gen_macro.gen_row[0].gen_col[0].u_macro.mem[" + std::to_string(index) + "]");
  std::string error, first_set;
  if (word.resolved() && word.zero(&first_set)) b.check(word.flip({0}, &error), "%s", error.c_str());
}

bool load(Bench& b, uint8_t slot, const std::vector<uint64_t>& words, const std::vector<bool>& secret = {}) {
  size_t id = b.keys().load(slot, words, secret);
  bool done = b.wait_until([&] { return b.keys().loads[id].finished; }, 8 * words.size() + 4 * reg::kZeroizeBound);
  if (!b.check(done, "slot %u load took %zu of %zu words", slot, b.keys().loads[id].sent, words.size()))
    b.keys().drop();
  b.tick(2);
  return done;
}

// an RSA key loaded into a slot, shared with the model that predicts the slot's jobs
bool load_rsa(Bench& b, uint8_t slot, const RsaCrtKey& key) {
  b.keys().watch(key.refreshed_pair_words(8));
  if (!load(b, slot, key.words(), key.secret_words())) return false;
  SlotKey& shared = b.model.slots[slot];
  shared = SlotKey{};
  shared.valid = true;
  shared.type = kKeyRsaCrt;
  shared.cls = uint8_t(key.cls());
  std::vector<uint8_t> block = key.inline_block();
  size_t at = 0;
  auto take = [&block, &at](size_t bytes) {
    std::vector<uint8_t> field(block.begin() + long(at), block.begin() + long(at + bytes));
    at += bytes;
    return field;
  };
  size_t half = 32 * key.cls(), full = 64 * key.cls();
  shared.p = take(half);
  shared.q = take(half);
  shared.dp = take(half);
  shared.dq = take(half);
  shared.qinv = take(half);
  shared.n = take(full);
  shared.e = take(16);
  shared.am = take(full);
  shared.bm = take(full);
  return true;
}

Job* place_crt(Bench& b, unsigned r, uint8_t slot, const RsaCrtKey& key) {
  std::vector<uint8_t> message = key.random_message(b.rng());
  uint64_t src0 = b.alloc(r, message.size());
  uint64_t dst = b.alloc(r, message.size());
  b.put(src0, message);
  std::vector<uint8_t> stale(message.size());
  for (auto& byte : stale) byte = uint8_t(b.rng()() | 1);
  b.put(dst, stale);
  Descriptor desc;
  desc.opcode = kOpRsaPrivateCrt;
  desc.cls = uint8_t(key.cls());
  desc.flags = 0;
  desc.slot = slot;
  desc.tag = uint32_t(b.rng()());
  desc.keyptr = src0;
  desc.src0 = src0;
  desc.dst = dst;
  return b.place(r, desc);
}

// a slot job that passes, so that its refreshed pair fills the slot's shadow bank
void fill_shadow(Bench& b, uint8_t slot, const RsaCrtKey& key) {
  Job* job = place_crt(b, 0, slot, key);
  run(b, 0, 1, kSlotJobTimeout);
  b.check(job->done && job->code == kOk, "job on slot %u posted %s, OK expected", slot,
          job->done ? code_name(job->code) : "nothing");
}

// a register write, taken as requested in the cycle of its write response, since the slave changes nothing
// before it answers; returns that cycle
uint64_t request(Bench& b, uint16_t addr, uint32_t data) {
  while (b.axil().busy()) b.tick();
  uint64_t issued = b.cycle();
  b.axil().start_write(addr, data);
  bool answered = b.wait_until([&] { return !b.axil().busy() && b.axil().write_done_cycle >= issued; }, 200);
  b.check(answered && b.axil().write_resp == kRespOkay, "write of 0x%03x not answered OKAY", addr);
  return b.axil().write_done_cycle;
}

// flips a listed fault point and returns the cycle in which the alarm rose, 0 when it did not
uint64_t raise_alarm(Bench& b, const char* name, unsigned within = reg::kZeroizeBound) {
  const FaultPoint* point = fault_point(b, name);
  if (!point) return 0;
  Signal target = named(b, point->name);
  if (!target.resolved()) return 0;
  b.alarm_expected = true;
  std::string error;
  if (!b.check(target.flip(point->bits, &error), "%s", error.c_str())) return 0;
  bool alarmed = b.wait_until(
      [&] {
        if (b.alarm()) return true;
        b.keys().ready_seen = false;
        return false;
      },
      within);
  if (!b.check(alarmed, "no alarm within %u cycles of the flip of %s", within, name)) return 0;
  b.check(b.alarm_cause() == point->cause, "flip of %s: alarm_cause 0x%02x, 0x%02x expected", name, b.alarm_cause(),
          point->cause);
  return b.alarm_rise();
}

// the jobs in flight at the alarm end with FAULT
void expect_fault(Bench& b) {
  b.check_spans = false;
  for (Job* job : b.in_flight()) {
    job->pred.code = kFault;
    job->abort_allowed = false;
  }
}

// the bench counts each destination beat once, so a destination written again after the alarm is counted once
struct RewriteCount {
  RewriteCount(Bench& b, Job* job) : memory_(b.memory()), previous_(b.memory().on_write_beat) {
    auto previous = previous_;
    memory_.on_write_beat = [&b, job, previous](uint64_t cycle, uint64_t addr, const uint8_t* data, uint16_t strobe) {
      if (b.alarm() && job->pred.dst.holds_beat(addr)) {
        auto it = job->dst_count.find(addr);
        if (it != job->dst_count.end() && it->second > 0) it->second--;
      }
      previous(cycle, addr, data, strobe);
    };
  }
  RewriteCount(const RewriteCount&) = delete;
  RewriteCount& operator=(const RewriteCount&) = delete;
  ~RewriteCount() { memory_.on_write_beat = previous_; }

 private:
  AxiMemory& memory_;
  std::function<void(uint64_t, uint64_t, const uint8_t*, uint16_t)> previous_;
};

// a fault of the fault monitor's own rails after the alarm

// Each round raises the alarm with a parity upset, waits for its zeroization to end, or for 1,000 cycles of it,
// sets a bit in a word of several stores that the sweeps have passed, then flips one rail of the fault monitor.
// The alarm must stay high in every cycle, the cause must stay that of the first fault unless the flipped rail is
// the cause's own, every store of the probe list must read zero within the zeroization bound of the flip, and
// every slot's generation must advance again. The round without a flip shows that the set words stay set without
// a second zeroization.
constexpr uint64_t kRefaultDuring = 1000;
const char* const kMonitorRails[] = {"",
                                     "u_fault_mon.alarm_reg",
                                     "u_fault_mon.alarm_n_reg",
                                     "u_fault_mon.zeroize_reg",
                                     "u_fault_mon.zeroize_n_reg",
                                     "u_fault_mon.hold_reg",
                                     "u_fault_mon.hold_n_reg",
                                     "u_fault_mon.cause_reg",
                                     "u_fault_mon.cause_n_reg"};
const char* const kDeposits[] = {
    "u_keystore.u_mem.gen_ram[0].u_ram.gen_macro.gen_row[0].gen_col[0].u_macro.mem[5]",
    "u_keystore.u_mem.gen_ram[1].u_ram.gen_macro.gen_row[0].gen_col[1].u_macro.mem[300]",
    "u_opmem.gen_bank[0].u_ram.gen_macro.gen_row[0].gen_col[0].u_macro.mem[17]",
    "u_opmem.gen_bank[1].u_ram.gen_macro.gen_row[0].gen_col[0].u_macro.mem[100]",
    "u_arith.u_mm1.op_x_reg",
    "u_arith.u_mm0.acc_sum_reg",
};

void refault_round(Bench& b, const std::vector<ZeroizeProbe>& probes, const std::string& rail, bool during) {
  fresh(b);
  std::string label = (rail.empty() ? std::string("no flip") : rail) + (during ? " during" : " after");
  const char* what = label.c_str();
  Signal alarm = named(b, "alarm"), cause = named(b, "alarm_cause"), zeroize = named(b, kMonitorZeroize);
  if (!alarm.resolved() || !cause.resolved() || !zeroize.resolved()) return;

  uint64_t rise = raise_alarm(b, kParityPoint);
  if (!rise) return;
  uint64_t first_cause = cause.low_bits();
  if (during) {
    b.tick(unsigned(rise + kRefaultDuring - b.cycle()));
  } else {
    bool ended = b.wait_until([&] { return zeroize.low_bits() == 0; }, reg::kZeroizeBound + 100);
    b.check(ended && b.cycle() <= rise + reg::kZeroizeBound + 1, "%s: the alarm's zeroization lasted %llu cycles",
            what, (unsigned long long)(b.cycle() - rise));
    b.tick(50);
    stores_set(b, probes, "after the alarm's zeroization");
  }
  uint32_t generation[kSlots];
  for (unsigned s = 0; s < kSlots; s++) generation[s] = b.read(uint16_t(reg::kSlotStatus + 4 * s)) >> 16;

  // the registers of the multipliers are held at zero while a zeroization runs, so only words of the memories
  // are set during one
  std::vector<Signal> deposits;
  for (const char* name : kDeposits) {
    if (during && std::string(name).find("u_macro.mem") == std::string::npos) continue;
    Signal word = named(b, name);
    std::string error;
    if (!word.resolved() || !b.check(word.flip({0}, &error), "%s", error.c_str())) return;
    deposits.push_back(word);
  }
  std::string first_set;
  unsigned set = 0;
  for (const Signal& word : deposits) set += !word.zero(&first_set);
  b.check(set == deposits.size(), "%s: %zu of %zu words set before the flip", what, size_t(set), deposits.size());
  if (during) b.check(zeroize.low_bits() != 0, "%s: the alarm's zeroization ended before the flip", what);

  KeyStoreView store;
  if (!store.open(b)) return;
  b.keys().ready_seen = false;
  b.tick();
  bool open_before = b.keys().ready_seen;

  // the monitor's checkers hold the alarm's own invariants, which the flipped rail breaks
  Verilated::threadContextp()->assertOn(false);
  uint64_t flipped = b.cycle();
  if (!rail.empty()) {
    Signal target = named(b, rail);
    std::string error;
    if (!target.resolved() || !b.check(target.flip({0}, &error), "%s", error.c_str())) return;
  }
  bool cause_rail = rail.find("cause") != std::string::npos;
  uint64_t low_cycles = 0, cause_changes = 0, rezeroize = 0, zeroize_end = 0, reopened = 0;
  while (b.cycle() < flipped + reg::kZeroizeBound) {
    // the port is judged from the cycle after the flip
    if (b.cycle() <= flipped + 1) b.keys().ready_seen = false;
    b.tick();
    if (!alarm.low_bits()) low_cycles++;
    if (cause.low_bits() != first_cause) cause_changes++;
    if (!rezeroize && zeroize.low_bits()) rezeroize = b.cycle();
    if (zeroize.low_bits()) zeroize_end = b.cycle();
    if (reopened || b.cycle() <= flipped + 1 || !b.keys().ready_seen || rail.empty()) continue;
    // the key port opens again only once the second zeroization is complete
    reopened = b.keys().first_ready;
    std::string when = rail + ": s_key_ready high again";
    b.check(!zeroize.low_bits() && !store.sweeping(), "%s with the zeroize or a key store sweep active",
            when.c_str());
    stores_set(b, probes, when.c_str());
  }
  if (!rail.empty() && open_before)
    b.info("%s: s_key_ready high before the flip, low from the cycle after it until %s", what,
           reopened ? ("+" + std::to_string(reopened - flipped)).c_str() : "the bound");
  unsigned kept = 0;
  std::string left;
  for (const Signal& word : deposits)
    if (!word.zero(&first_set)) {
      kept++;
      left += " " + word.path();
    }
  if (rail.empty()) {
    b.info("no flip: %u of %zu set words still set %llu cycles later:%s", kept, deposits.size(),
           (unsigned long long)reg::kZeroizeBound, left.c_str());
    b.check(kept == deposits.size(), "without a flip %zu set words were cleared, so the rounds cannot tell a "
            "second zeroization", deposits.size() - kept);
    return;
  }
  b.info("%s: flipped at cycle %llu, %llu cycles after the alarm, the monitor's zeroize high from +%lld to +%lld, "
         "%u of %zu set words left%s", what, (unsigned long long)flipped, (unsigned long long)(flipped - rise),
         rezeroize ? (long long)(rezeroize - flipped) : -1ll, zeroize_end ? (long long)(zeroize_end - flipped) : -1ll,
         kept, deposits.size(), left.c_str());
  b.check(low_cycles == 0, "%s: alarm low in %llu cycles after the flip", what, (unsigned long long)low_cycles);
  if (cause_rail)
    b.info("%s: alarm_cause 0x%02llx after the flip, 0x%02llx before", what, (unsigned long long)cause.low_bits(),
           (unsigned long long)first_cause);
  else
    b.check(cause_changes == 0, "%s: alarm_cause left 0x%02llx in %llu cycles after the flip", what,
            (unsigned long long)first_cause, (unsigned long long)cause_changes);
  stores_set(b, probes, (rail + ": " + std::to_string(reg::kZeroizeBound) + " cycles after the flip").c_str());
  uint32_t alarm_reg = b.read(reg::kAlarm);
  b.check((alarm_reg & 1) == 1, "%s: ALARM 0x%08x, ON expected", what, alarm_reg);
  for (unsigned s = 0; s < kSlots; s++) {
    uint32_t status = b.read(uint16_t(reg::kSlotStatus + 4 * s));
    b.check(status >> 16 == ((generation[s] + 1) & 0xffff) && (status & 0xfff7) == 0,
            "%s: SLOT_STATUS[%u] 0x%08x, empty with generation %u expected after the second zeroization", what, s,
            status, (generation[s] + 1) & 0xffff);
  }
}

void monitor_refault(Bench& b) {
  std::vector<ZeroizeProbe> probes;
  if (!read_probes(b, &probes)) return;
  for (const char* rail : kMonitorRails) refault_round(b, probes, rail, false);
  fresh(b);
}

void monitor_refault_during(Bench& b) {
  std::vector<ZeroizeProbe> probes;
  if (!read_probes(b, &probes)) return;
  for (const char* rail : kMonitorRails) refault_round(b, probes, rail, true);
  fresh(b);
}

// faults of several causes in one cycle

struct Flip {
  const FaultPoint* point;
  uint64_t offset;
};

struct Arrival {
  uint64_t rise = 0;
  unsigned cause = 0;
};

// An RSA_PUBLIC job of class 1 alone, with the flips made at their offsets from t0 in its sequencer. Returns the
// alarm's rise, as an offset from t0, and its cause.
Arrival cause_run(Bench& b, std::vector<Flip> flips) {
  Arrival out;
  fresh(b);
  RsaJob job = place_rsa(b, 0, 1, random_rsa(b.rng(), 1));
  b.doorbell(0, 1);
  if (!b.check(b.wait_until([&] { return job.job->fetched; }, 4000), "job never fetched")) return out;
  uint64_t t0 = job.job->t0;
  std::sort(flips.begin(), flips.end(), [](const Flip& x, const Flip& y) { return x.offset < y.offset; });
  b.alarm_expected = true;
  for (const Flip& flip : flips) {
    if (!b.check(t0 + flip.offset >= b.cycle(), "offset %llu has passed", (unsigned long long)flip.offset))
      return out;
    b.tick(unsigned(t0 + flip.offset - b.cycle()));
    if (!b.check(!b.alarm(), "alarm before the flip of %s", flip.point->name.c_str())) return out;
    Signal target = named(b, flip.point->name);
    std::string error;
    if (!target.resolved() || !b.check(target.flip(flip.point->bits, &error), "%s", error.c_str())) return out;
  }
  if (!b.check(b.wait_until([&] { return b.alarm(); }, reg::kZeroizeBound), "no alarm after the flips")) return out;
  out.rise = b.alarm_rise() - t0;
  out.cause = b.alarm_cause();
  expect_fault(b);
  return out;
}

// offsets that make the faults of every point reach the monitor in one cycle, from runs of each point alone;
// false when a point cannot be brought to the common cycle
bool align(Bench& b, const std::vector<const FaultPoint*>& points, uint64_t base, std::vector<Flip>* flips,
           uint64_t* rise) {
  std::vector<uint64_t> alone;
  for (const FaultPoint* point : points) {
    Arrival run = cause_run(b, {{point, base}});
    b.check(run.cause == point->cause, "%s alone: cause 0x%02x, 0x%02x expected", point->name.c_str(), run.cause,
            point->cause);
    if (!run.rise) return false;
    alone.push_back(run.rise);
    b.info("%s alone at t0 + %llu: alarm at t0 + %llu, cause 0x%02x", point->name.c_str(), (unsigned long long)base,
           (unsigned long long)run.rise, run.cause);
  }
  *rise = *std::max_element(alone.begin(), alone.end());
  flips->clear();
  for (size_t i = 0; i < points.size(); i++) {
    uint64_t offset = base + *rise - alone[i];
    for (unsigned attempt = 0; attempt < 4 && alone[i] != *rise; attempt++) {
      Arrival run = cause_run(b, {{points[i], offset}});
      if (!run.rise) return false;
      if (run.rise == *rise) break;
      offset = uint64_t(int64_t(offset) + int64_t(*rise) - int64_t(run.rise));
    }
    Arrival check = cause_run(b, {{points[i], offset}});
    if (!b.check(check.rise == *rise, "%s cannot be brought to an alarm at t0 + %llu (t0 + %llu from a flip at "
                 "t0 + %llu)", points[i]->name.c_str(), (unsigned long long)*rise, (unsigned long long)check.rise,
                 (unsigned long long)offset))
      return false;
    flips->push_back({points[i], offset});
  }
  return true;
}

void cause_order(Bench& b) {
  fresh(b);
  uint64_t base = 0;
  {
    RsaJob job = place_rsa(b, 0, 1, random_rsa(b.rng(), 1));
    b.doorbell(0, 1);
    b.wait_until([&] { return job.job->fetched; }, 4000);
    const JobPrediction& q = job.job->pred;
    base = q.fill + q.val + q.seq / 2;
    b.wait_jobs(rsa_timeout(1, 1));
  }
  const FaultPoint* state = fault_point(b, "u_expseq.state_n_reg");
  const FaultPoint* desc = fault_point(b, "u_desc.state_n_reg");
  const FaultPoint* counter = fault_point(b, "u_expseq.up_reg");
  const FaultPoint* parity = fault_point(b, kParityPoint);
  if (!state || !desc || !counter || !parity) return;

  const std::vector<std::vector<const FaultPoint*>> sets = {
      {state, parity}, {counter, parity}, {desc, counter}, {state, counter, parity}};
  for (const auto& set : sets) {
    std::vector<Flip> flips;
    uint64_t rise = 0;
    std::string names;
    unsigned lowest = 0xff;
    for (const FaultPoint* point : set) {
      names += (names.empty() ? "" : ", ") + point->name;
      lowest = std::min(lowest, point->cause);
    }
    if (!align(b, set, base, &flips, &rise)) continue;
    Arrival together = cause_run(b, flips);
    b.info("%s together: alarm at t0 + %llu, cause 0x%02x", names.c_str(), (unsigned long long)together.rise,
           together.cause);
    b.check(together.rise == rise, "%s together: alarm at t0 + %llu, t0 + %llu expected", names.c_str(),
            (unsigned long long)together.rise, (unsigned long long)rise);
    b.check(together.cause == lowest, "%s together: alarm_cause 0x%02x, the lowest 0x%02x expected", names.c_str(),
            together.cause, lowest);

    // the higher cause one cycle ahead is the first fault, and keeps its code
    if (set.size() != 2) continue;
    const Flip& high = flips[0].point->cause > flips[1].point->cause ? flips[0] : flips[1];
    const Flip& low = &high == &flips[0] ? flips[1] : flips[0];
    Arrival ahead = cause_run(b, {{high.point, high.offset - 1}});
    if (ahead.rise != rise - 1) {
      b.info("%s one cycle early raises the alarm at t0 + %llu, so the order round is left out",
             high.point->name.c_str(), (unsigned long long)ahead.rise);
      continue;
    }
    Arrival ordered = cause_run(b, {{high.point, high.offset - 1}, low});
    b.info("%s a cycle ahead of %s: alarm at t0 + %llu, cause 0x%02x", high.point->name.c_str(),
           low.point->name.c_str(), (unsigned long long)ordered.rise, ordered.cause);
    b.check(ordered.rise == rise - 1 && ordered.cause == high.point->cause,
            "%s a cycle ahead of %s: alarm at t0 + %llu cause 0x%02x, t0 + %llu and 0x%02x expected",
            high.point->name.c_str(), low.point->name.c_str(), (unsigned long long)ordered.rise, ordered.cause,
            (unsigned long long)(rise - 1), high.point->cause);
  }
  fresh(b);
}

// the rewrite after the alarm

enum class Hold { kNone, kWriteResponses, kReadData };

// An RSA_PUBLIC job of class 4 takes a parity upset at its first result beat, or in its fill with a read
// outstanding. Its destination must be written with zeros from its first beat, with the first write address of
// those zeros valid only after the fault monitor's zeroize has fallen and no read or write is outstanding. With a
// hold the memory keeps every write response, or every read beat, from the alarm until 400 cycles past the
// zeroization bound, so that the master is the later of the two.
void rewrite_round(Bench& b, const std::vector<ZeroizeProbe>& probes, Hold hold) {
  fresh(b);
  const char* what = hold == Hold::kNone             ? "drain, responses free"
                     : hold == Hold::kWriteResponses ? "drain, write responses held"
                                                     : "fill, read data held";
  Signal zeroize = named(b, kMonitorZeroize);
  if (!zeroize.resolved()) return;
  RsaJob placed = place_rsa(b, 0, 4, random_rsa(b.rng(), 4));
  Job* job = placed.job;
  RewriteCount count(b, job);
  uint64_t first_beat = 0;
  auto previous_beat = b.memory().on_write_beat;
  b.memory().on_write_beat = [&, previous_beat](uint64_t cycle, uint64_t addr, const uint8_t* data, uint16_t strobe) {
    if (!first_beat && strobe && job->pred.dst.holds_beat(addr)) first_beat = cycle;
    previous_beat(cycle, addr, data, strobe);
  };
  uint64_t rewrite = 0;
  unsigned stores_at_rewrite = ~0u;
  bool zeroize_at_rewrite = true;
  auto previous_addr = b.memory().on_write_addr;
  b.memory().on_write_addr = [&, previous_addr](uint64_t cycle, uint64_t valid_cycle, uint64_t addr,
                                                unsigned beats) {
    if (!rewrite && b.alarm() && valid_cycle >= b.alarm_rise() && job->pred.dst.holds_beat(addr)) {
      rewrite = valid_cycle;
      zeroize_at_rewrite = zeroize.low_bits() != 0;
      stores_at_rewrite = stores_set(b, probes, "at the rewrite's write address");
    }
    previous_addr(cycle, valid_cycle, addr, beats);
  };

  b.doorbell(0, 1);
  bool reached = hold == Hold::kReadData
                     ? b.wait_until([&] { return job->first_read && b.memory().reads_outstanding() > 0; }, 4000)
                     : b.wait_until([&] { return first_beat != 0; }, rsa_timeout(4, 1));
  uint64_t rise = reached ? raise_alarm(b, kParityPoint, 16) : 0;
  if (b.check(reached && rise, "%s: no alarm at the moment", what)) {
    expect_fault(b);
    b.memory().config.b_stall = hold == Hold::kWriteResponses ? 1.0 : 0;
    b.memory().config.r_stall = hold == Hold::kReadData ? 1.0 : 0;
    unsigned reads_at_alarm = b.memory().reads_outstanding();
    uint64_t zeroize_high = 0, busy = 0, released = 0;
    bool done = b.wait_until(
        [&] {
          uint64_t now = b.cycle() - 1;
          if (zeroize.low_bits()) zeroize_high = now;
          if (!rewrite && (b.memory().reads_outstanding() || b.memory().writes_outstanding())) busy = now;
          if (hold != Hold::kNone && !released && now >= rise + reg::kZeroizeBound + 400) {
            b.memory().config.b_stall = 0;
            b.memory().config.r_stall = 0;
            released = now;
          }
          return job->done;
        },
        4 * reg::kZeroizeBound + rsa_timeout(4, 1));
    b.check(done && job->code == kFault, "%s: job posted %s, FAULT expected", what,
            done ? code_name(job->code) : "nothing");
    b.info("%s: alarm at +%llu from t0 with %u reads outstanding, zeroize fell at +%llu, last transaction at +%llu, "
           "zeros' write address at +%llu", what, (unsigned long long)(rise - job->t0), reads_at_alarm,
           (unsigned long long)(zeroize_high + 1 - rise), (unsigned long long)(busy + 1 - rise),
           (unsigned long long)(rewrite - rise));
    b.check(zeroize_high < rise + reg::kZeroizeBound, "%s: zeroize high %llu cycles after the alarm", what,
            (unsigned long long)(zeroize_high - rise));
    if (b.check(rewrite != 0, "%s: the destination was not written with zeros after the alarm", what)) {
      b.check(rewrite > zeroize_high && !zeroize_at_rewrite, "%s: zeros' address at +%llu, zeroize high until +%llu",
              what, (unsigned long long)(rewrite - rise), (unsigned long long)(zeroize_high - rise));
      b.check(rewrite > busy, "%s: zeros' address at +%llu with a transaction outstanding at +%llu", what,
              (unsigned long long)(rewrite - rise), (unsigned long long)(busy - rise));
      b.check(stores_at_rewrite == 0, "%s: %u stores not zero at the zeros' write address", what, stores_at_rewrite);
      if (hold != Hold::kNone)
        b.check(busy > zeroize_high, "%s: the held responses ended before the zeroization, so the master was not "
                "the later condition", what);
    }
    std::vector<uint8_t> seen = b.get(placed.dst, 256);
    b.check(std::all_of(seen.begin(), seen.end(), [](uint8_t byte) { return byte == 0; }),
            "%s: destination not zeros", what);
  }
  b.memory().config.b_stall = 0;
  b.memory().config.r_stall = 0;
  b.memory().on_write_addr = previous_addr;
  b.memory().on_write_beat = previous_beat;
}

void rewrite_timing(Bench& b) {
  std::vector<ZeroizeProbe> probes;
  if (!read_probes(b, &probes)) return;
  for (Hold hold : {Hold::kNone, Hold::kWriteResponses, Hold::kReadData}) rewrite_round(b, probes, hold);
  fresh(b);
}

// FAULT ahead of ABORTED

// A ring abort while a class 4 RSA_PUBLIC job runs its sequencer, with a second job prefetched and two more
// queued, then the alarm while the abort is in progress: both fetched jobs post FAULT. A descriptor never
// fetched may post ABORTED or nothing.
void ring_abort_round(Bench& b) {
  fresh(b);
  RsaJob running = place_rsa(b, 0, 4, random_rsa(b.rng(), 4));
  RsaJob prefetched = place_rsa(b, 0, 1, random_rsa(b.rng(), 1));
  std::vector<Job*> queued;
  for (unsigned i = 0; i < 2; i++) queued.push_back(place_rsa(b, 0, 1, random_rsa(b.rng(), 1)).job);
  RewriteCount count(b, running.job);
  b.doorbell(0, 4);
  b.wait_until([&] { return running.job->fetched && prefetched.job->fetched; }, 8000);
  const JobPrediction& p = running.job->pred;
  uint64_t target = running.job->t0 + p.fill + p.val + p.seq / 3;
  if (!b.check(prefetched.job->fetched && target > b.cycle(), "ring abort: jobs not placed in time")) return;
  b.tick(unsigned(target - b.cycle()));
  b.abort_ring(0);
  b.tick(200);
  uint32_t status = b.read(reg::ring(0, reg::kRingStatus));
  uint32_t ctrl = b.read(reg::ring(0, reg::kRingCtrl));
  b.check((status & kRingAbortingBit) && (ctrl & reg::kAbort) && !running.job->done,
          "ring abort: STATUS 0x%08x CTRL 0x%08x, the abort is not in progress", status, ctrl);
  uint64_t rise = raise_alarm(b, kParityPoint, 16);
  if (!rise) return;
  expect_fault(b);

  // The prefetched job holds an operand bank, so the alarm's rule has it write zeros over its destination, but it
  // never started because its ring was aborted, so the abort's rule has it write nothing. Either is taken, and
  // the bench holds it to the one its first destination beat shows.
  Job* unstarted = prefetched.job;
  uint64_t fill = unstarted->first_read;
  unsigned rewritten = 0;
  unstarted->first_read = 0;
  std::vector<uint8_t> before = b.get(prefetched.dst, 64);
  auto previous_beat = b.memory().on_write_beat;
  b.memory().on_write_beat = [&, previous_beat](uint64_t cycle, uint64_t addr, const uint8_t* data, uint16_t strobe) {
    if (unstarted->pred.dst.holds_beat(addr)) {
      unstarted->first_read = fill;
      rewritten++;
    }
    previous_beat(cycle, addr, data, strobe);
  };
  b.wait_until([&] { return running.job->done && prefetched.job->done; }, 4 * reg::kZeroizeBound + rsa_timeout(4, 1));
  b.memory().on_write_beat = previous_beat;
  for (Job* job : {running.job, prefetched.job})
    b.check(job->done && job->code == kFault, "ring abort then alarm: ring 0 job %u posted %s, FAULT expected",
            job->k, job->done ? code_name(job->code) : "nothing");
  std::vector<uint8_t> after = b.get(prefetched.dst, 64);
  bool zeros = std::all_of(after.begin(), after.end(), [](uint8_t byte) { return byte == 0; });
  b.info("ring abort then alarm: the prefetched job wrote %u destination beats, destination %s", rewritten,
         after == before ? "unchanged" : zeros ? "zeros" : "changed");
  b.check(after == before || zeros, "ring abort then alarm: the prefetched job's destination is neither unchanged "
          "nor zeros");
  b.tick(4000);
  for (Job* job : queued)
    b.info("ring abort then alarm: descriptor %u, never fetched, posted %s", job->k,
           job->done ? code_name(job->code) : "nothing");
}

// An engine abort while a class 4 RSA_PUBLIC job runs its sequencer with a second job prefetched, then the alarm
// while ABORTING is set. No job may post ABORTED, and a job that posts must post FAULT. The bench is not told of
// the abort, so that it holds the jobs to the alarm's rules.
void engine_abort_round(Bench& b, unsigned delay) {
  fresh(b);
  RsaJob running = place_rsa(b, 0, 4, random_rsa(b.rng(), 4));
  RsaJob prefetched = place_rsa(b, 0, 1, random_rsa(b.rng(), 1));
  RewriteCount count(b, running.job);
  b.doorbell(0, 2);
  b.wait_until([&] { return running.job->fetched && prefetched.job->fetched; }, 8000);
  const JobPrediction& p = running.job->pred;
  uint64_t target = running.job->t0 + p.fill + p.val + p.seq / 3;
  if (!b.check(prefetched.job->fetched && target > b.cycle(), "engine abort: jobs not placed in time")) return;
  b.tick(unsigned(target - b.cycle()));
  uint64_t abort = request(b, reg::kCtrl, 1u << 0);
  if (delay > 20) {
    uint32_t status = b.read(reg::kStatus);
    b.check(status & reg::kStatusAborting, "engine abort: STATUS 0x%08x, ABORTING expected", status);
  }
  if (delay > b.cycle() - abort) b.tick(unsigned(delay - (b.cycle() - abort)));
  b.info("engine abort then alarm: flip %llu cycles after the abort request", (unsigned long long)(b.cycle() - abort));
  uint64_t rise = raise_alarm(b, kParityPoint, 16);
  if (!rise) return;
  expect_fault(b);
  b.wait_until([&] { return running.job->done && prefetched.job->done; }, 4 * reg::kZeroizeBound + rsa_timeout(4, 1));
  for (Job* job : {running.job, prefetched.job}) {
    b.info("engine abort then alarm: ring 0 job %u posted %s", job->k, job->done ? code_name(job->code) : "nothing");
    if (job->done)
      b.check(job->code == kFault, "engine abort then alarm: ring 0 job %u posted %s, FAULT expected", job->k,
              code_name(job->code));
  }
}

void fault_abort(Bench& b) {
  ring_abort_round(b);
  engine_abort_round(b, 200);
  engine_abort_round(b, 1);
  fresh(b);
}

// the key port until every zeroization is complete

// From the cycle after a zeroization request, s_key_ready must stay low until every zeroization is complete. A
// header offered from then on is taken in the first cycle ready is high, and at that point every slot the
// requests named must read zero, no key store sweep may be active, and after the alarm every store of the probe
// list must read zero and the monitor's zeroize must be low.
void expect_port_closed(Bench& b, const KeyStoreView& store, uint64_t request, const std::vector<unsigned>& slots,
                        const std::vector<ZeroizeProbe>* probes, uint64_t within, const char* what) {
  b.keys().ready_seen = false;
  std::vector<uint64_t> header = ecc_scalar_words(b.rng(), 1);
  size_t id = b.keys().load(3, header);
  bool opened = b.wait_until([&] { return b.keys().ready_seen; }, within);
  if (!opened) {
    b.info("%s: s_key_ready low for %llu cycles after the request", what, (unsigned long long)(b.cycle() - request));
    b.keys().drop();
    return;
  }
  uint64_t ready = b.keys().first_ready;
  b.info("%s: s_key_ready first high %llu cycles after the request", what, (unsigned long long)(ready - request));
  for (unsigned s : slots) slot_clear(b, store, s, what);
  b.check(!store.sweeping(), "%s: a key store sweep is active with s_key_ready high", what);
  if (probes) {
    Signal zeroize = named(b, kMonitorZeroize);
    b.check(zeroize.resolved() && !zeroize.low_bits(), "%s: the monitor's zeroize is high with s_key_ready high",
            what);
    stores_set(b, *probes, what);
  }
  b.wait_until([&] { return b.keys().loads[id].finished; }, 4 * reg::kZeroizeBound);
  if (!b.keys().loads[id].finished) b.keys().drop();
}

void key_ready(Bench& b) {
  std::vector<ZeroizeProbe> probes;
  if (!read_probes(b, &probes)) return;
  KeyStoreView store;

  // SLOT_ZEROIZE of slot 1, then of slots 2 and 5 while the first sweep runs
  fresh(b);
  if (!store.open(b)) return;
  std::vector<std::unique_ptr<RsaCrtKey>> keys;
  for (uint8_t s : {1, 2, 5}) {
    keys.push_back(std::make_unique<RsaCrtKey>(b.rng(), 1));
    load_rsa(b, s, *keys.back());
  }
  for (unsigned s : {1u, 2u, 5u}) mark_last_word(b, s);
  uint64_t first = request(b, reg::kSlotZeroize, 1u << 1);
  b.keys().ready_seen = false;
  b.tick(300);
  b.check(!b.keys().ready_seen, "SLOT_ZEROIZE: s_key_ready high %llu cycles after the request of slot 1",
          (unsigned long long)(b.keys().first_ready - first));
  uint64_t second = request(b, reg::kSlotZeroize, (1u << 2) | (1u << 5));
  b.check(!b.keys().ready_seen, "SLOT_ZEROIZE: s_key_ready high before the request of slots 2 and 5");
  expect_port_closed(b, store, second, {1, 2, 5}, nullptr, 4 * kSlotZeroizeBound, "SLOT_ZEROIZE of slots 1, 2 and 5");
  b.check(b.keys().ready_seen, "SLOT_ZEROIZE: s_key_ready never rose after the zeroizations");

  // engine abort with every slot loaded
  fresh(b);
  keys.clear();
  for (uint8_t s = 0; s < kSlots; s++) {
    keys.push_back(std::make_unique<RsaCrtKey>(b.rng(), 1));
    load_rsa(b, s, *keys.back());
  }
  for (unsigned s = 0; s < kSlots; s++) mark_last_word(b, s);
  uint64_t abort = request(b, reg::kCtrl, 1u << 0);
  expect_port_closed(b, store, abort, {0, 1, 2, 3, 4, 5, 6, 7}, nullptr, 4 * reg::kZeroizeBound, "engine abort");
  b.check(b.keys().ready_seen, "engine abort: s_key_ready never rose after the zeroization");

  // the alarm, with two slots loaded
  fresh(b);
  keys.clear();
  for (uint8_t s : {1, 6}) {
    keys.push_back(std::make_unique<RsaCrtKey>(b.rng(), 1));
    load_rsa(b, s, *keys.back());
  }
  uint64_t rise = raise_alarm(b, kParityPoint, 16);
  if (rise) {
    b.check(!b.keys().ready_seen, "alarm: s_key_ready high in the cycle the alarm rose");
    expect_port_closed(b, store, rise, {0, 1, 2, 3, 4, 5, 6, 7}, &probes, 4 * reg::kZeroizeBound, "alarm");
  }
  fresh(b);
}

// the alarm's zeroization of the key store's read registers

// Every slot's last word holds data, as the last word of a class 8 key's shadow B_M does, slots 1 and 6 hold
// class 1 keys, and the last word of each operand bank holds data, as a private job of class 8 leaves it. The
// alarm must leave every store of the probe list at zero within the zeroization bound, the SRAM read registers
// included.
void alarm_read_register(Bench& b) {
  std::vector<ZeroizeProbe> probes;
  if (!read_probes(b, &probes)) return;
  fresh(b);
  KeyStoreView store;
  if (!store.open(b)) return;
  std::vector<std::unique_ptr<RsaCrtKey>> keys;
  for (uint8_t s : {1, 6}) {
    keys.push_back(std::make_unique<RsaCrtKey>(b.rng(), 1));
    load_rsa(b, s, *keys.back());
  }
  for (unsigned s = 0; s < kSlots; s++) mark_last_word(b, s);
  for (unsigned s = 0; s < kSlots; s++)
    b.check(store.set_words(s, kSlotWords - 1, kSlotWords) == 1, "slot %u: last word not set", s);
  for (unsigned bank = 0; bank < 2; bank++) {
    Signal word = named(b, "u_opmem.gen_bank[" + std::to_string(bank) +
                               "].u_ram.gen_macro.gen_row[0].gen_col[0].u_macro.mem[" +
                               std::to_string(kOpmemWords - 1) + "]");
    std::string error;
    if (word.resolved()) b.check(word.flip({0}, &error), "%s", error.c_str());
  }
  uint64_t rise = raise_alarm(b, kParityPoint, 16);
  if (!rise) return;
  b.tick(unsigned(rise + reg::kZeroizeBound - b.cycle()));
  for (unsigned s = 0; s < kSlots; s++) slot_clear(b, store, s, "2,100 cycles after the alarm");
  stores_set(b, probes, "2,100 cycles after the alarm");
  fresh(b);
}

// The same with real data: RSA keys of class 8 in slots 0 to 3 and a passed job on slot 3, whose refreshed B_M
// fills the slot's last word, the last that the sweep of ram 0 passes.
void alarm_read_register_wide(Bench& b) {
  std::vector<ZeroizeProbe> probes;
  if (!read_probes(b, &probes)) return;
  fresh(b);
  KeyStoreView store;
  if (!store.open(b)) return;
  RsaCrtKey wide(b.rng(), 8);
  for (uint8_t s = 0; s < 4; s++) load_rsa(b, s, wide);
  fill_shadow(b, 3, wide);
  b.check(store.set_words(3, kSlotWords - 1, kSlotWords) == 1, "slot 3: the job left its last word at zero");
  uint64_t rise = raise_alarm(b, kParityPoint, 16);
  if (!rise) return;
  b.tick(unsigned(rise + reg::kZeroizeBound - b.cycle()));
  for (unsigned s = 0; s < kSlots; s++) slot_clear(b, store, s, "2,100 cycles after the alarm");
  stores_set(b, probes, "2,100 cycles after the alarm");
  fresh(b);
}

// slot storage at the zeroization bounds

// Ticks to a cycle, noting the first polled cycle in which each slot reads zero (every eighth cycle) and the
// cycles in which a ram's sweep gave way to a key command.
struct SweepWatch {
  std::map<unsigned, uint64_t> clear;
  uint64_t gave_way[2] = {0, 0};
};

void watch_until(Bench& b, const KeyStoreView& store, const std::vector<unsigned>& slots, uint64_t until,
                 SweepWatch* watch) {
  Signal yield[2], active[2];
  for (unsigned ram = 0; ram < 2; ram++) {
    yield[ram] = named(b, "u_keystore.u_mem.gen_ram[" + std::to_string(ram) + "].yield_reg");
    active[ram] = named(b, "u_keystore.u_mem.gen_ram[" + std::to_string(ram) + "].active_reg");
  }
  uint64_t last[2] = {yield[0].low_bits(), yield[1].low_bits()};
  while (b.cycle() < until) {
    b.tick();
    for (unsigned ram = 0; ram < 2; ram++) {
      uint64_t left = yield[ram].low_bits();
      if (active[ram].low_bits() && left < last[ram]) watch->gave_way[ram] += last[ram] - left;
      last[ram] = left;
    }
    if (b.cycle() % 8) continue;
    for (unsigned s : slots)
      if (!watch->clear.count(s) && store.set_words(s, 0, kSlotWords) == 0) watch->clear[s] = b.cycle();
  }
}

void report_clear(Bench& b, const SweepWatch& watch, unsigned slot, uint64_t request, uint64_t bound) {
  auto it = watch.clear.find(slot);
  if (it == watch.clear.end()) return;
  b.info("slot %u read zero by %llu cycles after its request, bound %llu", slot,
         (unsigned long long)(it->second - request), (unsigned long long)bound);
}

void slot_bounds(Bench& b) {
  KeyStoreView store;
  std::vector<std::unique_ptr<RsaCrtKey>> keys(kSlots);

  // ram 0: slots 0 to 2 in one request, slot 3 as their first sweep starts, so slot 3 waits for three sweeps
  fresh(b);
  if (!store.open(b)) return;
  for (uint8_t s = 0; s < kSlots; s++) {
    keys[s] = std::make_unique<RsaCrtKey>(b.rng(), 1);
    load_rsa(b, s, *keys[s]);
  }
  fill_shadow(b, 1, *keys[1]);
  for (unsigned s = 0; s < 4; s++) mark_last_word(b, s);
  for (unsigned s = 0; s < 4; s++) expect_slot_loaded(b, store, s, s == 1, "before SLOT_ZEROIZE");
  SweepWatch first;
  uint64_t group = request(b, reg::kSlotZeroize, 0x7);
  uint64_t last = request(b, reg::kSlotZeroize, 1u << 3);
  b.info("SLOT_ZEROIZE of slots 0 to 2 at cycle %llu, of slot 3 %llu cycles later", (unsigned long long)group,
         (unsigned long long)(last - group));
  watch_until(b, store, {0, 1, 2, 3}, group + kSlotZeroizeBound, &first);
  for (unsigned s = 0; s < 3; s++) slot_clear(b, store, s, "2,612 cycles after SLOT_ZEROIZE");
  watch_until(b, store, {3}, last + kSlotZeroizeBound, &first);
  slot_clear(b, store, 3, "2,612 cycles after SLOT_ZEROIZE of slot 3");
  for (unsigned s = 0; s < 4; s++) report_clear(b, first, s, s == 3 ? last : group, kSlotZeroizeBound);
  expect_slot_loaded(b, store, 4, false, "slot 4, not zeroized");

  // ram 1: slots 5 and 6, then 7, as a job on slot 4 copies its key, so the sweeps give way to it
  fill_shadow(b, 5, *keys[5]);
  for (unsigned s = 5; s < 8; s++) mark_last_word(b, s);
  for (unsigned s = 4; s < 8; s++) expect_slot_loaded(b, store, s, s == 5, "before SLOT_ZEROIZE");
  Job* tenant = place_crt(b, 0, 4, *keys[4]);
  b.doorbell(0, 1);
  b.wait_until([&] { return tenant->fetched; }, 8000);
  uint64_t copy = tenant->t0 + tenant->pred.fill;
  if (b.check(tenant->fetched && copy > b.cycle() + 2, "slot 4 job not fetched in time"))
    b.tick(unsigned(copy - 2 - b.cycle()));
  SweepWatch second;
  uint64_t pair = request(b, reg::kSlotZeroize, (1u << 5) | (1u << 6));
  uint64_t third = request(b, reg::kSlotZeroize, 1u << 7);
  watch_until(b, store, {5, 6, 7}, pair + kSlotZeroizeBound, &second);
  for (unsigned s : {5u, 6u}) slot_clear(b, store, s, "2,612 cycles after SLOT_ZEROIZE beside a key copy");
  watch_until(b, store, {7}, third + kSlotZeroizeBound, &second);
  slot_clear(b, store, 7, "2,612 cycles after SLOT_ZEROIZE of slot 7 beside a key copy");
  for (unsigned s = 5; s < 8; s++) report_clear(b, second, s, s == 7 ? third : pair, kSlotZeroizeBound);
  b.info("the sweeps of ram 1 gave way to key commands in %llu cycles", (unsigned long long)second.gave_way[1]);
  b.check(second.gave_way[1] > 0, "no sweep of ram 1 gave way to the key copy, so the round missed its case");
  b.wait_jobs(kSlotJobTimeout);
  b.check(tenant->done && tenant->code == kOk, "job on slot 4 beside the zeroizations posted %s",
          tenant->done ? code_name(tenant->code) : "nothing");
  expect_slot_loaded(b, store, 4, true, "slot 4 after its job");

  // ram 0 again: slots 0 to 2 reloaded and zeroized as a class 8 job on slot 3 copies its key, 353 words that the
  // sweeps give way to; the job is dropped by the reset that follows
  RsaCrtKey wide(b.rng(), 8);
  for (uint8_t s = 0; s < 3; s++) load_rsa(b, s, *keys[s]);
  load_rsa(b, 3, wide);
  for (unsigned s = 0; s < 3; s++) mark_last_word(b, s);
  for (unsigned s = 0; s < 4; s++) expect_slot_loaded(b, store, s, false, "before SLOT_ZEROIZE");
  Job* copier = place_crt(b, 0, 3, wide);
  b.doorbell(0, 1);
  b.wait_until([&] { return copier->fetched; }, 8000);
  uint64_t validator = copier->t0 + copier->pred.fill;
  if (b.check(copier->fetched && validator > b.cycle() + 2, "class 8 job not fetched in time"))
    b.tick(unsigned(validator - 2 - b.cycle()));
  SweepWatch yielded;
  uint64_t three = request(b, reg::kSlotZeroize, 0x7);
  watch_until(b, store, {0, 1, 2}, three + kSlotZeroizeBound, &yielded);
  for (unsigned s = 0; s < 3; s++) slot_clear(b, store, s, "2,612 cycles after SLOT_ZEROIZE beside a class 8 key copy");
  for (unsigned s = 0; s < 3; s++) report_clear(b, yielded, s, three, kSlotZeroizeBound);
  b.info("the sweeps of ram 0 gave way to key commands in %llu cycles", (unsigned long long)yielded.gave_way[0]);
  b.check(yielded.gave_way[0] > 0, "no sweep of ram 0 gave way to the class 8 key copy, so the round missed its case");
  expect_slot_loaded(b, store, 3, false, "slot 3 beside the zeroizations");

  // engine abort with every slot loaded, two with their shadow pairs, and a job on slot 0 in its sequencer
  fresh(b);
  for (uint8_t s = 0; s < kSlots; s++) {
    keys[s] = std::make_unique<RsaCrtKey>(b.rng(), 1);
    load_rsa(b, s, *keys[s]);
  }
  fill_shadow(b, 2, *keys[2]);
  fill_shadow(b, 6, *keys[6]);
  Job* running = place_crt(b, 0, 0, *keys[0]);
  b.doorbell(0, 1);
  b.wait_until([&] { return running->fetched; }, 8000);
  uint64_t midway = running->t0 + running->pred.fill + running->pred.val + running->pred.seq / 2;
  if (b.check(running->fetched && midway > b.cycle(), "slot 0 job not fetched in time"))
    b.tick(unsigned(midway - b.cycle()));
  for (unsigned s = 0; s < kSlots; s++) mark_last_word(b, s);
  for (unsigned s = 0; s < kSlots; s++) expect_slot_loaded(b, store, s, s == 2 || s == 6, "before the engine abort");
  b.engine_abort();
  uint64_t abort = b.axil().write_done_cycle;
  SweepWatch third_watch;
  watch_until(b, store, {0, 1, 2, 3, 4, 5, 6, 7}, abort + reg::kZeroizeBound, &third_watch);
  for (unsigned s = 0; s < kSlots; s++) slot_clear(b, store, s, "2,100 cycles after the engine abort");
  for (unsigned s = 0; s < kSlots; s++) report_clear(b, third_watch, s, abort, reg::kZeroizeBound);
  bool settled = b.wait_until([&] { return !(b.read(reg::kStatus) & reg::kStatusAborting); }, kSlotJobTimeout);
  b.check(settled, "ABORTING did not clear");
  b.engine_abort_settled();
  fresh(b);
}

#endif

}  // namespace

const std::vector<TestCase>& rules_zeroize_test_cases() {
  static const std::vector<TestCase> cases = {
#ifdef RPK_FAULT_BUILD
      {"rules-monitor-refault", nullptr, monitor_refault},
      {"rules-monitor-refault-during", nullptr, monitor_refault_during},
      {"rules-cause-order", nullptr, cause_order},
      {"rules-rewrite-timing", nullptr, rewrite_timing},
      {"rules-fault-abort", nullptr, fault_abort},
      {"rules-key-ready", nullptr, key_ready},
      {"rules-alarm-read-register", nullptr, alarm_read_register},
      {"rules-alarm-read-register-wide", nullptr, alarm_read_register_wide},
      {"rules-slot-bounds", nullptr, slot_bounds},
#endif
  };
  return cases;
}

}  // namespace rpk
