// Context isolation check

#ifndef TB_CONTEXT_H
#define TB_CONTEXT_H

#include <cstdint>
#include <deque>
#include <map>
#include <set>
#include <string>

#include "ol_model.h"
#include "tb_env.h"

namespace tb {

// Checks, from the trace alone, that a block receives a BTB or micro-BTB entry only when its own
// context trained that entry, and that an entry its context trained and still holds is used.
// The harness mirrors the BTB tags and context IDs from the trace's BTB writes, and learns the
// context ID of each context from the commit updates of its blocks.
class ContextCheck {
 public:
  struct Stats {
    uint64_t checked = 0;
    uint64_t trained_hits = 0;
    uint64_t reclaims = 0;
  };

  void reset() {
    for (auto& set : ways_) {
      for (Way& way : set) way = Way();
    }
    ids_.clear();
    last_use_.clear();
    tenure_.clear();
    uncertain_.clear();
    blocks_.clear();
    retired_.clear();
    decoded_.clear();
    context_ = kMachine;
    uses_ = 0;
    last_use_[context_] = uses_;
  }

  // Take the context of a back-end redirect; blocks predicted after it belong to that context
  void switch_to(uint64_t cycle, uint32_t context) {
    if (context == context_) return;
    if (last_use_.count(context) == 0 && last_use_.size() >= ol::kCtxIds) stats_.reclaims++;
    if (!ids_.count(context) || !fresh(context)) tenure_[context] = cycle;

    // A context back from long ago may or may not have kept its ID until an update tells
    if (last_use_.count(context) != 0 && !fresh(context)) {
      ids_.erase(context);
      uncertain_.insert(context);
    }
    context_ = context;
    last_use_[context] = ++uses_;
  }

  // Take the trace of one cycle, before the harness applies its flush
  void observe(uint64_t cycle, const ol::Trace& trace, Failure& failure) {
    // Mirror the BTB write, which the prediction reads of the same cycle see
    if (trace.btb_wr_valid) {
      Way& way = ways_[trace.btb_wr_set % ol::kBtbSets][trace.btb_wr_way % ol::kBtbWays];
      way.valid = true;
      way.tag = trace.btb_wr_entry.tag;
      way.ctx = trace.btb_wr_entry.ctx;
      way.written = cycle;
      way.visible = trace.btb_wr_entry.len != ol::kBlockParcels;
      for (int s = 0; s < 2; s++) {
        const ol::BtbSlot& slot = trace.btb_wr_entry.slot[s];
        way.visible |= slot.valid && !slot.far_target;
      }
    }

    // Check the final prediction against what the block's context trained
    if (trace.final_valid) {
      auto found = blocks_.find(trace.final_id);
      if (found != blocks_.end()) check_final(cycle, found->second, trace, failure);
    }

    // Learn the context ID from the commit update of a retired block
    if (trace.retire_valid) {
      auto found = blocks_.find(trace.retire_id);
      if (found != blocks_.end()) retired_.push_back(found->second);
      if (retired_.size() > 64) retired_.pop_front();
    }
    if (trace.upd_commit_valid) {
      while (!retired_.empty() && retired_.front().start != trace.upd_commit.start) retired_.pop_front();
      if (!retired_.empty()) {
        learn(cycle, retired_.front().context, trace.upd_commit.ctx, failure);
        retired_.pop_front();
      }
    }

    // Learn it from the decode update of a block that a decode redirect cut too
    if (trace.flush.valid && trace.flush.src == ol::kSrcDecode) {
      auto found = blocks_.find(trace.flush.id);
      if (found != blocks_.end()) decoded_.push_back(found->second);
      if (decoded_.size() > 64) decoded_.pop_front();
    }
    if (trace.upd_decode_valid) {
      while (!decoded_.empty() && decoded_.front().start != trace.upd_decode.start) decoded_.pop_front();
      if (!decoded_.empty()) {
        learn(cycle, decoded_.front().context, trace.upd_decode.ctx, failure);
        decoded_.pop_front();
      }
    }

    // Note the context and the entry the S1 read will find
    if (trace.s1_valid) {
      Record record;
      record.start = trace.s1_pc;
      record.context = context_;
      auto id = ids_.find(context_);
      record.fresh = fresh(context_);
      record.known = id != ids_.end() && record.fresh;
      record.uncertain = uncertain_.count(context_) != 0;
      if (record.known) {
        const uint16_t set = ol::btb_set_of(record.start);
        const uint16_t tag = ol::btb_tag_of(record.start);
        for (const Way& way : ways_[set]) {
          if (way.valid && way.tag == tag && way.ctx == id->second) {
            record.present = true;
            record.visible = way.visible;
          }
        }
      }
      blocks_[trace.s1_id] = record;
    }
  }

