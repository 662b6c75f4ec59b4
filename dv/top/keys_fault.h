#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace rpk {

struct FaultPoint {
  unsigned line = 0;
  std::string name;
  std::vector<unsigned> bits;
  unsigned cause = 0;
  std::string description;
};

struct ZeroizeProbe {
  unsigned line = 0;
  std::string name;
  std::string description;
};

// list files, one entry a line, '#' starts a comment; a line that does not parse is an error
bool read_fault_points(const std::string& path, std::vector<FaultPoint>* points, std::string* error);
bool read_zeroize_probes(const std::string& path, std::vector<ZeroizeProbe>* probes, std::string* error);

// a register or memory of the Verilated model, reached by its hierarchical name below rpk_top
class Signal {
 public:
  bool resolve(const std::string& name);
  bool resolved() const { return handle_ != nullptr; }
  const std::string& path() const { return path_; }
  unsigned width() const;

  // inverts the given bits of a register; false with a reason for a memory or a bit out of range
  bool flip(const std::vector<unsigned>& bits, std::string* error);
  // true when every bit, and every word of a memory, reads 0; otherwise names the first set word
  bool zero(std::string* first_set) const;
  uint64_t low_bits() const;

 private:
  void* handle_ = nullptr;
  std::string path_;
};

}  // namespace rpk
