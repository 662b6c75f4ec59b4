#ifndef MODARITH_HARNESS_H
#define MODARITH_HARNESS_H

#include <deque>
#include <functional>
#include <map>
#include <set>

#include "modarith_util.h"

struct Cmd {
  int unit = UNIT_LANE0;
  int op = 0;
  int m = 4;
  int a = 0;
  int b = 0;
  int n = 0;
  int d = 0;
  int sel = 0;
  int swap_t = 0;
  int swap_f = 1;
  int imm = 0;
};

// drives the command bus of a top with the rpk_modarith port names and models
// the operand memory: read data two cycles after the address, random otherwise
template <class Top>
struct Harness {
  VerilatedContext* ctx;
  Top* top;
  std::mt19937_64 rng;
  std::vector<uint64_t> mem;
  uint64_t rd_data[2] = {0, 0};
  bool rd_valid[2] = {false, false};
  long cycle = 0;
  Score score;

  // seen in the last stepped cycle
  bool done0 = false;
  bool done1 = false;
  bool donec = false;
  long faults_cmd = 0;
  long faults_swap = 0;
  std::vector<int> writes;
  std::function<void()> before_edge;

  // entropy buffer model: a word is offered while the queue is non-empty
  std::deque<uint64_t> ent_words;
  long ent_pops = 0;
  long ent_bad_pops = 0;

  Harness(VerilatedContext* c, uint64_t seed, const char* name)
      : ctx(c), top(new Top(c)), rng(seed), mem(2048, 0), score(name) {
    for (auto& w : mem) w = rng();
    top->clk = 0;
    top->rst_n = 0;
    top->cmd_valid = 0;
    top->zeroize = 0;
    idle_bus();
    for (int i = 0; i < 4; i++) step();
    top->rst_n = 1;
    step();
  }

  ~Harness() {
    top->final();
    delete top;
  }

  // the bus carries noise while no command is issued
  void idle_bus() {
    top->cmd_valid = 0;
    top->cmd_unit = rng() & 7;
    top->cmd_op = rng() & 15;
    top->cmd_m = rng() & 127;
    top->cmd_a = rng() & 2047;
    top->cmd_b = rng() & 2047;
    top->cmd_n = rng() & 2047;
    top->cmd_d = rng() & 2047;
    top->cmd_sel = rng() & 31;
    top->cmd_swap_t = rng() & 1;
    top->cmd_swap_f = rng() & 1;
    top->cmd_imm = rng() & 1;
  }

  void step() {
    top->mem_rdata = rd_valid[1] ? rd_data[1] : rng();
    top->ent_valid = !ent_words.empty();
    top->ent_data = ent_words.empty() ? rng() : ent_words.front();
    if (before_edge) before_edge();
    top->eval();
    if (top->rst_n && top->ent_pop) {
      ent_pops++;
      if (ent_words.empty())
        ent_bad_pops++;
      else
        ent_words.pop_front();
    }
    done0 = top->done_lane0;
    done1 = top->done_lane1;
    donec = top->done_const;
    if (top->rst_n && top->fault_cmd) faults_cmd++;
    if (top->rst_n && top->fault_swap) faults_swap++;
    bool en = top->mem_en;
    bool we = top->mem_we;
    int addr = top->mem_addr;
    uint64_t wdata = top->mem_wdata;
    ctx->timeInc(1);
    top->clk = 1;
    top->eval();
    rd_data[1] = rd_data[0];
    rd_valid[1] = rd_valid[0];
    rd_valid[0] = en && !we;
    rd_data[0] = rd_valid[0] ? mem[addr] : 0;
    if (en && we) {
      mem[addr] = wdata;
      writes.push_back(addr);
    }
    ctx->timeInc(1);
    top->clk = 0;
    top->eval();
    cycle++;
  }

  void drive(const Cmd& c) {
    top->cmd_valid = 1;
    top->cmd_unit = c.unit;
    top->cmd_op = c.op;
    top->cmd_m = c.m;
    top->cmd_a = c.a;
    top->cmd_b = c.b;
    top->cmd_n = c.n;
    top->cmd_d = c.d;
    top->cmd_sel = c.sel;
    top->cmd_swap_t = c.swap_t;
    top->cmd_swap_f = c.swap_f;
    top->cmd_imm = c.imm;
  }

  void issue(const Cmd& c) {
    drive(c);
    step();
    idle_bus();
  }

  bool done_of(int unit) const {
    return unit == UNIT_LANE0 ? done0 : unit == UNIT_LANE1 ? done1 : donec;
  }

  // issue and wait for the unit's done; returns the latency or -1
  long run(const Cmd& c, long limit) {
    long start = cycle;
    issue(c);
    if (done_of(c.unit)) return 0;
    while (cycle - start < limit) {
      step();
      if (done_of(c.unit)) return cycle - 1 - start;
    }
    return -1;
  }

  void put(int addr, const std::vector<uint64_t>& w) {
    for (size_t i = 0; i < w.size(); i++) mem[(addr + i) & 2047] = w[i];
  }

  std::vector<uint64_t> get(int addr, long m) const {
    std::vector<uint64_t> w(m);
    for (long i = 0; i < m; i++) w[i] = mem[(addr + i) & 2047];
    return w;
  }

  bool check(bool ok, const std::string& what) { return score.expect(ok, what.c_str(), cycle); }
};

#endif
