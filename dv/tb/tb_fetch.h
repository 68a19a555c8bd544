// Instruction cache and ITLB model

#ifndef TB_FETCH_H
#define TB_FETCH_H

#include <cstdint>
#include <deque>
#include <map>
#include <set>
#include <vector>

#include "tb_blocks.h"
#include "tb_dut.h"
#include "tb_env.h"
#include "tb_program.h"

namespace tb {

struct FetchStats {
  uint64_t requests = 0;
  uint64_t responses = 0;
  uint64_t misses = 0;
  uint64_t kills = 0;
  uint64_t killed = 0;
  uint64_t error_responses = 0;
  uint64_t prefetches = 0;
  uint64_t remaps = 0;
};

class FetchModel {
 public:
  FetchModel(const Program& program, const Knobs& knobs, Rng& rng, Failure& failure);

  // Forget every outstanding request, as a reset does
  void reset();

  // Decide the fetch-side inputs of this cycle
  void drive(uint64_t cycle, bool accept, DutInputs& in);

  // Take the transfers of this cycle; blocks are looked up before this cycle's flush
  void observe(uint64_t cycle, const DutInputs& in, const DutOutputs& out,
               const BlockTracker& blocks);

  // Check a flush against the outstanding requests
  void flushed(uint64_t cycle, const std::vector<Block>& removed);

  // End-of-cycle checks
  void end_cycle(uint64_t cycle);

  // Map a page after the back end took its fault, and unmap pages whose remap delay passed
  void map(uint64_t cycle, uint64_t byte_pc);
  bool mapped(uint64_t byte_pc) const;

  // Error of the last response taken for a block: true with its parcel, false without one
  bool response_error(uint64_t serial, bool* err, int* err_parcel) const {
    auto found = responses_.find(serial);
    if (found == responses_.end()) return false;
    *err = found->second.first;
    *err_parcel = found->second.second;
    return true;
  }

  // Block serial of the response taken in this cycle, if any
  bool response_taken(uint64_t cycle, uint64_t* serial) const {
    if (response_cycle_ != cycle) return false;
    *serial = response_serial_;
    return true;
  }

  const FetchStats& stats() const { return stats_; }
  size_t outstanding() const { return queue_.size(); }

 private:
  struct Request {
    uint64_t pc = 0;  // byte address
    uint8_t id = 0;
    uint64_t serial = 0;
    uint64_t accepted = 0;
    uint64_t ready = 0;
    bool formed = false;
    uint16_t parcels[16] = {};
    bool err = false;
    uint8_t err_parcel = 0;
  };

  void form(Request& request);

  const Program& program_;
  const Knobs& knobs_;
  Rng& rng_;
  Failure& failure_;
  FetchStats stats_;
  std::deque<Request> queue_;
  std::set<uint64_t> unmapped_;
  std::map<uint64_t, uint64_t> remap_at_;
  std::set<uint64_t> fault_pages_;
  std::vector<uint64_t> killed_;
  std::map<uint64_t, std::pair<bool, int>> responses_;
  uint64_t response_serial_ = 0;
  uint64_t response_cycle_ = ~uint64_t(0);
  uint64_t kill_due_ = 0;
  bool kill_pending_ = false;
  bool kill_seen_ = false;
  bool kill_justified_ = false;
  bool last_req_waiting_ = false;
  uint64_t last_req_pc_ = 0;
  uint8_t last_req_id_ = 0;
  bool withdrawn_ = false;
  bool changed_ = false;
  bool flush_this_cycle_ = false;
  bool flush_last_cycle_ = false;
};

}  // namespace tb

#endif  // TB_FETCH_H
