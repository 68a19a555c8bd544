// Behavioural front end that stands in for the design to check the harness itself

#include <deque>
#include <map>
#include <vector>

#include "tb_dut.h"
#include "tb_env.h"
#include "tb_program.h"

namespace tb {

namespace {

constexpr int kSweepCycles = 256;

class StubDut : public Dut {
 public:
  StubDut(const Program& program, const Knobs& knobs, uint64_t seed)
      : program_(program), knobs_(knobs), rng_(seed ^ 0x5bd1e995) {}

  const DutOutputs& evaluate(const DutInputs& in) override {
    in_ = in;
    out_ = DutOutputs();
    trace_now_ = ol::Trace();
    if (!in.rst_n || sweep_ < kSweepCycles) return out_;
    out_.trace = trace_reg_;

    // Act on the back-end transfers registered last cycle
    effective_ = in;
    effective_.redir_valid = held_.redir_valid;
    effective_.redir = held_.redir;
    for (int i = 0; i < 2; i++) {
      effective_.resolve_valid[i] = held_.resolve_valid[i];
      effective_.resolve[i] = held_.resolve[i];
    }
    for (int i = 0; i < 4; i++) {
      effective_.commit_valid[i] = held_.commit_valid[i];
      effective_.commit[i] = held_.commit[i];
    }
    const DutInputs& now = effective_;

    // Open every port
    out_.redir_ready = true;
    out_.resolve_ready = true;
    out_.commit_ready = true;
    out_.csr_req_ready = !csr_waiting_;
    out_.csr_rsp_valid = csr_waiting_;
    out_.csr_rdata = csr_rdata_;
    out_.csr_err = csr_err_;

    // Offer the oldest unrequested block, or kill
    const bool bug = cycle_ >= uint64_t(knobs_["stub_bug_at"]);
    const int64_t bug_kind = knobs_["stub_bug"];
    out_.fetch_kill = kill_;
    if (!kill_) {
      for (const Block& block : blocks_) {
        if (!block.requested) {
          out_.fetch_req_valid = true;
          out_.fetch_req_pc = to_port(block.start + (bug && bug_kind == 5 ? 2 : 0));
          out_.fetch_req_id = block.id;
          break;
        }
      }
      out_.fetch_rsp_ready = rng_.percent(90);
    }

    // Offer up to four formed instructions in block order
    int lane = 0;
    for (const Block& block : blocks_) {
      if (!block.formed) break;
      size_t i = block.delivered;
      while (i < block.insns.size() && lane < 4) {
        out_.dec_valid[lane] = true;
        out_.dec[lane] = block.insns[i];
        if (bug && !bug_done_) {
          // Plant one fault in the delivered stream
          if (bug_kind == 1 && lane == 0 && i + 1 < block.insns.size()) {
            out_.dec[lane] = block.insns[i + 1];
            bug_done_ = true;
          } else if (bug_kind == 2) {
            out_.dec[lane].insn ^= 0x100;
            bug_done_ = true;
          } else if (bug_kind == 3 && !out_.dec[lane].last) {
            out_.dec[lane].pred_target += 2;
            bug_done_ = true;
          }
        }
        lane++;
        i++;
      }
      if (i < block.insns.size() || lane == 4) break;
    }

    // Report the flush of a back-end redirect
    if (now.redir_valid) {
      trace_now_.flush.valid = true;
      trace_now_.flush.src = ol::kSrcBackend;
      trace_now_.flush.id = now.redir.id;
      trace_now_.flush.whole = now.redir.cut_before && now.redir.off == 0;
    }

    // Retire the oldest block when it is complete
    const bool early = bug && bug_kind == 4 && !bug_done_ && blocks_.size() > 1 &&
                       blocks_.front().committed > 0 && blocks_.front().committed < blocks_.front().len;
    if (early) bug_done_ = true;
    if (early || (!blocks_.empty() && blocks_.front().committed >= blocks_.front().len &&
                  blocks_.front().formed_len_known)) {
      trace_now_.retire_valid = true;
      trace_now_.retire_id = blocks_.front().id;
    }

    // Allocate a block at S1
    if (stall_ == 0 && !now.redir_valid && blocks_.size() < 32) {
      plan_ = predict(pc_);
      trace_now_.s1_valid = true;
      trace_now_.s1_id = next_id_;
      trace_now_.s1_pc = to_port(pc_);
      plan_valid_ = true;
    } else {
      plan_valid_ = false;
    }
    return out_;
  }

