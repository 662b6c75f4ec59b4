// Reference model of the key store: slot contents, status words and the
// operand memory effect of each key command, written from the specification.
#ifndef KS_MODEL_H
#define KS_MODEL_H

#include <array>
#include <cstdint>
#include <vector>

namespace ks {

constexpr int kSlots = 8;
constexpr int kTypeRsa = 1;
constexpr int kTypeEcc = 2;
constexpr int kOpPub = 0;
constexpr int kOpSec = 1;
constexpr int kOpPair = 2;

// operand memory vectors of the private layout
constexpr int kLayN = 64;
constexpr int kLayE = 128;
constexpr int kLayP = 192;
constexpr int kLayQ = 256;
constexpr int kLayDp = 320;
constexpr int kLayDq = 384;
constexpr int kLayQinv = 448;
constexpr int kLayAm = 512;
constexpr int kLayBm = 576;
constexpr int kLayAmNew = 704;
constexpr int kLayBmNew = 768;

inline int ecc_words(int curve) {
  static const int bits[5] = {0, 256, 384, 521, 255};
  return (bits[curve] + 63) / 64;
}

inline bool class_fits(int type, int cls) {
  return (type == kTypeRsa && cls >= 1 && cls <= 8) || (type == kTypeEcc && cls >= 1 && cls <= 4);
}

inline int body_words(int type, int cls) {
  return type == kTypeRsa ? 44 * cls + 1 : ecc_words(cls);
}

// words of an ecc field for the job's curve, 4 for a curve that does not fit
inline int ecc_field_words(int curve) { return curve == 3 ? 9 : (curve == 2 ? 6 : 4); }

inline int command_words(int op, int type, int cls) {
  bool ecc = type == kTypeEcc;
  switch (op) {
    case kOpPub: return ecc ? 1 : 8 * cls + 1;
    case kOpSec: return ecc ? ecc_field_words(cls) : 36 * cls;
    case kOpPair: return 16 * cls;
    default: return 0;
  }
}

inline int command_latency(int op, int type, int cls) { return command_words(op, type, cls) + 6; }

using Vec = std::vector<uint64_t>;

struct Key {
  int type = 0;
  int cls = 0;
  Vec p, q, dp, dq, qinv, n, am, bm, d;
  uint64_t e = 0;

  // header, then the fields in load order, least significant word first
  Vec words() const {
    Vec w;
    w.push_back(static_cast<uint64_t>(type) | (static_cast<uint64_t>(cls) << 8));
    if (type == kTypeRsa) {
      for (const Vec* f : {&p, &q, &dp, &dq, &qinv, &n}) w.insert(w.end(), f->begin(), f->end());
      w.push_back(e);
      w.insert(w.end(), am.begin(), am.end());
      w.insert(w.end(), bm.begin(), bm.end());
    } else {
      w.insert(w.end(), d.begin(), d.end());
    }
    return w;
  }
};

template <class Rng>
Key random_key(Rng& rng, int type, int cls) {
  auto vec = [&](int n) {
    Vec v(n);
    for (auto& x : v) x = rng();
    return v;
  };
  Key k;
  k.type = type;
  k.cls = cls;
  if (type == kTypeRsa) {
    k.p = vec(4 * cls);
    k.q = vec(4 * cls);
    k.dp = vec(4 * cls);
    k.dq = vec(4 * cls);
    k.qinv = vec(4 * cls);
    k.n = vec(8 * cls);
    k.e = rng();
    k.am = vec(8 * cls);
    k.bm = vec(8 * cls);
  } else {
    k.d = vec(ecc_words(cls));
  }
  return k;
}

struct Slot {
  bool valid = false;
  bool error = false;
  int type = 0;
  int cls = 0;
  uint16_t gen = 0;
  Key key;
};

struct Job {
  int slot = 0;
  bool inline_key = false;
  int type = kTypeRsa;
  int cls = 1;
  uint16_t gen = 0;
};

struct Write {
  int addr;
  uint64_t data;
};

class Model {
 public:
  std::array<Slot, kSlots> slots;
  bool locked = false;
  int lock_slot = 0;
  uint16_t lock_gen = 0;
  bool pair_pending = false;
  Vec pair_am, pair_bm;

  void reset() {
    slots = {};
    locked = false;
    pair_pending = false;
    loading = false;
  }

  uint32_t status(int s) const {
    const Slot& sl = slots[s];
    uint32_t v = 0;
    v |= sl.valid ? 1u : 0u;
    v |= sl.error ? 2u : 0u;
    v |= (loading && load_slot == s) ? 4u : 0u;
    v |= (locked && lock_slot == s) ? 8u : 0u;
    v |= static_cast<uint32_t>(sl.type & 0xf) << 4;
    v |= static_cast<uint32_t>(sl.cls & 0xff) << 8;
    v |= static_cast<uint32_t>(sl.gen) << 16;
    return v;
  }

  bool loading = false;
  int load_slot = 0;
  bool load_discarded = false;

  // the header starts a new generation and empties the slot
  void load_begin(int s, uint64_t header, bool last) {
    Slot& sl = slots[s];
    sl.gen++;
    sl.valid = false;
    sl.key = Key();
    if (last) {
      sl.error = true;
      sl.type = 0;
      sl.cls = 0;
      return;
    }
    sl.error = false;
    sl.type = static_cast<int>(header & 0xf);
    sl.cls = static_cast<int>((header >> 8) & 0xff);
    loading = true;
    load_slot = s;
    load_discarded = false;
  }

