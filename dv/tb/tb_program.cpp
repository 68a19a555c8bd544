// Test program image and committed path

#include "tb_program.h"

#include <fstream>
#include <iterator>
#include <sstream>

namespace tb {

namespace {

bool is_link(uint32_t reg) { return reg == 1 || reg == 5; }

uint64_t sign_extend(uint64_t value, int bits) {
  const uint64_t sign = uint64_t(1) << (bits - 1);
  return (value ^ sign) - sign;
}

uint32_t bit(uint32_t value, int position) { return (value >> position) & 1; }

uint32_t bits(uint32_t value, int high, int low) {
  return (value >> low) & ((uint32_t(1) << (high - low + 1)) - 1);
}

// Classify a JALR by the link-register hints
uint8_t jalr_kind(uint32_t rd, uint32_t rs1) {
  if (is_link(rd)) {
    if (is_link(rs1) && rs1 != rd) return kRetcall;
    return kIcall;
  }
  return is_link(rs1) ? kRet : kIjmp;
}

}  // namespace

const char* kind_name(uint8_t kind) {
  static const char* const names[] = {"cond", "jal", "call", "ijmp", "icall", "ret", "retcall", "none"};
  return kind < 8 ? names[kind] : "?";
}

bool is_call(uint8_t kind) { return kind == kCall || kind == kIcall || kind == kRetcall; }

bool is_return(uint8_t kind) { return kind == kRet || kind == kRetcall; }

bool is_jalr(uint8_t kind) {
  return kind == kIjmp || kind == kIcall || kind == kRet || kind == kRetcall;
}

Insn decode(uint64_t pc, uint16_t low, uint16_t high) {
  Insn insn;

  // Decode a compressed instruction
  if ((low & 3) != 3) {
    const uint32_t h = low;
    insn.bits = h;
    insn.size = 2;
    const uint32_t quadrant = h & 3;
    const uint32_t funct3 = bits(h, 15, 13);
    if (quadrant == 1 && funct3 == 5) {
      const uint32_t offset = (bit(h, 12) << 11) | (bit(h, 11) << 4) | (bits(h, 10, 9) << 8) |
                              (bit(h, 8) << 10) | (bit(h, 7) << 6) | (bit(h, 6) << 7) |
                              (bits(h, 5, 3) << 1) | (bit(h, 2) << 5);
      insn.kind = kJal;
      insn.direct = true;
      insn.target = pc + sign_extend(offset, 12);
    } else if (quadrant == 1 && (funct3 == 6 || funct3 == 7)) {
      const uint32_t offset = (bit(h, 12) << 8) | (bits(h, 11, 10) << 3) | (bits(h, 6, 5) << 6) |
                              (bits(h, 4, 3) << 1) | (bit(h, 2) << 5);
      insn.kind = kCond;
      insn.direct = true;
      insn.target = pc + sign_extend(offset, 9);
    } else if (quadrant == 2 && funct3 == 4 && bits(h, 6, 2) == 0 && bits(h, 11, 7) != 0) {
      const uint32_t rs1 = bits(h, 11, 7);
      insn.kind = bit(h, 12) ? jalr_kind(1, rs1) : jalr_kind(0, rs1);
    }
    return insn;
  }

  // Decode a 32-bit instruction
  const uint32_t w = uint32_t(low) | (uint32_t(high) << 16);
  insn.bits = w;
  insn.size = 4;
  const uint32_t opcode = bits(w, 6, 0);
  const uint32_t rd = bits(w, 11, 7);
  const uint32_t funct3 = bits(w, 14, 12);
  const uint32_t rs1 = bits(w, 19, 15);
  if (opcode == 0x63 && funct3 != 2 && funct3 != 3) {
    const uint32_t offset = (bit(w, 31) << 12) | (bit(w, 7) << 11) | (bits(w, 30, 25) << 5) |
                            (bits(w, 11, 8) << 1);
    insn.kind = kCond;
    insn.direct = true;
    insn.target = pc + sign_extend(offset, 13);
  } else if (opcode == 0x6f) {
    const uint32_t offset = (bit(w, 31) << 20) | (bits(w, 19, 12) << 12) | (bit(w, 20) << 11) |
                            (bits(w, 30, 21) << 1);
    insn.kind = is_link(rd) ? kCall : kJal;
    insn.direct = true;
    insn.target = pc + sign_extend(offset, 21);
  } else if (opcode == 0x67 && funct3 == 0) {
    insn.kind = jalr_kind(rd, rs1);
  } else if (opcode == 0x0f && funct3 == 1) {
    insn.fencei = true;
  } else if (w == 0x00000073) {
    insn.ecall = true;
  }
  return insn;
}

bool Program::load(const std::string& prefix, std::string* error) {
  name_ = prefix.substr(prefix.find_last_of('/') + 1);

  // Read the image
  std::ifstream image(prefix + ".bin", std::ios::binary);
  if (!image) {
    *error = "cannot open " + prefix + ".bin";
    return false;
  }
  image_.assign(std::istreambuf_iterator<char>(image), std::istreambuf_iterator<char>());

  // Read the load address
  std::ifstream base(prefix + ".base");
  std::string text;
  if (!base || !(base >> text)) {
    *error = "cannot read " + prefix + ".base";
    return false;
  }
  base_ = std::stoull(text, nullptr, 16);

  // Read the committed path
  std::ifstream trace(prefix + ".trace");
  if (!trace) {
    *error = "cannot open " + prefix + ".trace";
    return false;
  }
  std::string line;
  size_t number = 0;
  while (std::getline(trace, line)) {
    number++;
    size_t used = 0;
    uint64_t pc = 0;
    try {
      pc = std::stoull(line, &used, 16);
    } catch (...) {
      used = 0;
    }
    if (used == 0 || used != line.size()) {
      *error = prefix + ".trace:" + std::to_string(number) + ": unparsed line '" + line + "'";
      return false;
    }
    path_.push_back(pc);
  }
  if (path_.empty()) {
    *error = prefix + ".trace is empty";
    return false;
  }
  if (!insn_at(path_.back()).ecall) {
    *error = prefix + ".trace does not end with the exit ecall";
    return false;
  }
  return true;
}

uint16_t Program::parcel(uint64_t pc) const {
  if (pc < base_ || pc + 2 > base_ + image_.size()) {
    if (pc >= base_ && pc < base_ + image_.size()) return image_[pc - base_];
    return 0;
  }
  const size_t offset = pc - base_;
  return uint16_t(image_[offset] | (image_[offset + 1] << 8));
}

Insn Program::insn_at(uint64_t pc) const { return decode(pc, parcel(pc), parcel(pc + 2)); }

}  // namespace tb
