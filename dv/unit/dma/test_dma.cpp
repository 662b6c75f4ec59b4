#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vrpk_dma.h"
#include "tb_util.h"

namespace {

constexpr int kRings = 4;
constexpr int kWords = 2048;
constexpr int kMaxOutstanding = 8;
constexpr int kAwDelay = 2;
constexpr int kOkay = 0;
constexpr int kSlverr = 2;
constexpr int kDecerr = 3;
constexpr int kDerrOk = 0;
constexpr int kDerrBus = 1;
constexpr int kDerrWindow = 2;
constexpr int kDerrIntegrity = 3;
constexpr uint8_t kGateOpen = 0x96;
constexpr uint8_t kGateShut = 0x69;

std::mt19937_64 rng(0xd3a0001);

bool chance(double p) { return p >= 1.0 || std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; }
int pick(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }

uint8_t background(uint64_t addr) {
  uint64_t x = addr * 0x9e3779b97f4a7c15ULL;
  x ^= x >> 29;
  return static_cast<uint8_t>(x ^ (x >> 17));
}

// field format: n bytes, big-endian unless le, to little-endian 64-bit words
std::vector<uint64_t> field_to_words(const std::vector<uint8_t>& bytes, bool le) {
  size_t n = bytes.size();
  std::vector<uint64_t> words((n + 7) / 8, 0);
  for (size_t s = 0; s < n; s++) {
    uint8_t b = le ? bytes[s] : bytes[n - 1 - s];
    words[s / 8] |= static_cast<uint64_t>(b) << (8 * (s % 8));
  }
  return words;
}

std::vector<uint8_t> words_to_field(const std::vector<uint64_t>& words, size_t n, bool le) {
  std::vector<uint8_t> bytes(n);
  for (size_t s = 0; s < n; s++) {
    uint8_t b = static_cast<uint8_t>(words[s / 8] >> (8 * (s % 8)));
    if (le)
      bytes[s] = b;
    else
      bytes[n - 1 - s] = b;
  }
  return bytes;
}

struct RdCmd {
  int ring = 0;
  uint64_t addr = 0;
  int bytes = 16;
  bool desc = false;
  int bank = 0;
  int word = 0;
  bool le = false;
  int tag = 0;
  int expect = kDerrOk;
  bool loose = false;
};

struct WrCmd {
  int ring = 0;
  uint64_t addr = 0;
  int bytes = 16;
  bool le = false;
  bool record = false;
  uint8_t rec[16] = {};
  int bank = 0;
  int word = 0;
  uint8_t gate = kGateOpen;
  uint8_t gate_n = kGateShut;
  bool keep = false;
  // a kind pair that is not complementary, both rails at kind_value
  bool kind_bad = false;
  bool kind_value = false;
  // a keep pair that is not complementary, both rails at keep_value
  bool keep_bad = false;
  bool keep_value = false;
  // a bank complement that names the other bank
  bool bank_n_bad = false;
  int tag = 0;
  int expect = kDerrOk;
};

struct Burst {
  uint64_t addr;
  int len;
  int beat;
  long ready_at;
};

struct Pending {
  long ready_at;
  int resp;
};

struct Tb {
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Vrpk_dma> dut;
  Score score{"dma"};
  long cycle = 0;

  // bus memory, with an expected copy
  std::map<uint64_t, uint8_t> mem;
  std::map<uint64_t, uint8_t> want_mem;
  std::set<uint64_t> loose_bytes;
  // operand memory, with an expected copy
  std::vector<uint64_t> opm[2];
  std::vector<uint64_t> want_opm[2];
  std::set<std::pair<int, int>> loose_words;
  // codeword bits flipped on the way back from the operand memory
  std::map<std::pair<int, int>, std::vector<int>> corrupt;
  // a read of the first place returns the word stored at the second, with its fold
  std::map<std::pair<int, int>, std::pair<int, int>> misplace;

  uint64_t win_base[kRings] = {};
  uint64_t win_limit[kRings] = {};

  // slave settings
  int latency = 4;
  double p_arready = 1.0, p_awready = 1.0, p_wready = 1.0, p_rvalid = 1.0;
  std::map<uint64_t, int> r_err;  // beat address
  std::map<uint64_t, int> b_err;  // burst address

  // slave state
  std::deque<Burst> ar_q, aw_q;
  std::deque<Pending> b_q;
  bool r_hold = false;
  bool b_hold = false;
  int rd_out = 0, wr_out = 0, max_rd_out = 0, max_wr_out = 0;
  long ar_bursts = 0, aw_bursts = 0, w_beats = 0, r_beats = 0, b_resps = 0;
  long w_strobed_after_flush = 0;
  // bursts whose beats went out with strobes, by address, since their command was taken
  std::set<uint64_t> strobed_bursts;
  long flush_marks = 0;
  bool prev_awvalid = false, prev_awready = false, prev_arvalid = false, prev_arready = false;
  bool prev_wvalid = false, prev_wready = false;
  uint64_t prev_awaddr = 0, prev_araddr = 0;
  int prev_awlen = 0, prev_arlen = 0;

  // operand memory read pipeline, a word read in cycle t is presented in t + 2
  struct RdSlot {
    bool valid = false;
    Word72 code;
  };
  RdSlot opm_pipe[2];
  long opm_reads = 0, opm_writes = 0;

  // command driver
  std::deque<RdCmd> rd_todo, rd_wait;
  std::deque<WrCmd> wr_todo, wr_wait;
  double p_cmd = 1.0;
  std::vector<std::vector<uint8_t>> rdd_seen;
  std::vector<uint8_t> rdd_cur;
  long rd_done = 0, wr_done = 0;
  long fault_pulses = 0;
  bool flush = false;
  // the flush comes on the abort register's mismatch pin instead
  bool flush_by_mismatch = false;
  bool zeroize = false;
  long flush_cycle = -1;
  long state_faults = 0;
  long counter_faults = 0;
  long zeroize_busy_cycles = 0;

  // write address timing
  bool wr_quiet_take = false;
  long wr_take_cycle = -1;
  uint64_t wr_take_addr = 0;
  bool wr_take_pass = false;
  long aw_delay_checks = 0;

  Tb(int argc, char** argv) {
    context = std::make_unique<VerilatedContext>();
    context->commandArgs(argc, argv);
    dut = std::make_unique<Vrpk_dma>(context.get());
    for (int b = 0; b < 2; b++) {
      opm[b].assign(kWords, 0);
      want_opm[b].assign(kWords, 0);
    }
  }

  uint8_t mem_byte(uint64_t a) const {
    auto it = mem.find(a);
    return it == mem.end() ? background(a) : it->second;
  }
  uint8_t want_byte(uint64_t a) const {
    auto it = want_mem.find(a);
    return it == want_mem.end() ? background(a) : it->second;
  }
  void poke(uint64_t a, uint8_t v) {
    mem[a] = v;
    want_mem[a] = v;
  }

  void set_window(int ring, uint64_t base, uint64_t limit) {
    win_base[ring] = base;
    win_limit[ring] = limit;
  }

  void put_window() {
    for (int r = 0; r < kRings; r++) {
      for (int i = 0; i < 48; i++) {
        int bit = 48 * r + i;
        uint32_t mask = 1u << (bit % 32);
        auto set = [&](VlWide<6>& w, uint64_t v) {
          if ((v >> i) & 1)
            w[bit / 32] |= mask;
          else
            w[bit / 32] &= ~mask;
        };
        set(dut->win_base, win_base[r]);
        set(dut->win_limit, win_limit[r]);
      }
    }
  }

  void clear_slave() {
    ar_q.clear();
    aw_q.clear();
    b_q.clear();
    r_hold = b_hold = false;
    rd_out = wr_out = 0;
    for (auto& s : opm_pipe) s.valid = false;
    prev_awvalid = prev_arvalid = prev_wvalid = false;
  }

