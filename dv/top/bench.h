#pragma once

#include <cstdarg>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <set>
#include <memory>
#include <random>
#include <string>
#include <unordered_map>
#include <unordered_set>
#include <vector>

#include "axi_memory.h"
#include "axil_master.h"
#include "bus_pins.h"
#include "rpk_model.h"
#include "streams.h"

class VerilatedContext;
class Vrpk_top;

namespace rpk {

// register offsets of the interface specification
namespace reg {
constexpr uint16_t kId = 0x000;
constexpr uint16_t kVersion = 0x004;
constexpr uint16_t kCtrl = 0x008;
constexpr uint16_t kStatus = 0x00c;
constexpr uint16_t kSlotZeroize = 0x010;
constexpr uint16_t kAlarm = 0x014;
constexpr uint16_t kSlotStatus = 0x040;
constexpr uint16_t kErrcnt = 0x080;
constexpr uint16_t kBaseLo = 0x00;
constexpr uint16_t kBaseHi = 0x04;
constexpr uint16_t kSize = 0x08;
constexpr uint16_t kDoorbell = 0x0c;
constexpr uint16_t kHead = 0x10;
constexpr uint16_t kTail = 0x14;
constexpr uint16_t kWinBaseLo = 0x18;
constexpr uint16_t kWinBaseHi = 0x1c;
constexpr uint16_t kWinLimitLo = 0x20;
constexpr uint16_t kWinLimitHi = 0x24;
constexpr uint16_t kWeight = 0x28;
constexpr uint16_t kRingCtrl = 0x2c;
constexpr uint16_t kRingStatus = 0x30;
constexpr uint16_t kIrqStatus = 0x34;
constexpr uint16_t kIrqEnable = 0x38;
constexpr uint32_t kIdValue = 0x52504b41;
constexpr uint32_t kVersionValue = 0x00010000;
constexpr uint32_t kStatusZeroized = 1u << 0;
constexpr uint32_t kStatusAlarm = 1u << 1;
constexpr uint32_t kStatusAborting = 1u << 2;
constexpr uint32_t kStatusDmaIdle = 1u << 3;
constexpr uint32_t kEnable = 1u << 0;
constexpr uint32_t kAbort = 1u << 1;
constexpr uint32_t kIrqDone = 1u << 0;
constexpr uint32_t kIrqError = 1u << 1;
constexpr unsigned kZeroizeBound = 2100;
constexpr uint32_t kCauseSpan = 0x08;
inline uint16_t ring(unsigned r, uint16_t offset) { return uint16_t(0x100 + 0x100 * r + offset); }
}  // namespace reg

struct RingSetup {
  uint64_t base = 0;
  unsigned size_log2 = 4;
  uint64_t win_base = 0;
  uint64_t win_limit = 0;
  unsigned weight = 1;
};

// a write beat with strobes, kept apart from later beats without strobes to the same address
struct StrobedBeat {
  unsigned count = 0;
  uint16_t strobe = 0;
  SparseMemory::Beat data{};
};

struct Job {
  unsigned ring = 0;
  uint32_t k = 0;
  uint64_t desc_addr = 0;
  Descriptor desc;
  JobPrediction pred;
  bool fetched = false;
  bool first = false;
  bool abort_allowed = false;
  uint64_t t0 = 0;
  uint64_t cpl_valid = 0;
  bool done = false;
  uint8_t code = 0;
  uint64_t span = 0;
  Job* previous = nullptr;
  std::map<uint64_t, unsigned> dst_count;
  std::map<uint64_t, SparseMemory::Beat> dst_seen;
  std::map<uint64_t, uint16_t> dst_strobe;
  std::set<uint64_t> dst_acked;
  std::map<uint64_t, StrobedBeat> pair_strobed;
  uint64_t pair_first = 0;
  std::set<uint64_t> read_beats;
  uint64_t first_read = 0;
  uint64_t fill_earliest = 0;
  uint64_t result_resp = 0;
  uint64_t cpl_resp = 0;
  int bank = -1;
  unsigned entropy_pending = 0;
  std::vector<uint64_t> secret_words;
  // next delivered entropy word to try as the job's blinding word
  size_t blind_next = 0;
};

struct RingState {
  RingSetup setup;
  bool configured = false;
  bool enabled = false;
  bool disabling = false;
  bool aborting = false;
  uint32_t head = 0;
  uint32_t placed = 0;
  uint32_t fetch_next = 0;
  uint32_t tail = 0;
  uint32_t cpl_next = 0;
  uint64_t disable_cycle = 0;
  uint32_t irq_slack = 0;
  uint32_t irq_status = 0;
  uint32_t irq_enable = 0;
  std::map<uint32_t, std::unique_ptr<Job>> jobs;
  uint64_t alloc_next = 0;
  uint64_t desc_addr(uint32_t k) const { return setup.base + kDescBytes * (k % (1u << setup.size_log2)); }
  uint32_t entries() const { return 1u << setup.size_log2; }
};

struct BenchOptions {
  uint64_t seed = 1;
  AxiMemoryConfig memory;
  bool axil_random = false;
  double entropy_stall = 0;
  double entropy_repeat = 0;
};

class Bench {
 public:
  Bench(int argc, char** argv, const BenchOptions& options);
  ~Bench();

