#include <cstdio>
#include <cstring>
#include <string>
#include <vector>

#include "jobs.h"
#include "tests.h"

namespace rpk {

namespace {

constexpr uint8_t kUndefinedOpcode = 0x99;
constexpr unsigned kWreadyHold = 12;
// a sweep ends once the record's write response came this many cycles ahead of the abort's, since the engine
// sees a write response some cycles after the bus does
constexpr int kSweepLimit = 64;
constexpr uint64_t kAnsweredMargin = 8;

struct BusBeat {
  uint64_t cycle;
  uint64_t presented;
  uint64_t addr;
  uint16_t strobe;
  SparseMemory::Beat data;
};

// every read address, write address and write beat, as the memory takes them
struct BusLog {
  std::vector<std::pair<uint64_t, uint64_t>> reads;
  std::vector<std::pair<uint64_t, uint64_t>> write_addrs;
  std::vector<BusBeat> beats;
  std::vector<std::pair<uint64_t, uint64_t>> write_resps;

  void clear() {
    reads.clear();
    write_addrs.clear();
    beats.clear();
    write_resps.clear();
  }
  unsigned reads_of(uint64_t addr) const {
    unsigned count = 0;
    for (const auto& [cycle, at] : reads) count += at == addr;
    return count;
  }
  unsigned strobed_beats(uint64_t addr) const {
    unsigned count = 0;
    for (const BusBeat& beat : beats) count += beat.addr == addr && beat.strobe;
    return count;
  }
};

void watch(Bench& b, BusLog& log) {
  AxiMemory& memory = b.memory();
  auto read = memory.on_read_addr;
  memory.on_read_addr = [read, &log](uint64_t cycle, uint64_t addr, unsigned beats) {
    log.reads.push_back({cycle, addr});
    read(cycle, addr, beats);
  };
  auto write = memory.on_write_addr;
  memory.on_write_addr = [write, &log](uint64_t cycle, uint64_t valid, uint64_t addr, unsigned beats) {
    log.write_addrs.push_back({valid, addr});
    write(cycle, valid, addr, beats);
  };
  auto beat = memory.on_write_beat;
  memory.on_write_beat = [beat, &log, &memory](uint64_t cycle, uint64_t addr, const uint8_t* data, uint16_t strobe) {
    BusBeat seen{cycle, memory.beat_presented(), addr, strobe, {}};
    memcpy(seen.data.data(), data, kBeatBytes);
    log.beats.push_back(seen);
    beat(cycle, addr, data, strobe);
  };
  auto resp = memory.on_write_resp;
  memory.on_write_resp = [resp, &log](uint64_t cycle, uint64_t addr, uint8_t code) {
    log.write_resps.push_back({cycle, addr});
    resp(cycle, addr, code);
  };
}

uint32_t errcnt(Bench& b, unsigned code) { return b.read(uint16_t(reg::kErrcnt + 4 * code)); }

bool abort_settled(Bench& b) {
  uint32_t status = b.read(reg::kStatus);
  return !(status & reg::kStatusAborting) && (status & reg::kStatusDmaIdle);
}

struct Trial {
  char name;
  // cycle of the abort's response, counted from the cycle the record's write address is due
  int offset;
};

// One job, an engine abort timed against its completion record, then the ring enabled again. TAIL must count
// exactly the records in memory, and the fetch point must follow TAIL, so a descriptor whose record was lost
// runs once more and one whose record was written does not. Returns whether the record's write response came
// well before the abort's.
bool abort_trial(Bench& b, BusLog& log, const Trial& trial) {
  uint64_t errors = b.errors();
  char label[24];
  snprintf(label, sizeof label, "case %c %+d", trial.name, trial.offset);

  start(b);
  log.clear();
  Job* job = trial.name == 'C' ? place_early(b, 0, kUndefinedOpcode, 1)
                               : place_rsa(b, 0, 1, random_rsa(b.rng(), 1, 65537)).job;
  uint64_t desc = job->desc_addr;
  uint64_t cpl = desc + kCplOffset;
  uint32_t cpl_bus_before = errcnt(b, kCplBus);
  uint32_t irq_before = b.read(reg::ring(0, reg::kIrqStatus));

  b.check(b.doorbell(0, 1) == kRespOkay, "%s: doorbell refused", label);
  if (!b.check(b.wait_until([&] { return job->fetched; }, 1000), "%s: descriptor 0 not fetched", label)) return true;
  const JobPrediction p = job->pred;
  uint8_t want = trial.name == 'C' ? uint8_t(kBadOpcode) : uint8_t(kOk);
  b.check(p.code == want && p.early == (trial.name == 'C'), "%s: the model predicts %s", label, code_name(p.code));
  uint32_t errcnt_before = errcnt(b, p.code);

  // the record is due at t0 plus the model's span
  uint64_t t0 = job->t0;
  uint64_t due = t0 + p.span;
  uint64_t response = due + trial.offset;
  if (trial.name == 'B') b.memory().hold_wready(due, kWreadyHold);
  b.engine_abort(response);
  bool settled = b.wait_until([&] { return abort_settled(b); }, 20000);
  b.check(settled, "%s: ABORTING did not clear with DMA_IDLE set", label);
  b.memory().hold_wready(0, 0);

  // what the bus and memory hold of the record
  std::vector<uint64_t> record_addrs;
  for (const auto& [valid, addr] : log.write_addrs)
    if (addr == cpl) record_addrs.push_back(valid);
  std::vector<BusBeat> record_beats;
  for (const BusBeat& beat : log.beats)
    if (beat.addr == cpl) record_beats.push_back(beat);
  bool answered = false;
  for (const auto& [cycle, addr] : log.write_resps) answered |= addr == cpl && cycle + kAnsweredMargin <= response;
  uint8_t record[kBeatBytes];
  CompletionRecord{1, p.code, 0, p.tag}.pack(record);
  std::vector<uint8_t> held = b.get(cpl, kBeatBytes);
  bool written = !memcmp(held.data(), record, kBeatBytes);
  bool untouched = held == std::vector<uint8_t>(kBeatBytes, 0xee);
  b.check(written || untouched, "%s: the completion area holds neither the record nor its old bytes", label);
  b.check(record_addrs.size() <= 1 && record_beats.size() == record_addrs.size(),
          "%s: %zu record write addresses and %zu record beats", label, record_addrs.size(), record_beats.size());
  if (!record_addrs.empty())
    b.check(record_addrs[0] == due, "%s: record address valid at t0 + %llu, the model's span is %llu", label,
            (unsigned long long)(record_addrs[0] - t0), (unsigned long long)p.span);
  for (const BusBeat& beat : record_beats)
    b.check(beat.strobe == 0xffff || beat.strobe == 0, "%s: record beat strobes 0x%04x", label, beat.strobe);
  b.check(written == (log.strobed_beats(cpl) == 1), "%s: memory %s the record, %u record beats with strobes", label,
          written ? "holds" : "lacks", log.strobed_beats(cpl));

  // A beat presented before the abort completes as presented, one first presented after it carries no strobes.
  // The response cycle itself is left open, because a write takes effect in that cycle.
  if (!record_beats.empty()) {
    const BusBeat& beat = record_beats[0];
    if (beat.presented < response)
      b.check(written, "%s: the record beat presented at t0 + %llu, before the abort's response at t0 + %llu, was "
              "not written", label, (unsigned long long)(beat.presented - t0),
              (unsigned long long)(response - t0));
    if (beat.presented > response)
      b.check(!written, "%s: the record beat first presented at t0 + %llu, after the abort's response at t0 + %llu, "
              "was written", label, (unsigned long long)(beat.presented - t0),
              (unsigned long long)(response - t0));
  }
  if (trial.name == 'B' && !record_beats.empty()) {
    const BusBeat& beat = record_beats[0];
    b.check(beat.cycle >= due + kWreadyHold, "%s: the record beat was taken at t0 + %llu, inside the wready hold",
            label, (unsigned long long)(beat.cycle - t0));
  }

  // TAIL counts the records written, and a lost record moves no counter or interrupt bit
  uint32_t tail = b.read(reg::ring(0, reg::kTail));
  uint32_t pending = b.read(reg::ring(0, reg::kRingStatus)) >> 16;
  uint32_t cpl_bus = errcnt(b, kCplBus);
  uint32_t counted = errcnt(b, p.code);
  uint32_t irq = b.read(reg::ring(0, reg::kIrqStatus));
  b.check(tail == (written ? 1u : 0u), "%s: TAIL %u after the abort with %s", label, tail,
          written ? "the record written" : "no record written");
  b.check(pending == (written ? 0u : 1u), "%s: pending count %u after the abort", label, pending);
  b.check(cpl_bus == cpl_bus_before, "%s: ERRCNT[0x16] moved from %u to %u", label, cpl_bus_before, cpl_bus);
  uint32_t irq_want = irq_before | (written && p.code != kOk ? reg::kIrqError : 0);
  b.check(irq == irq_want, "%s: IRQ_STATUS 0x%x after the abort, expected 0x%x", label, irq, irq_want);
  b.check(counted == errcnt_before + (written ? 1u : 0u), "%s: ERRCNT[0x%02x] moved from %u to %u", label, p.code,
          errcnt_before, counted);
  char seen[96] = "no record address";
  if (!record_beats.empty())
    snprintf(seen, sizeof seen, "record beat presented at t0 + %llu, taken at t0 + %llu with strobes 0x%04x",
             (unsigned long long)(record_beats[0].presented - t0), (unsigned long long)(record_beats[0].cycle - t0),
             record_beats[0].strobe);

  // enabled again, the ring fetches from TAIL
  b.engine_abort_settled();
  b.check(b.enable_ring(0) == kRespOkay, "%s: ring 0 enable after the abort", label);
  if (written)
    b.tick(unsigned(p.span + 600));
  else
    b.wait_jobs(rsa_timeout(1, 1));
  unsigned fetches = log.reads_of(desc);
  uint32_t tail_after = b.read(reg::ring(0, reg::kTail));
  uint32_t head_after = b.read(reg::ring(0, reg::kHead));
  uint32_t pending_after = b.read(reg::ring(0, reg::kRingStatus)) >> 16;
  b.check(fetches == (written ? 1u : 2u), "%s: descriptor 0 fetched %u times, expected %u", label, fetches,
          written ? 1u : 2u);
  b.check(log.strobed_beats(cpl) == 1, "%s: record of descriptor 0 written %u times", label, log.strobed_beats(cpl));
  b.check(job->done && tail_after == 1 && head_after == 1 && pending_after == 0,
          "%s: after the ring is enabled again TAIL %u HEAD %u pending %u, expected 1, 1 and 0", label, tail_after,
          head_after, pending_after);

  // the ring stays usable
  RsaJob next = place_rsa(b, 0, 1, random_rsa(b.rng(), 1, 65537));
  uint8_t resp = b.doorbell(0, 1);
  b.check(resp == kRespOkay, "%s: a further doorbell answered %u", label, resp);
  if (resp == kRespOkay) b.wait_jobs(rsa_timeout(1, 1));
  b.check(next.job->done && next.job->code == kOk, "%s: the further job %s", label,
          next.job->done ? code_name(next.job->code) : "did not complete");
  b.check(log.reads_of(next.job->desc_addr) == 1, "%s: descriptor 1 fetched %u times", label,
          log.reads_of(next.job->desc_addr));
  uint32_t tail_end = b.read(reg::ring(0, reg::kTail));
  uint32_t head_end = b.read(reg::ring(0, reg::kHead));
  uint32_t pending_end = b.read(reg::ring(0, reg::kRingStatus)) >> 16;
  b.check(tail_end == 2 && head_end == 2 && pending_end == 0, "%s: at the end TAIL %u HEAD %u pending %u", label,
          tail_end, head_end, pending_end);
  b.check_rings();
  b.check_counters();
  b.check_irq();

  b.info("%s: response at t0 + %llu, record due at t0 + %llu, %s, %s, TAIL %u; enabled again: %u fetches, TAIL %u "
         "HEAD %u; further doorbell %s, TAIL %u HEAD %u; %s", label, (unsigned long long)(response - t0),
         (unsigned long long)p.span, seen, written ? "record in memory" : "no record in memory", tail, fetches,
         tail_after, head_after,
         resp == kRespOkay ? "OKAY" : "SLVERR", tail_end, head_end,
         b.errors() == errors ? "pass" : "FAIL");
  return answered;
}

// A: the abort lands around the record's address and beat, B: the same with wready held low from the record's
// address, so that the beat waits when it is presented, C: an early failure's record
void engine_abort_record(Bench& b) {
  BusLog log;
  watch(b, log);

  // A and C run until the abort comes well after the record's write response
  auto sweep = [&](char name, int first) {
    for (int offset = first; offset <= kSweepLimit; offset++)
      if (abort_trial(b, log, {name, offset})) return;
    b.check(false, "case %c: the record was still unanswered %d cycles after its address was due", name,
            kSweepLimit);
  };
  sweep('A', -4);
  for (int offset = 0; offset < int(kWreadyHold); offset++) abort_trial(b, log, {'B', offset});
  sweep('C', -1);
}

}  // namespace

const std::vector<TestCase>& abort_test_cases() {
  static const std::vector<TestCase> cases = {
      {"engine-abort-record",
       [](BenchOptions& options) {
         options.memory.read_latency = 4;
         options.memory.write_latency = 4;
       },
       engine_abort_record},
  };
  return cases;
}

}  // namespace rpk
