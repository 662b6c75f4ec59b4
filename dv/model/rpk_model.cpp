#include "rpk_model.h"

#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/obj_mac.h>

#include <algorithm>
#include <cctype>
#include <fstream>
#include <sstream>

namespace rpk {

const char* code_name(unsigned code) {
  static const char* names[kCodes] = {
      "OK",           "BAD_OPCODE",  "BAD_CLASS",     "BAD_FLAGS",     "BAD_POINTER",  "DESC_BUS",
      "READ_BUS",     "WRITE_BUS",   "BAD_MODULUS",   "BAD_OPERAND",   "BAD_EXPONENT", "BAD_POINT",
      "BAD_SCALAR",   "BAD_SIGNATURE", "KEY_SLOT",    "CHECK_FAILED",  "ENTROPY_STALL", "ENTROPY_FAIL",
      "ABORTED",      "FAULT",       "INTEGRITY",     "UNSUPPORTED",   "CPL_BUS",       "BAD_NONCE"};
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
uint64_t rmodn(uint64_t m) { return 67 * m + 6; }
uint64_t load(uint64_t m) { return m + 4; }
uint64_t loadw() { return 5; }
uint64_t mul(uint64_t m) { return m * row(m) + 2 * c4(m) + 14 - row(m); }
uint64_t mul_out(uint64_t m) { return mul(m) + 2 * m + 2; }
uint64_t r2(uint64_t m) { return m * m + 4 * m + 6 + 2 * (load(m) + 1) + 7 * (mul(m) + 1); }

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

// a slot-key job keeps the fill and drain of an inline one, so its span is the same
uint64_t private_fill(uint8_t opcode, unsigned cls) {
  uint64_t beats = 4 + 4 * cls;
  beats += (opcode == kOpDhModexp ? layout::dh_block(cls) : layout::crt_block(cls)) / kBeatBytes;
  return kFillBase + 2 * beats;
}

uint64_t private_drain(uint8_t opcode, unsigned cls) {
  (void)opcode;
  return kDrainBase + 2 * (12 * cls);
}

uint64_t const_m(uint64_t m) { return m + 6; }
uint64_t sub(uint64_t m) { return 3 * m + 6; }
uint64_t sel(uint64_t m) { return 3 * m + 6; }
uint64_t key(uint64_t words) { return words + 6; }
uint64_t add3(uint64_t m) { return 4 * m + 6; }
uint64_t add2(uint64_t m) { return 3 * m + 6; }
uint64_t one(uint64_t m) { return m + 6; }
uint64_t wmac(uint64_t m) { return 3 * m + 13; }
uint64_t delay(uint64_t m) { return 2 * m + 2; }
uint64_t pair(uint64_t m) { return 1 + 2 * (load(m) + 1) + (mul_out(m) + 1); }
uint64_t after(uint64_t m) { return 1 + (delay(m) + 1) + (mul_out(m) + 1); }

uint64_t crt_val(unsigned cls) {
  uint64_t L = cls, m = 8 * L, h = 4 * L;
  return (key(8 * L + 1) + 1) + (probe(m) + 1) + (cmp(m) + 1) + (probe(2) + 1) + (key(36 * L) + 1) +
         (const_m(m) + 1) + 5 * (sel(h) + 1) + 2 * (sel(m) + 1) + 2 * (probe(h) + 1) +
         2 * ((probe(h) + 1) + (sub(h) + 1) + (probe(h) + 1)) + (probe(h) + 1) + (cmp(h) + 1) +
         2 * ((probe(m) + 1) + (cmp(m) + 1)) + 1;
}

uint64_t dh_val(unsigned cls) {
  uint64_t L = cls, m = 8 * L;
  return (key(8 * L + 1) + 1) + 2 * (probe(m) + 1) + (sub(m) + 1) + (probe(m) + 1) + (key(36 * L) + 1) +
         (const_m(m) + 1) + 3 * (sel(m) + 1) + (probe(m) + 1) + (sub(m) + 1) + (probe(m) + 1) +
         2 * ((probe(m) + 1) + (cmp(m) + 1)) + 1;
}

uint64_t r2prep(uint64_t m) { return m * m + 5 * m + 6; }

// a compare longer than a lane command runs as two, the words above the limit second
uint64_t cmp_split(uint64_t m) {
  constexpr uint64_t kLaneWords = 64;
  return m <= kLaneWords ? cmp(m) + 1 : (cmp(kLaneWords) + 1) + (cmp(m - kLaneWords) + 1);
}

uint64_t crt_seq(unsigned cls) {
  uint64_t L = cls, M = 8 * L, K = 4 * L, S = 64 * (K + 1) + 1;
  return 1 + (probe(1) + 1) + 3 * (const_w() + 1) + 2 * (load(M) + 1) + 2 * (loadw() + 1) +
         2 * (load(M) + 1) + pair(M) + 2 * (cmp(M) + 1) +
         3 * (add3(M) + 1) + 2 * (load(M) + 1) + pair(M) + 3 * (cmp(M) + 1) +
         5 * (load(K) + 1) + 2 * (loadw() + 1) + 2 * (r2prep(K) + 1) + 7 * (mul(K) + 1) +
         2 * after(K) + 2 * (load(K) + 1) +
         (one(2) + 1) + (one(K) + 1) + 2 * (add2(K) + 1) + 4 * (wmac(K) + 1) + 2 * (cmp(K + 1) + 1) +
         12 * (load(K) + 1) + after(K) + 2 * (add3(K) + 1) +
         2 * (probe(K + 2) + 1) + 1 + S * (mul(K) + 1) + 1 +
         5 * (load(K) + 1) + 3 * (mul_out(K) + 1) + (add3(K) + 1) + K * (wmac(K) + 1) +
         10 * (load(M) + 1) + 2 * (loadw() + 1) + 3 + 18 * (mul(M) + 1) + after(M) +
         3 * (cmp(M) + 1) + 1 + (mul(M) + 1) + (mul_out(M) + 1) + 1;
}

uint64_t dh_seq(unsigned cls) {
  uint64_t L = cls, M = 8 * L, S = 64 * (M + 1) + 1;
  return 1 + (const_w() + 1) + 2 * (load(M) + 1) + 2 * (loadw() + 1) +
         2 * (load(M) + 1) + pair(M) + 2 * (cmp(M) + 1) +
         3 * (add3(M) + 1) + 2 * (load(M) + 1) + pair(M) + 3 * (cmp(M) + 1) +
         (r2(M) + 1) + (load(M) + 1) + 2 * (mul_out(M) + 1) +
         (one(1) + 1) + (one(M) + 1) + (add2(M) + 1) + 2 * (wmac(M) + 1) + cmp_split(M + 1) +
         6 * (load(M) + 1) + (mul_out(M) + 1) + 2 * (probe(1) + 1) + 1 + S * (mul(M) + 1) + 1 +
         7 * (load(M) + 1) + 2 * (mul(M) + 1) + 4 * (mul_out(M) + 1) + 3 * (cmp(M) + 1) + 1;
}

bool private_schedule(uint8_t opcode, unsigned cls, uint64_t* val, uint64_t* seq) {
  if (opcode == kOpRsaPrivateCrt) {
    *val = crt_val(cls);
    *seq = crt_seq(cls);
    return true;
  }
  if (opcode == kOpDhModexp) {
    *val = dh_val(cls);
    *seq = dh_seq(cls);
    return true;
  }
  *val = 0;
  *seq = 0;
  return false;
}

static uint64_t ecc_read_beats(uint8_t opcode, uint8_t curve) {
  uint64_t f = curve::field_beats(curve);
  switch (opcode) {
    case kOpEcdsaSign:
      return 2 * f;
    case kOpEcdsaVerify:
      return 5 * f;
    case kOpEcdh:
      return 3 * f;
    default:
      return 4;
  }
}

static uint64_t ecc_write_beats(uint8_t opcode, uint8_t curve) {
  uint64_t f = curve::field_beats(curve);
  switch (opcode) {
    case kOpEcdsaSign:
      return 2 * f;
    case kOpEcdsaVerify:
      return 0;
    case kOpEcdh:
      return f;
    default:
      return 2;
  }
}

// a slot-key job reads fewer beats but keeps the fill of an inline one
uint64_t ecc_fill(uint8_t opcode, uint8_t curve) { return kFillBase + 2 * (4 + ecc_read_beats(opcode, curve)); }
uint64_t ecc_drain(uint8_t opcode, uint8_t curve) { return kDrainBase + 2 * ecc_write_beats(opcode, curve); }

std::string spec_path = "doc/interface.rst";

namespace {

struct EccTable {
  bool loaded = false;
  std::string error;
  // opcode, curve: the cell as written
  std::map<std::pair<uint8_t, uint8_t>, std::string> cells;
};

uint8_t opcode_of(const std::string& name) {
  if (name == "ECDSA_SIGN") return kOpEcdsaSign;
  if (name == "ECDSA_VERIFY") return kOpEcdsaVerify;
  if (name == "ECDH") return kOpEcdh;
  if (name == "X25519") return kOpX25519;
  return 0;
}

// the table whose header names the four curves; one cell a column, '.' while unmeasured
EccTable load_ecc_table() {
  EccTable table;
  table.loaded = true;
  std::ifstream file(spec_path);
  if (!file) {
    table.error = "cannot open " + spec_path;
    return table;
  }
  std::string line;
  bool inside = false;
  unsigned rules = 0;
  while (std::getline(file, line)) {
    std::istringstream tokens(line);
    std::vector<std::string> words;
    for (std::string word; tokens >> word;) words.push_back(word);
    if (!inside) {
      inside = words.size() == 5 && words[0] == "Opcode" && words[1] == "P-256" && words[2] == "P-384" &&
               words[3] == "P-521" && words[4] == "Curve25519";
      continue;
    }
    if (!words.empty() && words[0][0] == '=') {
      if (++rules == 2) break;
      continue;
    }
    if (words.empty()) continue;
    uint8_t opcode = opcode_of(words[0]);
    if (!opcode) continue;
    for (unsigned c = 1; c <= 4; c++) table.cells[{opcode, uint8_t(c)}] = c < words.size() ? words[c] : "";
  }
  if (!inside) table.error = spec_path + " has no T_SEQ table of the ECC opcodes";
  return table;
}

}  // namespace

bool ecc_seq(uint8_t opcode, uint8_t curve, uint64_t* seq, std::string* why) {
  static EccTable table;
  if (!table.loaded) table = load_ecc_table();
  *seq = 0;
  std::string reason;
  auto cell = table.cells.find({opcode, curve});
  if (!table.error.empty()) {
    reason = table.error;
  } else if (cell == table.cells.end()) {
    reason = "the ECC T_SEQ table of " + spec_path + " has no row for opcode " + std::to_string(opcode);
  } else {
    std::string digits;
    for (char c : cell->second)
      if (c != ',') digits += c;
    bool number = !digits.empty() && std::all_of(digits.begin(), digits.end(), [](char c) { return isdigit(c); });
    if (number) {
      *seq = std::stoull(digits);
      return true;
    }
    reason = "the ECC T_SEQ table of " + spec_path + " gives '" + cell->second + "' for opcode 0x" +
             "0123456789abcdef"[opcode >> 4] + "0123456789abcdef"[opcode & 15] + " on curve " +
             std::to_string(curve);
  }
  if (why) *why = reason;
  return false;
}
}  // namespace timing

namespace curve {
unsigned words(uint8_t c) { return c == kP521 ? 9 : c == kP384 ? 6 : 4; }
unsigned field_beats(uint8_t c) { return c == kP521 ? 5 : c == kP384 ? 3 : 2; }
}  // namespace curve

// one blinding word and m words of Z
unsigned Model::entropy_words(uint8_t opcode, uint8_t cls) {
  if (opcode == kOpEcdsaSign) return 2 * curve::words(cls) + 2;
  if (opcode == kOpEcdsaVerify) return 0;
  if (is_ecc(opcode)) return 1 + curve::words(cls);
  return entropy_words(opcode);
}

unsigned Model::entropy_words(uint8_t opcode) {
  switch (opcode) {
    case kOpRsaPublic:
      return 0;
    case kOpRsaPrivateCrt:
      return 2;
    default:
      return 1;
  }
}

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
      if (inline_key) used.push_back({d.keyptr, layout::crt_block(d.cls)});
      break;
    case kOpDhModexp:
      used = {{d.src0, 64 * L}, {d.keyptr, layout::dh_block(d.cls)}, {d.dst, 64 * L}};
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
  bool dh_without_key = d.opcode == kOpDhModexp && !(d.flags & kFlagKeyInline);
  if ((d.flags & ~kFlagsDefined) || (slot_used && d.slot > 7) || dh_without_key) return kBadFlags;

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
    *pair = {d.keyptr + layout::crt_am(d.cls), 2 * 64 * L};
    return true;
  }
  if (d.opcode == kOpDhModexp) {
    *pair = {d.keyptr + layout::dh_rm(d.cls), 2 * 64 * L};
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

namespace {

struct Bn {
  BIGNUM* value;
  Bn() : value(BN_new()) {}
  explicit Bn(const std::vector<uint8_t>& bytes) : value(from_be(bytes)) {}
  Bn(const Bn&) = delete;
  Bn& operator=(const Bn&) = delete;
  ~Bn() { BN_free(value); }
  operator BIGNUM*() const { return value; }
};

std::vector<uint8_t> slice(const std::vector<uint8_t>& bytes, uint64_t offset, uint64_t length) {
  return std::vector<uint8_t>(bytes.begin() + offset, bytes.begin() + offset + length);
}

std::vector<uint8_t> be(const BIGNUM* value, uint64_t length) {
  std::vector<uint8_t> out(length, 0);
  if (BN_num_bytes(value) <= int(length)) BN_bn2binpad(value, out.data(), int(length));
  return out;
}

bool in_range(const BIGNUM* value, const BIGNUM* limit) { return !BN_is_zero(value) && BN_cmp(value, limit) < 0; }

bool modulus_ok(const BIGNUM* n, unsigned cls) {
  int bits = BN_num_bits(n);
  return BN_is_odd(n) && (bits == int(512 * cls) || bits == int(512 * cls - 1));
}

}  // namespace

// c^d mod N through CRT, blinded by the pair (A, B) = (r^e, r^-1) in the Montgomery domain
PrivateResult Model::rsa_private_crt(unsigned cls, const std::vector<uint8_t>& message,
                                     const std::vector<uint8_t>& block) {
  PrivateResult out;
  uint64_t half = layout::half(cls), full = layout::full(cls);
  Bn c(message), p(slice(block, layout::crt_p(cls), half)), q(slice(block, layout::crt_q(cls), half));
  Bn dp(slice(block, layout::crt_dp(cls), half)), dq(slice(block, layout::crt_dq(cls), half));
  Bn qinv(slice(block, layout::crt_qinv(cls), half)), n(slice(block, layout::crt_n(cls), full));
  Bn e(slice(block, layout::crt_e(cls), 16)), am(slice(block, layout::crt_am(cls), full));
  Bn bm(slice(block, layout::crt_bm(cls), full));
  for (uint64_t offset : {layout::crt_p(cls), layout::crt_q(cls), layout::crt_dp(cls), layout::crt_dq(cls),
                          layout::crt_qinv(cls)})
    out.secrets.push_back(slice(block, offset, half));
  out.secrets.push_back(slice(block, layout::crt_am(cls), full));
  out.secrets.push_back(slice(block, layout::crt_bm(cls), full));
  out.result.assign(full, 0);

  Bn limit, r, r_inv;
  BN_set_word(limit, 1u << 17);
  if (!modulus_ok(n, cls)) {
    out.code = kBadModulus;
  } else if (BN_cmp(c, n) >= 0) {
    out.code = kBadOperand;
  } else if (!BN_is_odd(e) || BN_cmp(e, BN_value_one()) <= 0 || BN_cmp(e, limit) >= 0) {
    out.code = kBadExponent;
  }
  if (out.code != kOk) return out;

  BN_CTX* ctx = BN_CTX_new();
  BN_set_bit(r, int(512 * cls));
  BN_mod_inverse(r_inv, r, n, ctx);
  Bn a, b, pq, p1, q1, t;
  BN_mod_mul(a, am, r_inv, n, ctx);
  BN_mod_mul(b, bm, r_inv, n, ctx);
  BN_mul(pq, p, q, ctx);
  BN_sub(p1, p, BN_value_one());
  BN_sub(q1, q, BN_value_one());
  BN_mod_mul(t, q, qinv, p, ctx);
  bool keys_ok = BN_is_odd(p) && BN_is_odd(q) && !BN_is_one(p) && !BN_is_one(q) && BN_cmp(pq, n) == 0 &&
                 in_range(dp, p1) && in_range(dq, q1) && in_range(qinv, p) && BN_is_one(t);
  Bn check;
  BN_mod_exp(check, b, e, n, ctx);
  BN_mod_mul(check, check, a, n, ctx);
  bool pair_ok = in_range(am, n) && in_range(bm, n) && BN_is_one(check);

  // blinded message, half exponentiations and the result
  Bn blinded, sp, sq, sp_blind, sq_blind, h, s, verify;
  BN_mod_mul(blinded, c, a, n, ctx);
  out.secrets.push_back(be(a, full));
  out.secrets.push_back(be(b, full));
  out.secrets.push_back(be(blinded, full));
  BN_mod_mul(t, blinded, r, n, ctx);
  out.secrets.push_back(be(t, full));
  if (keys_ok) {
    BN_mod_exp(sp, c, dp, p, ctx);
    BN_mod_exp(sq, c, dq, q, ctx);
    BN_mod_exp(sp_blind, blinded, dp, p, ctx);
    BN_mod_exp(sq_blind, blinded, dq, q, ctx);
    for (BIGNUM* v : {sp.value, sq.value, sp_blind.value, sq_blind.value}) out.secrets.push_back(be(v, half));
    BN_mod_sub(h, sp, sq, p, ctx);
    BN_mod_mul(h, h, qinv, p, ctx);
    BN_mul(s, h, q, ctx);
    BN_add(s, s, sq);
    BN_mod_exp(verify, s, e, n, ctx);
    keys_ok = BN_cmp(verify, c) == 0;
    out.result = be(s, full);
    Bn d, lambda, g;
    BN_gcd(g, p1, q1, ctx);
    BN_mul(lambda, p1, q1, ctx);
    BN_div(lambda, nullptr, lambda, g, ctx);
    if (BN_mod_inverse(d, e, lambda, ctx)) out.secrets.push_back(be(d, full));
  }
  if (!keys_ok || !pair_ok) {
    out.code = kCheckFailed;
    out.result.assign(full, 0);
  }

  // refreshed pair, A^2 and B^2 back in the Montgomery domain
  Bn a2, b2;
  BN_mod_sqr(a2, a, n, ctx);
  BN_mod_sqr(b2, b, n, ctx);
  BN_mod_mul(a2, a2, r, n, ctx);
  BN_mod_mul(b2, b2, r, n, ctx);
  out.pair = be(a2, full);
  std::vector<uint8_t> b2_bytes = be(b2, full);
  out.pair.insert(out.pair.end(), b2_bytes.begin(), b2_bytes.end());
  out.secrets.push_back(be(a2, full));
  out.secrets.push_back(b2_bytes);
  BN_CTX_free(ctx);
  return out;
}

// base^x mod P, blinded by the pair (r, r^-x) in the Montgomery domain
PrivateResult Model::dh_modexp(unsigned cls, const std::vector<uint8_t>& base, const std::vector<uint8_t>& block) {
  PrivateResult out;
  uint64_t full = layout::full(cls);
  Bn g(base), prime(slice(block, layout::dh_p(cls), full)), x(slice(block, layout::dh_x(cls), full));
  Bn rm(slice(block, layout::dh_rm(cls), full)), sm(slice(block, layout::dh_sm(cls), full));
  for (uint64_t offset : {layout::dh_x(cls), layout::dh_rm(cls), layout::dh_sm(cls)})
    out.secrets.push_back(slice(block, offset, full));
  out.result.assign(full, 0);
  if (!modulus_ok(prime, cls)) {
    out.code = kBadModulus;
  } else if (BN_cmp(g, prime) >= 0) {
    out.code = kBadOperand;
  }
  if (out.code != kOk) return out;

  BN_CTX* ctx = BN_CTX_new();
  Bn r_mont, r_inv, r, s, p1, check, blinded, y;
  BN_set_bit(r_mont, int(512 * cls));
  BN_mod_inverse(r_inv, r_mont, prime, ctx);
  BN_mod_mul(r, rm, r_inv, prime, ctx);
  BN_mod_mul(s, sm, r_inv, prime, ctx);
  BN_sub(p1, prime, BN_value_one());
  BN_mod_exp(check, r, x, prime, ctx);
  BN_mod_mul(check, check, s, prime, ctx);
  bool ok = in_range(x, p1) && in_range(rm, prime) && in_range(sm, prime) && BN_is_one(check);
  BN_mod_mul(blinded, g, r, prime, ctx);
  out.secrets.push_back(be(r, full));
  out.secrets.push_back(be(s, full));
  out.secrets.push_back(be(blinded, full));
  BN_mod_exp(y, g, x, prime, ctx);
  if (ok)
    out.result = be(y, full);
  else
    out.code = kCheckFailed;

  Bn r2, s2;
  BN_mod_sqr(r2, r, prime, ctx);
  BN_mod_sqr(s2, s, prime, ctx);
  BN_mod_mul(r2, r2, r_mont, prime, ctx);
  BN_mod_mul(s2, s2, r_mont, prime, ctx);
  out.pair = be(r2, full);
  std::vector<uint8_t> s2_bytes = be(s2, full);
  out.pair.insert(out.pair.end(), s2_bytes.begin(), s2_bytes.end());
  out.secrets.push_back(be(r2, full));
  out.secrets.push_back(s2_bytes);
  BN_CTX_free(ctx);
  return out;
}

std::vector<uint8_t> Model::crt_block(const SlotKey& key) {
  std::vector<uint8_t> block;
  for (const std::vector<uint8_t>* field : {&key.p, &key.q, &key.dp, &key.dq, &key.qinv, &key.n, &key.e, &key.am,
                                            &key.bm})
    block.insert(block.end(), field->begin(), field->end());
  return block;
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

  uint64_t L = d.cls;
  p.opcode = d.opcode;
  p.reads = operand_fields(d);
  p.writes = write_fields(d);
  p.dst = {d.dst, 64 * L};
  p.read_beats = 4;
  for (auto& field : p.reads) p.read_beats += field.beats();
  bool read_error = false;
  for (auto& field : p.reads) read_error |= faults.read_error(field);
  bool write_error = false;
  for (auto& field : p.writes) write_error |= faults.write_error(field);

  if (d.opcode == kOpRsaPrivateCrt || d.opcode == kOpDhModexp) {
    predict_private(d, memory, read_error, write_error, &p);
    // an error on the pair area itself comes back after its beats went out with their strobes
    if (p.code == kWriteBus && p.pair_present && !faults.write_error(p.dst)) p.pair_written = true;
    return p;
  }
  if (d.opcode == kOpEcdsaSign || d.opcode == kOpEcdsaVerify) {
    predict_ecdsa(d, memory, read_error, write_error, &p);
    return p;
  }
  if (is_ecc(d.opcode)) {
    predict_ecc(d, memory, read_error, write_error, &p);
    return p;
  }

  p.fill = timing::rsa_public_fill(d.cls);
  p.val = timing::rsa_public_val(d.cls);
  p.seq = timing::rsa_public_seq(d.cls);
  p.drain = timing::rsa_public_drain(d.cls);
  p.span = timing::rsa_public_span(d.cls);
  p.bank_clear = kBankClearCycles;

  std::vector<uint8_t> message = memory.read(d.src0, 64 * L);
  std::vector<uint8_t> modulus = memory.read(d.src1, 64 * L);
  std::vector<uint8_t> exponent = memory.read(d.src1 + 64 * L, 16);
  uint8_t code = kOk;
  std::vector<uint8_t> result = rsa_public(message, modulus, exponent, &code);

  if (read_error) code = kReadBus;
  if (code == kOk && write_error) code = kWriteBus;

  p.code = code;
  p.dst_checked = !write_error;
  p.dst_data = code == kOk ? result : std::vector<uint8_t>(64 * L, 0);
  return p;
}

void Model::predict_private(const Descriptor& d, const SparseMemory& memory, bool read_error, bool write_error,
                            JobPrediction* p) const {
  uint64_t L = d.cls;
  bool inline_key = d.opcode == kOpDhModexp || (d.flags & kFlagKeyInline);
  p->fill = timing::private_fill(d.opcode, d.cls);
  p->drain = timing::private_drain(d.opcode, d.cls);
  p->bank_clear = kPrivateBankClearCycles;
  p->span_known = timing::private_schedule(d.opcode, d.cls, &p->val, &p->seq);
  p->span = p->fill + p->val + p->seq + p->drain;
  p->entropy_words = entropy_words(d.opcode);
  p->pair_present = pair_field(d, &p->pair);

  std::vector<uint8_t> message = memory.read(d.src0, 64 * L);
  SlotKey* slot = nullptr;
  bool slot_ok = true;
  PrivateResult result;
  if (d.opcode == kOpDhModexp) {
    result = dh_modexp(d.cls, message, memory.read(d.keyptr, layout::dh_block(d.cls)));
  } else if (inline_key) {
    result = rsa_private_crt(d.cls, message, memory.read(d.keyptr, layout::crt_block(d.cls)));
  } else {
    slot = &slots[d.slot];
    slot_ok = slot->valid && slot->type == 1 && slot->cls == d.cls;
    if (slot_ok) result = rsa_private_crt(d.cls, message, crt_block(*slot));
  }

  // code order: READ_BUS, KEY_SLOT, validator, entropy, CHECK_FAILED, WRITE_BUS
  uint8_t code = kOk;
  if (read_error)
    code = kReadBus;
  else if (!slot_ok)
    code = kKeySlot;
  else if (result.code != kOk && result.code != kCheckFailed)
    code = result.code;
  else if (entropy_code != kOk)
    code = entropy_code;
  else if (result.code == kCheckFailed)
    code = kCheckFailed;
  else if (write_error)
    code = kWriteBus;

  p->code = code;
  p->dst_checked = !write_error;
  p->dst_data = code == kOk ? result.result : std::vector<uint8_t>(64 * L, 0);
  p->pair_written = code == kOk && p->pair_present;
  p->pair_data = result.pair;
  p->secrets = result.secrets;
  if (slot && code == kOk) {
    slot->am = std::vector<uint8_t>(result.pair.begin(), result.pair.begin() + 64 * L);
    slot->bm = std::vector<uint8_t>(result.pair.begin() + 64 * L, result.pair.end());
  }
}

namespace {

int nist_nid(uint8_t c) {
  switch (c) {
    case curve::kP256:
      return NID_X9_62_prime256v1;
    case curve::kP384:
      return NID_secp384r1;
    default:
      return NID_secp521r1;
  }
}

// p, b and n of a NIST curve from OpenSSL's tables; the arithmetic below is the model's own
struct NistCurve {
  Bn p, a, b, n;
  explicit NistCurve(uint8_t c) {
    EC_GROUP* group = EC_GROUP_new_by_curve_name(nist_nid(c));
    BN_CTX* ctx = BN_CTX_new();
    EC_GROUP_get_curve(group, p, a, b, ctx);
    BN_copy(n, EC_GROUP_get0_order(group));
    BN_CTX_free(ctx);
    EC_GROUP_free(group);
  }
};

const BIGNUM* x25519_prime() {
  static BIGNUM* p = [] {
    BIGNUM* value = BN_new();
    BN_set_bit(value, 255);
    BN_sub_word(value, 19);
    return value;
  }();
  return p;
}

// l = 2^252 + 27742317777372353535851937790883648493
const BIGNUM* x25519_order() {
  static BIGNUM* l = [] {
    BIGNUM* value = nullptr;
    BN_dec2bn(&value, "27742317777372353535851937790883648493");
    BIGNUM* top = BN_new();
    BN_set_bit(top, 252);
    BN_add(value, value, top);
    BN_free(top);
    return value;
  }();
  return l;
}

// affine points, infinity flagged
struct Affine {
  bool infinity = true;
  Bn x, y;
};

void affine_copy(Affine& to, const Affine& from) {
  to.infinity = from.infinity;
  BN_copy(to.x, from.x);
  BN_copy(to.y, from.y);
}

void affine_double(Affine& point, const NistCurve& c, BN_CTX* ctx) {
  if (point.infinity) return;
  if (BN_is_zero(point.y)) {
    point.infinity = true;
    return;
  }
  Bn slope, t, x3, y3;
  BN_mod_sqr(slope, point.x, c.p, ctx);
  BN_mul_word(slope, 3);
  BN_mod_add(slope, slope, c.a, c.p, ctx);
  BN_mod_add(t, point.y, point.y, c.p, ctx);
  BN_mod_inverse(t, t, c.p, ctx);
  BN_mod_mul(slope, slope, t, c.p, ctx);
  BN_mod_sqr(x3, slope, c.p, ctx);
  BN_mod_sub(x3, x3, point.x, c.p, ctx);
  BN_mod_sub(x3, x3, point.x, c.p, ctx);
  BN_mod_sub(y3, point.x, x3, c.p, ctx);
  BN_mod_mul(y3, y3, slope, c.p, ctx);
  BN_mod_sub(y3, y3, point.y, c.p, ctx);
  BN_copy(point.x, x3);
  BN_copy(point.y, y3);
}

void affine_add(Affine& sum, const Affine& other, const NistCurve& c, BN_CTX* ctx) {
  if (other.infinity) return;
  if (sum.infinity) {
    affine_copy(sum, other);
    return;
  }
  if (BN_cmp(sum.x, other.x) == 0) {
    if (BN_cmp(sum.y, other.y) == 0)
      affine_double(sum, c, ctx);
    else
      sum.infinity = true;
    return;
  }
  Bn slope, t, x3, y3;
  BN_mod_sub(slope, other.y, sum.y, c.p, ctx);
  BN_mod_sub(t, other.x, sum.x, c.p, ctx);
  BN_mod_inverse(t, t, c.p, ctx);
  BN_mod_mul(slope, slope, t, c.p, ctx);
  BN_mod_sqr(x3, slope, c.p, ctx);
  BN_mod_sub(x3, x3, sum.x, c.p, ctx);
  BN_mod_sub(x3, x3, other.x, c.p, ctx);
  BN_mod_sub(y3, sum.x, x3, c.p, ctx);
  BN_mod_mul(y3, y3, slope, c.p, ctx);
  BN_mod_sub(y3, y3, sum.y, c.p, ctx);
  BN_copy(sum.x, x3);
  BN_copy(sum.y, y3);
}

bool on_curve(const BIGNUM* x, const BIGNUM* y, const NistCurve& c, BN_CTX* ctx) {
  Bn left, right, t;
  BN_mod_sqr(left, y, c.p, ctx);
  BN_mod_sqr(right, x, c.p, ctx);
  BN_mod_add(right, right, c.a, c.p, ctx);
  BN_mod_mul(right, right, x, c.p, ctx);
  BN_mod_add(right, right, c.b, c.p, ctx);
  return BN_cmp(left, right) == 0;
}

std::vector<uint8_t> words_be(const BIGNUM* value, unsigned words) { return be(value, 8 * uint64_t(words)); }

std::vector<uint8_t> reversed(std::vector<uint8_t> bytes) {
  std::reverse(bytes.begin(), bytes.end());
  return bytes;
}

}  // namespace

namespace curve {
std::vector<uint8_t> prime(uint8_t c) {
  if (c == kCurve25519) return be(x25519_prime(), 32);
  return be(NistCurve(c).p, Model::field_bytes(c));
}

std::vector<uint8_t> order(uint8_t c) {
  if (c == kCurve25519) return be(x25519_order(), 32);
  return be(NistCurve(c).n, Model::field_bytes(c));
}

// the twist of Curve25519 has order 2 (p + 1) - 8 l = 4 l'
std::vector<uint8_t> blind_factor(uint8_t c) {
  if (c != kCurve25519) return order(c);
  BN_CTX* ctx = BN_CTX_new();
  Bn twist, l8, factor;
  BN_copy(twist, x25519_prime());
  BN_add_word(twist, 1);
  BN_lshift1(twist, twist);
  BN_lshift(l8, x25519_order(), 3);
  BN_sub(twist, twist, l8);
  BN_rshift(twist, twist, 2);
  BN_mul(factor, l8, twist, ctx);
  BN_CTX_free(ctx);
  return be(factor, size_t(BN_num_bytes(factor)));
}
}  // namespace curve

std::vector<uint8_t> Model::blinded(const std::vector<uint8_t>& base, const std::vector<uint8_t>& factor, uint64_t r,
                                    unsigned words) {
  BN_CTX* ctx = BN_CTX_new();
  Bn k(base), f(factor), rb, sum;
  BN_set_word(rb, 0);
  for (int i = 7; i >= 0; i--) {
    BN_lshift(rb, rb, 8);
    BN_add_word(rb, static_cast<BN_ULONG>(r >> (8 * i) & 0xff));
  }
  BN_mul(sum, f, rb, ctx);
  BN_add(sum, sum, k);
  BN_CTX_free(ctx);
  unsigned need = unsigned(BN_num_bits(sum) + 63) / 64;
  return words_be(sum, std::max(words, need));
}

std::vector<uint8_t> Model::slot_scalar(const SlotKey& slot) {
  std::vector<uint8_t> le;
  for (uint64_t word : slot.scalar_words)
    for (unsigned i = 0; i < 8; i++) le.push_back(uint8_t(word >> (8 * i)));
  if (slot.cls == curve::kCurve25519) {
    le.resize(32, 0);
    return le;
  }
  return reversed(le);
}

EccResult Model::ecdh(uint8_t c, const std::vector<uint8_t>& point, const std::vector<uint8_t>& scalar) {
  EccResult out;
  unsigned bytes = field_bytes(c), words = curve::words(c);
  uint64_t y_at = round16(bytes);
  NistCurve params(c);
  BN_CTX* ctx = BN_CTX_new();
  Bn x(std::vector<uint8_t>(point.begin(), point.begin() + bytes));
  Bn y(std::vector<uint8_t>(point.begin() + y_at, point.begin() + y_at + bytes));
  Bn d(scalar);
  out.result.assign(bytes, 0);
  out.secrets.push_back(words_be(d, std::max<unsigned>(words, unsigned(BN_num_bytes(d) + 7) / 8)));
  out.scalars.push_back(be(d, size_t(std::max(BN_num_bytes(d), 1))));

  if (BN_cmp(x, params.p) >= 0 || BN_cmp(y, params.p) >= 0 || !on_curve(x, y, params, ctx)) {
    out.code = kBadPoint;
  } else if (BN_is_zero(d) || BN_cmp(d, params.n) >= 0) {
    out.code = kBadScalar;
  } else {
    Affine base, sum;
    base.infinity = false;
    BN_copy(base.x, x);
    BN_copy(base.y, y);
    for (int bit = BN_num_bits(d) - 1; bit >= 0; bit--) {
      affine_double(sum, params, ctx);
      if (BN_is_bit_set(d, bit)) affine_add(sum, base, params, ctx);
    }
    if (sum.infinity || !on_curve(sum.x, sum.y, params, ctx)) {
      out.code = kCheckFailed;
    } else {
      out.result = be(sum.x, bytes);
      out.secrets.push_back(words_be(sum.x, words));
    }
  }
  BN_CTX_free(ctx);
  return out;
}

std::vector<uint8_t> Model::x25519_ladder(const std::vector<uint8_t>& k_be, const std::vector<uint8_t>& u_be) {
  const BIGNUM* p = x25519_prime();
  BN_CTX* ctx = BN_CTX_new();
  Bn k(k_be), x1(u_be), x2, z2, x3, z3, a, aa, b, bb, e, c, d, da, cb, t, a24;
  BN_one(x2);
  BN_zero(z2);
  BN_copy(x3, x1);
  BN_one(z3);
  BN_set_word(a24, 121665);
  bool swap = false;
  for (int bit = std::max(BN_num_bits(k), 1) - 1; bit >= 0; bit--) {
    bool kt = BN_is_bit_set(k, bit);
    if (swap != kt) {
      BN_swap(x2, x3);
      BN_swap(z2, z3);
    }
    swap = kt;
    BN_mod_add(a, x2, z2, p, ctx);
    BN_mod_sqr(aa, a, p, ctx);
    BN_mod_sub(b, x2, z2, p, ctx);
    BN_mod_sqr(bb, b, p, ctx);
    BN_mod_sub(e, aa, bb, p, ctx);
    BN_mod_add(c, x3, z3, p, ctx);
    BN_mod_sub(d, x3, z3, p, ctx);
    BN_mod_mul(da, d, a, p, ctx);
    BN_mod_mul(cb, c, b, p, ctx);
    BN_mod_add(t, da, cb, p, ctx);
    BN_mod_sqr(x3, t, p, ctx);
    BN_mod_sub(t, da, cb, p, ctx);
    BN_mod_sqr(t, t, p, ctx);
    BN_mod_mul(z3, x1, t, p, ctx);
    BN_mod_mul(x2, aa, bb, p, ctx);
    BN_mod_mul(t, a24, e, p, ctx);
    BN_mod_add(t, t, aa, p, ctx);
    BN_mod_mul(z2, e, t, p, ctx);
  }
  if (swap) {
    BN_swap(x2, x3);
    BN_swap(z2, z3);
  }
  // z^(p-2) is 0 for z = 0, as RFC 7748 computes it
  Bn exponent, inverse;
  BN_copy(exponent, p);
  BN_sub_word(exponent, 2);
  BN_mod_exp(inverse, z2, exponent, p, ctx);
  BN_mod_mul(x2, x2, inverse, p, ctx);
  std::vector<uint8_t> out = be(x2, 32);
  BN_CTX_free(ctx);
  return out;
}

EccResult Model::x25519(const std::vector<uint8_t>& k, const std::vector<uint8_t>& u) {
  EccResult out;
  std::vector<uint8_t> clamped = k, masked = u;
  clamped[0] &= 248;
  clamped[31] &= 127;
  clamped[31] |= 64;
  masked[31] &= 127;
  BN_CTX* ctx = BN_CTX_new();
  Bn reduced(reversed(masked));
  BN_nnmod(reduced, reduced, x25519_prime(), ctx);
  BN_CTX_free(ctx);
  std::vector<uint8_t> result = x25519_ladder(reversed(clamped), be(reduced, 32));
  out.secrets.push_back(reversed(k));
  out.secrets.push_back(reversed(clamped));
  out.scalars.push_back(reversed(clamped));
  if (std::all_of(result.begin(), result.end(), [](uint8_t byte) { return byte == 0; })) {
    out.code = kCheckFailed;
    out.result.assign(32, 0);
  } else {
    out.result = reversed(result);
    out.secrets.push_back(result);
  }
  return out;
}

void Model::predict_ecc(const Descriptor& d, const SparseMemory& memory, bool read_error, bool write_error,
                        JobPrediction* p) const {
  uint8_t c = d.cls;
  bool x25519_job = d.opcode == kOpX25519;
  unsigned bytes = x25519_job ? 32 : field_bytes(c);
  p->fill = timing::ecc_fill(d.opcode, c);
  p->drain = timing::ecc_drain(d.opcode, c);
  p->val = 1;
  std::string why;
  p->span_known = timing::ecc_seq(d.opcode, c, &p->seq, &why);
  if (!p->span_known) p->note = why;
  p->span = p->fill + p->val + p->seq + p->drain;
  p->bank_clear = kBankClearCycles;
  p->entropy_words = entropy_words(d.opcode, c);
  p->dst = {d.dst, bytes};

  // the key: inline, from the slot, or unknown when the test kept the slot's scalar to itself
  std::vector<uint8_t> scalar;
  bool slot_ok = true, scalar_known = true;
  if (d.flags & kFlagKeyInline) {
    scalar = memory.read(d.keyptr, bytes);
  } else {
    const SlotKey& slot = slots[d.slot];
    slot_ok = slot.valid && slot.type == 2 && slot.cls == c;
    scalar_known = slot_ok && !slot.scalar_words.empty();
    if (scalar_known) scalar = slot_scalar(slot);
  }
  if (!scalar_known) {
    scalar.assign(bytes, 0);
    scalar[x25519_job ? 0 : bytes - 1] = 1;
  }

  EccResult result;
  if (x25519_job)
    result = x25519(scalar, memory.read(d.src0, 32));
  else if (d.opcode == kOpEcdh)
    result = ecdh(c, memory.read(d.src0, round16(bytes) + bytes), scalar);
  else
    result.code = kUnsupported;

  // code order: READ_BUS, KEY_SLOT, BAD_POINT or BAD_SCALAR, entropy, CHECK_FAILED, WRITE_BUS
  uint8_t code = kOk;
  if (read_error)
    code = kReadBus;
  else if (!slot_ok)
    code = kKeySlot;
  else if (result.code == kBadPoint || result.code == kBadScalar)
    code = result.code;
  else if (entropy_code != kOk)
    code = entropy_code;
  else if (result.code != kOk)
    code = result.code;
  else if (write_error)
    code = kWriteBus;

  p->code = code;
  p->dst_checked = !write_error && (scalar_known || code != kOk);
  // WRITE_BUS follows the release, so the result is on the bus although memory drops the failed burst
  p->dst_data = code == kOk || code == kWriteBus ? result.result : std::vector<uint8_t>(bytes, 0);
  if (scalar_known) {
    p->secrets = result.secrets;
    p->blind_bases = result.scalars;
    p->blind_factor = curve::blind_factor(c);
    p->blind_words = curve::words(c) + 1;
  }
}

}  // namespace rpk
