#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace rpk {

// when names the job and the moment of the flip: public (an RSA_PUBLIC job in mid-sequencer), fill
// (the same job in mid-fill), drain (its first result beat), crt (an RSA_PRIVATE_CRT job on a slot key,
// in mid-sequencer), ecdh (a P-256 ECDH job on a slot key, in mid-fill, ahead of its key copy) or ecdh-seq
// (the same job in mid-sequencer)
struct FaultPoint {
  unsigned line = 0;
  std::string name;
  std::vector<unsigned> bits;
  unsigned cause = 0;
  std::string when;
  std::string description;
};

// a probe may name the bits of each word that must read zero, a bit that exempts a word when set, and the
// width of the codewords in that range, whose bits above the 64 data bits are then not probed
struct ZeroizeProbe {
  unsigned line = 0;
  std::string name;
  bool ranged = false;
  unsigned high = 0;
  unsigned low = 0;
  bool exempt = false;
  unsigned exempt_bit = 0;
  unsigned code_width = 0;
  std::string description;
};

// an upset of the path by which a word reaches its place or the bus: the register and bits flipped, the
// job's end (INTEGRITY, or FAULT with an alarm cause, which keeps the result already acknowledged when the
// cause carries +result), the phase (fill, from the first operand read command that the DMA takes, run, from the
// end of the fill, or drain, from the release) and the register and value that arm the flip once the phase has
// begun
struct PlacePoint {
  unsigned line = 0;
  std::string name;
  std::vector<unsigned> bits;
  unsigned cause = 0;
  bool result_kept = false;
  std::string phase;
  std::string trigger;
  uint64_t trigger_value = 0;
  std::string description;
};

// list files, one entry a line, '#' starts a comment; a line that does not parse is an error
bool read_place_points(const std::string& path, std::vector<PlacePoint>* points, std::string* error);
bool read_fault_points(const std::string& path, std::vector<FaultPoint>* points, std::string* error);
bool read_zeroize_probes(const std::string& path, std::vector<ZeroizeProbe>* probes, std::string* error);

// a register or memory of the Verilated model, reached by its hierarchical name below rpk_top
class Signal {
 public:
  // a name may end in [index] to pick one word of a memory
  bool resolve(const std::string& name);
  bool resolved() const { return handle_ != nullptr; }
  const std::string& path() const { return path_; }
  unsigned width() const;

  // inverts the given bits of a register; false with a reason for a memory or a bit out of range
  bool flip(const std::vector<unsigned>& bits, std::string* error);
  // true when every bit, and every word of a memory, reads 0; otherwise names the first set word
  bool zero(std::string* first_set) const;
  // the same over bits high..low of each word, skipping a word whose exempt bit is set
  bool zero(const ZeroizeProbe& probe, std::string* first_set) const;
  uint64_t low_bits() const;

 private:
  void* handle_ = nullptr;
  std::string path_;
};

}  // namespace rpk
