#pragma once

#include <openssl/bn.h>

#include <cstdint>
#include <vector>

#include "bench.h"

namespace rpk {

struct RsaOperands {
  std::vector<uint8_t> message;
  std::vector<uint8_t> modulus;
  std::vector<uint8_t> exponent;
};

struct RsaJob {
  Job* job = nullptr;
  uint64_t src0 = 0;
  uint64_t src1 = 0;
  uint64_t dst = 0;
};

std::vector<uint8_t> to_bytes(const BIGNUM* value, size_t bytes);
BIGNUM* from_bytes(const std::vector<uint8_t>& bytes);
std::vector<uint8_t> exponent_bytes(uint64_t e);
BIGNUM* random_modulus(std::mt19937_64& rng, unsigned bits);
RsaOperands random_rsa(std::mt19937_64& rng, unsigned cls, uint64_t e = 0);
RsaOperands rsa_with(const BIGNUM* n, const BIGNUM* m, uint64_t e, unsigned cls);

RingSetup standard_ring(unsigned r, unsigned size_log2 = 4, unsigned weight = 1);
void start(Bench& bench, unsigned rings = 1, unsigned size_log2 = 4);
RsaJob place_rsa(Bench& bench, unsigned r, unsigned cls, const RsaOperands& operands, uint8_t flags = 0,
                 uint32_t tag = 0, bool cross_page = false);
RsaJob place_rsa_at(Bench& bench, unsigned r, unsigned cls, const RsaOperands& operands, uint64_t src0, uint64_t src1,
                    uint64_t dst, uint8_t flags = 0);
Job* place_early(Bench& bench, unsigned r, uint8_t opcode, uint8_t cls, uint8_t flags = 0, uint32_t tag = 0);
bool run(Bench& bench, unsigned r, unsigned count, uint64_t timeout);
uint64_t rsa_timeout(unsigned cls, unsigned jobs);

}  // namespace rpk