  // drive every input for this cycle from the model state
  void drive(bool reset) {
    dut->rst_n = reset ? 0 : 1;
    put_window();
    dut->flush = flush && !flush_by_mismatch;
    dut->flush_bad = flush && flush_by_mismatch;
    dut->alarm = 0;
    dut->zeroize = zeroize;
    dut->m_axi_arready = !reset && chance(p_arready);
    dut->m_axi_awready = !reset && chance(p_awready);
    dut->m_axi_wready = !reset && chance(p_wready);
    dut->m_axi_bid = 0;
    dut->m_axi_rid = 0;

    // read data
    bool rv = false;
    if (!reset && !ar_q.empty() && ar_q.front().ready_at <= cycle && (r_hold || chance(p_rvalid))) {
      const Burst& h = ar_q.front();
      uint64_t a = h.addr + 16ULL * h.beat;
      for (int w = 0; w < 4; w++) {
        uint32_t v = 0;
        for (int k = 0; k < 4; k++) v |= static_cast<uint32_t>(mem_byte(a + 4 * w + k)) << (8 * k);
        dut->m_axi_rdata[w] = v;
      }
      auto e = r_err.find(a);
      dut->m_axi_rresp = e == r_err.end() ? kOkay : e->second;
      dut->m_axi_rlast = h.beat == h.len;
      rv = true;
    } else {
      for (int w = 0; w < 4; w++) dut->m_axi_rdata[w] = static_cast<uint32_t>(rng());
      dut->m_axi_rresp = static_cast<CData>(rng() & 3);
      dut->m_axi_rlast = static_cast<CData>(rng() & 1);
    }
    dut->m_axi_rvalid = rv;
    r_hold = rv;

    bool bv = !reset && !b_q.empty() && b_q.front().ready_at <= cycle;
    dut->m_axi_bvalid = bv;
    dut->m_axi_bresp = bv ? b_q.front().resp : static_cast<CData>(rng() & 3);

    // operand memory returns its word two cycles after the address
    if (opm_pipe[1].valid) {
      put72(dut->d_rcode, opm_pipe[1].code);
    } else {
      Word72 junk;
      junk.lo = rng();
      junk.hi = static_cast<uint8_t>(rng());
      put72(dut->d_rcode, junk);
    }

    // commands
    if (!reset && !rd_todo.empty() && (dut->rdc_valid || chance(p_cmd))) {
      const RdCmd& c = rd_todo.front();
      dut->rdc_valid = 1;
      dut->rdc_ring = c.ring;
      dut->rdc_addr = c.addr;
      dut->rdc_bytes = c.bytes;
      dut->rdc_desc = c.desc;
      dut->rdc_bank = c.bank;
      dut->rdc_word = c.word;
      dut->rdc_le = c.le;
      dut->rdc_tag = c.tag;
    } else {
      dut->rdc_valid = 0;
      dut->rdc_addr = rng() & 0xffffffffffffULL;
      dut->rdc_bytes = rng() & 0x1fff;
    }
    if (!reset && !wr_todo.empty() && (dut->wrc_valid || chance(p_cmd))) {
      const WrCmd& c = wr_todo.front();
      dut->wrc_valid = 1;
      dut->wrc_ring = c.ring;
      dut->wrc_addr = c.addr;
      dut->wrc_bytes = c.bytes;
      dut->wrc_le = c.le;
      dut->wrc_kind = c.kind_bad ? c.kind_value : c.record;
      dut->wrc_kind_n = c.kind_bad ? c.kind_value : !c.record;
      for (int w = 0; w < 4; w++) {
        uint32_t v = 0;
        for (int k = 0; k < 4; k++) v |= static_cast<uint32_t>(c.rec[4 * w + k]) << (8 * k);
        dut->wrc_record[w] = v;
      }
      dut->wrc_bank = c.bank;
      dut->wrc_bank_n = c.bank_n_bad ? c.bank : !c.bank;
      dut->wrc_word = c.word;
      dut->wrc_gate = c.gate;
      dut->wrc_gate_n = c.gate_n;
      dut->wrc_keep = c.keep_bad ? c.keep_value : c.keep;
      dut->wrc_keep_n = c.keep_bad ? c.keep_value : !c.keep;
      dut->wrc_tag = c.tag;
    } else {
      dut->wrc_valid = 0;
      dut->wrc_addr = rng() & 0xffffffffffffULL;
    }
  }

  // a write command reads only its own words and writes only inside its own field
  bool inside_write_field(uint64_t addr, uint64_t bytes) const {
    for (const WrCmd& c : wr_wait) {
      uint64_t size = c.record ? 16 : 16ULL * ((c.bytes + 15) / 16);
      if (addr >= c.addr && addr + bytes <= c.addr + size) return true;
    }
    return false;
  }
  bool inside_write_words(int bank, int addr) const {
    for (const WrCmd& c : wr_wait) {
      if (c.record || c.bank != bank) continue;
      int words = (c.bytes + 7) / 8;
      if ((addr - c.word + kWords) % kWords < words) return true;
    }
    return false;
  }

  // observe the handshakes of this cycle, before the clock edge
  void observe(bool reset) {
    if (reset) return;
    bool flushing = flush_cycle >= 0 && cycle > flush_cycle;

    // stability of presented requests
    if (prev_arvalid && !prev_arready)
      score.expect(dut->m_axi_arvalid && dut->m_axi_araddr == prev_araddr && dut->m_axi_arlen == prev_arlen,
                   "read address held until accepted", cycle);
    if (prev_awvalid && !prev_awready)
      score.expect(dut->m_axi_awvalid && dut->m_axi_awaddr == prev_awaddr && dut->m_axi_awlen == prev_awlen,
                   "write address held until accepted", cycle);
    if (prev_wvalid && !prev_wready) score.expect(dut->m_axi_wvalid, "write data held until accepted", cycle);
    bool w_new = dut->m_axi_wvalid && !(prev_wvalid && !prev_wready);

    // first write address after a quiet command
    if (wr_quiet_take && cycle <= wr_take_cycle + kAwDelay) {
      if (cycle < wr_take_cycle + kAwDelay) {
        score.expect(!dut->m_axi_awvalid, "no write address before the delay", cycle);
      } else {
        if (wr_take_pass) {
          score.expect(dut->m_axi_awvalid && dut->m_axi_awaddr == wr_take_addr,
                       "first write address exactly RPK_WR_AW_DELAY after the command", cycle);
          aw_delay_checks++;
        }
        wr_quiet_take = false;
      }
    }

    if (dut->m_axi_arvalid && dut->m_axi_arready) {
      uint64_t a = dut->m_axi_araddr;
      int len = dut->m_axi_arlen;
      score.expect(len <= 15 && (a & 15) == 0 && dut->m_axi_arsize == 4 && dut->m_axi_arburst == 1,
                   "read burst shape", cycle);
      score.expect((a & 4095) + 16ULL * (len + 1) <= 4096, "read burst within 4 KiB", cycle);
      score.expect(!flushing || prev_arvalid, "no new read address after a flush", cycle);
      ar_q.push_back({a, len, 0, cycle + latency});
      ar_bursts++;
      rd_out++;
      max_rd_out = std::max(max_rd_out, rd_out);
      score.expect(rd_out <= kMaxOutstanding, "at most eight reads outstanding", cycle);
    }
    if (dut->m_axi_awvalid && dut->m_axi_awready) {
      uint64_t a = dut->m_axi_awaddr;
      int len = dut->m_axi_awlen;
      score.expect(len <= 15 && (a & 15) == 0 && dut->m_axi_awsize == 4 && dut->m_axi_awburst == 1,
                   "write burst shape", cycle);
      score.expect((a & 4095) + 16ULL * (len + 1) <= 4096, "write burst within 4 KiB", cycle);
      score.expect(inside_write_field(a, 16ULL * (len + 1)), "write burst inside a taken command's field", cycle);
      aw_q.push_back({a, len, 0, 0});
      aw_bursts++;
      wr_out++;
      max_wr_out = std::max(max_wr_out, wr_out);
      score.expect(wr_out <= kMaxOutstanding, "at most eight writes outstanding", cycle);
    }
    if (dut->m_axi_wvalid && dut->m_axi_wready) {
      w_beats++;
      bool have = !aw_q.empty();
      // an address accepted in this same cycle is at the back of the queue
      score.expect(have, "write data after its address", cycle);
      if (have) {
        Burst& h = aw_q.front();
        uint64_t a = h.addr + 16ULL * h.beat;
        uint32_t strb = dut->m_axi_wstrb;
        for (int k = 0; k < 16; k++) {
          if ((strb >> k) & 1) mem[a + k] = static_cast<uint8_t>(dut->m_axi_wdata[k / 4] >> (8 * (k % 4)));
        }
        if (flushing && w_new && strb != 0) w_strobed_after_flush++;
        if (strb != 0) strobed_bursts.insert(h.addr);
        score.expect(dut->m_axi_wlast == (h.beat == h.len), "wlast on the burst's last beat", cycle);
        if (h.beat == h.len) {
          auto e = b_err.find(h.addr);
          b_q.push_back({cycle + latency, e == b_err.end() ? kOkay : e->second});
          aw_q.pop_front();
        } else {
          h.beat++;
        }
      }
    }
    if (dut->m_axi_rvalid && dut->m_axi_rready) {
      r_beats++;
      r_hold = false;
      Burst& h = ar_q.front();
      if (h.beat == h.len) {
        ar_q.pop_front();
        rd_out--;
      } else {
        h.beat++;
      }
    }
    if (dut->m_axi_bvalid && dut->m_axi_bready) {
      b_q.pop_front();
      b_resps++;
      wr_out--;
    }
    score.expect(dut->m_axi_bready, "bready high outside reset", cycle);

    // operand memory port
    opm_pipe[1] = opm_pipe[0];
    opm_pipe[0].valid = false;
    if (dut->d_en) {
      int b = dut->d_bank;
      int a = dut->d_addr;
      score.expect(!flushing, "no operand memory access during a flush", cycle);
      if (dut->d_we) {
        opm[b][a] = dut->d_wdata;
        opm_writes++;
      } else {
        score.expect(inside_write_words(b, a), "operand read inside a taken write command's words", cycle);
        auto moved = misplace.find({b, a});
        std::pair<int, int> place = moved != misplace.end() ? moved->second : std::make_pair(b, a);
        Word72 code = opm_encode(opm[place.first][place.second], place.first, place.second);
        auto bad = corrupt.find({b, a});
        if (bad != corrupt.end())
          for (int bit : bad->second) code = flip72(code, bit);
        opm_pipe[0].valid = true;
        opm_pipe[0].code = code;
        opm_reads++;
      }
    }

    // commands taken
    if (dut->rdc_valid && dut->rdc_ready) {
      rd_wait.push_back(rd_todo.front());
      rd_todo.pop_front();
    }
    if (dut->wrc_valid && dut->wrc_ready) {
      const WrCmd& c = wr_todo.front();
      bool quiet = wr_wait.empty() && !dut->m_axi_awvalid && wr_out == 0 && !flush && flush_cycle < 0;
      if (quiet) {
        wr_quiet_take = true;
        wr_take_cycle = cycle;
        wr_take_addr = c.addr;
        wr_take_pass = c.expect != kDerrWindow;
      }
      strobed_bursts.erase(c.addr);
      wr_wait.push_back(c);
      wr_todo.pop_front();
    }

    // responses
    if (dut->rdr_valid) {
      bool have = !rd_wait.empty();
      score.expect(have, "read response for a command", cycle);
      if (have) {
        const RdCmd& c = rd_wait.front();
        char what[96];
        std::snprintf(what, sizeof what, "read tag %d answers %d (seen %d)", c.tag, c.expect, dut->rdr_err);
        score.expect(dut->rdr_tag == c.tag && (c.loose || dut->rdr_err == c.expect), what, cycle);
        if (c.desc && !c.loose && c.expect == kDerrOk)
          score.expect(rdd_cur.size() == 64, "descriptor beats before the response", cycle);
        if (c.desc) rdd_seen.push_back(rdd_cur);
        rdd_cur.clear();
        rd_wait.pop_front();
        rd_done++;
      }
    }
    if (dut->rdd_valid) {
      for (int k = 0; k < 16; k++) rdd_cur.push_back(static_cast<uint8_t>(dut->rdd_data[k / 4] >> (8 * (k % 4))));
    }
    if (dut->wrr_valid) {
      bool have = !wr_wait.empty();
      score.expect(have, "write response for a command", cycle);
      if (have) {
        const WrCmd& c = wr_wait.front();
        char what[96];
        std::snprintf(what, sizeof what, "write tag %d answers %d (seen %d)", c.tag, c.expect, dut->wrr_err);
        score.expect(dut->wrr_tag == c.tag && (flush_cycle >= 0 || dut->wrr_err == c.expect), what, cycle);
        // the flush mark says that a beat was stopped, so it needs a flush and comes with a bus error
        score.expect(!dut->wrr_flush || (flush_cycle >= 0 && dut->wrr_err == kDerrBus),
                     "flush mark only on a bus error during a flush", cycle);
        if (c.record && flush_cycle >= 0)
          score.expect(dut->wrr_flush == !strobed_bursts.count(c.addr),
                       "record reported flushed exactly when its beat went out without strobes", cycle);
        if (dut->wrr_flush) flush_marks++;
        wr_wait.pop_front();
        wr_done++;
      }
    }
    if (dut->fault_gate) fault_pulses++;
    if (dut->fault_state) state_faults++;
    if (dut->fault_counter) counter_faults++;
    if (dut->zeroize_busy) zeroize_busy_cycles++;
    prev_arvalid = dut->m_axi_arvalid;
    prev_arready = dut->m_axi_arready;
    prev_araddr = dut->m_axi_araddr;
    prev_arlen = dut->m_axi_arlen;
    prev_awvalid = dut->m_axi_awvalid;
    prev_awready = dut->m_axi_awready;
    prev_awaddr = dut->m_axi_awaddr;
    prev_awlen = dut->m_axi_awlen;
    prev_wvalid = dut->m_axi_wvalid;
    prev_wready = dut->m_axi_wready;
  }

