#include <openssl/bn.h>

#include <algorithm>
#include <cstdio>
#include <set>

#include "jobs.h"
#include "keys_slots.h"
#include "tests.h"

namespace rpk {

namespace {

unsigned jobs_of_class(unsigned cls) {
  static const unsigned count[9] = {0, 6, 4, 4, 3, 2, 2, 2, 2};
  return count[cls];
}

void final_checks(Bench& b) {
  b.check_rings();
  b.check_counters();
  b.check_irq();
}

// the model still ranks the BAD_MODULUS that an empty slot's zeros give ahead of KEY_SLOT, so the prediction is
// corrected once the job is fetched
bool expect_key_slot(Bench& b, Job* job, uint64_t timeout) {
  if (!b.check(b.wait_until([&] { return job->fetched; }, timeout), "ring %u job %u not fetched", job->ring, job->k))
    return false;
  if (!job->pred.early && job->pred.code == kBadModulus) job->pred.code = kKeySlot;
  return true;
}

// every class with random operands, one job in flight
void rsa_classes(Bench& b) {
  start(b);
  b.set_irq_enable(0, reg::kIrqDone | reg::kIrqError);
  for (unsigned cls = 1; cls <= 8; cls++) {
    std::set<uint64_t> spans;
    for (unsigned i = 0; i < jobs_of_class(cls); i++) {
      RsaJob job = place_rsa(b, 0, cls, random_rsa(b.rng(), cls), i % 2 ? kFlagIrq : 0, 0, i % 2 == 1);
      run(b, 0, 1, rsa_timeout(cls, 1));
      b.check(job.job->done && job.job->code == kOk, "class %u job %u did not succeed", cls, i);
      spans.insert(job.job->span);
    }
    b.check(spans.size() == 1, "class %u spans differ across inputs (%zu values)", cls, spans.size());
    b.info("class %u: %u jobs, span %llu, model %llu", cls, jobs_of_class(cls), (unsigned long long)*spans.begin(),
           (unsigned long long)timing::rsa_public_span(cls));
  }
  final_checks(b);
}

// chosen messages and moduli, spans equal across them
void rsa_chosen(Bench& b) {
  start(b);
  BN_CTX* ctx = BN_CTX_new();
  for (unsigned cls : {1u, 2u, 4u}) {
    std::vector<BIGNUM*> moduli;
    moduli.push_back(random_modulus(b.rng(), 512 * cls));
    if (cls == 4) moduli.push_back(random_modulus(b.rng(), 2047));
    if (cls == 1) {
      BIGNUM* sparse = BN_new();
      BN_set_bit(sparse, 511);
      BN_set_bit(sparse, 0);
      moduli.push_back(sparse);
      BIGNUM* ones = BN_new();
      BN_set_bit(ones, 512);
      BN_sub_word(ones, 1);
      moduli.push_back(ones);
    }
    std::set<uint64_t> spans;
    for (BIGNUM* n : moduli) {
      unsigned bits = 512 * cls;
      BIGNUM* r = BN_new();
      BN_set_bit(r, int(bits));
      BIGNUM* r_inv = BN_mod_inverse(nullptr, r, n, ctx);
      std::vector<BIGNUM*> messages;
      auto add = [&](BIGNUM* value) { messages.push_back(value); };
      auto word = [&](unsigned long value) {
        BIGNUM* v = BN_new();
        BN_set_word(v, value);
        return v;
      };
      auto mont = [&](const BIGNUM* domain) {
        BIGNUM* v = BN_new();
        BN_mod_mul(v, domain, r_inv, n, ctx);
        return v;
      };
      add(word(0));
      add(word(1));
      BIGNUM* n_minus = BN_dup(n);
      BN_sub_word(n_minus, 1);
      add(n_minus);
      add(BN_dup(r_inv));
      if (cls != 4) {
        BIGNUM* two = word(2);
        add(mont(two));
        BN_free(two);
        add(mont(n_minus));
        BIGNUM* ones = BN_new();
        BN_set_bit(ones, int(BN_num_bits(n) - 1));
        BN_sub_word(ones, 1);
        add(mont(ones));
        add(BN_dup(ones));
        BN_free(ones);
        BIGNUM* runs = BN_new();
        BN_set_bit(runs, int(BN_num_bits(n) - 2));
        BN_set_bit(runs, 0);
        add(runs);
        BIGNUM* words = BN_new();
        for (unsigned w = 0; w < bits / 64; w += 3) BN_set_bit(words, int(64 * w + 17));
        BN_nnmod(words, words, n, ctx);
        add(words);
      }
      for (BIGNUM* m : messages) {
        for (uint64_t e : {uint64_t(65537), uint64_t(3), uint64_t((1u << 17) - 1)}) {
          if (cls == 4 && e == 3) continue;
          if (cls == 2 && e != 65537) continue;
          RsaJob job = place_rsa(b, 0, cls, rsa_with(n, m, e, cls));
          run(b, 0, 1, rsa_timeout(cls, 1));
          b.check(job.job->done && job.job->code == kOk, "class %u chosen message (%d bits, modulus %d bits) "
                  "e %llu failed", cls, BN_num_bits(m), BN_num_bits(n), (unsigned long long)e);
          spans.insert(job.job->span);
        }
        BN_free(m);
      }
      BN_free(r);
      BN_free(r_inv);
      BN_free(n);
    }
    b.check(spans.size() == 1, "class %u chosen inputs give %zu different spans", cls, spans.size());
  }
  BN_CTX_free(ctx);
  final_checks(b);
}

// rejected operands run the class's full schedule and write zeros
void rsa_malformed(Bench& b) {
  start(b);
  for (unsigned cls : {1u, 3u}) {
    unsigned bits = 512 * cls;
    std::set<uint64_t> spans;
    auto submit = [&](const RsaOperands& op, uint8_t expected, const char* what) {
      RsaJob job = place_rsa(b, 0, cls, op);
      run(b, 0, 1, rsa_timeout(cls, 1));
      b.check(job.job->done && job.job->code == expected, "class %u %s: code %s, expected %s", cls, what,
              code_name(job.job->code), code_name(expected));
      spans.insert(job.job->span);
    };
    BIGNUM* n = random_modulus(b.rng(), bits);
    BIGNUM* m = BN_new();
    BN_rshift1(m, n);
    BIGNUM* even = BN_dup(n);
    BN_clear_bit(even, 0);
    BIGNUM* shorter = random_modulus(b.rng(), bits - 2);
    BIGNUM* tiny = BN_new();
    BN_set_word(tiny, 0xf1);
    BIGNUM* above = BN_dup(n);
    BN_add_word(above, 1);
    BIGNUM* top = BN_new();
    BN_set_bit(top, int(bits));
    BN_sub_word(top, 1);

    submit(rsa_with(n, m, 65537, cls), kOk, "valid reference");
    submit(rsa_with(even, m, 65537, cls), kBadModulus, "even modulus");
    submit(rsa_with(shorter, tiny, 65537, cls), kBadModulus, "short modulus");
    submit(rsa_with(tiny, tiny, 65537, cls), kBadModulus, "8-bit modulus");
    submit(rsa_with(n, n, 65537, cls), kBadOperand, "message equal to N");
    submit(rsa_with(n, above, 65537, cls), kBadOperand, "message N+1");
    submit(rsa_with(n, top, 65537, cls), kBadOperand, "message all ones");
    submit(rsa_with(n, m, 65536, cls), kBadExponent, "exponent even");
    submit(rsa_with(n, m, 1, cls), kBadExponent, "exponent 1");
    submit(rsa_with(n, m, 0, cls), kBadExponent, "exponent 0");
    submit(rsa_with(n, m, 1u << 17, cls), kBadExponent, "exponent 2^17");
    submit(rsa_with(n, m, (1u << 17) + 1, cls), kBadExponent, "exponent 2^17+1");
    RsaOperands wide = rsa_with(n, m, 3, cls);
    wide.exponent[0] = 0x80;
    submit(wide, kBadExponent, "exponent 2^127+3");
    wide.exponent[0] = 0;
    wide.exponent[7] = 0x01;
    submit(wide, kBadExponent, "exponent 2^64+3");
    submit(rsa_with(even, n, 2, cls), kBadModulus, "even modulus, message and exponent bad");
    submit(rsa_with(n, above, 2, cls), kBadOperand, "message and exponent bad");
    submit(rsa_with(n, m, 3, cls), kOk, "exponent 3");
    BIGNUM* last = BN_dup(n);
    BN_sub_word(last, 1);
    submit(rsa_with(n, last, (1u << 17) - 1, cls), kOk, "exponent 2^17-1, message N-1");
    BIGNUM* one_short = random_modulus(b.rng(), bits - 1);
    submit(rsa_with(one_short, tiny, 65537, cls), kOk, "modulus one bit short");

    b.check(spans.size() == 1, "class %u malformed inputs give %zu different spans", cls, spans.size());
    for (BIGNUM* v : {n, m, even, shorter, tiny, above, top, last, one_short}) BN_free(v);
  }
  final_checks(b);
}

// descriptor decode errors end early with the same span
void decoder(Bench& b, unsigned last_class) {
  start(b);
  const RingSetup& ring = b.ring(0).setup;
  struct Case {
    const char* what;
    Descriptor desc;
  };
  std::vector<Case> cases;
  RsaOperands op = random_rsa(b.rng(), 2);
  RsaJob valid = place_rsa(b, 0, 2, op);
  run(b, 0, 1, rsa_timeout(2, 1));
  Descriptor base = valid.job->desc;

  auto with = [&](const char* what, auto change) {
    Descriptor d = base;
    change(d);
    cases.push_back({what, d});
  };
  for (uint8_t opcode : {0x00, 0x04, 0x0f, 0x14, 0x20, 0x81, 0xff})
    with("undefined opcode", [=](Descriptor& d) { d.opcode = opcode; });
  for (uint8_t cls : {0, 9, 0x10, 0xff}) with("RSA class", [=](Descriptor& d) { d.cls = cls; });
  for (uint8_t flags : {0x04, 0x80, 0xfe}) with("reserved flag", [=](Descriptor& d) { d.flags = flags; });
  with("undefined opcode and bad class", [](Descriptor& d) {
    d.opcode = 0x05;
    d.cls = 0;
  });
  with("bad class and flags", [](Descriptor& d) {
    d.cls = 0;
    d.flags = 0x10;
  });
  with("bad flags and pointer", [](Descriptor& d) {
    d.flags = 0x08;
    d.src0 += 8;
  });
  uint64_t L = 2;
  with("SRC0 over the limit", [&](Descriptor& d) { d.src0 = ring.win_limit - 64 * L + 16; });
  with("SRC1 over the limit", [&](Descriptor& d) { d.src1 = ring.win_limit - (64 * L + 16) + 16; });
  with("DST over the limit", [&](Descriptor& d) { d.dst = ring.win_limit - 64 * L + 16; });
  with("SRC0 below the base", [&](Descriptor& d) { d.src0 = ring.win_base - 16; });
  with("DST below the base", [&](Descriptor& d) { d.dst = ring.win_base - 64 * L; });
  with("SRC0 misaligned", [](Descriptor& d) { d.src0 += 4; });
  with("SRC1 misaligned", [](Descriptor& d) { d.src1 += 8; });
  with("DST misaligned", [](Descriptor& d) { d.dst += 1; });
  with("SRC0 above 2^48", [&](Descriptor& d) { d.src0 |= uint64_t(1) << 48; });
  with("DST far above", [&](Descriptor& d) { d.dst = ~uint64_t(0) & ~uint64_t(15); });
  with("SRC0 in another ring's window", [&](Descriptor& d) { d.src0 = standard_ring(1).win_base + 0x1000; });
  with("RSA_PRIVATE_CRT slot 8", [](Descriptor& d) {
    d.opcode = kOpRsaPrivateCrt;
    d.slot = 8;
  });
  with("ECDH inline key, SLOT 200, DST misaligned", [](Descriptor& d) {
    d.opcode = kOpEcdh;
    d.cls = 1;
    d.flags = kFlagKeyInline;
    d.keyptr = d.src1;
    d.slot = 200;
    d.dst += 8;
  });
  with("X25519 slot 8", [](Descriptor& d) {
    d.opcode = kOpX25519;
    d.cls = 4;
    d.slot = 8;
  });
  with("RSA_PRIVATE_CRT class 9", [](Descriptor& d) {
    d.opcode = kOpRsaPrivateCrt;
    d.cls = 9;
  });
  with("DH_MODEXP", [&](Descriptor& d) {
    d.opcode = kOpDhModexp;
    d.keyptr = d.src1;
  });
  with("ECDSA_SIGN curve 0", [](Descriptor& d) {
    d.opcode = kOpEcdsaSign;
    d.cls = 0;
  });
  with("ECDSA_SIGN curve 4", [](Descriptor& d) {
    d.opcode = kOpEcdsaSign;
    d.cls = 4;
  });
  with("ECDSA_VERIFY P-384, SRC2 misaligned", [&](Descriptor& d) {
    d.opcode = kOpEcdsaVerify;
    d.cls = 2;
    d.src2 = d.dst + 8;
  });
  with("ECDH curve 4", [](Descriptor& d) {
    d.opcode = kOpEcdh;
    d.cls = 4;
  });
  with("X25519 curve 0", [](Descriptor& d) {
    d.opcode = kOpX25519;
    d.cls = 0;
  });
  with("X25519 curve 1", [](Descriptor& d) {
    d.opcode = kOpX25519;
    d.cls = 1;
  });

  Window window{ring.win_base, ring.win_limit};
  for (auto& c : cases) {
    Job* job = b.place(0, c.desc);
    run(b, 0, 1, 20000);
    uint8_t expected = b.model.decode(c.desc, window);
    b.check(job->done && job->code == expected && expected != kOk, "%s: code %s, model %s", c.what,
            code_name(job->code), code_name(expected));
    b.check(job->span == kDecFailSpan, "%s: span %llu, expected %llu", c.what, (unsigned long long)job->span,
            (unsigned long long)kDecFailSpan);
  }

  // a job on an empty slot passes decode and fails at its key copy after the full schedule
  for (uint8_t cls = 1; cls <= last_class; cls++) {
    Descriptor d = base;
    d.opcode = kOpRsaPrivateCrt;
    d.cls = cls;
    d.flags = 0;
    d.slot = cls - 1;
    d.src0 = b.alloc(0, 64 * cls);
    d.dst = b.alloc(0, 64 * cls);
    b.put(d.src0, random_rsa(b.rng(), cls).message);
    b.check(b.model.decode(d, window) == kOk, "RSA_PRIVATE_CRT class %u from slot %u: model decode %s", cls, d.slot,
            code_name(b.model.decode(d, window)));
    Job* job = b.place(0, d);
    b.check(b.doorbell(0, 1) == kRespOkay, "ring 0 doorbell refused");
    if (!expect_key_slot(b, job, 2000)) continue;
    b.wait_jobs(job->pred.span + 4000);
    b.check(job->done && job->code == kKeySlot, "RSA_PRIVATE_CRT class %u from empty slot %u: code %s, expected %s",
            cls, d.slot, code_name(job->code), code_name(kKeySlot));
    b.check(!job->pred.early && job->span == job->pred.span,
            "RSA_PRIVATE_CRT class %u from empty slot %u: span %llu, model %llu", cls, d.slot,
            (unsigned long long)job->span, (unsigned long long)job->pred.span);
  }

  // fields the opcode does not use are ignored
  Descriptor unused = base;
  unused.keyptr = 3;
  unused.src2 = ~uint64_t(0);
  unused.flags = kFlagKeyInline;
  unused.slot = 7;
  Job* job = b.place(0, unused);
  run(b, 0, 1, rsa_timeout(2, 1));
  b.check(job->done && job->code == kOk, "RSA_PUBLIC with unused KEYPTR, SRC2 and KEY_INLINE: %s",
          code_name(job->code));

  // exactly fitting fields are accepted
  Descriptor edge = base;
  edge.src1 = ring.win_limit - (64 * L + 16);
  b.put(edge.src1, b.get(base.src1, 64 * L + 16));
  edge.dst = ring.win_limit - 64 * L - 0x1000;
  job = b.place(0, edge);
  run(b, 0, 1, rsa_timeout(2, 1));
  b.check(job->done && job->code == kOk, "SRC1 ending at the window limit: %s", code_name(job->code));

  // SLOT above 7 is ignored where the opcode takes no key from a slot
  Descriptor slot = base;
  slot.slot = 9;
  job = b.place(0, slot);
  run(b, 0, 1, rsa_timeout(2, 1));
  b.check(job->done && job->code == kOk, "RSA_PUBLIC with SLOT 9: %s", code_name(job->code));
  final_checks(b);
}

// bus errors fail only the job that meets them
void bus_errors(Bench& b) {
  start(b);
  b.set_irq_enable(0, reg::kIrqError | reg::kIrqDone);
  AxiMemory& mem = b.memory();

  RsaJob read = place_rsa(b, 0, 2, random_rsa(b.rng(), 2));
  mem.faults.read[read.src0 + 32] = kRespSlvErr;
  run(b, 0, 1, rsa_timeout(2, 1));
  b.check(read.job->code == kReadBus, "SLVERR mid-message: %s", code_name(read.job->code));

  RsaJob exponent = place_rsa(b, 0, 2, random_rsa(b.rng(), 2));
  mem.faults.read[exponent.src1 + 128] = kRespDecErr;
  run(b, 0, 1, rsa_timeout(2, 1));
  b.check(exponent.job->code == kReadBus, "DECERR on the exponent: %s", code_name(exponent.job->code));

  RsaJob bad_and_read = place_rsa(b, 0, 2, rsa_with(BN_value_one(), BN_value_one(), 65537, 2));
  mem.faults.read[bad_and_read.src1 + 64] = kRespSlvErr;
  run(b, 0, 1, rsa_timeout(2, 1));
  b.check(bad_and_read.job->code == kReadBus, "SLVERR with a bad modulus reports %s, READ_BUS ranks first",
          code_name(bad_and_read.job->code));

  RsaJob write = place_rsa(b, 0, 2, random_rsa(b.rng(), 2));
  mem.faults.write[write.dst + 48] = kRespSlvErr;
  run(b, 0, 1, rsa_timeout(2, 1));
  b.check(write.job->code == kWriteBus, "SLVERR on a result write: %s", code_name(write.job->code));

  RsaJob cpl = place_rsa(b, 0, 1, random_rsa(b.rng(), 1), kFlagIrq);
  mem.faults.write[cpl.job->desc_addr + kCplOffset] = kRespDecErr;
  run(b, 0, 1, rsa_timeout(1, 1));
  mem.faults.write.erase(cpl.job->desc_addr + kCplOffset);

  RsaJob after = place_rsa(b, 0, 3, random_rsa(b.rng(), 3), kFlagIrq);
  run(b, 0, 1, rsa_timeout(3, 1));
  b.check(after.job->code == kOk, "job after the bus errors: %s", code_name(after.job->code));
  final_checks(b);
}

// an error on any descriptor beat ends the job early with DESC_BUS
void desc_bus(Bench& b) {
  start(b);
  b.set_irq_enable(0, reg::kIrqError | reg::kIrqDone);
  for (unsigned beat : {1u, 2u, 3u, 0u}) {
    RsaJob desc = place_rsa(b, 0, 2, random_rsa(b.rng(), 2), kFlagIrq);
    uint64_t addr = desc.job->desc_addr + 16 * beat;
    b.memory().faults.read[addr] = beat % 2 ? kRespDecErr : kRespSlvErr;
    run(b, 0, 1, 20000);
    b.check(desc.job->code == kDescBus && desc.job->span == kDecFailSpan,
            "error on descriptor beat %u: %s span %llu", beat, code_name(desc.job->code),
            (unsigned long long)desc.job->span);
    b.memory().faults.read.erase(addr);
    b.check_irq();
    b.clear_irq(0, reg::kIrqDone | reg::kIrqError);
  }
  RsaJob after = place_rsa(b, 0, 1, random_rsa(b.rng(), 1));
  run(b, 0, 1, rsa_timeout(1, 1));
  b.check(after.job->code == kOk, "job after the descriptor errors: %s", code_name(after.job->code));
  final_checks(b);
}

// weighted round-robin under saturation of all four rings
void rings(Bench& b) {
  b.reset();
  b.wait_zeroized();
  const unsigned weights[4] = {1, 3, 2, 4};
  const unsigned per_ring = 40;
  for (unsigned r = 0; r < 4; r++) {
    b.configure_ring(r, standard_ring(r, 6, weights[r]));
    b.set_irq_enable(r, r % 2 ? reg::kIrqDone : reg::kIrqError);
    for (unsigned i = 0; i < per_ring; i++)
      place_early(b, r, i % 5 == 4 ? 0x7f : kOpEcdsaSign, 4, i % 3 == 0 ? kFlagIrq : 0);
    b.check(b.doorbell(r, per_ring) == kRespOkay, "ring %u doorbell", r);
  }
  for (int r = 3; r >= 0; r--) b.check(b.enable_ring(unsigned(r)) == kRespOkay, "ring %d enable", r);
  b.wait_jobs(per_ring * 4 * 2000);

  // runs of one ring while every ring still had descriptors to fetch
  const std::vector<unsigned>& order = b.fetch_order();
  unsigned fetched[4] = {};
  size_t saturated = 0;
  while (saturated < order.size()) {
    fetched[order[saturated]]++;
    bool all = true;
    for (unsigned r = 0; r < 4; r++) all &= fetched[r] < per_ring;
    if (!all) break;
    saturated++;
  }
  size_t index = 0;
  while (index < saturated && order[index] == order[0]) index++;
  unsigned runs = 0;
  unsigned share[4] = {};
  while (index < saturated) {
    unsigned r = order[index];
    size_t length = 0;
    while (index + length < saturated && order[index + length] == r) length++;
    if (index + length >= saturated) break;
    unsigned next = order[index + length];
    b.check(length == weights[r], "ring %u granted %zu fetches in a row, weight %u", r, length, weights[r]);
    b.check(next == (r + 1) % 4, "ring %u followed by ring %u", r, next);
    share[r] += unsigned(length);
    runs++;
    index += length;
  }
  b.check(runs >= 8, "only %u complete runs under saturation", runs);
  b.info("saturated fetches %zu, shares %u %u %u %u for weights %u %u %u %u", saturated, share[0], share[1], share[2],
         share[3], weights[0], weights[1], weights[2], weights[3]);

  // rsa jobs on every ring, completions in dispatch order
  for (unsigned r = 0; r < 4; r++) {
    for (unsigned i = 0; i < 2; i++) place_rsa(b, r, 1 + (r + i) % 2, random_rsa(b.rng(), 1 + (r + i) % 2), kFlagIrq);
    b.doorbell(r, 2);
  }
  b.wait_jobs(rsa_timeout(2, 8));
  for (unsigned r = 0; r < 4; r++) {
    unsigned ok = 0;
    for (Job* job : b.completed())
      if (job->ring == r && job->desc.opcode == kOpRsaPublic && job->code == kOk) ok++;
    b.check(ok == 2, "ring %u: %u of 2 RSA jobs succeeded", r, ok);
  }
  final_checks(b);
}

// interrupt status, enables, write-one-to-clear and the irq pins
void interrupts(Bench& b) {
  start(b, 2);
  place_rsa(b, 0, 1, random_rsa(b.rng(), 1), kFlagIrq);
  run(b, 0, 1, rsa_timeout(1, 1));
  b.check_irq();
  b.check(!b.irq_pin(0), "irq[0] high with IRQ_ENABLE 0");
  b.set_irq_enable(0, reg::kIrqDone);
  b.check_irq();
  b.check(b.irq_pin(0), "irq[0] low with DONE enabled and set");
  b.set_irq_enable(0, reg::kIrqError);
  b.check_irq();
  b.check(!b.irq_pin(0), "irq[0] high with only ERROR enabled and no error");
  b.clear_irq(0, reg::kIrqError);
  b.check_irq();
  b.set_irq_enable(0, 0xffffffff);
  b.check_irq();
  b.clear_irq(0, reg::kIrqDone);
  b.check_irq();
  b.check(!b.irq_pin(0), "irq[0] high after DONE was cleared");

  // no IRQ flag: no DONE; failure: ERROR
  place_rsa(b, 1, 1, random_rsa(b.rng(), 1));
  run(b, 1, 1, rsa_timeout(1, 1));
  b.set_irq_enable(1, reg::kIrqDone | reg::kIrqError);
  b.check_irq();
  b.check(!b.irq_pin(1), "irq[1] high after a job without the IRQ flag");
  place_early(b, 1, 0x33, 1);
  run(b, 1, 1, 20000);
  b.check_irq();
  b.check(b.irq_pin(1), "irq[1] low after a failed job");
  place_early(b, 0, kOpX25519, 1, kFlagIrq);
  run(b, 0, 1, 20000);
  b.check_irq();
  b.clear_irq(1, reg::kIrqDone | reg::kIrqError);
  b.clear_irq(0, reg::kIrqDone);
  b.check_irq();
  b.check(b.irq_pin(0) && !b.irq_pin(1), "irq pins after partial clears");
  b.clear_irq(0, reg::kIrqError);
  b.check_irq();
  final_checks(b);
}

// completion order when a prefetched job fails early, and across rings
void ordering(Bench& b) {
  start(b, 2);
  RsaJob first = place_rsa(b, 0, 3, random_rsa(b.rng(), 3), kFlagIrq);
  Job* early = place_early(b, 0, 0x44, 1, kFlagIrq);
  RsaJob third = place_rsa(b, 0, 1, random_rsa(b.rng(), 1));
  Job* fourth = place_early(b, 0, kOpRsaPrivateCrt, 2);
  b.doorbell(0, 4);
  b.tick(50);
  RsaJob other = place_rsa(b, 1, 2, random_rsa(b.rng(), 2));
  Job* other_early = place_early(b, 1, kOpEcdh, 4);
  b.doorbell(1, 2);
  expect_key_slot(b, fourth, rsa_timeout(3, 4));
  b.wait_jobs(rsa_timeout(3, 4) + private_timeout(2, 1));
  b.check(first.job->code == kOk && early->code == kBadOpcode && third.job->code == kOk &&
              fourth->code == kKeySlot && other.job->code == kOk && other_early->code == kBadClass,
          "codes of the mixed queue: %s %s %s %s, ring 1 %s %s", code_name(first.job->code), code_name(early->code),
          code_name(third.job->code), code_name(fourth->code), code_name(other.job->code),
          code_name(other_early->code));
  b.check(early->cpl_valid > first.job->cpl_valid, "early failure completed before the job ahead of it");
  final_checks(b);
}

// a job whose message is the previous job's result, and back-to-back jobs
void chained(Bench& b) {
  start(b, 1, 5);
  for (unsigned cls : {1u, 2u}) {
    RsaOperands op = random_rsa(b.rng(), cls, 65537);
    RsaJob head = place_rsa(b, 0, cls, op);
    RsaJob previous = head;
    for (unsigned i = 0; i < 3; i++) {
      Descriptor d = previous.job->desc;
      d.src0 = previous.dst;
      d.dst = b.alloc(0, 64 * cls, i == 1);
      d.tag = uint32_t(b.rng()());
      RsaJob next = previous;
      next.dst = d.dst;
      next.job = b.place(0, d);
      previous = next;
    }
    b.doorbell(0, 4);
    b.wait_jobs(rsa_timeout(cls, 4));
  }
  for (unsigned i = 0; i < 6; i++) place_rsa(b, 0, 1 + i % 2, random_rsa(b.rng(), 1 + i % 2), 0, 0, i % 2);
  b.doorbell(0, 6);
  b.wait_jobs(rsa_timeout(2, 6));
  unsigned ok = 0;
  for (Job* job : b.completed()) ok += job->code == kOk;
  b.check(ok == 14, "%u of 14 chained and back-to-back jobs succeeded", ok);
  final_checks(b);
}

// the span does not depend on memory latency up to 32 cycles
void latency(Bench& b) {
  start(b);
  const unsigned latencies[][2] = {{1, 1}, {32, 32}, {17, 3}, {2, 32}, {32, 1}};
  std::set<uint64_t> spans;
  for (auto& pair : latencies) {
    AxiMemoryConfig cfg = b.memory().config;
    cfg.read_latency = pair[0];
    cfg.write_latency = pair[1];
    b.memory().configure(cfg);
    RsaJob job = place_rsa(b, 0, 1, random_rsa(b.rng(), 1), 0, 0, true);
    run(b, 0, 1, rsa_timeout(1, 1));
    spans.insert(job.job->span);
  }
  b.check(spans.size() == 1, "class 1 span varies with memory latency (%zu values)", spans.size());

  // backpressure and slow register accesses, results only
  AxiMemoryConfig cfg = b.memory().config;
  cfg.read_latency = 11;
  cfg.write_latency = 23;
  cfg.ar_stall = 0.3;
  cfg.aw_stall = 0.4;
  cfg.w_stall = 0.3;
  b.memory().configure(cfg);
  b.axil().random_delays = true;
  b.check_spans = false;
  for (unsigned i = 0; i < 4; i++) place_rsa(b, 0, 1 + i % 2, random_rsa(b.rng(), 1 + i % 2), kFlagIrq, 0, true);
  b.doorbell(0, 4);
  b.wait_jobs(rsa_timeout(2, 4) * 2);
  unsigned ok = 0;
  for (Job* job : b.completed()) ok += job->code == kOk;
  b.check(ok == 9, "%u of 9 jobs succeeded", ok);
  final_checks(b);
}

// ring abort against a running job and queued descriptors
void ring_abort(Bench& b) {
  start(b, 2);
  RsaJob running = place_rsa(b, 0, 2, random_rsa(b.rng(), 2));
  std::vector<Job*> queued;
  for (unsigned i = 0; i < 3; i++) queued.push_back(place_rsa(b, 0, 1, random_rsa(b.rng(), 1)).job);
  RsaJob neighbour = place_rsa(b, 1, 2, random_rsa(b.rng(), 2));
  b.doorbell(0, 4);
  b.doorbell(1, 1);
  b.wait_until([&] { return running.job->fetched; }, 1000);
  b.tick(600);
  b.abort_ring(0);
  b.check(b.read(reg::ring(0, reg::kRingCtrl)) & reg::kAbort, "ring CTRL.ABORT reads 0 during the abort");
  b.check(b.read(reg::ring(0, reg::kRingStatus)) & (1u << 2), "ring STATUS.aborting clear during the abort");
  b.check(b.write(reg::ring(0, reg::kRingCtrl), reg::kEnable) == kRespSlvErr, "enable during the abort accepted");
  bool done = b.wait_until([&] { return b.read(reg::ring(0, reg::kRingCtrl)) == 0; }, rsa_timeout(2, 4));
  b.check(done, "ring abort did not complete");
  b.ring(0).aborting = false;
  b.ring(0).enabled = false;
  b.wait_jobs(rsa_timeout(2, 2));
  b.check(running.job->code == kAborted, "running job posted %s", code_name(running.job->code));
  for (Job* job : queued)
    b.check(job->done && job->code == kAborted, "queued job %u posted %s", job->k, code_name(job->code));
  b.check(neighbour.job->code == kOk, "ring 1 job posted %s", code_name(neighbour.job->code));

  b.check(b.enable_ring(0) == kRespOkay, "ring 0 enable after the abort");
  RsaJob again = place_rsa(b, 0, 1, random_rsa(b.rng(), 1));
  run(b, 0, 1, rsa_timeout(1, 1));
  b.check(again.job->code == kOk, "job after the abort posted %s", code_name(again.job->code));
  final_checks(b);
}

// engine abort while operand reads, then result writes, are outstanding
void engine_abort(Bench& b) {
  AxiMemoryConfig cfg = b.memory().config;
  cfg.read_latency = 32;
  cfg.write_latency = 32;
  b.memory().configure(cfg);
  for (unsigned round = 0; round < 2; round++) {
    start(b, 2);
    RsaJob job = place_rsa(b, 0, 4, random_rsa(b.rng(), 4));
    place_rsa(b, 0, 1, random_rsa(b.rng(), 1));
    place_rsa(b, 1, 1, random_rsa(b.rng(), 1));
    b.doorbell(0, 2);
    b.doorbell(1, 1);
    uint64_t writes = b.memory().write_bursts();
    b.wait_until([&] { return job.job->fetched; }, 2000);
    if (round == 0) {
      b.wait_until([&] { return b.memory().reads_outstanding() >= 2; }, 2000);
      b.check(b.memory().reads_outstanding() > 0, "no read burst outstanding at the engine abort");
    } else {
      bool draining = b.wait_until([&] { return b.memory().write_bursts() > writes; }, rsa_timeout(4, 1));
      b.check(draining && b.memory().writes_outstanding() > 0, "no write burst outstanding at the engine abort");
    }
    uint32_t tail0 = b.ring(0).tail;
    uint32_t tail1 = b.ring(1).tail;
    b.engine_abort();
    bool idle = b.wait_until(
        [&] {
          uint32_t status = b.read(reg::kStatus);
          return !(status & reg::kStatusAborting) && (status & reg::kStatusDmaIdle);
        },
        20000);
    b.check(idle, "ABORTING did not clear with DMA_IDLE set");
    b.check(b.memory().reads_outstanding() == 0 && b.memory().writes_outstanding() == 0,
            "bursts outstanding at DMA_IDLE");
    uint64_t quiet = b.cycle();
    b.tick(3000);
    b.check(b.memory().last_request_cycle() < quiet, "bus requests after DMA_IDLE");
    b.check(b.ring(0).tail == tail0 && b.ring(1).tail == tail1, "a record was posted after the engine abort");
    for (unsigned r = 0; r < 2; r++) {
      b.check((b.read(reg::ring(r, reg::kRingStatus)) & 1) == 0, "ring %u still enabled after the engine abort", r);
      b.check(b.read(reg::ring(r, reg::kTail)) == (b.ring(r).tail & 0xffff), "ring %u TAIL moved", r);
    }
    b.check(b.read(reg::kCtrl) == 0, "CTRL reads non-zero");
    b.check_counters();
  }

  // a reset brings the engine back
  start(b);
  RsaJob fresh = place_rsa(b, 0, 1, random_rsa(b.rng(), 1));
  run(b, 0, 1, rsa_timeout(1, 1));
  b.check(fresh.job->code == kOk, "job after reset posted %s", code_name(fresh.job->code));
  final_checks(b);
}

// reset at start, in mid-job and the first cycle after it
void reset_test(Bench& b) {
  for (unsigned round = 0; round < 2; round++) {
    b.assert_reset();
    b.tick(6);
    b.release_reset();
    if (round == 0) {
      b.axil().start_read(reg::kId);
    } else {
      b.axil().start_write(reg::ring(2, reg::kBaseLo), 0x1234'5640);
    }
    b.tick();
    uint64_t first = b.reset_release();
    while (b.axil().busy()) b.tick();
    if (round == 0) {
      b.check(b.axil().read_accept_cycle == first, "read in the first cycle after reset accepted at +%llu",
              (unsigned long long)(b.axil().read_accept_cycle - first));
      b.check(b.axil().read_resp == kRespOkay && b.axil().read_data == reg::kIdValue, "ID read 0x%08x",
              b.axil().read_data);
    } else {
      b.check(b.axil().write_resp == kRespOkay, "write in the first cycle after reset answered %u",
              b.axil().write_resp);
      b.expect_read(reg::ring(2, reg::kBaseLo), 0x1234'5640, "BASE_LO after a first-cycle write");
    }

    // ring enable is refused until zeroization is done
    b.configure_ring(0, standard_ring(0));
    uint32_t status = b.read(reg::kStatus);
    uint8_t resp = b.enable_ring(0);
    if (!(status & reg::kStatusZeroized))
      b.check(resp == kRespSlvErr, "ring enable before ZEROIZED answered %u", resp);
    else
      b.check(false, "ZEROIZED already set %llu cycles after reset", (unsigned long long)(b.cycle() - first));
    b.wait_zeroized();
    b.check(b.enable_ring(0) == kRespOkay, "ring enable after ZEROIZED refused");

    // reset with bursts outstanding
    RsaJob job = place_rsa(b, 0, 2, random_rsa(b.rng(), 2));
    b.doorbell(0, 1);
    uint64_t writes = b.memory().write_bursts();
    if (round == 0)
      b.wait_until([&] { return b.memory().reads_outstanding() > 1; }, 3000);
    else
      b.wait_until([&] { return b.memory().write_bursts() > writes; }, rsa_timeout(2, 1));
    b.check(b.memory().reads_outstanding() + b.memory().writes_outstanding() > 0,
            "round %u: nothing outstanding at the reset", round);
    (void)job;
  }
  b.assert_reset();
  b.tick(4);
  b.release_reset();
  b.tick(2);
  uint64_t quiet = b.cycle();
  b.expect_read(reg::ring(0, reg::kHead), 0, "HEAD after reset");
  b.expect_read(reg::ring(0, reg::kTail), 0, "TAIL after reset");
  b.expect_read(reg::ring(0, reg::kRingCtrl), 0, "ring CTRL after reset");
  b.expect_read(reg::ring(0, reg::kBaseLo), 0, "BASE_LO after reset");
  b.expect_read(reg::ring(0, reg::kSize), 1, "SIZE after reset");
  b.wait_zeroized();
  b.check(b.memory().last_request_cycle() < quiet, "bus request after reset");
  b.check(b.memory().reads_outstanding() == 0 && b.memory().writes_outstanding() == 0, "bursts survived reset");

  b.configure_ring(0, standard_ring(0));
  b.check(b.enable_ring(0) == kRespOkay, "ring enable refused");
  RsaJob job = place_rsa(b, 0, 2, random_rsa(b.rng(), 2), kFlagIrq);
  b.set_irq_enable(0, reg::kIrqDone);
  run(b, 0, 1, rsa_timeout(2, 1));
  b.check(job.job->code == kOk, "job after reset posted %s", code_name(job.job->code));
  final_checks(b);
}

// reset values, access types and refusal rules of the register map
void registers(Bench& b) {
  b.reset();
  b.expect_read(reg::kId, reg::kIdValue, "ID");
  b.expect_read(reg::kVersion, reg::kVersionValue, "VERSION");
  b.expect_read(reg::kId | 3, reg::kIdValue, "ID with low address bits set");
  b.wait_zeroized();
  b.expect_read(reg::kCtrl, 0, "CTRL");
  b.expect_read(reg::kStatus, reg::kStatusZeroized | reg::kStatusDmaIdle, "STATUS");
  b.expect_read(reg::kSlotZeroize, 0, "SLOT_ZEROIZE");
  b.expect_read(reg::kAlarm, 0, "ALARM");
  for (unsigned s = 0; s < 8; s++) b.expect_read(uint16_t(reg::kSlotStatus + 4 * s), 0, "SLOT_STATUS");
  for (unsigned c = 0; c < kCodes; c++) b.expect_read(uint16_t(reg::kErrcnt + 4 * c), 0, "ERRCNT");
  const struct {
    uint16_t offset;
    uint32_t value;
    const char* name;
  } ring_reset[] = {{reg::kBaseLo, 0, "BASE_LO"},         {reg::kBaseHi, 0, "BASE_HI"},
                    {reg::kSize, 1, "SIZE"},              {reg::kHead, 0, "HEAD"},
                    {reg::kTail, 0, "TAIL"},              {reg::kWinBaseLo, 0, "WIN_BASE_LO"},
                    {reg::kWinBaseHi, 0, "WIN_BASE_HI"},  {reg::kWinLimitLo, 0, "WIN_LIMIT_LO"},
                    {reg::kWinLimitHi, 0, "WIN_LIMIT_HI"}, {reg::kWeight, 1, "WEIGHT"},
                    {reg::kRingCtrl, 0, "CTRL"},          {reg::kRingStatus, 0, "STATUS"},
                    {reg::kIrqStatus, 0, "IRQ_STATUS"},   {reg::kIrqEnable, 0, "IRQ_ENABLE"}};
  for (unsigned r = 0; r < 4; r++)
    for (auto& entry : ring_reset) b.expect_read(reg::ring(r, entry.offset), entry.value, entry.name);

  // read-only and unmapped addresses
  for (uint16_t addr : {reg::kId, reg::kVersion, reg::kStatus, reg::kAlarm, uint16_t(reg::kSlotStatus + 4),
                        reg::ring(1, reg::kHead), reg::ring(1, reg::kTail), reg::ring(1, reg::kRingStatus)})
    b.expect_write(addr, 0xffffffff, kRespSlvErr, "write to a read-only register");
  b.expect_read(reg::kId, reg::kIdValue, "ID after a write");
  b.expect_read(reg::ring(1, reg::kHead), 0, "HEAD after a write");
  for (uint16_t addr : {0x018, 0x03c, 0x060, 0x07c, 0x0e0, 0x0fc, 0x13c, 0x1fc, 0x43c, 0x500, 0x800, 0xfffc}) {
    uint8_t resp = 0;
    b.read(addr, &resp);
    b.check(resp == kRespSlvErr, "read of unmapped 0x%04x answered %u", addr, resp);
    b.expect_write(addr, 0x5a5a5a5a, kRespSlvErr, "write to unmapped");
  }

  // field masks, ranges and strobes
  unsigned r = 1;
  b.expect_write(reg::ring(r, reg::kBaseLo), 0xdeadbeef, kRespOkay, "BASE_LO");
  b.expect_read(reg::ring(r, reg::kBaseLo), 0xdeadbec0, "BASE_LO low bits");
  b.expect_write(reg::ring(r, reg::kBaseHi), 0xffffffff, kRespOkay, "BASE_HI");
  b.expect_read(reg::ring(r, reg::kBaseHi), 0x0000ffff, "BASE_HI reserved bits");
  b.expect_write(reg::ring(r, reg::kWinBaseLo), 0xffffffff, kRespOkay, "WIN_BASE_LO");
  b.expect_read(reg::ring(r, reg::kWinBaseLo), 0xfffff000, "WIN_BASE_LO low bits");
  b.expect_write(reg::ring(r, reg::kWinLimitHi), 0xffffffff, kRespOkay, "WIN_LIMIT_HI");
  b.expect_read(reg::ring(r, reg::kWinLimitHi), 0x0000ffff, "WIN_LIMIT_HI reserved bits");
  b.expect_write(reg::ring(r, reg::kWinLimitLo), 0x12345fff, kRespOkay, "WIN_LIMIT_LO");
  b.expect_read(reg::ring(r, reg::kWinLimitLo), 0x12345000, "WIN_LIMIT_LO low bits");
  b.expect_write(reg::ring(r, reg::kWinBaseHi), 0x0001abcd, kRespOkay, "WIN_BASE_HI");
  b.expect_read(reg::ring(r, reg::kWinBaseHi), 0x0000abcd, "WIN_BASE_HI");
  for (uint32_t size : {0u, 11u, 32u}) b.expect_write(reg::ring(r, reg::kSize), size, kRespSlvErr, "SIZE range");
  b.expect_write(reg::ring(r, reg::kSize), 10, kRespOkay, "SIZE 10");
  b.expect_read(reg::ring(r, reg::kSize), 10, "SIZE");
  for (uint32_t weight : {0u, 17u}) b.expect_write(reg::ring(r, reg::kWeight), weight, kRespSlvErr, "WEIGHT range");
  b.expect_write(reg::ring(r, reg::kWeight), 16, kRespOkay, "WEIGHT 16");
  b.expect_read(reg::ring(r, reg::kWeight), 16, "WEIGHT");
  b.expect_write(reg::ring(r, reg::kWeight), 5, kRespSlvErr, "WEIGHT with strobes 0x7", 0x7);
  b.expect_read(reg::ring(r, reg::kWeight), 16, "WEIGHT after a partial write");
  b.expect_write(reg::ring(r, reg::kBaseLo), 0, kRespSlvErr, "BASE_LO with strobe 0", 0x0);
  b.expect_read(reg::ring(r, reg::kBaseLo), 0xdeadbec0, "BASE_LO after a partial write");
  b.expect_write(reg::ring(r, reg::kIrqEnable), 0xffffffff, kRespOkay, "IRQ_ENABLE");
  b.expect_read(reg::ring(r, reg::kIrqEnable), 3, "IRQ_ENABLE reserved bits");
  b.expect_write(reg::ring(r, reg::kIrqEnable), 0, kRespOkay, "IRQ_ENABLE");

  // enable rules
  b.expect_write(reg::ring(r, reg::kRingCtrl), reg::kEnable, kRespSlvErr, "enable with the ring area outside its window");
  b.expect_read(reg::ring(r, reg::kRingCtrl), 0, "CTRL after a refused enable");
  b.expect_write(reg::ring(r, reg::kRingCtrl), reg::kEnable | reg::kAbort, kRespSlvErr, "ENABLE and ABORT together");
  RingSetup setup = standard_ring(r, 3);
  b.configure_ring(r, setup);
  RingSetup tight = setup;
  tight.base = setup.win_limit - kDescBytes * 4;
  b.expect_write(reg::ring(r, reg::kBaseLo), uint32_t(tight.base), kRespOkay, "BASE_LO near the limit");
  b.expect_write(reg::ring(r, reg::kRingCtrl), reg::kEnable, kRespSlvErr, "enable with the ring area over the limit");
  b.expect_write(reg::ring(r, reg::kBaseLo), uint32_t(setup.win_limit - kDescBytes * 8), kRespOkay, "BASE_LO fit");
  b.expect_write(reg::ring(r, reg::kRingCtrl), reg::kEnable, kRespOkay, "enable with the ring area at the limit");
  b.expect_write(reg::ring(r, reg::kRingCtrl), 0, kRespOkay, "disable");
  b.configure_ring(r, setup);
  b.check(b.enable_ring(r) == kRespOkay, "enable");
  b.expect_read(reg::ring(r, reg::kRingCtrl), reg::kEnable, "CTRL while enabled");
  b.expect_read(reg::ring(r, reg::kRingStatus), 1, "STATUS while enabled and idle");
  for (uint16_t offset : {reg::kBaseLo, reg::kBaseHi, reg::kSize, reg::kWinBaseLo, reg::kWinBaseHi, reg::kWinLimitLo,
                          reg::kWinLimitHi, reg::kWeight})
    b.expect_write(reg::ring(r, offset), 2, kRespSlvErr, "RW(d) write while enabled");
  b.expect_read(reg::ring(r, reg::kSize), 3, "SIZE after a refused write");

  // doorbell rules
  b.check(b.enable_ring(r, false) == kRespOkay, "disable");
  b.expect_read(reg::ring(r, reg::kDoorbell), 0, "DOORBELL reads 0");
  b.expect_write(reg::ring(r, reg::kDoorbell), 9, kRespSlvErr, "DOORBELL past the entry count");
  b.expect_read(reg::ring(r, reg::kHead), 0, "HEAD after a refused doorbell");
  for (unsigned i = 0; i < 3; i++) place_rsa(b, r, 1, random_rsa(b.rng(), 1), kFlagIrq);
  b.check(b.doorbell(r, 3) == kRespOkay, "DOORBELL on a disabled ring");
  b.expect_read(reg::ring(r, reg::kHead), 3, "HEAD after a doorbell");
  for (unsigned q = 0; q < 4; q++) b.expect_read(reg::ring(q, reg::kDoorbell), 0, "DOORBELL reads 0");
  b.expect_read(reg::kCtrl, 0, "CTRL reads 0");
  b.expect_read(reg::ring(r, reg::kRingStatus), 3u << 16, "STATUS pending on a disabled ring");
  b.expect_write(reg::ring(r, reg::kDoorbell), 6, kRespSlvErr, "DOORBELL that would pass the entry count");
  b.expect_write(reg::ring(r, reg::kSize), 4, kRespSlvErr, "SIZE with descriptors pending");
  b.expect_read(reg::ring(r, reg::kHead), 3, "HEAD after a refused doorbell");
  b.check(b.enable_ring(r) == kRespOkay, "enable");
  b.wait_until([&] { return b.ring(r).fetch_next > 0; }, 2000);
  uint32_t busy = b.read(reg::ring(r, reg::kRingStatus));
  b.check((busy & 3) == 3, "ring STATUS 0x%08x during a job, enabled and busy expected", busy);
  b.wait_jobs(rsa_timeout(1, 3));
  b.expect_read(reg::ring(r, reg::kRingStatus), 1, "STATUS after the jobs");

  // interrupt status is write-one-to-clear and reads have no side effects
  b.expect_read(reg::ring(r, reg::kIrqStatus), reg::kIrqDone, "IRQ_STATUS");
  b.expect_read(reg::ring(r, reg::kIrqStatus), reg::kIrqDone, "IRQ_STATUS read twice");
  b.expect_write(reg::ring(r, reg::kIrqStatus), reg::kIrqError, kRespOkay, "IRQ_STATUS clear of a clear bit");
  b.expect_read(reg::ring(r, reg::kIrqStatus), reg::kIrqDone, "IRQ_STATUS");
  b.clear_irq(r, reg::kIrqDone);
  b.expect_read(reg::ring(r, reg::kIrqStatus), 0, "IRQ_STATUS after W1C");

  // counters clear on any write, control registers read zero
  b.check_counters();
  b.expect_write(reg::kErrcnt, 0x12345678, kRespOkay, "ERRCNT clear");
  b.expect_read(reg::kErrcnt, 0, "ERRCNT[0] after a write");

  // each zeroize request advances the slot's generation
  b.expect_write(reg::kSlotZeroize, 0x05, kRespOkay, "SLOT_ZEROIZE of slots 0 and 2");
  b.expect_read(reg::kSlotZeroize, 0, "SLOT_ZEROIZE reads 0");
  for (unsigned s = 0; s < 8; s++)
    b.expect_read(uint16_t(reg::kSlotStatus + 4 * s), s == 0 || s == 2 ? 1u << 16 : 0, "SLOT_STATUS after zeroize");
  b.expect_write(reg::kSlotZeroize, 0x100, kRespOkay, "SLOT_ZEROIZE ALL");
  b.expect_read(reg::kSlotZeroize, 0, "SLOT_ZEROIZE reads 0");
  for (unsigned s = 0; s < 8; s++)
    b.expect_read(uint16_t(reg::kSlotStatus + 4 * s), s == 0 || s == 2 ? 2u << 16 : 1u << 16,
                  "SLOT_STATUS after zeroize of every slot");
  b.expect_read(reg::kStatus, reg::kStatusZeroized | reg::kStatusDmaIdle, "STATUS at the end");
}

// the entropy stream does not touch RSA_PUBLIC, and key loads go ahead while it runs
void ports(Bench& b) {
  b.entropy().stall = 0.5;
  start(b);
  RsaJob plain = place_rsa(b, 0, 1, random_rsa(b.rng(), 1));
  run(b, 0, 1, rsa_timeout(1, 1));
  b.check(plain.job->code == kOk, "job with a stalling DRBG posted %s", code_name(plain.job->code));
  b.check(b.entropy().delivered.size() <= 32, "entropy port took %zu words without repeats, it buffers 32",
          b.entropy().delivered.size());

  // a class 4 RSA load cut to three key words fails, a P-256 scalar loads
  std::vector<uint64_t> short_load = {key_header(kKeyRsaCrt, 4), 0x1111222233334444ull, 0x5555666677778888ull,
                                      0x9999aaaabbbbccccull};
  std::vector<uint64_t> scalar = ecc_scalar_words(b.rng(), 1);
  b.keys().load(0, short_load);
  b.keys().load(3, scalar);
  b.entropy().stall = 0.5;
  b.entropy().repeat = 0.3;
  start(b);
  for (unsigned i = 0; i < 3; i++) {
    RsaJob job = place_rsa(b, 0, 1 + i, random_rsa(b.rng(), 1 + i));
    run(b, 0, 1, rsa_timeout(1 + i, 1));
    b.check(job.job->code == kOk, "job with a stalling DRBG posted %s", code_name(job.job->code));
  }
  b.wait_until([&] { return b.keys().idle(); }, 4 * reg::kZeroizeBound);
  size_t words = short_load.size() + scalar.size();
  b.check(b.keys().idle() && b.keys().accepted == words, "the key port accepted %llu of %zu words",
          (unsigned long long)b.keys().accepted, words);
  SlotModel slots;
  slots.failed(0);
  slots.loaded(3, kKeyEcc, 1);
  for (unsigned s = 0; s < kSlots; s++) {
    uint32_t value = b.read(uint16_t(reg::kSlotStatus + 4 * s));
    b.check((value & slots.mask(s)) == slots.status(s), "SLOT_STATUS[%u] 0x%08x, expected 0x%08x under mask 0x%08x", s,
            value, slots.status(s), slots.mask(s));
  }
  b.info("note: entropy words delivered with repeated words: %zu", b.entropy().delivered.size());

  // a DRBG that never delivers, then one that repeats every word, past the stall bound
  for (unsigned mode = 0; mode < 2; mode++) {
    b.entropy().stall = mode == 0 ? 1.0 : 0;
    b.entropy().repeat = mode == 1 ? 1.0 : 0;
    RsaJob job = place_rsa(b, 0, 2, random_rsa(b.rng(), 2));
    run(b, 0, 1, rsa_timeout(2, 1));
    b.check(job.job->code == kOk && job.job->span > kEntropyStallBound,
            "RSA_PUBLIC with a %s DRBG posted %s after %llu cycles", mode ? "repeating" : "silent",
            code_name(job.job->code), (unsigned long long)job.job->span);
  }
  b.check(b.entropy_buffer().flushes() > 100, "a DRBG repeating every word flushed the buffer %llu times",
          (unsigned long long)b.entropy_buffer().flushes());
  final_checks(b);
}

// random traffic on four small rings that wrap, with errors mixed in
void random_mix(Bench& b) {
  b.reset();
  b.wait_zeroized();
  std::mt19937_64& rng = b.rng();
  for (unsigned r = 0; r < 4; r++) {
    b.configure_ring(r, standard_ring(r, 3, 1 + unsigned(rng() % 4)));
    b.set_irq_enable(r, unsigned(rng() % 4));
    b.check(b.enable_ring(r) == kRespOkay, "ring %u enable", r);
  }
  auto place_random = [&](unsigned r) {
    unsigned cls = 1 + unsigned(rng() % 3);
    uint8_t flags = rng() % 2 ? kFlagIrq : 0;
    unsigned kind = unsigned(rng() % 10);
    if (kind == 7) {
      static const uint8_t opcodes[] = {0x00, kOpRsaPrivateCrt, kOpDhModexp, 0x14, 0x20, 0x99};
      place_early(b, r, opcodes[rng() % 6], uint8_t(1 + rng() % 4), flags);
      return;
    }
    RsaOperands op = random_rsa(rng, cls);
    if (kind == 5) {
      unsigned bad = unsigned(rng() % 3);
      if (bad == 0) op.modulus.back() &= 0xfe;
      if (bad == 1) op.message = op.modulus;
      if (bad == 2) op.exponent = exponent_bytes(2 * (rng() % 70000));
    }
    RsaJob job = place_rsa(b, r, cls, op, flags, 0, kind == 9);
    if (kind == 6) b.memory().faults.read[job.src0 + 16 * (rng() % (4 * cls))] = kRespSlvErr;
    if (kind == 8) {
      Descriptor d = job.job->desc;
      d.dst = b.ring(r).setup.win_limit - 16;
      uint8_t bytes[kDescBytes];
      d.pack(bytes);
      std::vector<uint8_t> raw(bytes, bytes + kCplOffset);
      b.put(job.job->desc_addr, raw);
      job.job->desc = d;
    }
  };

  for (unsigned phase = 0; phase < 2; phase++) {
    AxiMemoryConfig cfg = b.memory().config;
    cfg.read_latency = 1 + unsigned(rng() % 32);
    cfg.write_latency = 1 + unsigned(rng() % 32);
    cfg.ar_stall = cfg.aw_stall = cfg.w_stall = phase ? 0.25 : 0;
    b.memory().configure(cfg);
    b.axil().random_delays = phase == 1;
    b.check_spans = phase == 0;
    for (unsigned round = 0; round < 24; round++) {
      unsigned r = unsigned(rng() % 4);
      RingState& rs = b.ring(r);
      unsigned count = 1 + unsigned(rng() % 3);
      unsigned placed = 0;
      while (placed < count && rs.placed - rs.tail < rs.entries() - 1) {
        place_random(r);
        placed++;
      }
      if (placed) b.check(b.doorbell(r, placed) == kRespOkay, "ring %u doorbell of %u refused", r, placed);
      b.tick(unsigned(rng() % 4000));
    }
    b.wait_jobs(rsa_timeout(3, 80));
    b.info("phase %u: read latency %u, write latency %u, %zu jobs completed", phase, cfg.read_latency,
           cfg.write_latency, b.completed().size());
  }
  final_checks(b);
}

// two rings whose windows share a middle part
struct SharedWindows {
  uint64_t own0;
  uint64_t shared;
  uint64_t own1;
  uint64_t next0;
  uint64_t next_shared;
  uint64_t next1;
};

SharedWindows shared_windows(Bench& b, unsigned weight0 = 1, unsigned weight1 = 1) {
  b.reset();
  b.wait_zeroized();
  const uint64_t span = 0x10'0000;
  SharedWindows w;
  w.own0 = 0x0000'2000'0000ull;
  w.shared = w.own0 + span;
  w.own1 = w.shared + span;
  RingSetup r0;
  r0.win_base = w.own0;
  r0.win_limit = w.shared + span;
  r0.base = w.own0 + 0x100;
  r0.size_log2 = 4;
  r0.weight = weight0;
  RingSetup r1;
  r1.win_base = w.shared;
  r1.win_limit = w.own1 + span;
  r1.base = w.own1 + 0x200;
  r1.size_log2 = 4;
  r1.weight = weight1;
  b.configure_ring(0, r0);
  b.configure_ring(1, r1);
  for (unsigned r = 0; r < 2; r++) b.check(b.enable_ring(r) == kRespOkay, "ring %u enable", r);
  w.next0 = w.own0 + 0x1000;
  w.next_shared = w.shared + 0x1000;
  w.next1 = w.own1 + 0x1000;
  return w;
}

uint64_t take(uint64_t& next, uint64_t bytes) {
  uint64_t addr = next;
  next += (bytes + 0xff) / 0x100 * 0x100;
  return addr;
}

// each job's accesses stay in its own ring's window where the windows overlap
void overlap_windows(Bench& b) {
  SharedWindows w = shared_windows(b);
  for (unsigned round = 0; round < 3; round++) {
    std::vector<std::pair<Job*, uint8_t>> expected;
    for (unsigned i = 0; i < 3; i++) {
      unsigned cls = 1 + (i + round) % 2;
      RsaOperands op = random_rsa(b.rng(), cls);
      uint64_t key = take(w.next_shared, 64 * cls + 16);
      RsaJob a = place_rsa_at(b, 0, cls, op, take(w.next_shared, 64 * cls), key, take(w.next_shared, 64 * cls),
                              kFlagIrq);
      expected.push_back({a.job, kOk});
      RsaOperands message{random_rsa(b.rng(), cls).message, {}, {}};
      BIGNUM* n = from_bytes(op.modulus);
      BIGNUM* m = from_bytes(message.message);
      BN_CTX* ctx = BN_CTX_new();
      BN_nnmod(m, m, n, ctx);
      message.message = to_bytes(m, 64 * cls);
      BN_CTX_free(ctx);
      BN_free(n);
      BN_free(m);
      RsaJob shared_key = place_rsa_at(b, 1, cls, message, take(w.next1, 64 * cls), key,
                                       take(w.next_shared, 64 * cls), kFlagIrq);
      expected.push_back({shared_key.job, kOk});
      RsaJob own = place_rsa_at(b, 1, cls, op, take(w.next1, 64 * cls), take(w.next1, 64 * cls + 16),
                                take(w.next1, 64 * cls));
      expected.push_back({own.job, kOk});
    }
    unsigned cls = 1;
    RsaOperands op = random_rsa(b.rng(), cls);
    RsaJob foreign_key = place_rsa_at(b, 0, cls, op, take(w.next0, 64), take(w.next1, 80), take(w.next_shared, 64));
    expected.push_back({foreign_key.job, kBadPointer});
    RsaJob foreign_dst = place_rsa_at(b, 1, cls, op, take(w.next_shared, 64), take(w.next_shared, 80),
                                      take(w.next0, 64));
    expected.push_back({foreign_dst.job, kBadPointer});
    RsaJob edge = place_rsa_at(b, 1, cls, op, w.shared, take(w.next_shared, 80), take(w.next1, 64));
    expected.push_back({edge.job, kOk});
    RsaJob below = place_rsa_at(b, 1, cls, op, w.shared - 64, take(w.next_shared, 80), take(w.next1, 64));
    expected.push_back({below.job, kBadPointer});

    b.doorbell(0, 4);
    b.doorbell(1, 9);
    b.wait_jobs(rsa_timeout(2, 13));
    for (auto& [job, code] : expected)
      b.check(job->done && job->code == code, "round %u ring %u job %u posted %s, expected %s", round, job->ring,
              job->k, code_name(job->code), code_name(code));
  }
  final_checks(b);
}

// the grant order follows the weights of the rings that are busy
void wrr_partial(Bench& b) {
  b.reset();
  b.wait_zeroized();
  const unsigned weights[4] = {4, 3, 1, 2};
  for (unsigned r = 0; r < 4; r++) {
    b.configure_ring(r, standard_ring(r, 6, weights[r]));
    b.check(b.enable_ring(r) == kRespOkay, "ring %u enable", r);
  }
  for (unsigned i = 0; i < 30; i++) {
    place_early(b, 1, kOpEcdsaSign, 4);
    place_early(b, 3, 0x7f, 1);
  }
  b.doorbell(3, 30);
  b.doorbell(1, 30);
  b.wait_jobs(60 * 2000);

  // runs of 3 then 2 while both rings were busy
  const std::vector<unsigned>& order = b.fetch_order();
  b.check(order.size() == 60, "%zu fetches, expected 60", order.size());
  size_t index = 0;
  while (index < order.size() && order[index] == order[0]) index++;
  unsigned runs = 0;
  while (index < order.size()) {
    unsigned r = order[index];
    size_t length = 0;
    while (index + length < order.size() && order[index + length] == r) length++;
    if (index + length >= order.size()) break;
    b.check(length == weights[r], "ring %u granted %zu fetches in a row, weight %u", r, length, weights[r]);
    runs++;
    index += length;
  }
  b.check(runs >= 10, "only %u complete runs", runs);
  b.check(b.schedule_checks() == order.size(), "%llu of %zu grants checked against the round-robin",
          (unsigned long long)b.schedule_checks(), order.size());

  // ring 2 alone, then ring 0 and ring 2
  for (unsigned i = 0; i < 6; i++) place_early(b, 2, 0x7f, 1);
  b.doorbell(2, 6);
  b.wait_jobs(20000);
  for (unsigned i = 0; i < 12; i++) {
    place_early(b, 0, 0x7f, 1);
    place_early(b, 2, kOpX25519, 2);
  }
  b.doorbell(2, 12);
  b.doorbell(0, 12);
  b.wait_jobs(30 * 2000);
  b.check(b.schedule_checks() == b.fetch_order().size(), "%llu of %zu grants checked against the round-robin",
          (unsigned long long)b.schedule_checks(), b.fetch_order().size());
  final_checks(b);
}

// rings that become busy, idle or disabled while others are served
void wrr_midrun(Bench& b) {
  b.reset();
  b.wait_zeroized();
  const unsigned weights[4] = {2, 3, 4, 1};
  for (unsigned r = 0; r < 4; r++) b.configure_ring(r, standard_ring(r, 6, weights[r]));
  for (unsigned r : {1u, 3u}) b.check(b.enable_ring(r) == kRespOkay, "ring %u enable", r);
  for (unsigned i = 0; i < 40; i++) {
    place_early(b, 1, 0x7f, 1);
    place_early(b, 3, kOpEcdsaSign, 4);
  }
  for (unsigned i = 0; i < 20; i++) {
    place_early(b, 0, kOpEcdh, 4);
    place_early(b, 2, 0x7f, 1);
  }
  b.doorbell(1, 40);
  b.doorbell(3, 40);
  b.doorbell(2, 20);
  auto fetched = [&] { return b.fetch_order().size(); };
  b.wait_until([&] { return fetched() >= 8; }, 20000);
  b.doorbell(0, 10);
  b.check(b.enable_ring(0) == kRespOkay, "ring 0 enable");
  b.wait_until([&] { return fetched() >= 25; }, 20000);
  b.check(b.enable_ring(2) == kRespOkay, "ring 2 enable");
  b.wait_until([&] { return fetched() >= 45; }, 20000);
  b.check(b.enable_ring(1, false) == kRespOkay, "ring 1 disable");
  b.wait_until([&] { return fetched() >= 60; }, 20000);
  b.doorbell(0, 10);
  b.check(b.enable_ring(1) == kRespOkay, "ring 1 enable");
  b.wait_jobs(120 * 2000);

  // a place for the newly busy ring within one round of the others
  const std::vector<unsigned>& order = b.fetch_order();
  b.check(order.size() == 120, "%zu fetches, expected 120", order.size());
  b.check(b.schedule_checks() == order.size(), "%llu of %zu grants checked against the round-robin",
          (unsigned long long)b.schedule_checks(), order.size());
  unsigned seen[4] = {};
  for (unsigned r : order) seen[r]++;
  b.check(seen[0] == 20 && seen[1] == 40 && seen[2] == 20 && seen[3] == 40, "fetches per ring %u %u %u %u", seen[0],
          seen[1], seen[2], seen[3]);
  final_checks(b);
}

// jobs in flight at an engine abort run again once their rings are enabled
void engine_abort_reenable(Bench& b) {
  AxiMemoryConfig cfg = b.memory().config;
  cfg.read_latency = 32;
  cfg.write_latency = 32;
  b.memory().configure(cfg);
  start(b, 2);
  b.set_irq_enable(0, reg::kIrqDone | reg::kIrqError);
  for (unsigned round = 0; round < 3; round++) {
    std::vector<Job*> jobs;
    RsaJob lead = place_rsa(b, 0, 2, random_rsa(b.rng(), 2), kFlagIrq);
    jobs.push_back(lead.job);
    jobs.push_back(place_rsa(b, 1, 1, random_rsa(b.rng(), 1), kFlagIrq).job);
    jobs.push_back(place_rsa(b, 0, 1, random_rsa(b.rng(), 1)).job);
    jobs.push_back(place_early(b, 0, 0x55, 1, kFlagIrq));
    b.doorbell(0, 3);
    b.doorbell(1, 1);
    b.wait_until([&] { return lead.job->fetched && b.in_flight().size() == 2; }, 3000);
    uint64_t writes = b.memory().write_bursts();
    if (round == 0)
      b.wait_until([&] { return b.memory().reads_outstanding() >= 2; }, 2000);
    else if (round == 1)
      b.wait_until([&] { return b.memory().write_bursts() > writes; }, rsa_timeout(2, 1));
    else
      b.tick(2500);
    std::vector<Job*> flying(b.in_flight().begin(), b.in_flight().end());
    b.check(flying.size() == 2, "round %u: %zu jobs in flight at the engine abort", round, flying.size());
    uint32_t tail[2] = {b.ring(0).tail, b.ring(1).tail};
    b.engine_abort();
    bool idle = b.wait_until(
        [&] {
          uint32_t status = b.read(reg::kStatus);
          return !(status & reg::kStatusAborting) && (status & reg::kStatusDmaIdle);
        },
        20000);
    b.check(idle, "round %u: ABORTING did not clear with DMA_IDLE set", round);
    for (unsigned r = 0; r < 2; r++) {
      b.check(b.ring(r).tail == tail[r], "round %u: ring %u posted a record after the engine abort", round, r);
      b.expect_read(reg::ring(r, reg::kTail), tail[r] & 0xffff, "TAIL after the engine abort");
      b.expect_read(reg::ring(r, reg::kRingStatus), ((b.ring(r).head - tail[r]) & 0xffff) << 16,
                    "ring STATUS after the engine abort");
    }
    b.engine_abort_settled();
    for (unsigned r = 0; r < 2; r++) b.check(b.enable_ring(r) == kRespOkay, "round %u: ring %u enable", round, r);
    b.wait_jobs(rsa_timeout(2, 4));
    for (Job* job : flying)
      b.check(job->done && job->code == job->pred.code && job->pred.code == kOk,
              "round %u: ring %u job %u in flight at the abort posted %s on its second run", round, job->ring, job->k,
              code_name(job->code));
    for (Job* job : jobs) b.check(job->done, "round %u: ring %u job %u never completed", round, job->ring, job->k);
    final_checks(b);
  }
}

// any write clears one counter and leaves the others
void errcnt_clear(Bench& b) {
  start(b);
  auto batch = [&] {
    place_rsa(b, 0, 1, random_rsa(b.rng(), 1));
    place_early(b, 0, 0x21, 1);
    place_early(b, 0, kOpEcdh, 0);
    RsaOperands bad = random_rsa(b.rng(), 1);
    bad.modulus.back() &= 0xfe;
    place_rsa(b, 0, 1, bad);
    place_rsa(b, 0, 1, random_rsa(b.rng(), 1));
    b.doorbell(0, 5);
    b.wait_jobs(rsa_timeout(1, 5));
  };
  batch();
  b.check_counters();
  for (unsigned code : {unsigned(kOk), unsigned(kBadOpcode)}) {
    b.check(b.errcnt(code) > 0, "ERRCNT[0x%02x] has nothing to clear", code);
    b.check(b.clear_errcnt(code, 0, 0x3) == kRespSlvErr, "ERRCNT[0x%02x] write with strobes 0x3 accepted", code);
    b.check_counters();
  }
  const unsigned cleared[] = {kOk, kBadOpcode, kBadModulus, kUnsupported, kCplBus, kAborted};
  for (unsigned code : cleared) {
    b.check(b.clear_errcnt(code, uint32_t(b.rng()())) == kRespOkay, "ERRCNT[0x%02x] clear refused", code);
    b.expect_read(uint16_t(reg::kErrcnt + 4 * code), 0, "ERRCNT after a write");
    b.check_counters();
    if (code == kBadOpcode) batch();
  }
  batch();
  b.check(b.clear_errcnt(kOk, 0) == kRespOkay, "ERRCNT write of 0 refused");
  b.check(b.clear_errcnt(kUnsupported, 0xffffffff) == kRespOkay, "ERRCNT write of all ones refused");
  b.expect_read(reg::kErrcnt + 4 * kUnsupported, 0, "ERRCNT after a write of all ones");
  b.expect_read(reg::kErrcnt + 4 * kOk, 0, "ERRCNT after a write of 0");
  b.expect_write(reg::kErrcnt + 4 * kCodes, 0, kRespSlvErr, "write past the last counter");
  batch();
  b.check_counters();
  final_checks(b);
}

// the message of each job is the result of the job ahead on the other ring
void chained_overlap(Bench& b) {
  SharedWindows w = shared_windows(b);
  for (unsigned cls : {1u, 2u, 3u}) {
    RsaOperands op = random_rsa(b.rng(), cls, 65537);
    uint64_t key0 = take(w.next0, 64 * cls + 16);
    uint64_t key1 = take(w.next1, 64 * cls + 16);
    RsaJob first = place_rsa_at(b, 0, cls, op, take(w.next0, 64 * cls), key0, take(w.next_shared, 64 * cls));
    b.put(key1, b.get(key0, 64 * cls + 16));
    std::vector<Job*> chain{first.job};
    uint64_t message = first.dst;
    for (unsigned i = 1; i < 6; i++) {
      unsigned r = i % 2;
      RsaOperands carried{{}, {}, {}};
      uint64_t dst = i % 3 == 2 ? message : take(w.next_shared, 64 * cls);
      RsaJob next = place_rsa_at(b, r, cls, carried, message, r ? key1 : key0, dst);
      chain.push_back(next.job);
      message = next.dst;
    }
    b.doorbell(0, 3);
    b.doorbell(1, 3);
    b.wait_jobs(rsa_timeout(cls, 6));
    for (Job* job : chain)
      b.check(job->done && job->code == kOk, "class %u ring %u job %u of the chain posted %s", cls, job->ring, job->k,
              code_name(job->code));
  }
  final_checks(b);
}

// entropy words keep flowing during RSA jobs and never reach the bus
void entropy_scan(Bench& b) {
  b.entropy().repeat = 0.4;
  b.entropy().stall = 0.1;
  start(b, 2);
  size_t before = b.entropy().delivered.size();
  uint64_t beats = b.memory().write_beats();
  for (unsigned i = 0; i < 8; i++) place_rsa(b, i % 2, 1 + i % 4, random_rsa(b.rng(), 1 + i % 4), kFlagIrq);
  b.doorbell(0, 4);
  b.doorbell(1, 4);
  size_t during = 0;
  b.wait_until([&] { return b.completed().size() >= 4; }, rsa_timeout(4, 8));
  during = b.entropy().delivered.size() - before;
  b.wait_jobs(rsa_timeout(4, 8));
  size_t words = b.entropy().delivered.size() - before;
  b.check(during > 10 * kEntropyDepth, "only %zu entropy words taken during the jobs", during);
  b.check(b.entropy_buffer().flushes() > 10, "only %llu repeated-word flushes",
          (unsigned long long)b.entropy_buffer().flushes());
  b.check(b.memory().write_beats() - beats >= 8 * 4, "only %llu write beats scanned",
          (unsigned long long)(b.memory().write_beats() - beats));
  unsigned ok = 0;
  for (Job* job : b.completed()) ok += job->code == kOk;
  b.check(ok == 8, "%u of 8 jobs succeeded with entropy flowing", ok);
  b.info("entropy words %zu, flushes %llu, write beats scanned %llu", words,
         (unsigned long long)b.entropy_buffer().flushes(), (unsigned long long)(b.memory().write_beats() - beats));
  final_checks(b);
}

// back-to-back jobs at both latency bounds, then with backpressure on every channel
void back_to_back(Bench& b) {
  start(b, 2, 5);
  unsigned expected = 0;
  for (unsigned latency : {1u, 32u}) {
    for (unsigned pressure = 0; pressure < 2; pressure++) {
      AxiMemoryConfig cfg = b.memory().config;
      cfg.read_latency = latency;
      cfg.write_latency = latency;
      double p = pressure ? 0.3 : 0;
      cfg.ar_stall = cfg.aw_stall = cfg.w_stall = cfg.r_stall = cfg.b_stall = p;
      b.memory().configure(cfg);
      b.axil().random_delays = pressure;
      b.check_spans = !pressure;
      for (unsigned i = 0; i < 6; i++)
        place_rsa(b, 0, 1 + i % 3, random_rsa(b.rng(), 1 + i % 3), i % 2 ? kFlagIrq : 0, 0, i == 3);
      for (unsigned i = 0; i < 3; i++) place_rsa(b, 1, 2 - i % 2, random_rsa(b.rng(), 2 - i % 2));
      place_early(b, 1, 0x66, 1);
      b.doorbell(0, 6);
      b.doorbell(1, 4);
      b.wait_jobs(rsa_timeout(3, 10) * (pressure ? 3 : 1));
      expected += 9;
      unsigned ok = 0;
      for (Job* job : b.completed()) ok += job->code == kOk;
      b.check(ok == expected, "latency %u backpressure %u: %u of %u jobs succeeded", latency, pressure, ok, expected);
    }
  }
  b.check_spans = true;
  final_checks(b);
}

// reset while one ring's job runs and the others wait, then a register access in the first cycle
void reset_midjob(Bench& b) {
  for (unsigned r = 0; r < 4; r++) {
    start(b, 4);
    RsaJob running = place_rsa(b, r, 3, random_rsa(b.rng(), 3));
    std::vector<Job*> queued;
    for (unsigned q = 0; q < 4; q++)
      if (q != r) queued.push_back(place_rsa(b, q, 1, random_rsa(b.rng(), 1)).job);
    b.doorbell(r, 1);
    b.wait_until([&] { return running.job->fetched; }, 2000);
    b.tick(400 + 700 * r);
    for (unsigned q = 0; q < 4; q++)
      if (q != r) b.doorbell(q, 1);
    b.tick(300);
    b.check(!running.job->done && b.in_flight().size() == 2, "ring %u: job not running with work queued", r);

    b.assert_reset();
    b.tick(2 + r);
    b.release_reset();
    uint64_t first = b.reset_release();
    if (r % 2 == 0)
      b.axil().start_read(reg::ring(r, reg::kHead));
    else
      b.axil().start_write(reg::ring(r, reg::kWeight), 7);
    b.tick();
    while (b.axil().busy() && b.cycle() < first + 100) b.tick();
    if (r % 2 == 0) {
      b.check(b.axil().read_accept_cycle == first, "ring %u: read in the first cycle after reset accepted at +%llu", r,
              (unsigned long long)(b.axil().read_accept_cycle - first));
      b.check(b.axil().read_resp == kRespOkay && b.axil().read_data == 0, "ring %u: HEAD after reset 0x%08x resp %u",
              r, b.axil().read_data, b.axil().read_resp);
    } else {
      b.check(b.axil().write_accept_cycle == first, "ring %u: write in the first cycle after reset accepted at +%llu",
              r, (unsigned long long)(b.axil().write_accept_cycle - first));
      b.check(b.axil().write_resp == kRespOkay, "ring %u: WEIGHT write after reset answered %u", r,
              b.axil().write_resp);
      b.expect_read(reg::ring(r, reg::kWeight), 7, "WEIGHT written in the first cycle after reset");
    }
    for (unsigned q = 0; q < 4; q++) {
      b.expect_read(reg::ring(q, reg::kHead), 0, "HEAD after reset");
      b.expect_read(reg::ring(q, reg::kTail), 0, "TAIL after reset");
      b.expect_read(reg::ring(q, reg::kRingStatus), 0, "ring STATUS after reset");
      b.expect_read(reg::ring(q, reg::kIrqStatus), 0, "IRQ_STATUS after reset");
    }
    b.check(b.memory().reads_outstanding() == 0 && b.memory().writes_outstanding() == 0, "bursts survived reset");
    b.wait_zeroized();
    b.check(b.memory().last_request_cycle() < first, "ring %u: bus request after reset", r);
    b.check_counters();

    b.configure_ring(r, standard_ring(r));
    b.check(b.enable_ring(r) == kRespOkay, "ring %u enable after reset", r);
    RsaJob again = place_rsa(b, r, 1, random_rsa(b.rng(), 1), kFlagIrq);
    run(b, r, 1, rsa_timeout(1, 1));
    b.check(again.job->code == kOk, "ring %u: job after reset posted %s", r, code_name(again.job->code));
    final_checks(b);
  }
}

// measured span of each class next to the model
void rsa_public_cycles(Bench& b) {
  start(b);
  b.info("%-6s %-6s %-10s %-10s", "class", "bits", "measured", "model");
  for (unsigned cls = 1; cls <= 8; cls++) {
    RsaJob job = place_rsa(b, 0, cls, random_rsa(b.rng(), cls));
    run(b, 0, 1, rsa_timeout(cls, 1));
    b.info("%-6u %-6u %-10llu %-10llu", cls, 512 * cls, (unsigned long long)job.job->span,
           (unsigned long long)timing::rsa_public_span(cls));
  }
}

}  // namespace

const std::vector<TestCase>& test_cases() {
  static const std::vector<TestCase> cases = {
      {"rsa-classes", nullptr, rsa_classes},
      {"rsa-chosen", nullptr, rsa_chosen},
      {"rsa-malformed", nullptr, rsa_malformed},
      {"decoder", nullptr, [](Bench& b) { decoder(b, 2); }},
      {"decoder-all-classes", nullptr, [](Bench& b) { decoder(b, 8); }},
      {"bus-errors", nullptr, bus_errors},
      {"desc-bus", nullptr, desc_bus},
      {"rings", nullptr, rings},
      {"interrupts", nullptr, interrupts},
      {"ordering", nullptr, ordering},
      {"chained", nullptr, chained},
      {"latency", nullptr, latency},
      {"ring-abort", nullptr, ring_abort},
      {"engine-abort", nullptr, engine_abort},
      {"reset", nullptr, reset_test},
      {"registers", nullptr, registers},
      {"ports", nullptr, ports},
      {"random-mix", nullptr, random_mix},
      {"overlap-windows", nullptr, overlap_windows},
      {"wrr-partial", nullptr, wrr_partial},
      {"wrr-midrun", nullptr, wrr_midrun},
      {"engine-abort-reenable", nullptr, engine_abort_reenable},
      {"errcnt-clear", nullptr, errcnt_clear},
      {"chained-overlap", nullptr, chained_overlap},
      {"entropy-scan", nullptr, entropy_scan},
      {"back-to-back", nullptr, back_to_back},
      {"reset-midjob", nullptr, reset_midjob},
      {"rsa-public-cycles", nullptr, rsa_public_cycles},
  };
  return cases;
}

std::vector<TestCase> all_test_cases() {
  std::vector<TestCase> all = test_cases();
  for (const TestCase& test : private_test_cases()) all.push_back(test);
  for (const TestCase& test : key_test_cases()) all.push_back(test);
  for (const TestCase& test : ecc_test_cases()) all.push_back(test);
  for (const TestCase& test : ecdsa_test_cases()) all.push_back(test);
  for (const TestCase& test : span_test_cases()) all.push_back(test);
  for (const TestCase& test : abort_test_cases()) all.push_back(test);
  for (const TestCase& test : upset_test_cases()) all.push_back(test);
  for (const TestCase& test : dma_upset_test_cases()) all.push_back(test);
  for (const TestCase& test : job_upset_test_cases()) all.push_back(test);
  for (const TestCase& test : rules_pair_test_cases()) all.push_back(test);
  for (const TestCase& test : rules_zeroize_test_cases()) all.push_back(test);
  for (const TestCase& test : abort_sweep_test_cases()) all.push_back(test);
  for (const TestCase& test : alarm_record_test_cases()) all.push_back(test);
  for (const TestCase& test : abort_banks_test_cases()) all.push_back(test);
#ifdef RPK_WELCH_BUILD
  for (const TestCase& test : welch_test_cases()) all.push_back(test);
#endif
  return all;
}

}  // namespace rpk
