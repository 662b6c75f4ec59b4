#include <deque>
#include <memory>
#include <vector>

#include "Vtb_common.h"
#include "tb_util.h"

namespace {

std::mt19937_64 rng(0x5eed0001);

bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; }
int pick(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }

Word72 random72(int width) {
  Word72 w;
  w.lo = rng();
  w.hi = static_cast<uint8_t>(rng());
  return mask72(w, width);
}

struct RamAgent {
  Score score;
  int width;
  int depth;
  CData* en;
  CData* we;
  SData* addr;
  VlWide<3>* wdata;
  VlWide<3>* rdata;
  CData* valid;
  std::vector<Word72> shadow;
  std::vector<bool> known;
  bool pending_read = false;
  int pending_addr = 0;
  long reads_checked = 0;

  RamAgent(const char* name, int w, int d, CData* e, CData* wr, SData* a, VlWide<3>* wd,
           VlWide<3>* rd, CData* v)
      : score(name), width(w), depth(d), en(e), we(wr), addr(a), wdata(wd), rdata(rd), valid(v),
        shadow(d), known(d, false) {}

  void check(long cycle) {
    score.expect(*valid == (pending_read ? 1 : 0), "valid follows a read by one cycle", cycle);
    if (pending_read && known[pending_addr]) {
      score.expect(get72(*rdata) == shadow[pending_addr], "read data", cycle);
      reads_checked++;
    }
  }

  // reads and writes cluster in a moving window so that reads hit written words
  void drive(bool in_reset, bool force_read, long cycle) {
    pending_read = false;
    if (in_reset) {
      *en = 0;
      *we = static_cast<CData>(rng() & 1);
      return;
    }
    int window = std::min(depth, 64);
    int base = static_cast<int>((cycle / 4096) * 97 % depth);
    int a = (base + static_cast<int>(rng() % window)) % depth;
    if (chance(0.05)) a = static_cast<int>(rng() % depth);
    bool e = force_read || chance(0.7);
    bool w = !force_read && chance(0.45);
    Word72 d = random72(width);
    *en = e;
    *we = w;
    *addr = static_cast<SData>(a);
    put72(*wdata, d);
    if (e && w) {
      shadow[a] = d;
      known[a] = true;
    }
    if (e && !w) {
      pending_read = true;
      pending_addr = a;
    }
  }
};

struct FifoAgent {
  Score score;
  int width;
  int depth;
  bool flops;
  CData* flush;
  CData* zeroize;
  CData* zeroize_busy;
  CData* s_valid;
  CData* s_ready;
  VlWide<3>* s_data;
  CData* m_valid;
  CData* m_ready;
  VlWide<3>* m_data;
  SData* count;
  std::deque<Word72> board;
  bool source_valid = false;
  Word72 source_data;
  double p_in = 0.5;
  double p_out = 0.5;
  long pushes = 0;
  long pops = 0;
  long full_seen = 0;
  bool flush_now = false;
  int zeroize_left = 0;
  double p_zeroize = 0.0003;
  long zeroizes = 0;
  long zero_words_seen = 0;

  FifoAgent(const char* name, int w, int d, CData* f, CData* z, CData* zb, CData* sv, CData* sr,
            VlWide<3>* sd, CData* mv, CData* mr, VlWide<3>* md, SData* c)
      : score(name), width(w), depth(d), flops(w * d <= 4096), flush(f), zeroize(z), zeroize_busy(zb),
        s_valid(sv), s_ready(sr), s_data(sd), m_valid(mv), m_ready(mr), m_data(md), count(c) {
    if (!flops) p_zeroize = 0.00004;
  }

  void drive(bool in_reset, bool force_push) {
    if (in_reset) {
      source_valid = false;
      *s_valid = static_cast<CData>(rng() & 1);
      *m_ready = static_cast<CData>(rng() & 1);
      *flush = 0;
      *zeroize = 0;
      zeroize_left = 0;
      put72(*s_data, random72(width));
      return;
    }
    if (!source_valid && (force_push || chance(p_in))) {
      source_valid = true;
      source_data = random72(width);
    }
    *s_valid = source_valid;
    put72(*s_data, source_data);
    *m_ready = chance(p_out);
    flush_now = chance(0.0005);
    *flush = flush_now;
    // zeroize is held for one to three cycles, as the fault monitor may hold it
    if (zeroize_left == 0 && chance(p_zeroize)) {
      zeroize_left = pick(1, 3);
      zeroizes++;
    }
    *zeroize = zeroize_left > 0;
    if (zeroize_left > 0) zeroize_left--;
  }

