// Shared harness utilities

#ifndef TB_ENV_H
#define TB_ENV_H

#include <cstdint>
#include <map>
#include <random>
#include <stdexcept>
#include <sstream>
#include <string>

namespace tb {

constexpr uint64_t kPcBytesMask = (uint64_t(1) << 39) - 1;

// Convert between byte addresses and pc[38:1]
inline uint64_t to_port(uint64_t byte_pc) { return (byte_pc & kPcBytesMask) >> 1; }
inline uint64_t from_port(uint64_t port_pc) { return port_pc << 1; }

inline std::string hex(uint64_t value) {
  std::ostringstream text;
  text << std::hex << value;
  return text.str();
}

class Rng {
 public:
  explicit Rng(uint64_t seed) : engine_(seed) {}
  uint64_t next() { return engine_(); }
  // Uniform in [low, high]
  int64_t range(int64_t low, int64_t high) {
    if (high <= low) return low;
    return low + int64_t(engine_() % uint64_t(high - low + 1));
  }
  // True with the given percentage
  bool percent(int value) { return value > 0 && int64_t(engine_() % 100) < value; }
  // True with the given rate per ten thousand
  bool per_10k(int value) { return value > 0 && int64_t(engine_() % 10000) < value; }

 private:
  std::mt19937_64 engine_;
};

// Named integer knobs with defaults, set from +name=value arguments
class Knobs {
 public:
  void set_default(const std::string& name, int64_t value) { values_[name] = value; }
  bool set(const std::string& name, int64_t value) {
    auto found = values_.find(name);
    if (found == values_.end()) return false;
    found->second = value;
    return true;
  }
  int64_t operator[](const std::string& name) const {
    auto found = values_.find(name);
    if (found == values_.end()) throw std::runtime_error("unknown knob " + name);
    return found->second;
  }
  const std::map<std::string, int64_t>& all() const { return values_; }

 private:
  std::map<std::string, int64_t> values_;
};

// First failure of a run, with the cycle it was seen in
struct Failure {
  bool failed = false;
  uint64_t cycle = 0;
  std::string unit;
  std::string message;
  void fail(uint64_t at, const std::string& where, const std::string& text) {
    if (failed) return;
    failed = true;
    cycle = at;
    unit = where;
    message = text;
  }
};

}  // namespace tb

#endif  // TB_ENV_H
