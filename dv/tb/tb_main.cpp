// Top-level harness: runs one program against the design and the reference model

#include <algorithm>
#include <cstdio>
#include <cstring>
#include <deque>
#include <functional>
#include <initializer_list>
#include <iostream>
#include <map>
#include <set>
#include <memory>
#include <string>
#include <vector>

#include "tb_backend.h"
#include "tb_blocks.h"
#include "tb_context.h"
#include "tb_dut.h"
#include "tb_env.h"
#include "tb_fetch.h"
#include "tb_model.h"
#include "tb_program.h"

namespace tb {

std::unique_ptr<Dut> make_stub_dut(const Program& program, const Knobs& knobs, uint64_t seed);

namespace {

// CSR register addresses
constexpr uint16_t kCtrl = 0x000;
constexpr uint16_t kFlush = 0x008;
constexpr uint16_t kStatus = 0x010;
constexpr uint16_t kCountClear = 0x018;
constexpr uint16_t kCommitInsns = 0x1c0;
constexpr uint16_t kCycles = 0x1c8;
constexpr uint16_t kCounterFirst = 0x100;
constexpr uint16_t kCounterLast = 0x1c8;
constexpr uint64_t kNotRead = ~uint64_t(0);
constexpr uint64_t kStarvationWait = 8;

const char* counter_name(uint16_t addr) {
  static const char* const names[] = {
      "UBTB_READS",   "UBTB_WRITES",   "BTB_READS",     "BTB_WRITES",    "BIM_READS",
      "BIM_WRITES",   "TAGE_READS",    "TAGE_WRITES",   "SC_READS",      "SC_WRITES",
      "LOOP_READS",   "LOOP_WRITES",   "ITTAGE_READS",  "ITTAGE_WRITES", "FETCH_REQS",
      "LPBUF_INSNS",  "OVERRIDE_S3",   "OVERRIDE_S4",   "MISP_DECODE",   "MISP_COND",
      "MISP_INDIRECT", "MISP_RETURN",  "MISP_OTHER",    "UPDATE_DROPS",  "COMMIT_INSNS",
      "CYCLES"};
  return names[(addr - kCounterFirst) / 8];
}

// Set the knob defaults shared by every test
void default_knobs(Knobs& knobs) {
  // Fetch model
  knobs.set_default("hit_latency", 1);
  knobs.set_default("miss_rate", 20);
  knobs.set_default("miss_min", 5);
  knobs.set_default("miss_max", 30);
  knobs.set_default("req_ready", 80);
  knobs.set_default("prefetch_ready", 70);
  knobs.set_default("fault_rate", 0);
  knobs.set_default("unmap", 0);
  knobs.set_default("remap_delay", 0);

  // Back-end model
  knobs.set_default("dec_ready", 80);
  knobs.set_default("rob_size", 160);
  knobs.set_default("exec_min", 1);
  knobs.set_default("exec_max", 6);
  knobs.set_default("resolve_min", 8);
  knobs.set_default("resolve_max", 40);
  knobs.set_default("wrong_resolve_min", 8);
  knobs.set_default("wrong_resolve_max", 40);
  knobs.set_default("wrong_misp", 40);
  knobs.set_default("younger_resolve", 30);
  knobs.set_default("redirect_commit", 30);
  knobs.set_default("serial_at_commit", 50);
  knobs.set_default("irq_rate", 0);
  knobs.set_default("irq_call", 0);
  knobs.set_default("irq_after_block", 0);
  knobs.set_default("irq_straddle", 0);
  knobs.set_default("min_straddle_cuts_in_replay", 0);
  knobs.set_default("ctx_switch", 0);
  knobs.set_default("pair", 0);
  knobs.set_default("commit_stall", 10);
  knobs.set_default("commit_min", 1);
  knobs.set_default("steady_gap", 40);
  knobs.set_default("trap_min", 1);
  knobs.set_default("trap_max", 12);
  knobs.set_default("jal_resolve", 10);
  knobs.set_default("priv", 0);
  knobs.set_default("asid", 1);
  knobs.set_default("asids", 2);
  knobs.set_default("ecall_switch", 0);
  knobs.set_default("ecall_contexts", 2);
  knobs.set_default("ecall_home", 0);
  knobs.set_default("ctx_check", 0);

  // CSR traffic
  knobs.set_default("ctrl", 0x3ff);
  knobs.set_default("flush_rate", 0);
  knobs.set_default("flush_mask", 0x2);
  knobs.set_default("flush_at_aging", 0);
  knobs.set_default("count_clears", 0);
  knobs.set_default("min_count_clears", 0);
  knobs.set_default("min_flushes_in_aging", 0);
  knobs.set_default("csr_rsp_ready", 70);

  // Run control
  knobs.set_default("warmup", 50000);
  knobs.set_default("watchdog", 20000);
  knobs.set_default("restart_check", 1);
  knobs.set_default("model_checks", ol::kCheckAll);
  knobs.set_default("max_cycles", 0);
  knobs.set_default("reset_at", 0);
  knobs.set_default("reset_random", 0);
  knobs.set_default("reset_cycles", 3);
  knobs.set_default("first_access", 0);
  knobs.set_default("model", 1);
  knobs.set_default("stub", 0);
  knobs.set_default("stub_bug", 0);
  knobs.set_default("stub_bug_at", 1000);
  knobs.set_default("verbose", 0);
  knobs.set_default("vary", 0);
  knobs.set_default("progress", 20000);
  knobs.set_default("debug_from", -1);
  knobs.set_default("debug_to", -1);

  // Minimum event counts a directed test must reach
  knobs.set_default("min_older_after_younger", 0);
  knobs.set_default("min_younger_resolutions_dropped", 0);
  knobs.set_default("min_serial_at_block_end", 0);
  knobs.set_default("min_consecutive_after_callret", 0);
  knobs.set_default("min_s3_overrides", 0);
  knobs.set_default("min_flushes", 0);
  knobs.set_default("min_faults", 0);
  knobs.set_default("min_faults_inside_block", 0);
  knobs.set_default("min_faults_straddling", 0);
  knobs.set_default("min_faults_page_boundary", 0);
  knobs.set_default("min_interrupts_before_call", 0);
  knobs.set_default("min_resets", 0);
  knobs.set_default("min_context_switches", 0);
  knobs.set_default("min_switches_in_flight", 0);
  knobs.set_default("min_isolation_checks", 0);
  knobs.set_default("min_trained_hits", 0);
  knobs.set_default("min_reclaims", 0);
  knobs.set_default("min_s4_overrides", 0);
  knobs.set_default("min_decode_with_s4", 0);
  knobs.set_default("min_s4_with_backend", 0);
  knobs.set_default("min_tage_writes", 0);
  knobs.set_default("min_aging_writes", 0);
  knobs.set_default("min_cuts_before_cond", 0);
  knobs.set_default("min_decode_last_parcel", 0);
  knobs.set_default("max_cond_miss_warm", -1);
  knobs.set_default("min_ipc_x100", 0);
  knobs.set_default("min_locked_ipc_x100", 0);
  knobs.set_default("max_hit_decode_warm", -1);
  knobs.set_default("max_indirect_new_warm", -1);

  // LOOP_WRITES against the model's loop table, FLUSH of the loop predictor with every entry
  // valid, and CTRL writes in the S3 cycle of a lock
  knobs.set_default("loop_writes_check", 0);
  knobs.set_default("loop_flush_full", 0);
  knobs.set_default("min_loop_full_changes", 0);
  knobs.set_default("min_loop_full_flushes", 0);
  knobs.set_default("ctrl_at_lock", 0);
  knobs.set_default("min_ctrl_at_lock", 0);
  knobs.set_default("max_s3_overrides_warm", -1);
  knobs.set_default("min_s1_returns_pending", 0);
  knobs.set_default("min_s1_returns_two_pops", 0);

  // Loop-buffer events a directed test must reach
  knobs.set_default("reset_in_replay", 0);
  knobs.set_default("min_lpbuf_locks", 0);
  knobs.set_default("min_lpbuf_insns", 0);
  knobs.set_default("min_lpbuf_trip_exits", 0);
  knobs.set_default("min_lpbuf_exit_rollbacks", 0);
  knobs.set_default("min_lpbuf_mid_redirects", 0);
  knobs.set_default("min_lpbuf_back_to_back", 0);
  knobs.set_default("min_lpbuf_fencei", 0);
  knobs.set_default("min_lpbuf_locks_after_reset", 0);
  knobs.set_default("min_lpbuf_flush_ends", 0);
  knobs.set_default("min_lpbuf_ctrl_ends", 0);
  knobs.set_default("lpbuf_csr_end", 0);
  knobs.set_default("min_lpbuf_waiting_flushes", 0);
  knobs.set_default("min_lpbuf_refused", 0);
  knobs.set_default("min_lpbuf_overridden", 0);
  knobs.set_default("min_decode_over_closing", 0);
  knobs.set_default("min_lpbuf_closing_s2", 0);
  knobs.set_default("min_lpbuf_closing_s2_behind", 0);
  knobs.set_default("lpbuf_end_bit", 4);
  knobs.set_default("lock_end_slack", 2);
  knobs.set_default("ctrl_always", 0);

  // Loop-count restores in the cycle of a retire, with CTRL.LOOP cleared for loop_off_for cycles
  // every loop_off_every cycles
  knobs.set_default("loop_off_every", 0);
  knobs.set_default("loop_off_for", 0);
  knobs.set_default("min_restores_at_retire_set", 0);
  knobs.set_default("min_restores_at_retire_clear", 0);

  // Same-cycle meetings on the paths between units: S3 overrides from a loop direction against
  // the redirects, flushes in the cycle predecode can take a block, and loop training at retire
  // against the lookups, flushes and replacements of the same entry
  knobs.set_default("min_s3_loop_with_backend", 0);
  knobs.set_default("min_s3_loop_with_decode", 0);
  knobs.set_default("min_override_at_take", 0);
  knobs.set_default("min_redirect_at_take", 0);
  knobs.set_default("min_flush_at_capture", 0);
  knobs.set_default("min_flush_at_replay", 0);
  knobs.set_default("min_loop_train_lookup", 0);
  knobs.set_default("min_loop_train_replace", 0);
  knobs.set_default("min_loop_train_flush", 0);
  knobs.set_default("min_loop_train_record", 0);
  knobs.set_default("min_loop_train_clear", 0);
  knobs.set_default("loop_flush_every", 0);
}

// Apply a test's own knob values
bool apply_test(const std::string& test, Knobs& knobs) {
  std::map<std::string, std::map<std::string, int64_t>> presets = {
      {"random",
       {{"fault_rate", 20}, {"irq_rate", 5}, {"ctx_switch", 30}, {"vary", 1}, {"ctx_check", 1}}},
      {"older_redirect",
       {{"wrong_misp", 70},
        {"wrong_resolve_min", 8},
        {"wrong_resolve_max", 12},
        {"resolve_min", 20},
        {"resolve_max", 40},
        {"younger_resolve", 100},
        {"min_older_after_younger", 20},
        {"min_younger_resolutions_dropped", 20}}},
      {"serial_end_of_block",
       {{"serial_at_commit", 100}, {"min_serial_at_block_end", 10}}},
      {"consecutive_redirects",
       {{"pair", 100},
        {"wrong_misp", 60},
        {"wrong_resolve_min", 8},
        {"wrong_resolve_max", 12},
        {"resolve_min", 8},
        {"resolve_max", 40},
        {"min_consecutive_after_callret", 5}}},
      {"s3_override",
       {{"miss_rate", 0}, {"req_ready", 100}, {"hit_latency", 1}, {"min_s3_overrides", 50}}},
      {"flush_btb", {{"flush_rate", 8}, {"min_flushes", 3}}},
      {"throughput",
       {{"miss_rate", 0},
        {"req_ready", 100},
        {"dec_ready", 100},
        {"resolve_min", 8},
        {"resolve_max", 12},
        {"exec_min", 1},
        {"exec_max", 2},
        {"commit_stall", 0},
        {"commit_min", 4},
        {"rob_size", 256},
        {"min_ipc_x100", 350}}},
      {"fetch_fault_page",
       {{"unmap", 6},
        {"remap_delay", 400},
        {"min_faults", 5},
        {"min_faults_page_boundary", 3},
        {"min_faults_inside_block", 1}}},
      {"interrupt_before_call", {{"irq_call", 50}, {"min_interrupts_before_call", 10}}},
      {"context_reclaim",
       {{"irq_rate", 60}, {"ctx_switch", 100}, {"asids", 24}, {"min_context_switches", 40}}},
      {"reset_mid_traffic", {{"reset_random", 1}, {"min_resets", 1}}},
      {"isolation_user",
       {{"ecall_switch", 1},
        {"ecall_contexts", 2},
        {"ctx_check", 1},
        {"min_context_switches", 10},
        {"min_isolation_checks", 500},
        {"min_trained_hits", 100}}},
      {"isolation_supervisor",
       {{"ecall_switch", 2},
        {"ecall_contexts", 2},
        {"priv", 1},
        {"ctx_check", 1},
        {"min_context_switches", 10},
        {"min_isolation_checks", 500},
        {"min_trained_hits", 100}}},
      {"switch_in_flight",
       {{"ecall_switch", 1},
        {"ecall_contexts", 3},
        {"serial_at_commit", 0},
        {"resolve_min", 20},
        {"resolve_max", 40},
        {"ctx_check", 1},
        {"min_switches_in_flight", 3}}},
      {"reclaim_trained",
       {{"ecall_switch", 1},
        {"ecall_contexts", 20},
        {"ecall_home", 100},
        {"ctx_check", 1},
        {"min_reclaims", 3},
        {"min_trained_hits", 500}}},
      {"machine_context",
       {{"ecall_switch", 3},
        {"ecall_contexts", 4},
        {"priv", 3},
        {"ctx_check", 1},
        {"min_context_switches", 10},
        {"min_trained_hits", 500}}},
      {"loop_trip", {{"warmup", 20000}, {"max_cond_miss_warm", 2}}},
      {"loop_break", {{"wrong_misp", 60}, {"min_cuts_before_cond", 5}}},
      {"sc_reversal", {{"min_s4_overrides", 20}}},
      {"s4_meets_redirect",
       {{"flush_rate", 8},
        {"flush_mask", 0x2},
        {"wrong_misp", 80},
        {"resolve_min", 8},
        {"resolve_max", 16},
        {"min_decode_with_s4", 1},
        {"min_s4_with_backend", 1}}},
      {"indirect_dispatch", {{"min_s4_overrides", 100}}},
      {"tage_aging", {{"min_tage_writes", 1024}}},
      {"count_clear", {{"count_clears", 40}, {"min_count_clears", 40}}},
      {"tage_flush_aging", {{"flush_at_aging", 1}, {"flush_mask", 0x4}, {"min_flushes_in_aging", 2}}},
      {"decode_last_parcel", {{"min_decode_last_parcel", 20}}},
      {"btb_same_set",
       {{"miss_rate", 0},
        {"req_ready", 100},
        {"hit_latency", 1},
        {"wrong_misp", 0},
        {"warmup", 4000},
        {"max_hit_decode_warm", 0}}},
      {"indirect_correct",
       {{"miss_rate", 0}, {"req_ready", 100}, {"hit_latency", 1}, {"warmup", 4000}, {"max_indirect_new_warm", 0}}},
      {"loop_writes_full",
       {{"loop_writes_check", 1},
        {"loop_flush_full", 3},
        {"min_loop_full_changes", 5},
        {"min_loop_full_flushes", 2}}},
      {"ctrl_at_lock",
       {{"miss_rate", 0},
        {"req_ready", 100},
        {"hit_latency", 1},
        {"csr_rsp_ready", 100},
        {"ctrl_at_lock", 1},
        {"min_ctrl_at_lock", 3}}},
      {"loop_restore_retire",
       {{"ctrl", 0x37f},
        {"irq_after_block", 30},
        {"loop_off_every", 400},
        {"loop_off_for", 60},
        {"min_restores_at_retire_set", 20},
        {"min_restores_at_retire_clear", 5}}},
      {"near_return",
       {{"miss_rate", 0},
        {"req_ready", 100},
        {"prefetch_ready", 100},
        {"hit_latency", 2},
        {"dec_ready", 100},
        {"warmup", 4000},
        {"max_s3_overrides_warm", 0},
        {"min_s1_returns_pending", 1000},
        {"min_s1_returns_two_pops", 200}}},
      {"loop_meets_decode",
       {{"miss_rate", 0}, {"req_ready", 100}, {"hit_latency", 1}, {"min_s3_loop_with_decode", 20}}},
      {"loop_clear_retire",
       {{"miss_rate", 0},
        {"req_ready", 100},
        {"dec_ready", 100},
        {"commit_stall", 0},
        {"commit_min", 4},
        {"loop_flush_every", 200},
        {"min_loop_train_clear", 20}}},
      {"callret_s4",
       {{"miss_rate", 0}, {"req_ready", 100}, {"hit_latency", 1}, {"min_s4_overrides", 50}}},
      {"reset_first_access", {{"first_access", 1}, {"reset_random", 1}, {"min_resets", 1}}},
      {"perf", {{"fault_rate", 0}}},
      {"filter_equiv",
       {{"miss_rate", 0},
        {"req_ready", 100},
        {"prefetch_ready", 100},
        {"dec_ready", 100},
        {"exec_min", 2},
        {"exec_max", 2},
        {"resolve_min", 12},
        {"resolve_max", 12},
        {"wrong_resolve_min", 12},
        {"wrong_resolve_max", 12},
        {"wrong_misp", 0},
        {"younger_resolve", 0},
        {"redirect_commit", 0},
        {"serial_at_commit", 100},
        {"commit_stall", 0},
        {"commit_min", 4},
        {"jal_resolve", 0},
        {"csr_rsp_ready", 100},
        {"ctrl_always", 1}}},
      {"lpbuf_older_exit",
       {{"resolve_min", 24},
        {"resolve_max", 40},
        {"wrong_resolve_min", 24},
        {"wrong_resolve_max", 40},
        {"min_lpbuf_locks", 20},
        {"min_lpbuf_insns", 1000},
        {"min_lpbuf_exit_rollbacks", 3}}},
      {"lpbuf_trip_exit",
       {{"warmup", 10000},
        {"max_cond_miss_warm", 2},
        {"min_lpbuf_locks", 40},
        {"min_lpbuf_trip_exits", 40},
        {"min_lpbuf_insns", 4000}}},
      {"lpbuf_mid_redirect",
       {{"irq_rate", 40},
        {"min_lpbuf_locks", 10},
        {"min_lpbuf_insns", 1000},
        {"min_lpbuf_mid_redirects", 5}}},
      {"lpbuf_back_to_back",
       {{"min_lpbuf_locks", 40},
        {"min_lpbuf_insns", 1000},
        {"min_lpbuf_trip_exits", 20},
        {"min_lpbuf_back_to_back", 10}}},
      {"lpbuf_fencei",
       {{"serial_at_commit", 100},
        {"min_lpbuf_locks", 10},
        {"min_lpbuf_insns", 1000},
        {"min_lpbuf_fencei", 3}}},
      {"lpbuf_off", {{"irq_rate", 20}}},
      {"lpbuf_reset",
       {{"reset_in_replay", 200},
        {"min_resets", 1},
        {"min_lpbuf_insns", 200},
        {"min_lpbuf_locks_after_reset", 5}}},
      {"lpbuf_flush_end",
       {{"lpbuf_csr_end", 1},
        {"min_lpbuf_locks", 6},
        {"min_lpbuf_insns", 1000},
        {"min_lpbuf_flush_ends", 5}}},
      {"lpbuf_ctrl_end",
       {{"lpbuf_csr_end", 2},
        {"min_lpbuf_locks", 6},
        {"min_lpbuf_insns", 1000},
        {"min_lpbuf_ctrl_ends", 5}}},
      {"lpbuf_loop_end",
       {{"lpbuf_csr_end", 4},
        {"min_lpbuf_locks", 4},
        {"min_lpbuf_insns", 1000},
        {"min_lpbuf_flush_ends", 2},
        {"min_lpbuf_ctrl_ends", 2}}},
      {"lpbuf_loop_override",
       {{"lpbuf_csr_end", 6},
        {"min_lpbuf_locks", 10},
        {"min_lpbuf_ctrl_ends", 10},
        {"min_lpbuf_overridden", 1},
        {"min_lpbuf_refused", 1}}},
      {"lpbuf_closing_s2",
       {{"lpbuf_csr_end", 7},
        {"min_lpbuf_locks", 10},
        {"min_lpbuf_closing_s2", 10},
        {"min_lpbuf_closing_s2_behind", 5}}},
      {"lpbuf_straddle_cut",
       {{"irq_straddle", 3}, {"min_lpbuf_locks", 10}, {"min_straddle_cuts_in_replay", 5}}},
      {"lpbuf_body", {{"min_lpbuf_locks", 20}, {"min_lpbuf_insns", 30000}}},
      {"lpbuf_flush_waiting",
       {{"lpbuf_csr_end", 5},
        {"min_lpbuf_locks", 4},
        {"min_lpbuf_insns", 1000},
        {"min_lpbuf_flush_ends", 3},
        {"min_lpbuf_waiting_flushes", 3},
        {"min_lpbuf_refused", 3}}},
      {"perf_ipc",
       {{"miss_rate", 0},
        {"req_ready", 100},
        {"dec_ready", 100},
        {"resolve_min", 8},
        {"resolve_max", 12},
        {"exec_min", 1},
        {"exec_max", 2},
        {"commit_stall", 0},
        {"commit_min", 4},
        {"rob_size", 256}}},
  };
  auto found = presets.find(test);
  if (found == presets.end()) return false;
  for (const auto& value : found->second) knobs.set(value.first, value.second);
  return true;
}

// Draw the timing knobs of a random run from its seed
void vary_timing(Knobs& knobs, uint64_t seed) {
  Rng rng(seed * 0x2545f4914f6cdd1dull + 7);
  knobs.set("miss_rate", rng.range(0, 60));
  knobs.set("req_ready", rng.range(30, 100));
  knobs.set("prefetch_ready", rng.range(0, 100));
  knobs.set("dec_ready", rng.range(30, 100));
  knobs.set("commit_stall", rng.range(0, 40));
  knobs.set("irq_rate", rng.range(0, 40));
  knobs.set("ctx_switch", rng.range(0, 80));
  knobs.set("fault_rate", rng.range(0, 200));
  knobs.set("wrong_misp", rng.range(10, 80));
  knobs.set("younger_resolve", rng.range(0, 100));
  knobs.set("redirect_commit", rng.range(0, 100));
  knobs.set("serial_at_commit", rng.range(0, 100));
  knobs.set("csr_rsp_ready", rng.range(20, 100));
}

// One CSR access at a time, with the response in the next cycle
class CsrDriver {
 public:
  CsrDriver(Rng& rng, const Knobs& knobs, Failure& failure)
      : rng_(rng), knobs_(knobs), failure_(failure) {}

