#ifndef FM_MODEL_H
#define FM_MODEL_H

// cycle model of the fault monitor as the specification states it: the
// first cause latched with the lowest code winning, zeroize raised with the
// alarm and held for at least kHoldMin cycles and then until the stores are
// no longer busy, and an upset of the monitor's own state treated as a
// STATE fault that zeroizes again; the stores start on a rising zeroize, so
// a zeroize that was already high drops for one cycle first

constexpr int kCauseNone = 0x00;
constexpr int kCauseState = 0x01;
constexpr int kCauseCmd = 0x07;
constexpr int kCauseSpan = 0x08;
constexpr int kCauses = 8;
constexpr int kAllFlags = (1 << kCauses) - 1;
constexpr int kHoldMin = 2;
constexpr int kZeroizeBound = 2100;

// flag bit f (0 state .. 7 span) has cause code f + 1
inline int lowest_cause(unsigned flags) {
  for (int f = 0; f < kCauses; f++)
    if ((flags >> f) & 1) return f + 1;
  return kCauseNone;
}

struct FmModel {
  bool alarm = false;
  int cause = kCauseNone;
  bool zeroize = false;
  int held = 0;  // cycles zeroize has been high, counting the present one
  bool again = false;  // low for a cycle before zeroizing again
  bool shown = false;  // zeroize as the stores saw it in the cycle before

  void reset() { *this = FmModel(); }

  int cause_out() const { return alarm ? cause : kCauseNone; }

  // the first cycle of each zeroization, again after an upset
  bool clear_out() const { return zeroize && held == 1; }

  // state after a clock edge whose cycle saw these inputs; upset_cause is an
  // upset of the cause register, upset_zeroize one of the zeroize register,
  // upset_shown one of the register of zeroize as the stores saw it, upset
  // any other upset of the monitor's state
  void step(unsigned flags, bool busy, bool upset, bool upset_cause, bool upset_zeroize = false,
            bool upset_shown = false) {
    bool any_upset = upset || upset_cause;
    bool fault = flags != 0 || any_upset;
    bool rezero = any_upset || (fault && !alarm) || again;
    bool on = zeroize || upset_zeroize;
    bool drop = any_upset && on && (shown || upset_shown);
    shown = on;
    if (!alarm && fault) {
      cause = any_upset ? kCauseState : lowest_cause(flags);
    } else if (alarm && upset_cause) {
      cause = kCauseState;
    }
    alarm = alarm || fault;
    again = drop;
    if (drop) {
      zeroize = false;
      held = 0;
    } else if (rezero) {
      zeroize = true;
      held = 1;
    } else if (zeroize) {
      if (held >= kHoldMin && !busy) {
        zeroize = false;
        held = 0;
      } else {
        held++;
      }
    }
  }
};

#endif
