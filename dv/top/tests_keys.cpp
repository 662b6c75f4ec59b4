#include <openssl/bn.h>
#include <openssl/ec.h>
#include <openssl/evp.h>
#include <openssl/obj_mac.h>

#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <set>

#include "Vrpk_top__Dpi.h"
#include "jobs.h"
#include "keys_slots.h"
#include "svdpi.h"
#include "tests.h"

#ifdef RPK_FAULT_BUILD
#include "keys_fault.h"
#include "verilated.h"
#endif

namespace rpk {

namespace {

// a slot-key job is far longer than RSA_PUBLIC, so its time-out is generous
constexpr uint64_t kSlotJobTimeout = 1'500'000;

// pair words of a slot in the key store RAM, as rtl/rpk_defs.vh places them
constexpr int kKsOffsetAm = 256;
constexpr int kKsOffsetBm = 320;
constexpr int kKsPairStride = 128;

uint16_t slot_status_reg(unsigned s) { return uint16_t(reg::kSlotStatus + 4 * s); }

void check_slots(Bench& b, const SlotModel& model, const char* when) {
  for (unsigned s = 0; s < kSlots; s++) {
    uint8_t resp = 0;
    uint32_t value = b.read(slot_status_reg(s), &resp);
    uint32_t mask = model.mask(s);
    b.check(resp == kRespOkay && (value & mask) == (model.status(s) & mask),
            "%s: SLOT_STATUS[%u] reads 0x%08x resp %u, expected 0x%08x under mask 0x%08x", when, s, value, resp,
            model.status(s), mask);
  }
}

// entropy words taken from the first word counted up to a cycle
size_t words_taken_by(Bench& b, size_t from, uint64_t cycle) {
  const std::vector<uint64_t>& cycles = b.entropy().delivered_cycle;
  size_t count = from;
  while (count < cycles.size() && cycles[count] <= cycle) count++;
  return count;
}

// reset and zeroization; the key port keeps ready low until STATUS shows ZEROIZED
void restart(Bench& b, SlotModel& model, unsigned rings = 1) {
  b.reset();
  model.reset();
  uint64_t clear_seen = b.reset_release();
  size_t entropy_at_release = b.entropy().delivered.size();
  size_t entropy_at_clear = entropy_at_release;
  uint64_t start = b.cycle();
  while (!(b.read(reg::kStatus) & reg::kStatusZeroized) && b.cycle() - start < 4 * reg::kZeroizeBound) {
    clear_seen = b.axil().read_accept_cycle;
  }
  b.wait_zeroized();
  entropy_at_clear = words_taken_by(b, entropy_at_release, clear_seen);

  const KeySource& keys = b.keys();
  b.check(keys.ready_in_reset == 0, "s_key_ready high in %llu reset cycles", (unsigned long long)keys.ready_in_reset);
  b.check(!keys.ready_seen || keys.first_ready >= clear_seen,
          "s_key_ready high at cycle %llu, STATUS read at %llu still showed ZEROIZED clear",
          (unsigned long long)keys.first_ready, (unsigned long long)clear_seen);
  b.check(entropy_at_clear == entropy_at_release, "entropy port took %zu words before ZEROIZED",
          entropy_at_clear - entropy_at_release);
  for (unsigned r = 0; r < rings; r++) {
    b.configure_ring(r, standard_ring(r));
    b.check(b.enable_ring(r) == kRespOkay, "ring %u enable refused", r);
  }
}

// the erase before a load's first key field holds ready low for 512 cycles or more, taken as at most the
// zeroization bound; jobs' key commands add windows of up to 294 cycles
constexpr uint64_t kEraseBound = reg::kZeroizeBound;
constexpr uint64_t kKeyCommandCycles = 294;

uint64_t load_timeout(size_t words) { return 8 * words + kEraseBound + 4 * kKeyCommandCycles; }

// word count of a well-formed load with this header, 0 for a header the key store refuses
size_t load_words(uint64_t header) {
  uint8_t type = uint8_t(header), cls = uint8_t(header >> 8);
  if (type == kKeyRsaCrt && cls >= 1 && cls <= 8) return 44 * cls + 2;
  if (type == kKeyEcc && cls >= 1 && cls <= 4) return 1 + scalar_words(cls);
  return 0;
}

// offers a load and reads its slot's status until the last word is taken
bool load_slot(Bench& b, uint8_t slot, const std::vector<uint64_t>& words, const std::vector<bool>& secret,
               const char* what) {
  size_t id = b.keys().load(slot, words, secret);
  bool good = load_words(words[0]) == words.size();
  uint32_t fields = uint32_t(words[0] & 0xff) << 4 | uint32_t(words[0] >> 8 & 0xff) << 8;
  uint64_t start = b.cycle();
  uint64_t timeout = load_timeout(words.size());
  bool loading_seen = false;
  while (!b.keys().loads[id].finished && b.cycle() - start < timeout) {
    uint32_t value = b.read(slot_status_reg(slot));
    const KeySource::Load& load = b.keys().loads[id];
    uint64_t accept = b.axil().read_accept_cycle;
    bool running = load.sent > 0 && load.first_accept + 2 < accept && !load.finished;
    if (running && good) {
      loading_seen = true;
      b.check((value & 0xfff5) == (slot_bits::kLoading | fields),
              "%s: SLOT_STATUS[%u] 0x%08x during the load, LOADING with type and class 0x%03x expected", what, slot,
              value, fields);
    }
  }
  const KeySource::Load& load = b.keys().loads[id];
  if (!b.check(load.finished, "%s: slot %u load took %zu of %zu words in %llu cycles", what, slot, load.sent,
               words.size(), (unsigned long long)timeout)) {
    b.keys().drop();
    return false;
  }
  if (good) b.check(loading_seen, "%s: no SLOT_STATUS read fell inside the load", what);
  b.tick(2);
  return true;
}

// the model predicts slot jobs from its own copy of the slots, where it keeps one; a slot is copied only
// after it changed, so the pairs the model refreshes from job to job stay
template <class M>
auto share_slot(M& model, unsigned s, const SlotModel::Slot& slot, int) -> decltype((void)model.slots[s].bm) {
  auto& copy = model.slots[s];
  copy = {};
  copy.valid = slot.valid;
  copy.type = slot.type;
  copy.cls = slot.cls;
  if (!slot.valid || slot.type != kKeyRsaCrt) return;
  size_t at = 0;
  auto take = [&slot, &at](size_t bytes) {
    std::vector<uint8_t> field(slot.block.begin() + at, slot.block.begin() + at + bytes);
    at += bytes;
    return field;
  };
  size_t half = 32 * slot.cls, full = 64 * slot.cls;
  copy.p = take(half);
  copy.q = take(half);
  copy.dp = take(half);
  copy.dq = take(half);
  copy.qinv = take(half);
  copy.n = take(full);
  copy.e = take(16);
  copy.am = take(full);
  copy.bm = take(full);
}
template <class M>
void share_slot(M&, unsigned, const SlotModel::Slot&, long) {}

void share_slots(Bench& b, SlotModel& model) {
  for (unsigned s = 0; s < kSlots; s++) {
    if (!model.dirty[s]) continue;
    share_slot(b.model, s, model.slot[s], 0);
    model.dirty[s] = false;
  }
}

// a hook ahead of the bench's own on every AXI write beat, removed with its scope
class WriteBeatHook {
 public:
  using Callback = std::function<void(uint64_t cycle, uint64_t addr, const uint8_t* data, uint16_t strobe)>;
  WriteBeatHook(Bench& b, const Callback& hook) : memory_(b.memory()), previous_(b.memory().on_write_beat) {
    Callback previous = previous_;
    memory_.on_write_beat = [hook, previous](uint64_t cycle, uint64_t addr, const uint8_t* data, uint16_t strobe) {
      hook(cycle, addr, data, strobe);
      previous(cycle, addr, data, strobe);
    };
  }
  WriteBeatHook(const WriteBeatHook&) = delete;
  WriteBeatHook& operator=(const WriteBeatHook&) = delete;
  ~WriteBeatHook() { memory_.on_write_beat = previous_; }

