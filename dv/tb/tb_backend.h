// Back-end model: decode sink, branch resolution, redirects and commit

#ifndef TB_BACKEND_H
#define TB_BACKEND_H

#include <cstdint>
#include <deque>
#include <functional>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "tb_dut.h"
#include "tb_env.h"
#include "tb_program.h"

namespace tb {

struct BackendStats {
  // Delivery and commit
  uint64_t delivered = 0;
  uint64_t delivered_correct = 0;
  uint64_t squashed_lanes = 0;
  uint64_t committed = 0;
  uint64_t first_delivery = 0;
  uint64_t last_correct_delivery = 0;
  uint64_t steady_cycles = 0;
  uint64_t steady_delivered = 0;
  uint64_t warm_cycle = 0;
  uint64_t warm_delivered = 0;

  // Redirects sent, by cause and kind
  uint64_t redirects = 0;
  uint64_t redirects_wrong_path = 0;
  uint64_t branch_redirects[8] = {};
  uint64_t fencei_redirects = 0;
  uint64_t ecall_redirects = 0;
  uint64_t interrupts = 0;
  uint64_t fault_traps = 0;
  uint64_t context_switches = 0;
  uint64_t switches_in_flight = 0;
  uint64_t resolutions = 0;

  // Directed-test events
  uint64_t older_after_younger = 0;
  uint64_t younger_resolutions_dropped = 0;
  uint64_t serial_in_commit_cycle = 0;
  uint64_t serial_at_block_end = 0;
  uint64_t consecutive_after_callret = 0;
  uint64_t interrupts_before_call = 0;
  uint64_t interrupts_after_block = 0;
  uint64_t faults_correct_path = 0;
  uint64_t faults_inside_block = 0;
  uint64_t faults_straddling = 0;
  uint64_t faults_page_boundary = 0;
  uint64_t wrong_path_calls_returns = 0;

  // Accuracy on the committed path, after the warmup
  uint64_t cond_committed = 0;
  uint64_t cond_mispredicted = 0;
  uint64_t cond_committed_warm = 0;
  uint64_t cond_mispredicted_warm = 0;
  uint64_t returns_committed = 0;
  uint64_t returns_mispredicted = 0;
  uint64_t returns_committed_warm = 0;
  uint64_t returns_mispredicted_warm = 0;
  uint64_t returns_within = 0;
  uint64_t returns_within_mispredicted = 0;
  uint64_t indirect_committed = 0;
  uint64_t indirect_mispredicted = 0;

  // Conditional branches after the warmup by byte address: executions and misses
  std::unordered_map<uint64_t, uint64_t> cond_warm_by_pc;
  std::unordered_map<uint64_t, uint64_t> cond_warm_miss_by_pc;
};

// What the back end drives in one cycle
struct BackendDrive {
  bool dec_ready = false;
  bool redir_valid = false;
  ol::Redirect redir;
  bool resolve_valid[2] = {false, false};
  ol::Resolve resolve[2];
  int commit_lanes = 0;
  ol::Commit commit[4];
};

class Backend {
 public:
  Backend(const Program& program, const Knobs& knobs, Rng& rng, Failure& failure);

  // Restart the program from its first instruction, as after a reset
  void reset();

  // Open the ports once the block is out of its reset sweep
  void open() { open_ = true; }
  bool is_open() const { return open_; }

  // Decide the inputs of this cycle
  BackendDrive drive(uint64_t cycle);

  // Apply the transfers of this cycle; lanes carry the serial of their block
  void observe(uint64_t cycle, const BackendDrive& drive, const DecodeLane* lanes, int lane_count,
               const uint64_t* lane_blocks);

  // A retire of this block is allowed
  bool retire_allowed(uint64_t block_serial) const { return retire_ok_.count(block_serial) != 0; }
  void retired(uint64_t block_serial) { retire_ok_.erase(block_serial); }

  bool done() const { return done_; }
  uint64_t last_commit_cycle() const { return last_commit_; }
  const BackendStats& stats() const { return stats_; }
  size_t in_flight() const { return rob_.size(); }
  uint64_t trace_position() const { return commit_idx_; }

  // Called when a fault trap is sent, with the faulting instruction's byte address
  std::function<void(uint64_t cycle, uint64_t byte_pc)> on_fault_trap;

 private:
  struct Entry {
    uint64_t serial = 0;
    uint64_t block = 0;
    DecodeLane lane;
    uint64_t pc = 0;           // byte address
    uint64_t pred_next = 0;    // byte address the delivered stream continues at
    Insn insn;
    bool correct = false;
    bool beyond = false;       // after the exit ecall
    size_t idx = 0;            // trace index when correct
    bool exit = false;
    uint64_t decoded = 0;
    uint64_t exec_ready = 0;

    // Resolution
    bool needs_resolve = false;
    bool resolves_jal = false;
    uint64_t resolve_at = 0;
    bool resolved = false;
    uint64_t resolved_cycle = 0;
    bool taken = false;
    uint64_t next = 0;         // actual next byte address
    bool mispredicted = false;

    // Redirect
    bool needs_redirect = false;
    bool redirect_sent = false;
    bool at_commit = false;
    uint64_t redirect_at = 0;
    uint8_t cause = 0;
    bool cut_before = false;
    bool block_end = false;    // the block was cut here
    int wrong_callret = 0;
  };

  void deliver(uint64_t cycle, const DecodeLane& lane, uint64_t block);
  void apply_redirect(uint64_t cycle, size_t index, const ol::Redirect& redirect);
  ol::Redirect redirect_of(const Entry& entry, bool interrupt) const;
  ol::Context scheduled_context(uint64_t index) const;
  uint64_t random_code_pc();
  int find(uint64_t serial) const;

  const Program& program_;
  const Knobs& knobs_;
  Rng& rng_;
  Failure& failure_;
  BackendStats stats_;
  std::deque<Entry> rob_;
  std::set<uint64_t> retire_ok_;
  std::set<size_t> interrupted_calls_;
  uint64_t serial_ = 1;
  bool open_ = false;
  bool done_ = false;
  uint64_t last_commit_ = 0;

  // Position on the committed path
  bool on_path_ = true;
  size_t next_idx_ = 0;
  size_t commit_idx_ = 0;
  uint64_t ideal_ras_[32] = {};
  unsigned ideal_top_ = 0;

  // Expected continuation of the delivered stream
  bool expect_pc_known_ = true;
  uint64_t expect_pc_ = 0;
  bool expect_new_block_ = true;
  bool expect_id_known_ = false;
  uint8_t expect_id_ = 0;
  uint8_t expect_off_ = 0;
  bool expect_straddle_ = false;
  bool prev_valid_ = false;
  DecodeLane prev_;

  // Redirect history for the directed-test events
  uint64_t last_redirect_serial_ = 0;
  uint64_t last_redirect_cycle_ = 0;
  uint64_t quiet_since_ = 0;
  bool last_redirect_wrong_ = false;
  uint64_t paired_serial_ = 0;
  uint64_t paired_cycle_ = 0;
  bool block_end_committed_ = false;
  uint64_t block_end_commit_cycle_ = 0;

  // Plan of this cycle
  int plan_redirect_ = -1;
  bool plan_interrupt_ = false;
  bool plan_switch_ = false;
  bool plan_scheduled_ = false;
  uint64_t schedule_index_ = 0;
  std::vector<uint64_t> plan_commit_;
  std::vector<uint64_t> plan_resolve_;

  // Current context
  uint8_t priv_ = 0;
  uint16_t asid_ = 1;
};

}  // namespace tb

#endif  // TB_BACKEND_H