  struct Op {
    bool write = false;
    uint16_t addr = 0;
    uint64_t wdata = 0;
    std::function<void(uint64_t cycle, uint64_t rdata, bool err)> done;
  };

  void reset() {
    ops_.clear();
    in_flight_ = false;
  }
  void push(const Op& op) { ops_.push_back(op); }
  uint64_t request_cycle() const { return request_cycle_; }
  bool idle() const { return ops_.empty() && !in_flight_; }

  void drive(DutInputs& in) {
    in.csr_req_valid = !in_flight_ && !ops_.empty();
    if (in.csr_req_valid) {
      in.csr_req.write = ops_.front().write;
      in.csr_req.addr = ops_.front().addr;
      in.csr_req.wdata = ops_.front().wdata;
    }
    in.csr_rsp_ready = rng_.percent(int(knobs_["csr_rsp_ready"]));
  }

  // Returns true when a request was accepted this cycle
  bool observe(uint64_t cycle, const DutInputs& in, const DutOutputs& out) {
    if (out.csr_rsp_valid && !in_flight_) {
      failure_.fail(cycle, "ctl", "CSR response without a request");
    }
    if (in_flight_ && cycle == request_cycle_ + 1 && !out.csr_rsp_valid) {
      failure_.fail(cycle, "ctl", "CSR response not in the cycle after the request");
    }
    if (out.csr_rsp_valid && out.csr_req_ready) {
      failure_.fail(cycle, "ctl", "csr_req_ready_o high while a response is waiting");
    }
    if (in_flight_ && out.csr_rsp_valid && in.csr_rsp_ready) {
      in_flight_ = false;
      if (current_.done) current_.done(cycle, out.csr_rdata, out.csr_err);
    }
    if (in.csr_req_valid && out.csr_req_ready) {
      current_ = ops_.front();
      ops_.pop_front();
      in_flight_ = true;
      request_cycle_ = cycle;
      return true;
    }
    return false;
  }

 private:
  Rng& rng_;
  const Knobs& knobs_;
  Failure& failure_;
  std::deque<Op> ops_;
  Op current_;
  bool in_flight_ = false;
  uint64_t request_cycle_ = 0;
};

// Counts since the last reset, compared with the CSR counters
struct Since {
  uint64_t committed = 0;
  uint64_t fetch_requests = 0;
  uint64_t branch_redirects[8] = {};
  uint64_t decode_flushes = 0;
  uint64_t s3_flushes = 0;
  uint64_t s4_flushes = 0;
  uint64_t backend_flushes = 0;
  uint64_t updates = 0;
  uint64_t update_drops = 0;
  uint64_t btb_writes = 0;
  uint64_t csr_flushes = 0;
  uint64_t lpbuf_insns = 0;
  uint64_t release_cycle = 0;
};

// Loop-buffer replays seen through the trace's s1_replay
struct ReplayStats {
  uint64_t replayed_blocks = 0;
  uint64_t locks = 0;
  uint64_t locks_after_reset = 0;
  uint64_t trip_exits = 0;
  uint64_t exit_rollbacks = 0;
  uint64_t older_redirects = 0;
  uint64_t mid_redirects = 0;
  uint64_t back_to_back = 0;
  uint64_t fencei = 0;
  uint64_t delivered = 0;
  uint64_t refused = 0;
  uint64_t overridden = 0;
  uint64_t locked_cycles = 0;
  uint64_t locked_insns = 0;
  uint64_t flush_ends = 0;
  uint64_t ctrl_ends = 0;
  uint64_t unsettled_ends = 0;
  uint64_t closing_s2 = 0;
  uint64_t closing_s2_behind = 0;
};

// A CSR write that must end the lock in place when it is accepted
struct LockEnd {
  bool pending = false;
  bool flush = false;
  uint64_t wdata = 0;
  uint64_t cycle = 0;
  uint64_t lock = 0;
};

// Flushes in the first cycle in which predecode can take a block, by the flush's source (0 for an
// S3 or S4 override, 1 for a back-end or decode redirect), and flushes during a capture or a lock
struct TakeStats {
  uint64_t any[2] = {};
  uint64_t captured[2] = {};
  uint64_t replayed[2] = {};
  uint64_t while_capturing = 0;
  uint64_t while_locked = 0;
};

// Port transfers of one cycle, kept until the trace reports the cycle in which they take effect
struct Transfers {
  bool valid = false;
  uint64_t cycle = 0;
  bool redirect_fired = false;
  ol::Redirect redirect;
  bool resolve_fired[2] = {false, false};
  ol::Resolve resolve[2];
  bool commit_fired[4] = {false, false, false, false};
  ol::Commit commit[4];
  bool csr_fired = false;
  ol::CsrReq csr;
  bool hint_fired = false;
  uint64_t hint_pc = 0;
};

// A redirect whose new path must be requested from fetch by a deadline
struct Restart {
  const char* source = "";
  uint64_t accepted = 0;
  uint64_t deadline = 0;
  uint8_t id = 0;
  bool pc_known = false;
  uint64_t pc = 0;
  bool exempt = false;
};

// Loop record of a final block as the trace shows it: its entry and the count before the block
struct LoopRecord {
  bool known = false;
  bool valid = false;
  uint8_t entry = 0;
  uint16_t before = 0;
};

// A flush that removes the younger records of a loop entry in the cycle its older record retires
struct RetireRestore {
  bool pending = false;
  uint64_t cycle = 0;
  bool loop_on = false;
  uint8_t entry = 0;
  uint8_t retired_id = 0;
  uint8_t removed_id = 0;
  uint16_t removed_before = 0;
};

// A block keeps a loop record while its match slot lies inside its length and pushed a history bit
bool holds_loop_record(const ol::Meta& meta, const ol::SlotInfo* slots, uint8_t len, uint8_t hist_cnt) {
  if (!meta.loop.hit) return false;
  const int slot = meta.loop.slot & 1;
  int before = 0;
  for (int s = 0; s < slot; s++) before += slots[s].valid && slots[s].kind == ol::kBrCond;
  return slots[slot].pos < len && before < hist_cnt;
}

class Harness {
 public:
  Harness(const Program& program, Knobs& knobs, const std::string& test, uint64_t seed,
          std::unique_ptr<Dut> dut)
      : program_(program),
        knobs_(knobs),
        test_(test),
        seed_(seed),
        rng_(seed * 0x9e3779b97f4a7c15ull + 1),
        dut_(std::move(dut)),
        fetch_(program, knobs, rng_, failure_),
        backend_(program, knobs, rng_, failure_),
        csr_(rng_, knobs, failure_),
        model_(to_port(program.entry())) {
    backend_.on_fault_trap = [this](uint64_t cycle, uint64_t pc) {
      fetch_.map(cycle, pc);
      fetch_.map(cycle, pc + 2);
    };
    model_.set_memory([this](uint64_t pc, uint16_t* parcel) {
      const uint64_t byte_pc = from_port(pc);
      *parcel = program_.parcel(byte_pc);
      return fetch_.mapped(byte_pc);
    });
    model_.set_verbose(knobs_["verbose"] > 1);
    model_.set_checks(uint32_t(knobs_["model_checks"]));
    model_.set_fault_free(knobs_["fault_rate"] <= 0 && knobs_["unmap"] == 0);
  }

  bool run();

 private:
  enum class Phase { kReset, kSweep, kRun, kDrain, kDone };

  void start_reset(uint64_t cycle);
  void check_quiet(const DutOutputs& out, bool in_reset);
  void observe_trace(const ol::Trace& trace);
  void check_hint(const ol::Trace& trace);
  void step_model(const ol::Trace& trace);
  void check_restarts(const DutOutputs& out);
  void note_context(const ol::Redirect& redirect);
  void read_context_id();
  // The context check needs the design's BTB, whose entries it mirrors
  bool context_checked() const {
    return knobs_["ctx_check"] > 0 && knobs_["stub"] == 0 && (knobs_["ctrl"] & 0x2) != 0;
  }
  void queue_final_reads();
  void queue_disabled_reads(uint64_t ctrl);
  void maybe_flush_command(const DutOutputs& out);
  void maybe_end_lock();
  void maybe_toggle_loop();
  void maybe_count_clear();
  void maybe_loop_flush();
  void maybe_ctrl_at_lock(const ol::Trace& trace);
  void observe_loop_changes();
  bool loop_enabled_at(uint64_t cycle, bool* settled) const;
  void note_restore_at_retire(const ol::Trace& trace, const std::vector<Block>& removed);
  void report_restore_at_retire(const ol::Trace& trace);
  void note_lock_end(const ol::CsrReq& request);
  bool served(uint64_t lock) const { return lock < lock_served_.size() && lock_served_[lock]; }
  uint64_t served_count(const std::vector<uint64_t>& locks) const;
  void debug_cycle(const DutInputs& in, const DutOutputs& out);
  void check_fault(const DecodeLane& lane, const Block& block);
  std::map<uint16_t, uint64_t> expected_counters() const;
  bool report();
  void line(const std::string& text) { std::printf("%s\n", text.c_str()); std::fflush(stdout); }

  const Program& program_;
  Knobs& knobs_;
  std::string test_;
  uint64_t seed_;
  Rng rng_;
  Failure failure_;
  std::unique_ptr<Dut> dut_;
  FetchModel fetch_;
  Backend backend_;
  CsrDriver csr_;
  ModelCheck model_;
  BlockTracker blocks_;
  ContextCheck contexts_check_;
  std::set<uint64_t> hinted_;
  Transfers previous_;
  Transfers earlier_;
  std::vector<Restart> restarts_;
  std::set<uint32_t> contexts_;
  uint32_t context_ = 0;
  bool hold_suspected_ = false;
  uint64_t hold_from_ = 0;
  uint64_t hold_cleared_ = 0;
  uint64_t last_redirect_ = 0;
  uint64_t restarts_checked_ = 0;
  uint64_t s1_cycles_[64] = {};
  uint64_t decode_with_s4_ = 0;
  uint64_t s4_with_backend_ = 0;
  uint64_t replayed_blocks_ = 0;
  uint64_t replay_runs_ = 0;
  bool last_s1_replay_ = false;
  ol::Pred finals_[64];
  uint64_t cuts_before_cond_ = 0;
  uint64_t straddle_cuts_in_replay_ = 0;

  // Cycles in which each block became final, had its response taken and was first delivered
  void note_flush_at_take(const ol::Trace& trace);
  static constexpr uint64_t kNever = ~uint64_t(0);
  uint64_t final_at_[64] = {};
  uint64_t response_at_[64] = {};
  TakeStats take_;

  // Starts of the closing blocks that took a lock, and decode redirects that remove one at S3
  std::set<uint64_t> closing_starts_;
  uint64_t last_s3_flush_cycle_ = 0;
  uint64_t last_s3_flush_start_ = 0;
  uint64_t decode_over_closing_ = 0;
  uint64_t decode_last_parcel_ = 0;
  uint64_t s3_flushes_warm_ = 0;

  // Loop-buffer state as the trace shows it
  void observe_replay_flush(const ol::Trace& trace, const std::vector<Block>& removed);
  void observe_replay_s1(const ol::Trace& trace);
  ReplayStats replay_;
  bool replayed_[64] = {};
  bool exit_block_[64] = {};
  bool replaying_ = false;
  uint64_t replayed_since_reset_ = 0;
  uint64_t lock_pc_ = 0;
  uint64_t closing_pc_ = 0;
  uint64_t exited_lock_pc_ = 0;
  bool exited_at_trip_ = false;
  uint64_t blocks_predicted_ = 0;

  // Each lock has a serial number from 1, and counts as served once decode takes an instruction
  // of one of its replayed blocks, which only a kept capture gives
  uint64_t lock_serial_ = 0;
  uint64_t lock_of_[64] = {};
  std::vector<bool> lock_served_ = {false};
  uint64_t exited_lock_ = 0;
  uint64_t first_lock_after_reset_ = 1;
  uint64_t replayed_in_lock_ = 0;
  std::vector<uint64_t> trip_exit_locks_;
  std::vector<uint64_t> rollback_locks_;
  std::vector<uint64_t> mid_redirect_locks_;
  std::vector<uint64_t> fencei_locks_;
  std::vector<std::pair<uint64_t, uint64_t>> back_to_back_locks_;
  uint64_t window_lock_ = 0;
  uint64_t window_last_ = 0;

