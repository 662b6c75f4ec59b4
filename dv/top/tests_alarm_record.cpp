#include <algorithm>
#include <cstdio>
#include <functional>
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

const char* const kParityPoint = "u_regs.base_par_reg";
const char* const kMonitorZeroize = "u_fault_mon.zeroize_reg";
constexpr uint8_t kUndefinedOpcode = 0x42;
constexpr uint8_t kPlaceholder = 0xee;
constexpr unsigned kHoldCycles = 12;
constexpr uint64_t kBeforeAddress = 4;
constexpr uint64_t kAfterResponse = 6;
constexpr uint64_t kSettle = 600;
constexpr uint64_t kQuiet = 200;

std::string plusarg(const char* name, const char* fallback) {
  std::string match = Verilated::threadContextp()->commandArgsPlusMatch(name);
  std::string prefix = std::string("+") + name;
  return match.size() > prefix.size() ? match.substr(prefix.size()) : fallback;
}

const FaultPoint* parity_point(Bench& b) {
  static std::vector<FaultPoint> points;
  if (points.empty()) {
    std::string error;
    bool read = read_fault_points(plusarg("fault-points=", "dv/tests/cases/fault_points.txt"), &points, &error);
    if (!b.check(read, "%s", error.c_str())) return nullptr;
  }
  for (const FaultPoint& point : points)
    if (point.name == kParityPoint) return &point;
  b.check(false, "'%s' is not a row of the fault point list", kParityPoint);
  return nullptr;
}

Signal named(Bench& b, const std::string& name) {
  Signal signal;
  b.check(signal.resolve(name), "'%s' does not resolve in the built model", name.c_str());
  return signal;
}

// reset, zeroization and ring 0 enabled with both interrupts, the checkers on and no alarm expected
void fresh(Bench& b) {
  b.memory().config.w_stall = 0;
  b.memory().config.b_stall = 0;
  start(b, 1);
  Verilated::threadContextp()->assertOn(true);
  b.alarm_expected = false;
  b.check_spans = true;
  b.check(b.set_irq_enable(0, reg::kIrqDone | reg::kIrqError) == kRespOkay, "IRQ_ENABLE write refused");
}

enum class Hold { kNone, kWriteData, kResponse };

struct Series {
  const char* name;
  bool early;
  Hold hold;
};

const Series kSeries[] = {
    {"RSA_PUBLIC", false, Hold::kNone},
    {"RSA_PUBLIC, wready held", false, Hold::kWriteData},
    {"RSA_PUBLIC, bvalid held", false, Hold::kResponse},
    {"BAD_OPCODE", true, Hold::kNone},
    {"BAD_OPCODE, wready held", true, Hold::kWriteData},
    {"BAD_OPCODE, bvalid held", true, Hold::kResponse},
};

Job* place_job(Bench& b, const Series& series) {
  if (series.early) return place_early(b, 0, kUndefinedOpcode, 1, kFlagIrq);
  return place_rsa(b, 0, 1, random_rsa(b.rng(), 1), kFlagIrq).job;
}

std::vector<uint8_t> record_bytes(const Job* job, uint8_t code) {
  CompletionRecord record;
  record.code = code;
  record.seq = uint16_t(job->k);
  record.tag = job->pred.tag;
  std::vector<uint8_t> bytes(kBeatBytes);
  record.pack(bytes.data());
  return bytes;
}

std::string hex(const uint8_t* data, size_t bytes) {
  std::string text;
  for (size_t i = 0; i < bytes; i++) {
    char pair[3];
    snprintf(pair, sizeof pair, "%02x", data[i]);
    text += pair;
  }
  return text;
}

struct RecordBeat {
  uint64_t cycle = 0;
  uint16_t strobe = 0;
  std::vector<uint8_t> data;
};

// cycles of the record's address, beat and response from t0 in the run without an alarm
struct Calibration {
  bool ok = false;
  uint64_t address = 0;
  uint64_t presented = 0;
  uint64_t beat = 0;
  uint64_t response = 0;
};