  void step(bool reset = false) {
    drive(reset);
    dut->clk = 0;
    dut->eval();
    if (reset) {
      score.expect(!dut->m_axi_arvalid && !dut->m_axi_awvalid && !dut->m_axi_wvalid && !dut->m_axi_rready &&
                       !dut->m_axi_bready && !dut->rdc_ready && !dut->wrc_ready,
                   "valids and readies low in reset", cycle);
    }
    observe(reset);
    dut->clk = 1;
    dut->eval();
    cycle++;
  }

  void reset(int cycles = 4) {
    rd_todo.clear();
    rd_wait.clear();
    wr_todo.clear();
    wr_wait.clear();
    flush = false;
    zeroize = false;
    flush_cycle = -1;
    wr_quiet_take = false;
    for (int i = 0; i < cycles; i++) step(true);
    clear_slave();
  }

  bool run_until_done(long limit = 200000) {
    long start = cycle;
    while (!(rd_todo.empty() && rd_wait.empty() && wr_todo.empty() && wr_wait.empty() && dut->idle)) {
      step();
      if (cycle - start > limit) {
        score.expect(false, "commands finish in time", cycle);
        return false;
      }
    }
    for (int i = 0; i < 4; i++) step();
    score.expect(dut->idle, "idle once every command is answered", cycle);
    return true;
  }

  // expected effects
  void expect_read(RdCmd c) {
    // a bus error leaves each word of the field either read or zero
    if (!c.desc && (c.expect == kDerrOk || c.expect == kDerrBus || c.loose)) {
      std::vector<uint8_t> bytes(c.bytes);
      for (int i = 0; i < c.bytes; i++) bytes[i] = want_byte(c.addr + i);
      auto words = field_to_words(bytes, c.le);
      for (size_t k = 0; k < words.size(); k++) {
        int a = (c.word + static_cast<int>(k)) % kWords;
        want_opm[c.bank][a] = words[k];
        if (c.loose || c.expect == kDerrBus) loose_words.insert({c.bank, a});
      }
    }
    rd_todo.push_back(c);
  }

  void expect_write(WrCmd c) {
    int beats = c.record ? 1 : (c.bytes + 15) / 16;
    int n = c.record ? 16 : c.bytes;
    std::vector<uint8_t> bytes(n, 0);
    if (c.record) {
      std::copy(c.rec, c.rec + 16, bytes.begin());
    } else {
      std::vector<uint64_t> words((n + 7) / 8);
      for (size_t k = 0; k < words.size(); k++) words[k] = want_opm[c.bank][(c.word + k) % kWords];
      bytes = words_to_field(words, n, c.le);
    }
    bool open = !c.kind_bad && (c.record || (c.gate == kGateOpen && c.gate_n == kGateShut));
    if (c.expect == kDerrIntegrity) {
      for (int i = 0; i < n; i++) loose_bytes.insert(c.addr + i);
    } else if (c.expect != kDerrWindow) {
      for (int i = 0; i < n; i++) {
        if (open)
          want_mem[c.addr + i] = bytes[i];
        else if (!c.keep && !c.keep_bad)
          want_mem[c.addr + i] = 0;
      }
    }
    (void)beats;
    wr_todo.push_back(c);
  }

  void check_memories(const char* label) {
    char what[160];
    long bad = 0;
    std::set<uint64_t> keys;
    for (auto& kv : mem) keys.insert(kv.first);
    for (auto& kv : want_mem) keys.insert(kv.first);
    for (uint64_t a : keys) {
      if (loose_bytes.count(a)) continue;
      if (mem_byte(a) != want_byte(a)) {
        if (bad++ < 4) {
          std::snprintf(what, sizeof what, "%s: bus byte 0x%llx is 0x%02x, model 0x%02x", label,
                        static_cast<unsigned long long>(a), mem_byte(a), want_byte(a));
          score.expect(false, what, cycle);
        }
      }
    }
    score.expect(bad == 0, "bus memory matches the model", cycle);
    bad = 0;
    for (int b = 0; b < 2; b++) {
      for (int a = 0; a < kWords; a++) {
        if (loose_words.count({b, a})) {
          if (opm[b][a] != want_opm[b][a] && opm[b][a] != 0 && bad++ < 4) {
            std::snprintf(what, sizeof what, "%s: bank %d word %d is %016llx, neither zero nor %016llx", label, b, a,
                          static_cast<unsigned long long>(opm[b][a]),
                          static_cast<unsigned long long>(want_opm[b][a]));
            score.expect(false, what, cycle);
          }
          want_opm[b][a] = opm[b][a];
          continue;
        }
        if (opm[b][a] != want_opm[b][a]) {
          if (bad++ < 4) {
            std::snprintf(what, sizeof what, "%s: bank %d word %d is %016llx, model %016llx", label, b, a,
                          static_cast<unsigned long long>(opm[b][a]),
                          static_cast<unsigned long long>(want_opm[b][a]));
            score.expect(false, what, cycle);
          }
        }
      }
    }
    score.expect(bad == 0, "operand memory matches the model", cycle);
    loose_words.clear();
    for (uint64_t a : loose_bytes) want_mem[a] = mem_byte(a);
    loose_bytes.clear();
  }