  // Loop records of the blocks in flight, and restores that meet a retire, by CTRL.LOOP
  LoopRecord records_[64];
  ol::Meta recorded_meta_[64];
  RetireRestore restore_;
  uint64_t restores_at_retire_[2] = {};
  uint64_t restores_to_retired_count_[2] = {};
  std::vector<std::pair<uint64_t, uint64_t>> ctrl_writes_;
  uint64_t next_loop_toggle_ = 0;
  bool loop_off_ = false;

  // Lock endings by CSR writes
  LockEnd lock_end_;
  uint64_t ctrl_now_ = 0x3ff;
  uint64_t lock_end_events_ = 0;
  uint64_t ctrl_restore_at_ = 0;
  uint64_t dec_hold_until_ = 0;
  uint64_t lock_end_after_ = 1;
  uint64_t lpbuf_flush_at_ = 0;
  uint64_t waiting_flushes_ = 0;

  // CTRL writes that clear a bit while a replayed closing block is at S2
  uint64_t closing_s1_cycle_ = ~uint64_t(0);
  bool closing_next_ = false;
  uint64_t closing_s2_write_ = ~uint64_t(0);

  uint64_t aging_writes_ = 0;
  uint64_t aging_writes_at_flush_ = 0;
  uint64_t last_aging_write_ = 0;
  uint64_t flushes_in_aging_ = 0;

  // COUNT_CLEAR writes, and the harness counts from the cycle before the last one to the cycle after
  uint64_t count_clears_ = 0;
  uint64_t next_clear_at_ = 0;
  uint64_t clear_accepted_ = 0;
  uint64_t clear_interval_ = 0;
  uint64_t committed_at_clear_ = 0;
  bool clear_base_pending_ = false;
  std::map<uint16_t, uint64_t> clear_base_low_;
  std::map<uint16_t, uint64_t> clear_base_high_;
  uint64_t most_waiting_ = 0;
  uint64_t way_holds_ = 0;
  uint64_t stream_hash_ = 1469598103934665603ull;
  uint64_t s1_hash_ = 1469598103934665603ull;
  uint64_t train_hash_ = 1469598103934665603ull;
  uint64_t committed_hash_ = 1469598103934665603ull;
  uint64_t lane_hash_[64][16] = {};

  Phase phase_ = Phase::kReset;
  uint64_t cycle_ = 0;
  uint64_t phase_cycle_ = 0;
  uint64_t reset_cycles_left_ = 0;
  uint64_t resets_ = 0;
  uint64_t mid_reset_at_ = 0;
  bool first_access_pending_ = false;
  bool ctrl_written_ = false;
  uint64_t run_start_ = 0;
  uint64_t first_fetch_cycle_ = 0;
  bool first_fetch_seen_ = false;
  uint64_t sweep_cycles_ = 0;
  uint64_t model_steps_ = 0;
  Since since_;
  Since at_reset_;
  uint64_t last_update_cycle_ = 0;
  uint64_t flush_busy_from_ = 0;
  bool flush_busy_ = false;
  bool flush_needs_sweep_ = false;
  uint64_t flush_busy_cycles_min_ = ~uint64_t(0);
  std::map<uint16_t, uint64_t> counters_;
  std::map<uint16_t, bool> counter_errors_;
  uint64_t counters_read_cycle_ = 0;
  std::map<uint16_t, uint64_t> read_at_;
  std::map<uint16_t, uint64_t> disabled_counts_;
  std::map<uint64_t, std::map<uint16_t, uint64_t>> history_;
  uint64_t fetch_requests_at_reset_ = 0;
  uint64_t committed_at_reset_ = 0;

  // Events after the warmup
  uint64_t hit_decode_warm_ = 0;
  uint64_t btb_writes_warm_ = 0;
  uint64_t indirect_new_warm_ = 0;