// One job on ring 0 from a fresh reset, its record's bus traffic and the destination's beats watched. A series may
// hold wready low from the record's address, which is due at the model's span, or the write response from the cycle
// after the record's beat.
class Run {
 public:
  Run(Bench& b, const Series& chosen) : bench(b), series(chosen) {
    fresh(b);
    job = place_job(b, series);
    record = job->desc_addr + kCplOffset;
    AxiMemory& memory = b.memory();
    previous_addr_ = memory.on_write_addr;
    previous_beat_ = memory.on_write_beat;
    previous_resp_ = memory.on_write_resp;
    memory.on_write_addr = [this](uint64_t cycle, uint64_t valid, uint64_t addr, unsigned length) {
      if (addr == record)
        addresses.push_back(valid);
      else if (alarm_at && valid >= alarm_at && !destination(addr))
        stray.push_back(addr);
      previous_addr_(cycle, valid, addr, length);
    };
    memory.on_write_beat = [this](uint64_t cycle, uint64_t addr, const uint8_t* data, uint16_t strobe) {
      if (addr == record) {
        beats.push_back({cycle, strobe, std::vector<uint8_t>(data, data + kBeatBytes)});
        if (series.hold == Hold::kResponse && !hold_from) hold_from = cycle + 1;
      }
      if (destination(addr) && alarm_at && cycle >= alarm_at) rewritten++;
      previous_beat_(cycle, addr, data, strobe);
    };
    memory.on_write_resp = [this](uint64_t cycle, uint64_t addr, uint8_t resp) {
      if (addr == record) responses.push_back(cycle);
      previous_resp_(cycle, addr, resp);
    };
  }
  Run(const Run&) = delete;
  Run& operator=(const Run&) = delete;
  ~Run() {
    bench.memory().config.w_stall = 0;
    bench.memory().config.b_stall = 0;
    bench.memory().on_write_addr = previous_addr_;
    bench.memory().on_write_beat = previous_beat_;
    bench.memory().on_write_resp = previous_resp_;
  }

  bool dispatch() {
    bench.check(bench.doorbell(0, 1) == kRespOkay, "%s: doorbell refused", series.name);
    if (!bench.check(bench.wait_until([&] { return job->fetched; }, 4000), "%s: job never fetched", series.name))
      return false;
    t0 = job->t0;
    if (series.hold == Hold::kWriteData) hold_from = t0 + job->pred.span;
    return true;
  }

  void step() {
    uint64_t now = bench.cycle();
    bool held = hold_from && now >= hold_from && now < hold_from + kHoldCycles;
    bench.memory().config.w_stall = held && series.hold == Hold::kWriteData ? 1.0 : 0;
    bench.memory().config.b_stall = held && series.hold == Hold::kResponse ? 1.0 : 0;
    bench.tick();
    if (alarm_at && now == alarm_at) w_at_rise = bench.axi_request().wvalid;
    if (!w_first && !addresses.empty() && bench.axi_request().wvalid) w_first = now;
    if (zeroize.resolved() && bench.alarm() && zeroize.low_bits()) zeroize_last = bench.cycle();
  }

  // a doorbell written cycle by cycle, so that the hold goes on
  uint8_t doorbell() {
    while (bench.axil().busy()) step();
    bench.ring(0).head++;
    bench.axil().start_write(reg::ring(0, reg::kDoorbell), 1);
    while (bench.axil().busy()) step();
    if (bench.axil().write_resp != kRespOkay) bench.ring(0).head--;
    return bench.axil().write_resp;
  }

  bool destination(uint64_t addr) const {
    return !job->pred.early && job->fetched && job->pred.dst.holds_beat(addr);
  }

  Bench& bench;
  const Series& series;
  Job* job = nullptr;
  uint64_t record = 0;
  uint64_t t0 = 0;
  uint64_t hold_from = 0;
  uint64_t alarm_at = 0;
  bool w_at_rise = false;
  uint64_t w_first = 0;
  Signal zeroize;
  uint64_t zeroize_last = 0;
  std::vector<uint64_t> addresses;
  std::vector<RecordBeat> beats;
  std::vector<uint64_t> responses;
  std::vector<uint64_t> stray;
  unsigned rewritten = 0;

 private:
  std::function<void(uint64_t, uint64_t, uint64_t, unsigned)> previous_addr_;
  std::function<void(uint64_t, uint64_t, const uint8_t*, uint16_t)> previous_beat_;
  std::function<void(uint64_t, uint64_t, uint8_t)> previous_resp_;
};