  // clock and reset
  void tick(unsigned cycles = 1);
  void reset(unsigned cycles = 8);
  void assert_reset();
  void release_reset();
  uint64_t cycle() const { return cycle_; }
  uint64_t reset_release() const { return reset_release_; }

  // registers
  uint32_t read(uint16_t addr, uint8_t* resp = nullptr);
  uint8_t write(uint16_t addr, uint32_t data, uint8_t strobe = 0xf);
  // a write whose response comes in the given cycle, timed by the latency of the last write
  uint8_t write_at(uint16_t addr, uint32_t data, uint64_t response_cycle);
  void expect_read(uint16_t addr, uint32_t value, const char* what);
  void expect_write(uint16_t addr, uint32_t data, uint8_t resp, const char* what, uint8_t strobe = 0xf);
  void wait_zeroized();

  // rings and jobs
  void configure_ring(unsigned r, const RingSetup& setup);
  uint8_t enable_ring(unsigned r, bool on = true);
  uint8_t abort_ring(unsigned r);
  uint8_t set_irq_enable(unsigned r, uint32_t mask);
  uint8_t clear_irq(unsigned r, uint32_t mask);
  uint64_t alloc(unsigned r, uint64_t bytes, bool cross_page = false);
  void put(uint64_t addr, const std::vector<uint8_t>& bytes);
  void sync_reference(const Field& field);
  std::vector<uint8_t> get(uint64_t addr, uint64_t bytes) const { return axi_.memory.read(addr, bytes); }
  Job* place(unsigned r, const Descriptor& desc);
  uint8_t doorbell(unsigned r, uint32_t count);
  bool wait_jobs(uint64_t timeout);
  bool wait_until(const std::function<bool()>& condition, uint64_t timeout);
  // response_cycle, when set, is the cycle of the CTRL write's response
  void engine_abort(uint64_t response_cycle = 0);
  void engine_abort_settled();
  uint8_t clear_errcnt(unsigned code, uint32_t value, uint8_t strobe = 0xf);

  // checks
  void check_counters();
  void check_irq();
  void check_rings();
  bool check(bool condition, const char* format, ...);
  void info(const char* format, ...);
  int finish();

  AxiMemory& memory() { return axi_; }
  SparseMemory& reference() { return reference_; }
  AxilMaster& axil() { return axil_; }
  EntropySource& entropy() { return entropy_; }
  // a test that injects a fault expects the alarm
  bool alarm_expected = false;
  bool alarm() const { return alarm_; }
  uint8_t alarm_cause() const { return alarm_cause_; }
  // the first cycle of the alarm since reset, 0 while it is low
  uint64_t alarm_rise() const { return alarm_seen_ ? alarm_rise_ : 0; }
  // a FAULT job whose last output response came before the alarm reached its drain keeps what it wrote
  bool outputs_kept(const Job* job) const;
  // a job that had not begun its fill when the alarm rose held no operand bank and writes nothing
  bool held_bank_at_alarm(const Job* job) const;
  KeySource& keys() { return keys_; }
  RingState& ring(unsigned r) { return rings_[r]; }
  std::mt19937_64& rng() { return rng_; }
  const std::vector<Job*>& completed() const { return completed_; }
  const std::vector<unsigned>& fetch_order() const { return fetch_order_; }
  std::deque<Job*>& in_flight() { return in_flight_; }
  uint64_t errcnt(unsigned code) const { return errcnt_[code]; }
  bool key_ready_seen() const { return key_ready_seen_; }
  bool entropy_ready_seen_before_zeroized() const { return entropy_early_; }
  uint64_t errors() const { return errors_; }
  size_t job_secret_words() const { return job_secrets_.size(); }
  bool irq_pin(unsigned r) const;
  bool strict_queued_span = true;
  bool check_spans = true;
  bool check_schedule = true;
  uint64_t schedule_guard = 200;
  uint64_t schedule_checks() const { return schedule_checks_; }
  const EntropyBuffer& entropy_buffer() const { return entropy_buffer_; }
  Model model;

 private:
  struct PendingWrite {
    enum Kind { kCompletion, kDestination, kDiscarded } kind;
    Job* job;
    unsigned ring;
    uint32_t k;
    unsigned beats;
    uint64_t addr;
    unsigned total;
  };