  void tick() override {
    const DutInputs& in = effective_;
    cycle_++;
    if (!in_.rst_n) {
      reset();
      return;
    }
    counters_[0x1c8]++;
    if (sweep_ < kSweepCycles) {
      sweep_++;
      return;
    }

    // Register the back-end transfers and the trace of this cycle
    held_ = in_;
    trace_reg_ = trace_now_;

    // Answer the CSR port with zeros
    if (csr_waiting_ && in.csr_rsp_ready) csr_waiting_ = false;
    if (in_.csr_req_valid && out_.csr_req_ready) {
      csr_waiting_ = true;
      csr_rdata_ = counters_[in.csr_req.addr];
      csr_err_ = in.csr_req.addr == 0x20 || (in.csr_req.addr & 7) != 0;
    }

    // Count the events the harness compares
    if (out_.fetch_req_valid && in.fetch_req_ready && !out_.fetch_kill) counters_[0x170]++;
    for (int i = 0; i < 4; i++) counters_[0x1c0] += in.commit_valid[i];
    if (in.redir_valid && in.redir.cause == 0) {
      const uint8_t kind = in.redir.kind;
      const uint16_t addr = kind == kCond ? 0x198
                            : (kind == kIjmp || kind == kIcall) ? 0x1a0
                            : (kind == kRet || kind == kRetcall) ? 0x1a8
                                                                 : 0x1b0;
      counters_[addr]++;
    }

    // Retire
    if (trace_now_.retire_valid) blocks_.pop_front();

    // Take fetch transfers before the redirect removes blocks
    bool killed_now = kill_;
    kill_ = false;
    if (killed_now) {
      outstanding_.clear();
      for (Block& block : blocks_) {
        if (block.requested && !block.have_rsp) block.requested = false;
      }
    } else {
      if (in.fetch_rsp_valid && out_.fetch_rsp_ready && !outstanding_.empty()) {
        const uint8_t id = outstanding_.front();
        outstanding_.pop_front();
        for (Block& block : blocks_) {
          if (block.id == id && block.requested && !block.have_rsp) {
            block.have_rsp = true;
            form(block, in);
            break;
          }
        }
      }
      if (out_.fetch_req_valid && in.fetch_req_ready) {
        for (Block& block : blocks_) {
          if (block.id == out_.fetch_req_id && !block.requested) {
            block.requested = true;
            outstanding_.push_back(block.id);
            break;
          }
        }
      }
    }

    // Apply the redirect and learn from it
    if (in.redir_valid) {
      learn(in.redir.kind, from_port(in.redir.target), in.redir.taken, in.redir.cut_before,
            in.redir.id, in.redir.off);
      size_t index = 0;
      while (index < blocks_.size() && blocks_[index].id != in.redir.id) index++;
      const bool whole = in.redir.cut_before && in.redir.off == 0;
      if (index < blocks_.size()) {
        if (!whole) {
          Block& block = blocks_[index];
          const int size = in.redir.rvc ? 1 : 2;
          block.len = in.redir.off + (in.redir.cut_before ? 0 : size);
          block.formed_len_known = true;
          std::vector<DecodeLane> kept;
          for (const DecodeLane& lane : block.insns) {
            if (lane.off < block.len) kept.push_back(lane);
          }
          block.insns = kept;
          if (block.delivered > block.insns.size()) block.delivered = block.insns.size();
        }
        const size_t first = whole ? index : index + 1;
        for (size_t i = first; i < blocks_.size(); i++) {
          if (blocks_[i].requested && !blocks_[i].have_rsp) kill_ = true;
          if (kill_ && cycle_ >= uint64_t(knobs_["stub_bug_at"]) && knobs_["stub_bug"] == 6) {
            kill_ = false;
          }
        }
        blocks_.erase(blocks_.begin() + long(first), blocks_.end());
      }
      pc_ = from_port(in.redir.target);
      next_id_ = uint8_t((in.redir.id + (whole ? 0 : 1)) & 63);
      stall_ = cycle_ >= uint64_t(knobs_["stub_bug_at"]) && knobs_["stub_bug"] == 7 ? 1 : 0;
    }

    // Learn from the resolutions
    for (int i = 0; i < 2; i++) {
      if (in.resolve_valid[i]) {
        learn(in.resolve[i].kind, from_port(in.resolve[i].target), in.resolve[i].taken, false,
              in.resolve[i].id, in.resolve[i].off);
      }
    }

    // Count committed parcels per block
    for (int i = 0; i < 4; i++) {
      if (!in.commit_valid[i]) continue;
      for (Block& block : blocks_) {
        if (block.id == in.commit[i].id) {
          block.committed = in.commit[i].off + (in.commit[i].rvc ? 1 : 2);
          if (in.commit[i].last) block.formed_len_known = true;
        }
      }
    }

    // Deliver
    if (in.dec_ready && !in.redir_valid) {
      int taken = 0;
      for (int lane = 0; lane < 4; lane++) taken += out_.dec_valid[lane];
      for (Block& block : blocks_) {
        while (taken > 0 && block.delivered < block.insns.size()) {
          block.delivered++;
          taken--;
        }
        if (taken == 0) break;
      }
    }

    // Allocate the planned block
    if (plan_valid_ && !in.redir_valid) {
      Block block = plan_;
      block.id = next_id_;
      blocks_.push_back(block);
      next_id_ = uint8_t((next_id_ + 1) & 63);
      pc_ = block.next;
    }
    if (stall_ > 0 && !in.redir_valid) stall_--;
  }