// cycles from a parity flip to the alarm's rise
uint64_t alarm_delay(Bench& b, const FaultPoint& point) {
  fresh(b);
  b.tick(50);
  Signal target = named(b, point.name);
  if (!target.resolved()) return 0;
  b.alarm_expected = true;
  uint64_t flipped = b.cycle();
  std::string error;
  if (!b.check(target.flip(point.bits, &error), "%s", error.c_str())) return 0;
  if (!b.check(b.wait_until([&] { return b.alarm(); }, 16), "no alarm within 16 cycles of the flip of %s",
               point.name.c_str()))
    return 0;
  b.check(b.alarm_cause() == point.cause, "flip of %s: alarm_cause 0x%02x, 0x%02x expected", point.name.c_str(),
          b.alarm_cause(), point.cause);
  return b.alarm_rise() - flipped;
}

// the job alone without an alarm: its code, record, counters and interrupts as the bench predicts them
Calibration calibrate(Bench& b, const Series& series) {
  Calibration out;
  Run run(b, series);
  if (!run.dispatch()) return out;
  uint64_t limit = b.cycle() + rsa_timeout(1, 1);
  while (!(run.job->done && run.responses.size() == 1 && !b.memory().writes_outstanding()) && b.cycle() < limit)
    run.step();
  Job* job = run.job;
  if (!b.check(job->done && run.addresses.size() == 1 && run.beats.size() == 1 && run.responses.size() == 1 &&
                   run.w_first,
               "%s without an alarm: record not written once (%zu addresses, %zu beats, %zu responses)", series.name,
               run.addresses.size(), run.beats.size(), run.responses.size()))
    return out;
  b.check(job->code == job->pred.code, "%s without an alarm: %s posted, %s expected", series.name,
          code_name(job->code), code_name(job->pred.code));
  b.tick(20);
  b.check_counters();
  b.check_irq();
  b.check_rings();
  out.address = run.addresses[0] - run.t0;
  out.presented = run.w_first - run.t0;
  out.beat = run.beats[0].cycle - run.t0;
  out.response = run.responses[0] - run.t0;
  out.ok = b.check(out.address == job->pred.span, "%s without an alarm: record address at t0 + %llu, span %llu",
                   series.name, (unsigned long long)out.address, (unsigned long long)job->pred.span);
  b.info("%s without an alarm: %s, last result response at t0 + %lld, record address at + %llu, beat presented at "
         "+ %llu and taken at + %llu, response at + %llu", series.name, code_name(job->code),
         job->result_resp ? (long long)(job->result_resp - run.t0) : -1ll, (unsigned long long)out.address,
         (unsigned long long)out.presented, (unsigned long long)out.beat, (unsigned long long)out.response);
  return out;
}

enum class Outcome { kNone, kFaultRecord, kLost, kWritten };

const char* outcome_name(Outcome outcome) {
  switch (outcome) {
    case Outcome::kFaultRecord:
      return "FAULT record";
    case Outcome::kLost:
      return "counted as CPL_BUS";
    case Outcome::kWritten:
      return "written with its code";
    default:
      return "no single outcome";
  }
}

// The master holds the record from the first cycle of its write address at the latest, and the cycle in which it
// takes it before that is not specified, so an alarm before the address may find a FAULT record to post or a record
// to flush. From the address on, a record whose beat has not been presented when the alarm rises goes out with every
// strobe clear and counts as CPL_BUS; one whose beat was presented at the rise or went out before it is written and
// counts under its own code, whether or not its response has come.
std::vector<Outcome> allowed(const Calibration& calibration, uint64_t offset, bool presented) {
  if (offset < calibration.address) return {Outcome::kFaultRecord, Outcome::kLost};
  if (offset > calibration.beat || presented) return {Outcome::kWritten};
  return {Outcome::kLost};
}

