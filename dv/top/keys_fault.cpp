#include "keys_fault.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <sstream>

#include "vpi_user.h"

namespace rpk {

static std::string trim(const std::string& text) {
  size_t first = text.find_first_not_of(" \t\r");
  if (first == std::string::npos) return "";
  size_t last = text.find_last_not_of(" \t\r");
  return text.substr(first, last - first + 1);
}

static bool parse_number(const std::string& text, unsigned* value) {
  if (text.empty()) return false;
  char* end = nullptr;
  unsigned long parsed = strtoul(text.c_str(), &end, 0);
  if (*end != '\0') return false;
  *value = unsigned(parsed);
  return true;
}

// name, bits (comma-separated), cause, description
bool read_fault_points(const std::string& path, std::vector<FaultPoint>* points, std::string* error) {
  std::ifstream file(path);
  if (!file) {
    *error = "cannot open " + path;
    return false;
  }
  std::string text;
  unsigned line = 0;
  while (std::getline(file, text)) {
    line++;
    text = trim(text.substr(0, text.find('#')));
    if (text.empty()) continue;
    std::istringstream fields(text);
    FaultPoint point;
    point.line = line;
    std::string bits, cause;
    if (!(fields >> point.name >> bits >> cause >> point.when)) {
      *error = path + ":" + std::to_string(line) + ": expected a name, bits, a cause and a moment";
      return false;
    }
    static const char* const moments[] = {"public", "fill", "drain", "crt", "ecdh", "ecdh-seq"};
    if (std::find(std::begin(moments), std::end(moments), point.when) == std::end(moments)) {
      *error = path + ":" + std::to_string(line) + ": unknown moment '" + point.when + "'";
      return false;
    }
    std::getline(fields, point.description);
    point.description = trim(point.description);
    std::istringstream list(bits);
    std::string bit;
    while (std::getline(list, bit, ',')) {
      unsigned value = 0;
      if (!parse_number(bit, &value)) {
        *error = path + ":" + std::to_string(line) + ": bit '" + bit + "' is not a number";
        return false;
      }
      point.bits.push_back(value);
    }
    if (point.bits.empty() || !parse_number(cause, &point.cause) || point.cause == 0 || point.cause > 0xff) {
      *error = path + ":" + std::to_string(line) + ": bad bits or cause";
      return false;
    }
    points->push_back(point);
  }
  if (points->empty()) {
    *error = path + " lists no fault point";
    return false;
  }
  return true;
}

// name, bits, integrity or a cause, phase, trigger=value, description
bool read_place_points(const std::string& path, std::vector<PlacePoint>* points, std::string* error) {
  std::ifstream file(path);
  if (!file) {
    *error = "cannot open " + path;
    return false;
  }
  std::string text;
  unsigned line = 0;
  while (std::getline(file, text)) {
    line++;
    text = trim(text.substr(0, text.find('#')));
    if (text.empty()) continue;
    std::istringstream fields(text);
    PlacePoint point;
    point.line = line;
    std::string bits, outcome, trigger;
    std::string where = path + ":" + std::to_string(line) + ": ";
    if (!(fields >> point.name >> bits >> outcome >> point.phase >> trigger)) {
      *error = where + "expected a name, bits, an outcome, a phase and a trigger";
      return false;
    }
    if (point.phase != "fill" && point.phase != "run" && point.phase != "drain") {
      *error = where + "unknown phase '" + point.phase + "'";
      return false;
    }
    size_t equals = trigger.find('=');
    unsigned value = 0;
    if (equals == std::string::npos || !parse_number(trigger.substr(equals + 1), &value)) {
      *error = where + "trigger '" + trigger + "' is not register=value";
      return false;
    }
    point.trigger = trigger.substr(0, equals);
    point.trigger_value = value;
    const std::string kept = "+result";
    if (outcome.size() > kept.size() && outcome.compare(outcome.size() - kept.size(), kept.size(), kept) == 0) {
      point.result_kept = true;
      outcome.resize(outcome.size() - kept.size());
      if (outcome == "integrity") {
        *error = where + "+result needs an alarm cause";
        return false;
      }
    }
    if (outcome != "integrity" && (!parse_number(outcome, &point.cause) || point.cause == 0 || point.cause > 0xff)) {
      *error = where + "outcome '" + outcome + "' is neither integrity nor an alarm cause";
      return false;
    }
    std::getline(fields, point.description);
    point.description = trim(point.description);
    std::istringstream list(bits);
    std::string bit;
    while (std::getline(list, bit, ',')) {
      unsigned number = 0;
      if (!parse_number(bit, &number)) {
        *error = where + "bit '" + bit + "' is not a number";
        return false;
      }
      point.bits.push_back(number);
    }
    if (point.bits.empty()) {
      *error = where + "no bit";
      return false;
    }
    points->push_back(point);
  }
  if (points->empty()) {
    *error = path + " lists no point";
    return false;
  }
  return true;
}

bool read_zeroize_probes(const std::string& path, std::vector<ZeroizeProbe>* probes, std::string* error) {
  std::ifstream file(path);
  if (!file) {
    *error = "cannot open " + path;
    return false;
  }
  std::string text;
  unsigned line = 0;
  while (std::getline(file, text)) {
    line++;
    text = trim(text.substr(0, text.find('#')));
    if (text.empty()) continue;
    std::istringstream fields(text);
    ZeroizeProbe probe;
    probe.line = line;
    fields >> probe.name;
    std::string word;
    std::streampos before = fields.tellg();
    while (fields >> word) {
      bool bits = word.rfind("bits=", 0) == 0;
      bool unless = word.rfind("unless=", 0) == 0;
      bool data = word.rfind("data=", 0) == 0;
      if (!bits && !unless && !data) break;
      std::string value = word.substr(unless ? 7 : 5);
      size_t colon = value.find(':');
      bool parsed = bits ? colon != std::string::npos && parse_number(value.substr(0, colon), &probe.high) &&
                               parse_number(value.substr(colon + 1), &probe.low) && probe.high >= probe.low
                    : unless ? parse_number(value, &probe.exempt_bit)
                             : parse_number(value, &probe.code_width) && probe.code_width > 64;
      if (!parsed) {
        *error = path + ":" + std::to_string(line) + ": bad '" + word + "'";
        return false;
      }
      probe.ranged |= bits;
      probe.exempt |= unless;
      before = fields.tellg();
    }
    fields.clear();
    fields.seekg(before);
    std::getline(fields, probe.description);
    probe.description = trim(probe.description);
    probes->push_back(probe);
  }
  if (probes->empty()) {
    *error = path + " lists no probe";
    return false;
  }
  return true;
}

static bool is_memory(vpiHandle handle) {
  PLI_INT32 type = vpi_get(vpiType, handle);
  return type == vpiRegArray || type == vpiMemory || type == vpiNetArray;
}

bool Signal::resolve(const std::string& name) {
  handle_ = nullptr;
  for (const std::string& prefix : {std::string("TOP.rpk_top."), std::string("TOP."), std::string()}) {
    std::string full = prefix + name;
    vpiHandle handle = vpi_handle_by_name(const_cast<PLI_BYTE8*>(full.c_str()), nullptr);
    if (handle) {
      handle_ = handle;
      path_ = full;
      return true;
    }
    // one word of a memory
    size_t open = full.rfind('[');
    unsigned index = 0;
    if (full.empty() || full.back() != ']' || open == std::string::npos ||
        !parse_number(full.substr(open + 1, full.size() - open - 2), &index))
      continue;
    std::string base = full.substr(0, open);
    handle = vpi_handle_by_name(const_cast<PLI_BYTE8*>(base.c_str()), nullptr);
    if (!handle || !is_memory(handle)) continue;
    handle = vpi_handle_by_index(handle, PLI_INT32(index));
    if (!handle) continue;
    handle_ = handle;
    path_ = full;
    return true;
  }
  // the model makes public only the signals of dv/top/keys_fault.vlt
  std::fprintf(stderr, "'%s' is not public in the built model: add it to dv/top/keys_fault.vlt\n",
               name.c_str());
  return false;
}

static std::string binary(vpiHandle handle) {
  s_vpi_value value;
  value.format = vpiBinStrVal;
  vpi_get_value(handle, &value);
  return value.value.str ? std::string(value.value.str) : std::string();
}

unsigned Signal::width() const {
  if (!handle_ || is_memory(vpiHandle(handle_))) return 0;
  return unsigned(binary(vpiHandle(handle_)).size());
}

bool Signal::flip(const std::vector<unsigned>& bits, std::string* error) {
  vpiHandle handle = vpiHandle(handle_);
  if (!handle) {
    *error = "not resolved";
    return false;
  }
  if (is_memory(handle)) {
    *error = path_ + " is a memory, name one word with an index";
    return false;
  }
  std::string value = binary(handle);
  for (unsigned bit : bits) {
    if (bit >= value.size()) {
      *error = path_ + " has " + std::to_string(value.size()) + " bits, bit " + std::to_string(bit) + " asked";
      return false;
    }
    char& c = value[value.size() - 1 - bit];
    c = c == '1' ? '0' : '1';
  }
  s_vpi_value put;
  put.format = vpiBinStrVal;
  put.value.str = const_cast<PLI_BYTE8*>(value.c_str());
  vpi_put_value(handle, &put, nullptr, vpiNoDelay);
  if (binary(handle) != value) {
    *error = path_ + " did not take the written value";
    return false;
  }
  return true;
}

bool Signal::zero(std::string* first_set) const {
  vpiHandle handle = vpiHandle(handle_);
  if (!handle) {
    *first_set = "not resolved";
    return false;
  }
  if (!is_memory(handle)) {
    std::string value = binary(handle);
    if (value.find_first_not_of('0') == std::string::npos) return true;
    *first_set = path_ + " = " + value;
    return false;
  }
  vpiHandle words = vpi_iterate(vpiReg, handle);
  if (!words) {
    *first_set = path_ + ": words cannot be listed";
    return false;
  }
  bool clear = true;
  unsigned index = 0;
  while (vpiHandle word = vpi_scan(words)) {
    std::string value = binary(word);
    if (clear && value.find_first_not_of('0') != std::string::npos) {
      *first_set = path_ + " word " + std::to_string(index) + " = " + value;
      clear = false;
    }
    index++;
  }
  if (index == 0) {
    *first_set = path_ + " has no words";
    return false;
  }
  return clear;
}

// bit i of a binary string, counted from its right end
static bool bit_set(const std::string& value, unsigned bit) {
  return bit < value.size() && value[value.size() - 1 - bit] == '1';
}

static bool word_clear(const std::string& value, const ZeroizeProbe& probe) {
  if (probe.exempt && bit_set(value, probe.exempt_bit)) return true;
  unsigned high = probe.ranged ? probe.high : unsigned(value.size()) - 1;
  unsigned low = probe.ranged ? probe.low : 0;
  for (unsigned bit = low; bit <= high; bit++) {
    if (probe.code_width && (bit - low) % probe.code_width >= 64) continue;
    if (bit_set(value, bit)) return false;
  }
  return true;
}

bool Signal::zero(const ZeroizeProbe& probe, std::string* first_set) const {
  vpiHandle handle = vpiHandle(handle_);
  if (!handle) {
    *first_set = "not resolved";
    return false;
  }
  std::vector<std::string> values;
  if (is_memory(handle)) {
    vpiHandle words = vpi_iterate(vpiReg, handle);
    while (words && (handle = vpi_scan(words))) values.push_back(binary(handle));
  } else {
    values.push_back(binary(handle));
  }
  if (values.empty()) {
    *first_set = path_ + " has no words";
    return false;
  }
  for (size_t index = 0; index < values.size(); index++) {
    const std::string& value = values[index];
    unsigned top = std::max(probe.ranged ? probe.high : 0, probe.exempt ? probe.exempt_bit : 0);
    if (top >= value.size()) {
      *first_set = path_ + " has " + std::to_string(value.size()) + " bits, bit " + std::to_string(top) + " named";
      return false;
    }
    if (!word_clear(value, probe)) {
      *first_set = path_ + " word " + std::to_string(index) + " = " + value;
      return false;
    }
  }
  return true;
}

uint64_t Signal::low_bits() const {
  if (!handle_) return 0;
  std::string value = binary(vpiHandle(handle_));
  uint64_t out = 0;
  size_t start = value.size() > 64 ? value.size() - 64 : 0;
  for (size_t i = start; i < value.size(); i++) out = out << 1 | (value[i] == '1');
  return out;
}

}  // namespace rpk
