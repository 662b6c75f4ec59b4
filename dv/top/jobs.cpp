#include "jobs.h"

namespace rpk {

std::vector<uint8_t> to_bytes(const BIGNUM* value, size_t bytes) {
  std::vector<uint8_t> out(bytes);
  BN_bn2binpad(value, out.data(), int(bytes));
  return out;
}

BIGNUM* from_bytes(const std::vector<uint8_t>& bytes) { return BN_bin2bn(bytes.data(), int(bytes.size()), nullptr); }

std::vector<uint8_t> exponent_bytes(uint64_t e) {
  std::vector<uint8_t> out(16, 0);
  for (int i = 0; i < 8; i++) out[15 - i] = uint8_t(e >> (8 * i));
  return out;
}

static BIGNUM* random_bits(std::mt19937_64& rng, unsigned bits) {
  std::vector<uint8_t> bytes((bits + 7) / 8);
  for (auto& byte : bytes) byte = uint8_t(rng());
  BIGNUM* value = from_bytes(bytes);
  BN_mask_bits(value, int(bits));
  return value;
}

BIGNUM* random_modulus(std::mt19937_64& rng, unsigned bits) {
  BIGNUM* n = random_bits(rng, bits);
  BN_set_bit(n, int(bits - 1));
  BN_set_bit(n, 0);
  return n;
}

RsaOperands rsa_with(const BIGNUM* n, const BIGNUM* m, uint64_t e, unsigned cls) {
  RsaOperands op;
  op.modulus = to_bytes(n, 64 * cls);
  op.message = to_bytes(m, 64 * cls);
  op.exponent = exponent_bytes(e);
  return op;
}

RsaOperands random_rsa(std::mt19937_64& rng, unsigned cls, uint64_t e) {
  BIGNUM* n = random_modulus(rng, 512 * cls);
  BIGNUM* m = random_bits(rng, 512 * cls);
  BN_CTX* ctx = BN_CTX_new();
  BN_nnmod(m, m, n, ctx);
  BN_CTX_free(ctx);
  if (e == 0) e = (rng() % 2) ? 65537 : ((rng() % ((1u << 17) - 3)) | 1) + 2;
  RsaOperands op = rsa_with(n, m, e, cls);
  BN_free(n);
  BN_free(m);
  return op;
}

// ring r gets a 16 MiB window, ring 3 above 4 GiB so the high halves are used
RingSetup standard_ring(unsigned r, unsigned size_log2, unsigned weight) {
  RingSetup setup;
  setup.win_base = r == 3 ? 0x00ab'c000'0000ull : 0x0000'1000'0000ull + 0x0100'0000ull * r;
  setup.win_limit = setup.win_base + 0x0100'0000ull;
  setup.base = setup.win_base + 0x40 * 4;
  setup.size_log2 = size_log2;
  setup.weight = weight;
  return setup;
}

void start(Bench& bench, unsigned rings, unsigned size_log2) {
  bench.reset();
  bench.wait_zeroized();
  for (unsigned r = 0; r < rings; r++) {
    bench.configure_ring(r, standard_ring(r, size_log2));
    bench.check(bench.enable_ring(r) == kRespOkay, "ring %u enable refused", r);
  }
}

RsaJob place_rsa(Bench& bench, unsigned r, unsigned cls, const RsaOperands& operands, uint8_t flags, uint32_t tag,
                 bool cross_page) {
  uint64_t src0 = bench.alloc(r, 64 * cls, cross_page);
  uint64_t src1 = bench.alloc(r, 64 * cls + 16, cross_page);
  uint64_t dst = bench.alloc(r, 64 * cls, cross_page);
  RsaJob job = place_rsa_at(bench, r, cls, operands, src0, src1, dst, flags);
  if (tag) {
    job.job->desc.tag = tag;
    uint8_t bytes[kDescBytes];
    job.job->desc.pack(bytes);
    bench.put(job.job->desc_addr, std::vector<uint8_t>(bytes, bytes + kCplOffset));
  }
  return job;
}

// operands at chosen addresses, a message or key left empty keeps what memory holds
RsaJob place_rsa_at(Bench& bench, unsigned r, unsigned cls, const RsaOperands& operands, uint64_t src0, uint64_t src1,
                    uint64_t dst, uint8_t flags) {
  RsaJob job;
  job.src0 = src0;
  job.src1 = src1;
  job.dst = dst;
  std::vector<uint8_t> key = operands.modulus;
  key.insert(key.end(), operands.exponent.begin(), operands.exponent.end());
  if (!operands.message.empty()) bench.put(job.src0, operands.message);
  if (!operands.modulus.empty()) bench.put(job.src1, key);
  std::vector<uint8_t> stale(64 * cls);
  for (auto& byte : stale) byte = uint8_t(bench.rng()());
  bench.put(job.dst, stale);

  Descriptor desc;
  desc.opcode = kOpRsaPublic;
  desc.cls = uint8_t(cls);
  desc.flags = flags;
  desc.tag = uint32_t(bench.rng()());
  desc.src0 = job.src0;
  desc.src1 = job.src1;
  desc.dst = job.dst;
  job.job = bench.place(r, desc);
  return job;
}

Job* place_early(Bench& bench, unsigned r, uint8_t opcode, uint8_t cls, uint8_t flags, uint32_t tag) {
  Descriptor desc;
  desc.opcode = opcode;
  desc.cls = cls;
  desc.flags = flags;
  desc.tag = tag ? tag : uint32_t(bench.rng()());
  uint64_t area = bench.alloc(r, 4096);
  desc.keyptr = area;
  desc.src0 = area + 0x400;
  desc.src1 = area + 0x500;
  desc.src2 = area + 0x600;
  desc.dst = area + 0x700;
  return bench.place(r, desc);
}

bool run(Bench& bench, unsigned r, unsigned count, uint64_t timeout) {
  uint8_t resp = bench.doorbell(r, count);
  bench.check(resp == kRespOkay, "ring %u doorbell of %u answered %u", r, count, resp);
  return bench.wait_jobs(timeout);
}

uint64_t rsa_timeout(unsigned cls, unsigned jobs) { return (timing::rsa_public_span(cls) * 2 + 4000) * jobs; }

}  // namespace rpk
