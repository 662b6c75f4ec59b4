#include <openssl/bn.h>

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "jobs.h"
#include "tests.h"

#ifdef RPK_FAULT_BUILD
#include "keys_fault.h"
#include "verilated.h"
#endif

namespace rpk {

namespace {

#ifdef RPK_FAULT_BUILD

using Bytes = std::vector<uint8_t>;

constexpr uint32_t kCauseGate = 0x05;
constexpr unsigned kBankWords = 2048;

std::string plusarg(const char* name, const char* fallback) {
  std::string match = Verilated::threadContextp()->commandArgsPlusMatch(name);
  std::string prefix = std::string("+") + name;
  return match.size() > prefix.size() ? match.substr(prefix.size()) : fallback;
}

bool all_zero(const uint8_t* data, size_t bytes) {
  return std::all_of(data, data + bytes, [](uint8_t byte) { return byte == 0; });
}

// a register set to a value by flipping the bits that differ
bool set_to(Signal& signal, uint64_t value, std::string* error) {
  uint64_t now = signal.low_bits();
  std::vector<unsigned> bits;
  for (unsigned i = 0; i < signal.width() && i < 64; i++)
    if ((now ^ value) >> i & 1) bits.push_back(i);
  return bits.empty() || signal.flip(bits, error);
}

struct SeenBeat {
  uint64_t cycle = 0;
  uint64_t addr = 0;
  uint16_t strobe = 0;
  Bytes data;
};

// hooks ahead of the bench's own on write beats and write addresses, removed with their scope
class BusTap {
 public:
  using BeatCallback = std::function<void(const SeenBeat&)>;
  BusTap(Bench& b, const BeatCallback& hook)
      : memory_(b.memory()), beat_(b.memory().on_write_beat), addr_(b.memory().on_write_addr) {
    auto beat = beat_;
    memory_.on_write_beat = [this, hook, beat](uint64_t cycle, uint64_t addr, const uint8_t* data, uint16_t strobe) {
      SeenBeat seen{cycle, addr, strobe, Bytes(data, data + kBeatBytes)};
      beats.push_back(seen);
      if (hook) hook(seen);
      beat(cycle, addr, data, strobe);
    };
    auto address = addr_;
    memory_.on_write_addr = [this, address](uint64_t cycle, uint64_t valid_cycle, uint64_t addr, unsigned count) {
      bursts.push_back({addr, count});
      address(cycle, valid_cycle, addr, count);
    };
  }
  BusTap(const BusTap&) = delete;
  BusTap& operator=(const BusTap&) = delete;
  ~BusTap() {
    memory_.on_write_beat = beat_;
    memory_.on_write_addr = addr_;
  }

  // the beats inside a field, in bus order
  std::vector<SeenBeat> in(const Field& field) const {
    std::vector<SeenBeat> out;
    for (const SeenBeat& beat : beats)
      if (field.holds_beat(beat.addr)) out.push_back(beat);
    return out;
  }
  // the first address of the write burst that holds a beat
  uint64_t burst_of(uint64_t addr) const {
    for (const auto& [start, count] : bursts)
      if (addr >= start && addr < start + count * kBeatBytes) return start;
    return ~uint64_t(0);
  }

  std::vector<SeenBeat> beats;
  std::vector<std::pair<uint64_t, unsigned>> bursts;

