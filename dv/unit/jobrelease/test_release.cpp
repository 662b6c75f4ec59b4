// Release decision of one job against the error order of the specification, over every
// combination of failure flags, validator code, sequencer code and sequencer gate pair.
#include <cstdint>
#include <cstdio>
#include <memory>

#include "Vrpk_job_release.h"
#include "verilated.h"

namespace {

enum : uint8_t {
  kOk = 0x00,
  kBadModulus = 0x08,
  kBadPoint = 0x0b,
  kBadScalar = 0x0c,
  kBadSignature = 0x0d,
  kKeySlot = 0x0e,
  kCheck = 0x0f,
  kEntropyStall = 0x10,
  kEntropyFail = 0x11,
  kAborted = 0x12,
  kFault = 0x13,
  kReadBus = 0x06,
  kBadNonce = 0x17
};
constexpr uint8_t kOpen = 0x96;
constexpr uint8_t kShut = 0x69;

struct Flags {
  bool fault, aborted, read_err, key_err, ent_stall, ent_fail, poison;
};

// FAULT, ABORTED, READ_BUS, KEY_SLOT, the validator's code, ENTROPY_STALL, ENTROPY_FAIL,
// BAD_NONCE, CHECK_FAILED; the ECC sequencer's BAD_POINT and BAD_SCALAR are validator codes and
// its BAD_SIGNATURE and CHECK_FAILED take the place of CHECK_FAILED
uint8_t model(const Flags& f, uint8_t val_err, uint8_t seq_err, uint8_t gate, uint8_t gate_n) {
  bool open = gate == kOpen && gate_n == uint8_t(~kOpen);
  bool shut = gate == kShut && gate_n == uint8_t(~kShut);
  if (f.fault || !(open || shut)) return kFault;
  if (f.aborted) return kAborted;
  if (f.read_err) return kReadBus;
  if (f.key_err) return kKeySlot;
  if (val_err != kOk) return val_err;
  if (seq_err == kBadPoint || seq_err == kBadScalar) return seq_err;
  if (f.ent_stall) return kEntropyStall;
  if (f.ent_fail) return kEntropyFail;
  if (seq_err == kBadNonce) return kBadNonce;
  if (seq_err == kBadSignature) return kBadSignature;
  if (seq_err != kOk || f.poison || !open) return kCheck;
  return kOk;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  auto dut = std::make_unique<Vrpk_job_release>();
  const uint8_t val_errs[] = {kOk, kBadModulus};
  const uint8_t seq_errs[] = {kOk, kBadPoint, kBadScalar, kBadSignature, kCheck, kBadNonce, 0x42};
  const uint8_t gates[][2] = {{kOpen, uint8_t(~kOpen)}, {kShut, uint8_t(~kShut)}, {kOpen, kOpen}, {0, 0}};
  long checks = 0, errors = 0, opened = 0;
  for (int bits = 0; bits < 128; bits++) {
    Flags f{bool(bits & 1), bool(bits & 2), bool(bits & 4), bool(bits & 8), bool(bits & 16), bool(bits & 32),
            bool(bits & 64)};
    for (uint8_t v : val_errs) {
      for (uint8_t e : seq_errs) {
        for (const auto& g : gates) {
          dut->fault = f.fault;
          dut->aborted = f.aborted;
          dut->read_err = f.read_err;
          dut->key_err = f.key_err;
          dut->ent_stall = f.ent_stall;
          dut->ent_fail = f.ent_fail;
          dut->poison = f.poison;
          dut->val_err = v;
          dut->seq_err = e;
          dut->seq_gate = g[0];
          dut->seq_gate_n = g[1];
          dut->eval();
          uint8_t want = model(f, v, e, g[0], g[1]);
          uint8_t code = dut->code;
          uint8_t gate = dut->gate, gate_n = dut->gate_n;
          bool is_open = gate == kOpen && gate_n == uint8_t(~kOpen);
          bool is_shut = gate == kShut && gate_n == uint8_t(~kShut);
          bool gate_ok = want == kOk ? is_open : !is_open;
          // a well-formed sequencer pair gives a well-formed pair out
          bool pair_ok = !(g[0] == kOpen || g[0] == kShut) || g[1] != uint8_t(~g[0]) || is_open || is_shut;
          // a sequencer pair that is no code goes to the fault monitor
          bool seq_code = (g[0] == kOpen || g[0] == kShut) && g[1] == uint8_t(~g[0]);
          bool protocol_ok = bool(dut->protocol) == !seq_code;
          checks += 4;
          if (want == kOk) opened++;
          if (code != want || !gate_ok || !pair_ok || !protocol_ok) {
            if (errors++ < 10)
              std::printf("FAIL flags %02x val %02x seq %02x gate %02x/%02x: code %02x gate %02x/%02x protocol %d, "
                          "expected %02x\n",
                          bits, v, e, g[0], g[1], code, gate, gate_n, int(dut->protocol), want);
          }
        }
      }
    }
  }
  std::printf("job release: %ld checks, %ld open cases, %ld errors\n", checks, opened, errors);
  bool ok = errors == 0 && opened > 0;
  std::printf("%s test-job-release\n", ok ? "PASS" : "FAIL");
  dut->final();
  return ok ? 0 : 1;
}