  void on_read_addr(uint64_t cycle, uint64_t addr, unsigned beats);
  void on_write_addr(uint64_t cycle, uint64_t valid_cycle, uint64_t addr, unsigned beats);
  void on_write_beat(uint64_t cycle, uint64_t addr, const uint8_t* data, uint16_t strobe);
  void on_write_resp(uint64_t cycle, uint64_t addr, uint8_t resp);
  void on_register_read(uint64_t cycle, uint16_t addr, uint32_t data, uint8_t resp);
  void complete(unsigned r, uint32_t k, Job* job, const uint8_t* data, uint16_t strobe);
  void check_job(Job* job);
  void scan_beat(uint64_t addr, const uint8_t* data, const Job* job);
  bool defined_output(const Job* job, uint64_t addr, unsigned offset, const uint8_t* data) const;
  void refresh_secrets();
  void add_job_secrets(Job* job);
  void track_secret(Job* job, const std::vector<uint8_t>& value);
  void add_blinded_secrets();
  void drop_job_secrets(Job* job);
  void check_pair(Job* job);
  void check_after_alarm(Job* job, uint64_t cycle, uint64_t addr, const uint8_t* data, uint16_t strobe);
  void mark_destination(unsigned r, const Descriptor& desc);
  void lose_state();
  void apply_outputs();
  void drive_inputs();
  bool in_window(unsigned r, uint64_t addr, uint64_t bytes) const;
  bool eligible(unsigned r) const;
  void note_eligibility(unsigned r);
  void check_grant(unsigned r, uint64_t cycle);
  uint64_t queued_start(const Job* job) const;

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vrpk_top> top_;
  BenchOptions options_;
  uint64_t cycle_ = 0;
  bool rst_n_ = false;
  uint64_t reset_cycles_ = 0;
  uint64_t reset_release_ = 0;
  uint64_t errors_ = 0;

  AxiMemory axi_;
  AxilMaster axil_;
  EntropySource entropy_;
  KeySource keys_;
  AxiRequest axi_req_;
  AxiResponse axi_resp_;
  AxilRequest axil_req_;
  AxilResponse axil_resp_;
  bool ent_valid_ = false;
  uint64_t ent_data_ = 0;
  bool ent_ready_ = false;
  bool key_valid_ = false;
  uint8_t key_slot_ = 0;
  uint64_t key_data_ = 0;
  bool key_last_ = false;
  bool key_ready_ = false;
  uint8_t irq_ = 0;
  bool alarm_ = false;
  uint8_t alarm_cause_ = 0;

  SparseMemory reference_;
  RingState rings_[4];
  std::deque<Job*> in_flight_;
  std::deque<PendingWrite> pending_writes_;
  std::deque<PendingWrite> awaiting_b_;
  std::vector<std::unique_ptr<Job>> graveyard_;
  uint64_t errcnt_slack_[kCodes] = {};
  uint64_t checks_ = 0;
  uint64_t entropy_ready_first_ = 0;
  bool alarm_seen_ = false;
  uint64_t alarm_rise_ = 0;
  bool alarm_w_presented_ = false;
  bool alarm_ar_presented_ = false;
  uint64_t beats_after_alarm_ = 0;
  uint64_t reads_after_alarm_ = 0;
  bool bus_log_ = false;
  uint64_t error_limit_ = 40;
  bool w_presented_at_abort_ = false;
  std::vector<Job*> completed_;
  std::vector<unsigned> fetch_order_;
  uint64_t errcnt_[kCodes] = {};
  std::unordered_set<uint64_t> secrets_;
  std::unordered_set<uint32_t> secret_halves_;
  std::unordered_map<uint64_t, unsigned> job_secrets_;
  std::unordered_map<uint32_t, unsigned> job_secret_halves_;
  size_t secrets_entropy_ = 0;
  size_t secrets_keys_ = 0;
  bool key_ready_seen_ = false;
  bool entropy_early_ = false;
  bool zeroized_seen_ = false;
  uint64_t zeroized_clear_accept_ = 0;
  bool engine_aborted_ = false;
  bool engine_abort_open_ = false;
  uint64_t axil_write_latency_ = 0;
  uint64_t engine_abort_cycle_ = 0;
  std::mt19937_64 rng_;

  // weighted round-robin reference
  struct EligibilityChange {
    uint64_t cycle;
    unsigned ring;
    bool before;
  };
  unsigned grant_current_ = 0;
  unsigned grant_count_ = 0;
  std::deque<EligibilityChange> eligibility_changes_;
  uint64_t schedule_checks_ = 0;

  EntropyBuffer entropy_buffer_;

  // operand banks, held from a fill to the last result response, then cleared
  Job* bank_owner_[2] = {nullptr, nullptr};
  uint64_t bank_free_[2] = {0, 0};
  uint64_t clear_end_ = 0;
  bool banks_known_ = true;
  // a bank freed by a job without result writes, whose drain start the specification gives only as just after
  // its release decision, so the next fill is bounded below rather than exact
  bool bank_loose_[2] = {false, false};
  void release_silent(uint64_t cycle);
  void take_bank(Job* job, uint64_t cycle);
  void release_bank(Job* job, uint64_t cycle, uint64_t clear_after = 3);
};

}  // namespace rpk