 private:
  AxiMemory& memory_;
  std::function<void(uint64_t, uint64_t, const uint8_t*, uint16_t)> beat_;
  std::function<void(uint64_t, uint64_t, uint64_t, unsigned)> addr_;
};

void begin_round(Bench& b, unsigned rings = 1) {
  b.memory().faults.read.clear();
  b.memory().faults.write.clear();
  b.memory().configure(AxiMemoryConfig{});
  start(b, rings);
  Verilated::threadContextp()->assertOn(true);
  for (uint8_t op : {kOpRsaPublic, kOpRsaPrivateCrt, kOpDhModexp, kOpEcdh, kOpX25519}) b.model.support(op);
  b.alarm_expected = false;
  b.check_spans = true;
}

void end_rounds(Bench& b) {
  b.memory().faults.write.clear();
  begin_round(b);
}

// an RSA_PRIVATE_CRT job with an inline key and its input pair; with split set, the key block sits so that a
// 4 KiB page boundary falls between A_M and B_M and the pair goes out in two bursts at least
struct CrtCase {
  PrivateJob job;
  CrtKey key;
  Bytes pair;
  Bytes message;
  Bytes result() const { return crt_expected(key, message); }
};

CrtCase place_crt(Bench& b, unsigned cls, bool split = false) {
  CrtCase c;
  c.key = make_crt_key(b.rng(), cls);
  c.pair = crt_pair_random(b.rng(), c.key);
  BIGNUM* n = from_bytes(c.key.n);
  BIGNUM* m = random_below(b.rng(), n);
  c.message = to_bytes(m, c.key.n.size());
  const Bytes& message = c.message;
  BN_free(n);
  BN_free(m);
  Bytes block = crt_block(c.key, c.pair);
  if (!split) {
    c.job = place_private(b, 0, kOpRsaPrivateCrt, cls, message, block);
    return c;
  }
  uint64_t b_m = 224 * uint64_t(cls) + 16 + 64 * uint64_t(cls);
  uint64_t region = b.alloc(0, 8192);
  uint64_t page = (region + b_m + 0xfff) & ~uint64_t(0xfff);
  uint64_t keyptr = page - b_m;
  c.job = place_private_at(b, 0, kOpRsaPrivateCrt, cls, b.alloc(0, 64 * cls), keyptr, b.alloc(0, 64 * cls), message,
                           block);
  return c;
}

// the completion beat of a job, on which the tests hand the bench their own verdict ahead of its checks
uint64_t record_addr(const Job* job) { return job->desc_addr + kCplOffset; }

// a destination written again after a failure is counted once by the bench
void count_once(Job* job, std::map<uint64_t, unsigned>& passes, uint64_t addr) {
  if (!job->pred.dst.holds_beat(addr) || passes[addr]++ == 0) return;
  auto it = job->dst_count.find(addr);
  if (it != job->dst_count.end() && it->second > 0) it->second--;
}

uint64_t left_until(Bench& b, uint64_t end) { return end > b.cycle() ? end - b.cycle() : 0; }

// The bench holds a failed job's pair beats to no strobes, which the specification relaxes for a pair that an
// abort, a fault or a write error cuts short. On the record's beat the pair leaves the bench's view and the test
// judges it itself.
void hide_pair(Job* job) {
  JobPrediction& p = job->pred;
  if (!p.pair_present) return;
  for (uint64_t beat = p.pair.addr; beat < p.pair.end(); beat += kBeatBytes) job->dst_count.erase(beat);
  p.pair_present = false;
}

// pair area in memory: every beat the input pair or the refreshed pair, never anything else
void expect_pair_old_or_new(Bench& b, const char* what, const Field& pair, const Bytes& old_pair,
                            const Bytes& new_pair, unsigned* fresh = nullptr) {
  Bytes seen = b.get(pair.addr, pair.bytes);
  unsigned refreshed = 0, kept = 0, other = 0;
  for (uint64_t at = 0; at < pair.bytes; at += kBeatBytes) {
    size_t len = size_t(std::min<uint64_t>(kBeatBytes, pair.bytes - at));
    bool is_new = new_pair.size() == pair.bytes && !memcmp(&seen[at], &new_pair[at], len);
    bool is_old = !memcmp(&seen[at], &old_pair[at], len);
    refreshed += is_new;
    kept += is_old && !is_new;
    if (!is_new && !is_old && other++ == 0)
      b.check(false, "%s: pair beat at offset %llu is neither the input pair nor the refreshed pair%s", what,
              (unsigned long long)at, all_zero(&seen[at], len) ? " (zeros)" : "");
  }
  b.check(other == 0, "%s: %u pair beats hold neither the input nor the refreshed pair", what, other);
  b.info("%s: pair area holds %u refreshed and %u input beats", what, refreshed, kept);
  if (fresh) *fresh = refreshed;
}

// every pair beat that went out with a strobe carries the refreshed pair with every strobe set
void expect_strobed_pair_refreshed(Bench& b, const char* what, const BusTap& tap, const Field& pair,
                                   const Bytes& new_pair) {
  unsigned bad = 0;
  for (const SeenBeat& beat : tap.in(pair)) {
    if (!beat.strobe) continue;
    uint64_t at = beat.addr - pair.addr;
    bool fresh = beat.strobe == 0xffff && new_pair.size() == pair.bytes &&
                 !memcmp(beat.data.data(), &new_pair[at], kBeatBytes);
    if (!fresh && bad++ == 0)
      b.check(false, "%s: pair beat 0x%llx strobes 0x%04x at cycle %llu carries %s", what,
              (unsigned long long)beat.addr, beat.strobe, (unsigned long long)beat.cycle,
              all_zero(beat.data.data(), kBeatBytes) ? "zeros" : "data other than the refreshed pair");
  }
}

// engine abort against the operand banks

struct BankProbe {
  unsigned bank = 0;
  ZeroizeProbe probe;
  Signal signal;
};

// the operand memory entries of the zeroization probes, two a bank
bool bank_probes(Bench& b, std::vector<BankProbe>* out) {
  std::vector<ZeroizeProbe> probes;
  std::string error;
  bool read = read_zeroize_probes(plusarg("zeroize-probes=", "dv/tests/cases/zeroize_probes.txt"), &probes, &error);
  if (!b.check(read, "%s", error.c_str())) return false;
  const std::string prefix = "u_opmem.gen_bank[";
  const std::string memory = ".u_macro.mem";
  for (const ZeroizeProbe& probe : probes) {
    const std::string& name = probe.name;
    if (name.compare(0, prefix.size(), prefix) != 0 || name.size() < memory.size() ||
        name.compare(name.size() - memory.size(), memory.size(), memory) != 0)
      continue;
    BankProbe entry;
    entry.bank = unsigned(name[prefix.size()] - '0');
    entry.probe = probe;
    if (!b.check(entry.signal.resolve(name), "zeroize probe line %u: '%s' does not resolve", probe.line, name.c_str()))
      return false;
    out->push_back(entry);
  }
  unsigned per_bank[2] = {};
  for (const BankProbe& entry : *out)
    if (entry.bank < 2) per_bank[entry.bank]++;
  return b.check(per_bank[0] == 2 && per_bank[1] == 2 && out->size() == 4,
                 "the zeroization probes name %u and %u macros of banks 0 and 1, two each expected", per_bank[0],
                 per_bank[1]);
}

bool bank_clear(std::vector<BankProbe>& probes, unsigned bank, std::string* first_set) {
  for (BankProbe& entry : probes)
    if (entry.bank == bank && !entry.signal.zero(entry.probe, first_set)) return false;
  return true;
}

// Two jobs hold the two operand banks when the engine abort is written: a running RSA_PRIVATE_CRT job in
// mid-sequencer with another prefetched and filled (sequencer) or in mid-fill with reads outstanding (fill), or an
// RSA_PUBLIC job of class 4 whose result bursts are out with another prefetched (drain). STATUS is read back to
// back until ABORTING clears, and at the response that first shows it clear both banks must read zero through
// the probes, with DMA_IDLE set.
void abort_banks_round(Bench& b, std::vector<BankProbe>& probes, const std::string& moment) {
  begin_round(b);
  AxiMemoryConfig cfg = b.memory().config;
  cfg.read_latency = 8;
  cfg.write_latency = moment == "drain" ? 32 : 8;
  b.memory().configure(cfg);
  const char* what = moment.c_str();
  Job* running = nullptr;
  Job* prefetched = nullptr;
  if (moment != "drain") {
    running = place_crt(b, 1).job.job;
    prefetched = place_crt(b, 1).job.job;
  } else {
    running = place_rsa(b, 0, 4, random_rsa(b.rng(), 4)).job;
    prefetched = place_rsa(b, 0, 4, random_rsa(b.rng(), 4)).job;
  }
  uint64_t first_result = 0;
  BusTap tap(b, [&](const SeenBeat& beat) {
    if (!first_result && running->fetched && running->pred.dst.holds_beat(beat.addr)) first_result = beat.cycle;
  });
  bool late = moment == "fill";
  b.doorbell(0, late ? 1 : 2);
  bool fetched = b.wait_until([&] { return running->fetched && (late || prefetched->fetched); }, 8000);
  if (!b.check(fetched, "%s: jobs not fetched", what)) return;
  const JobPrediction& p = running->pred;
  if (moment != "drain") {
    uint64_t at = running->t0 + p.fill + p.val + p.seq / 2;
    if (at > b.cycle()) b.tick(unsigned(at - b.cycle()));
  }
  if (late) {
    // the prefetched job's fill is under way, with reads outstanding
    b.doorbell(0, 1);
    bool filling = b.wait_until([&] {
      return prefetched->fetched && prefetched->read_beats.size() >= 24 && b.memory().reads_outstanding() > 0;
    }, 8000);
    if (!b.check(filling, "%s: the prefetched job's fill never got under way", what)) return;
  } else if (moment == "drain") {
    bool draining = b.wait_until([&] { return first_result != 0; }, p.fill + p.val + p.seq + p.drain + 4000);
    if (!b.check(draining, "%s: no result beat", what)) return;
  }
  if (!b.check(!running->done && !prefetched->done, "%s: a job ended before the abort", what)) return;

  // each bank must hold words at the abort, or the round misses its case
  for (unsigned bank = 0; bank < 2; bank++) {
    std::string first_set;
    b.check(!bank_clear(probes, bank, &first_set), "%s: operand bank %u reads zero at the engine abort", what, bank);
  }
  uint32_t tail = b.ring(0).tail;
  uint64_t abort_at = b.cycle();
  b.engine_abort();
  uint64_t limit = p.val + p.seq + 4 * kBankWords + 40000;
  unsigned reads = 0, aborting_reads = 0;
  uint32_t status = 0;
  while (b.cycle() - abort_at < limit) {
    status = b.read(reg::kStatus);
    reads++;
    if (!(status & reg::kStatusAborting)) break;
    aborting_reads++;
  }
  uint64_t cleared_at = b.cycle();
  if (!b.check(!(status & reg::kStatusAborting), "%s: ABORTING still set %llu cycles after the engine abort", what,
               (unsigned long long)limit))
    return;
  b.check(aborting_reads > 0, "%s: the first STATUS read after the engine abort shows ABORTING clear", what);
  for (unsigned bank = 0; bank < 2; bank++) {
    std::string first_set;
    bool clear = bank_clear(probes, bank, &first_set);
    b.check(clear, "%s: STATUS 0x%08x shows ABORTING clear %llu cycles after the engine abort while operand bank %u "
            "still holds data: %s", what, status, (unsigned long long)(cleared_at - abort_at), bank,
            first_set.c_str());
  }
  b.check(status & reg::kStatusDmaIdle, "%s: STATUS 0x%08x shows ABORTING clear without DMA_IDLE", what, status);
  b.check(!(status & reg::kStatusAlarm), "%s: STATUS 0x%08x shows the alarm", what, status);
  b.check(b.memory().reads_outstanding() == 0 && b.memory().writes_outstanding() == 0,
          "%s: bursts outstanding when ABORTING reads clear", what);
  b.info("%s: ABORTING read clear %llu cycles after the engine abort, after %u reads (T_SEQ %llu)", what,
         (unsigned long long)(cleared_at - abort_at), reads, (unsigned long long)p.seq);
  b.tick(200);
  b.check(b.ring(0).tail == tail, "%s: a record was posted after the engine abort", what);
  b.engine_abort_settled();
}

void rules_abort_banks(Bench& b) {
  std::vector<BankProbe> probes;
  begin_round(b);
  if (!bank_probes(b, &probes)) return;
  for (const char* moment : {"sequencer", "fill", "drain"}) abort_banks_round(b, probes, moment);
  end_rounds(b);
}

// integrity, beat by beat

// One upset of the word path while a write command of a job is read out: a word read from its neighbour's place
// (address bit 0 of the operand-memory port) or a codeword bit of every write beat buffer entry (SECDED). Every
// beat of the command must carry the result up to the failing one and zeros from there to the command's end,
// and the failing beat must leave after the upset. The job posts INTEGRITY without the alarm, its destination
// is rewritten with zeros, and a pair area it had not begun keeps the input pair. In the pair, whose fields A_M
// and B_M are commands of their own, the zeros go out with no strobes, since the pair area is never written with
// zeros, and a field after the failing one goes out as the refreshed pair or with no strobes.
struct IntegrityCase {
  const char* name;
  unsigned opcode_class;
  bool private_job;
  bool in_pair;
  bool secded;
  unsigned beats_before;
};

bool beat_equal(const SeenBeat& beat, const Bytes& want, uint64_t offset) {
  for (unsigned i = 0; i < kBeatBytes; i++) {
    if (!(beat.strobe >> i & 1)) continue;
    uint8_t expected = offset + i < want.size() ? want[offset + i] : 0;
    if (beat.data[i] != expected) return false;
  }
  return true;
}

void integrity_round(Bench& b, const IntegrityCase& c) {
  begin_round(b);
  const char* what = c.name;
  CrtCase crt;
  Job* job = nullptr;
  if (c.private_job) {
    crt = place_crt(b, c.opcode_class);
    job = crt.job.job;
  } else {
    job = place_rsa(b, 0, c.opcode_class, random_rsa(b.rng(), c.opcode_class)).job;
  }

  Signal address, enable;
  std::vector<Signal> entries(4);
  bool named = b.check(address.resolve("u_dma.u_arb.addr_reg") && enable.resolve("u_dma.u_arb.en_reg"),
                       "operand-memory port registers do not resolve");
  for (unsigned i = 0; i < entries.size(); i++) {
    std::string name = "u_dma.u_wr.u_data.u_beat_fifo.gen_flops.mem_reg[" + std::to_string(i) + "]";
    named &= b.check(entries[i].resolve(name), "'%s' does not resolve", name.c_str());
  }
  if (!named) return;

  bool flipped = false;
  Bytes expected_dst, expected_pair;
  std::map<uint64_t, unsigned> first_pass;
  BusTap tap(b, [&](const SeenBeat& beat) {
    if (!job->fetched) return;
    if (beat.addr == record_addr(job) && flipped) {
      // the verdict is handed over on the record's beat, so the result and pair beats ahead of it are scanned as
      // the outputs of a passing job
      if (c.in_pair) hide_pair(job);
      job->pred.code = kIntegrity;
      return;
    }
    count_once(job, first_pass, beat.addr);
  });

  b.doorbell(0, 1);
  if (!b.check(b.wait_until([&] { return job->fetched; }, 4000), "%s: job not fetched", what)) return;
  JobPrediction& p = job->pred;
  expected_dst = p.dst_data;
  expected_pair = p.pair_data;
  const Field command = c.in_pair ? p.pair : p.dst;
  if (c.in_pair && !b.check(p.pair_present && p.pair_written, "%s: the model gives no refreshed pair", what)) return;
  uint64_t end = job->t0 + p.fill + p.val + p.seq + p.drain + 4000;
  auto sent = [&] {
    unsigned count = 0;
    for (const SeenBeat& beat : tap.beats) count += command.holds_beat(beat.addr);
    return count;
  };
  bool reached = b.wait_until([&] { return sent() >= c.beats_before; }, left_until(b, end));
  if (!b.check(reached, "%s: %u beats of the command never went out", what, c.beats_before)) return;
  if (!c.secded) {
    bool armed = b.wait_until([&] { return enable.low_bits() == 1; }, 200);
    if (!b.check(armed, "%s: the operand-memory port never read after beat %u", what, c.beats_before)) return;
  }
  unsigned before = sent();
  uint64_t flip_cycle = b.cycle();
  Verilated::threadContextp()->assertOn(false);
  std::string error;
  if (c.secded) {
    for (Signal& entry : entries)
      if (!b.check(entry.flip({0}, &error), "%s: %s", what, error.c_str())) return;
  } else if (!b.check(address.flip({0}, &error), "%s: %s", what, error.c_str())) {
    return;
  }
  flipped = true;
  b.check_spans = false;
  b.info("%s: flipped at t0 + %llu with %u of %llu beats of the %s out", what,
         (unsigned long long)(flip_cycle - job->t0), before, (unsigned long long)command.beats(),
         c.in_pair ? "pair" : "destination");

  bool done = b.wait_until([&] { return job->done; }, left_until(b, end) + 4 * reg::kZeroizeBound + 20000);
  if (!b.check(done, "%s: no completion", what)) return;
  b.check(job->code == kIntegrity, "%s: posted %s, INTEGRITY expected", what, code_name(job->code));
  b.check(!b.alarm(), "%s: alarm with cause 0x%02x, INTEGRITY alone expected", what, b.alarm_cause());

  // the command's first pass, beat by beat
  std::vector<SeenBeat> pass;
  std::set<uint64_t> passed;
  for (const SeenBeat& beat : tap.in(command))
    if (passed.insert(beat.addr).second) pass.push_back(beat);
  b.check(pass.size() == command.beats(), "%s: %zu of %llu beats of the command went out", what, pass.size(),
          (unsigned long long)command.beats());
  const Bytes& want = c.in_pair ? expected_pair : expected_dst;
  // a pair beat carries the refreshed pair with every strobe set, so one with a strobe clear is the failing one
  size_t failing = pass.size();
  for (size_t i = 0; i < pass.size(); i++)
    if (!beat_equal(pass[i], want, pass[i].addr - command.addr) || (c.in_pair && pass[i].strobe != 0xffff)) {
      failing = i;
      break;
    }
  if (!b.check(failing < pass.size(), "%s: every beat of the command carries the result, none failed", what)) return;
  b.check(failing >= before, "%s: beat %zu failed, but %u beats had left before the upset", what, failing, before);
  // the pair's fields, A_M and B_M, are written by commands of their own
  size_t command_end = pass.size();
  if (c.in_pair && failing < pass.size() / 2) command_end = pass.size() / 2;
  unsigned data_after = 0, strobes_after = 0, later_bad = 0;
  for (size_t i = failing; i < command_end; i++) {
    bool zero = all_zero(pass[i].data.data(), kBeatBytes);
    if (!zero && data_after++ == 0)
      b.check(false, "%s: beat %zu at 0x%llx, %zu after the failing beat %zu, carries data", what, i,
              (unsigned long long)pass[i].addr, i - failing, failing);
    if (c.in_pair && pass[i].strobe) strobes_after++;
  }
  b.check(data_after == 0, "%s: %u of the %zu beats of the command from the failing one on carry data", what,
          data_after, command_end - failing);
  b.check(strobes_after == 0, "%s: %u pair beats of zeros from the failing one on carry strobes, so zeros reach the "
          "pair area", what, strobes_after);
  // a later field of the pair goes out as the refreshed pair or with no strobes
  for (size_t i = command_end; i < pass.size(); i++) {
    bool fresh = pass[i].strobe == 0xffff && beat_equal(pass[i], want, pass[i].addr - command.addr);
    later_bad += !fresh && pass[i].strobe != 0;
  }
  b.check(later_bad == 0, "%s: %u beats of the pair's later field carry strobes without the refreshed pair", what,
          later_bad);
  for (size_t i = 0; i < failing; i++)
    b.check(pass[i].strobe != 0, "%s: beat %zu ahead of the failing one went out without strobes", what, i);
  b.info("%s: beat %zu of %zu failed, %zu beats of zeros to the end of its command", what, failing, pass.size(),
         command_end - failing);

  // the destination rewritten with zeros, and the pair
  std::vector<SeenBeat> dst_beats = tap.in(p.dst);
  std::map<uint64_t, SeenBeat> last;
  for (const SeenBeat& beat : dst_beats) last[beat.addr] = beat;
  unsigned rewritten = 0;
  for (const auto& [addr, beat] : last) rewritten += first_pass[addr] >= 2 && all_zero(beat.data.data(), kBeatBytes);
  b.check(rewritten == p.dst.beats(), "%s: %u of %llu destination beats rewritten with zeros", what, rewritten,
          (unsigned long long)p.dst.beats());
  b.check(b.get(p.dst.addr, p.dst.bytes) == Bytes(p.dst.bytes, 0), "%s: destination not zeros", what);
  if (c.private_job && !c.in_pair) {
    for (const SeenBeat& beat : tap.in(crt.job.pair))
      b.check(beat.strobe == 0, "%s: pair beat 0x%llx strobes 0x%04x after a failed destination", what,
              (unsigned long long)beat.addr, beat.strobe);
    b.check(b.get(crt.job.pair.addr, crt.job.pair.bytes) == crt.pair, "%s: pair area changed", what);
  }
  if (c.in_pair) {
    Bytes seen = b.get(crt.job.pair.addr, crt.job.pair.bytes);
    unsigned wrong = 0;
    for (size_t i = 0; i < pass.size(); i++) {
      uint64_t at = pass[i].addr - crt.job.pair.addr;
      bool kept = (i >= failing && i < command_end) || (i >= command_end && pass[i].strobe == 0);
      const Bytes& source = kept ? crt.pair : expected_pair;
      wrong += memcmp(&seen[at], &source[at], kBeatBytes) != 0;
    }
    b.check(wrong == 0, "%s: %u pair beats differ from the refreshed pair where it went out and the input pair "
            "where the failing command or no strobes kept it", what, wrong);
    expect_pair_old_or_new(b, what, crt.job.pair, crt.pair, expected_pair);
  }
  b.wait_until([&] { return b.memory().writes_outstanding() == 0; }, 4000);
}

void rules_integrity_beats(Bench& b) {
  const IntegrityCase cases[] = {
      {"rsa5-place", 5, false, false, false, 6},
      {"rsa5-secded", 5, false, false, true, 3},
      {"crt2-dst-place", 2, true, false, false, 2},
  };
  for (const IntegrityCase& c : cases) integrity_round(b, c);
  end_rounds(b);
}

// the same upsets while the refreshed pair goes out, where the zeros must not reach the pair area
void rules_integrity_pair(Bench& b) {
  const IntegrityCase cases[] = {
      {"crt1-pair-place", 1, true, true, false, 2},
      {"crt1-pair-secded", 1, true, true, true, 2},
  };
  for (const IntegrityCase& c : cases) integrity_round(b, c);
  end_rounds(b);
}

// keep pair

// One rail of a keep pair flipped while the refreshed pair of an RSA_PRIVATE_CRT job with an inline key goes out,
// once its destination is acknowledged and a set number of pair beats are out: the write command's pair, the
// burst reader's pair, or the pair of the last register before the write data. The alarm rises with cause GATE,
// the job posts FAULT, its destination reads zeros, no pair beat with a strobe carries anything but the refreshed
// pair, and every beat of the pair area holds the input or the refreshed pair.
struct KeepCase {
  const char* rail;
  const char* arm;
  unsigned after;
};

void keep_round(Bench& b, const KeepCase& c) {
  begin_round(b);
  std::string name = std::string(c.rail) + " after " + std::to_string(c.after) + " pair beats";
  const char* what = name.c_str();
  CrtCase crt = place_crt(b, 1);
  Job* job = crt.job.job;
  Signal rail, arm, alarm, cause;
  bool named = b.check(rail.resolve(c.rail), "'%s' does not resolve", c.rail) &&
               b.check(arm.resolve(c.arm), "'%s' does not resolve", c.arm) &&
               b.check(alarm.resolve("alarm") && cause.resolve("alarm_cause"), "alarm pins do not resolve");
  if (!named) return;
  bool flipped = false;
  std::map<uint64_t, unsigned> passes;
  BusTap tap(b, [&](const SeenBeat& beat) {
    if (!job->fetched) return;
    if (beat.addr == record_addr(job) && flipped) {
      hide_pair(job);
      job->pred.code = kFault;
      return;
    }
    count_once(job, passes, beat.addr);
  });
  b.doorbell(0, 1);
  if (!b.check(b.wait_until([&] { return job->fetched; }, 4000), "%s: job not fetched", what)) return;
  JobPrediction& p = job->pred;
  Bytes new_pair = p.pair_data;
  if (!b.check(p.pair_written && new_pair.size() == p.pair.bytes, "%s: the model gives no refreshed pair", what))
    return;
  auto dst_acked = [&] {
    for (uint64_t beat = p.dst.addr; beat < p.dst.end(); beat += kBeatBytes)
      if (!job->dst_acked.count(beat)) return false;
    return true;
  };
  auto pair_sent = [&] { return tap.in(p.pair).size(); };
  bool wait_beat = std::string(c.rail).find("w_keep") != std::string::npos;
  uint64_t end = job->t0 + p.fill + p.val + p.seq + p.drain + 4000;
  bool armed = b.wait_until([&] {
    size_t out = pair_sent();
    return dst_acked() && arm.low_bits() == 1 && (!wait_beat || out > 0) && out >= c.after && out < p.pair.beats();
  }, left_until(b, end));
  if (!b.check(armed && !job->done, "%s: the pair's write never reached the rail", what)) return;
  Verilated::threadContextp()->assertOn(false);
  b.alarm_expected = true;
  std::string error;
  uint64_t flip_at = b.cycle();
  size_t sent_before = pair_sent();
  if (!b.check(rail.flip({0}, &error), "%s: %s", what, error.c_str())) return;
  flipped = true;
  b.check_spans = false;
  bool alarmed = b.wait_until([&] { return alarm.low_bits() != 0; }, 64);
  b.check(alarmed, "%s: no alarm within 64 cycles of the flip", what);
  b.check(cause.low_bits() == kCauseGate, "%s: alarm cause 0x%02llx, GATE (0x05) expected", what,
          (unsigned long long)cause.low_bits());
  b.info("%s: flipped with %zu of %llu pair beats out, alarm %llu cycles later", what, sent_before,
         (unsigned long long)p.pair.beats(), (unsigned long long)(b.cycle() - flip_at));
  bool done = b.wait_until([&] { return job->done; }, 4 * reg::kZeroizeBound + 20000);
  if (!b.check(done, "%s: no completion after the alarm", what)) return;
  b.check(job->code == kFault, "%s: posted %s, FAULT expected", what, code_name(job->code));
  b.check(b.get(p.dst.addr, p.dst.bytes) == Bytes(p.dst.bytes, 0), "%s: destination not zeros", what);
  expect_strobed_pair_refreshed(b, what, tap, p.pair, new_pair);
  expect_pair_old_or_new(b, what, p.pair, crt.pair, new_pair);
  b.wait_until([&] { return b.memory().writes_outstanding() == 0; }, 4000);
}

void rules_keep_pair(Bench& b) {
  const KeepCase cases[] = {
      {"u_dma.u_wr.cmd_keep_reg", "u_dma.u_wr.cmd_valid_reg", 0},
      {"u_dma.u_wr.cmd_keep_n_reg", "u_dma.u_wr.cmd_valid_reg", 0},
      {"u_dma.u_wr.rb_keep_reg", "u_dma.u_wr.rb_valid_reg", 0},
      {"u_dma.u_wr.rb_keep_n_reg", "u_dma.u_wr.rb_valid_reg", 0},
      {"u_dma.u_wr.rb_keep_reg", "u_dma.u_wr.rb_valid_reg", 2},
      {"u_dma.u_wr.rb_keep_n_reg", "u_dma.u_wr.rb_valid_reg", 2},
      {"u_dma.u_wr.u_data.w_keep_reg", "u_dma.u_wr.u_data.w_valid_reg", 1},
      {"u_dma.u_wr.u_data.w_keep_n_reg", "u_dma.u_wr.u_data.w_valid_reg", 1},
      {"u_dma.u_wr.u_data.w_keep_reg", "u_dma.u_wr.u_data.w_valid_reg", 4},
      {"u_dma.u_wr.u_data.w_keep_n_reg", "u_dma.u_wr.u_data.w_valid_reg", 4},
  };
  for (const KeepCase& c : cases) keep_round(b, c);
  b.alarm_expected = false;
  end_rounds(b);
}

// a pair write cut short

// An RSA_PRIVATE_CRT job of class 1 with an inline key placed so that its pair goes out in two bursts, A_M and
// B_M, on either side of a page boundary. A ring abort or an engine abort lands once the pair's first beat is out,
// with the write channel slowed so that the rest is still to go; or a write error answers one burst of the pair.
// No pair beat with a strobe may carry anything but the refreshed pair, and every pair beat in memory holds the
// input or the refreshed pair. An engine abort posts no record. A write error posts WRITE_BUS with the refreshed
// pair outside the failed burst and the input pair inside it. The specification does not say whether a ring
// abort reaches a job whose release decision has been taken, nor what the destination holds after an engine
// abort or a failed pair write, so both outcomes are taken, each whole: OK with the result and the refreshed
// pair, or ABORTED with zeros; and the result or zeros after an engine abort or WRITE_BUS.
void pair_cut_round(Bench& b, const std::string& cut, unsigned burst = 0, uint8_t resp = kRespOkay) {
  begin_round(b);
  std::string name = cut + (resp == kRespSlvErr ? "-slverr" : resp == kRespDecErr ? "-decerr" : "") +
                     (cut == "bus" ? "-burst" + std::to_string(burst) : "");
  const char* what = name.c_str();
  bool abort = cut != "bus";
  CrtCase crt = place_crt(b, 1, true);
  Job* job = crt.job.job;
  const Field pair = crt.job.pair;
  const Bytes result = crt.result();
  Field half = pair;
  half.bytes = pair.bytes / 2;
  if (burst == 1) half.addr += half.bytes;
  if (!abort) b.memory().faults.write[half.addr + kBeatBytes] = resp;

  std::map<uint64_t, unsigned> passes;
  BusTap tap(b, [&](const SeenBeat& beat) {
    if (!job->fetched) return;
    // an ABORTED record takes the pair out of the bench's view, which holds it to no strobes
    if (beat.addr == record_addr(job) && beat.data[1] == kAborted && cut == "ring-abort") {
      hide_pair(job);
      job->pred.code = kAborted;
      return;
    }
    count_once(job, passes, beat.addr);
  });
  b.doorbell(0, 1);
  if (!b.check(b.wait_until([&] { return job->fetched; }, 4000), "%s: job not fetched", what)) return;
  JobPrediction& p = job->pred;
  Bytes new_pair = p.pair_data;
  if (!b.check(p.pair_present && new_pair.size() == pair.bytes, "%s: the model gives no refreshed pair", what))
    return;
  uint64_t end = job->t0 + p.fill + p.val + p.seq + p.drain + 4000;
  uint32_t tail = b.ring(0).tail;

  if (abort) {
    bool pair_out = b.wait_until([&] {
      if (!tap.in(pair).empty()) return true;
      // slow the write channel once the destination is acknowledged, so that the abort meets the pair's beats
      bool acked = true;
      for (uint64_t beat = p.dst.addr; beat < p.dst.end(); beat += kBeatBytes) acked &= job->dst_acked.count(beat) > 0;
      if (acked && b.memory().config.w_stall == 0) {
        AxiMemoryConfig cfg = b.memory().config;
        cfg.w_stall = 0.9;
        b.memory().configure(cfg);
      }
      return false;
    }, left_until(b, end));
    if (!b.check(pair_out && !job->done, "%s: the pair never began to go out", what)) return;
    b.check_spans = false;
    size_t out_before = tap.in(pair).size();
    if (cut == "ring-abort")
      b.abort_ring(0);
    else
      b.engine_abort();
    b.info("%s: abort written with %zu of %llu pair beats out, %zu when it was answered", what, out_before,
           (unsigned long long)pair.beats(), tap.in(pair).size());
    AxiMemoryConfig cfg = b.memory().config;
    cfg.w_stall = 0;
    b.memory().configure(cfg);
  }

  if (cut == "engine-abort") {
    bool idle = b.wait_until([&] {
      uint32_t status = b.read(reg::kStatus);
      return !(status & reg::kStatusAborting) && (status & reg::kStatusDmaIdle);
    }, 4 * kBankWords + 40000);
    b.check(idle, "%s: ABORTING did not clear", what);
    b.tick(200);
    b.check(b.ring(0).tail == tail && !job->done, "%s: a record was posted after the engine abort", what);
    expect_strobed_pair_refreshed(b, what, tap, pair, new_pair);
    expect_pair_old_or_new(b, what, pair, crt.pair, new_pair);
    Bytes dst = b.get(p.dst.addr, p.dst.bytes);
    const char* held = dst == result ? "the result" : dst == Bytes(dst.size(), 0) ? "zeros" : "other data";
    b.info("%s: destination holds %s after the engine abort", what, held);
    b.check(dst == result || dst == Bytes(dst.size(), 0), "%s: destination holds %s after the engine abort", what,
            held);
    b.engine_abort_settled();
    return;
  }

  bool done = b.wait_until([&] { return job->done; }, left_until(b, end) + 4 * reg::kZeroizeBound + 20000);
  if (!b.check(done, "%s: no completion", what)) return;
  b.check(!b.alarm(), "%s: alarm with cause 0x%02x", what, b.alarm_cause());
  Bytes dst = b.get(p.dst.addr, p.dst.bytes);
  const char* held = dst == result ? "the result" : dst == Bytes(dst.size(), 0) ? "zeros" : "other data";
  expect_strobed_pair_refreshed(b, what, tap, pair, new_pair);
  if (abort) {
    unsigned fresh = 0;
    expect_pair_old_or_new(b, what, pair, crt.pair, new_pair, &fresh);
    b.info("%s: posted %s, destination holds %s", what, code_name(job->code), held);
    if (job->code == kOk) {
      b.check(dst == result && fresh == pair.beats(), "%s: OK with %s and %u of %llu pair beats refreshed", what,
              held, fresh, (unsigned long long)pair.beats());
    } else {
      b.check(job->code == kAborted, "%s: posted %s, ABORTED or OK expected", what, code_name(job->code));
      b.check(dst == Bytes(dst.size(), 0), "%s: ABORTED with %s in the destination, zeros expected", what, held);
    }
  } else {
    b.check(job->code == kWriteBus, "%s: posted %s, WRITE_BUS expected", what, code_name(job->code));
    b.info("%s: destination holds %s after WRITE_BUS", what, held);
    b.check(dst == result || dst == Bytes(dst.size(), 0), "%s: destination holds %s after WRITE_BUS", what, held);
    // every pair beat goes out with its strobes, and memory drops the failed burst
    unsigned sent = 0;
    for (const SeenBeat& beat : tap.in(pair)) sent += beat.strobe == 0xffff;
    b.check(sent == pair.beats(), "%s: %u of %llu pair beats went out with their strobes", what, sent,
            (unsigned long long)pair.beats());
    uint64_t failed = tap.burst_of(half.addr + kBeatBytes);
    Bytes seen = b.get(pair.addr, pair.bytes);
    unsigned wrong = 0, old_beats = 0;
    for (uint64_t at = 0; at < pair.bytes; at += kBeatBytes) {
      bool in_failed = tap.burst_of(pair.addr + at) == failed;
      const Bytes& want = in_failed ? crt.pair : new_pair;
      old_beats += in_failed;
      wrong += memcmp(&seen[at], &want[at], kBeatBytes) != 0;
    }
    b.check(wrong == 0, "%s: %u pair beats differ from the refreshed pair outside the failed burst and the input "
            "pair inside it", what, wrong);
    b.check(old_beats > 0 && old_beats < pair.beats(), "%s: the failed burst holds %u of %llu pair beats, so the "
            "case is not met", what, old_beats, (unsigned long long)pair.beats());
  }
  b.wait_until([&] { return b.memory().writes_outstanding() == 0; }, 4000);
}

void rules_pair_cut(Bench& b) {
  pair_cut_round(b, "ring-abort");
  pair_cut_round(b, "engine-abort");
  for (uint8_t resp : {kRespSlvErr, kRespDecErr})
    for (unsigned burst : {0u, 1u}) pair_cut_round(b, "bus", burst, resp);
  end_rounds(b);
}

// span watchdog

// A done raised by setting a sequencer's or the validator's state and its complement together to the finish
// state, so that the state check sees a valid pair and only the watchdog can tell: early (in mid-validator or
// mid-sequencer of the job's own unit), while no job runs (a job in mid-fill, or none at all), or from the
// sequencer that does not run the job. A start over a due done is raised by moving the running job's entry of
// the job table, state and complement together, from its sequencer to its drain, so that the controller starts
// the prefetched job's validator while the running job's sequencer done is still due. The watchdog's SPAN fault
// must rise, the alarm must rise with cause SPAN (or a lower cause raised in the same cycle, which the fault
// monitor reports first) before the running job's sequencer done is due, every job in flight posts FAULT, and
// every job that held an operand bank reads zeros at its destination.
struct SpanCase {
  const char* name;
  const char* job;
  const char* moment;
  const char* unit;
  unsigned finish;
};

constexpr unsigned kTableSeq = 5;
constexpr unsigned kTableDrain = 6;

Job* place_x25519(Bench& b) {
  Bytes k(32), u(32);
  for (auto& byte : k) byte = uint8_t(b.rng()());
  for (auto& byte : u) byte = uint8_t(b.rng()());
  uint64_t src0 = b.alloc(0, 32);
  uint64_t keyptr = b.alloc(0, 32);
  uint64_t dst = b.alloc(0, 32);
  b.put(src0, u);
  b.put(keyptr, k);
  Descriptor desc;
  desc.opcode = kOpX25519;
  desc.cls = curve::kCurve25519;
  desc.flags = kFlagKeyInline;
  desc.tag = uint32_t(b.rng()());
  desc.keyptr = keyptr;
  desc.src0 = src0;
  desc.src1 = b.rng()() & ~uint64_t(15);
  desc.src2 = b.rng()() & ~uint64_t(15);
  desc.dst = dst;
  return b.place(0, desc);
}

void span_round(Bench& b, const SpanCase& c) {
  begin_round(b);
  const char* what = c.name;
  std::string unit = c.unit;
  bool table = unit == "u_job.u_table";
  Signal state, state_n, alarm, cause, span_fault, validator;
  bool named = b.check(alarm.resolve("alarm") && cause.resolve("alarm_cause"), "alarm pins do not resolve") &&
               b.check(span_fault.resolve("u_job.u_watchdog.fault_span_reg"), "watchdog fault does not resolve") &&
               b.check(validator.resolve("u_validator.state_reg"), "validator state does not resolve");
  if (!table)
    named = named && b.check(state.resolve(unit + ".state_reg") && state_n.resolve(unit + ".state_n_reg"),
                             "%s state pair does not resolve", c.unit);
  if (!named) return;

  std::string kind = c.job;
  std::vector<Job*> jobs;
  if (kind == "rsa4") jobs.push_back(place_rsa(b, 0, 4, random_rsa(b.rng(), 4)).job);
  if (kind == "rsa2-queued")
    for (unsigned i = 0; i < 2; i++) jobs.push_back(place_rsa(b, 0, 2, random_rsa(b.rng(), 2)).job);
  if (kind == "crt1") jobs.push_back(place_crt(b, 1).job.job);
  if (kind == "x25519") jobs.push_back(place_x25519(b));
  std::map<Job*, std::map<uint64_t, unsigned>> passes;
  BusTap tap(b, [&](const SeenBeat& beat) {
    for (Job* job : jobs)
      if (job->fetched) count_once(job, passes[job], beat.addr);
  });
  Job* job = jobs.empty() ? nullptr : jobs.front();
  uint64_t due = 0;
  if (job) {
    b.doorbell(0, unsigned(jobs.size()));
    bool fetched = b.wait_until([&] {
      return std::all_of(jobs.begin(), jobs.end(), [](const Job* j) { return j->fetched; });
    }, 4000);
    if (!b.check(fetched, "%s: jobs not fetched", what)) return;
    const JobPrediction& p = job->pred;
    std::string moment = c.moment;
    uint64_t at = job->t0 + (moment == "fill"        ? p.fill / 2
                             : moment == "validator" ? p.fill + p.val / 2
                                                     : p.fill + p.val + std::min<uint64_t>(p.seq / 2, 3000));
    if (!b.check(at > b.cycle(), "%s: the %s moment passed before the flip", what, c.moment)) return;
    b.tick(unsigned(at - b.cycle()));
    due = job->t0 + p.fill + p.val + p.seq;
  } else {
    b.tick(500);
  }

  std::string set_name = c.unit;
  if (table) {
    // the running job's entry, the one in its sequencer
    int slot = -1;
    for (int i = 0; i < 2; i++) {
      Signal entry;
      if (entry.resolve("u_job.u_table.state_reg[" + std::to_string(i) + "]") && entry.low_bits() == kTableSeq)
        slot = i;
    }
    if (!b.check(slot >= 0, "%s: no job table entry in its sequencer", what)) return;
    set_name = "u_job.u_table.state_reg[" + std::to_string(slot) + "]";
    bool resolved = state.resolve(set_name) &&
                    state_n.resolve("u_job.u_table.state_n_reg[" + std::to_string(slot) + "]");
    if (!b.check(resolved, "%s: job table entry %d does not resolve", what, slot)) return;
  }
  uint64_t value = table ? kTableDrain : c.finish;
  uint64_t mask = table ? 0xf : 0x3;
  uint64_t before = state.low_bits();
  Verilated::threadContextp()->assertOn(false);
  b.alarm_expected = true;
  b.check_spans = false;
  std::string error;
  uint64_t flip_at = b.cycle();
  bool set = set_to(state, value, &error) && set_to(state_n, ~value & mask, &error);
  if (!b.check(set, "%s: %s", what, error.c_str())) return;
  uint64_t span_at = 0, alarm_at = 0, validator_at = 0;
  uint64_t validator_idle = validator.low_bits();
  bool alarmed = b.wait_until([&] {
    if (!span_at && span_fault.low_bits()) span_at = b.cycle();
    if (!validator_at && validator.low_bits() != validator_idle) validator_at = b.cycle();
    if (!alarm_at && alarm.low_bits()) alarm_at = b.cycle();
    return span_at && alarm_at;
  }, 64);
  unsigned seen_cause = unsigned(cause.low_bits());
  b.info("%s: %s %llu set to %llu, watchdog SPAN fault %lld and alarm %lld cycles later, cause 0x%02x%s", what,
         set_name.c_str(), (unsigned long long)before, (unsigned long long)value,
         span_at ? (long long)(span_at - flip_at) : -1LL, alarm_at ? (long long)(alarm_at - flip_at) : -1LL,
         seen_cause, table ? (validator_at ? ", validator started" : ", validator not started") : "");
  if (table && !b.check(validator_at != 0, "%s: the prefetched job's validator did not start, so the round misses "
                        "its case", what))
    return;
  b.check(span_at != 0, "%s: the watchdog raised no SPAN fault within 64 cycles", what);
  if (!b.check(alarm_at != 0, "%s: no alarm within 64 cycles", what)) return;
  b.check(seen_cause == reg::kCauseSpan || (seen_cause < reg::kCauseSpan && span_at && alarm_at == span_at + 1),
          "%s: alarm cause 0x%02x, SPAN (0x08) expected%s", what, seen_cause,
          span_at ? "" : " and the watchdog raised none");
  if (job) b.check(alarm_at < due, "%s: alarm at the due cycle of the sequencer done or later", what);
  (void)alarmed;

  for (Job* j : std::vector<Job*>(b.in_flight().begin(), b.in_flight().end())) j->pred.code = kFault;
  bool settled = b.wait_until([&] {
    return b.in_flight().empty() && b.memory().reads_outstanding() == 0 && b.memory().writes_outstanding() == 0;
  }, 4 * reg::kZeroizeBound + 20000);
  b.check(settled, "%s: jobs in flight or bursts open long after the alarm", what);
  for (Job* j : jobs) {
    b.check(j->done && j->code == kFault, "%s: job %u posted %s, FAULT expected", what, j->k,
            j->done ? code_name(j->code) : "nothing");
    if (b.held_bank_at_alarm(j))
      b.check(b.get(j->pred.dst.addr, j->pred.dst.bytes) == Bytes(j->pred.dst.bytes, 0),
              "%s: job %u destination not zeros after FAULT", what, j->k);
    else
      b.check(false, "%s: job %u held no operand bank at the alarm, so the round misses its case", what, j->k);
  }
  b.tick(50);
  uint32_t status = b.read(reg::kStatus);
  uint32_t alarm_reg = b.read(reg::kAlarm);
  b.check((status & reg::kStatusAlarm) && (status >> 8 & 0xff) == seen_cause && alarm_reg == (1u | seen_cause << 8),
          "%s: STATUS 0x%08x, ALARM 0x%08x, the alarm with cause 0x%02x expected", what, status, alarm_reg,
          seen_cause);
}

void rules_span(Bench& b) {
  const SpanCase cases[] = {
      {"early-validator", "rsa4", "validator", "u_validator", 3},
      {"early-sequencer", "rsa4", "sequencer", "u_expseq", 3},
      {"early-private", "crt1", "sequencer", "u_expseq.u_run", 2},
      {"idle-fill", "rsa4", "fill", "u_expseq", 3},
      {"idle-engine", "none", "", "u_expseq", 3},
      {"wrong-ecc", "rsa4", "sequencer", "u_ecc.u_seq", 2},
      {"wrong-exp", "x25519", "sequencer", "u_expseq", 3},
      {"start-over-due", "rsa2-queued", "sequencer", "u_job.u_table", 0},
  };
  for (const SpanCase& c : cases) span_round(b, c);
  b.alarm_expected = false;
  end_rounds(b);
}

#endif

}  // namespace

const std::vector<TestCase>& rules_pair_test_cases() {
  static const std::vector<TestCase> cases = {
#ifdef RPK_FAULT_BUILD
      {"rules-abort-banks", nullptr, rules_abort_banks},
      {"rules-integrity-beats", nullptr, rules_integrity_beats},
      {"rules-integrity-pair", nullptr, rules_integrity_pair},
      {"rules-keep-pair", nullptr, rules_keep_pair},
      {"rules-pair-cut", nullptr, rules_pair_cut},
      {"rules-span", nullptr, rules_span},
#endif
  };
  return cases;
}

}  // namespace rpk