// One alarm at t0 + offset, then the doorbell of a second descriptor, and the state once the alarm's zeroization
// and any FAULT record are over.
void alarm_round(Bench& b, const Series& series, const FaultPoint& point, uint64_t delay,
                 const Calibration& calibration, uint64_t offset, unsigned* counts) {
  Run run(b, series);
  Job* job = run.job;
  Job* next = place_rsa(b, 0, 1, random_rsa(b.rng(), 1), kFlagIrq).job;
  run.zeroize = named(b, kMonitorZeroize);
  Signal target = named(b, point.name);
  if (!target.resolved() || !run.zeroize.resolved() || !run.dispatch()) return;
  char what[96];
  snprintf(what, sizeof what, "%s, alarm at t0 + %llu", series.name, (unsigned long long)offset);

  // the flip
  uint64_t rise = run.t0 + offset;
  if (!b.check(rise > b.cycle() + delay, "%s: t0 + %llu has passed", what, (unsigned long long)offset)) return;
  while (b.cycle() < rise - delay) run.step();
  b.alarm_expected = true;
  run.alarm_at = rise;
  std::string error;
  if (!b.check(target.flip(point.bits, &error), "%s: %s", what, error.c_str())) return;
  while (b.cycle() <= rise) run.step();
  if (!b.check(b.alarm() && b.alarm_rise() == rise, "%s: alarm rose at %lld from the intended cycle", what,
               b.alarm() ? (long long)b.alarm_rise() - (long long)rise : 0ll))
    return;

  // nothing is fetched once the alarm is up
  b.check(run.doorbell() == kRespOkay, "%s: doorbell after the alarm refused", what);
  while (b.cycle() < rise + reg::kZeroizeBound + kSettle) run.step();
  uint64_t quiet = b.cycle();
  while (b.cycle() < quiet + kQuiet) run.step();
  b.check(b.memory().last_request_cycle() < quiet && !b.memory().reads_outstanding() &&
              !b.memory().writes_outstanding(),
          "%s: the master is not idle %llu cycles after the alarm (last request at +%llu, %u reads and %u writes "
          "outstanding)", what, (unsigned long long)(quiet - rise),
          (unsigned long long)(b.memory().last_request_cycle() - rise), b.memory().reads_outstanding(),
          b.memory().writes_outstanding());
  b.check(!next->fetched, "%s: the descriptor rung after the alarm was fetched", what);
  b.check(run.stray.empty(), "%s: %zu write bursts after the alarm outside the record and destination, first "
          "0x%llx", what, run.stray.size(), run.stray.empty() ? 0ull : (unsigned long long)run.stray[0]);

  // the alarm and its cause
  b.check(b.alarm() && b.alarm_cause() == point.cause, "%s: alarm %u cause 0x%02x, 0x%02x expected", what,
          b.alarm(), b.alarm_cause(), point.cause);
  uint32_t alarm = b.read(reg::kAlarm);
  b.check(alarm == (1u | point.cause << 8), "%s: ALARM 0x%08x, 0x%08x expected", what, alarm, 1u | point.cause << 8);
  uint32_t status = b.read(reg::kStatus);
  b.check((status & reg::kStatusAlarm) && (status >> 8 & 0xff) == point.cause && (status & reg::kStatusDmaIdle) &&
              !(status & reg::kStatusAborting),
          "%s: STATUS 0x%08x, ALARM and DMA_IDLE set, CAUSE 0x%02x and ABORTING clear expected", what, status,
          point.cause);

  // the ring
  uint32_t head = b.read(reg::ring(0, reg::kHead));
  uint32_t tail = b.read(reg::ring(0, reg::kTail));
  uint32_t ring = b.read(reg::ring(0, reg::kRingStatus));
  b.check(head == 2, "%s: HEAD %u, 2 expected", what, head);
  b.check(tail == 1, "%s: TAIL %u, the job counted exactly once expected", what, tail);
  b.check((ring >> 16) == ((head - tail) & 0xffff) && !(ring & 2), "%s: ring STATUS 0x%08x with HEAD %u and TAIL %u, "
          "not busy expected", what, ring, head, tail);

  // the counters name the outcome
  uint32_t counts_seen[kCodes];
  for (unsigned code = 0; code < kCodes; code++) counts_seen[code] = b.read(uint16_t(reg::kErrcnt + 4 * code));
  uint8_t own = job->pred.code;
  uint32_t fault = counts_seen[kFault], lost = counts_seen[kCplBus], mine = counts_seen[own];
  Outcome seen = Outcome::kNone;
  if (fault == 1 && lost == 0 && mine == 0) seen = Outcome::kFaultRecord;
  if (lost == 1 && fault == 0 && mine <= 1) seen = Outcome::kLost;
  if (mine == 1 && fault == 0 && lost == 0) seen = Outcome::kWritten;
  for (unsigned code = 0; code < kCodes; code++)
    if (code != own && code != kFault && code != kCplBus)
      b.check(counts_seen[code] == 0, "%s: ERRCNT[0x%02x] %s reads %u, 0 expected", what, code, code_name(code),
              counts_seen[code]);
  bool presented = false;
  for (const RecordBeat& beat : run.beats)
    if (beat.cycle >= rise) {
      presented = run.w_at_rise;
      break;
    }
  std::vector<Outcome> may = allowed(calibration, offset, presented);
  std::string names;
  for (Outcome outcome : may) names += std::string(names.empty() ? "" : " or ") + outcome_name(outcome);
  b.check(std::find(may.begin(), may.end(), seen) != may.end(),
          "%s: ERRCNT[FAULT] %u, ERRCNT[CPL_BUS] %u, ERRCNT[%s] %u give %s, %s expected", what, fault, lost,
          code_name(own), mine, outcome_name(seen), names.c_str());
  counts[int(seen)]++;

  // interrupts
  uint32_t irq = b.read(reg::ring(0, reg::kIrqStatus));
  uint32_t enable = b.read(reg::ring(0, reg::kIrqEnable));
  b.check(b.irq_pin(0) == ((irq & enable) != 0), "%s: irq[0] %u with IRQ_STATUS 0x%x and IRQ_ENABLE 0x%x", what,
          b.irq_pin(0), irq, enable);
  uint32_t done = job->pred.irq_done ? reg::kIrqDone : 0;
  uint32_t want_irq = seen == Outcome::kFaultRecord ? done | reg::kIrqError
                      : seen == Outcome::kWritten   ? done | (own != kOk ? reg::kIrqError : 0)
                                                    : reg::kIrqError;
  uint32_t free_bits = seen == Outcome::kLost ? reg::kIrqDone : 0;
  b.check((irq & ~free_bits) == want_irq, "%s: IRQ_STATUS 0x%x, 0x%x%s expected for %s", what, irq, want_irq,
          free_bits ? " with DONE free" : "", outcome_name(seen));

  // the record on the bus and in memory
  std::vector<uint8_t> memory = b.get(run.record, kBeatBytes);
  std::vector<uint8_t> placeholder(kBeatBytes, kPlaceholder);
  std::vector<uint8_t> written = record_bytes(job, own);
  std::vector<uint8_t> faulted = record_bytes(job, kFault);
  for (uint64_t valid : run.addresses)
    if (valid < rise)
      b.check(valid == run.t0 + calibration.address, "%s: record address at t0 + %llu before the alarm, + %llu "
              "without it", what, (unsigned long long)(valid - run.t0), (unsigned long long)calibration.address);
  for (uint64_t cycle : run.responses)
    if (cycle < rise)
      b.check(cycle == run.t0 + calibration.response, "%s: record response at t0 + %llu before the alarm, + %llu "
              "without it", what, (unsigned long long)(cycle - run.t0), (unsigned long long)calibration.response);
  bool presented_used = false;
  unsigned strobed = 0;
  std::vector<uint8_t> last_strobed;
  for (const RecordBeat& beat : run.beats) {
    bool before = beat.cycle < rise;
    bool at_rise = !before && presented && !presented_used;
    presented_used |= !before;
    if (beat.strobe) {
      strobed++;
      last_strobed = beat.data;
    }
    std::string seen_beat = hex(beat.data.data(), kBeatBytes);
    if (before || at_rise) {
      b.check(beat.strobe == 0xffff && beat.data == written, "%s: record beat at t0 + %llu %s the alarm carries %s "
              "strobes 0x%04x, the record %s expected", what, (unsigned long long)(beat.cycle - run.t0),
              before ? "before" : "presented at", seen_beat.c_str(), beat.strobe,
              hex(written.data(), kBeatBytes).c_str());
      continue;
    }
    // a beat the master sends after the alarm is either the flushed record or the FAULT record
    bool flushed = beat.strobe == 0 && std::all_of(beat.data.begin(), beat.data.end(), [](uint8_t x) { return !x; });
    bool fault_record = seen == Outcome::kFaultRecord && beat.strobe == 0xffff && beat.data == faulted;
    b.check(flushed || fault_record, "%s: record beat at alarm + %llu carries %s strobes 0x%04x, %s expected", what,
            (unsigned long long)(beat.cycle - rise), seen_beat.c_str(), beat.strobe,
            seen == Outcome::kFaultRecord ? "the FAULT record" : "zeros with every strobe clear");
  }
  b.check(run.addresses.size() <= 1 && run.beats.size() == run.addresses.size(),
          "%s: %zu record addresses and %zu record beats, one of each at most expected", what, run.addresses.size(),
          run.beats.size());
  b.check(memory == (strobed ? last_strobed : placeholder), "%s: record area holds %s after %u strobed beats", what,
          hex(memory.data(), kBeatBytes).c_str(), strobed);

  switch (seen) {
    case Outcome::kFaultRecord:
      b.check(memory == faulted && run.addresses.size() == 1 && run.addresses[0] > run.zeroize_last,
              "%s: FAULT counted, but memory holds %s and the record address came at alarm + %lld with the "
              "zeroization up until + %lld", what, hex(memory.data(), kBeatBytes).c_str(),
              run.addresses.empty() ? -1ll : (long long)(run.addresses[0] - rise),
              (long long)run.zeroize_last - (long long)rise);
      break;
    case Outcome::kLost:
      b.check(memory == placeholder, "%s: CPL_BUS counted, but memory holds %s", what,
              hex(memory.data(), kBeatBytes).c_str());
      break;
    case Outcome::kWritten:
      b.check(memory == written && run.responses.size() == 1, "%s: %s counted, but memory holds %s after %zu "
              "responses", what, code_name(own), hex(memory.data(), kBeatBytes).c_str(), run.responses.size());
      break;
    default:
      break;
  }

  // the destination, kept by a job whose last result response came three or more cycles before the alarm
  if (!job->pred.early) {
    const JobPrediction& p = job->pred;
    bool kept = job->result_resp && rise >= job->result_resp + 3;
    std::vector<uint8_t> dst = b.get(p.dst.addr, p.dst.bytes);
    std::vector<uint8_t> want = kept ? p.dst_data : std::vector<uint8_t>(p.dst.bytes, 0);
    b.check(p.dst_checked && dst == want, "%s: destination differs from %s", what, kept ? "the result" : "zeros");
    if (kept)
      b.check(run.rewritten == 0, "%s: %u destination beats after the alarm, although the job had given up its "
              "bank", what, run.rewritten);
  }

  if (presented) counts[4 + int(seen)]++;
  if (seen == Outcome::kFaultRecord && !run.addresses.empty())
    b.info("%s: %s, its address at alarm + %llu, the zeroization ended at + %llu", what, outcome_name(seen),
           (unsigned long long)(run.addresses[0] - rise), (unsigned long long)(run.zeroize_last - rise));
  else
    b.info("%s: %s%s", what, outcome_name(seen), presented ? ", its beat presented at the rise" : "");
}