  // called with the inputs applied and before the clock edge
  void observe(bool in_reset, long cycle) {
    if (in_reset) {
      board.clear();
      return;
    }
    score.expect(*count == board.size(), "count equals the words held", cycle);
    if (flops) {
      score.expect(*m_valid == !board.empty(), "valid exactly while words are held", cycle);
    } else {
      score.expect(!*m_valid || !board.empty(), "no valid while empty", cycle);
    }
    score.expect(*s_ready == (board.size() < static_cast<size_t>(depth)) || !flops,
                 "ready exactly while not full", cycle);
    score.expect(!*s_ready || board.size() < static_cast<size_t>(depth), "no ready while full",
                 cycle);
    if (board.size() == static_cast<size_t>(depth)) full_seen++;
    bool push = *s_valid && *s_ready;
    bool pop = *m_valid && *m_ready;
    if (*m_valid && !board.empty()) {
      score.expect(get72(*m_data) == board.front(), "data order", cycle);
      if (pop && board.front() == Word72()) zero_words_seen++;
    }
    if (!flops && *zeroize_busy) score.expect(!*s_ready && !*m_valid, "no transfer while wiping", cycle);
    if (flops) score.expect(!*zeroize_busy, "flop fifo never busy", cycle);
    if (flush_now) {
      board.clear();
      return;
    }
    if (pop && !board.empty()) {
      board.pop_front();
      pops++;
    }
    if (push) {
      board.push_back(source_data);
      source_valid = false;
      pushes++;
    }
    // a flop fifo keeps its words as zeros, a ram fifo empties itself
    if (*zeroize) {
      if (flops) {
        for (Word72& w : board) w = Word72();
      } else {
        board.clear();
      }
    }
  }
};

