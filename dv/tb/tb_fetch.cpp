// Instruction cache and ITLB model

#include "tb_fetch.h"

namespace tb {

namespace {

uint64_t page_of(uint64_t byte_pc) { return byte_pc >> 12; }

}  // namespace

FetchModel::FetchModel(const Program& program, const Knobs& knobs, Rng& rng, Failure& failure)
    : program_(program), knobs_(knobs), rng_(rng), failure_(failure) {
  // Unmap the pages named by the mask, counted from the image's first page
  const uint64_t first = page_of(program_.base());
  const uint64_t mask = uint64_t(knobs_["unmap"]);
  for (int i = 0; i < 64; i++) {
    if ((mask >> i) & 1) {
      unmapped_.insert(first + i);
      fault_pages_.insert(first + i);
    }
  }
}

void FetchModel::reset() {
  queue_.clear();
  killed_.clear();
  kill_pending_ = false;
  kill_seen_ = false;
  kill_justified_ = false;
  last_req_waiting_ = false;
  withdrawn_ = false;
  changed_ = false;
}

bool FetchModel::mapped(uint64_t byte_pc) const { return unmapped_.count(page_of(byte_pc)) == 0; }

void FetchModel::map(uint64_t cycle, uint64_t byte_pc) {
  const uint64_t page = page_of(byte_pc);
  const int64_t delay = knobs_["remap_delay"];
  if (unmapped_.erase(page) && delay > 0) {
    remap_at_[page] = cycle + uint64_t(rng_.range(delay / 8 + 1, delay));
  }
}

void FetchModel::form(Request& request) {
  request.formed = true;
  request.err = false;
  request.err_parcel = 0;
  int first_bad = 16;

  // Find the first parcel of an unmapped page, or draw a random fault
  for (int i = 0; i < 16; i++) {
    if (!mapped(request.pc + 2 * i)) {
      first_bad = i;
      break;
    }
  }
  if (first_bad == 16 && rng_.per_10k(int(knobs_["fault_rate"]))) {
    first_bad = int(rng_.range(0, 15));
  }

  // Fill valid parcels from the image and the rest with noise
  for (int i = 0; i < 16; i++) {
    request.parcels[i] = i < first_bad ? program_.parcel(request.pc + 2 * i) : uint16_t(rng_.next());
  }
  if (first_bad < 16) {
    request.err = true;
    request.err_parcel = uint8_t(first_bad);
    stats_.error_responses++;
  }
}

void FetchModel::drive(uint64_t cycle, bool accept, DutInputs& in) {
  in.fetch_req_ready = accept && rng_.percent(int(knobs_["req_ready"]));
  in.prefetch_ready = rng_.percent(int(knobs_["prefetch_ready"]));
  in.fetch_rsp_valid = false;
  if (!queue_.empty() && queue_.front().ready <= cycle) {
    Request& head = queue_.front();
    if (!head.formed) form(head);
    in.fetch_rsp_valid = true;
    for (int i = 0; i < 16; i++) in.parcels[i] = head.parcels[i];
    in.fetch_err = head.err;
    in.fetch_err_parcel = head.err_parcel;
  } else {
    for (int i = 0; i < 16; i++) in.parcels[i] = uint16_t(rng_.next());
    in.fetch_err = rng_.percent(50);
    in.fetch_err_parcel = uint8_t(rng_.range(0, 15));
  }
}

void FetchModel::observe(uint64_t cycle, const DutInputs& in, const DutOutputs& out,
                         const BlockTracker& blocks) {
  kill_seen_ = out.fetch_kill;
  kill_justified_ = false;
  killed_.clear();

  // Discard every request on a kill
  if (out.fetch_kill) {
    stats_.kills++;
    if (out.fetch_req_valid) failure_.fail(cycle, "ftq", "fetch request offered in a kill cycle");
    if (out.fetch_rsp_ready) failure_.fail(cycle, "ftq", "fetch response taken in a kill cycle");
    if (kill_pending_) kill_justified_ = true;
    kill_pending_ = false;
    for (const Request& request : queue_) killed_.push_back(request.serial);
    stats_.killed += queue_.size();
    queue_.clear();
  }

  // Take the response of this cycle
  if (!out.fetch_kill && in.fetch_rsp_valid && out.fetch_rsp_ready) {
    const Request& head = queue_.front();
    responses_[head.serial] = std::make_pair(head.err, int(head.err_parcel));
    if (responses_.size() > 4096) responses_.erase(responses_.begin());
    response_serial_ = head.serial;
    response_cycle_ = cycle;
    queue_.pop_front();
    stats_.responses++;
  }

  // Accept a request for a live block
  if (!out.fetch_kill && out.fetch_req_valid && in.fetch_req_ready) {
    const uint64_t pc = from_port(out.fetch_req_pc);
    const Block* block = blocks.find(out.fetch_req_id);
    Request request;
    request.pc = pc;
    request.id = out.fetch_req_id;
    request.accepted = cycle;
    if (block == nullptr) {
      failure_.fail(cycle, "ftq", "fetch request for block " + std::to_string(out.fetch_req_id) +
                                      ", which is not live");
    } else if (block->start != pc) {
      failure_.fail(cycle, "ftq", "fetch request for block " + std::to_string(out.fetch_req_id) +
                                      " names pc " + hex(pc) + ", the block starts at " +
                                      hex(block->start));
    } else {
      request.serial = block->serial;
    }
    const bool miss = rng_.percent(int(knobs_["miss_rate"]));
    const uint64_t latency = miss ? uint64_t(rng_.range(knobs_["miss_min"], knobs_["miss_max"]))
                                  : uint64_t(knobs_["hit_latency"]);
    if (miss) stats_.misses++;
    request.ready = std::max(cycle + latency, queue_.empty() ? 0 : queue_.back().ready);
    queue_.push_back(request);
    stats_.requests++;
  }

  // Count prefetch hints
  if (out.prefetch_valid && in.prefetch_ready) stats_.prefetches++;

  // Check that a request offered last cycle and not taken is still offered unchanged
  if (last_req_waiting_ && !out.fetch_kill) {
    if (!out.fetch_req_valid) {
      withdrawn_ = true;
    } else if (from_port(out.fetch_req_pc) != last_req_pc_ || out.fetch_req_id != last_req_id_) {
      changed_ = true;
    }
  }
  last_req_waiting_ = out.fetch_req_valid && !in.fetch_req_ready && !out.fetch_kill;
  last_req_pc_ = from_port(out.fetch_req_pc);
  last_req_id_ = out.fetch_req_id;
}

void FetchModel::flushed(uint64_t cycle, const std::vector<Block>& removed) {
  flush_this_cycle_ = true;
  bool hit = false;
  for (const Block& block : removed) {
    for (const Request& request : queue_) {
      if (request.serial == block.serial) hit = true;
    }
    for (uint64_t serial : killed_) {
      if (serial == block.serial) hit = true;
    }
  }
  if (!hit) return;
  if (kill_seen_) {
    kill_justified_ = true;
  } else {
    kill_pending_ = true;
    kill_due_ = cycle + 1;
  }
}

void FetchModel::end_cycle(uint64_t cycle) {
  // Check the kill against the flushes that need one
  if (kill_seen_ && !kill_justified_) {
    failure_.fail(cycle, "ftq",
                  "fetch_kill_o without a flush that removed a block with an outstanding request");
  }
  if (kill_pending_ && kill_due_ < cycle) {
    failure_.fail(cycle, "ftq",
                  "a flush removed a block with an outstanding request and no kill followed");
  }

  // Check that an offered request was held, unless a kill or flush allowed a withdrawal
  if ((withdrawn_ || changed_) && !flush_this_cycle_ && !flush_last_cycle_) {
    failure_.fail(cycle, "ftq",
                  withdrawn_ ? "fetch request withdrawn without a kill or flush"
                             : "fetch request payload changed before it was accepted");
  }
  withdrawn_ = false;
  changed_ = false;
  flush_last_cycle_ = flush_this_cycle_;
  flush_this_cycle_ = false;

  // Unmap pages again once their remap delay has passed
  for (auto it = remap_at_.begin(); it != remap_at_.end();) {
    if (it->second <= cycle) {
      unmapped_.insert(it->first);
      stats_.remaps++;
      it = remap_at_.erase(it);
    } else {
      ++it;
    }
  }
}

}  // namespace tb