  const Stats& stats() const { return stats_; }
  size_t contexts() const { return last_use_.size(); }

 private:
  static constexpr uint32_t kMachine = 3u << 16;

  struct Way {
    bool valid = false;
    uint16_t tag = 0;
    uint8_t ctx = 0;
    bool visible = false;
    uint64_t written = 0;
  };

  struct Record {
    uint64_t start = 0;
    uint32_t context = 0;
    bool fresh = false;
    bool known = false;
    bool uncertain = false;
    bool present = false;
    bool visible = false;
  };

  // A context used among the last eight can never be the least recently used one, so it keeps
  // its ID
  bool fresh(uint32_t context) const {
    auto found = last_use_.find(context);
    if (found == last_use_.end()) return false;
    int newer = 0;
    for (const auto& other : last_use_) newer += other.second > found->second;
    return newer < 8;
  }

  void check_final(uint64_t cycle, const Record& record, const ol::Trace& trace, Failure& failure) {
    const ol::Pred& pred = trace.final_pred;
    const bool hit = pred.slot[0].valid || pred.len != ol::kBlockParcels;
    const std::string where = "block " + std::to_string(trace.final_id) + " at " +
                              hex(record.start << 1) + " under context " + context_name(record.context);
    if (!record.fresh || record.uncertain) return;
    stats_.checked++;
    if (hit && record.known && !record.present) {
      failure.fail(cycle, "context",
                   where + " received a BTB entry that its context ID " +
                       std::to_string(ids_[record.context]) + " did not train");
    } else if (hit && !record.known) {
      failure.fail(cycle, "context", where + " received a BTB entry before its context trained any");
    } else if (!hit && record.known && record.present && record.visible) {
      failure.fail(cycle, "context",
                   where + " missed the BTB entry that its context ID " +
                       std::to_string(ids_[record.context]) + " trained and still holds");
    } else if (hit && record.known && record.present) {
      stats_.trained_hits++;
    }
  }

  // Learn the ID that a block of a context trained with
  void learn(uint64_t cycle, uint32_t context, uint8_t id, Failure& failure) {
    if (!fresh(context)) return;
    auto known = ids_.find(context);
    if (known != ids_.end() && known->second == id) return;

    // Two fresh contexts never share an ID. An ID that changed hands was reclaimed, which
    // invalidated every entry written with it before the new owner took it.
    for (auto it = ids_.begin(); it != ids_.end();) {
      if (it->first == context || it->second != id) {
        ++it;
        continue;
      }
      if (fresh(it->first)) {
        failure.fail(cycle, "context",
                     "blocks of contexts " + context_name(it->first) + " and " +
                         context_name(context) + " trained with the same context ID " +
                         std::to_string(id));
        return;
      }
      it = ids_.erase(it);
    }
    forget(id, tenure_[context]);
    ids_[context] = id;
    uncertain_.erase(context);
  }

  // Drop the mirrored ways of an ID written before a cycle
  void forget(uint8_t id, uint64_t before) {
    for (auto& set : ways_) {
      for (Way& way : set) {
        if (way.ctx == id && way.written < before) way.valid = false;
      }
    }
  }

  static std::string context_name(uint32_t context) {
    static const char* const names[] = {"user", "supervisor", "reserved", "machine"};
    return std::string(names[(context >> 16) & 3]) + " " + std::to_string(context & 0xFFFF);
  }

  Way ways_[ol::kBtbSets][ol::kBtbWays];
  std::map<uint32_t, uint8_t> ids_;
  std::map<uint32_t, uint64_t> last_use_;
  std::map<uint32_t, uint64_t> tenure_;
  std::set<uint32_t> uncertain_;
  std::map<uint8_t, Record> blocks_;
  std::deque<Record> retired_;
  std::deque<Record> decoded_;
  uint32_t context_ = kMachine;
  uint64_t uses_ = 0;
  Stats stats_;
};

}  // namespace tb

#endif  // TB_CONTEXT_H
