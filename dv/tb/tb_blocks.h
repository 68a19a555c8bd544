// Live fetch blocks as the verification trace reports them

#ifndef TB_BLOCKS_H
#define TB_BLOCKS_H

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "tb_env.h"

namespace tb {

struct Block {
  uint8_t id = 0;
  uint64_t serial = 0;
  uint64_t start = 0;  // byte address
};

class BlockTracker {
 public:
  void reset() {
    live_.clear();
    have_next_ = false;
  }

  const Block* find(uint8_t id) const {
    for (const Block& block : live_) {
      if (block.id == id) return &block;
    }
    return nullptr;
  }

  bool live_serial(uint64_t serial) const {
    for (const Block& block : live_) {
      if (block.serial == serial) return true;
    }
    return false;
  }

  // Allocate a block at S1
  void allocate(uint64_t cycle, uint8_t id, uint64_t start, Failure& failure) {
    if (have_next_ && id != next_id_) {
      failure.fail(cycle, "ftq", "S1 allocated block " + std::to_string(id) + ", expected block " +
                                     std::to_string(next_id_));
    }
    if (find(id) != nullptr) {
      failure.fail(cycle, "ftq", "S1 allocated block " + std::to_string(id) + " while it is live");
    }
    if (live_.size() >= 32) {
      failure.fail(cycle, "ftq", "S1 allocated a 33rd block in flight");
    }
    live_.push_back(Block{id, serial_++, start});
    next_id_ = uint8_t((id + 1) & 63);
    have_next_ = true;
  }

  // Remove every block younger than the named one, and the named one too when whole
  std::vector<Block> flush(uint64_t cycle, uint8_t id, bool whole, Failure& failure) {
    std::vector<Block> removed;
    size_t keep = live_.size();
    for (size_t i = 0; i < live_.size(); i++) {
      if (live_[i].id == id) keep = i;
    }
    if (keep == live_.size()) {
      failure.fail(cycle, "ftq", "flush names block " + std::to_string(id) + ", which is not live");
      return removed;
    }
    const size_t first = whole ? keep : keep + 1;
    removed.assign(live_.begin() + first, live_.end());
    live_.erase(live_.begin() + first, live_.end());
    next_id_ = uint8_t((whole ? id : id + 1) & 63);
    have_next_ = true;
    return removed;
  }

  // Retire the oldest block
  bool retire(uint64_t cycle, uint8_t id, Block* retired, Failure& failure) {
    if (live_.empty() || live_.front().id != id) {
      failure.fail(cycle, "ftq",
                   "retired block " + std::to_string(id) + " is not the oldest live block" +
                       (live_.empty() ? std::string(" (none live)")
                                      : " (oldest " + std::to_string(live_.front().id) + ")"));
      return false;
    }
    *retired = live_.front();
    live_.pop_front();
    return true;
  }

  size_t size() const { return live_.size(); }
  const std::deque<Block>& live() const { return live_; }

 private:
  std::deque<Block> live_;
  uint64_t serial_ = 1;
  bool have_next_ = false;
  uint8_t next_id_ = 0;
};

}  // namespace tb

#endif  // TB_BLOCKS_H