  // Loop entry changes from the model, and the CSR writes placed on the loop state
  uint64_t loop_changes_at_reset_ = 0;
  uint64_t loop_changes_seen_ = 0;
  uint64_t loop_full_changes_ = 0;
  uint64_t loop_full_flushes_ = 0;
  uint64_t loop_flush_after_ = 0;
  uint64_t ctrl_at_lock_ = 0;
  uint64_t ctrl_at_lock_writes_ = 0;
  uint64_t ctrl_lock_restore_at_ = 0;
  uint64_t ctrl_lock_after_ = 0;
};

void Harness::start_reset(uint64_t cycle) {
  phase_ = Phase::kReset;
  phase_cycle_ = cycle;
  reset_cycles_left_ = uint64_t(knobs_["reset_cycles"]);
  fetch_.reset();
  backend_.reset();
  blocks_.reset();
  csr_.reset();
  model_.reset(to_port(program_.entry()));
  since_ = Since();
  first_fetch_seen_ = false;
  ctrl_written_ = false;
  disabled_counts_.clear();
  flush_busy_ = false;
  previous_ = Transfers();
  earlier_ = Transfers();
  restarts_.clear();
  contexts_.clear();
  contexts_check_.reset();
  contexts_check_.set_way_prediction((knobs_["ctrl"] >> 9 & 1) != 0);
  context_ = 3u << 16;
  contexts_.insert(context_);
  hold_suspected_ = false;
  fetch_requests_at_reset_ = fetch_.stats().requests;
  committed_at_reset_ = backend_.stats().committed;
  loop_changes_at_reset_ = model_.loop_entry_changes();
  replaying_ = false;
  exited_at_trip_ = false;
  replayed_since_reset_ = 0;
  replay_.locks_after_reset = 0;
  first_lock_after_reset_ = lock_serial_ + 1;
  lock_end_ = LockEnd();
  ctrl_now_ = 0x3ff;
  ctrl_restore_at_ = 0;
  dec_hold_until_ = 0;
  lpbuf_flush_at_ = 0;
  for (int id = 0; id < 64; id++) replayed_[id] = exit_block_[id] = false;
  for (int id = 0; id < 64; id++) final_at_[id] = response_at_[id] = kNever;
  for (LoopRecord& record : records_) record = LoopRecord();
  restore_ = RetireRestore();
  ctrl_writes_.clear();
  loop_off_ = false;
  next_loop_toggle_ = 0;
  resets_++;
}

void Harness::check_quiet(const DutOutputs& out, bool in_reset) {
  const char* when = in_reset ? " in reset" : " during the reset sweep";
  std::string high;
  auto note = [&high](bool value, const char* name) {
    if (value) high += std::string(high.empty() ? "" : ", ") + name;
  };
  note(out.fetch_req_valid, "fetch_req_valid_o");
  note(out.prefetch_valid, "prefetch_valid_o");
  note(out.csr_rsp_valid, "csr_rsp_valid_o");
  note(out.dec_valid[0] || out.dec_valid[1] || out.dec_valid[2] || out.dec_valid[3], "dec_valid_o");
  note(out.redir_ready, "redir_ready_o");
  note(out.resolve_ready, "resolve_ready_o");
  note(out.commit_ready, "commit_ready_o");
  note(out.csr_req_ready, "csr_req_ready_o");
  note(out.fetch_rsp_ready, "fetch_rsp_ready_o");
  note(out.fetch_kill, "fetch_kill_o");
  if (!high.empty()) failure_.fail(cycle_, "ctl", high + " high" + when);
}

// Read the access counters of every structure that CTRL turns off, which must not move again
void Harness::queue_disabled_reads(uint64_t ctrl) {
  // Counter addresses per CTRL bit: the micro-BTB, BTB, TAGE, SC, loop and ITTAGE
  static const std::vector<uint16_t> counters[] = {
      {0x100, 0x108}, {0x100, 0x110, 0x118}, {0x120, 0x128, 0x130, 0x138},
      {0x140, 0x148}, {0x150, 0x158},        {0x160, 0x168}};
  std::set<uint16_t> addresses;
  for (int bit = 0; bit < 6; bit++) {
    if (!(ctrl >> bit & 1)) addresses.insert(counters[bit].begin(), counters[bit].end());
  }
  for (uint16_t addr : addresses) {
    disabled_counts_[addr] = kNotRead;
    CsrDriver::Op op;
    op.addr = addr;
    op.done = [this, addr](uint64_t cycle, uint64_t rdata, bool err) {
      if (err) failure_.fail(cycle, "ctl", std::string(counter_name(addr)) + " read returned err");
      disabled_counts_[addr] = rdata;
    };
    csr_.push(op);
  }
}

void Harness::queue_final_reads() {
  counters_read_cycle_ = cycle_;
  CsrDriver::Op status;
  status.addr = kStatus;
  status.done = [this](uint64_t cycle, uint64_t rdata, bool err) {
    if (err) failure_.fail(cycle, "ctl", "STATUS read returned err");
    if (rdata & 1) failure_.fail(cycle, "ctl", "STATUS.BUSY reads 1 at the end of the run");
  };
  csr_.push(status);
  for (uint16_t addr = kCounterFirst; addr <= kCounterLast; addr += 8) {
    CsrDriver::Op op;
    op.addr = addr;
    op.done = [this, addr](uint64_t, uint64_t rdata, bool err) {
      counters_[addr] = rdata;
      counter_errors_[addr] = err;
      read_at_[addr] = csr_.request_cycle();
    };
    csr_.push(op);
  }

  // Check an unmapped and an unaligned address
  CsrDriver::Op unmapped;
  unmapped.addr = 0x020;
  unmapped.done = [this](uint64_t cycle, uint64_t, bool err) {
    if (!err) failure_.fail(cycle, "ctl", "read of unmapped CSR address 0x020 returned no err");
  };
  csr_.push(unmapped);
  CsrDriver::Op unaligned;
  unaligned.addr = 0x104;
  unaligned.done = [this](uint64_t cycle, uint64_t, bool err) {
    if (!err) failure_.fail(cycle, "ctl", "read of unaligned CSR address 0x104 returned no err");
  };
  csr_.push(unaligned);
}

std::map<uint16_t, uint64_t> Harness::expected_counters() const {
  const uint64_t* redirects = since_.branch_redirects;
  std::map<uint16_t, uint64_t> counts = {
      {0x1c0, backend_.stats().committed - committed_at_reset_},
      {0x170, fetch_.stats().requests - fetch_requests_at_reset_},
      {0x198, redirects[kCond]},
      {0x1a0, redirects[kIjmp] + redirects[kIcall]},
      {0x1a8, redirects[kRet] + redirects[kRetcall]},
      {0x1b0, redirects[kJal] + redirects[kCall] + redirects[kNone]},
      {0x190, since_.decode_flushes},
      {0x180, since_.s3_flushes},
      {0x188, since_.s4_flushes},
      {0x1b8, since_.update_drops},
      {0x178, since_.lpbuf_insns},
      {0x118, since_.btb_writes},
      {0x1c8, cycle_ + 1 - since_.release_cycle},
  };
  if (knobs_["loop_writes_check"] > 0) counts[0x158] = model_.loop_entry_changes() - loop_changes_at_reset_;
  return counts;
}

void Harness::check_fault(const DecodeLane& lane, const Block& block) {
  // Find a response error at or before the instruction's last parcel, in its own block or the
  // next one; an earlier error only leaves the first instruction after it to be marked
  const uint64_t pc = from_port(lane.pc);
  const int size = program_.insn_at(pc).size;
  bool err = false;
  int parcel = 0;
  if (fetch_.response_error(block.serial, &err, &parcel) && err) {
    const uint64_t address = block.start + 2 * uint64_t(parcel);
    if (address < pc + size) return;
  }
  const std::deque<Block>& live = blocks_.live();
  for (size_t i = 0; i + 1 < live.size(); i++) {
    if (live[i].serial != block.serial) continue;
    const Block& next = live[i + 1];
    if (next.start == pc + 2 && size == 4 && fetch_.response_error(next.serial, &err, &parcel) &&
        err && parcel == 0) {
      return;
    }
  }
  failure_.fail(cycle_, "predec",
                "instruction at " + hex(pc) + " in block " + std::to_string(lane.id) +
                    " delivered with fault, but no fetch response error covers it");
}

void Harness::debug_cycle(const DutInputs& in, const DutOutputs& out) {
  const ol::Trace& trace = out.trace;
  std::string text;
  auto add = [&text](const std::string& part) { text += "\n    " + part; };
  if (trace.s1_valid) {
    add("s1 block " + std::to_string(trace.s1_id) + " pc " + hex(from_port(trace.s1_pc)) + " next " +
        hex(from_port(trace.s1_next)) + (trace.s1_ubtb_hit ? " ubtb hit" : ""));
  }
  if (trace.final_valid) {
    const ol::Pred& pred = trace.final_pred;
    std::string slots;
    for (int s = 0; s < 2; s++) {
      if (!pred.slot[s].valid) continue;
      slots += " slot" + std::to_string(s) + " pos " + std::to_string(pred.slot[s].pos) + " " +
               kind_name(pred.slot[s].kind) + (pred.slot[s].rvc ? " rvc" : "") + " target " +
               hex(from_port(pred.slot[s].target));
    }
    add("final block " + std::to_string(trace.final_id) + " start " + hex(from_port(pred.start)) +
        " len " + std::to_string(pred.len) + (pred.taken ? " taken" : "") + " next " +
        hex(from_port(pred.next)) + slots);
  }
  if (trace.flush.valid) {
    static const char* const sources[] = {"backend", "decode", "s4", "s3"};
    add(std::string("flush ") + sources[trace.flush.src & 3] + " block " + std::to_string(trace.flush.id) +
        " cut " + std::to_string(trace.flush.cut) + (trace.flush.whole ? " whole" : "") + " next " +
        hex(from_port(trace.flush.next)));
  }
  if (trace.retire_valid) add("retire block " + std::to_string(trace.retire_id));
  add("corrector threshold " + std::to_string(trace.sc_thr));
  if (out.fetch_req_valid) {
    add("fetch request block " + std::to_string(out.fetch_req_id) + " pc " + hex(from_port(out.fetch_req_pc)) +
        (in.fetch_req_ready ? " accepted" : " held"));
  }
  if (in.fetch_rsp_valid) {
    add(std::string("fetch response") + (in.fetch_err ? " err at " + std::to_string(in.fetch_err_parcel) : "") +
        (out.fetch_rsp_ready ? " taken" : " held"));
  }
  if (out.fetch_kill) add("fetch kill");
  if (in.csr_req_valid) {
    add(std::string("csr ") + (in.csr_req.write ? "write " : "read ") + hex(in.csr_req.addr) +
        (in.csr_req.write ? " data " + hex(in.csr_req.wdata) : std::string()) +
        (out.csr_req_ready ? " accepted" : " held"));
  }
  if (trace.s1_valid && trace.s1_replay) add("s1 replay");
  for (int i = 0; i < 4; i++) {
    if (!out.dec_valid[i]) break;
    const DecodeLane& lane = out.dec[i];
    add(std::string("decode") + (in.dec_ready ? "" : " (held)") + " block " + std::to_string(lane.id) +
        " off " + std::to_string(lane.off) + " pc " + hex(from_port(lane.pc)) + " insn " + hex(lane.insn) +
        (lane.last ? " last" : "") + (lane.pred_taken ? " taken" : "") + " pred " +
        hex(from_port(lane.pred_target)) + (lane.fault ? " fault" : ""));
  }
  if (in.redir_valid) {
    add("redirect block " + std::to_string(in.redir.id) + " off " + std::to_string(in.redir.off) + " " +
        kind_name(in.redir.kind) + (in.redir.taken ? " taken" : "") + (in.redir.cut_before ? " cut_before" : "") +
        " cause " + std::to_string(in.redir.cause) + " target " + hex(from_port(in.redir.target)));
  }
  for (int i = 0; i < 2; i++) {
    if (!in.resolve_valid[i]) continue;
    add("resolve block " + std::to_string(in.resolve[i].id) + " off " + std::to_string(in.resolve[i].off) + " " +
        kind_name(in.resolve[i].kind) + (in.resolve[i].taken ? " taken" : "") + " target " +
        hex(from_port(in.resolve[i].target)));
  }
  for (int i = 0; i < 4; i++) {
    if (!in.commit_valid[i]) break;
    add("commit block " + std::to_string(in.commit[i].id) + " off " + std::to_string(in.commit[i].off) +
        (in.commit[i].last ? " last" : ""));
  }
  if (trace.upd_commit_valid) add(std::string("commit update") + (trace.upd_commit_drop ? " dropped" : "") + " start " + hex(from_port(trace.upd_commit.start)));
  if (trace.upd_decode_valid) add(std::string("decode update") + (trace.upd_decode_drop ? " dropped" : "") + " start " + hex(from_port(trace.upd_decode.start)));
  if (trace.btb_wr_valid) add("btb write set " + std::to_string(trace.btb_wr_set) + " way " + std::to_string(trace.btb_wr_way));
  if (!text.empty()) std::printf("  cycle %llu:%s\n", static_cast<unsigned long long>(cycle_), text.c_str());
}

void Harness::maybe_flush_command(const DutOutputs& out) {
  if (!csr_.idle() || flush_busy_) return;

  // Flush the tagged tables within two cycles of an aging write, once for each run of aging writes,
  // so that the flush ends a running pass
  if (knobs_["flush_at_aging"] > 0 && aging_writes_ > aging_writes_at_flush_ && cycle_ <= last_aging_write_ + 2) {
    aging_writes_at_flush_ = aging_writes_;
    CsrDriver::Op op;
    op.write = true;
    op.addr = kFlush;
    op.wdata = uint64_t(knobs_["flush_mask"]);
    op.done = [this](uint64_t cycle, uint64_t, bool err) {
      if (err) failure_.fail(cycle, "ctl", "FLUSH write during an aging pass returned err");
    };
    csr_.push(op);
    return;
  }
  if (knobs_["flush_rate"] <= 0) return;

  // Flush while an update is queued and a fill is in flight
  const bool loaded = cycle_ - last_update_cycle_ <= 2 && out.trace.s1_valid;
  if (!loaded || !rng_.per_10k(int(knobs_["flush_rate"]) * 20)) return;
  CsrDriver::Op op;
  op.write = true;
  op.addr = kFlush;
  op.wdata = uint64_t(knobs_["flush_mask"]);
  op.done = [this](uint64_t cycle, uint64_t, bool err) {
    if (err) failure_.fail(cycle, "ctl", "FLUSH write returned err");
  };
  csr_.push(op);
  CsrDriver::Op status;
  status.addr = kStatus;
  status.done = [this](uint64_t cycle, uint64_t rdata, bool err) {
    if (err || (rdata & 1)) {
      failure_.fail(cycle, "ctl", "STATUS read after a flush returned err or BUSY set");
    }
  };
  csr_.push(status);
}

// The trace of port cycle c reports cycle c - 1, where the back-end transfers of cycle c - 2
// take effect
void Harness::observe_trace(const ol::Trace& trace) {
  const uint64_t now = cycle_ - 1;
  report_restore_at_retire(trace);

  // Check that a back-end redirect is broadcast in the cycle after it was accepted
  if (earlier_.valid && earlier_.redirect_fired) {
    const ol::Redirect& redirect = earlier_.redirect;
    if (!trace.flush.valid || trace.flush.src != ol::kSrcBackend || trace.flush.id != redirect.id) {
      failure_.fail(now, "ftq",
                    "back-end redirect accepted in cycle " + std::to_string(earlier_.cycle) +
                        " naming block " + std::to_string(redirect.id) +
                        " is not the flush of the next cycle (flush valid " +
                        std::to_string(trace.flush.valid) + " src " +
                        std::to_string(trace.flush.src) + " id " + std::to_string(trace.flush.id) +
                        ")");
    }
  }
  check_hint(trace);
  if (context_checked()) contexts_check_.observe(now, trace, failure_);

  // Count a CTRL write that cleared a bit with a replayed closing block at S2, when no flush
  // removed the block in the write cycle, and whether S1 fired a replayed block behind it
  if (closing_s2_write_ == now) {
    if (!trace.flush.valid) {
      replay_.closing_s2++;
      replay_.closing_s2_behind += trace.s1_valid && trace.s1_replay;
    }
    closing_s2_write_ = ~uint64_t(0);
  }

  // Count the flushes that meet a block in S4 or a back-end redirect
  if (trace.flush.valid && trace.flush.src == ol::kSrcDecode) {
    for (const Block& block : blocks_.live()) decode_with_s4_ += s1_cycles_[block.id & 63] + 3 == now;
    decode_last_parcel_ += trace.flush.cut == 15 && !trace.flush.whole;
  }
  if (trace.flush.valid && trace.flush.src == ol::kSrcS4 && previous_.valid && previous_.redirect_fired) {
    s4_with_backend_++;
  }
  // Count replayed blocks, and the runs of them that each lock starts
  if (trace.s1_valid) {
    if (trace.s1_replay) {
      replayed_blocks_++;
      if (!last_s1_replay_) replay_runs_++;
    }
    last_s1_replay_ = trace.s1_replay;
  }

  // Keep the loop record of a block that became final
  if (trace.final_valid) {
    const ol::Pred& pred = trace.final_pred;
    LoopRecord& record = records_[trace.final_id & 63];
    record.known = true;
    record.valid = holds_loop_record(trace.final_meta, pred.slot, pred.len, pred.hist_cnt);
    record.entry = trace.final_meta.loop.idx;
    record.before = trace.final_meta.loop.iter;
    recorded_meta_[trace.final_id & 63] = trace.final_meta;
    final_at_[trace.final_id & 63] = now;
    finals_[trace.final_id & 63] = pred;
  }

  // Apply the flush
  if (trace.flush.valid) {
    if (trace.s1_valid) failure_.fail(now, "pred", "S1 fired in a flush cycle");
    note_flush_at_take(trace);
    const std::vector<Block> removed = blocks_.flush(now, trace.flush.id, trace.flush.whole, failure_);
    note_restore_at_retire(trace, removed);

    // Keep the block of an S3 override, which a lock in the next cycle names as its closing block,
    // and count a decode redirect that removes a known closing block in its S3 cycle
    if (trace.flush.src == ol::kSrcS3 && blocks_.find(trace.flush.id) != nullptr) {
      last_s3_flush_cycle_ = now;
      last_s3_flush_start_ = blocks_.find(trace.flush.id)->start;
    }
    if (trace.flush.src == ol::kSrcDecode) {
      for (const Block& block : removed) {
        if (closing_starts_.count(block.start) && s1_cycles_[block.id & 63] + 2 == now) decode_over_closing_++;
      }
    }
    for (const Block& block : removed) records_[block.id & 63] = LoopRecord();
    LoopRecord& cut = records_[trace.flush.id & 63];
    if (!trace.flush.whole && cut.known) {
      cut.valid = holds_loop_record(recorded_meta_[trace.flush.id & 63], finals_[trace.flush.id & 63].slot,
                                    trace.flush.cut, trace.flush.hist_cnt);
    }
    observe_replay_flush(trace, removed);
    fetch_.flushed(now, removed);
    switch (trace.flush.src) {
      case ol::kSrcBackend: since_.backend_flushes++; break;
      case ol::kSrcDecode: since_.decode_flushes++; break;
      case ol::kSrcS4: since_.s4_flushes++; break;
      default:
        since_.s3_flushes++;
        s3_flushes_warm_ += backend_.stats().warm_cycle > 0;
        break;
    }

    // Count a decode redirect of a block that hit the micro-BTB or BTB after the warmup, which a
    // warm program without partial-tag aliases never raises
    const ol::Meta& named_meta = recorded_meta_[trace.flush.id & 63];
    if (trace.flush.src == ol::kSrcDecode && (named_meta.btb_hit || named_meta.ubtb_hit) &&
        backend_.stats().committed >= uint64_t(knobs_["warmup"])) {
      hit_decode_warm_++;
      if (hit_decode_warm_ <= 3) {
        line("harness: cycle " + std::to_string(now) + ": decode redirect of block " +
             std::to_string(trace.flush.id) + ", which hit, to " + hex(from_port(trace.flush.next)) +
             " after the warmup");
      }
    }

    // Expect the first fetch request of a decode redirect's new path within three cycles
    if (trace.flush.src == ol::kSrcDecode) {
      Restart restart;
      restart.source = "decode redirect";
      restart.accepted = now;
      restart.deadline = now + 3;
      restart.id = uint8_t((trace.flush.id + (trace.flush.whole ? 0 : 1)) & 63);
      restart.pc_known = !trace.flush.next_from_ras;
      restart.pc = from_port(trace.flush.next);
      restart.exempt = hold_suspected_ || flush_busy_ || (previous_.valid && previous_.redirect_fired);
      restarts_.push_back(restart);
    }
  }

  // Retire the oldest block once its last instruction has committed
  if (trace.retire_valid) {
    Block retired;
    if (blocks_.retire(now, trace.retire_id, &retired, failure_)) {
      if (!backend_.retire_allowed(retired.serial)) {
        failure_.fail(now, "ftq",
                      "block " + std::to_string(trace.retire_id) + " at " + hex(retired.start) +
                          " retired before its last instruction committed");
      }
      backend_.retired(retired.serial);
    }
  }

  // Count the way misses that hold a block in S2
  way_holds_ += trace.s2_way_hold;

  // Hash the S1 cycles and the training writes with their cycles, which filtering must not change
  auto mix = [](uint64_t& hash, std::initializer_list<uint64_t> words) {
    for (uint64_t word : words) hash = (hash ^ word) * 1099511628211ull;
  };
  if (trace.s1_valid) mix(s1_hash_, {now, trace.s1_id});
  if (trace.btb_wr_valid) {
    mix(train_hash_, {now, 1, trace.btb_wr_set, trace.btb_wr_way, trace.btb_wr_entry.tag, trace.btb_wr_entry.len});
  }
  if (trace.bim_wr_valid) mix(train_hash_, {now, 2, trace.bim_wr_row, trace.bim_wr_pred, trace.bim_wr_hyst});
  for (int table = 0; table < ol::kTageTables; table++) {
    if (trace.tage_wr_valid[table]) {
      mix(train_hash_, {now, 3 + uint64_t(table), trace.tage_wr_row[table], uint64_t(trace.tage_wr_aging[table])});
    }
  }
  if (trace.sc_wr_valid) mix(train_hash_, {now, 10, trace.sc_wr_row, trace.sc_wr_data});
  for (int table = 0; table < ol::kIttTables; table++) {
    if (trace.itt_wr_valid[table]) {
      mix(train_hash_, {now, 11 + uint64_t(table), trace.itt_wr_row[table], trace.itt_wr_data[table].target});
    }
  }

  // Allocate the block of S1
  if (trace.s1_valid) {
    blocks_.allocate(now, trace.s1_id, from_port(trace.s1_pc), failure_);
    records_[trace.s1_id & 63] = LoopRecord();
    final_at_[trace.s1_id & 63] = response_at_[trace.s1_id & 63] = kNever;
    observe_replay_s1(trace);
    s1_cycles_[trace.s1_id & 63] = now;
    if (hold_suspected_ && now > hold_from_ + 1) {
      hold_suspected_ = false;
      hold_cleared_ = cycle_;
      read_context_id();
    }
  }

  // Count updates and array writes
  if (trace.upd_commit_valid || trace.upd_decode_valid) last_update_cycle_ = now;
  since_.updates += trace.upd_commit_valid + trace.upd_decode_valid;
  since_.update_drops += (trace.upd_commit_valid && trace.upd_commit_drop) +
                         (trace.upd_decode_valid && trace.upd_decode_drop);
  since_.btb_writes += trace.btb_wr_valid;

  // Count the BTB writes after the warmup, and the commit updates whose new branch is an indirect
  // jump or call
  if (backend_.stats().committed >= uint64_t(knobs_["warmup"])) {
    btb_writes_warm_ += trace.btb_wr_valid;
    const ol::Update& update = trace.upd_commit;
    if (trace.upd_commit_valid && update.new_valid && (update.new_kind == kIjmp || update.new_kind == kIcall)) {
      indirect_new_warm_++;
      if (indirect_new_warm_ <= 3) {
        line("harness: cycle " + std::to_string(now) + ": commit update of " + hex(from_port(update.start)) +
             " with the indirect branch at parcel " + std::to_string(update.new_pos) + " to " +
             hex(from_port(update.new_target)) + " as its new branch after the warmup");
      }
    }
  }

  // Count the aging writes, and keep the cycle of the last
  for (int table = 0; table < ol::kTageTables; table++) {
    if (trace.tage_wr_valid[table] && trace.tage_wr_aging[table]) {
      aging_writes_++;
      last_aging_write_ = now;
    }
  }
}

// Count a flush in the first cycle in which predecode could take the next block: the oldest live
// block that was not ready before, ready from the cycle after it became final and, unless it is
// replayed, after its response was taken. Predecode takes no block in a flush cycle, so the take,
// the capture write or replay read of the loop buffer and the view pointer all wait for the flush.
void Harness::note_flush_at_take(const ol::Trace& trace) {
  const uint64_t now = cycle_ - 1;
  const int source = trace.flush.src == ol::kSrcS3 || trace.flush.src == ol::kSrcS4 ? 0 : 1;
  take_.while_capturing += model_.capture_start() != 0;
  take_.while_locked += replaying_;
  for (const Block& block : blocks_.live()) {
    const uint8_t id = block.id & 63;
    if (final_at_[id] == kNever) return;
    const uint64_t arrived = replayed_[id] ? final_at_[id] : response_at_[id];
    if (arrived == kNever) return;
    const uint64_t ready = std::max(final_at_[id], arrived) + 1;
    if (ready < now) continue;
    if (ready > now) return;
    take_.any[source]++;
    take_.captured[source] += model_.captured(id);
    take_.replayed[source] += replayed_[id];
    return;
  }
}

// Classify a flush against the replay in progress: a back-end redirect that names a replayed
// block while the lock holds, an older redirect that removes replayed blocks (and the exit block
// that followed them), and a fence.i that removes replayed blocks. Each event keeps its lock, so
// that only events of served locks are counted.
void Harness::observe_replay_flush(const ol::Trace& trace, const std::vector<Block>& removed) {
  uint64_t removed_lock = 0;
  bool removes_exit_after_replay = false;
  for (const Block& block : removed) {
    const uint8_t id = block.id & 63;
    if (replayed_[id] && removed_lock == 0) removed_lock = lock_of_[id];
    if (removed_lock != 0 && exit_block_[id]) removes_exit_after_replay = true;
  }
  const uint8_t named = trace.flush.id & 63;
  if (trace.flush.src == ol::kSrcBackend) {
    if (replayed_[named] && replaying_) {
      replay_.mid_redirects++;
      mid_redirect_locks_.push_back(lock_of_[named]);
    }
    if (!replayed_[named] && removed_lock != 0) replay_.older_redirects++;
    if (!replayed_[named] && removes_exit_after_replay) {
      replay_.exit_rollbacks++;
      rollback_locks_.push_back(removed_lock);
    }
    exited_at_trip_ = false;
  }

  // A replayed block that decode redirects was not served from a kept capture, and one that S3 or
  // S4 overrides cannot be served
  if (trace.flush.src == ol::kSrcDecode && replayed_[named]) replay_.refused++;
  if ((trace.flush.src == ol::kSrcS3 || trace.flush.src == ol::kSrcS4) && replayed_[named]) replay_.overridden++;
  if (trace.flush.fencei && (replaying_ || removed_lock != 0)) {
    replay_.fencei++;
    fencei_locks_.push_back(replaying_ ? lock_serial_ : removed_lock);
  }

  // Leave a CSR lock ending undecided when another flush ends the lock first
  if (lock_end_.pending && cycle_ - 1 >= lock_end_.cycle) {
    replay_.unsettled_ends++;
    lock_end_.pending = false;
  }
  for (const Block& block : removed) replayed_[block.id & 63] = exit_block_[block.id & 63] = false;
  replaying_ = false;
  closing_next_ = false;
}

// Count locks, replayed blocks and exits at the trip count, where S1 leaves the replay with no
// flush in between
void Harness::observe_replay_s1(const ol::Trace& trace) {
  const uint64_t now = cycle_ - 1;
  const uint8_t id = trace.s1_id & 63;
  blocks_predicted_++;

  // Check that a CSR write ended the lock: S1 fires no replayed block of it from the second
  // cycle after the write
  if (lock_end_.pending && now >= lock_end_.cycle + uint64_t(knobs_["lock_end_slack"])) {
    if (trace.s1_replay && replaying_ && lock_serial_ == lock_end_.lock) {
      failure_.fail(now, "lpbuf",
                    "block " + std::to_string(trace.s1_id) + " at " + hex(from_port(trace.s1_pc)) +
                        " replayed at S1, but the " + (lock_end_.flush ? "FLUSH" : "CTRL") + " write of " +
                        hex(lock_end_.wdata) + " accepted in cycle " + std::to_string(lock_end_.cycle) +
                        " must end the lock");
    } else if (!trace.s1_replay) {
      if (served(lock_end_.lock)) (lock_end_.flush ? replay_.flush_ends : replay_.ctrl_ends)++;
      lock_end_.pending = false;
    }
  }

  replayed_[id] = trace.s1_replay;
  exit_block_[id] = false;
  closing_next_ = false;
  if (trace.s1_replay) {
    replay_.replayed_blocks++;
    replayed_since_reset_++;
    if (!replaying_) {
      replay_.locks++;
      if (last_s3_flush_cycle_ + 1 == now) closing_starts_.insert(last_s3_flush_start_);
      replay_.locks_after_reset++;
      lock_serial_++;
      lock_served_.push_back(false);
      replayed_in_lock_ = 0;
      lock_pc_ = from_port(trace.s1_pc);
      closing_pc_ = last_s3_flush_cycle_ + 1 == now ? last_s3_flush_start_ : 0;
      if (exited_at_trip_ && lock_pc_ != exited_lock_pc_) {
        replay_.back_to_back++;
        back_to_back_locks_.emplace_back(exited_lock_, lock_serial_);
      }
      exited_at_trip_ = false;
    }
    lock_of_[id] = lock_serial_;
    replayed_in_lock_++;
    replaying_ = true;

    // The closing block goes back to the first recorded block, and the block before it falls
    // through to the closing block (or is the closing block of a one-block loop)
    const uint64_t next = from_port(trace.s1_next);
    if (next == lock_pc_) {
      closing_pc_ = from_port(trace.s1_pc);
      closing_s1_cycle_ = now;
    }
    closing_next_ = closing_pc_ != 0 && next == closing_pc_;
  } else if (replaying_) {
    replay_.trip_exits++;
    trip_exit_locks_.push_back(lock_serial_);
    exit_block_[id] = true;
    exited_at_trip_ = true;
    exited_lock_pc_ = lock_pc_;
    exited_lock_ = lock_serial_;
    replaying_ = false;
  }
}

// Count the events whose lock was served
uint64_t Harness::served_count(const std::vector<uint64_t>& locks) const {
  uint64_t count = 0;
  for (uint64_t lock : locks) count += served(lock);
  return count;
}

// Take a CSR write that ends the lock when one is in place
void Harness::note_lock_end(const ol::CsrReq& request) {
  // Count a FLUSH write that names a structure and a CTRL write that clears one of enables 0 to 7
  // only, because FILTER and WAYPRED change no prediction
  const bool flush = request.addr == kFlush && (request.wdata & 0x3ff) != 0;
  const bool clears = request.addr == kCtrl && (ctrl_now_ & ~request.wdata & 0xff) != 0;
  if (request.addr == kCtrl) ctrl_now_ = request.wdata & 0x3ff;
  if (clears && closing_s1_cycle_ + 1 == cycle_) closing_s2_write_ = cycle_;
  if (!(flush || clears) || !replaying_ || lock_end_.pending) return;
  lock_end_.pending = true;
  lock_end_.flush = flush;
  lock_end_.wdata = request.wdata;
  lock_end_.cycle = cycle_;
  lock_end_.lock = lock_serial_;
}

// While a served lock replays, write FLUSH for another structure (lpbuf_csr_end 1), clear a CTRL
// bit (2), do both in turn (3) or do both for the loop predictor (4), and set the bit again 64
// cycles later. Mode 5 holds decode so that replayed blocks wait in the FTQ, and flushes the loop
// buffer 24 cycles into the hold. Mode 6 clears CTRL.LOOP for three cycles after 1 to 12 replayed
// blocks of a lock. Mode 7 does the same in the S2 cycle of a replayed closing block.
void Harness::maybe_end_lock() {
  if (knobs_["lpbuf_csr_end"] <= 0 || !csr_.idle() || flush_busy_) return;
  if (lpbuf_flush_at_ != 0) {
    if (cycle_ < lpbuf_flush_at_) return;
    CsrDriver::Op flush;
    flush.write = true;
    flush.addr = kFlush;
    flush.wdata = 0x080;
    flush.done = [this](uint64_t cycle, uint64_t, bool err) {
      if (err) failure_.fail(cycle, "ctl", "FLUSH write of the loop buffer returned err");
    };
    csr_.push(flush);
    lpbuf_flush_at_ = 0;
    return;
  }
  if (ctrl_restore_at_ != 0) {
    if (cycle_ < ctrl_restore_at_) return;
    CsrDriver::Op restore;
    restore.write = true;
    restore.addr = kCtrl;
    restore.wdata = uint64_t(knobs_["ctrl"]);
    csr_.push(restore);
    ctrl_restore_at_ = 0;
    return;
  }
  const int64_t mode = knobs_["lpbuf_csr_end"];

  // Clear one CTRL bit, CTRL.LOOP unless the test names another, for three cycles so that the
  // write is taken in the S2 cycle of a replayed closing block. The trace runs a cycle behind, so
  // the write is queued in the cycle in which the closing block is due at S1: the block before it
  // has fired, and the FTQ has a free entry at the start of the cycle.
  if (mode == 7) {
    if (lock_end_.pending || !replaying_ || replayed_in_lock_ < lock_end_after_) return;
    if (!closing_next_ || blocks_.size() >= size_t(ol::kFtqEntries)) return;
    closing_next_ = false;
    lock_end_after_ = uint64_t(rng_.range(1, 12));
    CsrDriver::Op clear;
    clear.write = true;
    clear.addr = kCtrl;
    clear.wdata = uint64_t(knobs_["ctrl"]) & ~(uint64_t(1) << knobs_["lpbuf_end_bit"]);
    clear.done = [this](uint64_t cycle, uint64_t, bool err) {
      if (err) failure_.fail(cycle, "ctl", "CTRL write at a replayed closing block returned err");
    };
    csr_.push(clear);
    ctrl_restore_at_ = cycle_ + 3;
    return;
  }
  const uint64_t replays_before_end = mode == 6 ? lock_end_after_ : 8;
  if (lock_end_.pending || !replaying_ || !served(lock_serial_) || replayed_in_lock_ < replays_before_end) return;
  if (cycle_ < dec_hold_until_ + 64) return;

  // Clear CTRL.LOOP for three cycles at a random point of a replay, so that the replayed blocks
  // already past S1 reach S3 with the bit clear
  if (mode == 6) {
    lock_end_after_ = uint64_t(rng_.range(1, 12));
    CsrDriver::Op clear;
    clear.write = true;
    clear.addr = kCtrl;
    clear.wdata = uint64_t(knobs_["ctrl"]) & ~uint64_t(0x10);
    csr_.push(clear);
    ctrl_restore_at_ = cycle_ + 3;
    return;
  }
  if (mode == 5) {
    dec_hold_until_ = cycle_ + 80;
    lpbuf_flush_at_ = cycle_ + 24;
    return;
  }

  // Leave out the loop-buffer and loop-predictor bits, so that only other structures end the lock
  static const uint64_t flush_masks[] = {0x008, 0x040, 0x001, 0x020, 0x004, 0x002};
  static const int ctrl_bits[] = {3, 6, 8, 9, 5, 0};
  const uint64_t turn = mode >= 3 ? lock_end_events_++ : 2 * lock_end_events_++ + (mode == 2);
  CsrDriver::Op op;
  op.write = true;
  if (turn % 2 == 0) {
    op.addr = kFlush;
    op.wdata = mode == 4 ? 0x010 : flush_masks[(turn / 2) % 6];
  } else {
    op.addr = kCtrl;
    op.wdata = uint64_t(knobs_["ctrl"]) & ~(uint64_t(1) << (mode == 4 ? 4 : ctrl_bits[(turn / 2) % 6]));
    ctrl_restore_at_ = cycle_ + 64;
  }
  op.done = [this](uint64_t cycle, uint64_t, bool err) {
    if (err) failure_.fail(cycle, "ctl", "CSR write to end the lock returned err");
  };
  csr_.push(op);
}

// Flush the loop predictor when every entry is valid, so that the clear changes all of them, or
// every loop_flush_every cycles while four blocks in flight hold loop records, so that the clear
// often meets the retire of a block that trains its entry
void Harness::maybe_loop_flush() {
  const auto push_loop_flush = [this] {
    CsrDriver::Op op;
    op.write = true;
    op.addr = kFlush;
    op.wdata = 0x010;
    op.done = [this](uint64_t cycle, uint64_t, bool err) {
      if (err) failure_.fail(cycle, "ctl", "FLUSH write of the loop predictor returned err");
    };
    csr_.push(op);
  };

  const uint64_t every = uint64_t(knobs_["loop_flush_every"]);
  int recorded = 0;
  for (const Block& block : blocks_.live()) recorded += records_[block.id & 63].valid;
  if (every > 0 && csr_.idle() && !flush_busy_ && cycle_ >= loop_flush_after_ && recorded >= 4) {
    push_loop_flush();
    loop_flush_after_ = cycle_ + every;
    return;
  }
  if (loop_full_flushes_ >= uint64_t(knobs_["loop_flush_full"]) || !csr_.idle() || flush_busy_) return;
  if (cycle_ < loop_flush_after_ || model_.loop_valid_entries() < ol::kLoopEntries) return;
  push_loop_flush();
  loop_full_flushes_++;
  loop_flush_after_ = cycle_ + 2000;
  line("harness: cycle " + std::to_string(cycle_) + ": FLUSH of the loop predictor with every entry valid");
}

// Count the cycles in which the model changed every loop entry
void Harness::observe_loop_changes() {
  const uint64_t changes = model_.loop_entry_changes();
  if (changes - loop_changes_seen_ == uint64_t(ol::kLoopEntries)) {
    loop_full_changes_++;
    if (loop_full_changes_ <= 5) {
      line("harness: cycle " + std::to_string(previous_.cycle) + ": every loop entry changes");
    }
  }
  loop_changes_seen_ = changes;
}

// Clear CTRL.UBTB in the S3 cycle of the block that completes a loop-buffer capture, and set it
// again 16 cycles later. The model has armed the capture, and S1 fired the block with the armed
// start in the cycle the trace reports, so a write offered in the next cycle meets its S3. A
// one-block loop locks a cycle too early for this, so the loop needs two blocks or more.
void Harness::maybe_ctrl_at_lock(const ol::Trace& trace) {
  if (knobs_["ctrl_at_lock"] <= 0 || !csr_.idle() || flush_busy_) return;
  if (ctrl_lock_restore_at_ != 0) {
    if (cycle_ < ctrl_lock_restore_at_) return;
    CsrDriver::Op restore;
    restore.write = true;
    restore.addr = kCtrl;
    restore.wdata = uint64_t(knobs_["ctrl"]);
    csr_.push(restore);
    ctrl_lock_restore_at_ = 0;
    return;
  }
  const uint64_t armed = model_.capture_start();
  if (armed == 0 || !trace.s1_valid || trace.s1_replay || trace.s1_pc != armed || cycle_ < ctrl_lock_after_) return;

  CsrDriver::Op clear;
  clear.write = true;
  clear.addr = kCtrl;
  clear.wdata = uint64_t(knobs_["ctrl"]) & ~uint64_t(1);
  clear.done = [this](uint64_t cycle, uint64_t, bool err) {
    if (err) failure_.fail(cycle, "ctl", "CTRL write in a lock cycle returned err");
    const uint64_t accepted = csr_.request_cycle();
    if (model_.last_lock_cycle() == accepted) {
      ctrl_at_lock_++;
      if (ctrl_at_lock_ <= 3) {
        line("harness: cycle " + std::to_string(accepted) + ": CTRL write accepted in the S3 cycle of a lock");
      }
    }
  };
  csr_.push(clear);
  ctrl_at_lock_writes_++;
  ctrl_lock_restore_at_ = cycle_ + 16;
  ctrl_lock_after_ = cycle_ + 400;
}

// Write COUNT_CLEAR count_clears times, 256 cycles after the last clear plus an offset from -3 to 4
// that moves on by one each time, so that the clears meet the carry of CYCLES from its 8-bit low
// part to its high part. Read CYCLES and COMMIT_INSNS right after each clear.
void Harness::maybe_count_clear() {
  if (knobs_["count_clears"] <= 0 || count_clears_ >= uint64_t(knobs_["count_clears"]) || flush_busy_) return;
  const uint64_t offset = 3 + count_clears_ % 8;
  if (next_clear_at_ == 0) next_clear_at_ = since_.release_cycle + 8 * 256 + offset - 6;
  if (cycle_ + 1 > next_clear_at_) next_clear_at_ += 256;
  if (cycle_ + 1 != next_clear_at_ || !csr_.idle()) return;
  CsrDriver::Op clear;
  clear.write = true;
  clear.addr = kCountClear;
  clear.wdata = 1;
  clear.done = [this](uint64_t cycle, uint64_t, bool err) {
    if (err) failure_.fail(cycle, "ctl", "COUNT_CLEAR write returned err");
  };
  csr_.push(clear);

  // A carry kept through the clear would add 256 to the high part
  CsrDriver::Op cycles;
  cycles.addr = kCycles;
  cycles.done = [this](uint64_t cycle, uint64_t rdata, bool err) {
    const uint64_t since = csr_.request_cycle() - clear_accepted_;
    if (count_clears_ <= 8) {
      line("harness: COUNT_CLEAR accepted in cycle " + std::to_string(clear_accepted_) + ", " +
           std::to_string(clear_interval_) + " cycles after the clear before it, CYCLES reads " +
           std::to_string(rdata) + " " + std::to_string(since) + " cycles later");
    }
    if (err || rdata + 2 < since || rdata > since + 1) {
      failure_.fail(cycle, "ctl", "CYCLES reads " + std::to_string(rdata) + " " + std::to_string(since) +
                                      " cycles after a COUNT_CLEAR write");
    }
  };
  csr_.push(cycles);
  CsrDriver::Op commits;
  commits.addr = kCommitInsns;
  commits.done = [this](uint64_t cycle, uint64_t rdata, bool err) {
    const uint64_t since = backend_.stats().committed - committed_at_clear_;
    if (err || rdata > since + 4) {
      failure_.fail(cycle, "ctl", "COMMIT_INSNS reads " + std::to_string(rdata) + " after a COUNT_CLEAR write, " +
                                      std::to_string(since) + " instructions committed since");
    }
  };
  csr_.push(commits);
}

// Clear CTRL.LOOP for loop_off_for cycles every loop_off_every cycles, keeping the other bits of
// the test's CTRL value
void Harness::maybe_toggle_loop() {
  if (knobs_["loop_off_every"] <= 0 || !csr_.idle() || flush_busy_) return;
  if (next_loop_toggle_ == 0) next_loop_toggle_ = cycle_ + uint64_t(knobs_["loop_off_every"]);
  if (cycle_ < next_loop_toggle_) return;
  loop_off_ = !loop_off_;
  next_loop_toggle_ = cycle_ + uint64_t(knobs_[loop_off_ ? "loop_off_for" : "loop_off_every"]);
  CsrDriver::Op op;
  op.write = true;
  op.addr = kCtrl;
  op.wdata = uint64_t(knobs_["ctrl"]) & ~(loop_off_ ? uint64_t(0x10) : uint64_t(0));
  op.done = [this](uint64_t cycle, uint64_t, bool err) {
    if (err) failure_.fail(cycle, "ctl", "CTRL write of the loop enable returned err");
  };
  csr_.push(op);
}

// CTRL.LOOP as the CTRL writes accepted at least three cycles before the cycle leave it, and
// unsettled when a write was accepted from two cycles before to one cycle after it
bool Harness::loop_enabled_at(uint64_t cycle, bool* settled) const {
  uint64_t ctrl = 0x3ff;
  *settled = true;
  for (const auto& write : ctrl_writes_) {
    if (write.first + 2 >= cycle && write.first <= cycle + 1) *settled = false;
    if (write.first + 2 < cycle) ctrl = write.second;
  }
  return (ctrl >> 4 & 1) != 0;
}

// Note a flush that removes every younger record of a loop entry, or cuts the named block before
// its record, in the cycle in which the entry's older record retires. The count that the flush
// restores is then the one that the trace shows in the next cycle.
void Harness::note_restore_at_retire(const ol::Trace& trace, const std::vector<Block>& removed) {
  if (!trace.retire_valid) return;
  const uint8_t retired = trace.retire_id & 63;
  const LoopRecord older = records_[retired];
  if (!older.valid) return;

  // Find the oldest record of the entry that the flush drops from the named block or removes
  const uint8_t named = trace.flush.id & 63;
  int lost = -1;
  if (!trace.flush.whole && named != retired) {
    const LoopRecord& record = records_[named];
    if (!record.known) return;
    if (record.valid && record.entry == older.entry) {
      if (holds_loop_record(recorded_meta_[named], finals_[named].slot, trace.flush.cut,
                            trace.flush.hist_cnt)) {
        return;
      }
      lost = named;
    }
  }
  for (const Block& block : removed) {
    if (lost >= 0) break;
    const LoopRecord& record = records_[block.id & 63];
    if (!record.known) return;
    if (record.valid && record.entry == older.entry) lost = block.id & 63;
  }
  if (lost < 0) return;

  // Leave out a flush after which another record of the entry survives
  for (const Block& block : blocks_.live()) {
    const uint8_t id = block.id & 63;
    if (id == retired || id == named) continue;
    if (!records_[id].known) return;
    if (records_[id].valid && records_[id].entry == older.entry) return;
  }

  bool settled = false;
  const bool loop_on = loop_enabled_at(cycle_ - 1, &settled);
  if (!settled) return;
  restore_.pending = true;
  restore_.cycle = cycle_ - 1;
  restore_.loop_on = loop_on;
  restore_.entry = older.entry;
  restore_.retired_id = retired;
  restore_.removed_id = uint8_t(lost);
  restore_.removed_before = records_[lost].before;
  restores_at_retire_[loop_on]++;
}

// Print the count restored in the cycle before, as the trace shows it at the start of this cycle
void Harness::report_restore_at_retire(const ol::Trace& trace) {
  if (!restore_.pending) return;
  restore_.pending = false;
  const uint16_t seen = trace.loop_spec[restore_.entry & 31];
  const bool to_retired = seen == restore_.removed_before;
  restores_to_retired_count_[restore_.loop_on] += to_retired;
  const bool wanted = knobs_["min_restores_at_retire_set"] > 0 || knobs_["min_restores_at_retire_clear"] > 0;
  if (restores_at_retire_[restore_.loop_on] > 3 || !(wanted || knobs_["verbose"] > 0)) return;
  line("harness: cycle " + std::to_string(restore_.cycle) + ": flush drops the record of loop entry " +
       std::to_string(restore_.entry) + " in block " + std::to_string(restore_.removed_id) + " as block " +
       std::to_string(restore_.retired_id) + " retires with the older record, CTRL.LOOP " +
       (restore_.loop_on ? "set" : "clear") + ": count after the retiring block " +
       std::to_string(restore_.removed_before) + ", speculative count in the next cycle " + std::to_string(seen));
}

// Check that a prefetch hint taken last cycle named a block in flight that was not hinted before
void Harness::check_hint(const ol::Trace& trace) {
  if (!previous_.valid || !previous_.hint_fired) return;
  const uint64_t pc = previous_.hint_pc;
  bool live = trace.s1_valid && from_port(trace.s1_pc) == pc;
  bool fresh = live;
  for (const Block& block : blocks_.live()) {
    if (block.start != pc) continue;
    live = true;
    if (hinted_.count(block.serial) == 0 && !fresh) {
      hinted_.insert(block.serial);
      fresh = true;
    }
  }
  if (!live) {
    failure_.fail(previous_.cycle, "ftq", "prefetch hint for " + hex(pc) + ", which starts no block in flight");
  } else if (!fresh) {
    failure_.fail(previous_.cycle, "ftq", "prefetch hint for " + hex(pc) + " repeats a hinted block");
  }
}

// Step the reference model with the trace of the previous cycle and the transfers that take
// effect in it: the back-end ports of two cycles ago and the CSR port of the previous cycle
void Harness::step_model(const ol::Trace& trace) {
  if (knobs_["model"] <= 0 || !model_.available() || !previous_.valid) return;
  ol::Inputs inputs;
  if (earlier_.valid) {
    inputs.redirect_fire = earlier_.redirect_fired;
    inputs.redirect = earlier_.redirect;
    for (int i = 0; i < 2; i++) {
      inputs.resolve_fire[i] = earlier_.resolve_fired[i];
      inputs.resolve[i] = earlier_.resolve[i];
    }
    for (int i = 0; i < 4; i++) {
      inputs.commit_fire[i] = earlier_.commit_fired[i];
      inputs.commit[i] = earlier_.commit[i];
    }
  }
  inputs.csr_fire = previous_.csr_fired;
  inputs.csr = previous_.csr;
  model_steps_++;
  if (!model_.step(previous_.cycle, inputs, trace)) {
    failure_.fail(previous_.cycle, "reference model", model_.error());
  }
}

// Track the context, and suspect a held S1 when a switch may have to reclaim a context ID
void Harness::note_context(const ol::Redirect& redirect) {
  const uint32_t context = (uint32_t(redirect.ctx.priv) << 16) | (redirect.ctx.priv == 3 ? 0u : redirect.ctx.asid);
  if (context != context_ && contexts_.size() >= 16) {
    hold_suspected_ = true;
    hold_from_ = cycle_;
  }
  contexts_.insert(context);
  context_ = context;
  last_redirect_ = cycle_;
  contexts_check_.switch_to(cycle_ + 1, context);
  read_context_id();
}

// Read STATUS for the current context ID, and learn it when no redirect or hold surrounds the read
void Harness::read_context_id() {
  if (!context_checked()) return;
  CsrDriver::Op status;
  status.addr = kStatus;
  status.done = [this](uint64_t cycle, uint64_t rdata, bool err) {
    const uint64_t accepted = csr_.request_cycle();
    if (err) failure_.fail(cycle, "ctl", "STATUS read returned err");
    if (err) return;

    // Read again when the read may have seen the previous context
    if (hold_suspected_ || accepted < hold_cleared_ || accepted <= last_redirect_ + 2) {
      if (phase_ == Phase::kRun) read_context_id();
      return;
    }
    contexts_check_.learn(cycle, context_, uint8_t((rdata >> 4) & 15), failure_);
  };
  csr_.push(status);
}

// Check that the first fetch request of a redirect's new path leaves within three cycles. The
// bound does not apply while the FTQ is full, while prediction is held, or while the request port
// still owes an older block its request.
void Harness::check_restarts(const DutOutputs& out) {
  for (auto it = restarts_.begin(); it != restarts_.end();) {
    Restart& restart = *it;
    if (phase_ != Phase::kRun) {
      it = restarts_.erase(it);
      continue;
    }
    const uint64_t age = cycle_ - restart.accepted;
    if (flush_busy_ || hold_suspected_) restart.exempt = true;

    // Allow for a starvation hold of S1 while a training update waits for its port
    if (knobs_["model"] > 0 && model_.training_waits(cycle_, kStarvationWait)) restart.exempt = true;
    if (age + 1 == restart.deadline - restart.accepted && blocks_.size() >= 32) restart.exempt = true;
    if (out.fetch_req_valid && !out.fetch_kill) {
      const bool wanted = out.fetch_req_id == restart.id &&
                          (!restart.pc_known || from_port(out.fetch_req_pc) == restart.pc);
      if (wanted) {
        restarts_checked_++;
        it = restarts_.erase(it);
        continue;
      }
      if (age >= 2) restart.exempt = true;
    }
    if (cycle_ >= restart.deadline) {
      if (!restart.exempt && knobs_["restart_check"] > 0) {
        failure_.fail(cycle_, "ftq",
                      std::string("no fetch request for block ") + std::to_string(restart.id) +
                          (restart.pc_known ? " at " + hex(restart.pc) : std::string()) + " within " +
                          std::to_string(restart.deadline - restart.accepted) + " cycles of the " +
                          restart.source + " in cycle " + std::to_string(restart.accepted));
      }
      it = restarts_.erase(it);
      continue;
    }
    ++it;
  }
}

bool Harness::run() {
  const uint64_t path_length = program_.path().size();
  uint64_t max_cycles = uint64_t(knobs_["max_cycles"]);
  if (max_cycles == 0) max_cycles = 60 * path_length + 400000;
  if (knobs_["reset_at"] > 0) mid_reset_at_ = uint64_t(knobs_["reset_at"]);
  if (knobs_["reset_random"] > 0) mid_reset_at_ = uint64_t(rng_.range(1500, 1500 + int64_t(path_length) / 3));
  first_access_pending_ = knobs_["first_access"] > 0;
  if (!model_.available() && knobs_["model"] > 0) {
    line("harness: the reference model is not built, so its checks cannot run");
  }

  // Settle with reset released, so that asserting it is an edge the asynchronous reset sees
  DutInputs power_on;
  power_on.rst_n = true;
  power_on.reset_pc = to_port(program_.entry());
  dut_->evaluate(power_on);
  start_reset(0);
  resets_ = 0;
  while (phase_ != Phase::kDone && !failure_.failed) {
    DutInputs in;
    in.reset_pc = to_port(program_.entry());
    in.rst_n = phase_ != Phase::kReset;
    BackendDrive drive;

    // Decide the inputs of this cycle
    if (phase_ != Phase::kReset) {
      fetch_.drive(cycle_, phase_ != Phase::kDrain, in);
      drive = backend_.drive(cycle_);
      if (cycle_ < dec_hold_until_) drive.dec_ready = false;
      in.dec_ready = drive.dec_ready;
      in.redir_valid = drive.redir_valid;
      in.redir = drive.redir;
      for (int i = 0; i < 2; i++) {
        in.resolve_valid[i] = drive.resolve_valid[i];
        in.resolve[i] = drive.resolve[i];
      }
      for (int i = 0; i < 4; i++) {
        in.commit_valid[i] = i < drive.commit_lanes;
        in.commit[i] = drive.commit[i];
      }
      if (phase_ == Phase::kSweep && first_access_pending_ && csr_.idle()) {
        // Offer a transfer on every port that can legally take one during the sweep
        CsrDriver::Op status;
        status.addr = kStatus;
        status.done = [this](uint64_t cycle, uint64_t rdata, bool err) {
          if (err || (rdata & 1)) {
            failure_.fail(cycle, "ctl", "STATUS read in the first cycle after the sweep returned "
                                        "err or BUSY set");
          }
        };
        csr_.push(status);
      }
      if (phase_ == Phase::kSweep && first_access_pending_) {
        in.dec_ready = true;
        in.fetch_req_ready = true;
        in.prefetch_ready = true;
      }
      csr_.drive(in);
    }

    const DutOutputs& out = dut_->evaluate(in);
    if (dut_->assertion_failed()) {
      failure_.fail(cycle_, "rtl assertion", "an assertion in the design failed, its message is in the log above");
      break;
    }

    if (uint64_t(knobs_["debug_from"]) <= cycle_ && cycle_ <= uint64_t(knobs_["debug_to"])) {
      debug_cycle(in, out);
    }

    // Check the reset and the sweep
    if (phase_ == Phase::kReset) {
      check_quiet(out, true);
    } else if (phase_ == Phase::kSweep) {
      const bool any_ready = out.redir_ready || out.resolve_ready || out.commit_ready || out.csr_req_ready;
      if (!any_ready) {
        check_quiet(out, false);
      } else {
        sweep_cycles_ = cycle_ - phase_cycle_;
        if (!(out.redir_ready && out.resolve_ready && out.commit_ready && out.csr_req_ready)) {
          failure_.fail(cycle_, "ctl", "the ready outputs did not rise together after the sweep");
        }
        if (sweep_cycles_ < 256 || sweep_cycles_ > 258) {
          failure_.fail(cycle_, "ctl",
                        "ports opened " + std::to_string(sweep_cycles_) +
                            " cycles after reset, expected a sweep of 256 cycles");
        }
        if (first_access_pending_ && !(in.csr_req_valid && out.csr_req_ready)) {
          failure_.fail(cycle_, "ctl", "CSR request not accepted in the first cycle after the sweep");
        }
        if (first_access_pending_ && in.dec_ready && (out.dec_valid[0])) {
          failure_.fail(cycle_, "lpbuf", "decode lane valid in the first cycle after the sweep");
        }
        if (first_access_pending_) {
          line("harness: the first cycle after the sweep accepted a CSR access with every ready high (" +
               std::to_string(sweep_cycles_) + " cycles after reset)");
        }
        first_access_pending_ = false;
        phase_ = Phase::kRun;
        run_start_ = cycle_;
        since_.release_cycle = phase_cycle_;
        backend_.open();
        read_context_id();
      }
    } else {
      // Ports stay open once the sweep ended, outside a flush command
      if (!out.redir_ready || !out.resolve_ready || !out.commit_ready) {
        failure_.fail(cycle_, "ctl", "redirect, resolution or commit ready low after the sweep");
      }
    }

    // Check the first fetch request after the sweep
    if (phase_ == Phase::kRun && !first_fetch_seen_ && out.fetch_req_valid) {
      first_fetch_seen_ = true;
      if (cycle_ - run_start_ > 4) {
        failure_.fail(cycle_, "ftq",
                      "first fetch request " + std::to_string(cycle_ - run_start_) +
                          " cycles after the sweep, allowed 4");
      }
      if (from_port(out.fetch_req_pc) != program_.entry()) {
        failure_.fail(cycle_, "ftq", "first fetch request is not for the reset pc");
      }
    }
    if (phase_ == Phase::kRun && !first_fetch_seen_ && cycle_ - run_start_ > 4) {
      failure_.fail(cycle_, "ftq", "no fetch request within 4 cycles after the sweep");
    }

    if (phase_ != Phase::kReset) {
      // Take the trace of the previous cycle before the transfers of this one
      observe_trace(out.trace);
      fetch_.end_cycle(cycle_ - 1);

      // A replayed block is served by the loop buffer and never fetched
      if (out.fetch_req_valid && !out.fetch_kill && replayed_[out.fetch_req_id & 63] &&
          blocks_.find(out.fetch_req_id) != nullptr) {
        failure_.fail(cycle_, "ftq", "fetch request for block " + std::to_string(out.fetch_req_id) +
                                         ", which the loop buffer replays");
      }
      step_model(out.trace);
      observe_loop_changes();
      check_restarts(out);

      // Take the transfers of this cycle
      const bool redirect_fired = in.redir_valid && out.redir_ready;
      if (in.redir_valid && !out.redir_ready) {
        failure_.fail(cycle_, "ctl", "redirect offered while redir_ready_o is low");
      }

      // Look up the blocks of the delivered lanes, as they stand at the start of this cycle
      DecodeLane lanes[4];
      uint64_t lane_blocks[4] = {0, 0, 0, 0};
      int lane_count = 0;
      uint64_t replayed_lanes = 0;
      uint64_t replayed_lock = 0;
      if (in.dec_ready) {
        for (int i = 0; i < 4; i++) {
          if (!out.dec_valid[i]) {
            for (int j = i + 1; j < 4; j++) {
              if (out.dec_valid[j]) failure_.fail(cycle_, "lpbuf", "decode lanes not contiguous");
            }
            break;
          }
          const DecodeLane& lane = out.dec[i];
          const Block* block = blocks_.find(lane.id);
          if (block == nullptr) {
            failure_.fail(cycle_, "lpbuf", "decode lane names block " + std::to_string(lane.id) + ", which is not live");
            break;
          }
          if (block->start + 2 * lane.off != from_port(lane.pc)) {
            failure_.fail(cycle_, "lpbuf",
                          "decode lane pc " + hex(from_port(lane.pc)) + " is not block " +
                              std::to_string(lane.id) + " start " + hex(block->start) +
                              " plus offset " + std::to_string(lane.off));
            break;
          }
          if (lane.fault) check_fault(lane, *block);
          lanes[lane_count] = lane;
          lane_blocks[lane_count] = block->serial;
          lane_count++;

          // Count loop-buffer deliveries and hash the delivered stream, wrong paths included
          if (replayed_[lane.id & 63]) {
            since_.lpbuf_insns++;
            replay_.delivered++;
            lock_served_[lock_of_[lane.id & 63]] = true;
            replayed_lanes++;
            replayed_lock = lock_of_[lane.id & 63];
          }
          uint64_t lane_hash = 1469598103934665603ull;
          for (uint64_t word : {lane.pc, uint64_t(lane.insn), lane.pred_target, uint64_t(lane.pred_taken)}) {
            stream_hash_ = (stream_hash_ ^ word) * 1099511628211ull;
            lane_hash = (lane_hash ^ word) * 1099511628211ull;
          }
          lane_hash_[lane.id & 63][lane.off & 15] = lane_hash;
        }
      }

      // Time the delivery of each served lock from its first to its last replayed instruction
      if (replayed_lanes > 0) {
        replay_.locked_cycles += replayed_lock == window_lock_ ? cycle_ - window_last_ : 1;
        replay_.locked_insns += replayed_lanes;
        window_lock_ = replayed_lock;
        window_last_ = cycle_;
      }

      // Check that a redirect names a live block, and expect its new path within three cycles
      if (redirect_fired) {
        if (blocks_.find(in.redir.id) == nullptr) {
          failure_.fail(cycle_, "backend model", "redirect names block " + std::to_string(in.redir.id) + ", which is not live");
        }
        for (Restart& older : restarts_) older.exempt = true;

        // Count a cut before a 32-bit instruction at parcel 15 of a replayed block
        if (in.redir.cut_before && !in.redir.rvc && in.redir.off == 15 && replayed_[in.redir.id & 63]) {
          straddle_cuts_in_replay_++;
        }

        // Count a taken branch that cuts its block before a predicted conditional slot
        const ol::Pred& final_pred = finals_[in.redir.id & 63];
        for (int s = 0; s < 2; s++) {
          const ol::SlotInfo& slot = final_pred.slot[s];
          if (in.redir.taken && !in.redir.cut_before && slot.valid && slot.kind == ol::kBrCond &&
              slot.pos > in.redir.off) {
            cuts_before_cond_++;
            break;
          }
        }
        note_context(in.redir);
        Restart restart;
        restart.source = "back-end redirect";
        restart.accepted = cycle_;
        restart.deadline = cycle_ + 3;
        restart.id = uint8_t((in.redir.id + (in.redir.cut_before && in.redir.off == 0 ? 0 : 1)) & 63);
        restart.pc_known = true;
        restart.pc = from_port(in.redir.target);
        restart.exempt = hold_suspected_ || flush_busy_;
        restarts_.push_back(restart);
      }

      fetch_.observe(cycle_, in, out, blocks_);
      uint64_t response_serial = 0;
      if (fetch_.response_taken(cycle_, &response_serial)) {
        for (const Block& block : blocks_.live()) {
          if (block.serial == response_serial) response_at_[block.id & 63] = cycle_;
        }
      }
      if (redirect_fired && in.redir.cause == ol::kCauseBranch) since_.branch_redirects[in.redir.kind & 7]++;
      backend_.observe(cycle_, drive, lanes, lane_count, lane_blocks);
      const bool csr_fired = csr_.observe(cycle_, in, out);
      if (csr_fired && in.csr_req.write) note_lock_end(in.csr_req);
      if (csr_fired && in.csr_req.write && in.csr_req.addr == kCtrl) ctrl_writes_.emplace_back(cycle_, in.csr_req.wdata);
      if (csr_fired && in.csr_req.write && in.csr_req.addr == kCountClear && (in.csr_req.wdata & 1)) {
        count_clears_++;
        clear_interval_ = cycle_ - (clear_accepted_ > 0 ? clear_accepted_ : since_.release_cycle);
        next_clear_at_ = cycle_ + 256 + 3 + count_clears_ % 8 - 6;
        clear_accepted_ = cycle_;
        committed_at_clear_ = backend_.stats().committed;
        clear_base_low_ = history_.count(cycle_ - 1) ? history_[cycle_ - 1] : expected_counters();
        clear_base_pending_ = true;
      }

      // Measure the busy time of a flush command
      if (csr_fired && in.csr_req.write && in.csr_req.addr == kFlush) {
        // Count the replayed blocks that wait in the FTQ for a loop-buffer flush
        if (in.csr_req.wdata & 0x080) {
          uint64_t waiting = 0;
          for (const Block& block : blocks_.live()) waiting += replayed_[block.id & 63];
          most_waiting_ = std::max(most_waiting_, waiting);
          waiting_flushes_ += waiting >= 8;
        }
        if ((in.csr_req.wdata & 0x4) && aging_writes_ > 0 && cycle_ <= last_aging_write_ + 16) {
          flushes_in_aging_++;
          line("harness: cycle " + std::to_string(cycle_) + ": FLUSH of the tagged tables " +
               std::to_string(cycle_ - last_aging_write_) + " cycles after an aging write, " +
               std::to_string(aging_writes_) + " aging writes so far");
        }
        flush_busy_ = true;
        flush_busy_from_ = cycle_;
        flush_needs_sweep_ = (in.csr_req.wdata & 0x2e) != 0;
        since_.csr_flushes++;
      } else if (flush_busy_ && out.csr_req_ready) {
        const uint64_t busy = cycle_ - flush_busy_from_;
        flush_busy_ = false;
        if (flush_needs_sweep_ && busy < 256) {
          failure_.fail(cycle_, "ctl", "CSR port reopened " + std::to_string(busy) + " cycles after an array flush, the sweep takes 256");
        }
        if (busy < flush_busy_cycles_min_) flush_busy_cycles_min_ = busy;
        if (knobs_["verbose"] > 0) line("harness: flush command busy for " + std::to_string(busy) + " cycles");
      }

      // Keep the transfers until the trace reports their effect
      Transfers now;
      now.valid = true;
      now.cycle = cycle_;
      now.redirect_fired = redirect_fired;
      now.redirect = in.redir;
      for (int i = 0; i < 2; i++) {
        now.resolve_fired[i] = in.resolve_valid[i] && out.resolve_ready;
        now.resolve[i] = in.resolve[i];
      }
      for (int i = 0; i < 4; i++) {
        now.commit_fired[i] = in.commit_valid[i] && out.commit_ready;

        // Hash the committed instructions with the prediction they were delivered with
        if (now.commit_fired[i]) {
          committed_hash_ = (committed_hash_ ^ lane_hash_[in.commit[i].id & 63][in.commit[i].off & 15]) * 1099511628211ull;
        }
        now.commit[i] = in.commit[i];
      }
      now.csr_fired = in.csr_req_valid && out.csr_req_ready;
      now.csr = in.csr_req;
      now.hint_fired = out.prefetch_valid && in.prefetch_ready;
      now.hint_pc = from_port(out.prefetch_pc);
      earlier_ = previous_;
      previous_ = now;
    }
    if (failure_.failed) break;

    // Write CTRL at the start of a run when a test asks for other enables
    if (phase_ == Phase::kRun && !ctrl_written_) {
      ctrl_written_ = true;
      if (knobs_["ctrl"] != 0x3ff || knobs_["ctrl_always"] > 0) {
        CsrDriver::Op op;
        op.write = true;
        op.addr = kCtrl;
        op.wdata = uint64_t(knobs_["ctrl"]);
        csr_.push(op);
        queue_disabled_reads(uint64_t(knobs_["ctrl"]));
      }
    }
    if (phase_ == Phase::kRun) maybe_flush_command(out);
    if (phase_ == Phase::kRun) maybe_end_lock();
    if (phase_ == Phase::kRun) maybe_toggle_loop();
    if (phase_ == Phase::kRun) maybe_count_clear();
    if (phase_ == Phase::kRun) maybe_loop_flush();
    if (phase_ == Phase::kRun) maybe_ctrl_at_lock(out.trace);

    // Reset once while the loop buffer replays, after enough replayed blocks
    if (phase_ == Phase::kRun && knobs_["reset_in_replay"] > 0 && resets_ == 0 && mid_reset_at_ == 0 &&
        replaying_ && served(lock_serial_) && replayed_since_reset_ >= uint64_t(knobs_["reset_in_replay"])) {
      line("harness: resetting while the loop buffer replays, after " + std::to_string(replayed_since_reset_) +
           " replayed blocks");
      mid_reset_at_ = cycle_ + 1;
    }

    // Keep the counts of recent cycles for the counter reads at the end
    if (phase_ == Phase::kRun || phase_ == Phase::kDrain) {
      history_[cycle_] = expected_counters();
      if (clear_base_pending_ && cycle_ == clear_accepted_ + 1) {
        clear_base_high_ = history_[cycle_];
        clear_base_pending_ = false;
      }
      if (phase_ == Phase::kRun) history_.erase(cycle_ - 4);
    }

    // Finish the program, then read the counters
    if (phase_ == Phase::kRun && backend_.done()) {
      phase_ = Phase::kDrain;
      queue_final_reads();
    } else if (phase_ == Phase::kDrain && csr_.idle()) {
      phase_ = Phase::kDone;
    }

    // Check progress
    if (phase_ == Phase::kRun) {
      const uint64_t last = std::max(backend_.last_commit_cycle(), run_start_);
      if (cycle_ - last > uint64_t(knobs_["watchdog"])) {
        failure_.fail(cycle_, "harness", "nothing committed for " + std::to_string(knobs_["watchdog"]) + " cycles");
      }
    }
    if (cycle_ >= max_cycles) failure_.fail(cycle_, "harness", "run exceeded " + std::to_string(max_cycles) + " cycles");
    if (knobs_["progress"] > 0 && cycle_ > 0 && cycle_ % uint64_t(knobs_["progress"]) == 0) {
      line("  cycle " + std::to_string(cycle_) + ": committed " + std::to_string(backend_.trace_position()) +
           " of " + std::to_string(path_length) + ", " + std::to_string(backend_.in_flight()) +
           " in flight, " + std::to_string(blocks_.size()) + " blocks");
    }

    dut_->tick();
    if (dut_->assertion_failed()) {
      failure_.fail(cycle_, "rtl assertion", "an assertion in the design failed, its message is in the log above");
      break;
    }
    cycle_++;

    // Step the reset sequence
    if (phase_ == Phase::kReset) {
      if (--reset_cycles_left_ == 0) {
        phase_ = Phase::kSweep;
        phase_cycle_ = cycle_;
      }
    } else if (phase_ == Phase::kRun && mid_reset_at_ > 0 && cycle_ == mid_reset_at_) {
      line("harness: asserting reset in mid-traffic at cycle " + std::to_string(cycle_) +
           " with " + std::to_string(backend_.in_flight()) + " instructions and " +
           std::to_string(fetch_.outstanding()) + " fetches in flight");
      mid_reset_at_ = 0;
      start_reset(cycle_);
      if (knobs_["first_access"] > 0) first_access_pending_ = true;
    }
  }
  dut_->finish();
  return report();
}

bool Harness::report() {
  const BackendStats& stats = backend_.stats();
  const FetchStats& fetch = fetch_.stats();
  bool pass = !failure_.failed;
  std::vector<std::string> problems;

  // Compare each counter with the harness's counts around the cycle it was read in
  if (pass) {
    for (const auto& expected : expected_counters()) {
      const uint16_t addr = expected.first;
      if (addr == 0x118 && since_.csr_flushes > 0) continue;
      if (counters_.count(addr) == 0 || counter_errors_[addr] || read_at_.count(addr) == 0) {
        problems.push_back(std::string(counter_name(addr)) + " could not be read");
        continue;
      }
      uint64_t low = ~uint64_t(0);
      uint64_t high = 0;
      const uint64_t at = read_at_[addr];
      for (uint64_t cycle = at - 2; cycle <= at + 1; cycle++) {
        auto found = history_.find(cycle);
        if (found == history_.end()) continue;
        low = std::min(low, found->second[addr]);
        high = std::max(high, found->second[addr]);
      }
      // Count from the last COUNT_CLEAR, which takes effect between the cycle before its acceptance
      // and the cycle after it
      if (count_clears_ > 0 && low <= high) {
        low -= std::min(low, clear_base_high_[addr]);
        high -= std::min(high, clear_base_low_[addr]);
      }
      const uint64_t seen = counters_[addr];
      if (low > high) {
        problems.push_back(std::string(counter_name(addr)) + " has no harness count for its read cycle");
      } else if (seen < low || seen > high) {
        problems.push_back(std::string(counter_name(addr)) + " reads " + std::to_string(seen) +
                           " in cycle " + std::to_string(at) + ", the harness counted " +
                           std::to_string(low) + (high != low ? " to " + std::to_string(high) : ""));
      }
    }
  }

  // Check that a structure turned off by CTRL was neither read nor written, unless a flush
  // command swept it meanwhile
  if (pass && since_.csr_flushes == 0) {
    for (const auto& before : disabled_counts_) {
      const uint16_t addr = before.first;
      if (before.second == kNotRead || counters_.count(addr) == 0) {
        problems.push_back(std::string(counter_name(addr)) + " could not be read around the CTRL write");
      } else if (counters_[addr] != before.second) {
        problems.push_back(std::string(counter_name(addr)) + " moved from " + std::to_string(before.second) +
                           " to " + std::to_string(counters_[addr]) + " while CTRL had its structure off");
      }
    }
  }

  // Check that the directed events happened
  auto require = [&](const char* knob, uint64_t seen, const char* what) {
    const int64_t minimum = knobs_[knob];
    if (minimum > 0 && seen < uint64_t(minimum)) {
      problems.push_back(std::string(what) + ": " + std::to_string(seen) + ", the test needs " + std::to_string(minimum));
    }
  };
  const uint64_t span = stats.last_correct_delivery > stats.first_delivery ? stats.last_correct_delivery - stats.first_delivery + 1 : 1;
  const double ipc = double(stats.delivered_correct) / double(span);
  const double steady_ipc =
      stats.steady_cycles > 0 ? double(stats.steady_delivered) / double(stats.steady_cycles) : 0.0;
  const double locked_ipc =
      replay_.locked_cycles > 0 ? double(replay_.locked_insns) / double(replay_.locked_cycles) : 0.0;
  const bool warm_known = stats.warm_cycle > 0 && stats.last_correct_delivery > stats.warm_cycle;
  const std::string warm_ipc =
      warm_known ? std::to_string(double(stats.delivered_correct - stats.warm_delivered) /
                                  double(stats.last_correct_delivery - stats.warm_cycle))
                 : std::string("none");

  // Count the served locks, in all and since the last reset, and the served back-to-back pairs
  uint64_t served_locks = 0;
  uint64_t served_after_reset = 0;
  for (uint64_t lock = 1; lock <= lock_serial_; lock++) {
    served_locks += served(lock);
    served_after_reset += lock >= first_lock_after_reset_ && served(lock);
  }
  uint64_t served_back_to_back = 0;
  for (const auto& pair : back_to_back_locks_) served_back_to_back += served(pair.first) && served(pair.second);
  if (pass) {
    require("min_older_after_younger", stats.older_after_younger, "older redirects after younger ones");
    require("min_younger_resolutions_dropped", stats.younger_resolutions_dropped, "younger resolutions in a redirect cycle");
    require("min_serial_at_block_end", stats.serial_at_block_end, "serializing redirects in the commit cycle at a block end");
    require("min_consecutive_after_callret", stats.consecutive_after_callret, "consecutive redirects after a wrong path with calls or returns");
    require("min_s3_overrides", since_.s3_flushes, "S3 overrides");
    require("min_flushes", since_.csr_flushes, "flush commands");
    require("min_faults", stats.faults_correct_path, "fetch faults on the committed path");
    require("min_faults_inside_block", stats.faults_inside_block, "fetch faults inside a block");
    require("min_faults_straddling", stats.faults_straddling, "faults on instructions straddling a page");
    require("min_faults_page_boundary", stats.faults_page_boundary, "faults at a page boundary");
    require("min_interrupts_before_call", stats.interrupts_before_call, "interrupts before a call");
    require("min_resets", resets_, "resets in mid-traffic");
    require("min_context_switches", stats.context_switches, "context switches");
    require("min_switches_in_flight", stats.switches_in_flight, "context switches with older branches in flight");
    require("min_isolation_checks", contexts_check_.stats().checked, "final predictions checked for context isolation");
    require("min_trained_hits", contexts_check_.stats().trained_hits, "blocks that hit an entry their context trained");
    require("min_reclaims", contexts_check_.stats().reclaims, "context ID reclaims");
    require("min_s4_overrides", since_.s4_flushes, "S4 overrides");
    require("min_decode_with_s4", decode_with_s4_, "decode redirects with a block in S4");
    require("min_s4_with_backend", s4_with_backend_, "S4 overrides in the cycle a back-end redirect was accepted");
    require("min_cuts_before_cond", cuts_before_cond_, "taken branches that cut their block before a conditional slot");
    require("min_decode_last_parcel", decode_last_parcel_, "decode redirects that cut a block at parcel 15");
    require("min_restores_at_retire_set", restores_at_retire_[1],
            "loop-count restores in the retire cycle of the older record with CTRL.LOOP set");
    require("min_restores_at_retire_clear", restores_at_retire_[0],
            "loop-count restores in the retire cycle of the older record with CTRL.LOOP clear");
    require("min_tage_writes", counters_.count(0x138) ? counters_[0x138] : 0, "tagged-table writes (TAGE_WRITES)");
    require("min_aging_writes", aging_writes_, "aging writes of the tagged tables");
    require("min_loop_full_changes", loop_full_changes_, "cycles that change every loop entry");
    require("min_loop_full_flushes", loop_full_flushes_, "loop-predictor flushes with every entry valid");
    require("min_ctrl_at_lock", ctrl_at_lock_, "CTRL writes accepted in the S3 cycle of a lock");
    if (knobs_["max_hit_decode_warm"] >= 0 && hit_decode_warm_ > uint64_t(knobs_["max_hit_decode_warm"])) {
      problems.push_back("decode redirects of blocks that hit after the warmup: " + std::to_string(hit_decode_warm_) +
                         ", the test allows " + std::to_string(knobs_["max_hit_decode_warm"]));
    }
    if (knobs_["max_indirect_new_warm"] >= 0 && indirect_new_warm_ > uint64_t(knobs_["max_indirect_new_warm"])) {
      problems.push_back("commit updates with an indirect new branch after the warmup: " +
                         std::to_string(indirect_new_warm_) + ", the test allows " +
                         std::to_string(knobs_["max_indirect_new_warm"]));
    }
    if (knobs_["max_cond_miss_warm"] >= 0 && stats.cond_mispredicted_warm > uint64_t(knobs_["max_cond_miss_warm"])) {
      problems.push_back("conditional misses after the warmup: " + std::to_string(stats.cond_mispredicted_warm) +
                         ", the test allows " + std::to_string(knobs_["max_cond_miss_warm"]));
    }
    if (knobs_["max_s3_overrides_warm"] >= 0) {
      if (stats.warm_cycle == 0) {
        problems.push_back("the run ended before the warmup of " + std::to_string(knobs_["warmup"]) +
                           " instructions, so S3 overrides after it were not counted");
      } else if (s3_flushes_warm_ > uint64_t(knobs_["max_s3_overrides_warm"])) {
        problems.push_back("S3 overrides after the warmup: " + std::to_string(s3_flushes_warm_) +
                           ", the test allows " + std::to_string(knobs_["max_s3_overrides_warm"]));
      }
    }
    const ol::Stats meetings = model_.stats();
    require("min_s3_loop_with_backend", meetings.s3_loop_with_backend,
            "S3 override requests from a loop direction in the cycle of a back-end redirect");
    require("min_s3_loop_with_decode", meetings.s3_loop_with_decode,
            "S3 override requests from a loop direction in the cycle of a decode redirect");
    require("min_override_at_take", take_.any[0], "overrides in the cycle predecode can take a block");
    require("min_redirect_at_take", take_.any[1], "redirects in the cycle predecode can take a block");
    require("min_flush_at_capture", take_.captured[0] + take_.captured[1],
            "flushes in the cycle predecode can take a captured block");
    require("min_flush_at_replay", take_.replayed[0] + take_.replayed[1],
            "flushes in the cycle predecode can take a replayed block");
    require("min_loop_train_lookup", meetings.loop_train_lookup, "loop trainings at retire of an entry looked up in their cycle");
    require("min_loop_train_replace", meetings.loop_train_replace,
            "loop trainings at retire that replace an entry looked up in their cycle");
    require("min_loop_train_flush", meetings.loop_train_flush,
            "loop trainings at retire of an entry whose counts a flush of their cycle restores");
    require("min_loop_train_record", meetings.loop_train_record,
            "loop trainings at retire of an entry that S3 records in their cycle");
    require("min_loop_train_clear", meetings.loop_train_clear,
            "loop trainings at retire lost to a LOOP flush of their cycle");
    require("min_s1_returns_pending", model_.stats().s1_returns_pending,
            "S1 returns predicted with a return-stack operation of S2 or S3 pending");
    require("min_s1_returns_two_pops", model_.stats().s1_returns_two_pops,
            "S1 returns predicted with two pops pending");
    require("min_ipc_x100", uint64_t(steady_ipc * 100.0),
            "instructions per cycle to decode away from redirects (x100)");
    require("min_locked_ipc_x100", uint64_t(locked_ipc * 100.0),
            "instructions per cycle to decode while the loop buffer delivers (x100)");
    require("min_lpbuf_locks", served_locks, "loop-buffer locks served from a kept capture");
    require("min_lpbuf_insns", counters_.count(0x178) ? counters_[0x178] : 0,
            "instructions delivered from the loop buffer (LPBUF_INSNS)");
    require("min_lpbuf_trip_exits", served_count(trip_exit_locks_), "exits at the trip count of served locks");
    require("min_lpbuf_exit_rollbacks", served_count(rollback_locks_),
            "older redirects that remove the exit and the replay of a served lock");
    require("min_lpbuf_mid_redirects", served_count(mid_redirect_locks_),
            "back-end redirects of a replayed block while a served lock holds");
    require("min_lpbuf_back_to_back", served_back_to_back,
            "served locks on a second loop right after a served lock exits at the trip count");
    require("min_lpbuf_fencei", served_count(fencei_locks_), "fence.i redirects that remove a served replay");
    require("min_lpbuf_locks_after_reset", served_after_reset, "served loop-buffer locks after the last reset");
    require("min_lpbuf_flush_ends", replay_.flush_ends, "served locks ended by a FLUSH command of another structure");
    require("min_lpbuf_ctrl_ends", replay_.ctrl_ends, "served locks ended by a CTRL write that clears a bit");
    require("min_lpbuf_waiting_flushes", waiting_flushes_,
            "loop-buffer flushes with at least 8 replayed blocks waiting in the FTQ");
    require("min_lpbuf_refused", replay_.refused, "replayed blocks decode-redirected");
    require("min_lpbuf_overridden", replay_.overridden, "replayed blocks overridden at S3 or S4");
    require("min_flushes_in_aging", flushes_in_aging_, "tagged-table flushes during an aging pass");
    require("min_count_clears", count_clears_, "COUNT_CLEAR writes");
    require("min_decode_over_closing", decode_over_closing_,
            "decode redirects that remove a closing block of an earlier lock in its S3 cycle");
    require("min_straddle_cuts_in_replay", straddle_cuts_in_replay_,
            "cuts before a 32-bit instruction at parcel 15 of a replayed block");
    require("min_lpbuf_closing_s2", replay_.closing_s2,
            "CTRL writes clearing a bit with a replayed closing block at S2");
    require("min_lpbuf_closing_s2_behind", replay_.closing_s2_behind,
            "CTRL writes clearing a bit with a replayed closing block at S2 and a replayed block at S1");
  }
  if (pass && !(knobs_["ctrl"] >> 9 & 1) && way_holds_ > 0) {
    problems.push_back(std::to_string(way_holds_) + " way misses while CTRL.WAYPRED was clear");
  }
  if (pass && !(knobs_["ctrl"] >> 7 & 1) && replay_.replayed_blocks > 0) {
    problems.push_back(std::to_string(replay_.replayed_blocks) + " blocks replayed while CTRL.LPBUF was clear");
  }
  if (knobs_["model"] > 0 && !model_.available()) problems.push_back("reference model not built, its checks did not run");
  if (!problems.empty()) pass = false;

  // Print the measurements
  line("  delivered " + std::to_string(stats.delivered) + " (" + std::to_string(stats.delivered_correct) +
       " on the committed path), committed " + std::to_string(stats.committed) + ", ipc to decode " +
       std::to_string(ipc).substr(0, 5) + ", away from redirects " + std::to_string(steady_ipc).substr(0, 5) +
       " over " + std::to_string(stats.steady_cycles) + " cycles");
  line("  redirects " + std::to_string(stats.redirects) + " (" + std::to_string(stats.redirects_wrong_path) +
       " from wrong paths), interrupts " + std::to_string(stats.interrupts) + ", fault traps " +
       std::to_string(stats.fault_traps) + ", fence.i " + std::to_string(stats.fencei_redirects) + ", ecall " +
       std::to_string(stats.ecall_redirects) + ", context switches " + std::to_string(stats.context_switches));
  line("  fetch: " + std::to_string(fetch.requests) + " requests, " + std::to_string(fetch.misses) + " misses, " +
       std::to_string(fetch.kills) + " kills (" + std::to_string(fetch.killed) + " requests), " +
       std::to_string(fetch.error_responses) + " error responses, " + std::to_string(fetch.prefetches) + " prefetches");
  line("  events: older-after-younger " + std::to_string(stats.older_after_younger) + ", younger resolutions dropped " +
       std::to_string(stats.younger_resolutions_dropped) + ", serializing in commit cycle " +
       std::to_string(stats.serial_in_commit_cycle) + " (" + std::to_string(stats.serial_at_block_end) +
       " at a block end), consecutive after call/return " + std::to_string(stats.consecutive_after_callret) +
       ", interrupts before a call " + std::to_string(stats.interrupts_before_call) + ", faults " +
       std::to_string(stats.faults_correct_path) + " (inside a block " + std::to_string(stats.faults_inside_block) +
       ", straddling a page " + std::to_string(stats.faults_straddling) + "), S3 overrides " +
       std::to_string(since_.s3_flushes) + " (after the warmup " + std::to_string(s3_flushes_warm_) + ")" +
       ", S4 overrides " + std::to_string(since_.s4_flushes) +
       " (with a back-end redirect " + std::to_string(s4_with_backend_) + "), decode redirects " +
       std::to_string(since_.decode_flushes) + " (with a block in S4 " + std::to_string(decode_with_s4_) + ")" +
       ", cuts before a conditional slot " + std::to_string(cuts_before_cond_) +
       " (before a straddling instruction of a replayed block " + std::to_string(straddle_cuts_in_replay_) + ")" +
       ", blocks replayed by the loop buffer " + std::to_string(replayed_blocks_) + " in " +
       std::to_string(replay_runs_) + " runs" +
       ", flush commands " + std::to_string(since_.csr_flushes) + ", resets " + std::to_string(resets_));
  line("  loop restores in the retire cycle of the older record: " + std::to_string(restores_at_retire_[1]) +
       " with CTRL.LOOP set (" + std::to_string(restores_to_retired_count_[1]) +
       " to the count after the retiring block), " + std::to_string(restores_at_retire_[0]) + " with it clear (" +
       std::to_string(restores_to_retired_count_[0]) + "), interrupts after a block end " +
       std::to_string(stats.interrupts_after_block) + ", aging writes " + std::to_string(aging_writes_) +
       " (tagged-table flushes during a pass " + std::to_string(flushes_in_aging_) + ")");
  const ol::Stats model_stats = model_.stats();
  line("  boundary meetings: S3 overrides from a loop direction " + std::to_string(model_stats.s3_loop_overrides) +
       ", such requests in the cycle of a back-end redirect " + std::to_string(model_stats.s3_loop_with_backend) +
       ", of a decode redirect " + std::to_string(model_stats.s3_loop_with_decode) + ", of an S4 override " +
       std::to_string(model_stats.s3_loop_with_s4) + "; flushes when predecode can take a block: overrides " +
       std::to_string(take_.any[0]) + ", redirects " + std::to_string(take_.any[1]) + " (a captured block " +
       std::to_string(take_.captured[0]) + " and " + std::to_string(take_.captured[1]) + ", a replayed block " +
       std::to_string(take_.replayed[0]) + " and " + std::to_string(take_.replayed[1]) + "), flushes while capturing " +
       std::to_string(take_.while_capturing) + ", while locked " + std::to_string(take_.while_locked) +
       "; loop trainings at retire meeting a lookup " + std::to_string(model_stats.loop_train_lookup) +
       ", a replacement " + std::to_string(model_stats.loop_train_replace) + ", a flush restore " +
       std::to_string(model_stats.loop_train_flush) + ", an S3 record " + std::to_string(model_stats.loop_train_record) +
       ", a LOOP clear " + std::to_string(model_stats.loop_train_clear));
  line("  after the warmup: decode redirects of blocks that hit " + std::to_string(hit_decode_warm_) + ", BTB writes " +
       std::to_string(btb_writes_warm_) + ", commit updates with an indirect new branch " +
       std::to_string(indirect_new_warm_) + "; cycles that change every loop entry " +
       std::to_string(loop_full_changes_) + ", loop flushes with every entry valid " +
       std::to_string(loop_full_flushes_) + ", CTRL writes in a lock cycle " + std::to_string(ctrl_at_lock_) +
       " of " + std::to_string(ctrl_at_lock_writes_));
  const ContextCheck::Stats& isolation = contexts_check_.stats();
  line("  contexts: " + std::to_string(contexts_.size()) + " seen, switches with older branches in flight " +
       std::to_string(stats.switches_in_flight) + ", reclaims " + std::to_string(isolation.reclaims) +
       ", isolation checks " + std::to_string(isolation.checked) + ", trained hits " +
       std::to_string(isolation.trained_hits) + "; restarts within 3 cycles " + std::to_string(restarts_checked_));
  const auto percent = [](uint64_t miss, uint64_t total) {
    if (total == 0) return std::string("n/a");
    char text[32];
    std::snprintf(text, sizeof text, "%.2f%%", 100.0 * double(total - miss) / double(total));
    return std::string(text);
  };
  line("  accuracy: conditional " + std::to_string(stats.cond_mispredicted) + " misses of " +
       std::to_string(stats.cond_committed) + " (" + percent(stats.cond_mispredicted, stats.cond_committed) +
       "), after warmup " + std::to_string(stats.cond_mispredicted_warm) + " of " +
       std::to_string(stats.cond_committed_warm) + " (" +
       percent(stats.cond_mispredicted_warm, stats.cond_committed_warm) + "); returns " +
       std::to_string(stats.returns_mispredicted) + " misses of " + std::to_string(stats.returns_committed) +
       " (" + percent(stats.returns_mispredicted, stats.returns_committed) + "), predictable by 32 entries " +
       std::to_string(stats.returns_within_mispredicted) + " of " + std::to_string(stats.returns_within) +
       " (" + percent(stats.returns_within_mispredicted, stats.returns_within) + "); indirect " +
       std::to_string(stats.indirect_mispredicted) + " of " + std::to_string(stats.indirect_committed));
  if (!counters_.empty()) {
    std::string text = "  counters:";
    for (const auto& counter : counters_) {
      text += std::string(" ") + counter_name(counter.first) + "=" + std::to_string(counter.second);
    }
    line(text);
  }
  line("  loop buffer: " + std::to_string(replay_.locks) + " locks (" + std::to_string(replay_.locks_after_reset) +
       " since the last reset), " + std::to_string(replay_.replayed_blocks) + " replayed blocks of " +
       std::to_string(blocks_predicted_) + ", " + std::to_string(replay_.delivered) +
       " instructions delivered from it, exits at the trip count " + std::to_string(replay_.trip_exits) +
       " (" + std::to_string(replay_.back_to_back) + " followed by a lock on another loop), redirects of a replayed block " +
       std::to_string(replay_.mid_redirects) + ", older redirects over a replay " +
       std::to_string(replay_.older_redirects) + " (" + std::to_string(replay_.exit_rollbacks) +
       " over an exit), fence.i over a replay " + std::to_string(replay_.fencei));
  line("  served locks: " + std::to_string(served_locks) + " of " + std::to_string(lock_serial_) + " (" +
       std::to_string(served_after_reset) + " since the last reset), replayed blocks decode-redirected " +
       std::to_string(replay_.refused) + ", overridden " + std::to_string(replay_.overridden) +
       ", exits at the trip count " + std::to_string(served_count(trip_exit_locks_)) +
       " (" + std::to_string(served_back_to_back) + " followed by a lock on another loop), redirects of a replayed block " +
       std::to_string(served_count(mid_redirect_locks_)) + ", older redirects over an exit " +
       std::to_string(served_count(rollback_locks_)) + ", fence.i " + std::to_string(served_count(fencei_locks_)) +
       ", ended by FLUSH " + std::to_string(replay_.flush_ends) + ", by CTRL " + std::to_string(replay_.ctrl_ends) +
       " (" + std::to_string(replay_.unsettled_ends) + " ended by a flush first), loop-buffer flushes with 8 or more " +
       "replayed blocks waiting " + std::to_string(waiting_flushes_) + " (at most " + std::to_string(most_waiting_) + "), " +
       "decode redirects over a closing block at S3 " + std::to_string(decode_over_closing_) + ", " +
       "CTRL clears with a replayed closing block at S2 " + std::to_string(replay_.closing_s2) + " (" +
       std::to_string(replay_.closing_s2_behind) + " with a replayed block at S1), " +
       std::to_string(replay_.locked_insns) + " instructions in " + std::to_string(replay_.locked_cycles) +
       " cycles of replay delivery");
  if (model_.available()) {
    line("  model checks: " + model_.summary());
    line("  S1 returns with a pending return-stack operation " + std::to_string(model_.stats().s1_returns_pending) +
         " (two pops " + std::to_string(model_.stats().s1_returns_two_pops) + ")");
  }
  auto counter = [&](uint16_t addr) {
    return counters_.count(addr) ? std::to_string(counters_[addr]) : std::string("none");
  };

  // Sum the array read counters, UBTB_READS to ITTAGE_READS
  auto array_reads = [&]() {
    uint64_t total = 0;
    for (uint16_t addr = 0x100; addr <= 0x160; addr += 0x10) {
      if (counters_.count(addr) == 0) return std::string("none");
      total += counters_[addr];
    }
    return std::to_string(total);
  };
  line("perf: program=" + program_.name() + " test=" + test_ + " seed=" + std::to_string(seed_) +
       " ipc=" + std::to_string(ipc) + " steady_ipc=" + std::to_string(steady_ipc) + " warm_ipc=" + warm_ipc +
       " steady_cycles=" + std::to_string(stats.steady_cycles) + " cond=" + std::to_string(stats.cond_committed) +
       " cond_miss=" + std::to_string(stats.cond_mispredicted) + " cond_warm=" +
       std::to_string(stats.cond_committed_warm) + " cond_warm_miss=" +
       std::to_string(stats.cond_mispredicted_warm) + " ret=" + std::to_string(stats.returns_committed) +
       " ret_miss=" + std::to_string(stats.returns_mispredicted) + " ret_within=" +
       std::to_string(stats.returns_within) + " ret_within_miss=" +
       std::to_string(stats.returns_within_mispredicted) + " misp_cond=" + counter(0x198) +
       " misp_indirect=" + counter(0x1a0) + " misp_return=" + counter(0x1a8) + " misp_other=" +
       counter(0x1b0) + " misp_decode=" + counter(0x190) + " override_s3=" + counter(0x180) +
       " override_s4=" + counter(0x188) + " updates=" + std::to_string(since_.updates) + " drops=" +
       std::to_string(since_.update_drops) + " update_drops=" + counter(0x1b8) + " ctrl=" +
       hex(uint64_t(knobs_["ctrl"])) + " reads=" + array_reads() + " commit_insns=" + counter(0x1c0) +
       " btb_reads=" + counter(0x110) + " lpbuf_insns=" + counter(0x178) +
       " served_locks=" + std::to_string(served_locks) + " locked_ipc=" + std::to_string(locked_ipc) +
       " locked_cycles=" + std::to_string(replay_.locked_cycles) + " blocks=" +
       std::to_string(blocks_predicted_) + " replayed=" + std::to_string(replay_.replayed_blocks) + " way_holds=" + std::to_string(way_holds_) +
       " s1_hash=" + hex(s1_hash_) + " train_hash=" + hex(train_hash_) +
       " cycles=" + counter(0x1c8) + " stream=" + hex(stream_hash_) +
       " committed_stream=" + hex(committed_hash_));

  // List the conditional branches with the most misses after the warmup, most first, then by pc
  std::vector<std::pair<uint64_t, uint64_t>> worst(stats.cond_warm_miss_by_pc.begin(),
                                                   stats.cond_warm_miss_by_pc.end());
  std::sort(worst.begin(), worst.end(), [](const auto& a, const auto& b) {
    return a.second != b.second ? a.second > b.second : a.first < b.first;
  });
  if (worst.size() > 10) worst.resize(10);
  for (const auto& branch : worst) {
    line("perf_branch: pc=" + hex(branch.first) + " misses=" + std::to_string(branch.second) +
         " executed=" + std::to_string(stats.cond_warm_by_pc.at(branch.first)));
  }
  for (const std::string& problem : problems) line("  problem: " + problem);

  // Print the verdict
  std::string verdict = std::string(pass ? "PASS" : "FAIL") + " " + test_ + " " + program_.name() + " seed " +
                        std::to_string(seed_) + ": " + std::to_string(cycle_) + " cycles";
  if (failure_.failed) {
    verdict += ", failed at cycle " + std::to_string(failure_.cycle) + " [" + failure_.unit + "] " + failure_.message;
  } else if (!problems.empty()) {
    verdict += ", " + problems.front();
  }
  line(verdict);
  return pass;
}

}  // namespace

}  // namespace tb