  // the whole load as the key port saw it, header included
  void load_end(int s, const Vec& words) {
    Slot& sl = slots[s];
    loading = false;
    int type = static_cast<int>(words[0] & 0xff);
    int cls = static_cast<int>((words[0] >> 8) & 0xff);
    bool ok = !load_discarded && class_fits(type, cls) &&
              static_cast<int>(words.size()) - 1 == body_words(type, cls);
    if (!ok) {
      sl.valid = false;
      sl.error = true;
      sl.type = 0;
      sl.cls = 0;
      sl.key = Key();
      return;
    }
    Key k;
    k.type = type;
    k.cls = cls;
    size_t at = 1;
    auto take = [&](int n) {
      Vec v(words.begin() + at, words.begin() + at + n);
      at += n;
      return v;
    };
    if (type == kTypeRsa) {
      k.p = take(4 * cls);
      k.q = take(4 * cls);
      k.dp = take(4 * cls);
      k.dq = take(4 * cls);
      k.qinv = take(4 * cls);
      k.n = take(8 * cls);
      k.e = words[at++];
      k.am = take(8 * cls);
      k.bm = take(8 * cls);
    } else {
      k.d = take(ecc_words(cls));
    }
    sl.valid = true;
    sl.error = false;
    sl.type = type;
    sl.cls = cls;
    sl.key = k;
  }

  void zeroize(int s) {
    Slot& sl = slots[s];
    sl.valid = false;
    sl.error = false;
    sl.type = 0;
    sl.cls = 0;
    sl.gen++;
    sl.key = Key();
    if (loading && load_slot == s) load_discarded = true;
  }

  bool matches(const Job& j) const {
    const Slot& sl = slots[j.slot];
    return class_fits(j.type, j.cls) && sl.valid && sl.type == j.type && sl.cls == j.cls &&
           sl.gen == j.gen;
  }

  // expected key_err and operand memory writes of a command issued now; a lost
  // command had its key reads or pair writes turned away by a zeroize sweep of its ram
  bool command(int op, bool imm, int d, const Job& j, bool load_waiting,
               const std::array<uint64_t, 2048>& opm, std::vector<Write>& writes,
               bool lost = false) {
    writes.clear();
    if (j.inline_key) return false;
    bool ok = matches(j);
    if (op == kOpSec) ok = ok && !locked && !load_waiting;
    bool fits = class_fits(j.type, j.cls);
    const Key& k = slots[j.slot].key;
    auto put = [&](int base, const Vec* src, int n) {
      for (int i = 0; i < n; ++i) writes.push_back({base + i, src ? (*src)[i] : 1u});
    };
    if (op == kOpPub) {
      bool data = ok && !lost;
      if (fits && j.type == kTypeRsa) {
        Vec e1{k.e};
        put(kLayN, data ? &k.n : nullptr, 8 * j.cls);
        put(kLayE, data ? &e1 : nullptr, 1);
      }
      return !ok || lost;
    }
    if (op == kOpSec) {
      bool data = ok && imm && !lost;
      if (fits && j.type == kTypeRsa) {
        int l = j.cls;
        put(kLayP, data ? &k.p : nullptr, 4 * l);
        put(kLayQ, data ? &k.q : nullptr, 4 * l);
        put(kLayDp, data ? &k.dp : nullptr, 4 * l);
        put(kLayDq, data ? &k.dq : nullptr, 4 * l);
        put(kLayQinv, data ? &k.qinv : nullptr, 4 * l);
        put(kLayAm, data ? &k.am : nullptr, 8 * l);
        put(kLayBm, data ? &k.bm : nullptr, 8 * l);
      } else if (fits) {
        // without the key, the scalar 1: word 0 is 1 and the words above it 0
        Vec one(ecc_words(j.cls), 0);
        one[0] = 1;
        put(d, data ? &k.d : &one, ecc_words(j.cls));
      }
      if (ok) {
        locked = true;
        lock_slot = j.slot;
        lock_gen = j.gen;
      }
      return !ok || lost;
    }
    if (op == kOpPair) {
      bool pair_ok = ok && j.type == kTypeRsa && locked && lock_slot == j.slot && lock_gen == j.gen;
      if (pair_ok && !lost) {
        pair_pending = true;
        pair_am.assign(opm.begin() + kLayAmNew, opm.begin() + kLayAmNew + 8 * j.cls);
        pair_bm.assign(opm.begin() + kLayBmNew, opm.begin() + kLayBmNew + 8 * j.cls);
      }
      // a write-back that the held ram turns away fails the job, and the slot keeps its pair
      return pair_ok && lost;
    }
    return true;
  }

  // a pair write-back cut by a zeroize of its ram
  void spoil_pair() { pair_pending = false; }

  void commit() {
    if (pair_pending && locked && slots[lock_slot].valid && slots[lock_slot].gen == lock_gen) {
      slots[lock_slot].key.am = pair_am;
      slots[lock_slot].key.bm = pair_bm;
    }
    pair_pending = false;
  }

  void drop() { pair_pending = false; }

  void job_end() {
    locked = false;
    pair_pending = false;
  }
};

}  // namespace ks

#endif
