#include "rpk_model.h"

#include <openssl/bn.h>

#include <algorithm>

namespace rpk {

const char* code_name(unsigned code) {
  static const char* names[kCodes] = {
      "OK",           "BAD_OPCODE",  "BAD_CLASS",     "BAD_FLAGS",     "BAD_POINTER",  "DESC_BUS",
      "READ_BUS",     "WRITE_BUS",   "BAD_MODULUS",   "BAD_OPERAND",   "BAD_EXPONENT", "BAD_POINT",
      "BAD_SCALAR",   "BAD_SIGNATURE", "KEY_SLOT",    "CHECK_FAILED",  "ENTROPY_STALL", "ENTROPY_FAIL",
      "ABORTED",      "FAULT",       "INTEGRITY",     "UNSUPPORTED",   "CPL_BUS"};
  return code < kCodes ? names[code] : "UNDEFINED";
}

static uint64_t get_le(const uint8_t* bytes, unsigned count) {
  uint64_t value = 0;
  for (unsigned i = 0; i < count; i++) value |= uint64_t(bytes[i]) << (8 * i);
  return value;
}

static void put_le(uint8_t* bytes, uint64_t value, unsigned count) {
  for (unsigned i = 0; i < count; i++) bytes[i] = uint8_t(value >> (8 * i));
}

void Descriptor::pack(uint8_t* bytes) const {
  std::fill(bytes, bytes + kDescBytes, 0);
  bytes[0] = opcode;
  bytes[1] = cls;
  bytes[2] = flags;
  bytes[3] = slot;
  put_le(bytes + 4, tag, 4);
  put_le(bytes + 8, keyptr, 8);
  put_le(bytes + 16, src0, 8);
  put_le(bytes + 24, src1, 8);
  put_le(bytes + 32, src2, 8);
  put_le(bytes + 40, dst, 8);
}

Descriptor Descriptor::unpack(const uint8_t* bytes) {
  Descriptor desc;
  desc.opcode = bytes[0];
  desc.cls = bytes[1];
  desc.flags = bytes[2];
  desc.slot = bytes[3];
  desc.tag = uint32_t(get_le(bytes + 4, 4));
  desc.keyptr = get_le(bytes + 8, 8);
  desc.src0 = get_le(bytes + 16, 8);
  desc.src1 = get_le(bytes + 24, 8);
  desc.src2 = get_le(bytes + 32, 8);
  desc.dst = get_le(bytes + 40, 8);
  return desc;
}

void CompletionRecord::pack(uint8_t* bytes) const {
  std::fill(bytes, bytes + kBeatBytes, 0);
  bytes[0] = done;
  bytes[1] = code;
  put_le(bytes + 2, seq, 2);
  put_le(bytes + 4, tag, 4);
}

CompletionRecord CompletionRecord::unpack(const uint8_t* bytes) {
  CompletionRecord record;
  record.done = bytes[0];
  record.code = bytes[1];
  record.seq = uint16_t(get_le(bytes + 2, 2));
  record.tag = uint32_t(get_le(bytes + 4, 4));
  return record;
}

bool BusFaults::read_error(const Field& field) const {
  auto it = read.lower_bound(field.addr);
  return it != read.end() && it->first < field.end();
}

bool BusFaults::write_error(const Field& field) const {
  auto it = write.lower_bound(field.addr);
  return it != write.end() && it->first < field.end();
}

namespace timing {
uint64_t c4(uint64_t m) { return (m + 3) / 4; }
uint64_t row(uint64_t m) { return std::max<uint64_t>(2 * c4(m), 6); }
uint64_t probe(uint64_t m) { return m + 6; }
uint64_t cmp(uint64_t m) { return 2 * m + 6; }
uint64_t dbl(uint64_t m) { return 3 * m + 6; }
uint64_t const_w() { return 64; }
uint64_t rmodn(uint64_t m) { return 8 * m + 16; }
uint64_t load(uint64_t m) { return m + 4; }
uint64_t loadw() { return 5; }
uint64_t mul(uint64_t m) { return m * row(m) + 2 * c4(m) + 14 - row(m); }
uint64_t mul_out(uint64_t m) { return mul(m) + 2 * m + 2; }
uint64_t r2(uint64_t m) { return rmodn(m) + 1 + m * (dbl(m) + 1) + load(m) + 1 + 6 * (mul(m) + 1); }

uint64_t rsa_public_val(unsigned cls) {
  uint64_t m = 8 * cls;
  return (probe(m) + 1) + (cmp(m) + 1) + (probe(2) + 1) + 1;
}

uint64_t rsa_public_seq(unsigned cls) {
  uint64_t m = 8 * cls;
  return (const_w() + 1) + (load(m) + 1) + (loadw() + 1) + (r2(m) + 1) + (load(m) + 1) + 18 * (mul(m) + 1) +
         (mul_out(m) + 1) + 1;
}

uint64_t rsa_public_fill(unsigned cls) { return kFillBase + 2 * (8 * cls + 5); }
uint64_t rsa_public_drain(unsigned cls) { return kDrainBase + 2 * (4 * cls); }

uint64_t rsa_public_span(unsigned cls) {
  return rsa_public_fill(cls) + rsa_public_val(cls) + rsa_public_seq(cls) + rsa_public_drain(cls);
}
}  // namespace timing

bool Model::opcode_defined(uint8_t opcode) {
  switch (opcode) {
    case kOpRsaPublic:
    case kOpRsaPrivateCrt:
    case kOpDhModexp:
    case kOpEcdsaSign:
    case kOpEcdsaVerify:
    case kOpEcdh:
    case kOpX25519:
      return true;
    default:
      return false;
  }
}

unsigned Model::field_bytes(uint8_t curve) {
  switch (curve) {
    case 1:
      return 32;
    case 2:
      return 48;
    case 3:
      return 66;
    case 4:
      return 32;
    default:
      return 0;
  }
}

static uint64_t round16(uint64_t bytes) { return (bytes + 15) / 16 * 16; }

// every pointer the opcode uses, with the size of the field behind it
static std::vector<std::pair<uint64_t, uint64_t>> used_pointers(const Descriptor& d) {
  std::vector<std::pair<uint64_t, uint64_t>> used;
  uint64_t L = d.cls;
  uint64_t f = Model::field_bytes(d.cls);
  uint64_t point = round16(f) + f;
  bool inline_key = d.flags & kFlagKeyInline;
  switch (d.opcode) {
    case kOpRsaPublic:
      used = {{d.src0, 64 * L}, {d.src1, 64 * L + 16}, {d.dst, 64 * L}};
      break;
    case kOpRsaPrivateCrt:
      used = {{d.src0, 64 * L}, {d.dst, 64 * L}};
      if (inline_key) used.push_back({d.keyptr, 5 * 32 * L + 64 * L + 16 + 2 * 64 * L});
      break;
    case kOpDhModexp:
      used = {{d.src0, 64 * L}, {d.keyptr, 4 * 64 * L}, {d.dst, 64 * L}};
      break;
    case kOpEcdsaSign:
      used = {{d.src0, f}, {d.dst, point}};
      if (inline_key) used.push_back({d.keyptr, f});
      break;
    case kOpEcdsaVerify:
      used = {{d.src0, f}, {d.src1, point}, {d.src2, point}};
      break;
    case kOpEcdh:
      used = {{d.src0, point}, {d.dst, f}};
      if (inline_key) used.push_back({d.keyptr, f});
      break;
    case kOpX25519:
      used = {{d.src0, 32}, {d.dst, 32}};
      if (inline_key) used.push_back({d.keyptr, 32});
      break;
  }
  return used;
}

uint8_t Model::decode(const Descriptor& d, const Window& window) const {
  if (!opcode_defined(d.opcode)) return kBadOpcode;

  bool class_ok = false;
  switch (d.opcode) {
    case kOpRsaPublic:
    case kOpRsaPrivateCrt:
    case kOpDhModexp:
      class_ok = d.cls >= 1 && d.cls <= 8;
      break;
    case kOpX25519:
      class_ok = d.cls == 4;
      break;
    default:
      class_ok = d.cls >= 1 && d.cls <= 3;
  }
  if (!class_ok) return kBadClass;

  // SLOT is judged only where a key comes from a slot
  bool slot_used = (d.opcode == kOpRsaPrivateCrt || d.opcode == kOpEcdsaSign || d.opcode == kOpEcdh ||
                    d.opcode == kOpX25519) &&
                   !(d.flags & kFlagKeyInline);
  if ((d.flags & ~kFlagsDefined) || (slot_used && d.slot > 7)) return kBadFlags;

  for (auto& [addr, bytes] : used_pointers(d)) {
    if (addr % 16 || addr >= kAddrLimit || !window.contains(addr, bytes)) return kBadPointer;
  }

  if (!implemented(d.opcode)) return kUnsupported;
  return kOk;
}

std::vector<Field> Model::operand_fields(const Descriptor& d) const {
  std::vector<Field> fields;
  uint64_t L = d.cls;
  if (d.opcode == kOpRsaPublic) {
    fields.push_back({d.src0, 64 * L});
    fields.push_back({d.src1, 64 * L + 16});
    return fields;
  }
  for (auto& [addr, bytes] : used_pointers(d))
    if (addr != d.dst) fields.push_back({addr, bytes});
  return fields;
}

bool Model::pair_field(const Descriptor& d, Field* pair) const {
  uint64_t L = d.cls;
  if (d.opcode == kOpRsaPrivateCrt && (d.flags & kFlagKeyInline)) {
    *pair = {d.keyptr + 5 * 32 * L + 64 * L + 16, 2 * 64 * L};
    return true;
  }
  if (d.opcode == kOpDhModexp) {
    *pair = {d.keyptr + 2 * 64 * L, 2 * 64 * L};
    return true;
  }
  return false;
}

std::vector<Field> Model::write_fields(const Descriptor& d) const {
  std::vector<Field> fields;
  if (d.opcode != kOpEcdsaVerify)
    for (auto& [addr, bytes] : used_pointers(d))
      if (addr == d.dst) {
        fields.push_back({addr, bytes});
        break;
      }
  Field pair;
  if (pair_field(d, &pair)) fields.push_back(pair);
  return fields;
}

static BIGNUM* from_be(const std::vector<uint8_t>& bytes) {
  return BN_bin2bn(bytes.data(), int(bytes.size()), nullptr);
}

std::vector<uint8_t> Model::rsa_public(const std::vector<uint8_t>& message, const std::vector<uint8_t>& modulus,
                                       const std::vector<uint8_t>& exponent, uint8_t* code) {
  size_t bytes = modulus.size();
  int bits = int(bytes * 8);
  std::vector<uint8_t> result(bytes, 0);
  BIGNUM* m = from_be(message);
  BIGNUM* n = from_be(modulus);
  BIGNUM* e = from_be(exponent);
  BIGNUM* limit = BN_new();
  BN_set_word(limit, 1u << 17);

  int nbits = BN_num_bits(n);
  if (!BN_is_odd(n) || (nbits != bits && nbits != bits - 1)) {
    *code = kBadModulus;
  } else if (BN_cmp(m, n) >= 0) {
    *code = kBadOperand;
  } else if (!BN_is_odd(e) || BN_cmp(e, BN_value_one()) <= 0 || BN_cmp(e, limit) >= 0) {
    *code = kBadExponent;
  } else {
    *code = kOk;
    BIGNUM* r = BN_new();
    BN_CTX* ctx = BN_CTX_new();
    BN_mod_exp(r, m, e, n, ctx);
    BN_bn2binpad(r, result.data(), int(bytes));
    BN_CTX_free(ctx);
    BN_free(r);
  }
  BN_free(m);
  BN_free(n);
  BN_free(e);
  BN_free(limit);
  return result;
}

JobPrediction Model::predict(uint64_t desc_addr, const Window& window, const SparseMemory& memory,
                             const BusFaults& faults) const {
  JobPrediction p;
  uint8_t bytes[kDescBytes];
  memory.read(desc_addr, bytes, kDescBytes);
  Descriptor d = Descriptor::unpack(bytes);
  Field cpl{desc_addr + kCplOffset, 16};
  p.cpl_lost = faults.write_error(cpl);

  // nothing of a descriptor that was not read whole is trusted
  if (faults.read_error({desc_addr, kDescBytes})) {
    p.code = kDescBus;
  } else {
    p.code = decode(d, window);
    p.tag = d.tag;
    p.irq_done = d.flags & kFlagIrq;
  }
  if (p.code != kOk) {
    p.early = true;
    p.span = kDecFailSpan;
    p.read_beats = 4;
    return p;
  }

  // only RSA_PUBLIC passes decode in this release
  uint64_t L = d.cls;
  p.reads = operand_fields(d);
  p.writes = write_fields(d);
  p.dst = {d.dst, 64 * L};
  p.read_beats = 4;
  for (auto& field : p.reads) p.read_beats += field.beats();
  p.fill = timing::rsa_public_fill(d.cls);
  p.val = timing::rsa_public_val(d.cls);
  p.seq = timing::rsa_public_seq(d.cls);
  p.drain = timing::rsa_public_drain(d.cls);
  p.span = timing::rsa_public_span(d.cls);

  std::vector<uint8_t> message = memory.read(d.src0, 64 * L);
  std::vector<uint8_t> modulus = memory.read(d.src1, 64 * L);
  std::vector<uint8_t> exponent = memory.read(d.src1 + 64 * L, 16);
  uint8_t code = kOk;
  std::vector<uint8_t> result = rsa_public(message, modulus, exponent, &code);

  bool read_error = false;
  for (auto& field : p.reads) read_error |= faults.read_error(field);
  if (read_error) code = kReadBus;
  bool write_error = faults.write_error(p.dst);
  if (code == kOk && write_error) code = kWriteBus;

  p.code = code;
  p.dst_checked = !write_error;
  p.dst_data = code == kOk ? result : std::vector<uint8_t>(64 * L, 0);
  return p;
}

}  // namespace rpk