 private:
  AxiMemory& memory_;
  Callback previous_;
};

// an RSA load, with the pairs its jobs will write back joining the scan
size_t offer_key(Bench& b, uint8_t slot, const RsaCrtKey& key) {
  b.keys().watch(key.refreshed_pair_words(8));
  return b.keys().load(slot, key.words(), key.secret_words());
}

bool load_slot(Bench& b, uint8_t slot, const RsaCrtKey& key, const char* what) {
  b.keys().watch(key.refreshed_pair_words(8));
  return load_slot(b, slot, key.words(), key.secret_words(), what);
}

struct SlotJob {
  Job* job = nullptr;
  uint64_t src0 = 0;
  uint64_t dst = 0;
  unsigned dst_bytes = 0;
};

// a private operation that takes its key from a slot
SlotJob place_slot_job(Bench& b, SlotModel& model, unsigned r, uint8_t opcode, uint8_t cls, uint8_t slot,
                       const std::vector<uint8_t>& input, unsigned dst_bytes) {
  share_slots(b, model);
  SlotJob job;
  job.src0 = b.alloc(r, std::max<size_t>(input.size(), 16));
  job.dst = b.alloc(r, dst_bytes);
  job.dst_bytes = dst_bytes;
  b.put(job.src0, input);
  std::vector<uint8_t> stale(dst_bytes);
  for (auto& byte : stale) byte = uint8_t(b.rng()());
  b.put(job.dst, stale);

  Descriptor desc;
  desc.opcode = opcode;
  desc.cls = cls;
  desc.flags = 0;
  desc.slot = slot;
  desc.tag = uint32_t(b.rng()());
  desc.keyptr = job.src0;
  desc.src0 = job.src0;
  desc.dst = job.dst;
  job.job = b.place(r, desc);
  return job;
}

SlotJob place_crt(Bench& b, SlotModel& model, unsigned r, uint8_t slot, unsigned cls,
                  const std::vector<uint8_t>& message) {
  return place_slot_job(b, model, r, kOpRsaPrivateCrt, uint8_t(cls), slot, message, 64 * cls);
}

// the model predicted the job from the slot at its decode, the design must refuse it at its key copy
void expect_refused(Bench& b, const SlotJob& slot_job) {
  JobPrediction& p = slot_job.job->pred;
  if (p.early) return;
  p.code = kKeySlot;
  p.dst_data.assign(slot_job.dst_bytes, 0);
  b.reference().write(slot_job.dst, p.dst_data);
}

// the code and destination of a completed slot job, independent of the model's prediction
void expect_job(Bench& b, const SlotJob& slot_job, uint8_t code, const std::vector<uint8_t>& result,
                const char* what) {
  Job* job = slot_job.job;
  if (!b.check(job->done, "%s: no completion record", what)) return;
  if (!b.check(job->code == code, "%s: completed with %s, expected %s", what, code_name(job->code), code_name(code)))
    return;
  std::vector<uint8_t> seen = b.get(slot_job.dst, slot_job.dst_bytes);
  if (code == kOk)
    b.check(seen == result, "%s: destination differs from the OpenSSL result", what);
  else
    b.check(std::all_of(seen.begin(), seen.end(), [](uint8_t byte) { return byte == 0; }),
            "%s: destination of the failed job is not zeros", what);
}

std::vector<uint8_t> zeros(size_t bytes) { return std::vector<uint8_t>(bytes, 0); }

// x of d Q on a NIST curve, with Q a random point; input is x then y, each from a 16-byte boundary
struct EcdhCase {
  std::vector<uint8_t> input;
  std::vector<uint8_t> result;
};

EcdhCase ecdh_case(std::mt19937_64& rng, uint8_t curve, const std::vector<uint64_t>& scalar_words_le) {
  static const int nids[4] = {0, NID_X9_62_prime256v1, NID_secp384r1, NID_secp521r1};
  unsigned bytes = (curve_bits(curve) + 7) / 8;
  unsigned padded = (bytes + 15) / 16 * 16;
  EC_GROUP* group = EC_GROUP_new_by_curve_name(nids[curve]);
  BN_CTX* ctx = BN_CTX_new();
  BIGNUM* k = BN_new();
  std::vector<uint8_t> seed(bytes);
  for (auto& byte : seed) byte = uint8_t(rng());
  BN_bin2bn(seed.data(), int(seed.size()), k);
  BN_mod(k, k, EC_GROUP_get0_order(group), ctx);
  if (BN_is_zero(k)) BN_one(k);
  EC_POINT* peer = EC_POINT_new(group);
  EC_POINT_mul(group, peer, k, nullptr, nullptr, ctx);

  std::vector<uint8_t> le(8 * scalar_words_le.size());
  for (size_t w = 0; w < scalar_words_le.size(); w++)
    for (unsigned i = 0; i < 8; i++) le[8 * w + i] = uint8_t(scalar_words_le[w] >> (8 * i));
  BIGNUM* d = BN_lebin2bn(le.data(), int(le.size()), nullptr);
  EC_POINT* shared = EC_POINT_new(group);
  EC_POINT_mul(group, shared, nullptr, peer, d, ctx);

  BIGNUM* x = BN_new();
  BIGNUM* y = BN_new();
  EcdhCase out;
  out.input.assign(2 * padded, 0);
  EC_POINT_get_affine_coordinates(group, peer, x, y, ctx);
  BN_bn2binpad(x, out.input.data(), int(bytes));
  BN_bn2binpad(y, out.input.data() + padded, int(bytes));
  EC_POINT_get_affine_coordinates(group, shared, x, y, ctx);
  out.result.assign(bytes, 0);
  BN_bn2binpad(x, out.result.data(), int(bytes));

  for (BIGNUM* value : {k, d, x, y}) BN_clear_free(value);
  EC_POINT_free(peer);
  EC_POINT_free(shared);
  BN_CTX_free(ctx);
  EC_GROUP_free(group);
  return out;
}

// k and u little-endian as RFC 7748 has them; the slot's words give k least significant first
EcdhCase x25519_case(std::mt19937_64& rng, const std::vector<uint64_t>& scalar_words_le) {
  std::vector<uint8_t> k(32), u(32);
  for (unsigned w = 0; w < 4; w++)
    for (unsigned i = 0; i < 8; i++) k[8 * w + i] = uint8_t(scalar_words_le[w] >> (8 * i));
  for (auto& byte : u) byte = uint8_t(rng());
  u[31] &= 0x7f;
  EVP_PKEY* own = EVP_PKEY_new_raw_private_key(EVP_PKEY_X25519, nullptr, k.data(), k.size());
  EVP_PKEY* peer = EVP_PKEY_new_raw_public_key(EVP_PKEY_X25519, nullptr, u.data(), u.size());
  EVP_PKEY_CTX* ctx = EVP_PKEY_CTX_new(own, nullptr);
  EcdhCase out;
  out.input = u;
  out.result.assign(32, 0);
  size_t length = 32;
  bool ok = ctx && EVP_PKEY_derive_init(ctx) == 1 && EVP_PKEY_derive_set_peer(ctx, peer) == 1 &&
            EVP_PKEY_derive(ctx, out.result.data(), &length) == 1;
  if (!ok) out.result.clear();
  EVP_PKEY_CTX_free(ctx);
  EVP_PKEY_free(own);
  EVP_PKEY_free(peer);
  return out;
}

uint32_t read_slot(Bench& b, unsigned slot) { return b.read(slot_status_reg(slot)); }

// waits until SLOT_STATUS shows the slot locked, the sign that the job has copied it
bool wait_locked(Bench& b, unsigned slot, const Job* job, uint64_t timeout) {
  uint64_t start = b.cycle();
  while (b.cycle() - start < timeout && !job->done)
    if (read_slot(b, slot) & slot_bits::kLocked) return true;
  return false;
}

// every type and class, wrong counts, SLOT_STATUS after each, and jobs on the loaded slots
void keys_load(Bench& b) {
  SlotModel model;
  b.keys().seed(b.rng()());
  b.keys().gap = 0.4;
  restart(b, model);
  check_slots(b, model, "after reset");

  std::vector<std::unique_ptr<RsaCrtKey>> rsa;
  for (unsigned cls = 1; cls <= 8; cls++) {
    rsa.push_back(std::make_unique<RsaCrtKey>(b.rng(), cls));
    uint8_t slot = uint8_t(cls - 1);
    char what[48];
    snprintf(what, sizeof what, "RSA CRT class %u", cls);
    if (load_slot(b, slot, *rsa.back(), what)) model.loaded(slot, *rsa.back());
    check_slots(b, model, what);
  }

  std::vector<std::vector<uint64_t>> scalars(5);
  for (uint8_t curve = 1; curve <= 4; curve++) {
    scalars[curve] = ecc_scalar_words(b.rng(), curve);
    char what[48];
    snprintf(what, sizeof what, "ECC scalar curve %u", curve);
    if (load_slot(b, curve - 1, scalars[curve], {}, what)) model.loaded(curve - 1, kKeyEcc, curve);
    check_slots(b, model, what);
  }

  // one word short and one word long leave the slot empty with its error bit
  std::vector<uint64_t> words = rsa[4]->words();
  words.pop_back();
  std::vector<bool> secret = rsa[4]->secret_words();
  secret.pop_back();
  if (load_slot(b, 4, words, secret, "RSA class 5 one word short")) model.failed(4);
  check_slots(b, model, "RSA class 5 one word short");

  words = ecc_scalar_words(b.rng(), 2);
  words.push_back(b.rng()());
  if (load_slot(b, 5, words, {}, "P-384 scalar one word long")) model.failed(5);
  check_slots(b, model, "P-384 scalar one word long");

  RsaCrtKey key(b.rng(), 1);
  words = key.words();
  words.push_back(b.rng()());
  secret = key.secret_words();
  secret.push_back(true);
  if (load_slot(b, 6, words, secret, "RSA class 1 one word long")) model.failed(6);
  check_slots(b, model, "RSA class 1 one word long");

  // unknown type, class or curve out of range
  const struct {
    uint64_t header;
    const char* what;
  } refused[] = {{key_header(3, 1), "type 3"},         {key_header(0, 1), "type 0"},
                 {key_header(kKeyRsaCrt, 0), "RSA class 0"}, {key_header(kKeyRsaCrt, 9), "RSA class 9"},
                 {key_header(kKeyEcc, 0), "ECC curve 0"},    {key_header(kKeyEcc, 5), "ECC curve 5"}};
  for (const auto& header : refused) {
    words = {header.header};
    for (unsigned i = 0; i < 4; i++) words.push_back(b.rng()());
    if (load_slot(b, 7, words, {}, header.what)) model.failed(7);
    check_slots(b, model, header.what);
  }

  // a good load clears the error
  if (load_slot(b, 6, key, "RSA class 1 after an error")) model.loaded(6, key);
  check_slots(b, model, "RSA class 1 after an error");
  if (load_slot(b, 7, *rsa[1], "RSA class 2 after a refused header"))
    model.loaded(7, *rsa[1]);
  check_slots(b, model, "RSA class 2 after a refused header");

  // jobs: the class 1 key, an errored slot, a slot of the wrong type, ECDH and X25519 with loaded scalars
  std::vector<uint8_t> message = key.random_message(b.rng());
  SlotJob good = place_crt(b, model, 0, 6, 1, message);
  SlotJob empty = place_crt(b, model, 0, 4, 1, key.random_message(b.rng()));
  SlotJob wrong_type = place_crt(b, model, 0, 0, 1, key.random_message(b.rng()));
  EcdhCase p256 = ecdh_case(b.rng(), 1, std::vector<uint64_t>(scalars[1].begin() + 1, scalars[1].end()));
  SlotJob ecdh = place_slot_job(b, model, 0, kOpEcdh, 1, 0, p256.input, 32);
  EcdhCase curve25519 = x25519_case(b.rng(), std::vector<uint64_t>(scalars[4].begin() + 1, scalars[4].end()));
  b.check(!curve25519.result.empty(), "OpenSSL X25519 derive failed");
  SlotJob x25519 = place_slot_job(b, model, 0, kOpX25519, 4, 3, curve25519.input, 32);
  SlotJob other_class = place_crt(b, model, 0, 7, 1, key.random_message(b.rng()));
  std::vector<uint8_t> modulus(64);
  BN_bn2binpad(key.n(), modulus.data(), 64);
  SlotJob too_large = place_crt(b, model, 0, 6, 1, modulus);
  run(b, 0, 7, 7 * kSlotJobTimeout);
  expect_job(b, good, kOk, key.sign(message), "RSA_PRIVATE_CRT on a loaded class 1 slot");
  expect_job(b, empty, kKeySlot, {}, "RSA_PRIVATE_CRT on a slot left empty by a short load");
  expect_job(b, wrong_type, kKeySlot, {}, "RSA_PRIVATE_CRT on a P-256 slot");
  expect_job(b, ecdh, kOk, p256.result, "ECDH P-256 with the slot 0 scalar");
  expect_job(b, x25519, kOk, curve25519.result, "X25519 with the slot 3 scalar");
  expect_job(b, other_class, kKeySlot, {}, "class 1 job on a class 2 slot");
  expect_job(b, too_large, kBadOperand, {}, "message N on a loaded slot");
  check_slots(b, model, "after the jobs");
}

// per-slot and all-slot zeroize, and zeroize against queued and running jobs
void keys_zeroize(Bench& b) {
  SlotModel model;
  b.keys().seed(b.rng()());
  b.keys().gap = 0.2;
  restart(b, model);

  std::vector<std::unique_ptr<RsaCrtKey>> rsa(kSlots);
  for (uint8_t curve = 1; curve <= 4; curve++)
    if (load_slot(b, curve - 1, ecc_scalar_words(b.rng(), curve), {}, "ECC load")) model.loaded(curve - 1, kKeyEcc, curve);
  for (unsigned s = 4; s < kSlots; s++) {
    rsa[s] = std::make_unique<RsaCrtKey>(b.rng(), 1);
    if (load_slot(b, uint8_t(s), *rsa[s], "RSA load")) model.loaded(s, *rsa[s]);
  }
  check_slots(b, model, "eight slots loaded");

  b.expect_write(reg::kSlotZeroize, 1u << 5, kRespOkay, "SLOT_ZEROIZE slot 5");
  model.zeroized(5);
  check_slots(b, model, "slot 5 zeroized");
  b.expect_write(reg::kSlotZeroize, 0, kRespOkay, "SLOT_ZEROIZE of no slot");
  check_slots(b, model, "SLOT_ZEROIZE of no slot");
  b.expect_write(reg::kSlotZeroize, (1u << 0) | (1u << 6), kRespOkay, "SLOT_ZEROIZE slots 0 and 6");
  model.zeroized(0);
  model.zeroized(6);
  check_slots(b, model, "slots 0 and 6 zeroized");
  b.expect_read(reg::kSlotZeroize, 0, "SLOT_ZEROIZE reads 0");
  b.expect_write(reg::kSlotZeroize, 1u << 8, kRespOkay, "SLOT_ZEROIZE every slot");
  model.zeroized_all();
  check_slots(b, model, "every slot zeroized");

  // a zeroized slot fails its job, a reloaded one serves it
  RsaCrtKey fresh(b.rng(), 1);
  if (load_slot(b, 5, fresh, "reload of slot 5")) model.loaded(5, fresh);
  check_slots(b, model, "slot 5 reloaded");
  std::vector<uint8_t> message = fresh.random_message(b.rng());
  SlotJob zeroized_job = place_crt(b, model, 0, 4, 1, fresh.random_message(b.rng()));
  SlotJob reloaded_job = place_crt(b, model, 0, 5, 1, message);
  run(b, 0, 2, 2 * kSlotJobTimeout);
  expect_job(b, zeroized_job, kKeySlot, {}, "RSA_PRIVATE_CRT on a zeroized slot");
  expect_job(b, reloaded_job, kOk, fresh.sign(message), "RSA_PRIVATE_CRT on a reloaded slot");

  // zeroize after the decode and before the key copy
  RsaJob ahead = place_rsa(b, 0, 8, random_rsa(b.rng(), 8));
  SlotJob queued = place_crt(b, model, 0, 5, 1, fresh.random_message(b.rng()));
  b.doorbell(0, 2);
  bool decoded = b.wait_until([&] { return queued.job->fetched; }, 4000);
  b.check(decoded && !ahead.job->done, "slot job not decoded behind the class 8 job");
  b.expect_write(reg::kSlotZeroize, 1u << 5, kRespOkay, "SLOT_ZEROIZE slot 5 with a job queued");
  model.zeroized(5);
  expect_refused(b, queued);
  b.wait_jobs(rsa_timeout(8, 1) + kSlotJobTimeout);
  b.check(ahead.job->code == kOk, "class 8 job ahead posted %s", code_name(ahead.job->code));
  expect_job(b, queued, kKeySlot, {}, "slot zeroized between decode and key copy");
  check_slots(b, model, "slot 5 zeroized with a job queued");

  // zeroize after the key copy: the job completes and its pair write-back is dropped
  if (load_slot(b, 5, fresh, "second reload of slot 5")) model.loaded(5, fresh);
  message = fresh.random_message(b.rng());
  SlotJob running = place_crt(b, model, 0, 5, 1, message);
  b.doorbell(0, 1);
  bool locked = wait_locked(b, 5, running.job, kSlotJobTimeout);
  b.check(locked, "SLOT_STATUS[5] never showed the slot locked by its job");
  b.expect_write(reg::kSlotZeroize, 1u << 5, kRespOkay, "SLOT_ZEROIZE slot 5 with its job running");
  model.zeroized(5);
  b.wait_jobs(kSlotJobTimeout);
  expect_job(b, running, kOk, fresh.sign(message), "slot zeroized after the key copy");
  check_slots(b, model, "slot 5 zeroized under its running job");
  SlotJob after = place_crt(b, model, 0, 5, 1, fresh.random_message(b.rng()));
  run(b, 0, 1, kSlotJobTimeout);
  expect_job(b, after, kKeySlot, {}, "job after a zeroize that dropped the write-back");

  // a zeroize of the slot being loaded discards the load, which ends with ERROR
  RsaCrtKey wide(b.rng(), 2);
  size_t id = offer_key(b, 6, wide);
  bool midway = b.wait_until([&] { return b.keys().loads[id].sent > wide.words().size() / 3; },
                             load_timeout(wide.words().size()));
  b.check(midway, "the class 2 load of slot 6 never got a third of its words in");
  b.expect_write(reg::kSlotZeroize, 1u << 6, kRespOkay, "SLOT_ZEROIZE slot 6 during its load");
  b.check(!b.keys().loads[id].finished, "the class 2 load ended before the zeroize");
  model.zeroized(6);
  b.wait_until([&] { return b.keys().loads[id].finished; }, load_timeout(wide.words().size()));
  if (b.check(b.keys().loads[id].finished, "the discarded load of slot 6 never ended")) model.failed(6);
  b.tick(2);
  check_slots(b, model, "slot 6 zeroized during its load");

  // an engine abort zeroizes every slot
  if (load_slot(b, 4, fresh, "slot 4 before the engine abort"))
    model.loaded(4, fresh);
  b.engine_abort();
  model.zeroized_all();
  bool settled = b.wait_until([&] { return !(b.read(reg::kStatus) & reg::kStatusAborting); }, 20000);
  b.check(settled, "ABORTING did not clear");
  b.engine_abort_settled();
  check_slots(b, model, "after an engine abort");
}

// a reload while a decoded job waits fails that job, a load for a locked slot waits for the lock
void keys_reload_queued(Bench& b) {
  SlotModel model;
  b.keys().seed(b.rng()());
  b.keys().gap = 0.3;
  restart(b, model);
  RsaCrtKey first(b.rng(), 1), second(b.rng(), 1), third(b.rng(), 1);
  if (load_slot(b, 2, first, "first key")) model.loaded(2, first);

  RsaJob ahead = place_rsa(b, 0, 8, random_rsa(b.rng(), 8));
  SlotJob queued = place_crt(b, model, 0, 2, 1, first.random_message(b.rng()));
  b.doorbell(0, 2);
  bool decoded = b.wait_until([&] { return queued.job->fetched; }, 4000);
  b.check(decoded && !ahead.job->done, "slot job not decoded behind the class 8 job");
  if (load_slot(b, 2, second, "reload with a job queued")) model.loaded(2, second);
  expect_refused(b, queued);
  b.check(!ahead.job->done, "the reload of an unlocked slot did not finish while the class 8 job ran");
  check_slots(b, model, "reloaded with a job queued");
  b.wait_jobs(rsa_timeout(8, 1) + kSlotJobTimeout);
  expect_job(b, queued, kKeySlot, {}, "job decoded before a reload of its slot");

  std::vector<uint8_t> message = second.random_message(b.rng());
  SlotJob reloaded = place_crt(b, model, 0, 2, 1, message);
  run(b, 0, 1, kSlotJobTimeout);
  expect_job(b, reloaded, kOk, second.sign(message), "job after the reload");

  // no word of a load is taken while SLOT_STATUS shows the slot locked
  message = second.random_message(b.rng());
  SlotJob holder = place_crt(b, model, 0, 2, 1, message);
  b.doorbell(0, 1);
  bool locked = wait_locked(b, 2, holder.job, kSlotJobTimeout);
  b.check(locked, "SLOT_STATUS[2] never showed the slot locked by its job");
  size_t id = offer_key(b, 2, third);
  uint64_t start = b.cycle();
  uint64_t limit = load_timeout(third.words().size());
  while (!b.keys().loads[id].finished && b.cycle() - start < 2 * kSlotJobTimeout &&
         !(holder.job->done && b.cycle() > holder.job->cpl_valid + limit)) {
    uint32_t value = read_slot(b, 2);
    const KeySource::Load& load = b.keys().loads[id];
    if (value & slot_bits::kLocked)
      b.check(load.sent == 0 || load.first_accept + 2 >= b.axil().read_accept_cycle,
              "load word taken at cycle %llu while SLOT_STATUS[2] read locked at %llu",
              (unsigned long long)load.first_accept, (unsigned long long)b.axil().read_accept_cycle);
  }
  b.check(b.keys().loads[id].finished, "load for a locked slot never finished");
  if (b.keys().loads[id].finished) model.loaded(2, third);
  b.wait_jobs(kSlotJobTimeout);
  expect_job(b, holder, kOk, second.sign(message), "job that held the lock during a load");
  message = third.random_message(b.rng());
  SlotJob last = place_crt(b, model, 0, 2, 1, message);
  run(b, 0, 1, kSlotJobTimeout);
  expect_job(b, last, kOk, third.sign(message), "job after the load that waited for the lock");
  check_slots(b, model, "after the locked-slot load");
}

// a load behind a tenant that keeps naming the slot waits at most one job
void keys_load_bound(Bench& b) {
  SlotModel model;
  b.keys().seed(b.rng()());
  restart(b, model);
  RsaCrtKey old_key(b.rng(), 1), new_key(b.rng(), 1);
  if (load_slot(b, 3, old_key, "tenant key")) model.loaded(3, old_key);

  std::vector<uint8_t> message = old_key.random_message(b.rng());
  SlotJob alone = place_crt(b, model, 0, 3, 1, message);
  run(b, 0, 1, kSlotJobTimeout);
  expect_job(b, alone, kOk, old_key.sign(message), "single tenant job");
  uint64_t span = alone.job->done ? alone.job->span : 0;
  b.info("single RSA_PRIVATE_CRT class 1 span %llu", (unsigned long long)span);

  constexpr unsigned kTenantJobs = 6;
  std::vector<SlotJob> jobs;
  std::vector<std::vector<uint8_t>> messages;
  for (unsigned i = 0; i < kTenantJobs; i++) {
    messages.push_back(old_key.random_message(b.rng()));
    jobs.push_back(place_crt(b, model, 0, 3, 1, messages.back()));
  }
  // the model cannot tell which jobs meet the load; the checks below judge each job's code and result
  WriteBeatHook judge(b, [&jobs](uint64_t, uint64_t addr, const uint8_t* data, uint16_t) {
    for (SlotJob& slot_job : jobs) {
      Job* job = slot_job.job;
      if (addr != job->desc_addr + kCplOffset || !job->fetched || job->pred.early) continue;
      if (data[1] != kOk && data[1] != kKeySlot) continue;
      job->pred.code = data[1];
      job->pred.dst_checked = false;
    }
  });
  b.doorbell(0, kTenantJobs);
  b.wait_until([&] { return jobs[1].job->fetched; }, kSlotJobTimeout);
  bool locked = wait_locked(b, 3, jobs[1].job, kSlotJobTimeout);
  b.check(locked, "SLOT_STATUS[3] never showed the tenant's lock");
  size_t id = offer_key(b, 3, new_key);
  b.wait_until([&] { return b.keys().loads[id].finished; }, 2 * span + load_timeout(new_key.words().size()));
  const KeySource::Load& load = b.keys().loads[id];
  // one job's lock, the erase, one cycle a word and two key commands of later jobs
  uint64_t bound = span + kEraseBound + load.words.size() + 2 * kKeyCommandCycles;
  if (b.check(load.finished, "load behind the tenant never finished")) {
    model.loaded(3, new_key);
    b.check(load.done - load.first_offer <= bound, "load behind the tenant took %llu cycles, bound %llu (one job)",
            (unsigned long long)(load.done - load.first_offer), (unsigned long long)bound);
    b.info("load behind the tenant took %llu cycles", (unsigned long long)(load.done - load.first_offer));
  }
  b.wait_jobs(kTenantJobs * kSlotJobTimeout);

  // each job ran with the old key, failed with KEY_SLOT, or ran with the new key once the load began
  unsigned with_new = 0;
  for (unsigned i = 0; i < kTenantJobs; i++) {
    Job* job = jobs[i].job;
    if (!b.check(job->done, "tenant job %u did not complete", i)) continue;
    std::vector<uint8_t> seen = b.get(jobs[i].dst, 64);
    bool old_result = job->code == kOk && seen == old_key.sign(messages[i]);
    bool new_result = job->code == kOk && seen == new_key.sign(messages[i]);
    bool refused = job->code == kKeySlot && seen == zeros(64);
    with_new += new_result;
    b.check(old_result || new_result || refused, "tenant job %u posted %s with a result of neither key", i,
            code_name(job->code));
    if (old_result)
      b.check(load.sent == 0 || job->t0 < load.first_accept, "tenant job %u fetched after the header used the old key",
              i);
    if (refused) b.check(!load.finished || job->t0 < load.done, "tenant job %u fetched after the load failed", i);
    if (new_result) b.check(load.sent && job->t0 > load.first_accept, "tenant job %u used the new key too early", i);
  }
  b.check(with_new > 0, "no tenant job ran with the new key");
  check_slots(b, model, "after the tenant");
}

// A_M and B_M of a slot as the key store holds them, from the bank its next job reads
std::vector<uint64_t> stored_pair(Bench& b, unsigned slot, unsigned cls) {
  std::vector<uint64_t> pair;
  svScope scope = svGetScopeFromName("TOP.rpk_top.u_keystore.u_pair_peek");
  if (!b.check(scope != nullptr, "no key store peek in this build")) return pair;
  svSetScope(scope);
  int bank = rpk_keystore_peek_bank(int(slot));
  for (int offset : {kKsOffsetAm, kKsOffsetBm})
    for (unsigned w = 0; w < 8 * cls; w++)
      pair.push_back(uint64_t(rpk_keystore_peek_word(int(slot), offset + kKsPairStride * bank + int(w))));
  return pair;
}

// the pair a slot holds after n refreshes, A_M then B_M
std::vector<uint64_t> expected_pair(const RsaCrtKey& key, unsigned refreshes) {
  unsigned words = 16 * key.cls();
  if (refreshes == 0) {
    std::vector<uint64_t> load = key.words();
    return std::vector<uint64_t>(load.end() - words, load.end());
  }
  std::vector<uint64_t> chain = key.refreshed_pair_words(refreshes);
  return std::vector<uint64_t>(chain.end() - words, chain.end());
}

// each passed job on a slot squares its stored pair once, a failed job leaves it
void keys_crt_blinding(Bench& b) {
  SlotModel model;
  b.keys().seed(b.rng()());
  restart(b, model);
  RsaCrtKey key(b.rng(), 1), other(b.rng(), 1);
  if (load_slot(b, 1, key, "key of the refreshed slot")) model.loaded(1, key);
  if (load_slot(b, 2, other, "key of the idle slot")) model.loaded(2, other);
  b.check(stored_pair(b, 1, 1) == expected_pair(key, 0), "slot 1 does not hold the loaded pair");
  b.check(stored_pair(b, 2, 1) == expected_pair(other, 0), "slot 2 does not hold the loaded pair");

  // pass, pass, fail on an operand at N, pass
  struct Step {
    const char* what;
    bool pass;
  };
  const Step steps[] = {{"first job", true}, {"second job", true}, {"job with c = N", false}, {"fourth job", true}};
  unsigned refreshes = 0;
  for (const Step& step : steps) {
    std::vector<uint8_t> message = key.random_message(b.rng());
    if (!step.pass) {
      message.assign(64, 0);
      BN_bn2binpad(key.n(), message.data(), 64);
    }
    SlotJob job = place_crt(b, model, 0, 1, 1, message);
    run(b, 0, 1, kSlotJobTimeout);
    if (step.pass) {
      expect_job(b, job, kOk, key.sign(message), step.what);
      refreshes++;
    } else {
      expect_job(b, job, kBadOperand, {}, step.what);
    }
    b.check(stored_pair(b, 1, 1) == expected_pair(key, refreshes),
            "%s: slot 1 does not hold the pair squared %u times", step.what, refreshes);
    b.check(stored_pair(b, 2, 1) == expected_pair(other, 0), "%s: the pair of slot 2 changed", step.what);
  }
  b.check(refreshes == 3, "three jobs passed, %u refreshes counted", refreshes);
  check_slots(b, model, "after the blinding jobs");
}

// reset in mid-traffic with a load half taken, and words offered in the first cycle after reset
void keys_reset(Bench& b) {
  SlotModel model;
  b.keys().seed(b.rng()());
  b.keys().gap = 0.3;
  b.entropy().stall = 0.2;
  restart(b, model, 2);
  RsaCrtKey held(b.rng(), 1), late(b.rng(), 4), after(b.rng(), 1);
  if (load_slot(b, 1, held, "key before the reset")) model.loaded(1, held);
  if (load_slot(b, 2, ecc_scalar_words(b.rng(), 1), {}, "scalar before the reset")) model.loaded(2, kKeyEcc, 1);

  for (unsigned round = 0; round < 2; round++) {
    place_rsa(b, 0, 2, random_rsa(b.rng(), 2));
    place_crt(b, model, 1, 1, 1, held.random_message(b.rng()));
    b.doorbell(0, 1);
    b.doorbell(1, 1);
    b.tick(round * 1500);
    size_t id = offer_key(b, 4, late);
    b.wait_until([&] { return b.keys().loads[id].sent > b.keys().loads[id].words.size() / 2; }, 4000);
    b.check(b.keys().loads[id].sent > 0 && !b.keys().loads[id].finished, "round %u: the load is not half taken",
            round);

    // the root of trust restarts its load, so a header is valid in the first cycle after reset
    b.assert_reset();
    b.tick(3);
    b.keys().drop();
    b.keys().gap = 0;
    b.entropy().stall = 0;
    size_t again = offer_key(b, 4, after);
    b.tick(2);
    b.release_reset();
    model.reset();
    uint64_t first = b.reset_release();
    size_t entropy_at_release = b.entropy().delivered.size();
    uint64_t clear_seen = first;
    size_t entropy_at_clear = entropy_at_release;
    uint64_t start = b.cycle();
    while (!(b.read(reg::kStatus) & reg::kStatusZeroized) && b.cycle() - start < 4 * reg::kZeroizeBound) {
      clear_seen = b.axil().read_accept_cycle;
    }
    b.wait_zeroized();
    entropy_at_clear = words_taken_by(b, entropy_at_release, clear_seen);
    const KeySource& keys = b.keys();
    b.check(keys.ready_in_reset == 0, "round %u: s_key_ready high in reset", round);
    b.check(!keys.ready_seen || keys.first_ready >= clear_seen,
            "round %u: s_key_ready high at +%llu after reset, STATUS at +%llu showed ZEROIZED clear", round,
            (unsigned long long)(keys.first_ready - first), (unsigned long long)(clear_seen - first));
    b.check(keys.loads[again].first_offer <= first, "round %u: no key word valid in the first cycle after reset",
            round);
    b.check(entropy_at_clear == entropy_at_release, "round %u: entropy port took %zu words before ZEROIZED", round,
            entropy_at_clear - entropy_at_release);
    b.keys().gap = 0.3;
    b.entropy().stall = 0.2;
    b.wait_until([&] { return b.keys().loads[again].finished; }, load_timeout(after.words().size()));
    b.check(b.keys().loads[again].finished, "round %u: load after reset never finished", round);
    if (b.keys().loads[again].finished) model.loaded(4, after);
    b.tick(4);
    check_slots(b, model, "after a reset in mid-load");

    for (unsigned r = 0; r < 2; r++) {
      b.configure_ring(r, standard_ring(r));
      b.check(b.enable_ring(r) == kRespOkay, "ring %u enable after reset", r);
    }
    std::vector<uint8_t> message = after.random_message(b.rng());
    SlotJob emptied = place_crt(b, model, 0, 1, 1, held.random_message(b.rng()));
    SlotJob loaded = place_crt(b, model, 0, 4, 1, message);
    RsaJob plain = place_rsa(b, 1, 1, random_rsa(b.rng(), 1));
    b.doorbell(1, 1);
    run(b, 0, 2, 2 * kSlotJobTimeout);
    expect_job(b, emptied, kKeySlot, {}, "slot loaded before the reset");
    expect_job(b, loaded, kOk, after.sign(message), "slot loaded in the first cycles after reset");
    b.check(plain.job->code == kOk, "RSA_PUBLIC after reset posted %s", code_name(plain.job->code));
    if (load_slot(b, 1, held, "key for the next round")) model.loaded(1, held);
  }
  b.check_counters();
}

// the key store sweeps a slot of a class 8 key and its shadow pair, 481 words, at one word a cycle, so a
// request this often keeps a zeroization of the group pending without a gap
constexpr uint64_t kZeroizeGap = 128;
constexpr uint64_t kSlotZeroizeBound = 2612;

// A_M then B_M, big-endian, as key store words, least significant first
std::vector<uint64_t> pair_words(const std::vector<uint8_t>& pair) {
  size_t half = pair.size() / 2;
  std::vector<uint64_t> words;
  for (size_t start : {size_t(0), half})
    for (size_t w = 0; w < half / 8; w++) {
      uint64_t word = 0;
      for (size_t i = 0; i < 8; i++) word = word << 8 | pair[start + half - 8 * (w + 1) + i];
      words.push_back(word);
    }
  return words;
}

std::vector<uint8_t> loaded_pair(const RsaCrtKey& key) {
  std::vector<uint8_t> block = key.inline_block();
  return std::vector<uint8_t>(block.end() - 128 * key.cls(), block.end());
}

// the model's result and refreshed pair for a slot key holding this pair
PrivateResult model_crt(const RsaCrtKey& key, const std::vector<uint8_t>& pair, const std::vector<uint8_t>& message) {
  std::vector<uint8_t> block = key.inline_block();
  std::copy(pair.begin(), pair.end(), block.end() - pair.size());
  return Model::rsa_private_crt(key.cls(), message, block);
}

uint64_t crt_span(unsigned cls) {
  uint64_t val = 0, seq = 0;
  timing::private_schedule(kOpRsaPrivateCrt, cls, &val, &seq);
  return timing::private_fill(kOpRsaPrivateCrt, cls) + val + seq + timing::private_drain(kOpRsaPrivateCrt, cls);
}

// a message below every modulus of its class
std::vector<uint8_t> small_message(std::mt19937_64& rng, unsigned cls) {
  std::vector<uint8_t> message(64 * cls);
  for (auto& byte : message) byte = uint8_t(rng());
  message[0] = 0;
  return message;
}

// the model shares its slot pair with later predictions
void share_pair(Bench& b, unsigned slot, const std::vector<uint8_t>& pair) {
  size_t half = pair.size() / 2;
  b.model.slots[slot].am.assign(pair.begin(), pair.begin() + half);
  b.model.slots[slot].bm.assign(pair.begin() + half, pair.end());
}

// SLOT_STATUS reads of the job slots, for the LOCKED bit during a sequencer
struct LockLog {
  std::vector<std::pair<uint64_t, bool>> reads[kSlots];