 private:
  struct Block {
    uint8_t id = 0;
    uint64_t start = 0;
    int len = 16;
    bool taken = false;
    uint64_t next = 0;
    bool requested = false;
    bool have_rsp = false;
    bool formed = false;
    bool formed_len_known = false;
    std::vector<DecodeLane> insns;
    size_t delivered = 0;
    int committed = 0;
  };

  struct Learned {
    bool taken = false;
    uint64_t target = 0;
  };

  void reset() {
    held_ = DutInputs();
    trace_reg_ = ol::Trace();
    blocks_.clear();
    outstanding_.clear();
    sweep_ = 0;
    kill_ = false;
    stall_ = 0;
    pc_ = from_port(in_.reset_pc);
    next_id_ = 0;
    csr_waiting_ = false;
    counters_.clear();
  }

  void learn(uint8_t kind, uint64_t target, bool taken, bool cut_before, uint8_t id, uint8_t off) {
    if (cut_before || kind == kNone) return;
    for (const Block& block : blocks_) {
      if (block.id == id) {
        Learned& entry = table_[block.start + 2 * off];
        entry.taken = taken;
        entry.target = target;
      }
    }
  }

  // Walk the image from a start address and predict one block
  Block predict(uint64_t start) {
    Block block;
    block.start = start;
    int parcel = 0;
    block.len = 16;
    block.next = start + 32;
    while (parcel < 16) {
      const uint64_t pc = start + 2 * parcel;
      const Insn insn = program_.insn_at(pc);
      const int size = insn.size / 2;
      if (parcel + size > 16) {
        block.len = parcel;
        block.next = pc;
        break;
      }
      bool taken = false;
      uint64_t target = 0;
      if (insn.kind == kJal || insn.kind == kCall) {
        taken = true;
        target = insn.target;
      } else if (insn.kind != kNone) {
        auto found = table_.find(pc);
        if (found != table_.end() && found->second.taken) {
          taken = true;
          target = found->second.target;
        }
      }
      parcel += size;
      if (taken) {
        block.len = parcel;
        block.taken = true;
        block.next = target;
        break;
      }
      if (parcel == 16) block.next = start + 32;
    }
    return block;
  }

  // Split a response into instructions up to the block length
  void form(Block& block, const DutInputs& in) {
    block.formed = true;
    int parcel = 0;
    while (parcel < block.len) {
      const uint64_t pc = block.start + 2 * parcel;
      DecodeLane lane;
      lane.pc = to_port(pc);
      lane.id = block.id;
      lane.off = uint8_t(parcel);
      const uint16_t low = in.parcels[parcel];
      const bool rvc = (low & 3) != 3;
      const int size = rvc ? 1 : 2;
      lane.rvc = rvc;
      const bool faulty = in.fetch_err && in.fetch_err_parcel < parcel + size;
      if (faulty) {
        lane.fault = true;
        lane.last = true;
        lane.insn = 0;
        lane.pred_target = to_port(pc + 2 * size);
        block.insns.push_back(lane);
        block.len = parcel + size;
        break;
      }
      lane.insn = rvc ? low : uint32_t(low) | (uint32_t(in.parcels[parcel + 1]) << 16);
      parcel += size;
      lane.last = parcel >= block.len;
      lane.pred_taken = lane.last && block.taken;
      lane.pred_target = to_port(lane.pred_taken ? block.next : pc + 2 * size);
      block.insns.push_back(lane);
    }
  }

  const Program& program_;
  const Knobs& knobs_;
  Rng rng_;
  DutInputs in_;
  DutInputs held_;
  DutInputs effective_;
  DutOutputs out_;
  ol::Trace trace_now_;
  ol::Trace trace_reg_;
  std::deque<Block> blocks_;
  std::deque<uint8_t> outstanding_;
  std::map<uint64_t, Learned> table_;
  int sweep_ = 0;
  bool kill_ = false;
  int stall_ = 0;
  uint64_t pc_ = 0;
  uint8_t next_id_ = 0;
  Block plan_;
  bool plan_valid_ = false;
  bool csr_waiting_ = false;
  uint64_t csr_rdata_ = 0;
  bool csr_err_ = false;
  std::map<uint16_t, uint64_t> counters_;
  uint64_t cycle_ = 0;
  bool bug_done_ = false;
};

}  // namespace

std::unique_ptr<Dut> make_stub_dut(const Program& program, const Knobs& knobs, uint64_t seed) {
  return std::unique_ptr<Dut>(new StubDut(program, knobs, seed));
}

}  // namespace tb
