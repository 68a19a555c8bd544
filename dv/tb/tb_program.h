// Test program image and committed path

#ifndef TB_PROGRAM_H
#define TB_PROGRAM_H

#include <cstdint>
#include <string>
#include <vector>

namespace tb {

// Branch kinds as br_kind_t encodes them
enum Kind : uint8_t {
  kCond = 0,
  kJal = 1,
  kCall = 2,
  kIjmp = 3,
  kIcall = 4,
  kRet = 5,
  kRetcall = 6,
  kNone = 7
};

// One decoded instruction, byte addresses throughout
struct Insn {
  uint32_t bits = 0;
  int size = 2;
  uint8_t kind = kNone;
  bool direct = false;  // conditional or JAL with a known target
  uint64_t target = 0;  // direct target
  bool fencei = false;
  bool ecall = false;
};

const char* kind_name(uint8_t kind);
bool is_call(uint8_t kind);
bool is_return(uint8_t kind);
bool is_jalr(uint8_t kind);

// Decode an instruction from its first two parcels
Insn decode(uint64_t pc, uint16_t low, uint16_t high);

class Program {
 public:
  // Load NAME.bin, NAME.base and NAME.trace; false with a message on error
  bool load(const std::string& prefix, std::string* error);

  const std::string& name() const { return name_; }
  uint64_t base() const { return base_; }
  uint64_t end() const { return base_ + image_.size(); }
  uint64_t entry() const { return path_.empty() ? base_ : path_[0]; }

  // Halfword at a byte address, zero outside the image
  uint16_t parcel(uint64_t pc) const;
  Insn insn_at(uint64_t pc) const;

  // Committed path, one byte address per executed instruction
  const std::vector<uint64_t>& path() const { return path_; }

 private:
  std::string name_;
  uint64_t base_ = 0;
  std::vector<uint8_t> image_;
  std::vector<uint64_t> path_;
};

}  // namespace tb

#endif  // TB_PROGRAM_H