  void fill_opm(int bank, int word, int count) {
    for (int k = 0; k < count; k++) {
      uint64_t v = rng();
      opm[bank][(word + k) % kWords] = v;
      want_opm[bank][(word + k) % kWords] = v;
    }
  }
};

int next_tag = 0;
int tag() { return (next_tag++) & 7; }

void open_windows(Tb& tb) {
  for (int r = 0; r < kRings; r++) tb.set_window(r, 0x10000000ULL * (r + 1), 0x10000000ULL * (r + 1) + 0x100000);
}

// read a field into one bank and write it back elsewhere, across sizes and byte orders
void test_fields(Tb& tb, bool stress) {
  std::printf("fields%s\n", stress ? " with backpressure" : "");
  tb.reset();
  open_windows(tb);
  if (stress) {
    tb.p_arready = 0.5;
    tb.p_awready = 0.4;
    tb.p_wready = 0.6;
    tb.p_rvalid = 0.6;
    tb.p_cmd = 0.3;
    tb.latency = 9;
  }
  std::vector<int> sizes = {16, 17, 24, 31, 32, 33, 48, 64, 65, 66, 96, 100, 128, 132, 192, 255, 256, 257, 384, 511, 512};
  for (int i = 0; i < 6; i++) sizes.push_back(pick(16, 512));
  int word = 0;
  for (int n : sizes) {
    for (int le = 0; le < 2; le++) {
      int ring = pick(0, 3);
      uint64_t base = tb.win_base[ring];
      // some fields straddle a 4 KiB boundary
      uint64_t src = base + 0x1000ULL * pick(1, 100) - (chance(0.5) ? 16ULL * pick(1, 20) : 0);
      uint64_t dst = base + 0x80000 + 0x1000ULL * pick(1, 100) - (chance(0.5) ? 16ULL * pick(1, 20) : 0);
      for (int k = 0; k < n; k++) tb.poke(src + k, static_cast<uint8_t>(rng()));
      RdCmd r;
      r.ring = ring;
      r.addr = src;
      r.bytes = n;
      r.bank = word & 1;
      r.word = (word * 37) % kWords;
      r.le = le;
      r.tag = tag();
      tb.expect_read(r);
      tb.run_until_done();
      WrCmd w;
      w.ring = ring;
      w.addr = dst;
      w.bytes = n;
      w.le = le;
      w.bank = r.bank;
      w.word = r.word;
      w.tag = tag();
      tb.expect_write(w);
      word++;
    }
  }
  tb.run_until_done();
  tb.check_memories("fields");
  tb.p_arready = tb.p_awready = tb.p_wready = tb.p_rvalid = tb.p_cmd = 1.0;
  tb.latency = 4;
}

// Curve fields as the job path moves them: 32, 48 and 66 bytes in both byte orders, a point as x
// and y one span apart into words w and w + 16, and a result of F bytes, or r and s, out of the
// operand memory. Memory padding after each field and operand memory words above it hold junk
// that must neither reach the bank nor the bus.
void test_curve_fields(Tb& tb, bool stress) {
  std::printf("curve fields%s\n", stress ? " with backpressure" : "");
  tb.reset();
  open_windows(tb);
  if (stress) {
    tb.p_arready = 0.5;
    tb.p_awready = 0.5;
    tb.p_wready = 0.5;
    tb.p_rvalid = 0.5;
    tb.p_cmd = 0.4;
    tb.latency = 13;
  }
  const int field[] = {32, 48, 66};
  int n = 0;
  for (int f : field) {
    for (int le = 0; le < 2; le++) {
      int span = 16 * ((f + 15) / 16);
      int ring = n % kRings;
      uint64_t base = tb.win_base[ring] + 0x2000ULL * (n + 1);
      // 4 KiB crossings inside a point for some cases
      uint64_t src = base + ((n % 3 == 2) ? 0x1000ULL - span : 0);
      uint64_t dst = base + 0x1000 + ((n % 3 == 1) ? 0x1000ULL - span - 16 : 0x200);
      int bank = n & 1;
      int in0 = 0, key = 96, res = 112;
      tb.fill_opm(bank, in0, 400);
      for (int k = 0; k < 2 * span + 64; k++) tb.poke(src + k, static_cast<uint8_t>(rng()));
      RdCmd x;
      x.ring = ring;
      x.addr = src;
      x.bytes = f;
      x.le = le;
      x.bank = bank;
      x.word = in0;
      x.tag = tag();
      tb.expect_read(x);
      RdCmd y = x;
      y.addr = src + span;
      y.word = in0 + 16;
      y.tag = tag();
      tb.expect_read(y);
      RdCmd d = x;
      d.addr = src + 2 * span;
      d.word = key;
      d.tag = tag();
      tb.expect_read(d);
      tb.run_until_done();
      // the top word carries zeros above the field, the words above it stay as they were
      int words = (f + 7) / 8;
      uint64_t top_mask = (f % 8) ? ((1ULL << (8 * (f % 8))) - 1) : ~0ULL;
      for (int w : {in0, in0 + 16, key}) {
        char what[96];
        std::snprintf(what, sizeof what, "%d-byte %s field at word %d: zeros above its last byte", f,
                      le ? "le" : "be", w);
        tb.score.expect((tb.opm[bank][w + words - 1] & ~top_mask) == 0, what, tb.cycle);
      }
      // field of the last byte of a big-endian number: its least significant byte
      if (!le) {
        uint8_t last = tb.mem_byte(src + f - 1);
        tb.score.expect((tb.opm[bank][in0] & 0xff) == last, "big-endian last byte in byte 0 of word 0", tb.cycle);
      }
      WrCmd r;
      r.ring = ring;
      r.addr = dst;
      r.bytes = f;
      r.le = le;
      r.bank = bank;
      r.word = res;
      r.tag = tag();
      tb.expect_write(r);
      WrCmd sgn = r;
      sgn.addr = dst + span;
      sgn.word = res + 16;
      sgn.tag = tag();
      tb.expect_write(sgn);
      tb.run_until_done();
      tb.check_memories("curve fields");
      n++;
    }
  }
  tb.p_arready = tb.p_awready = tb.p_wready = tb.p_rvalid = tb.p_cmd = 1.0;
  tb.latency = 4;
}

// one byte past the limit is refused on both sides, the exact fit is not
void test_windows(Tb& tb) {
  std::printf("windows\n");
  tb.reset();
  open_windows(tb);
  tb.set_window(2, 0x40000000ULL, 0x40002000ULL);
  long ar0 = tb.ar_bursts, aw0 = tb.aw_bursts;
  RdCmd r;
  r.ring = 2;
  r.bytes = 64;
  r.addr = 0x40002000ULL - 48;  // 64 bytes end one beat past the limit
  r.expect = kDerrWindow;
  r.tag = tag();
  tb.expect_read(r);
  r.addr = 0x40002000ULL - 64 + 16;
  r.bytes = 49;  // last beat ends past the limit
  r.tag = tag();
  tb.expect_read(r);
  r.addr = 0x40000000ULL - 16;
  r.bytes = 32;
  r.tag = tag();
  tb.expect_read(r);
  r.ring = 1;  // right bytes, wrong ring
  r.addr = 0x40000000ULL;
  r.tag = tag();
  tb.expect_read(r);
  WrCmd w;
  w.ring = 2;
  w.addr = 0x40002000ULL - 64;
  w.bytes = 65;  // one byte over
  w.expect = kDerrWindow;
  w.tag = tag();
  tb.expect_write(w);
  w.record = true;
  w.addr = 0x40002000ULL;
  w.tag = tag();
  tb.expect_write(w);
  tb.run_until_done();
  tb.score.expect(tb.ar_bursts == ar0 && tb.aw_bursts == aw0, "refused commands issue nothing", tb.cycle);
  // exact fit
  for (int k = 0; k < 64; k++) tb.poke(0x40002000ULL - 64 + k, static_cast<uint8_t>(rng()));
  r = RdCmd();
  r.ring = 2;
  r.addr = 0x40002000ULL - 64;
  r.bytes = 64;
  r.word = 100;
  r.tag = tag();
  tb.expect_read(r);
  tb.fill_opm(1, 300, 8);
  w = WrCmd();
  w.ring = 2;
  w.addr = 0x40000000ULL;
  w.bytes = 64;
  w.bank = 1;
  w.word = 300;
  w.tag = tag();
  tb.expect_write(w);
  tb.run_until_done();
  tb.score.expect(tb.ar_bursts == ar0 + 1 && tb.aw_bursts == aw0 + 1, "exact fits issue", tb.cycle);
  tb.check_memories("windows");
}

// the window rule: every beat of the access lies in [base, limit)
bool window_admits(uint64_t base, uint64_t limit, uint64_t addr, int bytes) {
  uint64_t end = addr + 16 * static_cast<uint64_t>((bytes + 15) / 16);
  return bytes > 0 && addr >= base && end <= limit;
}

// fields of one to three pages at the edges of a window of three pages, and
// a window at the top of the address space, past which a third page wraps
void test_window_pages(Tb& tb) {
  std::printf("windows over pages\n");
  tb.reset();
  open_windows(tb);
  const uint64_t base = 0x50000000ULL;
  const uint64_t limit = base + 3 * 4096;
  const uint64_t top_base = 0xffffffffe000ULL;
  const uint64_t top_limit = 0xfffffffff000ULL;
  tb.set_window(3, base, limit);
  tb.set_window(0, top_base, top_limit);
  struct Case {
    int ring;
    uint64_t addr;
    int bytes;
  };
  std::vector<Case> cases;
  for (uint64_t start : {base - 16, base, base + 16, base + 0xff0, base + 0x1000, base + 0x1ff0, limit - 0x1010,
                         limit - 16}) {
    int fit = static_cast<int>(std::min<uint64_t>(limit > start ? limit - start : 16, 8191));
    for (int bytes : {fit, fit + 1, fit - 15, 1, 4096, 4097, 4096 + 16, 8191}) {
      if (bytes > 0 && bytes <= 8191) cases.push_back({3, start, bytes});
    }
  }
  cases.push_back({0, top_base + 0xff0, 4096 + 32});
  cases.push_back({0, top_base + 0xff0, 16});
  cases.push_back({0, top_base, 4096});
  cases.push_back({0, top_limit - 16, 32});
  long admitted = 0, refused = 0;
  for (const Case& c : cases) {
    uint64_t b = c.ring == 3 ? base : top_base;
    uint64_t l = c.ring == 3 ? limit : top_limit;
    bool admit = window_admits(b, l, c.addr, c.bytes);
    long ar0 = tb.ar_bursts, aw0 = tb.aw_bursts;
    RdCmd r;
    r.ring = c.ring;
    r.addr = c.addr;
    r.bytes = c.bytes;
    r.word = 0;
    r.expect = admit ? kDerrOk : kDerrWindow;
    r.tag = tag();
    tb.expect_read(r);
    int words = (c.bytes + 7) / 8;
    tb.fill_opm(1, 1024, words);
    WrCmd w;
    w.ring = c.ring;
    w.addr = c.addr;
    w.bytes = c.bytes;
    w.bank = 1;
    w.word = 1024;
    w.expect = admit ? kDerrOk : kDerrWindow;
    w.tag = tag();
    tb.expect_write(w);
    tb.run_until_done();
    char what[160];
    std::snprintf(what, sizeof what, "0x%llx, %d bytes on ring %d %s", static_cast<unsigned long long>(c.addr),
                  c.bytes, c.ring, admit ? "issues both directions" : "issues nothing");
    tb.score.expect(admit ? (tb.ar_bursts > ar0 && tb.aw_bursts > aw0) : (tb.ar_bursts == ar0 && tb.aw_bursts == aw0),
                    what, tb.cycle);
    (admit ? admitted : refused)++;
  }
  std::printf("  %ld commands admitted and %ld refused in each direction\n", admitted, refused);
  tb.score.expect(admitted > 0 && refused > 0, "both outcomes exercised", tb.cycle);
  tb.check_memories("windows over pages");
}

// slave errors on reads, writes, records and a descriptor
void test_bus_errors(Tb& tb) {
  std::printf("bus errors\n");
  tb.reset();
  open_windows(tb);
  uint64_t base = tb.win_base[0];
  for (int k = 0; k < 1024; k++) tb.poke(base + k, static_cast<uint8_t>(rng()));
  RdCmd r;
  r.addr = base;
  r.bytes = 512;
  r.word = 0;
  r.expect = kDerrBus;
  r.tag = tag();
  tb.r_err[base + 16 * 21] = kSlverr;  // second burst, mid-field
  tb.expect_read(r);
  RdCmd ok;
  ok.addr = base + 512;
  ok.bytes = 256;
  ok.word = 100;
  ok.tag = tag();
  tb.expect_read(ok);
  RdCmd d;
  d.addr = base + 0x400;
  d.bytes = 64;
  d.desc = true;
  d.expect = kDerrBus;
  d.tag = tag();
  tb.r_err[base + 0x400 + 32] = kDecerr;
  tb.expect_read(d);
  RdCmd d2 = d;
  d2.addr = base + 0x440;
  for (int k = 0; k < 64; k++) tb.poke(d2.addr + k, static_cast<uint8_t>(rng()));
  d2.expect = kDerrOk;
  d2.tag = tag();
  tb.expect_read(d2);
  tb.run_until_done();
  bool desc_ok = tb.rdd_seen.size() >= 1;
  if (desc_ok) {
    const auto& seen = tb.rdd_seen.back();
    bool same = seen.size() == 64;
    for (int k = 0; same && k < 64; k++) same = seen[k] == tb.mem_byte(d2.addr + k);
    tb.score.expect(same, "descriptor beats carry the descriptor", tb.cycle);
  }
  tb.score.expect(desc_ok, "descriptor beats seen", tb.cycle);

  tb.fill_opm(1, 500, 64);
  WrCmd w;
  w.addr = base + 0x2000;
  w.bytes = 512;
  w.bank = 1;
  w.word = 500;
  w.expect = kDerrBus;
  w.tag = tag();
  tb.b_err[base + 0x2000 + 256] = kSlverr;
  tb.expect_write(w);
  WrCmd rec;
  rec.record = true;
  rec.addr = base + 0x3000;
  for (int k = 0; k < 16; k++) rec.rec[k] = static_cast<uint8_t>(rng());
  rec.expect = kDerrBus;
  rec.tag = tag();
  tb.b_err[base + 0x3000] = kDecerr;
  tb.expect_write(rec);
  WrCmd rec2 = rec;
  rec2.addr = base + 0x3010;
  rec2.expect = kDerrOk;
  rec2.gate = 0;
  rec2.gate_n = 0;  // records ignore the gate
  rec2.tag = tag();
  tb.expect_write(rec2);
  tb.run_until_done();
  tb.check_memories("bus errors");
  tb.r_err.clear();
  tb.b_err.clear();
}

// closed gate, kept strobes, illegal pair and an integrity mismatch
void test_gate(Tb& tb) {
  std::printf("release gate and integrity\n");
  tb.reset();
  open_windows(tb);
  uint64_t base = tb.win_base[3];
  tb.fill_opm(0, 1000, 64);
  tb.fill_opm(1, 1000, 64);
  for (uint64_t a = base; a < base + 0x4000; a++) tb.poke(a, static_cast<uint8_t>(rng()));
  long faults0 = tb.fault_pulses;
  WrCmd w;
  w.ring = 3;
  w.bank = 0;
  w.word = 1000;
  w.bytes = 200;
  w.addr = base;
  w.gate = kGateShut;
  w.gate_n = kGateOpen;
  w.tag = tag();
  tb.expect_write(w);
  w.addr = base + 0x400;
  w.keep = true;
  w.tag = tag();
  tb.expect_write(w);
  w.addr = base + 0x800;
  w.keep = false;
  w.gate = kGateOpen;
  w.gate_n = kGateOpen;  // illegal pair
  w.tag = tag();
  tb.expect_write(w);
  w.addr = base + 0xc00;
  w.gate = 0x97;
  w.gate_n = 0x68;  // complement, but not a code
  w.keep = true;
  w.tag = tag();
  tb.expect_write(w);
  w.addr = base + 0x1000;
  w.gate = kGateOpen;
  w.gate_n = kGateShut;
  w.keep = false;
  w.le = true;
  w.bytes = 66;
  w.tag = tag();
  tb.expect_write(w);
  tb.run_until_done();
  tb.score.expect(tb.fault_pulses == faults0 + 2, "illegal gate pairs pulse fault_gate once each", tb.cycle);
  tb.check_memories("gate");

  // integrity: word 1020 of bank 1 comes back with a flipped bit
  tb.corrupt[{1, 1020}] = {3};
  WrCmd bad;
  bad.ring = 3;
  bad.bank = 1;
  bad.word = 1000;
  bad.bytes = 256;  // 32 words, the flipped one is word 20 from the bottom
  bad.addr = base + 0x2000;
  bad.expect = kDerrIntegrity;
  bad.tag = tag();
  tb.expect_write(bad);
  WrCmd after = bad;
  after.bank = 0;
  after.addr = base + 0x2400;
  after.expect = kDerrOk;
  after.tag = tag();
  tb.expect_write(after);
  tb.run_until_done();
  // big-endian: beats run from the top word down, so bytes ahead of word 20 are intact and the rest zero
  std::vector<uint64_t> words(32);
  for (int k = 0; k < 32; k++) words[k] = tb.opm[1][1000 + k];
  auto bytes = words_to_field(words, 256, false);
  int first_bad_beat = (256 - 8 * 21) / 16;
  bool ok = true;
  for (int i = 0; i < 256; i++) {
    uint8_t want = i < 16 * first_bad_beat ? bytes[i] : 0;
    if (tb.mem_byte(bad.addr + i) != want) ok = false;
  }
  tb.score.expect(ok, "integrity: beats before the bad word intact, the rest zero", tb.cycle);
  tb.check_memories("integrity");

  // the same word in a kept command: from its beat on the beats go out with no strobes
  std::vector<uint8_t> before(256);
  WrCmd kept = bad;
  kept.addr = base + 0x2800;
  kept.keep = true;
  kept.gate = kGateOpen;
  kept.gate_n = kGateShut;
  kept.tag = tag();
  for (int i = 0; i < 256; i++) before[i] = tb.mem_byte(kept.addr + i);
  tb.expect_write(kept);
  tb.run_until_done();
  ok = true;
  for (int i = 0; i < 256; i++) {
    uint8_t want = i < 16 * first_bad_beat ? bytes[i] : before[i];
    if (tb.mem_byte(kept.addr + i) != want) ok = false;
  }
  tb.score.expect(ok, "integrity, kept: beats before the bad word intact, memory kept from it on", tb.cycle);
  tb.check_memories("integrity, kept");
  tb.corrupt.clear();
}

// a kind pair that is not complementary writes the field's beats behind a closed gate
void test_kind_pair(Tb& tb) {
  std::printf("kind pair\n");
  tb.reset();
  open_windows(tb);
  uint64_t base = tb.win_base[2];
  tb.fill_opm(0, 600, 64);
  for (uint64_t a = base; a < base + 0x2000; a++) tb.poke(a, static_cast<uint8_t>(rng()));
  long faults0 = tb.fault_pulses;
  WrCmd w;
  w.ring = 2;
  w.kind_bad = true;
  w.kind_value = true;
  w.bank = 0;
  w.word = 600;
  w.bytes = 100;
  w.addr = base;
  w.tag = tag();
  tb.expect_write(w);
  w.kind_value = false;
  w.keep = true;
  w.addr = base + 0x400;
  w.tag = tag();
  tb.expect_write(w);
  w.kind_value = true;
  w.keep = false;
  w.bytes = 16;
  for (int k = 0; k < 16; k++) w.rec[k] = static_cast<uint8_t>(rng());
  w.addr = base + 0x800;
  w.tag = tag();
  tb.expect_write(w);
  // good commands on either side still pass
  WrCmd rec;
  rec.ring = 2;
  rec.record = true;
  for (int k = 0; k < 16; k++) rec.rec[k] = static_cast<uint8_t>(rng());
  rec.gate = kGateShut;
  rec.gate_n = kGateOpen;
  rec.addr = base + 0xc00;
  rec.tag = tag();
  tb.expect_write(rec);
  WrCmd f;
  f.ring = 2;
  f.bank = 0;
  f.word = 600;
  f.bytes = 100;
  f.addr = base + 0x1000;
  f.tag = tag();
  tb.expect_write(f);
  tb.run_until_done();
  tb.score.expect(tb.fault_pulses == faults0 + 3, "each bad kind pair pulses fault_gate once", tb.cycle);
  tb.check_memories("kind pair");
}

// a keep pair that is not complementary keeps memory behind a closed gate and is a gate fault,
// whichever rail is wrong; an open gate still writes the field
void test_keep_pair(Tb& tb) {
  std::printf("keep pair\n");
  tb.reset();
  open_windows(tb);
  uint64_t base = tb.win_base[2];
  tb.fill_opm(0, 600, 64);
  for (uint64_t a = base; a < base + 0x2000; a++) tb.poke(a, static_cast<uint8_t>(rng()));
  long faults0 = tb.fault_pulses;
  const struct {
    bool value;
    uint8_t gate;
    uint8_t gate_n;
  } cases[] = {{false, kGateShut, kGateOpen}, {true, kGateShut, kGateOpen}, {false, kGateOpen, kGateShut}};
  uint64_t addr = base;
  for (const auto& c : cases) {
    WrCmd w;
    w.ring = 2;
    w.keep_bad = true;
    w.keep_value = c.value;
    w.gate = c.gate;
    w.gate_n = c.gate_n;
    w.bank = 0;
    w.word = 600;
    w.bytes = 100;
    w.addr = addr;
    w.tag = tag();
    tb.expect_write(w);
    addr += 0x400;
  }
  WrCmd f;
  f.ring = 2;
  f.bank = 0;
  f.word = 600;
  f.bytes = 100;
  f.gate = kGateShut;
  f.gate_n = kGateOpen;
  f.addr = addr;
  f.tag = tag();
  tb.expect_write(f);
  tb.run_until_done();
  tb.score.expect(tb.fault_pulses == faults0 + 3, "each bad keep pair pulses fault_gate once", tb.cycle);
  tb.check_memories("keep pair");
}

// words that change after correction fail the command in the last register
void test_integrity_last(Tb& tb) {
  std::printf("integrity in the last register\n");
  tb.reset();
  open_windows(tb);
  uint64_t base = tb.win_base[0];
  tb.fill_opm(0, 1200, 160);
  for (uint64_t a = base; a < base + 0x4000; a++) tb.poke(a, static_cast<uint8_t>(rng()));
  struct Case {
    int word;
    int bytes;
    std::vector<int> bits;
    const char* what;
  };
  const Case cases[] = {{9, 256, {3, 40}, "double error"},
                        {14, 256, {66}, "check bit"},
                        {0, 64, {7}, "first word"},
                        {31, 256, {63, 71}, "last word"}};
  int n = 0;
  for (const Case& c : cases) {
    int first = 1200 + 40 * n;
    tb.corrupt[{0, first + c.word}] = c.bits;
    WrCmd bad;
    bad.bank = 0;
    bad.word = first;
    bad.bytes = c.bytes;
    bad.le = true;
    bad.addr = base + 0x800 * n;
    bad.expect = kDerrIntegrity;
    bad.tag = tag();
    tb.expect_write(bad);
    WrCmd good = bad;
    good.word = 1200 + 40 * n + 200;
    tb.fill_opm(0, good.word, 32);
    good.addr = base + 0x800 * n + 0x400;
    good.expect = kDerrOk;
    good.tag = tag();
    tb.expect_write(good);
    tb.run_until_done();
    // the bad word's beat and every later one are zero, beats two or more ahead are intact
    std::vector<uint64_t> words((c.bytes + 7) / 8);
    for (size_t k = 0; k < words.size(); k++) words[k] = tb.opm[0][first + k];
    auto bytes = words_to_field(words, c.bytes, true);
    int bad_beat = c.word / 2;
    bool ok = true;
    for (int i = 0; i < c.bytes; i++) {
      int beat = i / 16;
      uint8_t seen = tb.mem_byte(bad.addr + i);
      if (beat >= bad_beat && seen != 0) ok = false;
      if (beat < bad_beat - 1 && seen != bytes[i]) ok = false;
    }
    char what[96];
    std::snprintf(what, sizeof what, "integrity, %s: zeros from the bad word's beat", c.what);
    tb.score.expect(ok, what, tb.cycle);
    tb.check_memories(c.what);
    tb.corrupt.clear();
    n++;
  }
}

// a word of another place fails the command in the last register: the word two
// places back (a repeated beat), the next word, the same word of the other bank,
// a word several address bits away, and a command whose bank complement names
// the other bank
void test_place_last(Tb& tb) {
  std::printf("words from another place in the last register\n");
  tb.reset();
  open_windows(tb);
  uint64_t base = tb.win_base[0];
  tb.fill_opm(0, 1200, 400);
  tb.fill_opm(1, 1200, 400);
  for (uint64_t a = base; a < base + 0x4000; a++) tb.poke(a, static_cast<uint8_t>(rng()));
  struct Case {
    int index;
    int bank_from;
    int delta;
    int bits;
    bool le;
    bool bank_n_bad;
    const char* what;
  };
  const Case cases[] = {{9, 0, -2, 0, true, false, "repeated word"},
                        {12, 0, 1, 0, false, false, "next word, big-endian"},
                        {5, 1, 0, 0, true, false, "other bank"},
                        {20, 0, 0, 0x140, true, false, "two address bits"},
                        {0, 0, 0, 0, true, true, "bank complement"}};
  int n = 0;
  for (const Case& c : cases) {
    int first = 1200 + 40 * n;
    const int bytes = 256;
    int words = bytes / 8;
    int addr = c.le ? first + c.index : first + words - 1 - c.index;
    if (!c.bank_n_bad) tb.misplace[{0, addr}] = {c.bank_from, (addr + c.delta) ^ c.bits};
    WrCmd bad;
    bad.bank = 0;
    bad.word = first;
    bad.bytes = bytes;
    bad.le = c.le;
    bad.bank_n_bad = c.bank_n_bad;
    bad.addr = base + 0x800 * n;
    bad.expect = kDerrIntegrity;
    bad.tag = tag();
    tb.expect_write(bad);
    WrCmd good = bad;
    good.word = first + 200;
    tb.fill_opm(0, good.word, 8);
    good.bytes = 64;
    good.bank_n_bad = false;
    good.addr = base + 0x800 * n + 0x400;
    good.expect = kDerrOk;
    good.tag = tag();
    tb.expect_write(good);
    tb.run_until_done();
    // zeros from the misplaced word's beat on, beats two or more ahead intact
    std::vector<uint64_t> field(words);
    for (int k = 0; k < words; k++) field[k] = tb.opm[0][first + k];
    auto expect = words_to_field(field, bytes, c.le);
    int bad_beat = c.index / 2;
    bool ok = true;
    for (int i = 0; i < bytes; i++) {
      int beat = i / 16;
      uint8_t seen = tb.mem_byte(bad.addr + i);
      if (beat >= bad_beat && seen != 0) ok = false;
      if (beat < bad_beat - 1 && seen != expect[i]) ok = false;
    }
    char what[96];
    std::snprintf(what, sizeof what, "place, %s: zeros from the misplaced word's beat", c.what);
    tb.score.expect(ok, what, tb.cycle);
    tb.check_memories(c.what);
    tb.misplace.clear();
    n++;
  }
}

// eight reads outstanding, and fill and drain at once
void test_concurrency(Tb& tb) {
  std::printf("outstanding reads, fill and drain together\n");
  tb.reset();
  open_windows(tb);
  tb.latency = 40;
  tb.max_rd_out = 0;
  tb.max_wr_out = 0;
  uint64_t base = tb.win_base[1];
  for (uint64_t a = base; a < base + 0x3000; a++) tb.poke(a, static_cast<uint8_t>(rng()));
  tb.fill_opm(1, 0, 1024);
  for (int i = 0; i < 12; i++) {
    RdCmd r;
    r.ring = 1;
    r.addr = base + 0x400 * i;
    r.bytes = (i % 3 == 0) ? 512 : 66;
    r.le = i & 1;
    r.bank = 0;
    r.word = 70 * i;
    r.tag = tag();
    tb.expect_read(r);
    WrCmd w;
    w.ring = 1;
    w.addr = base + 0x10000 + 0x400 * i;
    w.bytes = (i % 2 == 0) ? 512 : 48;
    w.le = i & 2;
    w.bank = 1;
    w.word = 80 * i;
    w.tag = tag();
    tb.expect_write(w);
  }
  long reads0 = tb.opm_reads, writes0 = tb.opm_writes;
  tb.run_until_done();
  tb.score.expect(tb.max_rd_out == kMaxOutstanding, "eight reads outstanding reached", tb.cycle);
  tb.score.expect(tb.max_wr_out <= kMaxOutstanding, "write limit kept", tb.cycle);
  tb.score.expect(tb.opm_reads > reads0 && tb.opm_writes > writes0, "fill and drain both ran", tb.cycle);
  std::printf("  most reads outstanding %d, writes %d\n", tb.max_rd_out, tb.max_wr_out);
  tb.check_memories("concurrency");
  tb.latency = 4;
}

// flush with bursts in flight: every burst completes, nothing strobed after it, then idle
void test_flush(Tb& tb, bool by_mismatch) {
  std::printf(by_mismatch ? "flush on the abort register's mismatch\n" : "flush\n");
  tb.reset();
  open_windows(tb);
  tb.latency = 20;
  tb.p_wready = 0.3;
  uint64_t base = tb.win_base[0];
  tb.fill_opm(0, 0, 512);
  for (int i = 0; i < 6; i++) {
    RdCmd r;
    r.addr = base + 0x400 * i;
    r.bytes = 512;
    r.bank = 1;
    r.word = 64 * i;
    r.loose = true;
    r.tag = tag();
    tb.rd_todo.push_back(r);
    WrCmd w;
    w.addr = base + 0x8000 + 0x400 * i;
    w.bytes = 512;
    w.word = 64 * i;
    w.tag = tag();
    tb.wr_todo.push_back(w);
    for (int k = 0; k < 512; k++) tb.loose_bytes.insert(w.addr + k);
    for (int k = 0; k < 64; k++) tb.loose_words.insert({1, 64 * i + k});
  }
  // wait for reads in flight and write bursts whose data is still to come
  while (tb.ar_q.size() < 3 || tb.aw_q.size() < 3 || tb.w_beats < 20) tb.step();
  long w_left = 0;
  for (const Burst& b : tb.aw_q) w_left += b.len + 1 - b.beat;
  std::printf("  at the flush: %zu read bursts and %zu write bursts (%ld beats) outstanding\n", tb.ar_q.size(),
              tb.aw_q.size(), w_left);
  tb.flush = true;
  tb.flush_by_mismatch = by_mismatch;
  tb.flush_cycle = tb.cycle;
  long ar_at = tb.ar_bursts, aw_at = tb.aw_bursts;
  long start = tb.cycle;
  while (!(tb.dut->idle && tb.rd_todo.empty() && tb.wr_todo.empty() && tb.rd_wait.empty() && tb.wr_wait.empty())) {
    tb.step();
    if (tb.cycle - start > 20000) break;
  }
  tb.score.expect(tb.dut->idle, "idle after the flush", tb.cycle);
  tb.score.expect(tb.ar_q.empty() && tb.aw_q.empty() && tb.b_q.empty(), "every burst completed", tb.cycle);
  tb.score.expect(tb.w_strobed_after_flush == 0, "no write strobe after the flush", tb.cycle);
  tb.score.expect(tb.ar_bursts - ar_at <= 1 && tb.aw_bursts - aw_at <= 1,
                  "at most the presented address completes after the flush", tb.cycle);
  std::printf("  flush at %ld, idle at %ld, %ld read and %ld write bursts issued\n", start, tb.cycle, tb.ar_bursts,
              tb.aw_bursts);
  tb.flush = false;
  tb.flush_by_mismatch = false;
  for (int i = 0; i < 4; i++) tb.step();
  tb.flush_cycle = -1;
  tb.p_wready = 1.0;
  tb.latency = 4;
  // the engine runs again after the flush
  RdCmd r;
  r.addr = base + 0x4000;
  r.bytes = 64;
  r.word = 1500;
  r.tag = tag();
  for (int k = 0; k < 64; k++) tb.poke(r.addr + k, static_cast<uint8_t>(rng()));
  tb.expect_read(r);
  tb.run_until_done();
  tb.check_memories("flush");
}

// records against a flush in each cycle from their command on, the first beat held unaccepted
// for a while so that later flushes find it presented: the response reports the flush exactly
// when the beat went out without strobes
void test_flush_records(Tb& tb) {
  std::printf("flush against records\n");
  long written = 0, stopped = 0, presented = 0;
  for (int at = 0; at < 24; at++) {
    tb.reset();
    open_windows(tb);
    tb.latency = 4;
    uint64_t base = tb.win_base[0];
    std::vector<uint64_t> addrs;
    for (int i = 0; i < 2; i++) {
      WrCmd w;
      w.record = true;
      w.addr = base + 0x9000 + 0x40 * i;
      for (int k = 0; k < 16; k++) w.rec[k] = static_cast<uint8_t>(rng());
      w.tag = tag();
      for (int k = 0; k < 16; k++) tb.loose_bytes.insert(w.addr + k);
      addrs.push_back(w.addr);
      tb.wr_todo.push_back(w);
    }
    long marks0 = tb.flush_marks;
    long start = tb.cycle;
    auto ready = [&] { tb.p_wready = tb.cycle - start < 12 ? 0.0 : 1.0; };
    while (tb.cycle < start + at) {
      ready();
      tb.step();
    }
    if (tb.dut->m_axi_wvalid) presented++;
    // the write address delay is checked only for commands that no flush meets
    tb.wr_quiet_take = false;
    tb.flush = true;
    tb.flush_cycle = tb.cycle;
    while (!(tb.dut->idle && tb.wr_todo.empty() && tb.wr_wait.empty())) {
      ready();
      tb.step();
      if (tb.cycle - start > 2000) break;
    }
    tb.score.expect(tb.dut->idle && tb.wr_wait.empty(), "records answered after the flush", tb.cycle);
    long sent = 0;
    for (uint64_t a : addrs) sent += tb.strobed_bursts.count(a);
    written += sent;
    stopped += tb.flush_marks - marks0;
    tb.score.expect(sent + tb.flush_marks - marks0 == 2, "each record written or reported flushed", tb.cycle);
    tb.flush = false;
    for (int i = 0; i < 4; i++) tb.step();
    tb.flush_cycle = -1;
  }
  tb.p_wready = 1.0;
  std::printf("  %ld records written, %ld reported flushed, %ld flushes with a beat presented\n", written, stopped,
              presented);
  tb.score.expect(written > 0 && stopped > 0 && presented > 0,
                  "flushes met written, stopped and presented records", tb.cycle);
  tb.check_memories("flush against records");
}

// an alarm's zeroize: held as the fault monitor holds it, outstanding bursts
// complete without data or strobes, the buffers clear (checked by the bound
// checker) and the engine shows idle
void test_zeroize(Tb& tb, bool presented) {
  std::printf("zeroize%s\n", presented ? " with a beat presented" : "");
  tb.reset();
  open_windows(tb);
  tb.latency = 20;
  tb.p_wready = presented ? 0.05 : 0.5;
  uint64_t base = tb.win_base[1];
  tb.fill_opm(0, 0, 512);
  for (int i = 0; i < 6; i++) {
    RdCmd r;
    r.ring = 1;
    r.addr = base + 0x400 * i;
    r.bytes = 512;
    r.bank = 1;
    r.word = 64 * i;
    r.loose = true;
    r.tag = tag();
    for (int k = 0; k < 512; k++) tb.poke(r.addr + k, static_cast<uint8_t>(rng()));
    tb.rd_todo.push_back(r);
    WrCmd w;
    w.ring = 1;
    w.addr = base + 0x8000 + 0x400 * i;
    w.bytes = 512;
    w.word = 64 * i;
    w.tag = tag();
    tb.wr_todo.push_back(w);
    for (int k = 0; k < 512; k++) tb.loose_bytes.insert(w.addr + k);
    for (int k = 0; k < 64; k++) tb.loose_words.insert({1, 64 * i + k});
  }
  while (tb.ar_q.size() < 3 || tb.aw_q.size() < 2 || tb.w_beats < 6 || tb.r_beats < 10 ||
         (presented && !(tb.dut->m_axi_wvalid && !tb.prev_wready)))
    tb.step();
  bool beat_waiting = tb.dut->m_axi_wvalid;
  long busy0 = tb.zeroize_busy_cycles;
  tb.zeroize = true;
  tb.flush_cycle = tb.cycle;
  long start = tb.cycle;
  long held = 0;
  // The slave holds a presented beat through the first cycle of the zeroize, so the beat is
  // still waiting when it arrives. Held two cycles, then until the buffers report clear.
  if (presented) tb.p_wready = 0.0;
  while (held < 2 || tb.dut->zeroize_busy) {
    tb.step();
    if (presented) tb.p_wready = 0.05;
    held++;
    if (held > 5000) break;
  }
  tb.zeroize = false;
  while (!(tb.dut->idle && tb.rd_todo.empty() && tb.wr_todo.empty() && tb.rd_wait.empty() && tb.wr_wait.empty())) {
    tb.step();
    if (tb.cycle - start > 20000) break;
  }
  std::printf("  zeroize held %ld cycles, busy %ld cycles, beat presented at the start %d, idle after %ld\n", held,
              tb.zeroize_busy_cycles - busy0, beat_waiting, tb.cycle - start);
  tb.score.expect(tb.dut->idle, "idle after the zeroize", tb.cycle);
  tb.score.expect(tb.ar_q.empty() && tb.aw_q.empty() && tb.b_q.empty(), "every burst completed", tb.cycle);
  tb.score.expect(tb.w_strobed_after_flush == 0, "no write strobe after the zeroize", tb.cycle);
  tb.score.expect(!presented || tb.zeroize_busy_cycles > busy0, "a presented beat holds zeroize_busy", tb.cycle);
  tb.score.expect(beat_waiting || held == 2, "no beat presented: the buffers clear in one cycle", tb.cycle);
  tb.flush_cycle = -1;
  tb.p_wready = 1.0;
  tb.latency = 4;
  // the engine runs again
  RdCmd r;
  r.ring = 1;
  r.addr = base + 0x6000;
  r.bytes = 96;
  r.word = 1700;
  r.tag = tag();
  for (int k = 0; k < 96; k++) tb.poke(r.addr + k, static_cast<uint8_t>(rng()));
  tb.expect_read(r);
  tb.fill_opm(0, 1800, 12);
  WrCmd w;
  w.ring = 1;
  w.addr = base + 0x7000;
  w.bytes = 96;
  w.word = 1800;
  w.tag = tag();
  tb.expect_write(w);
  tb.run_until_done();
  tb.check_memories("zeroize");
}

// reset in mid-traffic, the slave resets with it, and a command arrives in the first cycle after
void test_reset(Tb& tb) {
  std::printf("reset in mid-traffic\n");
  tb.reset();
  open_windows(tb);
  tb.latency = 12;
  uint64_t base = tb.win_base[2];
  tb.fill_opm(0, 0, 512);
  for (int i = 0; i < 4; i++) {
    RdCmd r;
    r.ring = 2;
    r.addr = base + 0x400 * i;
    r.bytes = 512;
    r.bank = 1;
    r.word = 64 * i;
    r.tag = tag();
    tb.rd_todo.push_back(r);
    WrCmd w;
    w.ring = 2;
    w.addr = base + 0x8000 + 0x400 * i;
    w.bytes = 512;
    w.word = 64 * i;
    w.tag = tag();
    tb.wr_todo.push_back(w);
    for (int k = 0; k < 512; k++) tb.loose_bytes.insert(w.addr + k);
    for (int k = 0; k < 64; k++) tb.loose_words.insert({1, 64 * i + k});
  }
  while (tb.r_beats < 10 || tb.w_beats < 10) tb.step();
  tb.reset(3);
  tb.check_memories("reset traffic");
  // first cycle after reset
  uint64_t src = base + 0x6000;
  for (int k = 0; k < 66; k++) tb.poke(src + k, static_cast<uint8_t>(rng()));
  RdCmd r;
  r.ring = 2;
  r.addr = src;
  r.bytes = 66;
  r.bank = 0;
  r.word = 1800;
  r.tag = tag();
  tb.expect_read(r);
  tb.fill_opm(1, 1900, 9);
  WrCmd w;
  w.ring = 2;
  w.addr = base + 0x7000;
  w.bytes = 66;
  w.bank = 1;
  w.word = 1900;
  w.tag = tag();
  tb.expect_write(w);
  tb.step();
  tb.score.expect(tb.rd_wait.size() == 1 && tb.wr_wait.size() == 1, "commands taken in the first cycle after reset",
                  tb.cycle);
  tb.run_until_done();
  tb.check_memories("after reset");
  tb.latency = 4;
}

}  // namespace

