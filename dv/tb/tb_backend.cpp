// Back-end model: decode sink, branch resolution, redirects and commit

#include "tb_backend.h"

#include <algorithm>
#include <cstdio>

namespace tb {

namespace {

constexpr uint8_t kCauseBranch = 0;
constexpr uint8_t kCauseFencei = 1;
constexpr uint8_t kCauseTrap = 2;

std::string describe(const DecodeLane& lane) {
  return "pc " + hex(from_port(lane.pc)) + " block " + std::to_string(lane.id) + " off " +
         std::to_string(lane.off) + (lane.rvc ? " rvc" : "") + (lane.last ? " last" : "") +
         (lane.pred_taken ? " taken" : "") + " pred_target " + hex(from_port(lane.pred_target)) +
         (lane.fault ? " fault" : "") + " insn " + hex(lane.insn);
}

}  // namespace

Backend::Backend(const Program& program, const Knobs& knobs, Rng& rng, Failure& failure)
    : program_(program), knobs_(knobs), rng_(rng), failure_(failure) {
  priv_ = uint8_t(knobs_["priv"]);
  asid_ = uint16_t(knobs_["asid"]);
  reset();
}

void Backend::reset() {
  rob_.clear();
  retire_ok_.clear();
  interrupted_calls_.clear();
  open_ = false;
  done_ = false;
  on_path_ = true;
  next_idx_ = 0;
  commit_idx_ = 0;
  ideal_top_ = 0;
  for (uint64_t& value : ideal_ras_) value = 0;
  expect_pc_known_ = true;
  expect_pc_ = program_.entry();
  expect_new_block_ = true;
  expect_id_known_ = false;
  expect_off_ = 0;
  expect_straddle_ = false;
  prev_valid_ = false;
  last_redirect_serial_ = 0;
  last_redirect_wrong_ = false;
  paired_serial_ = 0;
  quiet_since_ = 0;
  block_end_committed_ = false;
}

int Backend::find(uint64_t serial) const {
  for (size_t i = 0; i < rob_.size(); i++) {
    if (rob_[i].serial == serial) return int(i);
  }
  return -1;
}

uint64_t Backend::random_code_pc() {
  const std::vector<uint64_t>& path = program_.path();
  return path[size_t(rng_.range(0, int64_t(path.size()) - 1))];
}

// Context number index of the ecall schedule. A home context, when set, takes every other turn,
// so that it is never the least recently used one.
ol::Context Backend::scheduled_context(uint64_t index) const {
  static const uint8_t kPrivs[] = {0, 0, 1, 3};
  const uint64_t contexts = uint64_t(std::max<int64_t>(1, knobs_["ecall_contexts"]));
  const uint64_t home = uint64_t(knobs_["ecall_home"]);
  ol::Context context;
  context.priv = kPrivs[knobs_["ecall_switch"] & 3];
  if (home > 0 && index % 2 == 0) {
    context.asid = uint16_t(home);
  } else {
    context.asid = uint16_t((home > 0 ? index / 2 : index) % contexts + 1);
  }
  return context;
}

ol::Redirect Backend::redirect_of(const Entry& entry, bool interrupt) const {
  ol::Redirect redirect;
  redirect.id = entry.lane.id;
  redirect.off = entry.lane.off;
  redirect.rvc = entry.lane.rvc;
  redirect.kind = entry.lane.fault ? uint8_t(kNone) : entry.insn.kind;
  redirect.ctx.priv = priv_;
  redirect.ctx.asid = asid_;
  if (interrupt) {
    redirect.taken = false;
    redirect.cut_before = true;
    redirect.target = to_port(entry.pc);
    redirect.cause = kCauseTrap;
    return redirect;
  }
  redirect.cut_before = entry.cut_before;
  redirect.cause = entry.cause;
  redirect.taken = entry.cause == kCauseBranch && entry.taken;
  redirect.target = to_port(entry.cut_before ? entry.pc : entry.next);
  if (entry.cause != kCauseBranch) redirect.kind = kNone;
  return redirect;
}

BackendDrive Backend::drive(uint64_t now) {
  BackendDrive drive;
  plan_redirect_ = -1;
  plan_interrupt_ = false;
  plan_switch_ = false;
  plan_scheduled_ = false;
  plan_commit_.clear();
  plan_resolve_.clear();

  drive.dec_ready = int64_t(rob_.size()) < knobs_["rob_size"] && rng_.percent(int(knobs_["dec_ready"]));
  if (!open_ || done_) return drive;

  // Interrupt the oldest instruction at random, before a call, before a 32-bit instruction at
  // parcel 15, or in the cycle after the last instruction of a block committed, so that the flush
  // meets the retire of that block
  if (!rob_.empty()) {
    const Entry& head = rob_.front();
    bool interrupt = rng_.per_10k(int(knobs_["irq_rate"]));
    if (!interrupt && is_call(head.insn.kind) && !head.lane.fault &&
        interrupted_calls_.count(head.idx) == 0 && rng_.percent(int(knobs_["irq_call"]))) {
      interrupt = true;
    }
    if (!interrupt && block_end_committed_ && block_end_commit_cycle_ + 1 == now && head.correct &&
        rng_.percent(int(knobs_["irq_after_block"]))) {
      interrupt = true;
      stats_.interrupts_after_block++;
    }
    if (!interrupt && head.correct && !head.lane.fault && !head.lane.rvc && head.lane.off == 15 &&
        rng_.percent(int(knobs_["irq_straddle"]))) {
      interrupt = true;
    }
    if (interrupt) {
      if (!head.correct) failure_.fail(now, "backend model", "oldest instruction is on a wrong path");
      plan_interrupt_ = true;
      plan_redirect_ = 0;
      plan_switch_ = rng_.percent(int(knobs_["ctx_switch"]));
    }
  }

  // Walk the window for the commit group and the oldest redirect that is ready
  if (!plan_interrupt_) {
    const int max_lanes =
        rng_.percent(int(knobs_["commit_stall"])) ? 0 : int(rng_.range(knobs_["commit_min"], 4));
    int branches = 0;
    bool walking = true;
    for (size_t i = 0; i < rob_.size(); i++) {
      Entry& entry = rob_[i];
      const bool pending = entry.needs_redirect && !entry.redirect_sent;
      const bool resolved_before = !entry.needs_resolve || (entry.resolved && entry.resolved_cycle < now);
      const bool can_commit = walking && int(plan_commit_.size()) < max_lanes && entry.correct &&
                              !entry.beyond && now >= entry.exec_ready &&
                              (entry.insn.kind == kNone || entry.lane.fault || branches < 2) &&
                              !entry.cut_before &&
                              (resolved_before || (pending && entry.mispredicted));
      if (pending) {
        // A trap names the oldest instruction that did not commit, so it waits for the head
        const bool ready = entry.at_commit    ? can_commit
                           : entry.cut_before ? i == 0 && now >= entry.redirect_at
                                              : now >= entry.redirect_at;
        if (ready) {
          plan_redirect_ = int(i);
          if (can_commit && (entry.at_commit || rng_.percent(int(knobs_["redirect_commit"])))) {
            plan_commit_.push_back(entry.serial);
          }
          break;
        }
        walking = false;
        continue;
      }
      if (can_commit) {
        plan_commit_.push_back(entry.serial);
        if (entry.insn.kind != kNone && !entry.lane.fault) branches++;
        if (entry.exit) walking = false;
        continue;
      }
      walking = false;
    }
  }

  // Fill the redirect
  if (plan_redirect_ >= 0) {
    const Entry& entry = rob_[size_t(plan_redirect_)];
    drive.redir_valid = true;
    drive.redir = redirect_of(entry, plan_interrupt_);
    if (!plan_interrupt_ && entry.insn.ecall && !entry.lane.fault && knobs_["ecall_switch"] > 0) {
      // Switch at every ecall to the next context of the schedule
      plan_switch_ = true;
      plan_scheduled_ = true;
      drive.redir.ctx = scheduled_context(schedule_index_);
    } else if (plan_switch_) {
      // Switch to another user ASID, or to supervisor or machine mode
      const int64_t asids = std::max<int64_t>(2, knobs_["asids"]);
      uint8_t priv = 0;
      uint16_t asid = uint16_t(rng_.range(1, asids));
      const int64_t pick = rng_.range(0, 9);
      if (pick == 0) priv = 1;
      if (pick == 1) priv = 3;
      if (priv == priv_ && (priv != 0 || asid == asid_)) {
        priv = 0;
        asid = uint16_t(asid_ % asids + 1);
      }
      drive.redir.ctx.priv = priv;
      drive.redir.ctx.asid = asid;
    }
  }

  // Pick up to two resolutions, adding younger ones in a redirect cycle
  std::vector<size_t> due;
  std::vector<size_t> younger;
  for (size_t i = 0; i < rob_.size(); i++) {
    const Entry& entry = rob_[i];
    if (int(i) == plan_redirect_ || entry.resolved || entry.mispredicted) continue;
    if (i < plan_commit_.size()) continue;
    if (!entry.needs_resolve && !entry.resolves_jal) continue;
    if (plan_redirect_ >= 0 && int(i) > plan_redirect_) {
      younger.push_back(i);
    } else if (now >= entry.resolve_at) {
      due.push_back(i);
    }
  }
  std::vector<size_t> chosen;
  if (!younger.empty() && rng_.percent(int(knobs_["younger_resolve"]))) {
    chosen.push_back(younger[size_t(rng_.range(0, int64_t(younger.size()) - 1))]);
  }
  while (chosen.size() < 2 && !due.empty()) {
    const size_t pick = size_t(rng_.range(0, int64_t(due.size()) - 1));
    chosen.push_back(due[pick]);
    due.erase(due.begin() + long(pick));
  }
  for (size_t lane = 0; lane < chosen.size(); lane++) {
    const Entry& entry = rob_[chosen[lane]];
    drive.resolve_valid[lane] = true;
    ol::Resolve& resolve = drive.resolve[lane];
    resolve.id = entry.lane.id;
    resolve.off = entry.lane.off;
    resolve.rvc = entry.lane.rvc;
    resolve.kind = entry.insn.kind;
    resolve.taken = entry.taken;
    resolve.target = to_port(entry.next);
    plan_resolve_.push_back(entry.serial);
  }

  // Fill the commit lanes
  drive.commit_lanes = int(plan_commit_.size());
  for (size_t lane = 0; lane < plan_commit_.size(); lane++) {
    const Entry& entry = rob_[lane];
    ol::Commit& commit = drive.commit[lane];
    commit.id = entry.lane.id;
    commit.off = entry.lane.off;
    commit.rvc = entry.lane.rvc;
    commit.branch = entry.insn.kind != kNone && !entry.lane.fault;
    commit.last = entry.lane.last;
  }
  return drive;
}

void Backend::apply_redirect(uint64_t now, size_t index, const ol::Redirect& redirect) {
  Entry& entry = rob_[index];
  stats_.redirects++;

  // Count the directed-test events
  if (last_redirect_serial_ > entry.serial) stats_.older_after_younger++;
  if (entry.serial == paired_serial_ && now == paired_cycle_ && entry.wrong_callret > 0) {
    stats_.consecutive_after_callret++;
  }
  if (!entry.correct) stats_.redirects_wrong_path++;
  if (plan_interrupt_) {
    stats_.interrupts++;
    if (is_call(entry.insn.kind) && !entry.lane.fault) {
      stats_.interrupts_before_call++;
      interrupted_calls_.insert(entry.idx);
    }
  } else if (entry.cause == kCauseBranch) {
    stats_.branch_redirects[redirect.kind & 7]++;
  } else if (entry.cause == kCauseFencei) {
    stats_.fencei_redirects++;
  } else if (entry.lane.fault) {
    stats_.fault_traps++;
  } else {
    stats_.ecall_redirects++;
  }
  if (plan_switch_) {
    stats_.context_switches++;
    for (size_t i = 0; i < index; i++) {
      if (rob_[i].insn.kind != kNone && !rob_[i].lane.fault) {
        stats_.switches_in_flight++;
        break;
      }
    }
  }
  if (plan_scheduled_) schedule_index_++;
  priv_ = redirect.ctx.priv;
  asid_ = redirect.ctx.asid;

  // Pair a wrong-path redirect with the older correct one in the next cycle
  if (!entry.correct && rng_.percent(int(knobs_["pair"]))) {
    for (size_t i = 0; i < index; i++) {
      Entry& older = rob_[i];
      if (older.correct && older.needs_redirect && !older.redirect_sent && !older.at_commit) {
        const uint64_t earliest = older.decoded + uint64_t(knobs_["resolve_min"]);
        older.redirect_at = std::max(now + 1, earliest);
        older.resolve_at = older.redirect_at;
        if (older.redirect_at == now + 1) {
          paired_serial_ = older.serial;
          paired_cycle_ = now + 1;
        }
        break;
      }
    }
  }
  last_redirect_serial_ = entry.serial;
  last_redirect_cycle_ = now;
  last_redirect_wrong_ = !entry.correct;

  // Mark where the block now ends for the retire check; a cut at offset 0 removes the block
  const bool cut_before = redirect.cut_before;
  const bool whole = cut_before && redirect.off == 0;
  if (whole) {
    retire_ok_.erase(entry.block);
  } else if (cut_before) {
    int older = -1;
    for (size_t i = 0; i < index; i++) {
      if (rob_[i].block == entry.block) older = int(i);
    }
    if (older >= 0) {
      rob_[size_t(older)].block_end = true;
    } else {
      retire_ok_.insert(entry.block);
    }
  } else {
    entry.block_end = true;
    entry.redirect_sent = true;
    if (entry.needs_resolve) {
      entry.resolved = true;
      entry.resolved_cycle = now;
    }
  }

  // Restart on the committed path when the named instruction is on it
  if (entry.correct) {
    on_path_ = true;
    next_idx_ = cut_before ? entry.idx : entry.idx + 1;
  }
  expect_pc_known_ = true;
  expect_pc_ = from_port(redirect.target);
  expect_new_block_ = true;
  expect_id_known_ = true;
  expect_id_ = uint8_t((entry.lane.id + (whole ? 0 : 1)) & 63);
  expect_off_ = 0;
  expect_straddle_ = false;
  prev_valid_ = false;

  // Map the page of a trapped fetch fault
  if (entry.lane.fault && !plan_interrupt_ && on_fault_trap) {
    on_fault_trap(now, entry.pc);
  }

  // Remove everything younger, and the named instruction when it is cut
  rob_.erase(rob_.begin() + long(index) + (cut_before ? 0 : 1), rob_.end());
}

void Backend::observe(uint64_t now, const BackendDrive& drive, const DecodeLane* lanes,
                      int lane_count, const uint64_t* lane_blocks) {
  // Apply the redirect first
  if (drive.redir_valid) {
    apply_redirect(now, size_t(plan_redirect_), drive.redir);
  }

  // Record resolutions that survive the redirect
  for (uint64_t serial : plan_resolve_) {
    const int index = find(serial);
    if (index < 0) {
      stats_.younger_resolutions_dropped++;
      continue;
    }
    Entry& entry = rob_[size_t(index)];
    entry.resolved = true;
    entry.resolved_cycle = now;
    stats_.resolutions++;
  }

  // Retire the commit group
  for (uint64_t serial : plan_commit_) {
    if (rob_.empty() || rob_.front().serial != serial) {
      failure_.fail(now, "backend model", "commit group is not the oldest instructions");
      return;
    }
    Entry& entry = rob_.front();
    if (!entry.correct || entry.idx != commit_idx_) {
      failure_.fail(now, "backend model",
                    "committed an instruction that is not the next one on the committed path");
      return;
    }
    if (entry.needs_redirect && entry.cause != kCauseBranch && entry.redirect_sent) {
      if (drive.redir_valid && entry.serial == last_redirect_serial_) {
        stats_.serial_in_commit_cycle++;
        if (entry.lane.last) stats_.serial_at_block_end++;
      }
    }

    // Count accuracy on the committed path
    const bool warm = stats_.committed >= uint64_t(knobs_["warmup"]);
    if (entry.insn.kind == kCond && !entry.lane.fault) {
      stats_.cond_committed++;
      stats_.cond_mispredicted += entry.mispredicted;
      if (warm) {
        stats_.cond_committed_warm++;
        stats_.cond_mispredicted_warm += entry.mispredicted;
        stats_.cond_warm_by_pc[entry.pc]++;
        if (entry.mispredicted) stats_.cond_warm_miss_by_pc[entry.pc]++;
      }
    }
    // Count the returns that an ideal 32-entry return stack on the committed path predicts
    if (!entry.lane.fault && is_return(entry.insn.kind)) {
      if (ideal_ras_[ideal_top_] == entry.next) {
        stats_.returns_within++;
        stats_.returns_within_mispredicted += entry.mispredicted;
      }
      if (entry.insn.kind == kRet) ideal_top_ = (ideal_top_ + 31) % 32;
    }
    if (!entry.lane.fault && is_call(entry.insn.kind)) {
      if (entry.insn.kind != kRetcall) ideal_top_ = (ideal_top_ + 1) % 32;
      ideal_ras_[ideal_top_] = entry.pc + uint64_t(entry.insn.size);
    }
    if (is_return(entry.insn.kind) && !entry.lane.fault) {
      stats_.returns_committed++;
      stats_.returns_mispredicted += entry.mispredicted;
      if (warm) {
        stats_.returns_committed_warm++;
        stats_.returns_mispredicted_warm += entry.mispredicted;
      }
    }
    if ((entry.insn.kind == kIjmp || entry.insn.kind == kIcall) && !entry.lane.fault) {
      stats_.indirect_committed++;
      stats_.indirect_mispredicted += entry.mispredicted;
    }

    if (entry.lane.last || entry.block_end) {
      retire_ok_.insert(entry.block);
      block_end_committed_ = true;
      block_end_commit_cycle_ = now;
    }
    stats_.committed++;

    // Mark the end of the warmup for the delivery rate after it
    if (stats_.committed == uint64_t(knobs_["warmup"])) {
      stats_.warm_cycle = now;
      stats_.warm_delivered = stats_.delivered_correct;
    }
    commit_idx_++;
    last_commit_ = now;
    if (entry.exit) done_ = true;
    rob_.pop_front();
  }

  // Drop the lanes of a redirect cycle and of the cycle after it, because the flush takes effect
  // one cycle after the redirect is accepted and every lane until then is younger
  const bool flushing = last_redirect_serial_ != 0 && now == last_redirect_cycle_ + 1;
  if (drive.redir_valid || flushing) {
    stats_.squashed_lanes += uint64_t(lane_count);
    quiet_since_ = now;
    return;
  }
  const uint64_t correct_before = stats_.delivered_correct;
  for (int lane = 0; lane < lane_count; lane++) {
    deliver(now, lanes[lane], lane_blocks[lane]);
    if (failure_.failed) return;
  }

  // Measure delivery away from the refill after a redirect
  if (open_ && !done_ && next_idx_ < program_.path().size() &&
      now > quiet_since_ + uint64_t(knobs_["steady_gap"]) && stats_.first_delivery > 0) {
    stats_.steady_cycles++;
    stats_.steady_delivered += stats_.delivered_correct - correct_before;
  }
}

void Backend::deliver(uint64_t now, const DecodeLane& lane, uint64_t block) {
  const uint64_t pc = from_port(lane.pc);
  const std::string where = describe(lane);
  stats_.delivered++;
  if (stats_.first_delivery == 0) stats_.first_delivery = now;

  // Check the continuation of the predicted path
  if (expect_pc_known_ && pc != expect_pc_) {
    failure_.fail(now, "decode stream",
                  "delivered " + where + ", the predicted path continues at " + hex(expect_pc_));
    return;
  }
  if (expect_new_block_) {
    if (expect_id_known_ && lane.id != expect_id_) {
      failure_.fail(now, "decode stream",
                    "delivered " + where + ", expected the first instruction of block " +
                        std::to_string(expect_id_));
      return;
    }
    if (expect_pc_known_ && lane.off != expect_off_ && !(expect_straddle_ && lane.off == 1)) {
      failure_.fail(now, "decode stream",
                    "delivered " + where + ", expected offset " + std::to_string(expect_off_));
      return;
    }
  } else if (prev_valid_) {
    const int size = prev_.rvc ? 1 : 2;
    if (lane.id != prev_.id || lane.off != prev_.off + size) {
      failure_.fail(now, "decode stream",
                    "delivered " + where + " after " + describe(prev_) + " that was not last");
      return;
    }
  }

  // Check the instruction bits against the image
  const Insn insn = program_.insn_at(pc);
  if (lane.fault) {
    if (lane.insn != 0) {
      failure_.fail(now, "decode stream", "fault-marked instruction has nonzero bits: " + where);
      return;
    }
    if (!lane.last) {
      failure_.fail(now, "decode stream", "fault-marked instruction is not last: " + where);
      return;
    }
  } else {
    if (lane.insn != insn.bits || lane.rvc != (insn.size == 2)) {
      failure_.fail(now, "decode stream",
                    "delivered " + where + ", the image holds " + hex(insn.bits) + " at that pc");
      return;
    }
  }

  // Check the prediction fields of one instruction
  const int size = lane.rvc ? 2 : 4;
  uint64_t pred_next = from_port(lane.pred_target);
  bool straddle = false;
  if (!lane.last) {
    if (lane.pred_taken || pred_next != pc + size) {
      failure_.fail(now, "decode stream", "instruction that is not last predicts a jump: " + where);
      return;
    }
    if (!lane.rvc && lane.off == 15) {
      failure_.fail(now, "decode stream",
                    "32-bit instruction at the last parcel is not the block's last: " + where);
      return;
    }
  } else if (!lane.fault && !lane.pred_taken) {
    if (pred_next != pc + size) {
      failure_.fail(now, "decode stream",
                    "last instruction without a taken prediction does not predict pc plus size: " + where);
      return;
    }
    // A 32-bit instruction may end in the next block, which then starts at its second half
    straddle = !lane.rvc;
  }

  // Place the instruction on the committed path or on a wrong path
  Entry entry;
  entry.serial = serial_++;
  entry.block = block;
  entry.lane = lane;
  entry.pc = pc;
  entry.pred_next = pred_next;
  entry.insn = lane.fault ? Insn() : insn;
  entry.decoded = now;
  entry.exec_ready = now + uint64_t(rng_.range(knobs_["exec_min"], knobs_["exec_max"]));
  const std::vector<uint64_t>& path = program_.path();
  const bool branch = !lane.fault && insn.kind != kNone;
  entry.needs_resolve = !lane.fault && (insn.kind == kCond || is_jalr(insn.kind));
  entry.resolves_jal = branch && !entry.needs_resolve && rng_.percent(int(knobs_["jal_resolve"]));

  if (on_path_) {
    if (next_idx_ >= path.size() || pc != path[next_idx_]) {
      failure_.fail(now, "decode stream",
                    "delivered " + where + ", the committed path continues at " +
                        (next_idx_ < path.size() ? hex(path[next_idx_]) : std::string("its end")));
      return;
    }
    entry.correct = true;
    entry.idx = next_idx_;
    stats_.delivered_correct++;
    stats_.last_correct_delivery = now;
    if (lane.fault) {
      // Trap the fault and fetch the instruction again
      stats_.faults_correct_path++;
      const bool straddles_page = insn.size == 4 && ((pc + 2) & 0xfff) == 0;
      if (lane.off > 0) stats_.faults_inside_block++;
      if (straddles_page) stats_.faults_straddling++;
      if (straddles_page || (pc & 0xfff) == 0) stats_.faults_page_boundary++;
      if (knobs_["verbose"] > 0) std::printf("  cycle %llu: fetch fault on %s\n", (unsigned long long)now, where.c_str());
      entry.needs_redirect = true;
      entry.cut_before = true;
      entry.cause = kCauseTrap;
      entry.redirect_at = now + uint64_t(rng_.range(knobs_["trap_min"], knobs_["trap_max"]));
      on_path_ = false;
    } else if (next_idx_ + 1 == path.size()) {
      entry.exit = true;
      on_path_ = false;
      next_idx_ = path.size();
    } else {
      const uint64_t actual = path[next_idx_ + 1];
      entry.next = actual;
      // Jumps are taken even when their target is the next instruction
      entry.taken = branch && (insn.kind != kCond || actual != pc + size);
      next_idx_++;
      if (entry.needs_resolve) {
        entry.resolve_at = now + uint64_t(rng_.range(knobs_["resolve_min"], knobs_["resolve_max"]));
      } else if (entry.resolves_jal) {
        entry.resolve_at = now + uint64_t(rng_.range(knobs_["resolve_min"], knobs_["resolve_max"]));
      }
      if (pred_next != actual) {
        if (!entry.needs_resolve) {
          failure_.fail(now, "decode stream",
                        "delivered " + where + " (" + kind_name(insn.kind) +
                            ") predicts the next instruction at " + hex(pred_next) +
                            ", the committed path continues at " + hex(actual) +
                            " and only conditional branches and jalr are resolved by the back end");
          return;
        }
        entry.mispredicted = true;
        entry.needs_redirect = true;
        entry.cause = kCauseBranch;
        entry.redirect_at = entry.resolve_at;
        on_path_ = false;
      } else if (insn.fencei || insn.ecall) {
        entry.needs_redirect = true;
        entry.cause = insn.fencei ? kCauseFencei : kCauseTrap;
        entry.at_commit = rng_.percent(int(knobs_["serial_at_commit"]));
        entry.redirect_at = now + uint64_t(rng_.range(1, 20));
        if (actual != pc + 4) {
          failure_.fail(now, "backend model",
                        "committed path does not continue after " + std::string(insn.fencei ? "fence.i" : "ecall") +
                            " at " + hex(pc) + " with the next instruction");
          return;
        }
      }
    }
  } else {
    // Resolve wrong-path branches with random outcomes
    entry.beyond = next_idx_ >= path.size();
    if (is_call(insn.kind) || is_return(insn.kind)) {
      stats_.wrong_path_calls_returns++;
      for (size_t i = rob_.size(); i-- > 0;) {
        Entry& older = rob_[i];
        if (older.correct && older.needs_redirect && !older.redirect_sent) {
          older.wrong_callret++;
          break;
        }
      }
    }
    if (entry.needs_resolve || entry.resolves_jal) {
      entry.resolve_at =
          now + uint64_t(rng_.range(knobs_["wrong_resolve_min"], knobs_["wrong_resolve_max"]));
    }
    if (entry.needs_resolve) {
      const bool flip = rng_.percent(int(knobs_["wrong_misp"]));
      if (insn.kind == kCond) {
        const bool predicted_taken = pred_next != pc + size;
        entry.taken = flip ? !predicted_taken : predicted_taken;
        entry.next = entry.taken ? insn.target : pc + size;
      } else {
        entry.taken = true;
        entry.next = flip ? random_code_pc() : pred_next;
      }
      if (entry.next != pred_next) {
        entry.mispredicted = true;
        entry.needs_redirect = true;
        entry.cause = kCauseBranch;
        entry.redirect_at = entry.resolve_at;
      }
    } else if (entry.resolves_jal) {
      entry.taken = true;
      entry.next = insn.target;
    }
  }
  rob_.push_back(entry);

  // Expect the next instruction of this block or the first of the next one
  prev_ = lane;
  prev_valid_ = true;
  if (lane.fault) {
    expect_pc_known_ = false;
    expect_new_block_ = true;
    expect_id_known_ = false;
  } else if (lane.last) {
    expect_pc_known_ = true;
    expect_pc_ = pred_next;
    expect_new_block_ = true;
    expect_id_known_ = true;
    expect_id_ = uint8_t((lane.id + 1) & 63);
    expect_off_ = 0;
    expect_straddle_ = straddle;
  } else {
    expect_pc_known_ = true;
    expect_pc_ = pc + size;
    expect_new_block_ = false;
  }
}

}  // namespace tb