  void sample(Bench& b, unsigned slot) {
    uint32_t value = read_slot(b, slot);
    reads[slot].push_back({b.axil().read_accept_cycle, (value & slot_bits::kLocked) != 0});
  }
  // LOCKED read between the job's validator done and its release: the job had copied its secret fields
  bool held_in_sequencer(const Job* job, unsigned slot) const {
    uint64_t release = job->cpl_valid - job->pred.drain;
    uint64_t sequencer = release - job->pred.seq;
    for (const auto& [cycle, locked] : reads[slot])
      if (cycle > sequencer && cycle < release && locked) return true;
    return false;
  }
  bool read_in_sequencer(const Job* job, unsigned slot) const {
    uint64_t release = job->cpl_valid - job->pred.drain;
    uint64_t sequencer = release - job->pred.seq;
    for (const auto& read : reads[slot])
      if (read.first > sequencer && read.first < release) return true;
    return false;
  }
};

struct PairJob {
  SlotJob slot_job;
  unsigned slot = 0;
  const RsaCrtKey* key = nullptr;
  std::vector<uint8_t> message;
  bool judged = false;
};

// the bench checks the destination against the code posted, and the test judges the code
void expect_posted(Bench& b, PairJob& pair_job, uint8_t code, const std::vector<uint8_t>& result) {
  JobPrediction& p = pair_job.slot_job.job->pred;
  p.code = code;
  p.dst_data = code == kOk ? result : zeros(pair_job.slot_job.dst_bytes);
  b.reference().write(pair_job.slot_job.dst, p.dst_data);
}

// slot jobs while SLOT_ZEROIZE of slots 2 and 3 follows without a pause
void keys_pair_refused(Bench& b) {
  SlotModel model;
  b.keys().seed(b.rng()());
  restart(b, model);
  RsaCrtKey small(b.rng(), 1), large(b.rng(), 8);
  const RsaCrtKey* keys[2] = {&small, &large};
  std::vector<uint8_t> pairs[2];
  for (unsigned s = 0; s < 2; s++) {
    if (!load_slot(b, uint8_t(s), *keys[s], "key of a job slot")) return;
    model.loaded(s, *keys[s]);
    pairs[s] = loaded_pair(*keys[s]);
    b.check(stored_pair(b, s, keys[s]->cls()) == pair_words(pairs[s]), "slot %u does not hold the loaded pair", s);
  }

  std::vector<PairJob> jobs;
  auto place = [&](unsigned slot) {
    PairJob pair_job;
    pair_job.slot = slot;
    pair_job.key = keys[slot];
    pair_job.message = keys[slot]->random_message(b.rng());
    pair_job.slot_job = place_crt(b, model, 0, uint8_t(slot), keys[slot]->cls(), pair_job.message);
    jobs.push_back(pair_job);
  };

  // code posted, destination left to the bench
  WriteBeatHook posted(b, [&](uint64_t, uint64_t addr, const uint8_t* data, uint16_t) {
    for (PairJob& pair_job : jobs) {
      Job* job = pair_job.slot_job.job;
      if (addr != job->desc_addr + kCplOffset || !job->fetched || job->done) continue;
      if (data[1] != kOk && data[1] != kKeySlot) continue;
      expect_posted(b, pair_job, data[1], pair_job.key->sign(pair_job.message));
    }
  });

  LockLog locks;
  unsigned refused_locked = 0, refused_unlocked = 0, passed = 0;
  auto judge = [&](PairJob& pair_job, const char* phase) {
    Job* job = pair_job.slot_job.job;
    if (pair_job.judged || !job->done) return;
    pair_job.judged = true;
    unsigned s = pair_job.slot;
    char what[96];
    snprintf(what, sizeof what, "%s job %u on slot %u (class %u)", phase, job->k, s, pair_job.key->cls());
    PrivateResult model_result = model_crt(*pair_job.key, pairs[s], pair_job.message);
    b.check(model_result.code == kOk, "%s: the model refuses the slot's key and pair", what);
    std::vector<uint64_t> stored = stored_pair(b, s, pair_job.key->cls());
    std::vector<uint8_t> seen = b.get(pair_job.slot_job.dst, pair_job.slot_job.dst_bytes);
    bool locked = locks.held_in_sequencer(job, s);
    if (job->code == kOk) {
      passed++;
      b.check(seen == model_result.result && seen == pair_job.key->sign(pair_job.message),
              "%s: released a result that is not the model's", what);
      // a pair left unchanged is followed as the slot holds it, so later jobs are judged on their own
      if (b.check(stored != pair_words(pairs[s]), "%s: released its result and left the slot's pair unchanged", what)) {
        b.check(stored == pair_words(model_result.pair), "%s: slot pair is not the model's refreshed pair", what);
        pairs[s] = model_result.pair;
      }
      share_pair(b, s, pairs[s]);
    } else if (job->code == kKeySlot) {
      (locked ? refused_locked : refused_unlocked)++;
      b.check(seen == zeros(seen.size()), "%s: KEY_SLOT with a destination that is not zeros", what);
      b.check(stored == pair_words(pairs[s]), "%s: KEY_SLOT and the slot's pair changed", what);
      share_pair(b, s, pairs[s]);
    } else {
      b.check(false, "%s: posted %s, only OK or KEY_SLOT are allowed", what, code_name(job->code));
    }
    b.check(locks.read_in_sequencer(job, s), "%s: no SLOT_STATUS read fell inside its sequencer", what);
    b.info("%s: %s, span %llu, slot %s during the sequencer", what, code_name(job->code),
           (unsigned long long)job->span, locked ? "locked" : "not locked");
  };

  // zeroize stream over the first three jobs
  place(0);
  place(1);
  place(0);
  unsigned requests = 0;
  auto zeroize = [&] {
    b.expect_write(reg::kSlotZeroize, (1u << 2) | (1u << 3), kRespOkay, "SLOT_ZEROIZE slots 2 and 3");
    model.zeroized(2);
    model.zeroized(3);
    requests++;
  };
  zeroize();
  b.doorbell(0, 3);
  uint64_t limit = 0;
  for (const PairJob& pair_job : jobs) limit += 2 * crt_span(pair_job.key->cls());
  auto all_done = [&] {
    return std::all_of(jobs.begin(), jobs.end(), [](const PairJob& pair_job) { return pair_job.slot_job.job->done; });
  };
  uint64_t start = b.cycle();
  while (!all_done() && b.cycle() - start < limit + 20000) {
    zeroize();
    locks.sample(b, 0);
    locks.sample(b, 1);
    for (PairJob& pair_job : jobs) judge(pair_job, "zeroizing");
    b.wait_until(all_done, kZeroizeGap);
  }
  uint64_t last_request = b.cycle();
  b.check(all_done(), "jobs beside the zeroize stream did not complete in %llu cycles",
          (unsigned long long)(limit + 20000));
  for (PairJob& pair_job : jobs) judge(pair_job, "zeroizing");
  b.info("%u SLOT_ZEROIZE requests of slots 2 and 3 over %llu cycles", requests,
         (unsigned long long)(last_request - start));

  // every zeroization of the group has ended, so the allowance starts afresh
  b.tick(unsigned(kSlotZeroizeBound + 100));
  size_t before = jobs.size();
  place(1);
  place(0);
  b.doorbell(0, 2);
  start = b.cycle();
  auto quiet_done = [&] {
    return std::all_of(jobs.begin() + long(before), jobs.end(),
                       [](const PairJob& pair_job) { return pair_job.slot_job.job->done; });
  };
  while (!quiet_done() && b.cycle() - start < limit) {
    locks.sample(b, 0);
    locks.sample(b, 1);
    for (PairJob& pair_job : jobs) judge(pair_job, "quiet");
    b.wait_until(quiet_done, 1000);
  }
  b.check(quiet_done(), "jobs after the zeroizations did not complete");
  for (PairJob& pair_job : jobs) judge(pair_job, "quiet");
  b.info("%u passed, %u KEY_SLOT with the slot locked in the sequencer, %u without", passed, refused_locked,
         refused_unlocked);

  // the allowance used: 61 cycles by the first job, 414 at the end of the class 8 job's copy and 542 at the end
  // of its write-back, so that write-back is refused and the copy behind it too; none once the stream ends
  const uint8_t expected[] = {kOk, kKeySlot, kKeySlot, kOk, kOk};
  for (size_t i = 0; i < jobs.size(); i++)
    b.check(jobs[i].slot_job.job->code == expected[i], "job %zu on slot %u posted %s, the allowance gives %s", i,
            jobs[i].slot, code_name(jobs[i].slot_job.job->code), code_name(expected[i]));
  b.check(locks.held_in_sequencer(jobs[1].slot_job.job, 1),
          "slot 1 was not seen locked in the class 8 job's sequencer, so its key copy was not seen to pass");
  check_slots(b, model, "after the refused write-back");
  b.check_counters();
}

// slot jobs on two rings beside zeroize bursts, reloads and ring aborts at random cycles
void keys_random(Bench& b) {
  SlotModel model;
  b.keys().seed(b.rng()());
  b.keys().gap = 0.1;
  restart(b, model, 2);
  std::mt19937_64& rng = b.rng();

  struct Tracked {
    const RsaCrtKey* key = nullptr;
    std::vector<uint8_t> pair;
    uint64_t changed = 0;
    bool loading = false;
  };
  std::vector<std::unique_ptr<RsaCrtKey>> keys;
  Tracked slots[kSlots];
  uint64_t group_request[2] = {0, 0};
  bool group_requested[2] = {false, false};
  // job slots, and slot 3 now and then; during a burst most jobs name a slot of its group, so that jobs
  // spend its allowance
  const unsigned used[] = {0, 1, 2, 4, 5};
  uint32_t burst_slots = 0;
  auto pick_slot = [&rng, &used, &burst_slots] {
    if (burst_slots && rng() % 10 < 7) return burst_slots & 0xf ? unsigned(rng() % 3) : 4 + unsigned(rng() % 2);
    return rng() % 10 ? used[rng() % 5] : 3u;
  };

  auto new_key = [&](unsigned cls) {
    keys.push_back(std::make_unique<RsaCrtKey>(rng, cls));
    return keys.back().get();
  };
  for (unsigned s : {0u, 1u, 2u, 4u, 5u}) {
    const RsaCrtKey* key = new_key(1 + unsigned(rng() % 2));
    if (!load_slot(b, uint8_t(s), *key, "first load")) return;
    model.loaded(s, *key);
    slots[s].key = key;
    slots[s].pair = loaded_pair(*key);
  }

  struct RandomJob {
    SlotJob slot_job;
    unsigned slot = 0;
    unsigned cls = 1;
    std::vector<uint8_t> message;
    uint64_t placed = 0;
    std::set<const RsaCrtKey*> held;
    bool judged = false;
  };
  std::vector<std::unique_ptr<RandomJob>> jobs;

  // code posted, destination left to the bench
  WriteBeatHook posted(b, [&](uint64_t, uint64_t addr, const uint8_t* data, uint16_t) {
    for (auto& random_job : jobs) {
      Job* job = random_job->slot_job.job;
      if (addr != job->desc_addr + kCplOffset || !job->fetched || job->done || job->pred.early) continue;
      if (data[1] != kOk && data[1] != kKeySlot) continue;
      std::vector<uint8_t> seen = b.get(random_job->slot_job.dst, random_job->slot_job.dst_bytes);
      std::vector<uint8_t> result;
      for (const RsaCrtKey* key : random_job->held) {
        if (key->cls() != random_job->cls) continue;
        result = key->sign(random_job->message);
        if (result == seen) break;
      }
      JobPrediction& p = job->pred;
      p.code = data[1];
      p.dst_data = data[1] == kOk ? result : zeros(random_job->slot_job.dst_bytes);
      if (data[1] == kOk && result.empty()) p.dst_data = zeros(random_job->slot_job.dst_bytes);
      b.reference().write(random_job->slot_job.dst, p.dst_data);
    }
  });

  unsigned counts[kCodes] = {};
  unsigned pair_checks = 0, refused_stable = 0;
  auto judge = [&](RandomJob& random_job) {
    Job* job = random_job.slot_job.job;
    if (random_job.judged || !job->done) return;
    random_job.judged = true;
    counts[job->code]++;
    unsigned s = random_job.slot;
    Tracked& slot = slots[s];
    bool stable = slot.key && !slot.loading && slot.changed < random_job.placed && slot.key->cls() == random_job.cls;
    char what[80];
    snprintf(what, sizeof what, "ring %u job %u on slot %u", job->ring, job->k, s);
    std::vector<uint8_t> seen = b.get(random_job.slot_job.dst, random_job.slot_job.dst_bytes);
    if (job->code == kOk) {
      bool known = false;
      for (const RsaCrtKey* key : random_job.held)
        known |= key->cls() == random_job.cls && seen == key->sign(random_job.message);
      b.check(known, "%s: OK with a result of no key its slot held", what);
      if (stable) {
        PrivateResult next = model_crt(*slot.key, slot.pair, random_job.message);
        std::vector<uint64_t> stored = stored_pair(b, s, slot.key->cls());
        bool unchanged = stored == pair_words(slot.pair);
        b.check(stored == pair_words(next.pair), "%s: OK and the slot's pair is not the model's refreshed pair%s",
                what, unchanged ? " (unchanged)" : "");
        if (!unchanged) slot.pair = next.pair;
        pair_checks++;
      }
    } else if (job->code == kKeySlot || (job->code == kAborted && job->abort_allowed)) {
      if (job->code == kKeySlot) {
        unsigned g = s / 4;
        bool zeroizing = group_requested[g] && group_request[g] + kSlotZeroizeBound >= random_job.placed;
        b.check(!stable || zeroizing, "%s: KEY_SLOT with its slot unchanged and no zeroization of its group", what);
        refused_stable += stable;
      }
      if (stable) {
        b.check(stored_pair(b, s, slot.key->cls()) == pair_words(slot.pair), "%s: %s and the slot's pair changed",
                what, code_name(job->code));
        pair_checks++;
      }
    } else {
      b.check(false, "%s: posted %s", what, code_name(job->code));
    }
    if (stable) share_pair(b, s, slot.pair);
  };
  auto judge_all = [&] {
    for (auto& random_job : jobs) judge(*random_job);
  };

  // pending loads and the zeroize burst
  struct PendingLoad {
    size_t id;
    unsigned slot;
    const RsaCrtKey* key;
  };
  std::vector<PendingLoad> loads;
  auto follow_loads = [&] {
    for (auto it = loads.begin(); it != loads.end();) {
      if (!b.keys().loads[it->id].finished) {
        ++it;
        continue;
      }
      model.loaded(it->slot, *it->key);
      Tracked& slot = slots[it->slot];
      slot.key = it->key;
      slot.pair = loaded_pair(*it->key);
      slot.loading = false;
      slot.changed = b.cycle();
      for (auto& random_job : jobs)
        if (!random_job->slot_job.job->done && random_job->slot == it->slot) random_job->held.insert(it->key);
      it = loads.erase(it);
    }
  };
  uint64_t burst_end = 0;
  auto zeroize = [&](uint32_t mask) {
    b.expect_write(reg::kSlotZeroize, mask, kRespOkay, "SLOT_ZEROIZE in the random run");
    for (unsigned s = 0; s < kSlots; s++) {
      if (!(mask >> s & 1)) continue;
      model.zeroized(s);
      slots[s].key = nullptr;
      slots[s].pair.clear();
      slots[s].changed = b.cycle();
      group_request[s / 4] = b.cycle();
      group_requested[s / 4] = true;
    }
  };

  unsigned placed = 0, bursts = 0, aborts = 0, reloads = 0, requests = 0;
  // a slot is reloaded only with no job of its own queued, so every job runs wholly on one key
  auto place_jobs = [&](unsigned r, unsigned count) {
    RingState& rs = b.ring(r);
    unsigned ready = 0;
    while (ready < count && rs.placed - rs.tail < rs.entries() - 1) {
      unsigned slot = pick_slot();
      if (slots[slot].loading) break;
      auto random_job = std::make_unique<RandomJob>();
      random_job->slot = slot;
      const RsaCrtKey* key = slots[slot].key;
      random_job->cls = key ? key->cls() : 1 + unsigned(rng() % 2);
      random_job->message = small_message(rng, random_job->cls);
      random_job->placed = b.cycle();
      if (key) random_job->held.insert(key);
      random_job->slot_job = place_crt(b, model, r, uint8_t(slot), random_job->cls, random_job->message);
      jobs.push_back(std::move(random_job));
      ready++;
    }
    if (ready) b.check(b.doorbell(r, ready) == kRespOkay, "ring %u doorbell of %u refused", r, ready);
    placed += ready;
  };

  constexpr unsigned kSteps = 40;
  for (unsigned step = 0; step < kSteps; step++) {
    unsigned action = unsigned(rng() % 20);
    if (action < 9) {
      place_jobs(unsigned(rng() % 2), 1 + unsigned(rng() % 3));
    } else if (action < 13 && !burst_slots) {
      // a burst with enough jobs of its group queued to spend the allowance now and then
      unsigned g = unsigned(rng() % 2);
      uint32_t mask = g ? uint32_t(1 + rng() % 3) << 6 : 1u << 3;
      if (rng() % 4 == 0) mask |= 1u << (g ? 4 + rng() % 2 : rng() % 3);
      for (const PendingLoad& load : loads) mask &= ~(1u << load.slot);
      if (mask) {
        burst_slots = mask;
        burst_end = b.cycle() + 100000 + rng() % 500000;
        bursts++;
        place_jobs(0, 3 + unsigned(rng() % 4));
        place_jobs(1, 3 + unsigned(rng() % 4));
      }
    } else if (action < 16 && loads.size() < 2) {
      unsigned s = pick_slot();
      bool busy = std::any_of(jobs.begin(), jobs.end(), [s](const std::unique_ptr<RandomJob>& random_job) {
        return random_job->slot == s && !random_job->slot_job.job->done;
      });
      if (!slots[s].loading && !busy && !(burst_slots >> s & 1)) {
        const RsaCrtKey* key = new_key(1 + unsigned(rng() % 2));
        loads.push_back({offer_key(b, uint8_t(s), *key), s, key});
        slots[s].loading = true;
        slots[s].changed = b.cycle();
        reloads++;
      }
    }
    if ((action == 16 && rng() % 3 == 0) || (step == kSteps / 2 && !aborts)) {
      unsigned r = unsigned(rng() % 2);
      b.abort_ring(r);
      aborts++;
      bool ended = b.wait_until(
          [&] {
            judge_all();
            follow_loads();
            return (b.read(reg::ring(r, reg::kRingCtrl)) & reg::kAbort) == 0;
          },
          2 * kSlotJobTimeout / 10);
      b.check(ended, "ring %u abort did not complete", r);
      b.ring(r).aborting = false;
      b.ring(r).enabled = false;
      b.check(b.enable_ring(r) == kRespOkay, "ring %u enable after its abort", r);
    }

    // wait, with the burst running
    uint64_t until = b.cycle() + 1000 + rng() % 20000;
    while (b.cycle() < until) {
      judge_all();
      follow_loads();
      if (burst_slots && b.cycle() >= burst_end) burst_slots = 0;
      if (burst_slots) {
        zeroize(burst_slots);
        requests++;
      }
      b.tick(unsigned(burst_slots ? kZeroizeGap : 256));
    }
  }

  // the jobs left in turn, then the loads behind them
  burst_slots = 0;
  uint64_t limit = 20000;
  for (auto& random_job : jobs)
    if (!random_job->slot_job.job->done) limit += 2 * crt_span(random_job->cls);
  for (const PendingLoad& load : loads) limit += load_timeout(load.key->words().size());
  uint64_t start = b.cycle();
  while (b.cycle() - start < limit) {
    judge_all();
    follow_loads();
    bool idle = loads.empty() && std::all_of(jobs.begin(), jobs.end(), [](const std::unique_ptr<RandomJob>& job) {
                  return job->slot_job.job->done;
                });
    if (idle) break;
    b.tick(256);
  }
  b.check(loads.empty(), "%zu key loads did not finish within %llu cycles", loads.size(),
          (unsigned long long)limit);
  b.wait_jobs(20000);
  judge_all();
  for (auto& random_job : jobs)
    b.check(random_job->judged, "ring %u job %u on slot %u never completed", random_job->slot_job.job->ring,
            random_job->slot_job.job->k, random_job->slot);
  b.info("%u jobs: %u OK, %u KEY_SLOT (%u on an unchanged slot), %u ABORTED; %u pair checks, %u bursts of %u "
         "requests, %u loads, %u aborts", placed, counts[kOk], counts[kKeySlot], refused_stable, counts[kAborted],
         pair_checks, bursts, requests, reloads, aborts);
  b.tick(unsigned(kSlotZeroizeBound));
  check_slots(b, model, "after the random run");
  b.check_counters();
}

#ifdef RPK_FAULT_BUILD

std::string plusarg(const char* name, const char* fallback) {
  std::string match = Verilated::threadContextp()->commandArgsPlusMatch(name);
  std::string prefix = std::string("+") + name;
  return match.size() > prefix.size() ? match.substr(prefix.size()) : fallback;
}

// the bench counts an alarm as an error unless it offers a way to expect one
template <class B>
auto expect_alarm(B& bench, int) -> decltype(bench.alarm_expected = true, bool()) {
  bench.alarm_expected = true;
  return true;
}
template <class B>
bool expect_alarm(B&, long) {
  return false;
}

struct FaultState {
  uint64_t alarm_cycle = 0;
  bool alarmed = false;
  std::set<Job*> rewriting;
  std::map<Job*, std::set<uint64_t>> zero_after_alarm;
  uint64_t first_result_beat = 0;
  Job* watched = nullptr;
};

// the running job of a fault round, which the flip meets at the moment its row names
Job* place_running(Bench& b, SlotModel& model, const std::string& when, const RsaCrtKey& key,
                   const std::vector<uint64_t>& scalar) {
  if (when == "crt") return place_crt(b, model, 0, 1, 1, key.random_message(b.rng())).job;
  if (when == "ecdh" || when == "ecdh-seq") {
    EcdhCase p256 = ecdh_case(b.rng(), 1, std::vector<uint64_t>(scalar.begin() + 1, scalar.end()));
    return place_slot_job(b, model, 0, kOpEcdh, 1, 0, p256.input, 32).job;
  }
  return place_rsa(b, 0, 4, random_rsa(b.rng(), 4)).job;
}

// one injection: alarm and cause, FAULT records, zeros, zeroized stores, idle master, no dispatch
// A span row waits for its alarm until two cycles after the running job's sequencer done is due, when the
// registered SPAN flag has reached the monitor; any other row waits at most the zeroization bound.
void fault_round(Bench& b, const FaultPoint& point, const std::vector<ZeroizeProbe>& probes,
                 const std::string& when, bool span = false) {
  SlotModel model;
  restart(b, model, 2);
  b.check_spans = true;
  std::vector<uint64_t> scalar = ecc_scalar_words(b.rng(), 1);
  if (load_slot(b, 0, scalar, {}, "scalar before the fault")) model.loaded(0, kKeyEcc, 1);
  RsaCrtKey key(b.rng(), 1);
  if (load_slot(b, 1, key, "key before the fault")) model.loaded(1, key);

  FaultState state;
  WriteBeatHook watch(b, [&state](uint64_t cycle, uint64_t addr, const uint8_t* data, uint16_t) {
    Job* watched = state.watched;
    if (watched && !state.first_result_beat && watched->pred.dst.holds_beat(addr)) state.first_result_beat = cycle;
    for (Job* job : state.rewriting) {
      if (!job->pred.dst.holds_beat(addr)) continue;
      bool clear = std::all_of(data, data + kBeatBytes, [](uint8_t byte) { return byte == 0; });
      if (clear) state.zero_after_alarm[job].insert(addr);
      // the destination is written again from its first beat, so the bench sees each beat once
      auto it = job->dst_count.find(addr);
      if (it != job->dst_count.end() && it->second > 0) it->second--;
    }
  });

  Job* running = place_running(b, model, when, key, scalar);
  RsaJob prefetched = place_rsa(b, 0, 4, random_rsa(b.rng(), 4));
  RsaJob waiting = place_rsa(b, 1, 1, random_rsa(b.rng(), 1));
  state.watched = running;
  b.doorbell(0, 2);
  // a key store word is flipped before the ECC program's key copy, so neither moment waits for the prefetch
  bool early = when == "fill" || when == "ecdh";
  if (early)
    b.wait_until([&] { return running->fetched; }, 4000);
  else
    b.wait_until([&] { return running->fetched && prefetched.job->fetched; }, 4000);
  const JobPrediction& p = running->pred;
  if (when == "drain") {
    b.wait_until([&] { return state.first_result_beat != 0; }, rsa_timeout(4, 1));
    b.check(state.first_result_beat != 0, "%s: the running job never drained", point.name.c_str());
  } else {
    uint64_t target = running->t0 + (early ? p.fill / 2 : p.fill + p.val + p.seq / 2);
    b.check(target >= b.cycle(), "line %u: the %s moment passed before the flip", point.line, when.c_str());
    if (target > b.cycle()) b.tick(unsigned(target - b.cycle()));
  }
  b.doorbell(1, 1);

  Signal target;
  if (!b.check(target.resolve(point.name), "fault point line %u: '%s' does not resolve in the built model",
               point.line, point.name.c_str()))
    return;
  Signal alarm, cause;
  b.check(alarm.resolve("alarm") && cause.resolve("alarm_cause"), "alarm pins do not resolve");
  if (!expect_alarm(b, 0)) b.info("note: the bench has no alarm_expected flag and counts the alarm as an error");
  std::string error;
  uint64_t injected = b.cycle();
  bool flipped = target.flip(point.bits, &error);
  if (!b.check(flipped, "fault point line %u: %s", point.line, error.c_str())) return;
  b.info("line %u: flipped %s at cycle %llu, %s (%s)", point.line, target.path().c_str(),
         (unsigned long long)injected, when.c_str(), point.description.c_str());

  uint64_t due = running->t0 + p.fill + p.val + p.seq;
  uint64_t within = span && due + 2 > injected ? due + 2 - injected : reg::kZeroizeBound;
  state.alarmed = b.wait_until([&] { return alarm.low_bits() != 0; }, unsigned(within));
  if (!b.check(state.alarmed, "line %u: no alarm within %llu cycles of the flip of %s", point.line,
               (unsigned long long)within, target.path().c_str()))
    return;
  state.alarm_cycle = b.cycle();
  b.info("line %u: alarm %llu cycles after the flip, %lld after the sequencer done was due", point.line,
         (unsigned long long)(state.alarm_cycle - injected), (long long)(state.alarm_cycle - due));
  if (span && point.cause == reg::kCauseSpan)
    b.check(state.alarm_cycle == due + 2, "line %u: SPAN alarm %lld cycles after the sequencer done was due, 2 expected",
            point.line, (long long)(state.alarm_cycle - due));
  b.check(cause.low_bits() == point.cause, "line %u: alarm_cause 0x%02llx, expected 0x%02x", point.line,
          (unsigned long long)cause.low_bits(), point.cause);
  b.check_spans = false;
  std::vector<Job*> in_flight(b.in_flight().begin(), b.in_flight().end());
  std::map<Job*, std::vector<uint8_t>> before_alarm;
  for (Job* job : in_flight) {
    job->pred.code = kFault;
    if (!job->dst_count.empty()) state.rewriting.insert(job);
    before_alarm[job] = b.get(job->pred.dst.addr, job->pred.dst.bytes);
  }
  b.check(in_flight.size() == 2, "line %u: %zu jobs in flight at the alarm, two expected", point.line,
          in_flight.size());

  // the stores are clear within the zeroization bound of the alarm
  uint64_t zeroized_by = state.alarm_cycle + reg::kZeroizeBound;
  if (zeroized_by > b.cycle()) b.tick(unsigned(zeroized_by - b.cycle()));
  for (const ZeroizeProbe& probe : probes) {
    Signal store;
    if (!b.check(store.resolve(probe.name), "zeroize probe line %u: '%s' does not resolve in the built model",
                 probe.line, probe.name.c_str()))
      continue;
    std::string first_set;
    bool clear = store.zero(probe, &first_set);
    b.check(clear, "line %u: %s (%s) not zeroized %u cycles after the alarm: %s", point.line,
            probe.name.c_str(), probe.description.c_str(), reg::kZeroizeBound, first_set.c_str());
  }
  model.zeroized_all();
  check_slots(b, model, "after the alarm");

  // every job in flight posts FAULT, over a zeroed destination when it held an operand bank at the alarm and
  // over the destination it found otherwise, then the master goes idle
  bool settled = b.wait_until(
      [&] {
        return b.in_flight().empty() && b.memory().reads_outstanding() == 0 && b.memory().writes_outstanding() == 0;
      },
      rsa_timeout(4, 2));
  b.check(settled, "line %u: jobs in flight or bursts open long after the alarm", point.line);
  for (Job* job : in_flight) {
    b.check(job->done && job->code == kFault, "line %u: ring %u job %u posted %s, FAULT expected", point.line,
            job->ring, job->k, job->done ? code_name(job->code) : "nothing");
    std::vector<uint8_t> seen = b.get(job->pred.dst.addr, job->pred.dst.bytes);
    if (b.held_bank_at_alarm(job))
      b.check(seen == zeros(seen.size()), "line %u: ring %u job %u destination not zeros after FAULT", point.line,
              job->ring, job->k);
    else
      b.check(seen == before_alarm[job], "line %u: ring %u job %u held no operand bank at the alarm but its "
              "destination changed", point.line, job->ring, job->k);
  }
  for (Job* job : state.rewriting) {
    unsigned beats = unsigned(job->pred.dst.beats());
    b.check(state.zero_after_alarm[job].size() == beats,
            "line %u: draining job rewrote %zu of %u destination beats with zeros after the alarm", point.line,
            state.zero_after_alarm[job].size(), beats);
  }
  b.tick(50);
  uint8_t resp = 0;
  uint32_t status = b.read(reg::kStatus, &resp);
  uint32_t alarm_reg = b.read(reg::kAlarm);
  b.check((status & (reg::kStatusAlarm | reg::kStatusDmaIdle)) == (reg::kStatusAlarm | reg::kStatusDmaIdle) &&
              (status >> 8 & 0xff) == point.cause,
          "line %u: STATUS 0x%08x, ALARM, DMA_IDLE and cause 0x%02x expected", point.line, status, point.cause);
  b.check(alarm_reg == (1u | point.cause << 8), "line %u: ALARM 0x%08x, expected 0x%08x", point.line, alarm_reg,
          1u | point.cause << 8);

  // nothing more is dispatched, queued or newly doorbelled
  place_rsa(b, 0, 1, random_rsa(b.rng(), 1));
  b.doorbell(0, 1);
  uint64_t quiet = b.cycle();
  b.tick(3000);
  b.check(!waiting.job->fetched, "line %u: ring 1 job fetched after the alarm", point.line);
  b.check(b.memory().last_request_cycle() < quiet, "line %u: bus request %llu cycles after the master went idle",
          point.line, (unsigned long long)(b.memory().last_request_cycle() - quiet));
  b.check(alarm.low_bits() == 1 && cause.low_bits() == point.cause, "line %u: alarm or cause changed before reset",
          point.line);

  // a reset clears the alarm and the engine works again
  restart(b, model);
  b.check_spans = true;
  b.expect_read(reg::kAlarm, 0, "ALARM after reset");
  b.check(alarm.low_bits() == 0, "line %u: alarm still high after reset", point.line);
  RsaJob fresh = place_rsa(b, 0, 1, random_rsa(b.rng(), 1));
  run(b, 0, 1, rsa_timeout(1, 1));
  b.check(fresh.job->code == kOk, "line %u: job after reset posted %s", point.line, code_name(fresh.job->code));
}

// SLOT_ZEROIZE of slot 1 again and again while jobs on slots 0, 2 and 3 copy their keys and write back
// their pairs; every job passes and every pair is selected, with the sweeps giving way in the shared ram
void keys_zeroize_shared(Bench& b) {
  SlotModel model;
  b.keys().seed(b.rng()());
  restart(b, model);
  std::vector<std::unique_ptr<RsaCrtKey>> keys;
  for (uint8_t s = 0; s < 4; s++) {
    keys.push_back(std::make_unique<RsaCrtKey>(b.rng(), 1));
    if (load_slot(b, s, *keys.back(), "key in the first ram")) model.loaded(s, *keys.back());
  }

  Signal select, yield, active;
  bool named = select.resolve("u_keystore.sel_reg") && yield.resolve("u_keystore.u_mem.gen_ram[0].yield_reg") &&
               active.resolve("u_keystore.u_mem.gen_ram[0].active_reg");
  if (!b.check(named, "key store select bits or sweep registers do not resolve in the built model")) return;

  const unsigned slots[] = {0, 2, 3};
  constexpr unsigned kRounds = 2;
  std::vector<SlotJob> jobs;
  std::vector<std::vector<uint8_t>> messages;
  for (unsigned round = 0; round < kRounds; round++)
    for (unsigned s : slots) {
      messages.push_back(keys[s]->random_message(b.rng()));
      jobs.push_back(place_crt(b, model, 0, uint8_t(s), 1, messages.back()));
    }

  unsigned toggles[4] = {};
  uint64_t last_select = select.low_bits();
  uint64_t last_yield = yield.low_bits();
  uint64_t gave_way = 0;
  unsigned requests = 0;
  auto watch = [&] {
    uint64_t now = select.low_bits();
    for (unsigned s = 0; s < 4; s++) toggles[s] += unsigned((now ^ last_select) >> s & 1);
    last_select = now;
    uint64_t left = yield.low_bits();
    if (active.low_bits() && left < last_yield) gave_way += last_yield - left;
    last_yield = left;
    return std::all_of(jobs.begin(), jobs.end(), [](const SlotJob& job) { return job.job->done; });
  };
  b.doorbell(0, unsigned(jobs.size()));
  uint64_t start = b.cycle();
  while (!watch() && b.cycle() - start < jobs.size() * kSlotJobTimeout) {
    b.expect_write(reg::kSlotZeroize, 1u << 1, kRespOkay, "SLOT_ZEROIZE slot 1 beside the jobs");
    model.zeroized(1);
    requests++;
    b.wait_until(watch, 300);
  }
  b.wait_jobs(kSlotJobTimeout);
  b.info("%u zeroize requests of slot 1, the sweep gave way in %llu cycles", requests,
         (unsigned long long)gave_way);
  for (size_t i = 0; i < jobs.size(); i++)
    expect_job(b, jobs[i], kOk, keys[slots[i % 3]]->sign(messages[i]), "job beside the zeroize of slot 1");
  for (unsigned s : slots)
    b.check(toggles[s] == kRounds, "slot %u: pair selected %u times for %u passed jobs", s, toggles[s], kRounds);
  b.check(toggles[1] == 0, "slot 1: pair select moved under its zeroize");
  b.check(gave_way > 0, "no sweep of slot 1 gave way to a key command, so the test missed its case");
  check_slots(b, model, "after the jobs beside the zeroize");
}

// a result word that fails its SECDED check on the way to the bus: one bit of each entry of the write beat
// buffer is flipped after the first result beat, and the job ends with INTEGRITY, zeros over its destination and
// no alarm; the next job passes
void drain_integrity(Bench& b) {
  SlotModel model;
  restart(b, model);
  constexpr unsigned kBeatEntries = 4;
  std::vector<Signal> entries(kBeatEntries);
  for (unsigned i = 0; i < kBeatEntries; i++) {
    std::string name = "u_dma.u_wr.u_data.u_beat_fifo.gen_flops.mem_reg[" + std::to_string(i) + "]";
    if (!b.check(entries[i].resolve(name), "'%s' does not resolve in the built model", name.c_str())) return;
  }

  RsaJob running = place_rsa(b, 0, 4, random_rsa(b.rng(), 4));
  Job* job = running.job;
  uint64_t first_beat = 0;
  bool flipped = false;
  // the destination is written again with zeros, so the bench sees each beat once
  WriteBeatHook watch(b, [&](uint64_t cycle, uint64_t addr, const uint8_t* data, uint16_t) {
    if (!job->pred.dst.holds_beat(addr)) return;
    if (!first_beat) first_beat = cycle;
    if (!flipped) return;
    bool clear = std::all_of(data, data + kBeatBytes, [](uint8_t byte) { return byte == 0; });
    auto it = job->dst_count.find(addr);
    if (clear && it != job->dst_count.end() && it->second > 0) it->second--;
  });
  b.doorbell(0, 1);
  b.wait_until([&] { return first_beat != 0; }, rsa_timeout(4, 1));
  if (!b.check(first_beat != 0, "the job never drained")) return;

  std::string error;
  for (Signal& entry : entries)
    if (!b.check(entry.flip({0}, &error), "%s", error.c_str())) return;
  flipped = true;
  b.info("flipped bit 0 of the %u write beat entries at cycle %llu, %llu cycles after the first result beat",
         kBeatEntries, (unsigned long long)b.cycle(), (unsigned long long)(b.cycle() - first_beat));
  job->pred.code = kIntegrity;
  b.check_spans = false;
  b.wait_jobs(rsa_timeout(4, 1));
  b.check(job->done && job->code == kIntegrity, "job posted %s, INTEGRITY expected",
          job->done ? code_name(job->code) : "nothing");
  b.check(b.get(job->pred.dst.addr, job->pred.dst.bytes) == zeros(job->pred.dst.bytes),
          "destination not zeros after INTEGRITY");
  b.expect_read(reg::kAlarm, 0, "ALARM after INTEGRITY");

  b.check_spans = true;
  RsaJob next = place_rsa(b, 0, 4, random_rsa(b.rng(), 4));
  run(b, 0, 1, rsa_timeout(4, 1));
  b.check(next.job->code == kOk, "job after INTEGRITY posted %s", code_name(next.job->code));
}

// An RSA_PRIVATE_CRT job with an inline key and a flip of the ECC sequencer's up-counter, which the job leaves
// idle, a set number of cycles after the last beat of its pair area. An alarm up to two cycles after the job's
// last write response finds the job holding its bank: it writes zeros over its destination and leaves the
// refreshed pair. From the third cycle on it keeps the result and the refreshed pair. The rounds move the flip
// a cycle at a time until the alarm reaches the third cycle.
// each half of a pair squared in the Montgomery domain, X_M^2 / R mod the modulus
std::vector<uint8_t> pair_squared(const std::vector<uint8_t>& pair, const std::vector<uint8_t>& modulus) {
  BN_CTX* ctx = BN_CTX_new();
  BIGNUM* n = from_bytes(modulus);
  BIGNUM* r_inv = BN_new();
  BN_set_bit(r_inv, int(8 * modulus.size()));
  BN_mod_inverse(r_inv, r_inv, n, ctx);
  std::vector<uint8_t> out;
  for (size_t half = 0; half < 2; half++) {
    BIGNUM* x = from_bytes(std::vector<uint8_t>(pair.begin() + long(half * modulus.size()),
                                                pair.begin() + long((half + 1) * modulus.size())));
    BN_mod_sqr(x, x, n, ctx);
    BN_mod_mul(x, x, r_inv, n, ctx);
    std::vector<uint8_t> bytes = to_bytes(x, modulus.size());
    out.insert(out.end(), bytes.begin(), bytes.end());
    BN_free(x);
  }
  BN_free(n);
  BN_free(r_inv);
  BN_CTX_free(ctx);
  return out;
}

struct PairWindowRound {
  uint64_t response = 0;
  uint64_t rise = 0;
  bool kept = false;
};

PairWindowRound pair_window_round(Bench& b, int delay) {
  PairWindowRound round;
  SlotModel model;
  restart(b, model);
  Verilated::threadContextp()->assertOn(true);
  b.alarm_expected = true;
  b.check_spans = true;
  CrtKey key = make_crt_key(b.rng(), 1);
  std::vector<uint8_t> pair = crt_pair_random(b.rng(), key);
  BIGNUM* n = from_bytes(key.n);
  BIGNUM* c = random_below(b.rng(), n);
  std::vector<uint8_t> message = to_bytes(c, key.n.size());
  BN_free(n);
  BN_free(c);
  PrivateJob job = place_private(b, 0, kOpRsaPrivateCrt, 1, message, crt_block(key, pair));
  std::vector<uint8_t> expected = crt_expected(key, message);

  Signal alarm, cause, target;
  bool named = b.check(alarm.resolve("alarm") && cause.resolve("alarm_cause"), "alarm pins do not resolve");
  named &= b.check(target.resolve("u_ecc.u_seq.up_reg"), "'u_ecc.u_seq.up_reg' does not resolve");
  if (!named) return round;

  uint64_t last_pair_beat = 0;
  uint64_t last_beat_addr = job.pair.addr + (job.pair.beats() - 1) * kBeatBytes;
  Job* running = job.job;
  std::string error;
  bool flipped = false;
  // the rewrite sends the destination again from its first beat, so the bench counts each beat once
  WriteBeatHook watch(b, [&](uint64_t cycle, uint64_t addr, const uint8_t*, uint16_t strobe) {
    if (addr == last_beat_addr && strobe && !last_pair_beat) {
      last_pair_beat = cycle;
      // a negative delay flips ahead of the clock edge that ends the beat's cycle
      if (delay < 0) flipped = target.flip({5}, &error);
    }
    if (!alarm.low_bits() || !running->pred.dst.holds_beat(addr)) return;
    auto it = running->dst_count.find(addr);
    if (it != running->dst_count.end() && it->second > 0) it->second--;
  });
  // the last output response ahead of the alarm, since the rewrite after it is acknowledged as well
  uint64_t response = 0;
  auto note_response = [&] {
    if (!response && running->result_resp) response = running->result_resp;
  };
  b.doorbell(0, 1);
  b.wait_until([&] { return running->fetched; }, 4000);
  bool drained = b.wait_until([&] { return last_pair_beat != 0; }, private_timeout(1, 1));
  if (!b.check(drained, "window round %d: the last pair beat never went out", delay)) return round;
  uint64_t at = last_pair_beat + 1 + uint64_t(std::max(delay, 0));
  while (delay >= 0 && b.cycle() < at) {
    b.tick();
    note_response();
  }
  if (delay >= 0) {
    if (!b.check(!running->done && !alarm.low_bits() && b.cycle() == at, "window round %d: the job ended or the "
                 "alarm rose before the flip", delay))
      return round;
    flipped = target.flip({5}, &error);
  }
  if (!b.check(flipped, "window round %d: %s", delay, error.c_str())) return round;

  bool alarmed = false;
  bool done = b.wait_until(
      [&] {
        if (!alarmed) note_response();
        if (!alarmed && alarm.low_bits()) {
          alarmed = true;
          running->pred.code = kFault;
          b.check_spans = false;
        }
        return running->done;
      },
      private_timeout(1, 1));
  if (!b.check(done && alarmed && response, "window round %d: alarm %d, %s, last output response %llu", delay,
               alarmed, done ? code_name(running->code) : "no record", (unsigned long long)response))
    return round;
  round.response = response;
  round.rise = b.alarm_rise();
  round.kept = round.rise >= round.response + 3;
  b.info("window round %d: flip %lld cycles after the last pair beat, alarm %lld cycles after the last write "
         "response", delay, (long long)delay + 1, (long long)round.rise - (long long)round.response);
  b.check(cause.low_bits() == 0x02, "window round %d: cause 0x%02llx, COUNTER expected", delay,
          (unsigned long long)cause.low_bits());
  b.check(running->code == kFault, "window round %d: posted %s, FAULT expected", delay, code_name(running->code));
  std::vector<uint8_t> dst = b.get(job.dst, 64);
  if (round.kept)
    b.check(dst == expected, "window round %d: alarm %llu cycles after the response, destination is not c^d mod N",
            delay, (unsigned long long)(round.rise - round.response));
  else
    b.check(dst == zeros(64), "window round %d: alarm %lld cycles after the response, destination not zeros", delay,
            (long long)round.rise - (long long)round.response);
  b.check(b.get(job.pair.addr, job.pair.bytes) == pair_squared(pair, key.n),
          "window round %d: pair area is not the refreshed pair", delay);
  return round;
}

// the rounds must raise the alarm one and two cycles after the response and then on the third
void keys_fault_pair_window(Bench& b) {
  std::set<long long> offsets;
  bool crossed = false;
  for (int delay = -1; delay < 16 && !crossed; delay++) {
    PairWindowRound round = pair_window_round(b, delay);
    if (!round.rise) break;
    offsets.insert((long long)round.rise - (long long)round.response);
    crossed = round.kept;
  }
  b.check(offsets.count(1) && offsets.count(2), "the rounds did not raise the alarm both one and two cycles after "
          "the last write response");
  b.check(crossed, "no round raised the alarm three or more cycles after the last write response");
  SlotModel model;
  restart(b, model);
  Verilated::threadContextp()->assertOn(true);
  b.alarm_expected = false;
}

bool read_lists(Bench& b, std::vector<FaultPoint>* points, std::vector<ZeroizeProbe>* probes) {
  std::string error;
  bool read = read_fault_points(plusarg("fault-points=", "dv/tests/cases/fault_points.txt"), points, &error);
  bool ok = b.check(read, "%s", error.c_str());
  error.clear();
  read = read_zeroize_probes(plusarg("zeroize-probes=", "dv/tests/cases/zeroize_probes.txt"), probes, &error);
  ok &= b.check(read, "%s", error.c_str());
  return ok;
}

void keys_fault(Bench& b) {
  std::vector<FaultPoint> points;
  std::vector<ZeroizeProbe> probes;
  if (!read_lists(b, &points, &probes)) return;
  for (const FaultPoint& point : points) fault_round(b, point, probes, point.when);
}

// upsets that leave a sequencer without its done: the span watchdog's alarm, or a detector that is first
void keys_fault_span(Bench& b) {
  std::vector<FaultPoint> points;
  std::vector<ZeroizeProbe> probes;
  if (!read_lists(b, &points, &probes)) return;
  points.clear();
  std::string error;
  bool read = read_fault_points(plusarg("span-points=", "dv/tests/cases/span_points.txt"), &points, &error);
  if (!b.check(read, "%s", error.c_str())) return;
  for (const FaultPoint& point : points) fault_round(b, point, probes, point.when, true);
}

// the first point of the list while the running job drains its result
void keys_fault_drain(Bench& b) {
  std::vector<FaultPoint> points;
  std::vector<ZeroizeProbe> probes;
  if (!read_lists(b, &points, &probes)) return;
  fault_round(b, points.front(), probes, "drain");
}

// One upset of the path between a word's place in the operand memory and the arithmetic or the bus, during an
// RSA_PRIVATE_CRT job on slot 1. The job ends with INTEGRITY, or with FAULT and the point's alarm cause, its
// destination reads zeros, and the bench's scan of every write beat sees no key word. An upset of the result's
// write response raises the alarm after the job has given up its bank, and such a job keeps the result that
// OpenSSL gives, as a job that holds no bank at the alarm writes nothing more. The bound checkers are
// turned off from the flip to the next reset, since the upsets break the handshake invariants that they hold.
void place_round(Bench& b, const PlacePoint& point) {
  SlotModel model;
  restart(b, model);
  Verilated::threadContextp()->assertOn(true);
  b.alarm_expected = false;
  // a failed destination is written twice, so the span grows
  b.check_spans = false;
  RsaCrtKey key(b.rng(), 1);
  if (!load_slot(b, 1, key, "key before the upset")) return;
  model.loaded(1, key);
  std::vector<uint8_t> message = key.random_message(b.rng());
  SlotJob crt = place_crt(b, model, 0, 1, 1, message);
  Job* job = crt.job;
  // the rewrite sends the destination again from its first beat, so the bench counts each beat once
  WriteBeatHook watch(b, [job](uint64_t, uint64_t addr, const uint8_t*, uint16_t) {
    if (!job->pred.dst.holds_beat(addr)) return;
    auto it = job->dst_count.find(addr);
    if (it != job->dst_count.end() && it->second > 0) it->second--;
  });

  Signal target, trigger, alarm, cause;
  bool named = b.check(target.resolve(point.name), "place point line %u: '%s' does not resolve", point.line,
                       point.name.c_str());
  named &= b.check(trigger.resolve(point.trigger), "place point line %u: trigger '%s' does not resolve", point.line,
                   point.trigger.c_str());
  named &= b.check(alarm.resolve("alarm") && cause.resolve("alarm_cause"), "alarm pins do not resolve");
  if (!named) return;

  b.doorbell(0, 1);
  if (!b.check(b.wait_until([&] { return job->fetched; }, 4000), "line %u: job never fetched", point.line)) return;
  const JobPrediction& p = job->pred;
  bool drain = point.phase == "drain";
  bool fill = point.phase == "fill";
  uint64_t start = job->t0 + (fill ? 0 : p.fill + (drain ? p.val + p.seq : 0));
  if (start > b.cycle()) b.tick(unsigned(start - b.cycle()));
  // the descriptor is read and decoded before the DMA takes the job's first operand read
  Signal read_taken;
  if (fill) {
    if (!b.check(read_taken.resolve("u_dma.u_rd.cmd_valid_reg"), "read command valid does not resolve")) return;
    bool taken = b.wait_until([&] { return read_taken.low_bits() == 1; }, p.fill);
    if (!b.check(taken, "line %u: no operand read taken in the fill", point.line)) return;
  }
  uint64_t window = drain ? p.drain + 1000 : fill ? p.fill : p.val + p.seq;
  bool armed = b.wait_until([&] { return trigger.low_bits() == point.trigger_value; }, window);
  if (!b.check(armed, "line %u: %s never read %llu in the %s phase", point.line, point.trigger.c_str(),
               (unsigned long long)point.trigger_value, point.phase.c_str()))
    return;

  Verilated::threadContextp()->assertOn(false);
  b.alarm_expected = point.cause != 0;
  std::string error;
  uint64_t injected = b.cycle();
  if (!b.check(target.flip(point.bits, &error), "place point line %u: %s", point.line, error.c_str())) return;
  b.info("line %u: flipped %s at t0 + %llu, %s", point.line, target.path().c_str(),
         (unsigned long long)(injected - job->t0), point.description.c_str());
  uint8_t code = point.cause ? kFault : kIntegrity;
  job->pred.code = code;
  if (point.result_kept) {
    job->pred.dst_checked = false;
  } else {
    job->pred.dst_data.assign(crt.dst_bytes, 0);
    b.reference().write(crt.dst, job->pred.dst_data);
  }

  // the rest of the schedule, the zeroization after an alarm and the rewrite, with room to spare
  uint64_t limit = p.val + p.seq + p.drain + 4 * reg::kZeroizeBound + 20000;
  bool ended = b.wait_until([&] { return job->done; }, limit);
  if (!b.check(ended, "line %u: no completion %llu cycles after the flip", point.line, (unsigned long long)limit))
    return;
  char what[64];
  snprintf(what, sizeof what, "place point line %u", point.line);
  if (point.result_kept) {
    b.check(job->code == code, "%s: completed with %s, expected %s", what, code_name(job->code), code_name(code));
    b.check(b.get(crt.dst, crt.dst_bytes) == key.sign(message), "%s: destination differs from the OpenSSL result",
            what);
  } else {
    expect_job(b, crt, code, {}, what);
  }
  if (point.cause)
    b.check(alarm.low_bits() == 1 && cause.low_bits() == point.cause, "line %u: alarm %llu cause 0x%02llx, "
            "expected the alarm with cause 0x%02x", point.line, (unsigned long long)alarm.low_bits(),
            (unsigned long long)cause.low_bits(), point.cause);
  else
    b.check(alarm.low_bits() == 0, "line %u: alarm raised with cause 0x%02llx, INTEGRITY alone expected",
            point.line, (unsigned long long)cause.low_bits());
  b.wait_until([&] { return b.memory().writes_outstanding() == 0; }, 4000);
}

void place_rounds(Bench& b, const char* list, const char* fallback) {
  std::vector<PlacePoint> points;
  std::string error;
  bool read = read_place_points(plusarg(list, fallback), &points, &error);
  if (!b.check(read, "%s", error.c_str())) return;
  for (const PlacePoint& point : points) place_round(b, point);
  SlotModel model;
  restart(b, model);
  Verilated::threadContextp()->assertOn(true);
  b.alarm_expected = false;
}

void keys_fault_place(Bench& b) { place_rounds(b, "place-points=", "dv/tests/cases/place_points.txt"); }

void keys_fault_place_count(Bench& b) {
  place_rounds(b, "place-count-points=", "dv/tests/cases/place_count_points.txt");
}

#endif

}  // namespace

const std::vector<TestCase>& key_test_cases() {
  static const std::vector<TestCase> cases = {
      {"keys-load", nullptr, keys_load},
      {"keys-zeroize", nullptr, keys_zeroize},
      {"keys-reload-queued", nullptr, keys_reload_queued},
      {"keys-load-bound", nullptr, keys_load_bound},
      {"keys-crt-blinding", nullptr, keys_crt_blinding},
      {"keys-reset", nullptr, keys_reset},
      {"keys-pair-refused", nullptr, keys_pair_refused},
      {"keys-random", nullptr, keys_random},
#ifdef RPK_FAULT_BUILD
      {"keys-fault", nullptr, keys_fault},
      {"keys-fault-drain", nullptr, keys_fault_drain},
      {"keys-fault-span", nullptr, keys_fault_span},
      {"keys-fault-place", nullptr, keys_fault_place},
      {"keys-fault-place-count", nullptr, keys_fault_place_count},
      {"keys-zeroize-shared", nullptr, keys_zeroize_shared},
      {"drain-integrity", nullptr, drain_integrity},
      {"keys-fault-window", nullptr, keys_fault_pair_window},
#endif
  };
  return cases;
}

}  // namespace rpk