int main(int argc, char** argv) {
  Tb tb(argc, argv);
  test_fields(tb, false);
  test_fields(tb, true);
  test_curve_fields(tb, false);
  test_curve_fields(tb, true);
  test_windows(tb);
  test_window_pages(tb);
  test_bus_errors(tb);
  test_gate(tb);
  test_kind_pair(tb);
  test_keep_pair(tb);
  test_integrity_last(tb);
  test_place_last(tb);
  test_concurrency(tb);
  test_flush(tb, false);
  test_flush(tb, true);
  test_flush_records(tb);
  test_zeroize(tb, false);
  test_zeroize(tb, true);
  test_reset(tb);
  std::printf("  write address delay checked %ld times, %ld read and %ld write bursts, %ld cycles\n",
              tb.aw_delay_checks, tb.ar_bursts, tb.aw_bursts, tb.cycle);
  tb.score.expect(tb.aw_delay_checks > 0, "write address delay was exercised", tb.cycle);
  tb.score.expect(tb.state_faults == 0, "no state fault in normal operation", tb.cycle);
  tb.score.expect(tb.counter_faults == 0, "no counter fault in normal operation", tb.cycle);
  tb.score.report();
  tb.dut->final();
  if (tb.score.errors != 0) {
    std::printf("FAIL test-dma\n");
    return 1;
  }
  std::printf("PASS test-dma\n");
  return 0;
}