int main(int argc, char** argv) {
  using namespace tb;
  Knobs knobs;
  default_knobs(knobs);
  std::string program_path;
  std::string test = "random";
  uint64_t seed = 1;

  // Take the test first, so that explicit knobs override its presets
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    if (arg.rfind("+test=", 0) == 0) test = arg.substr(6);
  }
  if (!apply_test(test, knobs)) {
    std::fprintf(stderr, "harness: unknown test %s\n", test.c_str());
    return 2;
  }
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoull(arg.substr(6));
  }
  if (knobs["vary"] > 0) vary_timing(knobs, seed);
  for (int i = 1; i < argc; i++) {
    const std::string arg = argv[i];
    if (arg.rfind("+verilator+", 0) == 0 || arg.rfind("+test=", 0) == 0) continue;
    if (arg.rfind("+program=", 0) == 0) {
      program_path = arg.substr(9);
    } else if (arg.rfind("+seed=", 0) == 0) {
      continue;
    } else if (arg.size() > 1 && arg[0] == '+' && arg.find('=') != std::string::npos) {
      const size_t equals = arg.find('=');
      const std::string name = arg.substr(1, equals - 1);
      if (!knobs.set(name, std::stoll(arg.substr(equals + 1), nullptr, 0))) {
        std::fprintf(stderr, "harness: unknown knob %s\n", name.c_str());
        return 2;
      }
    } else {
      std::fprintf(stderr, "harness: unparsed argument %s\n", arg.c_str());
      return 2;
    }
  }
  if (program_path.empty()) {
    std::fprintf(stderr, "harness: +program=<build/sw/NAME> is required\n");
    return 2;
  }

  Program program;
  std::string error;
  if (!program.load(program_path, &error)) {
    std::fprintf(stderr, "harness: %s\n", error.c_str());
    std::printf("FAIL %s %s seed %llu: %s\n", test.c_str(), program_path.c_str(),
                static_cast<unsigned long long>(seed), error.c_str());
    return 1;
  }
  std::printf("harness: test %s, program %s (%zu instructions), seed %llu\n", test.c_str(),
              program.name().c_str(), program.path().size(), static_cast<unsigned long long>(seed));
  std::string settings = "harness: knobs";
  for (const auto& knob : knobs.all()) {
    settings += " " + knob.first + "=" + std::to_string(knob.second);
  }
  std::printf("%s\n", settings.c_str());
  std::fflush(stdout);

  std::unique_ptr<Dut> dut = knobs["stub"] > 0 ? make_stub_dut(program, knobs, seed)
                                               : make_rtl_dut(argc, argv, seed);
  Harness harness(program, knobs, test, seed, std::move(dut));
  return harness.run() ? 0 : 1;
}
