#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "jobs.h"
#include "tests.h"
#include "verilated.h"

namespace rpk {

namespace {

enum class Kind { kRsa, kBadOpcode, kBadPointer };

struct Entry {
  unsigned ring;
  Kind kind;
};

struct Mix {
  const char* name;
  std::vector<Entry> entries;
};

const std::vector<Mix>& mixes() {
  static const std::vector<Mix> all = {
      {"queue", {{0, Kind::kRsa}, {0, Kind::kRsa}, {0, Kind::kRsa}}},
      {"early", {{0, Kind::kBadOpcode}, {0, Kind::kRsa}}},
      {"pointer", {{0, Kind::kBadPointer}, {0, Kind::kRsa}}},
      {"rings", {{0, Kind::kRsa}, {1, Kind::kRsa}}},
  };
  return all;
}

constexpr unsigned kMaxRings = 2;
constexpr uint8_t kUndefinedOpcode = 0x99;
constexpr unsigned kHoldCycles = 20;
// a window runs from this many cycles ahead of a record's due cycle to as many after its write response, or after
// the descriptor fetch that follows the response
constexpr int64_t kMargin = 4;
constexpr int64_t kStride = 64;
constexpr int64_t kStrideFirst = 16;
constexpr uint64_t kAbortTimeout = 40000;
// a bound on a run of queued class 1 jobs, so a ring that stalls after the abort costs little
constexpr uint64_t kJobSlack = 1000;

struct Beat {
  uint64_t cycle = 0;
  uint64_t presented = 0;
  uint64_t addr = 0;
  SparseMemory::Beat data{};
  uint16_t strobe = 0;
};

struct Burst {
  uint64_t cycle = 0;
  uint64_t valid = 0;
  uint64_t addr = 0;
  unsigned beats = 0;
};

struct Response {
  uint64_t cycle = 0;
  uint64_t addr = 0;
};

// everything the memory saw in one run, and the wready holds it applies
struct BusLog {
  std::vector<Burst> reads;
  std::vector<Burst> writes;
  std::vector<Beat> beats;
  std::vector<Response> responses;
  bool w_waiting = false;
  uint64_t w_since = 0;
  std::vector<std::pair<uint64_t, uint64_t>> holds;
  uint64_t abort_at = 0;

  void clear() {
    reads.clear();
    writes.clear();
    beats.clear();
    responses.clear();
    w_waiting = false;
    holds.clear();
    abort_at = 0;
  }
};

struct Placed {
  unsigned ring = 0;
  uint32_t k = 0;
  Job* job = nullptr;
  JobPrediction pred;
};

// record cycles of a mix without an abort, counted from the first descriptor fetch
struct Timeline {
  std::vector<int64_t> due;
  std::vector<int64_t> response;
  std::vector<int64_t> next_fetch;
};

struct Failure {
  std::string mix;
  bool hold = false;
  int64_t offset = 0;
  std::string tags;
};

struct Tally {
  unsigned written[kMaxRings] = {};
  uint64_t codes[kCodes] = {};
  uint32_t irq[kMaxRings] = {};
};

uint64_t jobs_timeout(size_t jobs) { return (timing::rsa_public_span(1) + kJobSlack) * jobs; }

class Sweep {
 public:
  explicit Sweep(Bench& bench);
  bool reference(const Mix& mix, bool hold, Timeline* timeline);
  void run(const Mix& mix, bool hold, const Timeline& timeline, int64_t offset);
  void summary();

 private:
  void attach();
  void expect(bool condition, const char* tag, const char* format, ...);
  void set_up(const Mix& mix);
  void observe(const char* what, Timeline* timeline, bool from_model);
  bool wait_first_fetch();
  void hold_records(const Timeline& timeline);
  bool locate(uint64_t addr, unsigned* ring, uint32_t* k) const;
  bool descriptor(uint64_t addr, unsigned* ring, uint32_t* k) const;
  const Placed* find(unsigned ring, uint32_t k) const;
  Tally tally() const;
  void check_after_abort(const Tally& seen);
  void check_counts(const Tally& seen, const char* when);
  void check_bus_after_abort();
  void check_records();
  void check_refetch(size_t reads_before_enable, const Tally& before);
  void check_rings_drained(const char* when);
  void check_results();
  void further_doorbell();
  Placed place(unsigned ring, Kind kind);

