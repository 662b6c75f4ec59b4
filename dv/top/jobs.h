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

// private operations, big-endian fields as the key blocks hold them
struct CrtKey {
  unsigned cls = 1;
  uint64_t e = 65537;
  std::vector<uint8_t> p, q, dp, dq, qinv, n, d;
};

struct CrtKeyOptions {
  bool short_modulus = false;
  bool p_below_q = false;
  bool sparse_exponents = false;
  uint64_t e = 65537;
};

struct DhKey {
  unsigned cls = 1;
  std::vector<uint8_t> prime, x;
};

struct PrivateJob {
  Job* job = nullptr;
  unsigned cls = 1;
  uint64_t src0 = 0;
  uint64_t keyptr = 0;
  uint64_t dst = 0;
  Field pair;
};

BIGNUM* random_below(std::mt19937_64& rng, const BIGNUM* limit);
CrtKey make_crt_key(std::mt19937_64& rng, unsigned cls, const CrtKeyOptions& options = CrtKeyOptions());
std::vector<uint8_t> crt_pair(const CrtKey& key, const BIGNUM* r);
std::vector<uint8_t> crt_pair_random(std::mt19937_64& rng, const CrtKey& key);
std::vector<uint8_t> crt_pair_with_am(const CrtKey& key, const BIGNUM* am);
std::vector<uint8_t> crt_block(const CrtKey& key, const std::vector<uint8_t>& pair);
std::vector<uint8_t> crt_expected(const CrtKey& key, const std::vector<uint8_t>& message);
bool dh_prime(unsigned cls, std::vector<uint8_t>* prime);
DhKey make_dh_key(std::mt19937_64& rng, unsigned cls);
std::vector<uint8_t> dh_pair(const DhKey& key, const BIGNUM* r);
std::vector<uint8_t> dh_pair_random(std::mt19937_64& rng, const DhKey& key);
std::vector<uint8_t> dh_block(const DhKey& key, const std::vector<uint8_t>& pair);
std::vector<uint8_t> montgomery(const std::vector<uint8_t>& value, const std::vector<uint8_t>& modulus, bool into);

PrivateJob place_private(Bench& bench, unsigned r, uint8_t opcode, unsigned cls, const std::vector<uint8_t>& message,
                         const std::vector<uint8_t>& block, uint8_t flags = kFlagKeyInline);
PrivateJob place_private_at(Bench& bench, unsigned r, uint8_t opcode, unsigned cls, uint64_t src0, uint64_t keyptr,
                            uint64_t dst, const std::vector<uint8_t>& message, const std::vector<uint8_t>& block,
                            uint8_t flags = kFlagKeyInline);
uint64_t private_timeout(unsigned cls, unsigned jobs);

}  // namespace rpk