// every cycle from a few before the record's address to a few after its response, or with sent_only the cycles in
// which its beat has been presented and no response has come
void alarm_record(Bench& b, bool sent_only) {
  b.alarm_records_to_test = true;
  const FaultPoint* point = parity_point(b);
  if (!point) return;
  uint64_t delay = alarm_delay(b, *point);
  if (!delay) return;
  b.info("the alarm rises %llu cycles after the flip of %s", (unsigned long long)delay, point->name.c_str());

  for (const Series& series : kSeries) {
    Calibration calibration = calibrate(b, series);
    if (!calibration.ok) continue;
    unsigned counts[8] = {};
    uint64_t first = sent_only ? calibration.presented : calibration.address - kBeforeAddress;
    uint64_t last = sent_only ? calibration.response - 1 : calibration.response + kAfterResponse;
    for (uint64_t offset = first; offset <= last; offset++)
      alarm_round(b, series, *point, delay, calibration, offset, counts);
    b.info("%s: alarms at t0 + %llu to + %llu: %u FAULT records, %u counted as CPL_BUS, %u written with their code; "
           "of the records presented at the rise %u counted as CPL_BUS and %u written", series.name,
           (unsigned long long)first, (unsigned long long)last, counts[int(Outcome::kFaultRecord)],
           counts[int(Outcome::kLost)], counts[int(Outcome::kWritten)], counts[4 + int(Outcome::kLost)],
           counts[4 + int(Outcome::kWritten)]);
  }
  fresh(b);
}

#endif

}  // namespace

const std::vector<TestCase>& alarm_record_test_cases() {
  static const std::vector<TestCase> cases = {
#ifdef RPK_FAULT_BUILD
      {"alarm-record", nullptr, [](Bench& b) { alarm_record(b, false); }},
      {"alarm-record-sent", nullptr, [](Bench& b) { alarm_record(b, true); }},
#endif
  };
  return cases;
}

}  // namespace rpk