  Bench& b_;
  BusLog log_;
  std::vector<Placed> placed_;
  unsigned rings_ = 1;
  uint32_t head_[kMaxRings] = {};
  uint64_t latency_ = 0;
  uint64_t t0_ = 0;
  std::set<std::string> tags_;
  uint64_t my_errors_ = 0;
  unsigned runs_ = 0;
  std::vector<Failure> failures_;
};

Sweep::Sweep(Bench& bench) : b_(bench) { attach(); }

void Sweep::attach() {
  AxiMemory& memory = b_.memory();
  auto read_addr = memory.on_read_addr;
  memory.on_read_addr = [this, read_addr](uint64_t cycle, uint64_t addr, unsigned beats) {
    log_.reads.push_back({cycle, cycle, addr, beats});
    read_addr(cycle, addr, beats);
  };
  auto write_addr = memory.on_write_addr;
  memory.on_write_addr = [this, write_addr](uint64_t cycle, uint64_t valid, uint64_t addr, unsigned beats) {
    log_.writes.push_back({cycle, valid, addr, beats});
    write_addr(cycle, valid, addr, beats);
  };
  auto write_beat = memory.on_write_beat;
  memory.on_write_beat = [this, write_beat](uint64_t cycle, uint64_t addr, const uint8_t* data, uint16_t strobe) {
    Beat beat;
    beat.cycle = cycle;
    beat.presented = log_.w_since;
    beat.addr = addr;
    std::copy(data, data + kBeatBytes, beat.data.begin());
    beat.strobe = strobe;
    log_.beats.push_back(beat);
    write_beat(cycle, addr, data, strobe);
  };
  auto write_resp = memory.on_write_resp;
  memory.on_write_resp = [this, write_resp](uint64_t cycle, uint64_t addr, uint8_t resp) {
    log_.responses.push_back({cycle, addr});
    write_resp(cycle, addr, resp);
  };

  // wready is decided a cycle ahead, from the holds that began before the abort
  b_.on_bus_cycle = [this](uint64_t cycle, const AxiRequest& request, const AxiResponse& response) {
    if (request.wvalid && !log_.w_waiting) log_.w_since = cycle;
    log_.w_waiting = request.wvalid && !response.wready;
    bool hold = false;
    for (const auto& [from, to] : log_.holds)
      hold |= cycle + 1 >= from && cycle + 1 < to && (!log_.abort_at || from <= log_.abort_at);
    b_.memory().config.w_stall = hold ? 1.0 : 0.0;
  };
}

void Sweep::expect(bool condition, const char* tag, const char* format, ...) {
  if (condition) {
    b_.check(true, "");
    return;
  }
  char text[512];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof text, format, args);
  va_end(args);
  b_.check(false, "%s: %s", tag, text);
  my_errors_++;
  tags_.insert(tag);
}

Placed Sweep::place(unsigned ring, Kind kind) {
  Placed placed;
  placed.ring = ring;
  placed.k = b_.ring(ring).placed;
  RsaOperands operands = random_rsa(b_.rng(), 1, 65537);
  if (kind == Kind::kRsa) {
    placed.job = place_rsa(b_, ring, 1, operands, kFlagIrq).job;
  } else if (kind == Kind::kBadOpcode) {
    placed.job = place_early(b_, ring, kUndefinedOpcode, 1);
  } else {
    uint64_t src0 = b_.alloc(ring, 64);
    uint64_t src1 = b_.alloc(ring, 64 + 16);
    placed.job = place_rsa_at(b_, ring, 1, operands, src0, src1, b_.ring(ring).setup.win_limit).job;
  }
  const RingSetup& setup = b_.ring(ring).setup;
  placed.pred = b_.model.predict(placed.job->desc_addr, Window{setup.win_base, setup.win_limit}, b_.reference(),
                                 b_.memory().faults);
  uint8_t want = kind == Kind::kRsa ? kOk : kind == Kind::kBadOpcode ? kBadOpcode : kBadPointer;
  expect(placed.pred.code == want, "model", "ring %u descriptor %u predicted %s, the mix wants %s", ring, placed.k,
         code_name(placed.pred.code), code_name(want));
  return placed;
}

void Sweep::set_up(const Mix& mix) {
  log_.clear();
  b_.memory().config.w_stall = 0;
  placed_.clear();
  tags_.clear();
  rings_ = 1;
  for (const Entry& entry : mix.entries) rings_ = std::max(rings_, entry.ring + 1);

  start(b_, rings_);
  for (unsigned r = 0; r < rings_; r++) {
    uint64_t before = b_.cycle();
    expect(b_.set_irq_enable(r, reg::kIrqDone | reg::kIrqError) == kRespOkay, "setup", "ring %u IRQ_ENABLE refused",
           r);
    latency_ = b_.axil().write_done_cycle - before;
  }

  for (const Entry& entry : mix.entries) placed_.push_back(place(entry.ring, entry.kind));
  for (unsigned r = 0; r < rings_; r++) {
    head_[r] = 0;
    for (const Entry& entry : mix.entries) head_[r] += entry.ring == r;
  }
  for (unsigned r = 0; r < rings_; r++)
    expect(b_.doorbell(r, head_[r]) == kRespOkay, "setup", "ring %u doorbell of %u refused", r, head_[r]);
}

bool Sweep::wait_first_fetch() {
  bool fetched = b_.wait_until(
      [this] {
        for (const Placed& p : placed_)
          if (p.job->fetched) return true;
        return false;
      },
      1000);
  expect(fetched, "fetch", "no descriptor fetched within 1,000 cycles of the doorbell");
  t0_ = ~uint64_t(0);
  for (const Placed& p : placed_)
    if (p.job->fetched) t0_ = std::min(t0_, p.job->t0);
  return fetched;
}

void Sweep::hold_records(const Timeline& timeline) {
  for (int64_t due : timeline.due)
    if (due >= 0) log_.holds.push_back({t0_ + uint64_t(due), t0_ + uint64_t(due) + kHoldCycles});
}

bool Sweep::locate(uint64_t addr, unsigned* ring, uint32_t* k) const {
  for (unsigned r = 0; r < rings_; r++) {
    const RingSetup& setup = b_.ring(r).setup;
    uint64_t area = kDescBytes * (uint64_t(1) << setup.size_log2);
    if (addr < setup.base + kCplOffset || addr >= setup.base + area) continue;
    if ((addr - setup.base - kCplOffset) % kDescBytes) continue;
    *ring = r;
    *k = uint32_t((addr - setup.base - kCplOffset) / kDescBytes);
    return true;
  }
  return false;
}

bool Sweep::descriptor(uint64_t addr, unsigned* ring, uint32_t* k) const {
  for (unsigned r = 0; r < rings_; r++) {
    const RingSetup& setup = b_.ring(r).setup;
    uint64_t area = kDescBytes * (uint64_t(1) << setup.size_log2);
    if (addr < setup.base || addr >= setup.base + area) continue;
    *ring = r;
    *k = uint32_t((addr - setup.base) / kDescBytes);
    return true;
  }
  return false;
}

const Placed* Sweep::find(unsigned ring, uint32_t k) const {
  for (const Placed& p : placed_)
    if (p.ring == ring && p.k == k) return &p;
  return nullptr;
}

// records written, with their strobes, as the memory took them
Tally Sweep::tally() const {
  Tally seen;
  for (const Beat& beat : log_.beats) {
    unsigned r = 0;
    uint32_t k = 0;
    if (!beat.strobe || !locate(beat.addr, &r, &k)) continue;
    seen.written[r]++;
    uint8_t code = beat.data[1];
    if (code < kCodes) seen.codes[code]++;
    if (code != kOk) seen.irq[r] |= reg::kIrqError;
    const Placed* p = find(r, k);
    if (p && (p->job->desc.flags & kFlagIrq)) seen.irq[r] |= reg::kIrqDone;
  }
  return seen;
}

void Sweep::check_after_abort(const Tally& seen) {
  for (unsigned r = 0; r < rings_; r++) {
    uint32_t tail = b_.read(reg::ring(r, reg::kTail));
    uint32_t head = b_.read(reg::ring(r, reg::kHead));
    uint32_t status = b_.read(reg::ring(r, reg::kRingStatus));
    expect(tail == seen.written[r], "tail", "ring %u TAIL reads %u after the abort, %u records written", r, tail,
           seen.written[r]);
    expect(head == head_[r], "head", "ring %u HEAD reads %u after the abort, expected %u", r, head, head_[r]);
    expect((status >> 16) == ((head_[r] - seen.written[r]) & 0xffff), "pending",
           "ring %u pending count reads %u after the abort, expected %u", r, status >> 16, head_[r] - seen.written[r]);
    expect((status & 3) == 0, "enabled", "ring %u STATUS 0x%08x after the abort, enabled or busy", r, status);
  }
  check_counts(seen, "after the abort");
}

void Sweep::check_counts(const Tally& seen, const char* when) {
  for (unsigned r = 0; r < rings_; r++) {
    uint32_t irq = b_.read(reg::ring(r, reg::kIrqStatus));
    expect(irq == seen.irq[r], "irq", "%s: ring %u IRQ_STATUS 0x%x, the records written give 0x%x", when, r, irq,
           seen.irq[r]);
  }
  for (unsigned code = 0; code < kCodes; code++) {
    uint32_t count = b_.read(uint16_t(reg::kErrcnt + 4 * code));
    expect(count == seen.codes[code], "errcnt", "%s: ERRCNT[0x%02x] %s reads %u, %llu records written", when, code,
           code_name(code), count, (unsigned long long)seen.codes[code]);
  }
}

// from the cycle after the abort's response, nothing new goes out and no beat carries data or strobes unless it
// was already presented in that cycle
void Sweep::check_bus_after_abort() {
  uint64_t at = log_.abort_at;
  for (const Burst& read : log_.reads)
    expect(read.valid <= at, "read-after", "read 0x%llx presented %llu cycles after the abort",
           (unsigned long long)read.addr, (unsigned long long)(read.valid - at));
  for (const Burst& write : log_.writes)
    expect(write.valid <= at, "write-after", "write 0x%llx presented %llu cycles after the abort",
           (unsigned long long)write.addr, (unsigned long long)(write.valid - at));
  for (const Beat& beat : log_.beats) {
    if (beat.presented <= at) continue;
    bool zero = std::all_of(beat.data.begin(), beat.data.end(), [](uint8_t byte) { return byte == 0; });
    unsigned r = 0;
    uint32_t k = 0;
    bool record = locate(beat.addr, &r, &k);
    expect(zero && !beat.strobe, record ? "record-after" : "beat-after",
           "%s beat 0x%llx presented %llu cycles after the abort with strobes 0x%04x%s",
           record ? "completion" : "write", (unsigned long long)beat.addr,
           (unsigned long long)(beat.presented - at), beat.strobe, zero ? "" : " and data");
  }
}

// every descriptor up to HEAD has exactly one record, in order, with the model's code
void Sweep::check_records() {
  std::vector<int64_t> last(rings_, -1);
  std::vector<std::vector<unsigned>> count(rings_);
  for (unsigned r = 0; r < rings_; r++) count[r].assign(b_.ring(r).entries(), 0);
  for (const Beat& beat : log_.beats) {
    unsigned r = 0;
    uint32_t k = 0;
    if (!beat.strobe || !locate(beat.addr, &r, &k)) continue;
    count[r][k]++;
    expect(int64_t(k) > last[r], "order", "ring %u record %u written after record %lld", r, k, (long long)last[r]);
    last[r] = std::max(last[r], int64_t(k));
    const Placed* p = find(r, k);
    if (!p) {
      expect(false, "stray", "ring %u record %u written for no descriptor placed", r, k);
      continue;
    }
    CompletionRecord record = CompletionRecord::unpack(beat.data.data());
    bool rest_zero = std::all_of(beat.data.begin() + 8, beat.data.end(), [](uint8_t byte) { return byte == 0; });
    expect(beat.strobe == 0xffff && record.done == 1 && rest_zero && record.seq == uint16_t(k) &&
               record.tag == p->job->desc.tag,
           "record", "ring %u record %u strobes 0x%04x DONE %u SEQ %u TAG 0x%08x, expected TAG 0x%08x", r, k,
           beat.strobe, record.done, record.seq, record.tag, p->job->desc.tag);
    expect(record.code == p->pred.code, "code", "ring %u record %u with %s, the model gives %s", r, k,
           code_name(record.code), code_name(p->pred.code));
  }
  for (unsigned r = 0; r < rings_; r++)
    for (uint32_t k = 0; k < head_[r]; k++)
      expect(count[r][k] == 1, count[r][k] ? "twice" : "missing", "ring %u descriptor %u has %u records", r, k,
             count[r][k]);
}

// a descriptor whose record was written is not fetched again, and each ring resumes at its TAIL
void Sweep::check_refetch(size_t reads_before_enable, const Tally& before) {
  bool resumed[kMaxRings] = {};
  for (size_t i = 0; i < log_.reads.size(); i++) {
    const Burst& read = log_.reads[i];
    if (read.cycle <= log_.abort_at) continue;
    unsigned r = 0;
    uint32_t k = 0;
    if (!descriptor(read.addr, &r, &k)) continue;
    expect(k >= before.written[r], "refetch",
           "ring %u descriptor %u fetched again after the abort although its record was written", r, k);
    if (i >= reads_before_enable && !resumed[r]) {
      resumed[r] = true;
      expect(k == before.written[r], "resume", "ring %u resumed at descriptor %u, %u records written", r, k,
             before.written[r]);
    }
  }
  for (unsigned r = 0; r < rings_; r++)
    expect(resumed[r] || before.written[r] >= head_[r], "resume", "ring %u never fetched again, %u of %u written", r,
           before.written[r], head_[r]);
}

void Sweep::check_rings_drained(const char* when) {
  for (unsigned r = 0; r < rings_; r++) {
    uint32_t tail = b_.read(reg::ring(r, reg::kTail));
    uint32_t head = b_.read(reg::ring(r, reg::kHead));
    uint32_t status = b_.read(reg::ring(r, reg::kRingStatus));
    expect(tail == head_[r] && head == head_[r], "drained", "%s: ring %u TAIL %u HEAD %u, expected both %u", when, r,
           tail, head, head_[r]);
    expect((status >> 16) == 0, "drained", "%s: ring %u pending count %u", when, r, status >> 16);
  }
}

void Sweep::check_results() {
  for (const Placed& p : placed_) {
    if (p.pred.code != kOk || !p.pred.dst_checked) continue;
    std::vector<uint8_t> seen = b_.get(p.pred.dst.addr, p.pred.dst_data.size());
    expect(seen == p.pred.dst_data, "result", "ring %u descriptor %u destination differs from the model", p.ring, p.k);
  }
}

void Sweep::further_doorbell() {
  for (unsigned r = 0; r < rings_; r++) {
    placed_.push_back(place(r, Kind::kRsa));
    uint8_t resp = b_.doorbell(r, 1);
    expect(resp == kRespOkay, "doorbell", "ring %u further DOORBELL answered %u", r, resp);
    if (resp == kRespOkay) head_[r]++;
  }
  b_.wait_jobs(jobs_timeout(rings_));
}

// record cycles of a run without an abort against the due cycles, which a run without holds sets from the model
void Sweep::observe(const char* what, Timeline* timeline, bool from_model) {
  if (from_model) {
    std::vector<size_t> order;
    for (size_t i = 0; i < placed_.size(); i++) order.push_back(i);
    std::sort(order.begin(), order.end(),
              [this](size_t a, size_t c) { return placed_[a].job->t0 < placed_[c].job->t0; });
    int64_t previous_due = -1;
    const JobPrediction* previous = nullptr;
    for (size_t i : order) {
      const Placed& p = placed_[i];
      const JobPrediction& pred = p.pred;
      int64_t due = int64_t(p.job->t0 - t0_ + pred.span);
      if (previous && !previous->early && !pred.early)
        due = std::max(due, previous_due - int64_t(previous->drain) + int64_t(pred.val + pred.seq + pred.drain));
      else if (previous && !previous->early)
        due = -1;
      timeline->due[i] = due;
      previous_due = due;
      previous = &pred;
    }
  }

  for (size_t i = 0; i < placed_.size(); i++) {
    const Placed& p = placed_[i];
    uint64_t cpl = p.job->desc_addr + kCplOffset;
    for (const Burst& write : log_.writes) {
      if (write.addr != cpl) continue;
      int64_t valid = int64_t(write.valid - t0_);
      expect(timeline->due[i] < 0 || valid == timeline->due[i], "timeline",
             "%s: ring %u record %u first valid at t0 + %lld, the model gives t0 + %lld", what, p.ring, p.k,
             (long long)valid, (long long)timeline->due[i]);
      // an early failure queued behind a running job has no due cycle of its own
      if (timeline->due[i] < 0) timeline->due[i] = valid;
    }
    for (const Response& response : log_.responses)
      if (response.addr == cpl) timeline->response[i] = int64_t(response.cycle - t0_);
    timeline->next_fetch[i] = -1;
    for (const Burst& read : log_.reads) {
      unsigned r = 0;
      uint32_t k = 0;
      if (int64_t(read.cycle - t0_) > timeline->response[i] && descriptor(read.addr, &r, &k)) {
        timeline->next_fetch[i] = int64_t(read.cycle - t0_);
        break;
      }
    }
  }

  check_records();
  check_rings_drained(what);
  check_counts(tally(), what);
  check_results();
  b_.check_rings();
  b_.check_counters();
  b_.check_irq();

  std::string cycles;
  for (size_t i = 0; i < placed_.size(); i++) {
    char text[128];
    int length = snprintf(text, sizeof text, "  ring %u #%u due t0%+lld response t0%+lld", placed_[i].ring,
                          placed_[i].k, (long long)timeline->due[i], (long long)timeline->response[i]);
    if (timeline->next_fetch[i] >= 0)
      snprintf(text + length, sizeof text - length, " next fetch t0%+lld", (long long)timeline->next_fetch[i]);
    cycles += text;
  }
  b_.info("%s:%s", what, cycles.c_str());
}

// without holds the due cycles come from the model, and with them the run repeats those of the run without
bool Sweep::reference(const Mix& mix, bool hold, Timeline* timeline) {
  uint64_t errors = b_.errors();
  std::string what = std::string("reference ") + mix.name + (hold ? " with holds" : "");
  set_up(mix);
  if (!wait_first_fetch()) return false;
  if (hold) {
    hold_records(*timeline);
  } else {
    timeline->due.assign(placed_.size(), -1);
    timeline->response.assign(placed_.size(), -1);
    timeline->next_fetch.assign(placed_.size(), -1);
  }
  b_.wait_jobs(jobs_timeout(placed_.size()));
  observe(what.c_str(), timeline, !hold);
  return b_.errors() == errors;
}

void Sweep::run(const Mix& mix, bool hold, const Timeline& timeline, int64_t offset) {
  uint64_t errors = b_.errors();
  my_errors_ = 0;
  runs_++;
  set_up(mix);
  Tally before;
  if (wait_first_fetch()) {
    if (hold) hold_records(timeline);
    uint64_t target = t0_ + uint64_t(offset);
    log_.abort_at = target;
    expect(b_.cycle() + latency_ <= target, "aim", "the abort cannot land at t0 + %lld", (long long)offset);
    while (b_.cycle() + latency_ < target) b_.tick();
    b_.engine_abort();
    expect(b_.axil().write_done_cycle == target, "aim", "abort response at t0 + %lld, aimed at t0 + %lld",
           (long long)(b_.axil().write_done_cycle - t0_), (long long)offset);
    log_.abort_at = b_.axil().write_done_cycle;

    uint32_t status = 0;
    bool idle = b_.wait_until(
        [&] {
          status = b_.read(reg::kStatus);
          return !(status & reg::kStatusAborting);
        },
        kAbortTimeout);
    expect(idle && (status & reg::kStatusDmaIdle), "aborting",
           "ABORTING did not clear with DMA_IDLE set (STATUS 0x%08x)", status);

    before = tally();
    check_after_abort(before);
    check_bus_after_abort();

    b_.engine_abort_settled();
    size_t reads_before_enable = log_.reads.size();
    for (unsigned r = 0; r < rings_; r++)
      expect(b_.enable_ring(r) == kRespOkay, "enable", "ring %u enable refused after the abort", r);
    b_.wait_jobs(jobs_timeout(placed_.size()));
    check_refetch(reads_before_enable, before);
    check_rings_drained("after the abort");
    check_results();

    further_doorbell();
    check_records();
    check_rings_drained("after a further doorbell");
    check_counts(tally(), "after a further doorbell");
    b_.check_rings();
    b_.check_counters();
    b_.check_irq();
  }

  uint64_t bench_errors = b_.errors() - errors - my_errors_;
  if (bench_errors) tags_.insert("bench");
  std::string written;
  for (unsigned r = 0; r < rings_; r++) written += (r ? "," : "") + std::to_string(before.written[r]);
  std::string tags;
  for (const std::string& tag : tags_) tags += (tags.empty() ? "" : " ") + tag;
  b_.info("sweep %-7s %-4s t0%+6lld  records before %s  %s%s", mix.name, hold ? "hold" : "", (long long)offset,
          written.c_str(), tags.empty() ? "ok" : "FAIL ", tags.c_str());
  if (!tags.empty()) failures_.push_back({mix.name, hold, offset, tags});
}

void Sweep::summary() {
  b_.info("%u runs, %zu failed", runs_, failures_.size());
  for (const Failure& failure : failures_)
    b_.info("  failed %s%s t0%+lld: %s", failure.mix.c_str(), failure.hold ? " hold" : "", (long long)failure.offset,
            failure.tags.c_str());
}

std::string plusarg(const char* name) {
  std::string match = Verilated::threadContextp()->commandArgsPlusMatch(name);
  std::string prefix = std::string("+") + name;
  return match.size() > prefix.size() ? match.substr(prefix.size()) : "";
}

std::vector<int64_t> window(const Timeline& timeline, size_t record) {
  std::vector<int64_t> offsets;
  int64_t end = std::max({timeline.response[record], timeline.due[record], timeline.next_fetch[record]}) + kMargin;
  for (int64_t offset = timeline.due[record] - kMargin; offset <= end; offset++) offsets.push_back(offset);
  return offsets;
}

std::vector<int64_t> stride(const Timeline& timeline, const std::set<int64_t>& taken) {
  int64_t end = 0;
  for (int64_t response : timeline.response) end = std::max(end, response + kMargin);
  std::vector<int64_t> offsets;
  for (int64_t offset = kStrideFirst; offset <= end; offset += kStride)
    if (!taken.count(offset)) offsets.push_back(offset);
  return offsets;
}

// +sweep-mix=NAME, +sweep-hold=0|1 and +sweep-offsets=A,B,... repeat chosen runs
void engine_abort_sweep(Bench& b, bool full) {
  Sweep sweep(b);
  std::string only_mix = plusarg("sweep-mix=");
  std::string only_hold = plusarg("sweep-hold=");
  std::vector<int64_t> only_offsets;
  std::stringstream list(plusarg("sweep-offsets="));
  for (std::string item; std::getline(list, item, ',');)
    if (!item.empty()) only_offsets.push_back(strtoll(item.c_str(), nullptr, 0));

  for (const Mix& mix : mixes()) {
    if (!only_mix.empty() && only_mix != mix.name) continue;
    if (only_mix.empty() && !full && std::string(mix.name) != "queue" && std::string(mix.name) != "early") continue;
    Timeline plain;
    if (!b.check(sweep.reference(mix, false, &plain), "%s: the run without an abort failed", mix.name)) continue;
    for (bool hold : {false, true}) {
      if (!only_hold.empty() && (only_hold == "1") != hold) continue;
      if (only_hold.empty() && !full && hold && std::string(mix.name) != "queue") continue;
      Timeline timeline = plain;
      if (hold && !b.check(sweep.reference(mix, true, &timeline), "%s: the run with holds and without an abort failed",
                           mix.name))
        continue;

      std::vector<int64_t> offsets = only_offsets;
      if (offsets.empty()) {
        std::set<int64_t> taken;
        size_t records = full ? timeline.due.size() : 1;
        for (size_t i = 0; i < records; i++)
          for (int64_t offset : window(timeline, i)) taken.insert(offset);
        offsets.assign(taken.begin(), taken.end());
        if (full && !hold)
          for (int64_t offset : stride(timeline, taken)) offsets.push_back(offset);
      }
      for (int64_t offset : offsets) sweep.run(mix, hold, timeline, offset);
    }
  }
  sweep.summary();
}

}  // namespace

const std::vector<TestCase>& abort_sweep_test_cases() {
  static const std::vector<TestCase> cases = {
      {"engine-abort-sweep",
       [](BenchOptions& options) {
         options.memory.read_latency = 4;
         options.memory.write_latency = 4;
       },
       [](Bench& b) { engine_abort_sweep(b, false); }},
      {"engine-abort-sweep-full",
       [](BenchOptions& options) {
         options.memory.read_latency = 4;
         options.memory.write_latency = 4;
       },
       [](Bench& b) { engine_abort_sweep(b, true); }},
  };
  return cases;
}

}  // namespace rpk
