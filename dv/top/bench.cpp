#include "bench.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "Vrpk_top.h"
#include "verilated.h"

namespace rpk {

static uint64_t load_le(const uint8_t* bytes) {
  uint64_t value = 0;
  for (int i = 7; i >= 0; i--) value = value << 8 | bytes[i];
  return value;
}

static uint64_t load_be(const uint8_t* bytes) {
  uint64_t value = 0;
  for (int i = 0; i < 8; i++) value = value << 8 | bytes[i];
  return value;
}

static bool overlaps(uint64_t a, uint64_t a_end, uint64_t b, uint64_t b_end) { return a < b_end && b < a_end; }

Bench::Bench(int argc, char** argv, const BenchOptions& options) : options_(options), rng_(options.seed) {
  context_ = std::make_unique<VerilatedContext>();
  context_->commandArgs(argc, argv);
  top_ = std::make_unique<Vrpk_top>(context_.get(), "TOP");

  axi_.configure(options.memory);
  axil_.random_delays = options.axil_random;
  axil_.seed(options.seed * 3 + 1);
  entropy_.seed(options.seed * 5 + 2);
  entropy_.stall = options.entropy_stall;
  entropy_.repeat = options.entropy_repeat;

  axi_.on_violation = [this](const std::string& text) { check(false, "%s", text.c_str()); };
  axil_.on_violation = [this](const std::string& text) { check(false, "%s", text.c_str()); };
  axi_.on_read_addr = [this](uint64_t c, uint64_t a, unsigned b) { on_read_addr(c, a, b); };
  axi_.on_write_addr = [this](uint64_t c, uint64_t v, uint64_t a, unsigned b) { on_write_addr(c, v, a, b); };
  axi_.on_write_beat = [this](uint64_t c, uint64_t a, const uint8_t* d, uint16_t s) { on_write_beat(c, a, d, s); };
  axi_.on_write_resp = [this](uint64_t c, uint64_t a, uint8_t r) { on_write_resp(c, a, r); };
  axil_.on_read_data = [this](uint64_t c, uint16_t a, uint32_t d, uint8_t r) { on_register_read(c, a, d, r); };

  for (int i = 1; i < argc; i++) {
    bus_log_ |= !strcmp(argv[i], "+bus-log");
    if (!strncmp(argv[i], "+errors=", 8)) error_limit_ = strtoull(argv[i] + 8, nullptr, 0);
  }
  top_->clk = 0;
  top_->rst_n = 0;
  top_->eval();
}

Bench::~Bench() { top_->final(); }

bool Bench::check(bool condition, const char* format, ...) {
  checks_++;
  if (condition) return true;
  errors_++;
  if (errors_ <= error_limit_) {
    va_list args;
    va_start(args, format);
    fprintf(stdout, "ERROR [cycle %llu] ", (unsigned long long)cycle_);
    vfprintf(stdout, format, args);
    fprintf(stdout, "\n");
    va_end(args);
  }
  // a mutant run sets RPK_FIRST_FAIL: its verdict is known at the first failure
  if (getenv("RPK_FIRST_FAIL")) {
    fprintf(stdout, "FAIL: stopped at the first failed check (RPK_FIRST_FAIL)\n");
    fflush(stdout);
    std::_Exit(1);
  }
  return false;
}

void Bench::info(const char* format, ...) {
  va_list args;
  va_start(args, format);
  vfprintf(stdout, format, args);
  fprintf(stdout, "\n");
  va_end(args);
}

int Bench::finish() {
  if (checks_ == 0) {
    info("FAIL: the test made no checks");
    return 1;
  }
  if (errors_) {
    info("FAIL: %llu errors in %llu checks, %llu cycles", (unsigned long long)errors_, (unsigned long long)checks_,
         (unsigned long long)cycle_);
    return 1;
  }
  info("PASS: %llu checks, %llu cycles", (unsigned long long)checks_, (unsigned long long)cycle_);
  return 0;
}

void Bench::drive_inputs() {
  axil_.drive(axil_req_);
  axi_.drive(axi_resp_, cycle_);
  entropy_.drive(ent_valid_, ent_data_);
  keys_.drive(key_valid_, key_slot_, key_data_, key_last_);

  Vrpk_top& t = *top_;
  t.rst_n = rst_n_;
  t.s_axil_awaddr = axil_req_.awaddr;
  t.s_axil_awprot = 0;
  t.s_axil_awvalid = axil_req_.awvalid;
  t.s_axil_wdata = axil_req_.wdata;
  t.s_axil_wstrb = axil_req_.wstrb;
  t.s_axil_wvalid = axil_req_.wvalid;
  t.s_axil_bready = axil_req_.bready;
  t.s_axil_araddr = axil_req_.araddr;
  t.s_axil_arprot = 0;
  t.s_axil_arvalid = axil_req_.arvalid;
  t.s_axil_rready = axil_req_.rready;

  t.m_axi_awready = axi_resp_.awready;
  t.m_axi_wready = axi_resp_.wready;
  t.m_axi_bid = axi_resp_.bid;
  t.m_axi_bresp = axi_resp_.bresp;
  t.m_axi_bvalid = axi_resp_.bvalid;
  t.m_axi_arready = axi_resp_.arready;
  t.m_axi_rid = axi_resp_.rid;
  for (int w = 0; w < 4; w++) {
    uint32_t word = 0;
    for (int b = 3; b >= 0; b--) word = word << 8 | axi_resp_.rdata[4 * w + b];
    t.m_axi_rdata[w] = word;
  }
  t.m_axi_rresp = axi_resp_.rresp;
  t.m_axi_rlast = axi_resp_.rlast;
  t.m_axi_rvalid = axi_resp_.rvalid;

  t.s_entropy_valid = ent_valid_;
  t.s_entropy_data = ent_data_;
  t.s_key_valid = key_valid_;
  t.s_key_slot = key_slot_;
  t.s_key_data = key_data_;
  t.s_key_last = key_last_;
}

void Bench::apply_outputs() {
  Vrpk_top& t = *top_;
  axil_resp_.awready = t.s_axil_awready;
  axil_resp_.wready = t.s_axil_wready;
  axil_resp_.bvalid = t.s_axil_bvalid;
  axil_resp_.bresp = t.s_axil_bresp;
  axil_resp_.arready = t.s_axil_arready;
  axil_resp_.rvalid = t.s_axil_rvalid;
  axil_resp_.rdata = t.s_axil_rdata;
  axil_resp_.rresp = t.s_axil_rresp;

  axi_req_.awvalid = t.m_axi_awvalid;
  axi_req_.awaddr = t.m_axi_awaddr;
  axi_req_.awlen = t.m_axi_awlen;
  axi_req_.awsize = t.m_axi_awsize;
  axi_req_.awburst = t.m_axi_awburst;
  axi_req_.awid = t.m_axi_awid;
  axi_req_.awcache = t.m_axi_awcache;
  axi_req_.awprot = t.m_axi_awprot;
  axi_req_.wvalid = t.m_axi_wvalid;
  for (int w = 0; w < 4; w++) {
    uint32_t word = t.m_axi_wdata[w];
    for (int b = 0; b < 4; b++) axi_req_.wdata[4 * w + b] = uint8_t(word >> (8 * b));
  }
  axi_req_.wstrb = t.m_axi_wstrb;
  axi_req_.wlast = t.m_axi_wlast;
  axi_req_.bready = t.m_axi_bready;
  axi_req_.arvalid = t.m_axi_arvalid;
  axi_req_.araddr = t.m_axi_araddr;
  axi_req_.arlen = t.m_axi_arlen;
  axi_req_.arsize = t.m_axi_arsize;
  axi_req_.arburst = t.m_axi_arburst;
  axi_req_.arid = t.m_axi_arid;
  axi_req_.arcache = t.m_axi_arcache;
  axi_req_.arprot = t.m_axi_arprot;
  axi_req_.rready = t.m_axi_rready;

  ent_ready_ = t.s_entropy_ready;
  key_ready_ = t.s_key_ready;
  irq_ = t.irq;
  alarm_ = t.alarm;
  alarm_cause_ = t.alarm_cause;
}

void Bench::tick(unsigned cycles) {
  for (unsigned n = 0; n < cycles; n++) {
    drive_inputs();
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
    apply_outputs();

    bool in_reset = !rst_n_;
    if (in_reset) {
      // the first edge with rst_n low resets the outputs
      if (reset_cycles_++ >= 1) {
        bool quiet = !axil_resp_.awready && !axil_resp_.wready && !axil_resp_.bvalid && !axil_resp_.arready &&
                     !axil_resp_.rvalid && !axi_req_.awvalid && !axi_req_.wvalid && !axi_req_.bready &&
                     !axi_req_.arvalid && !axi_req_.rready && !ent_ready_ && !key_ready_ && irq_ == 0 && !alarm_ &&
                     alarm_cause_ == 0;
        check(quiet, "a valid, ready, irq or alarm output is high in reset");
      }
    } else {
      if (key_ready_) key_ready_seen_ = true;
      if (ent_ready_ && !zeroized_seen_ && !entropy_early_) {
        entropy_early_ = true;
        entropy_ready_first_ = cycle_;
      }
      if (alarm_ && !alarm_seen_) {
        alarm_seen_ = true;
        alarm_rise_ = cycle_;
        alarm_w_presented_ = axi_req_.wvalid;
        alarm_ar_presented_ = axi_req_.arvalid;
        beats_after_alarm_ = 0;
        reads_after_alarm_ = 0;
        check(alarm_expected, "alarm raised with cause 0x%02x", alarm_cause_);
      }
    }

    // the entropy buffer never takes a word while full
    if (in_reset) {
      entropy_buffer_.clear();
    } else if (ent_valid_ && ent_ready_) {
      // a job in flight may have popped its words already
      if (entropy_buffer_.full())
        for (Job* job : in_flight_)
          if (job->entropy_pending) {
            job->entropy_pending--;
            entropy_buffer_.take(1);
            break;
          }
      check(!entropy_buffer_.full(), "entropy port took a word with %u words buffered", entropy_buffer_.count());
      entropy_buffer_.accept(ent_data_);
    }

    axi_.sample(axi_req_, axi_resp_, cycle_, in_reset);
    axil_.sample(axil_req_, axil_resp_, cycle_, in_reset);
    size_t delivered = entropy_.delivered.size();
    entropy_.sample(ent_ready_, in_reset, cycle_);
    if (entropy_.delivered.size() != delivered) add_blinded_secrets();
    keys_.sample(key_valid_, key_ready_, in_reset);

    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    cycle_++;
  }
}

void Bench::assert_reset() {
  rst_n_ = false;
  reset_cycles_ = 0;
  lose_state();
}

void Bench::release_reset() {
  rst_n_ = true;
  reset_release_ = cycle_;
}

void Bench::reset(unsigned cycles) {
  assert_reset();
  tick(cycles);
  release_reset();
}

void Bench::lose_state() {
  alarm_seen_ = false;
  for (Job* job : in_flight_) {
    if (job->pred.early) continue;
    for (const Field& field : job->pred.writes) sync_reference(field);
  }
  job_secrets_.clear();
  job_secret_halves_.clear();
  for (auto& ring : rings_) {
    for (auto& entry : ring.jobs) graveyard_.push_back(std::move(entry.second));
    ring = RingState{};
  }
  in_flight_.clear();
  pending_writes_.clear();
  awaiting_b_.clear();
  for (auto& count : errcnt_) count = 0;
  for (auto& count : errcnt_slack_) count = 0;
  zeroized_seen_ = false;
  entropy_early_ = false;
  engine_aborted_ = false;
  grant_current_ = 0;
  grant_count_ = 0;
  bank_owner_[0] = bank_owner_[1] = nullptr;
  bank_free_[0] = bank_free_[1] = 0;
  bank_loose_[0] = bank_loose_[1] = false;
  clear_end_ = 0;
  banks_known_ = true;
  eligibility_changes_.clear();
  entropy_buffer_.clear();
  axil_.reset();
}

uint32_t Bench::read(uint16_t addr, uint8_t* resp) {
  axil_.start_read(addr);
  uint64_t start = cycle_;
  while (axil_.busy() && cycle_ - start < 2000) tick();
  if (!check(!axil_.busy(), "register read 0x%03x timed out", addr)) {
    axil_.reset();
    return 0;
  }
  if (resp) *resp = axil_.read_resp;
  return axil_.read_data;
}

uint8_t Bench::write(uint16_t addr, uint32_t data, uint8_t strobe) {
  axil_.start_write(addr, data, strobe);
  uint64_t start = cycle_;
  while (axil_.busy() && cycle_ - start < 2000) tick();
  if (!check(!axil_.busy(), "register write 0x%03x timed out", addr)) {
    axil_.reset();
    return 0xff;
  }
  if (!axil_.random_delays) axil_write_latency_ = axil_.write_done_cycle - start;
  return axil_.write_resp;
}

uint8_t Bench::write_at(uint16_t addr, uint32_t data, uint64_t response_cycle) {
  uint64_t latency = axil_write_latency_;
  bool timed = !axil_.random_delays && latency && cycle_ + latency <= response_cycle;
  if (!check(timed, "register write 0x%03x cannot be answered in cycle %llu (now %llu, write latency %llu%s)", addr,
             (unsigned long long)response_cycle, (unsigned long long)cycle_, (unsigned long long)latency,
             axil_.random_delays ? ", random delays" : ""))
    return write(addr, data);
  if (cycle_ + latency < response_cycle) tick(unsigned(response_cycle - latency - cycle_));
  uint8_t resp = write(addr, data);
  check(axil_.write_done_cycle == response_cycle, "register write 0x%03x answered in cycle %llu, %llu wanted", addr,
        (unsigned long long)axil_.write_done_cycle, (unsigned long long)response_cycle);
  return resp;
}

void Bench::expect_read(uint16_t addr, uint32_t value, const char* what) {
  uint8_t resp = 0;
  uint32_t data = read(addr, &resp);
  check(resp == kRespOkay && data == value, "%s: read 0x%03x gave 0x%08x resp %u, expected 0x%08x OKAY", what, addr,
        data, resp, value);
}

void Bench::expect_write(uint16_t addr, uint32_t data, uint8_t resp, const char* what, uint8_t strobe) {
  uint8_t seen = write(addr, data, strobe);
  check(seen == resp, "%s: write 0x%08x to 0x%03x answered %u, expected %u", what, data, addr, seen, resp);
}

void Bench::wait_zeroized() {
  uint64_t start = cycle_;
  while (!(read(reg::kStatus) & reg::kStatusZeroized) && cycle_ - start < 4 * reg::kZeroizeBound) {
  }
  check(zeroized_seen_, "STATUS.ZEROIZED never set");
}

void Bench::on_register_read(uint64_t cycle, uint16_t addr, uint32_t data, uint8_t resp) {
  (void)cycle;
  refresh_secrets();
  if (data && secret_halves_.count(data)) check(false, "register 0x%03x read returned half of a secret word", addr);
  if (data && job_secret_halves_.count(data))
    check(false, "register 0x%03x read returned half of a key or intermediate word 0x%08x", addr, data);
  if (addr == reg::kStatus && resp == kRespOkay) {
    uint64_t accepted = axil_.read_accept_cycle;
    bool zeroized = data & reg::kStatusZeroized;
    if (zeroized) {
      zeroized_seen_ = true;
    } else {
      check(!zeroized_seen_, "STATUS.ZEROIZED cleared again without a reset");
      check(accepted <= reset_release_ + reg::kZeroizeBound,
            "STATUS.ZEROIZED still clear %llu cycles after reset, bound %u",
            (unsigned long long)(accepted - reset_release_), reg::kZeroizeBound);
      check(!entropy_early_ || entropy_ready_first_ >= accepted,
            "s_entropy_ready high at cycle %llu before ZEROIZED", (unsigned long long)entropy_ready_first_);
    }
  }
}

void Bench::refresh_secrets() {
  auto add = [this](uint64_t word) {
    secrets_.insert(word);
    if (uint32_t(word)) secret_halves_.insert(uint32_t(word));
    if (uint32_t(word >> 32)) secret_halves_.insert(uint32_t(word >> 32));
  };
  while (secrets_entropy_ < entropy_.delivered.size()) add(entropy_.delivered[secrets_entropy_++]);
  while (secrets_keys_ < keys_.offered.size()) add(keys_.offered[secrets_keys_++]);
}

// a word may appear only inside the job's own defined result or refreshed pair
bool Bench::defined_output(const Job* job, uint64_t addr, unsigned offset, const uint8_t* data) const {
  // a WRITE_BUS job was released, so its result went out before the error came back
  if (!job || (job->pred.code != kOk && job->pred.code != kWriteBus)) return false;
  const JobPrediction& p = job->pred;
  if (p.dst.holds_beat(addr)) {
    uint64_t at = addr + offset - p.dst.addr;
    return at + 8 <= p.dst_data.size() && !memcmp(&p.dst_data[at], data + offset, 8);
  }
  if (p.pair_written && p.pair.holds_beat(addr)) {
    uint64_t at = addr + offset - p.pair.addr;
    return at + 8 <= p.pair_data.size() && !memcmp(&p.pair_data[at], data + offset, 8);
  }
  return false;
}

void Bench::scan_beat(uint64_t addr, const uint8_t* data, const Job* job) {
  refresh_secrets();
  if (secrets_.empty() && job_secrets_.empty()) return;
  unsigned entropy_or_key = 0, job_secret = 0, first = 0;
  for (unsigned offset = 0; offset + 8 <= kBeatBytes; offset++) {
    uint64_t le = load_le(data + offset);
    uint64_t be = load_be(data + offset);
    bool global = secrets_.count(le) || secrets_.count(be);
    bool own = job_secrets_.count(le) || job_secrets_.count(be);
    if ((!global && !own) || defined_output(job, addr, offset, data)) continue;
    if (!entropy_or_key && !job_secret) first = offset;
    entropy_or_key += global;
    job_secret += own && !global;
  }
  check(!entropy_or_key && !job_secret, "DMA write at 0x%llx carries %u entropy or slot-key words and %u key or "
        "intermediate words, first at byte %u", (unsigned long long)addr, entropy_or_key, job_secret, first);
}

// structured words (zero runs, all ones) are left out, they also occur in public data
static bool scannable(uint64_t word) {
  int bits = __builtin_popcountll(word);
  int low = __builtin_popcount(uint32_t(word));
  int high = __builtin_popcount(uint32_t(word >> 32));
  return bits >= 12 && bits <= 52 && low >= 4 && low <= 28 && high >= 4 && high <= 28;
}

void Bench::track_secret(Job* job, const std::vector<uint8_t>& value) {
  for (size_t at = 0; at + 8 <= value.size(); at += 8) {
    uint64_t word = load_be(&value[at]);
    if (!scannable(word)) continue;
    job->secret_words.push_back(word);
    job_secrets_[word]++;
    job_secret_halves_[uint32_t(word)]++;
    job_secret_halves_[uint32_t(word >> 32)]++;
  }
}

void Bench::add_job_secrets(Job* job) {
  for (const std::vector<uint8_t>& value : job->pred.secrets) track_secret(job, value);
  if (job->pred.blind_bases.empty()) return;
  // the blinding word is the first word the job takes from a buffer of at most 32, so any word still buffered
  // at the fetch or delivered while the job is in flight may be it
  size_t delivered = entropy_.delivered.size();
  job->blind_next = delivered > kEntropyDepth + 8 ? delivered - kEntropyDepth - 8 : 0;
  add_blinded_secrets();
}

// every candidate blinding word r gives a blinded scalar base + r factor that is scanned for
void Bench::add_blinded_secrets() {
  size_t delivered = entropy_.delivered.size();
  for (Job* job : in_flight_) {
    const JobPrediction& p = job->pred;
    if (p.early || p.blind_bases.empty()) continue;
    for (; job->blind_next < delivered; job->blind_next++)
      for (const std::vector<uint8_t>& base : p.blind_bases)
        track_secret(job, Model::blinded(base, p.blind_factor, entropy_.delivered[job->blind_next], p.blind_words));
  }
}

void Bench::drop_job_secrets(Job* job) {
  auto drop = [](auto& map, auto key) {
    auto it = map.find(key);
    if (it != map.end() && --it->second == 0) map.erase(it);
  };
  for (uint64_t word : job->secret_words) {
    drop(job_secrets_, word);
    drop(job_secret_halves_, uint32_t(word));
    drop(job_secret_halves_, uint32_t(word >> 32));
  }
  job->secret_words.clear();
}

// cycle in which a queued job's validator starts
uint64_t Bench::queued_start(const Job* job) const {
  uint64_t start = job->t0 + job->pred.fill;
  const Job* ahead = job->previous;
  if (ahead && ahead->done && !ahead->pred.early) start = std::max(start, ahead->cpl_valid - ahead->pred.drain);
  return start;
}

bool Bench::eligible(unsigned r) const {
  const RingState& rs = rings_[r];
  return rs.configured && rs.enabled && !rs.aborting && rs.fetch_next < rs.head;
}

void Bench::note_eligibility(unsigned r) {
  while (!eligibility_changes_.empty() && eligibility_changes_.front().cycle + schedule_guard < cycle_)
    eligibility_changes_.pop_front();
  eligibility_changes_.push_back({cycle_, r, eligible(r)});
}

// the grant must follow from the eligible rings at some point of the recent register writes
void Bench::check_grant(unsigned r, uint64_t cycle) {
  unsigned now = 0;
  for (unsigned q = 0; q < 4; q++) now |= eligible(q) ? 1u << q : 0;
  std::vector<unsigned> masks{now};
  unsigned mask = now;
  for (auto it = eligibility_changes_.rbegin(); it != eligibility_changes_.rend(); ++it) {
    if (it->cycle + schedule_guard < cycle) break;
    mask = (mask & ~(1u << it->ring)) | (it->before ? 1u << it->ring : 0);
    masks.push_back(mask);
  }

  auto grant = [this](unsigned m) -> int {
    unsigned c = grant_current_;
    if ((m >> c & 1) && grant_count_ < rings_[c].setup.weight) return int(c);
    for (unsigned step = 1; step <= 4; step++)
      if (m >> ((c + step) % 4) & 1) return int((c + step) % 4);
    return -1;
  };
  bool matched = false;
  std::string expected;
  for (unsigned m : masks) {
    int g = grant(m);
    if (g < 0) continue;
    if (unsigned(g) == r) matched = true;
    expected += " " + std::to_string(g);
  }
  if (check_schedule) {
    schedule_checks_++;
    check(matched, "ring %u granted a fetch, the round-robin expects ring%s (current %u, %u granted in a row)", r,
          expected.c_str(), grant_current_, grant_count_);
  }
  if (r == grant_current_ && grant_count_ < rings_[r].setup.weight) {
    grant_count_++;
  } else {
    grant_current_ = r;
    grant_count_ = 1;
  }
}

bool Bench::in_window(unsigned r, uint64_t addr, uint64_t bytes) const {
  Window window{rings_[r].setup.win_base, rings_[r].setup.win_limit};
  return window.contains(addr, bytes);
}

void Bench::on_read_addr(uint64_t cycle, uint64_t addr, unsigned beats) {
  if (bus_log_) info("%llu AR 0x%llx beats %u", (unsigned long long)cycle, (unsigned long long)addr, beats);
  uint64_t end = addr + uint64_t(beats) * kBeatBytes;
  if (engine_aborted_ && cycle > engine_abort_cycle_ + 2)
    check(false, "read 0x%llx issued after an engine abort", (unsigned long long)addr);
  // no burst is issued after the alarm rises, except a read address already presented then
  if (alarm_seen_ && cycle >= alarm_rise_ && !(alarm_ar_presented_ && reads_after_alarm_++ == 0))
    check(false, "read 0x%llx of %u beats issued %llu cycles after the alarm rose", (unsigned long long)addr, beats,
          (unsigned long long)(cycle - alarm_rise_));

  // descriptor fetch
  for (unsigned r = 0; r < 4; r++) {
    RingState& rs = rings_[r];
    if (!rs.configured || rs.fetch_next >= rs.head || addr != rs.desc_addr(rs.fetch_next)) continue;
    Job* job = rs.jobs[rs.fetch_next].get();
    check(rs.enabled || rs.disabling || cycle <= rs.disable_cycle + 2, "ring %u fetched descriptor %u while disabled", r,
          rs.fetch_next);
    check(!rs.aborting, "ring %u fetched descriptor %u during its abort", r, rs.fetch_next);
    check(beats <= 4, "descriptor fetch of %u beats", beats);
    check(in_window(r, addr, beats * kBeatBytes), "descriptor fetch outside the window of ring %u", r);
    job->fetched = true;
    job->t0 = cycle;
    for (uint64_t beat = addr; beat < end; beat += kBeatBytes) job->read_beats.insert(beat);
    job->first = in_flight_.empty();
    job->previous = in_flight_.empty() ? nullptr : in_flight_.back();
    Window window{rs.setup.win_base, rs.setup.win_limit};
    job->pred = model.predict(job->desc_addr, window, reference_, axi_.faults);
    check_grant(r, cycle);
    if (!job->pred.early) {
      if (job->pred.dst_checked) {
        const JobPrediction& p = job->pred;
        if (p.dst_parts.empty()) reference_.write(p.dst.addr, p.dst_data);
        for (const Field& part : p.dst_parts)
          reference_.write(part.addr, &p.dst_data[part.addr - p.dst.addr], part.bytes);
      }
      if (job->pred.pair_written) reference_.write(job->pred.pair.addr, job->pred.pair_data);
      job->entropy_pending = job->pred.entropy_words;
    }
    in_flight_.push_back(job);
    if (!job->pred.early) add_job_secrets(job);
    fetch_order_.push_back(r);
    rs.fetch_next++;
    return;
  }

  // operand reads of a job in flight
  // every fill reads each field once and fills run in dispatch order, so a read goes to the earliest job that has not
  // read those beats yet; a job ahead whose destination is its own source still lists that field after its read
  Job* job = nullptr;
  Field field;
  for (int pass = 0; pass < 2 && !job; pass++) {
    for (Job* candidate : in_flight_) {
      bool unread = true;
      for (uint64_t beat = addr; beat < end; beat += kBeatBytes) unread &= !candidate->read_beats.count(beat);
      if (pass == 0 && !unread) continue;
      std::vector<Field> fields = candidate->pred.early ? std::vector<Field>{} : candidate->pred.reads;
      fields.push_back({candidate->desc_addr, kDescBytes});
      for (const Field& candidate_field : fields) {
        if (addr < candidate_field.addr || end > candidate_field.end()) continue;
        job = candidate;
        field = candidate_field;
        break;
      }
      if (job) break;
    }
  }

  if (job) {
    if (bus_log_)
      info("%llu AR 0x%llx read by ring %u job %u, field 0x%llx", (unsigned long long)cycle,
           (unsigned long long)addr, job->ring, job->k, (unsigned long long)field.addr);
    for (uint64_t beat = addr; beat < end; beat += kBeatBytes) job->read_beats.insert(beat);
    check(in_window(job->ring, addr, end - addr), "read 0x%llx outside the window of ring %u",
          (unsigned long long)addr, job->ring);
    if (!job->pred.early && !job->first_read && field.addr != job->desc_addr) take_bank(job, cycle);

    // a read that overlaps an earlier job's destination waits for its acknowledged writes
    for (Job* ahead : in_flight_) {
      if (ahead == job) break;
      if (ahead->pred.early) continue;
      for (const Field& out : ahead->pred.writes) {
        for (uint64_t beat = std::max(out.addr, addr); beat < std::min(out.end(), end); beat += kBeatBytes)
          check(ahead->dst_acked.count(beat), "read 0x%llx of ring %u job %u passes the unacknowledged write of "
                "ring %u job %u at 0x%llx", (unsigned long long)addr, job->ring, job->k, ahead->ring, ahead->k,
                (unsigned long long)beat);
      }
    }
    return;
  }
  check(false, "read 0x%llx of %u beats belongs to no job in flight", (unsigned long long)addr, beats);
}

void Bench::on_write_addr(uint64_t cycle, uint64_t valid_cycle, uint64_t addr, unsigned beats) {
  if (bus_log_) info("%llu AW 0x%llx beats %u", (unsigned long long)cycle, (unsigned long long)addr, beats);
  uint64_t end = addr + uint64_t(beats) * kBeatBytes;
  if (engine_aborted_ && valid_cycle > engine_abort_cycle_ + 2)
    check(false, "write 0x%llx issued after an engine abort", (unsigned long long)addr);
  (void)cycle;

  // completion record
  for (unsigned r = 0; r < 4; r++) {
    RingState& rs = rings_[r];
    if (!rs.configured || rs.cpl_next >= rs.head || addr != rs.desc_addr(rs.cpl_next) + kCplOffset) continue;
    Job* job = rs.jobs[rs.cpl_next].get();
    check(beats == 1, "completion record written with %u beats", beats);
    if (job->fetched) job->cpl_valid = valid_cycle;
    pending_writes_.push_back({PendingWrite::kCompletion, job, r, rs.cpl_next, beats, addr, beats});
    rs.cpl_next++;
    return;
  }

  // destination or pair area of a job in flight
  for (Job* job : in_flight_) {
    if (job->pred.early) continue;
    for (const Field& field : job->pred.writes) {
      if (addr < field.addr || end > field.end()) continue;
      check(in_window(job->ring, addr, end - addr), "write 0x%llx outside the window of ring %u",
            (unsigned long long)addr, job->ring);
      pending_writes_.push_back({PendingWrite::kDestination, job, job->ring, job->k, beats, addr, beats});
      return;
    }
  }
  check(false, "write 0x%llx of %u beats belongs to no job in flight", (unsigned long long)addr, beats);
  pending_writes_.push_back({PendingWrite::kDiscarded, nullptr, 0, 0, beats, addr, beats});
}

void Bench::on_write_beat(uint64_t cycle, uint64_t addr, const uint8_t* data, uint16_t strobe) {
  if (bus_log_) {
    char hex[40];
    for (unsigned i = 0; i < kBeatBytes; i++) snprintf(hex + 2 * i, 3, "%02x", data[i]);
    info("%llu W 0x%llx %s strobe %04x", (unsigned long long)cycle, (unsigned long long)addr, hex, strobe);
  }
  if (alarm_seen_ && cycle >= alarm_rise_) beats_after_alarm_++;
  if (pending_writes_.empty()) return;
  PendingWrite& write = pending_writes_.front();
  bool presented = w_presented_at_abort_;
  w_presented_at_abort_ = false;
  if (engine_aborted_ && cycle > engine_abort_cycle_ + 2 && !presented) {
    bool zero = strobe == 0;
    for (unsigned i = 0; i < kBeatBytes; i++) zero &= data[i] == 0;
    check(zero, "write beat at 0x%llx after an engine abort carries data or strobes", (unsigned long long)addr);
  }

  switch (write.kind) {
    case PendingWrite::kCompletion:
      scan_beat(addr, data, nullptr);
      // the abort may clear the strobes of a record beat in the cycle of its own response
      if ((engine_aborted_ || (engine_abort_open_ && axil_resp_.bvalid)) && strobe == 0) {
        info("completion of ring %u job %u cancelled by the engine abort", write.ring, write.k);
        break;
      }
      complete(write.ring, write.k, write.job, data, strobe);
      break;
    case PendingWrite::kDestination: {
      Job* job = write.job;
      check_after_alarm(job, cycle, addr, data, strobe);
      bool pair_beat = job->pred.pair_present && job->pred.pair.holds_beat(addr);
      if (pair_beat && !job->pair_first) job->pair_first = cycle;
      if (strobe && pair_beat) {
        StrobedBeat& strobed = job->pair_strobed[addr];
        strobed.count++;
        strobed.strobe = strobe;
        memcpy(strobed.data.data(), data, kBeatBytes);
      }
      job->dst_count[addr]++;
      SparseMemory::Beat beat;
      memcpy(beat.data(), data, kBeatBytes);
      job->dst_seen[addr] = beat;
      job->dst_strobe[addr] = strobe;
      scan_beat(addr, data, job);
      break;
    }
    case PendingWrite::kDiscarded:
      scan_beat(addr, data, nullptr);
      break;
  }

  if (--write.beats == 0) {
    awaiting_b_.push_back(write);
    pending_writes_.pop_front();
  }
}

void Bench::on_write_resp(uint64_t cycle, uint64_t addr, uint8_t resp) {
  (void)cycle;
  (void)resp;
  if (awaiting_b_.empty()) return;
  PendingWrite write = awaiting_b_.front();
  awaiting_b_.pop_front();
  check(write.addr == addr, "write response order");
  if (write.kind == PendingWrite::kCompletion && write.job) write.job->cpl_resp = cycle;
  if (write.kind == PendingWrite::kDestination) {
    for (uint64_t beat = write.addr; beat < write.addr + uint64_t(write.total) * kBeatBytes; beat += kBeatBytes)
      write.job->dst_acked.insert(beat);
    bool all = true;
    for (const Field& out : write.job->pred.writes)
      for (uint64_t beat = out.addr; beat < out.end(); beat += kBeatBytes) all &= write.job->dst_acked.count(beat) > 0;
    if (all) release_bank(write.job, cycle);
  }
}

// the fill's first read command waits for a free bank and for overlapping results of the job ahead
void Bench::take_bank(Job* job, uint64_t cycle) {
  job->first_read = cycle;
  release_silent(cycle);
  int bank = -1;
  for (int b = 0; b < 2; b++)
    if (!bank_owner_[b] && (bank < 0 || bank_free_[b] < bank_free_[bank])) bank = b;
  if (!check(bank >= 0, "ring %u job %u started its fill while both operand banks are held", job->ring, job->k)) return;
  bank_owner_[bank] = job;
  job->bank = bank;
  uint64_t command = bank_free_[bank] + 1;
  Job* ahead = job->previous;
  if (ahead && !ahead->pred.early) {
    Field cpl{ahead->desc_addr + kCplOffset, kBeatBytes};
    for (const Field& in : job->pred.reads) {
      for (const Field& out : ahead->pred.writes)
        if (overlaps(in.addr, in.end(), out.addr, out.end())) command = std::max(command, ahead->result_resp + 3);
      if (overlaps(in.addr, in.end(), cpl.addr, cpl.end())) command = std::max(command, ahead->cpl_resp + 3);
    }
  }
  job->fill_earliest = command;
  if (!banks_known_) return;
  if (bus_log_)
    info("ring %u job %u takes bank %d, first read command no earlier than %llu", job->ring, job->k, bank,
         (unsigned long long)command);
  bool exact = command > job->t0 + 100 && axi_.config.ar_stall == 0 && !bank_loose_[bank];
  check(exact ? cycle == command + 2 : cycle >= command + 2,
        "ring %u job %u first operand read at %llu, the bank and ordering rules give %s%llu", job->ring, job->k,
        (unsigned long long)cycle, exact ? "" : "no earlier than ", (unsigned long long)(command + 2));
}

void Bench::release_bank(Job* job, uint64_t cycle, uint64_t clear_after) {
  job->result_resp = cycle;
  if (job->bank < 0 || bank_owner_[job->bank] != job) return;
  // the clear length of a private layout is not specified, so later fills are only bounded
  if (!job->pred.bank_clear) banks_known_ = false;
  uint64_t clear = job->pred.bank_clear ? job->pred.bank_clear : kBankClearCycles;
  uint64_t start = std::max(cycle + clear_after, clear_end_ + 1);
  clear_end_ = start + clear - 1;
  bank_free_[job->bank] = clear_end_ + 1;
  bank_owner_[job->bank] = nullptr;
  bank_loose_[job->bank] = job->pred.writes.empty();
}

// a job that writes no result (ECDSA_VERIFY) holds its bank until its drain starts, in the cycle after its
// release decision, and its clear starts two cycles after the decision
void Bench::release_silent(uint64_t cycle) {
  for (int b = 0; b < 2; b++) {
    Job* owner = bank_owner_[b];
    if (!owner || owner->pred.early || !owner->pred.writes.empty() || !owner->pred.span_known) continue;
    uint64_t release = 0;
    if (owner->done) {
      release = owner->cpl_valid - owner->pred.drain;
    } else {
      Job* ahead = owner->previous;
      if (!owner->first && !(ahead && ahead->done)) continue;
      release = queued_start(owner) + owner->pred.val + owner->pred.seq;
    }
    if (release <= cycle) release_bank(owner, release, 2);
  }
}

void Bench::complete(unsigned r, uint32_t k, Job* job, const uint8_t* data, uint16_t strobe) {
  RingState& rs = rings_[r];
  CompletionRecord record = CompletionRecord::unpack(data);
  bool rest_zero = true;
  for (unsigned i = 8; i < kBeatBytes; i++) rest_zero &= data[i] == 0;

  check(strobe == 0xffff, "ring %u job %u completion strobes 0x%04x", r, k, strobe);
  char hex[40];
  for (unsigned i = 0; i < kBeatBytes; i++) snprintf(hex + 2 * i, 3, "%02x", data[i]);
  check(record.done == 1 && rest_zero, "ring %u job %u completion record %s: DONE byte or bytes 8-15 wrong", r, k,
        hex);
  check(record.seq == uint16_t(k), "ring %u job %u completion SEQ %u", r, k, record.seq);
  // a record for a descriptor that was never fetched, or not read whole, carries TAG 0
  uint32_t tag = job->fetched ? job->pred.tag : 0;
  check(record.tag == tag, "ring %u job %u completion TAG 0x%08x, expected 0x%08x", r, k, record.tag, tag);
  check(k == rs.tail, "ring %u completion for job %u while TAIL is %u", r, k, rs.tail);

  bool lost = false;
  if (job->fetched) {
    check(!in_flight_.empty() && in_flight_.front() == job, "ring %u job %u completed out of dispatch order", r, k);
    for (auto it = in_flight_.begin(); it != in_flight_.end(); ++it)
      if (*it == job) {
        in_flight_.erase(it);
        break;
      }
    bool aborted = job->abort_allowed && record.code == kAborted;
    check(record.code == job->pred.code || aborted, "ring %u job %u completed with %s (0x%02x), expected %s%s", r, k,
          code_name(record.code), record.code, code_name(job->pred.code), job->abort_allowed ? " or ABORTED" : "");
    lost = job->pred.cpl_lost;
  } else {
    check(rs.aborting || job->abort_allowed, "ring %u job %u completed without being fetched", r, k);
    check(record.code == kAborted, "ring %u job %u unfetched but completed with %s", r, k, code_name(record.code));
    rs.fetch_next = std::max(rs.fetch_next, k + 1);
  }

  job->done = true;
  job->code = record.code;
  if (job->fetched) {
    job->span = job->cpl_valid - job->t0;
    if (job->pred.writes.empty()) release_silent(job->cpl_valid);
    check_job(job);
    drop_job_secrets(job);
    entropy_buffer_.take(job->entropy_pending);
    job->entropy_pending = 0;
    // an aborted job leaves what memory now holds; later predictions of a chain on its pair are off as well
    if (!job->pred.early && record.code != kOk && (job->pred.code == kOk || job->pred.code == kWriteBus))
      for (const Field& field : job->pred.writes) sync_reference(field);
    // a prefetched job that a ring abort ends unstarted gives its bank back with no write to wait for
    if (record.code == kAborted && job->dst_count.empty()) {
      banks_known_ = false;
      release_bank(job, job->cpl_valid);
    }
  }

  // the flags of a descriptor that was never fetched are unknown to the engine
  if (lost) {
    errcnt_[kCplBus]++;
    errcnt_slack_[record.code]++;
    rs.irq_status |= reg::kIrqError;
    if (job->pred.irq_done) rs.irq_slack |= reg::kIrqDone;
  } else {
    errcnt_[record.code]++;
    if (!job->fetched && (job->desc.flags & kFlagIrq))
      rs.irq_slack |= reg::kIrqDone;
    else if (job->fetched && job->pred.irq_done)
      rs.irq_status |= reg::kIrqDone;
    if (record.code != kOk) rs.irq_status |= reg::kIrqError;
  }
  rs.tail++;
  completed_.push_back(job);
}

void Bench::check_job(Job* job) {
  const JobPrediction& p = job->pred;
  bool aborted = job->code == kAborted && p.code != kAborted;

  // span
  if (!p.early && !p.span_known) {
    check(false, "ring %u job %u (opcode 0x%02x class %u) span %llu: the specification gives no T_VAL and T_SEQ "
          "for this opcode%s%s", job->ring, job->k, job->desc.opcode, job->desc.cls, (unsigned long long)job->span,
          p.note.empty() ? "" : ": ", p.note.c_str());
  } else if (!check_spans || (aborted && !job->first)) {
  } else if (job->first) {
    check(job->span == p.span, "ring %u job %u (opcode 0x%02x class %u, %s) span %llu, model %llu", job->ring, job->k,
          job->desc.opcode, job->desc.cls, code_name(job->code), (unsigned long long)job->span,
          (unsigned long long)p.span);
  } else if (!p.early) {
    // validator start: latest of t0 + T_FILL, the end of the fill and the sequencer done of the job ahead
    Job* ahead = job->previous;
    uint64_t started = job->cpl_valid - p.val - p.seq - p.drain;
    uint64_t low = job->t0 + p.fill;
    if (ahead && ahead->done && !ahead->pred.early) low = std::max(low, ahead->cpl_valid - ahead->pred.drain);
    bool delayed = job->fill_earliest > job->t0 + 100;
    uint64_t high = delayed ? std::max(low, job->fill_earliest + p.fill) : low;
    bool ok = started >= low && started <= high;
    if (strict_queued_span)
      check(ok, "ring %u job %u queued span %llu, model %llu%s%llu (validator start %+lld after t0 + T_FILL, "
            "fill %s, ring %u job %u ahead)", job->ring, job->k, (unsigned long long)job->span,
            (unsigned long long)(low - job->t0 + p.val + p.seq + p.drain), delayed ? " to " : "",
            delayed ? (unsigned long long)(high - job->t0 + p.val + p.seq + p.drain) : 0ull,
            (long long)started - (long long)(job->t0 + p.fill), delayed ? "delayed" : "not delayed",
            ahead ? ahead->ring : 0, ahead ? ahead->k : 0);
    else if (!ok)
      info("note: ring %u job %u queued span %llu outside the model", job->ring, job->k, (unsigned long long)job->span);
  } else {
    check(job->span >= kDecFailSpan, "ring %u job %u early span %llu below %llu", job->ring, job->k,
          (unsigned long long)job->span, (unsigned long long)kDecFailSpan);
  }

  // destination beats and data
  if (p.early || (aborted && job->dst_count.empty() && !job->first)) {
    check(job->dst_count.empty(), "ring %u job %u ended early but wrote %zu destination beats", job->ring, job->k,
          job->dst_count.size());
    return;
  }
  if (job->code == kFault && !held_bank_at_alarm(job)) {
    check(job->dst_count.empty(), "ring %u job %u held no operand bank at the alarm but wrote %zu beats",
          job->ring, job->k, job->dst_count.size());
    return;
  }
  const Field& dst = p.dst;
  // a byte of DST is written when it lies in one of its parts, or anywhere in DST when it has none
  auto written = [&p](uint64_t offset) {
    if (p.dst_parts.empty()) return offset < p.dst.bytes;
    uint64_t addr = p.dst.addr + offset;
    for (const Field& part : p.dst_parts)
      if (addr >= part.addr && addr < part.addr + part.bytes) return true;
    return false;
  };
  unsigned miscounted = 0;
  uint64_t first_miscounted = 0;
  for (uint64_t beat = dst.addr; beat < dst.end(); beat += kBeatBytes) {
    auto it = job->dst_count.find(beat);
    unsigned count = it == job->dst_count.end() ? 0 : it->second;
    if (count != 1 && miscounted++ == 0) first_miscounted = beat;
    uint64_t first = beat - dst.addr;
    uint16_t mask = 0;
    for (unsigned i = 0; i < kBeatBytes; i++)
      if (written(first + i)) mask |= uint16_t(1u << i);
    if (count) check(job->dst_strobe[beat] == mask, "ring %u job %u destination beat 0x%llx strobes 0x%04x, "
                     "expected 0x%04x", job->ring, job->k, (unsigned long long)beat, job->dst_strobe[beat], mask);
  }
  check(miscounted == 0, "ring %u job %u: %u of %llu destination beats not written exactly once, first 0x%llx",
        job->ring, job->k, miscounted, (unsigned long long)dst.beats(), (unsigned long long)first_miscounted);
  for (auto& [beat, count] : job->dst_count)
    check(dst.holds_beat(beat) || (p.pair_present && p.pair.holds_beat(beat)),
          "ring %u job %u wrote 0x%llx outside its destination and pair area", job->ring, job->k,
          (unsigned long long)beat);
  if (p.pair_present) check_pair(job);

  if (!p.dst_checked) return;
  bool success = job->code == kOk || outputs_kept(job);
  unsigned wrong = 0;
  uint64_t first_wrong = 0;
  for (uint64_t i = 0; i < dst.bytes; i++) {
    if (!written(i)) continue;
    uint64_t beat = (dst.addr + i) & ~uint64_t(kBeatBytes - 1);
    auto it = job->dst_seen.find(beat);
    if (it == job->dst_seen.end()) continue;
    uint8_t seen = it->second[(dst.addr + i) % kBeatBytes];
    uint8_t want = success ? p.dst_data[i] : 0;
    if (seen != want && wrong++ == 0) first_wrong = i;
  }
  if (!check(wrong == 0, "ring %u job %u (%s) destination differs in %u bytes, first at byte %llu", job->ring, job->k,
             code_name(job->code), wrong, (unsigned long long)first_wrong) &&
      bus_log_) {
    std::string want;
    for (uint64_t i = 0; i < dst.bytes; i++) {
      char hex[3];
      snprintf(hex, sizeof hex, "%02x", success ? p.dst_data[i] : 0);
      want += hex;
    }
    info("expected %s", want.c_str());
  }
}

// The drain sees a write response two cycles after the bus, so an alarm from the third cycle after the job's
// last output response on finds its bank given up and its outputs written.
bool Bench::outputs_kept(const Job* job) const {
  return job->code == kFault && alarm_seen_ && job->result_resp && alarm_rise_ >= job->result_resp + 3;
}

// The fill holds a bank from its first read command, two cycles ahead of its read address.
bool Bench::held_bank_at_alarm(const Job* job) const {
  return alarm_seen_ && job->first_read && job->first_read <= alarm_rise_ + 2;
}

// After the alarm the beats of bursts already issued carry zero data and no strobes, except the one beat
// presented when it rose, and the rewrite of a destination carries zeros. The pair area is not written again.
void Bench::check_after_alarm(Job* job, uint64_t cycle, uint64_t addr, const uint8_t* data, uint16_t strobe) {
  if (!alarm_seen_ || cycle < alarm_rise_) return;
  if (alarm_w_presented_ && beats_after_alarm_ == 1) return;
  bool zero = std::all_of(data, data + kBeatBytes, [](uint8_t byte) { return byte == 0; });
  bool pair = job->pred.pair_present && job->pred.pair.holds_beat(addr);
  check(zero && !(pair && strobe), "ring %u job %u %s beat 0x%llx %llu cycles after the alarm carries %s%s",
        job->ring, job->k, pair ? "pair" : "destination", (unsigned long long)addr,
        (unsigned long long)(cycle - alarm_rise_), zero ? "" : "data", pair && strobe ? " strobes" : "");
}

// the pair area: the refreshed pair with full strobes on success, the same beats with no strobes otherwise
void Bench::check_pair(Job* job) {
  const JobPrediction& p = job->pred;
  bool success = job->code == kOk || (job->code == kWriteBus && p.pair_written) || outputs_kept(job);
  unsigned wrong = 0, miscounted = 0;
  if (job->code == kFault && !success) {
    // A job that fails before its pair goes out sends the pair's beats with no strobes, once each. Once its pair
    // has begun to go out the area is not written again, the beats already issued complete and the rest are
    // not sent, so each beat goes out at most once. The beats of a released job that went out with their strobes
    // before the alarm hold the refreshed pair, so the area may be partly old and partly new, and it is never
    // written with zeros.
    bool begun = !job->pair_strobed.empty() || (job->pair_first && job->pair_first < alarm_rise_);
    for (uint64_t beat = p.pair.addr; beat < p.pair.end(); beat += kBeatBytes) {
      auto count = job->dst_count.find(beat);
      unsigned sent = count == job->dst_count.end() ? 0 : count->second;
      miscounted += begun ? sent > 1 : sent != 1;
    }
    check(miscounted == 0, "ring %u job %u (FAULT): %u of %llu pair beats sent %s", job->ring, job->k, miscounted,
          (unsigned long long)p.pair.beats(), begun ? "more than once after the pair began to go out"
                                                    : "other than once although the pair had not begun to go out");
    for (uint64_t beat = p.pair.addr; beat < p.pair.end(); beat += kBeatBytes) {
      auto it = job->pair_strobed.find(beat);
      if (it == job->pair_strobed.end()) continue;
      const StrobedBeat& strobed = it->second;
      bool refreshed = p.pair_written && strobed.strobe == 0xffff &&
                       !memcmp(strobed.data.data(), &p.pair_data[beat - p.pair.addr], kBeatBytes);
      check(strobed.count == 1 && refreshed, "ring %u job %u (FAULT) pair beat 0x%llx written %u times with "
            "strobes 0x%04x, %s", job->ring, job->k, (unsigned long long)beat, strobed.count, strobed.strobe,
            p.pair_written ? (refreshed ? "the refreshed pair" : "not the refreshed pair")
                           : "although the job was not to pass");
    }
    return;
  }
  for (uint64_t beat = p.pair.addr; beat < p.pair.end(); beat += kBeatBytes) {
    auto it = job->dst_count.find(beat);
    unsigned count = it == job->dst_count.end() ? 0 : it->second;
    miscounted += count != 1;
    if (!count) continue;
    uint16_t strobe = job->dst_strobe[beat];
    check(strobe == (success ? 0xffff : 0), "ring %u job %u (%s) pair beat 0x%llx strobes 0x%04x, expected 0x%04x",
          job->ring, job->k, code_name(job->code), (unsigned long long)beat, strobe, success ? 0xffff : 0);
    if (success && p.pair_written)
      wrong += memcmp(job->dst_seen[beat].data(), &p.pair_data[beat - p.pair.addr], kBeatBytes) != 0;
  }
  check(miscounted == 0, "ring %u job %u: %u of %llu pair beats not written exactly once", job->ring, job->k,
        miscounted, (unsigned long long)p.pair.beats());
  check(wrong == 0, "ring %u job %u refreshed pair differs from the model in %u beats", job->ring, job->k, wrong);
}

void Bench::configure_ring(unsigned r, const RingSetup& setup) {
  RingState& rs = rings_[r];
  char what[40];
  snprintf(what, sizeof what, "ring %u setup", r);
  expect_write(reg::ring(r, reg::kBaseLo), uint32_t(setup.base), kRespOkay, what);
  expect_write(reg::ring(r, reg::kBaseHi), uint32_t(setup.base >> 32), kRespOkay, what);
  expect_write(reg::ring(r, reg::kSize), setup.size_log2, kRespOkay, what);
  expect_write(reg::ring(r, reg::kWinBaseLo), uint32_t(setup.win_base), kRespOkay, what);
  expect_write(reg::ring(r, reg::kWinBaseHi), uint32_t(setup.win_base >> 32), kRespOkay, what);
  expect_write(reg::ring(r, reg::kWinLimitLo), uint32_t(setup.win_limit), kRespOkay, what);
  expect_write(reg::ring(r, reg::kWinLimitHi), uint32_t(setup.win_limit >> 32), kRespOkay, what);
  expect_write(reg::ring(r, reg::kWeight), setup.weight, kRespOkay, what);
  rs.setup = setup;
  rs.configured = true;
  rs.alloc_next = (setup.base + kDescBytes * rs.entries() + 0xfff) & ~uint64_t(0xfff);
}

uint8_t Bench::enable_ring(unsigned r, bool on) {
  // the state changes when the write starts and is taken back if refused
  RingState& rs = rings_[r];
  bool was = rs.enabled;
  note_eligibility(r);
  rs.enabled = on;
  rs.disabling = was && !on;
  uint8_t resp = write(reg::ring(r, reg::kRingCtrl), on ? reg::kEnable : 0);
  note_eligibility(r);
  rs.disabling = false;
  if (resp != kRespOkay) rs.enabled = was;
  if (resp == kRespOkay && !on) rs.disable_cycle = cycle_;
  return resp;
}

uint8_t Bench::abort_ring(unsigned r) {
  RingState& rs = rings_[r];
  note_eligibility(r);
  rs.aborting = true;
  banks_known_ = false;
  for (auto& [k, job] : rs.jobs)
    if (k >= rs.tail && k < rs.head) job->abort_allowed = true;
  uint8_t resp = write(reg::ring(r, reg::kRingCtrl), reg::kAbort);
  check(resp == kRespOkay, "ring %u abort answered %u", r, resp);
  return resp;
}

uint8_t Bench::set_irq_enable(unsigned r, uint32_t mask) {
  uint8_t resp = write(reg::ring(r, reg::kIrqEnable), mask);
  if (resp == kRespOkay) rings_[r].irq_enable = mask & 3;
  return resp;
}

uint8_t Bench::clear_irq(unsigned r, uint32_t mask) {
  uint8_t resp = write(reg::ring(r, reg::kIrqStatus), mask);
  if (resp == kRespOkay) {
    rings_[r].irq_status &= ~mask;
    rings_[r].irq_slack &= ~mask;
  }
  return resp;
}

uint64_t Bench::alloc(unsigned r, uint64_t bytes, bool cross_page) {
  RingState& rs = rings_[r];
  uint64_t size = (bytes + 15) / 16 * 16;
  uint64_t addr = rs.alloc_next + 16 * (rng_() % 4);
  if (cross_page && size > 16) {
    uint64_t page = (addr + 0xfff) & ~uint64_t(0xfff);
    addr = page - 16 * (1 + rng_() % (size / 16 - 1));
    if (addr < rs.alloc_next) addr += 0x1000;
  }
  rs.alloc_next = addr + size;
  check(rs.alloc_next <= rs.setup.win_limit, "ring %u window full", r);
  return addr;
}

void Bench::sync_reference(const Field& field) {
  reference_.write(field.addr, axi_.memory.read(field.addr, field.bytes));
}

void Bench::put(uint64_t addr, const std::vector<uint8_t>& bytes) {
  axi_.memory.write(addr, bytes);
  reference_.write(addr, bytes);
}

// A destination that memory holds at zeros gets a pattern of non-zero bytes, so that zeros after a failed job
// show that the engine wrote them. A destination that is also a field of a job not yet complete, or lies
// outside the window or on a descriptor area, is left as it is.
void Bench::mark_destination(unsigned r, const Descriptor& desc) {
  Field pair;
  bool paired = model.pair_field(desc, &pair);
  for (const Field& field : model.write_fields(desc)) {
    if (paired && field.addr == pair.addr) continue;
    if (field.addr % kBeatBytes || !field.bytes || !in_window(r, field.addr, field.end() - field.addr)) continue;
    if (axi_.memory.read(field.addr, field.end() - field.addr) != std::vector<uint8_t>(field.end() - field.addr, 0))
      continue;
    bool shared = false;
    for (uint64_t pointer : {desc.src0, desc.src1, desc.src2, desc.keyptr})
      shared |= pointer == field.addr;
    for (const RingState& other : rings_) {
      if (!other.configured) continue;
      shared |= overlaps(field.addr, field.end(), other.setup.base, other.setup.base + kDescBytes * other.entries());
      for (const auto& [k, job] : other.jobs) {
        if (job->done) continue;
        std::vector<Field> fields = model.operand_fields(job->desc);
        for (const Field& out : model.write_fields(job->desc)) fields.push_back(out);
        for (const Field& used : fields) shared |= overlaps(field.addr, field.end(), used.addr, used.end());
      }
    }
    if (shared) continue;
    std::vector<uint8_t> pattern(field.end() - field.addr);
    for (size_t i = 0; i < pattern.size(); i++) {
      uint64_t mix = (field.addr + i) * 0x9e3779b97f4a7c15ull;
      pattern[i] = uint8_t(mix >> 56) | 0x01;
    }
    put(field.addr, pattern);
  }
}

Job* Bench::place(unsigned r, const Descriptor& desc) {
  RingState& rs = rings_[r];
  uint32_t k = rs.placed++;
  check(k - rs.tail < rs.entries(), "ring %u harness placed past its free entries", r);
  if (rs.configured) mark_destination(r, desc);
  auto job = std::make_unique<Job>();
  job->ring = r;
  job->k = k;
  job->desc = desc;
  job->desc_addr = rs.desc_addr(k);
  std::vector<uint8_t> bytes(kDescBytes);
  desc.pack(bytes.data());
  for (unsigned i = kCplOffset; i < kDescBytes; i++) bytes[i] = 0xee;
  put(job->desc_addr, bytes);
  Job* raw = job.get();
  rs.jobs[k] = std::move(job);
  return raw;
}

uint8_t Bench::doorbell(unsigned r, uint32_t count) {
  note_eligibility(r);
  rings_[r].head += count;
  uint8_t resp = write(reg::ring(r, reg::kDoorbell), count);
  note_eligibility(r);
  if (resp != kRespOkay) rings_[r].head -= count;
  return resp;
}

bool Bench::wait_until(const std::function<bool()>& condition, uint64_t timeout) {
  uint64_t start = cycle_;
  while (!condition()) {
    if (cycle_ - start >= timeout) return false;
    tick();
  }
  return true;
}

bool Bench::wait_jobs(uint64_t timeout) {
  bool ok = wait_until(
      [this] {
        if (!in_flight_.empty() || !pending_writes_.empty() || !awaiting_b_.empty()) return false;
        for (auto& rs : rings_)
          if (rs.configured && (rs.enabled || rs.aborting) && rs.tail != rs.head) return false;
        return true;
      },
      timeout);
  if (!ok) {
    std::string state;
    for (unsigned r = 0; r < 4; r++) {
      char text[96];
      snprintf(text, sizeof text, " ring %u head %u fetched %u tail %u;", r, rings_[r].head, rings_[r].fetch_next,
               rings_[r].tail);
      state += text;
    }
    check(false, "jobs did not complete within %llu cycles:%s in flight %zu", (unsigned long long)timeout,
          state.c_str(), in_flight_.size());
  }
  tick(20);
  return ok;
}

void Bench::engine_abort(uint64_t response_cycle) {
  engine_abort_open_ = true;
  uint8_t resp = response_cycle ? write_at(reg::kCtrl, 1u << 0, response_cycle) : write(reg::kCtrl, 1u << 0);
  engine_abort_open_ = false;
  check(resp == kRespOkay, "engine abort answered %u", resp);
  engine_aborted_ = true;
  engine_abort_cycle_ = cycle_;
  w_presented_at_abort_ = axi_req_.wvalid && !axi_resp_.wready;
  for (auto& rs : rings_) rs.enabled = false;
}

// jobs in flight at an engine abort posted nothing and are fetched again from TAIL
void Bench::engine_abort_settled() {
  check(pending_writes_.empty() && awaiting_b_.empty(), "write bursts still open after the engine abort");
  for (Job* job : in_flight_) {
    if (!job->pred.early)
      for (const Field& field : job->pred.writes) sync_reference(field);
    drop_job_secrets(job);
    job->entropy_pending = 0;
    job->fetched = false;
    job->first = false;
    job->previous = nullptr;
    job->cpl_valid = 0;
    job->pred = JobPrediction{};
    job->dst_count.clear();
    job->dst_seen.clear();
    job->dst_strobe.clear();
    job->dst_acked.clear();
    job->pair_strobed.clear();
    job->pair_first = 0;
    job->read_beats.clear();
  }
  in_flight_.clear();
  pending_writes_.clear();
  awaiting_b_.clear();
  bank_owner_[0] = bank_owner_[1] = nullptr;
  banks_known_ = false;
  for (auto& rs : rings_) {
    rs.fetch_next = rs.tail;
    rs.cpl_next = rs.tail;
  }
  engine_aborted_ = false;
}

uint8_t Bench::clear_errcnt(unsigned code, uint32_t value, uint8_t strobe) {
  uint8_t resp = write(uint16_t(reg::kErrcnt + 4 * code), value, strobe);
  if (resp == kRespOkay) {
    errcnt_[code] = 0;
    errcnt_slack_[code] = 0;
  }
  return resp;
}

bool Bench::irq_pin(unsigned r) const { return irq_ >> r & 1; }

void Bench::check_counters() {
  for (unsigned code = 0; code < kCodes; code++) {
    uint8_t resp = 0;
    uint32_t value = read(uint16_t(reg::kErrcnt + 4 * code), &resp);
    uint64_t low = errcnt_[code];
    uint64_t high = low + errcnt_slack_[code];
    check(resp == kRespOkay && value >= low && value <= high, "ERRCNT[0x%02x] %s reads %u, expected %llu%s", code,
          code_name(code), value, (unsigned long long)low, high > low ? " or more" : "");
  }
}

void Bench::check_irq() {
  tick(4);
  for (unsigned r = 0; r < 4; r++) {
    RingState& rs = rings_[r];
    uint32_t status = read(reg::ring(r, reg::kIrqStatus));
    check((status & ~rs.irq_slack) == (rs.irq_status & ~rs.irq_slack), "ring %u IRQ_STATUS 0x%x, expected 0x%x", r, status,
          rs.irq_status);
    uint32_t enable = read(reg::ring(r, reg::kIrqEnable));
    check(enable == rs.irq_enable, "ring %u IRQ_ENABLE 0x%x, expected 0x%x", r, enable, rs.irq_enable);
    check(irq_pin(r) == ((status & enable) != 0), "irq[%u] is %u with IRQ_STATUS 0x%x and IRQ_ENABLE 0x%x", r,
          irq_pin(r), status, enable);
  }
}

void Bench::check_rings() {
  for (unsigned r = 0; r < 4; r++) {
    RingState& rs = rings_[r];
    uint32_t head = read(reg::ring(r, reg::kHead));
    uint32_t tail = read(reg::ring(r, reg::kTail));
    uint32_t status = read(reg::ring(r, reg::kRingStatus));
    check(head == (rs.head & 0xffff), "ring %u HEAD %u, expected %u", r, head, rs.head & 0xffff);
    check(tail == (rs.tail & 0xffff), "ring %u TAIL %u, expected %u", r, tail, rs.tail & 0xffff);
    check((status >> 16) == ((rs.head - rs.tail) & 0xffff), "ring %u STATUS pending %u, expected %u", r,
          status >> 16, (rs.head - rs.tail) & 0xffff);
    check((status & 1) == (rs.enabled ? 1u : 0u), "ring %u STATUS enabled bit %u", r, status & 1);
  }
}

}  // namespace rpk