void secded_tests(Vtb_common* top, Score& score) {
  std::vector<uint64_t> samples = {0, ~0ULL, 0x5555555555555555ULL, 0xaaaaaaaaaaaaaaaaULL};
  for (int i = 0; i < 64; i++) samples.push_back(1ULL << i);
  for (int i = 0; i < 2000; i++) samples.push_back(rng());

  // encoder against the model, zero data gives zero check bits
  for (uint64_t d : samples) {
    top->enc_data = d;
    top->eval();
    score.expect(get72(top->enc_code) == secded_encode(d), "encoder", 0);
  }
  top->enc_data = 0;
  top->eval();
  score.expect(get72(top->enc_code) == Word72(), "zero data encodes to zero", 0);

  auto decode = [&](const Word72& w) {
    put72(top->dec_code, w);
    top->eval();
  };

  // clean words
  for (uint64_t d : samples) {
    decode(secded_encode(d));
    score.expect(top->dec_data == d && !top->dec_single && !top->dec_double, "clean word", 0);
  }

  // every single-bit error
  long singles = 0;
  for (size_t s = 0; s < samples.size(); s += (s < 68 ? 1 : 7)) {
    Word72 good = secded_encode(samples[s]);
    for (int b = 0; b < 72; b++) {
      decode(flip72(good, b));
      score.expect(top->dec_data == samples[s], "single error corrected data", 0);
      score.expect(get72(top->dec_code_fixed) == good, "single error corrected codeword", 0);
      score.expect(top->dec_single && !top->dec_double, "single error flags", 0);
      singles++;
    }
  }

  // every double-bit pair on a set of words
  long doubles = 0;
  for (int s = 0; s < 12; s++) {
    uint64_t d = s < 4 ? samples[s] : rng();
    Word72 good = secded_encode(d);
    for (int b0 = 0; b0 < 72; b0++) {
      for (int b1 = b0 + 1; b1 < 72; b1++) {
        Word72 bad = flip72(flip72(good, b0), b1);
        decode(bad);
        score.expect(top->dec_double && !top->dec_single, "double error flags", 0);
        score.expect(get72(top->dec_code_fixed) == bad, "double error passes the word", 0);
        doubles++;
      }
    }
  }
  std::printf("secded: %zu encodes, %ld single-bit and %ld double-bit cases\n", samples.size(),
              singles, doubles);
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vtb_common>(context.get());

  Score secded("secded");
  secded_tests(top.get(), secded);

  std::vector<std::unique_ptr<RamAgent>> rams;
  rams.emplace_back(new RamAgent("ram 16x64", 16, 64, &top->ram_flop_en, &top->ram_flop_we,
                                 &top->ram_flop_addr, &top->ram_flop_wdata, &top->ram_flop_rdata,
                                 &top->ram_flop_valid));
  rams.emplace_back(new RamAgent("ram 72x2048", 72, 2048, &top->ram_macro_en, &top->ram_macro_we,
                                 &top->ram_macro_addr, &top->ram_macro_wdata,
                                 &top->ram_macro_rdata, &top->ram_macro_valid));
  rams.emplace_back(new RamAgent("ram 72x4096", 72, 4096, &top->ram_deep_en, &top->ram_deep_we,
                                 &top->ram_deep_addr, &top->ram_deep_wdata, &top->ram_deep_rdata,
                                 &top->ram_deep_valid));

  std::vector<std::unique_ptr<FifoAgent>> fifos;
  fifos.emplace_back(new FifoAgent("fifo 16x8", 16, 8, &top->fifo_small_flush, &top->fifo_small_zeroize,
                                   &top->fifo_small_zeroize_busy,
                                   &top->fifo_small_s_valid, &top->fifo_small_s_ready,
                                   &top->fifo_small_s_data, &top->fifo_small_m_valid,
                                   &top->fifo_small_m_ready, &top->fifo_small_m_data,
                                   &top->fifo_small_count));
  fifos.emplace_back(new FifoAgent("fifo 8x5", 8, 5, &top->fifo_odd_flush, &top->fifo_odd_zeroize,
                                   &top->fifo_odd_zeroize_busy, &top->fifo_odd_s_valid,
                                   &top->fifo_odd_s_ready, &top->fifo_odd_s_data,
                                   &top->fifo_odd_m_valid, &top->fifo_odd_m_ready,
                                   &top->fifo_odd_m_data, &top->fifo_odd_count));
  fifos.emplace_back(new FifoAgent("fifo 72x2048", 72, 2048, &top->fifo_large_flush, &top->fifo_large_zeroize,
                                   &top->fifo_large_zeroize_busy,
                                   &top->fifo_large_s_valid, &top->fifo_large_s_ready,
                                   &top->fifo_large_s_data, &top->fifo_large_m_valid,
                                   &top->fifo_large_m_ready, &top->fifo_large_m_data,
                                   &top->fifo_large_count));

  // traffic phases, (input, output) probabilities
  const double phases[][2] = {{0.6, 0.6}, {1.0, 0.05}, {0.05, 1.0}, {1.0, 1.0},
                              {0.9, 0.3}, {0.3, 0.9},  {1.0, 1.0}, {0.5, 0.5}};
  const long phase_len = 6000;
  const long cycles = phase_len * 8 * 2;
  const long reset_at[] = {4, 31337, 52001, 77777};
  long streaming_cycles = 0;
  std::vector<long> streaming_pushes(fifos.size(), 0);

  // the voted fifo takes the inputs of the 8x5 fifo and must answer as it does
  Score voted("fifo 8x5 voted");
  long voted_pushes = 0;

  top->clk = 0;
  top->rst_n = 0;
  for (long cycle = 0; cycle < cycles && !context->gotFinish(); cycle++) {
    bool in_reset = cycle < 4;
    bool first_after_reset = false;
    for (long r : reset_at) {
      if (cycle >= r && cycle < r + 3 && r != 4) in_reset = true;
      if (cycle == r + 3 || (r == 4 && cycle == 4)) first_after_reset = true;
    }
    const double* phase = phases[(cycle / phase_len) % 8];
    bool streaming = phase[0] == 1.0 && phase[1] == 1.0;

    if (cycle > 0) {
      for (auto& r : rams) r->check(cycle);
    }

    top->rst_n = !in_reset;
    top->ram_zeroize = 0;
    for (auto& r : rams) r->drive(in_reset, first_after_reset, cycle);
    for (auto& f : fifos) {
      f->p_in = phase[0];
      f->p_out = phase[1];
      f->drive(in_reset, first_after_reset);
    }
    top->fifo_vote_flush = top->fifo_odd_flush;
    top->fifo_vote_zeroize = top->fifo_odd_zeroize;
    top->fifo_vote_s_valid = top->fifo_odd_s_valid;
    top->fifo_vote_m_ready = top->fifo_odd_m_ready;
    put72(top->fifo_vote_s_data, get72(top->fifo_odd_s_data));
    top->clk = 0;
    top->eval();
    if (!in_reset) {
      voted.expect(top->fifo_vote_s_ready == top->fifo_odd_s_ready && top->fifo_vote_m_valid == top->fifo_odd_m_valid &&
                   top->fifo_vote_count == top->fifo_odd_count &&
                   top->fifo_vote_zeroize_busy == top->fifo_odd_zeroize_busy,
                   "handshakes and count as the unvoted fifo", cycle);
      voted.expect(get72(top->fifo_vote_m_data) == get72(top->fifo_odd_m_data), "data as the unvoted fifo", cycle);
      voted.expect(!top->fifo_vote_fault, "no fault reported by the voted copies", cycle);
      voted_pushes += top->fifo_vote_s_valid && top->fifo_vote_s_ready;
    }
    if (first_after_reset) {
      for (auto& f : fifos)
        f->score.expect(*f->s_ready && *f->s_valid, "push accepted in the first cycle", cycle);
    }
    if (streaming && !in_reset) {
      streaming_cycles++;
      for (size_t i = 0; i < fifos.size(); i++)
        streaming_pushes[i] += *fifos[i]->s_valid && *fifos[i]->s_ready;
    }
    for (auto& f : fifos) f->observe(in_reset, cycle);
    top->clk = 1;
    top->eval();
  }
  // a zeroize clears the flop ram's read register
  Score ram_zero("ram zeroize");
  top->ram_flop_en = 1;
  top->ram_flop_we = 1;
  top->ram_flop_addr = 5;
  Word72 pattern;
  pattern.lo = 0xbeef;
  put72(top->ram_flop_wdata, pattern);
  top->clk = 0;
  top->eval();
  top->clk = 1;
  top->eval();
  top->ram_flop_we = 0;
  top->clk = 0;
  top->eval();
  top->clk = 1;
  top->eval();
  ram_zero.expect(get72(top->ram_flop_rdata) == pattern, "word read back before the zeroize", cycles);
  top->ram_flop_en = 0;
  top->ram_zeroize = 1;
  top->clk = 0;
  top->eval();
  top->clk = 1;
  top->eval();
  ram_zero.expect(get72(top->ram_flop_rdata) == Word72(), "read register cleared by zeroize", cycles);
  top->ram_zeroize = 0;
  top->final();

  long errors = secded.errors + ram_zero.errors + voted.errors;
  ram_zero.report();
  voted.report();
  std::printf("  %ld pushes compared\n", voted_pushes);
  if (voted_pushes < 1000) {
    std::printf("FAIL %s: too few pushes compared\n", voted.name);
    errors++;
  }
  secded.report();
  for (auto& r : rams) {
    r->score.report();
    std::printf("  %ld reads compared\n", r->reads_checked);
    errors += r->score.errors;
    if (r->reads_checked < 1000) {
      std::printf("FAIL %s: too few reads compared\n", r->score.name);
      errors++;
    }
  }
  for (size_t i = 0; i < fifos.size(); i++) {
    auto& f = fifos[i];
    f->score.report();
    std::printf("  %ld pushes, %ld pops, %ld cycles full, streaming %.3f words a cycle, %ld zeroizes, %ld zero words popped\n",
                f->pushes, f->pops, f->full_seen,
                static_cast<double>(streaming_pushes[i]) / streaming_cycles, f->zeroizes, f->zero_words_seen);
    if (f->zeroizes < 2 || (f->flops && f->zero_words_seen == 0)) {
      std::printf("FAIL %s: zeroize not exercised\n", f->score.name);
      errors++;
    }
    errors += f->score.errors;
    if (f->full_seen == 0) {
      std::printf("FAIL %s: never filled\n", f->score.name);
      errors++;
    }
  }
  if (context->gotError()) {
    std::printf("FAIL assertion failures reported\n");
    errors++;
  }
  std::printf("%s: %ld errors\n", errors ? "FAILED" : "PASSED", errors);
  return errors ? 1 : 0;
}
