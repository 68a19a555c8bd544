// Context isolation check

#ifndef TB_CONTEXT_H
#define TB_CONTEXT_H

#include <cstdint>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "ol_model.h"
#include "tb_env.h"

namespace tb {

// Checks, from the trace, that a block receives a BTB or micro-BTB entry only when its own context
// trained that entry, and that an entry its context trained and still holds is used. The BTB tags
// and context IDs are mirrored from the trace's BTB writes, and the harness tells the ID of each
// context from STATUS reads.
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
    pending_.clear();
    context_ = kMachine;
    uses_ = 0;
    last_s1_cycle_ = 0;
    last_use_[context_] = uses_;
  }

  // Take the context of a back-end redirect; blocks predicted after it belong to that context
  void switch_to(uint64_t cycle, uint32_t context) {
    if (context == context_) return;
    if (last_use_.count(context) == 0 && last_use_.size() >= ol::kCtxIds) stats_.reclaims++;
    if (!ids_.count(context) || !fresh(context)) tenure_[context] = cycle;

    // Skip the checks of a context back from long ago until a STATUS read tells its ID
    if (last_use_.count(context) != 0 && !fresh(context)) {
      ids_.erase(context);
      uncertain_.insert(context);
    }
    context_ = context;
    last_use_[context] = ++uses_;
  }

  // Way prediction reads only the ways valid at the start of the S1 cycle, and only one of them
  // in that cycle
  void set_way_prediction(bool enabled) { way_prediction_ = enabled; }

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

      // A second read in the cycle after S1 may find the written way, even when every way of the
      // set already matched the tag at S1
      auto last = blocks_.find(last_s1_id_);
      const bool second_read = last_s1_cycle_ + 1 == cycle && last != blocks_.end() &&
                               trace.btb_wr_set % ol::kBtbSets == ol::btb_set_of(last->second.start);
      if (second_read && last->second.matches < kRecordWays &&
          way.tag == ol::btb_tag_of(last->second.start)) {
        Way late = way;
        late.visible = false;
        late.index = trace.btb_wr_way % ol::kBtbWays;
        last->second.ways[last->second.matches++] = late;
      }

      // A way miss reads every valid way but the predicted one in its first S2 cycle, and that
      // read sees a write of the cycle. A way of the block's own ID is never the predicted way
      // of a miss, so the block must still hit that way only when the write keeps the entry.
      if (second_read && trace.s2_way_hold) {
        Record& record = last->second;
        const bool kept = way.tag == ol::btb_tag_of(record.start) && way.visible;
        for (int i = 0; i < record.matches; i++) {
          Way& seen = record.ways[i];
          if (seen.index == trace.btb_wr_way % ol::kBtbWays && seen.written < cycle) {
            seen.visible &= kept && seen.ctx == way.ctx;
          }
        }
      }
    }

    // Check the final prediction, or keep it until the context's ID is known
    if (trace.final_valid) {
      auto found = blocks_.find(trace.final_id);
      if (found != blocks_.end()) {
        Record& record = found->second;
        record.final_id = trace.final_id;
        record.hit = trace.final_pred.slot[0].valid || trace.final_pred.len != ol::kBlockParcels;
        auto id = ids_.find(record.context);
        if (record.fresh && !record.uncertain && id != ids_.end()) {
          check(cycle, record, id->second, 0, failure);
        } else if (record.fresh && !record.uncertain && pending_.size() < 4096) {
          pending_.push_back(record);
        }
      }
    }

    // Note the context and the ways the S1 read will find
    if (trace.s1_valid) {
      Record record;
      record.start = trace.s1_pc;
      record.context = context_;
      record.fresh = fresh(context_);
      record.uncertain = uncertain_.count(context_) != 0;

      // A replayed block reads no BTB and predicts from its recorded description
      record.replay = trace.s1_replay;
      record.s1_cycle = cycle;
      const uint16_t set = ol::btb_set_of(record.start);
      const uint16_t tag = ol::btb_tag_of(record.start);
      for (int index = 0; index < ol::kBtbWays; index++) {
        const Way& way = ways_[set][index];
        if (way.valid && way.tag == tag && record.matches < ol::kBtbWays) {
          Way seen = way;
          seen.index = uint8_t(index);

          // Under way prediction a way written in the S1 cycle is read only when it was valid
          // before and predicted, which the mirror does not know
          seen.visible &= !(way_prediction_ && way.written == cycle);
          record.ways[record.matches++] = seen;
        }
      }
      blocks_[trace.s1_id] = record;
      last_s1_id_ = trace.s1_id;
      last_s1_cycle_ = cycle;
    }
  }

  // Learn the ID that a context holds, and check the blocks that waited for it. Two fresh
  // contexts never hold one ID. An ID that changed hands was reclaimed, which invalidated every
  // entry written with it before the new owner took it.
  void learn(uint64_t cycle, uint32_t context, uint8_t id, Failure& failure) {
    if (!fresh(context)) return;
    auto known = ids_.find(context);
    if (known == ids_.end() || known->second != id) {
      for (auto it = ids_.begin(); it != ids_.end();) {
        if (it->first == context || it->second != id) {
          ++it;
          continue;
        }
        if (fresh(it->first)) {
          failure.fail(cycle, "context",
                       "contexts " + context_name(it->first) + " and " + context_name(context) +
                           " both hold context ID " + std::to_string(id));
          return;
        }
        it = ids_.erase(it);
      }
      forget(id, tenure_[context]);
      ids_[context] = id;
      uncertain_.erase(context);
    }
    for (auto it = pending_.begin(); it != pending_.end();) {
      if (it->context != context) {
        ++it;
        continue;
      }
      check(cycle, *it, id, tenure_[context], failure);
      it = pending_.erase(it);
    }
  }

  const Stats& stats() const { return stats_; }

 private:
  static constexpr uint32_t kMachine = 3u << 16;

  // Every way of the set at S1, and one write that a second read sees
  static constexpr int kRecordWays = ol::kBtbWays + 1;

  struct Way {
    bool valid = false;
    uint16_t tag = 0;
    uint8_t ctx = 0;
    bool visible = false;
    uint64_t written = 0;
    uint8_t index = 0;
  };

  struct Record {
    uint64_t start = 0;
    uint32_t context = 0;
    uint8_t final_id = 0;
    bool fresh = false;
    bool uncertain = false;
    bool hit = false;
    bool replay = false;
    uint64_t s1_cycle = 0;
    int matches = 0;
    Way ways[kRecordWays];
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

  // Check one final prediction against the ways of the block's own ID, counting only ways
  // written from a cycle on
  void check(uint64_t cycle, const Record& record, uint8_t id, uint64_t from, Failure& failure) {
    bool present = false;
    bool visible = false;
    uint64_t written = 0;
    for (int i = 0; i < record.matches; i++) {
      const Way& way = record.ways[i];
      if (way.ctx != id || way.written < from) continue;
      present = true;
      visible |= way.visible;
      if (way.visible) written = way.written;
    }
    if (record.replay) return;
    const std::string where = "block " + std::to_string(record.final_id) + " at " +
                              hex(record.start << 1) + " under context " +
                              context_name(record.context) + " (ID " + std::to_string(id) + ")";
    stats_.checked++;
    if (record.hit && !present) {
      failure.fail(cycle, "context", where + " received a BTB entry that its own ID did not train");
    } else if (!record.hit && visible) {
      failure.fail(cycle, "context",
                   where + " missed a BTB entry that its own ID trained and still holds (written in cycle " +
                       std::to_string(written) + ", S1 in cycle " + std::to_string(record.s1_cycle) + ")");
    } else if (record.hit) {
      stats_.trained_hits++;
    }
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
  std::vector<Record> pending_;
  uint32_t context_ = kMachine;
  uint64_t uses_ = 0;
  bool way_prediction_ = true;
  uint8_t last_s1_id_ = 0;
  uint64_t last_s1_cycle_ = 0;
  Stats stats_;
};

}  // namespace tb

#endif  // TB_CONTEXT_H
