// Direction accuracy bound on the committed path

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <filesystem>
#include <fstream>
#include <map>
#include <sstream>
#include <string>
#include <unordered_map>
#include <vector>

#include "ol_model.h"
#include "ol_predictors.h"
#include "tb_env.h"
#include "tb_program.h"

namespace {

using ol::kTageTables;

constexpr int kRingBits = 1024;
constexpr uint64_t kWarmup = 50000;
constexpr int kAgingCount = 1024;
constexpr int kScThrReset = 16;

// Predictor sizes and rules of one run
struct Config {
  std::string name;
  int row_bits = 9;  // rows per tagged table, two entries (slots) each
  int hist[kTageTables] = {8, 16, 32, 64, 128, 256};
  int tag_bits[kTageTables] = {9, 9, 10, 10, 11, 12};
  int bim_bits = 0;   // 0 is the design's bimodal, else 2^bim_bits blocks with own hysteresis
  int sc_bits = 8;    // corrector rows
  int delay = 0;      // blocks between a prediction and its training
  bool loop = true;
  bool sc = true;
  int sc_thr = 0;     // 0 is the adaptive threshold, else a fixed one

  // Candidate changes, all off in the design's rules
  int alt_counters = 0;   // adaptive use-alt-on-new counters (4 bits), 0 is the fixed rule
  bool path_index = false;  // path history in the row hash
  bool tag_skew = false;    // tag folds of widths W and W - 3, apart from the row fold
  int allocations = 1;      // entries allocated on a misprediction
  int aging = kAgingCount;  // slots without a free entry between aging passes
};

// Folded history of length `length` into `width` bits, updated with every pushed bit
struct Fold {
  int length = 0;
  int width = 1;
  uint32_t value = 0;

  void push(bool incoming, bool outgoing) {
    value = (value << 1) | uint32_t(incoming);
    value ^= uint32_t(outgoing) << (length % width);
    value ^= value >> width;
    value &= (uint32_t(1) << width) - 1;
  }
};

// Global history ring, path history and the folds of every table
struct History {
  uint8_t ring[kRingBits] = {};
  unsigned head = 0;
  uint16_t path = 0;
  std::vector<Fold> folds;

  int add_fold(int length, int width) {
    folds.push_back(Fold{length, width, 0});
    return int(folds.size()) - 1;
  }

  // Bit h[k], k = 0 the newest
  bool bit(int k) const { return ring[(head + kRingBits - 1 - unsigned(k)) % kRingBits]; }

  void push(bool taken) {
    for (Fold& fold : folds) fold.push(taken, bit(fold.length - 1));
    ring[head] = taken;
    head = (head + 1) % kRingBits;
  }

  void push_path(unsigned bits) { path = uint16_t((path << 2) | (bits & 3)); }
};

struct BtbBlock {
  uint8_t len = ol::kBlockParcels;
  ol::SlotInfo slot[2];
};

struct BranchCount {
  uint64_t executed = 0;
  uint64_t misses = 0;
};

struct Result {
  uint64_t cond = 0;
  uint64_t misses = 0;
  std::unordered_map<uint64_t, BranchCount> by_pc;
};

// Direction predictors of one configuration, run block by block on a committed path
class Bound {
 public:
  explicit Bound(const Config& config) : config_(config) {
    rows_ = 1 << config.row_bits;
    for (int t = 0; t < kTageTables; t++) {
      table_[t].assign(size_t(rows_), ol::TageLine{});
      for (auto& line : table_[t]) {
        for (auto& entry : line.entry) entry.ctr = 3;
      }
      int width = config.tag_bits[t];
      row_fold_[t] = history_.add_fold(config.hist[t], config.row_bits);
      tag_fold_[t][0] = history_.add_fold(config.hist[t], width);
      tag_fold_[t][1] = history_.add_fold(config.hist[t], config.tag_skew ? width - 3 : width - 1);
    }
    bim_entries_ = config.bim_bits ? (2 << config.bim_bits) : 8192;
    bim_pred_.assign(size_t(bim_entries_), 0);
    bim_hyst_.assign(size_t(config.bim_bits ? bim_entries_ : 2048), 1);
    sc_.assign(size_t(1) << config.sc_bits, 0);
    alt_.assign(size_t(std::max(config.alt_counters, 1)), 8);
    sc_thr_ = config.sc_thr ? config.sc_thr : kScThrReset;
  }

  // Check the row and tag hashes against the model's on the design sizes
  bool check_hashes() const {
    return config_.row_bits == 9 && !config_.path_index && !config_.tag_skew &&
           std::equal(config_.hist, config_.hist + kTageTables, ol::kTageHistLen) &&
           std::equal(config_.tag_bits, config_.tag_bits + kTageTables, ol::kTageTagBits);
  }

  Result run(const tb::Program& program, std::string* error);

  // Block starts that hold a branch slot
  size_t branch_blocks() const {
    return size_t(std::count_if(btb_.begin(), btb_.end(), [](const auto& block) { return block.second.slot[0].valid; }));
  }

 private:
  uint32_t bim_index(uint64_t start, int slot) const {
    if (!config_.bim_bits) return uint32_t(ol::bim_block_of(start)) << 1 | uint32_t(slot);
    uint64_t mask = (uint64_t(1) << config_.bim_bits) - 1;
    return uint32_t(((start ^ (start >> config_.bim_bits)) & mask) << 1 | uint64_t(slot));
  }
  uint32_t bim_hyst_index(uint32_t index) const { return config_.bim_bits ? index : index >> 2; }
  uint32_t sc_row(uint64_t start) const {
    if (config_.sc_bits == 8) return ol::sc_row_of(start);
    uint64_t mask = (uint64_t(1) << config_.sc_bits) - 1;
    return uint32_t((start ^ (start >> config_.sc_bits) ^ (start >> (2 * config_.sc_bits))) & mask);
  }

  void index(uint64_t start, ol::TageMeta* meta) const;
  ol::TagePick pick(const ol::Meta& meta, int slot, uint64_t start) const;
  ol::TageLine train(int table, const ol::Update& update, const ol::TageLine& current) const;
  int aging_steps(const ol::Update& update) const;
  void apply(const ol::Update& update);

  Config config_;
  int rows_ = 0;
  std::vector<ol::TageLine> table_[kTageTables];
  int row_fold_[kTageTables] = {};
  int tag_fold_[kTageTables][2] = {};
  History history_;
  int bim_entries_ = 0;
  std::vector<uint8_t> bim_pred_;
  std::vector<uint8_t> bim_hyst_;
  std::vector<uint32_t> sc_;
  std::vector<int> alt_;
  int sc_thr_ = kScThrReset;
  int aging_ = 0;
  ol::LoopTable loop_;
  std::unordered_map<uint64_t, BtbBlock> btb_;
  std::deque<std::pair<ol::Update, uint64_t>> pending_;
};

// Rows and tags of the six tables, the design's hashes widened to the configured sizes
void Bound::index(uint64_t start, ol::TageMeta* meta) const {
  const uint32_t row_mask = uint32_t(rows_ - 1);
  for (int t = 0; t < kTageTables; t++) {
    int width = config_.tag_bits[t];
    int pc_width = std::max(width, 12);
    uint64_t pc_mask = (uint64_t(1) << pc_width) - 1;
    uint32_t row = uint32_t((start & row_mask) ^ ((start >> config_.row_bits) & row_mask)) ^
                   history_.folds[size_t(row_fold_[t])].value;
    if (config_.path_index) {
      int bits = std::min(config_.hist[t], 16);
      uint32_t path = uint32_t(history_.path) & ((1u << bits) - 1);
      row ^= (path << (t % 4)) ^ (path >> (config_.row_bits - t % 4));
    }
    uint32_t tag = uint32_t((start & pc_mask) ^ ((start >> pc_width) & pc_mask)) ^
                   history_.folds[size_t(tag_fold_[t][0])].value ^
                   (history_.folds[size_t(tag_fold_[t][1])].value << 1);
    meta->row[t] = uint16_t(row & row_mask);
    meta->tag[t] = uint16_t(tag & ((1u << width) - 1));
  }
}

// The model's pick, or the pick with adaptive use-alt-on-new counters
ol::TagePick Bound::pick(const ol::Meta& meta, int slot, uint64_t start) const {
  bool bim_pred = (meta.bim_pred >> slot) & 1;
  bool bim_hyst = (meta.bim_hyst >> slot) & 1;
  ol::TagePick pick = ol::tage_pick(meta.tage, slot, bim_pred, bim_hyst);
  if (config_.alt_counters == 0 || pick.provider == 0) return pick;
  pick.use_alt = pick.use_alt && alt_[size_t(start % uint64_t(config_.alt_counters))] >= 8;
  pick.dir = pick.use_alt ? pick.alt_dir : pick.prov_dir;
  return pick;
}

// Training of one tagged table, the model's rules with the candidate allocation and pick
ol::TageLine Bound::train(int table, const ol::Update& update, const ol::TageLine& current) const {
  if (config_.alt_counters == 0 && config_.allocations == 1) return ol::tage_train(table, update, current);
  ol::TageLine line = current;
  const ol::Meta& meta = update.meta;
  for (int s = 0; s < 2; s++) {
    if (!((update.cond_valid >> s) & 1)) continue;
    bool taken = (update.cond_taken >> s) & 1;
    ol::TagePick p = pick(meta, s, update.start);
    ol::TageEntry& entry = line.entry[s];
    auto step = [](int value, bool up, int high) { return up ? std::min(value + 1, high) : std::max(value - 1, 0); };
    if (p.provider != 0 && table == p.provider - 1 && entry.tag == meta.tage.tag[table]) {
      entry.ctr = uint8_t(step(entry.ctr, taken, 7));
      if (p.prov_dir != p.alt_dir) entry.u = uint8_t(step(entry.u, p.prov_dir == taken, 3));
    }
    if (p.use_alt && p.alt != 0 && table == p.alt - 1 && entry.tag == meta.tage.tag[table]) {
      entry.ctr = uint8_t(step(entry.ctr, taken, 7));
    }
    if (p.dir != taken && p.provider != kTageTables) {
      int found = 0;
      bool chosen = false;
      for (int t = p.provider; t < kTageTables && found < config_.allocations; t++) {
        if (meta.tage.u[s][t] != 0) continue;
        found++;
        chosen |= t == table;
      }
      if (chosen) {
        entry.tag = meta.tage.tag[table];
        entry.ctr = taken ? 4 : 3;
        entry.u = 0;
      } else if (found == 0 && table >= p.provider) {
        entry.u = uint8_t(step(entry.u, false, 3));
      }
    }
  }
  return line;
}

int Bound::aging_steps(const ol::Update& update) const {
  if (config_.alt_counters == 0) return ol::tage_aging_steps(update);
  int steps = 0;
  for (int s = 0; s < 2; s++) {
    if (!((update.cond_valid >> s) & 1)) continue;
    bool taken = (update.cond_taken >> s) & 1;
    ol::TagePick p = pick(update.meta, s, update.start);
    if (p.dir == taken || p.provider == kTageTables) continue;
    bool free = false;
    for (int t = p.provider; t < kTageTables; t++) free |= update.meta.tage.u[s][t] == 0;
    steps += !free;
  }
  return steps;
}

// Train the tagged tables, the bimodal and the corrector from one update
void Bound::apply(const ol::Update& update) {
  for (int t = 0; t < kTageTables; t++) {
    ol::TageLine& line = table_[t][update.meta.tage.row[t]];
    line = train(t, update, line);
  }
  aging_ += aging_steps(update);
  if (aging_ >= config_.aging) {
    aging_ -= config_.aging;
    for (auto& table : table_) {
      for (auto& line : table) line = ol::tage_age(line);
    }
  }
  for (int s = 0; s < 2; s++) {
    if (!((update.cond_valid >> s) & 1)) continue;
    bool taken = (update.cond_taken >> s) & 1;
    uint32_t index = bim_index(update.start, s);
    int counter = bim_pred_[index] * 2 + bim_hyst_[bim_hyst_index(index)];
    counter = taken ? std::min(counter + 1, 3) : std::max(counter - 1, 0);
    bim_pred_[index] = uint8_t(counter >> 1);
    bim_hyst_[bim_hyst_index(index)] = uint8_t(counter & 1);
  }
  if (config_.sc && ol::sc_named(update)) {
    uint32_t& line = sc_[sc_row(update.start)];
    line = ol::sc_train(update, line);
  }
}

// Walk the committed path block by block: predict each block, follow the path to its end, push
// the history the design's flush would leave, and train after the configured delay
Result Bound::run(const tb::Program& program, std::string* error) {
  Result result;
  const std::vector<uint64_t>& path = program.path();
  const bool check = check_hashes();
  size_t i = 0;
  uint64_t blocks = 0;
  while (i < path.size()) {
    const uint64_t start_byte = path[i];
    const uint64_t start = tb::to_port(start_byte);
    BtbBlock& btb = btb_[start_byte];
    const BtbBlock desc = btb;

    // Read the bimodal and tagged tables
    ol::Update update;
    update.start = start;
    update.slot[0] = desc.slot[0];
    update.slot[1] = desc.slot[1];
    ol::Meta& meta = update.meta;
    meta.tage_read = true;
    index(start, &meta.tage);
    if (check && blocks < 20000) {
      ol::TableIndex expected = ol::table_index(start, history_.ring, kRingBits, history_.head, history_.path);
      for (int t = 0; t < kTageTables; t++) {
        if (expected.tage_row[t] != meta.tage.row[t] || expected.tage_tag[t] != meta.tage.tag[t]) {
          *error = "table " + std::to_string(t) + " row or tag differs from the model's hash at block " +
                   tb::hex(start_byte);
          return result;
        }
      }
    }
    for (int s = 0; s < 2; s++) {
      uint32_t bim = bim_index(start, s);
      meta.bim_pred |= uint8_t(bim_pred_[bim] << s);
      meta.bim_hyst |= uint8_t(bim_hyst_[bim_hyst_index(bim)] << s);
      for (int t = 0; t < kTageTables; t++) {
        const ol::TageEntry& entry = table_[t][meta.tage.row[t]].entry[s];
        meta.tage.hit[s][t] = entry.tag == meta.tage.tag[t];
        meta.tage.ctr[s][t] = entry.ctr;
        meta.tage.u[s][t] = entry.u;
      }
    }

    // Pick the TAGE, loop and corrector directions of the conditional slots
    uint8_t dir = 0;
    ol::TagePick picks[2];
    for (int s = 0; s < 2; s++) {
      if (!desc.slot[s].valid || desc.slot[s].kind != ol::kBrCond) continue;
      picks[s] = pick(meta, s, start);
      meta.tage_dir |= uint8_t(picks[s].dir << s);
    }
    dir = meta.tage_dir;
    int match = config_.loop ? loop_.search(ol::loop_tag_of(start)) : -1;
    if (match >= 0) {
      const ol::LoopEntry& entry = loop_.entry[match];
      const ol::SlotInfo& slot = desc.slot[entry.slot];
      if (slot.valid && slot.kind == ol::kBrCond) {
        meta.loop.hit = true;
        meta.loop.idx = uint8_t(match);
        meta.loop.slot = entry.slot;
        meta.loop.iter = entry.iter;
        if (entry.conf == 3) {
          meta.loop.used = true;
          bool loop_dir = ol::loop_direction(entry, entry.iter);
          dir = uint8_t((dir & ~(1u << entry.slot)) | (unsigned(loop_dir) << entry.slot));
        }
      }
    }
    uint32_t sc_line = 0;
    if (config_.sc) {
      meta.sc.read = true;
      meta.sc.row = uint8_t(sc_row(start));
      sc_line = sc_[sc_row(start)];
    }
    for (int s = 0; s < 2 && config_.sc; s++) {
      if (!desc.slot[s].valid || desc.slot[s].kind != ol::kBrCond || !picks[s].low_conf) continue;
      if (meta.loop.used && meta.loop.slot == s) continue;
      bool tage_dir = (meta.tage_dir >> s) & 1;
      int counter = ol::sc_field(sc_line, 2 * s + tage_dir);
      meta.sc.used |= uint8_t(1u << s);
      meta.sc.sc_dir |= uint8_t(unsigned(counter >= 0) << s);
      if (ol::sc_reverses(counter, tage_dir, sc_thr_)) {
        meta.sc.reversed |= uint8_t(1u << s);
        dir ^= uint8_t(1u << s);
      }
    }

    // Follow the path to the block's end
    uint8_t hist_cnt = 0;
    uint8_t hist_bits = 0;
    size_t next = i;
    bool taken_end = false;
    bool new_branch = false;
    int end_pos = 0;
    tb::Insn end_insn;
    while (next < path.size()) {
      const uint64_t pc = path[next];
      if (pc < start_byte || pc >= start_byte + 2 * uint64_t(desc.len)) break;
      const tb::Insn insn = program.insn_at(pc);
      const int pos = int((pc - start_byte) / 2);
      const uint64_t after = next + 1 < path.size() ? path[next + 1] : pc + uint64_t(insn.size);
      const bool taken = insn.kind != tb::kNone && after != pc + uint64_t(insn.size);
      const bool warm = next >= kWarmup;
      int slot = -1;
      for (int s = 0; s < 2; s++) {
        if (desc.slot[s].valid && desc.slot[s].pos == pos) slot = s;
      }
      const bool known = slot >= 0 && desc.slot[slot].kind == insn.kind;
      next++;
      if (insn.kind == tb::kCond) {
        const bool predicted = known && ((dir >> slot) & 1);
        const bool miss = predicted != taken;
        if (warm) {
          result.cond++;
          result.misses += miss;
          BranchCount& count = result.by_pc[pc];
          count.executed++;
          count.misses += miss;
        }
        if (known) {
          update.cond_valid |= uint8_t(1u << slot);
          update.cond_taken |= uint8_t(unsigned(taken) << slot);
        }
        if ((known || taken) && hist_cnt < 2) {
          hist_bits |= uint8_t(unsigned(taken) << hist_cnt);
          hist_cnt++;
        }
        if (miss || taken) {
          taken_end = taken;
          new_branch = taken && !known;
          end_pos = pos;
          end_insn = insn;
          break;
        }
      } else if (insn.kind != tb::kNone) {
        taken_end = true;
        new_branch = !known;
        end_pos = pos;
        end_insn = insn;
        break;
      }
    }
    if (next == i) {
      *error = "block at " + tb::hex(start_byte) + " holds no instruction of the path";
      return result;
    }

    // Push the history and path bits of the block
    for (int k = 0; k < hist_cnt; k++) history_.push((hist_bits >> k) & 1);
    if (taken_end) history_.push_path(unsigned((start + unsigned(end_pos)) & 3));

    // Add a taken branch that the block did not hold, with the design's merge rules
    if (new_branch) {
      ol::SlotInfo added;
      added.valid = true;
      added.pos = uint8_t(end_pos);
      added.kind = end_insn.kind;
      added.rvc = end_insn.size == 2;
      if (!added.rvc && end_pos == 15) {
        btb.len = 15;
        for (auto& slot : btb.slot) {
          if (slot.valid && slot.pos >= 15) slot = ol::SlotInfo{};
        }
      } else {
        std::vector<ol::SlotInfo> slots;
        for (const auto& slot : btb.slot) {
          if (slot.valid && slot.pos != end_pos) slots.push_back(slot);
        }
        slots.push_back(added);
        std::sort(slots.begin(), slots.end(),
                  [](const ol::SlotInfo& a, const ol::SlotInfo& b) { return a.pos < b.pos; });
        if (slots.size() == 3) {
          btb.len = slots[2].pos;
          slots.pop_back();
        } else if (end_pos >= btb.len) {
          btb.len = ol::kBlockParcels;
        }
        btb.slot[0] = slots.size() > 0 ? slots[0] : ol::SlotInfo{};
        btb.slot[1] = slots.size() > 1 ? slots[1] : ol::SlotInfo{};
      }
    }

    // Train the loop table and the corrector threshold at once, the arrays after the delay
    if (config_.loop) loop_.train(update);
    for (int s = 0; s < 2 && config_.sc && !config_.sc_thr; s++) {
      if (!((update.cond_valid >> s) & 1) || !((meta.sc.reversed >> s) & 1)) continue;
      bool sc_dir = (meta.sc.sc_dir >> s) & 1;
      bool taken = (update.cond_taken >> s) & 1;
      sc_thr_ = taken == sc_dir ? std::max(sc_thr_ - 1, ol::kScThrMin) : std::min(sc_thr_ + 1, ol::kScThrMax);
    }
    for (int s = 0; s < 2 && config_.alt_counters; s++) {
      if (!((update.cond_valid >> s) & 1) || picks[s].provider == 0) continue;
      int provider = picks[s].provider - 1;
      bool fresh = (meta.tage.ctr[s][provider] == 3 || meta.tage.ctr[s][provider] == 4) &&
                   meta.tage.u[s][provider] == 0;
      if (!fresh || picks[s].prov_dir == picks[s].alt_dir) continue;
      int& counter = alt_[size_t(start % uint64_t(config_.alt_counters))];
      bool taken = (update.cond_taken >> s) & 1;
      counter = picks[s].alt_dir == taken ? std::min(counter + 1, 15) : std::max(counter - 1, 0);
    }
    pending_.emplace_back(update, blocks);
    while (!pending_.empty() && pending_.front().second + uint64_t(config_.delay) <= blocks) {
      apply(pending_.front().first);
      pending_.pop_front();
    }
    blocks++;
    i = next;
  }
  return result;
}

// Configurations by name: the design's sizes, the idealized one, and the candidates
bool make_config(const std::string& spec, Config* config) {
  std::istringstream parts(spec);
  std::string part;
  std::getline(parts, part, '+');
  config->name = spec;
  if (part == "ideal") {
    config->row_bits = 15;
    const int hist[kTageTables] = {8, 19, 46, 111, 266, 640};
    for (int t = 0; t < kTageTables; t++) {
      config->hist[t] = hist[t];
      config->tag_bits[t] = 16;
    }
    config->bim_bits = 15;
    config->sc_bits = 16;
  } else if (part != "design") {
    return false;
  }

  // Apply the modifiers, each name=value or a bare name
  while (std::getline(parts, part, '+')) {
    std::string key = part.substr(0, part.find('='));
    int value = part.find('=') == std::string::npos ? 1 : std::atoi(part.c_str() + part.find('=') + 1);
    if (key == "delay") config->delay = value;
    else if (key == "rows") config->row_bits = value;
    else if (key == "tags") std::fill(config->tag_bits, config->tag_bits + kTageTables, value);
    else if (key == "designtags") std::copy(ol::kTageTagBits, ol::kTageTagBits + kTageTables, config->tag_bits);
    else if (key == "designhist") std::copy(ol::kTageHistLen, ol::kTageHistLen + kTageTables, config->hist);
    else if (key == "hist") {
      // Geometric lengths from 8 to value
      for (int t = 0; t < kTageTables; t++) {
        double ratio = double(t) / double(kTageTables - 1);
        config->hist[t] = int(8.0 * std::pow(double(value) / 8.0, ratio) + 0.5);
      }
    }
    else if (key == "noloop") config->loop = false;
    else if (key == "nosc") config->sc = false;
    else if (key == "scthr") config->sc_thr = value;
    else if (key == "alt") config->alt_counters = value;
    else if (key == "path") config->path_index = true;
    else if (key == "tagskew") config->tag_skew = true;
    else if (key == "alloc") config->allocations = value;
    else if (key == "aging") config->aging = value;
    else return false;
  }
  return true;
}

// Conditional accuracy after the warmup from the design's perf logs, by program
struct DesignRow {
  uint64_t cond = 0;
  uint64_t misses = 0;
  std::vector<std::pair<uint64_t, uint64_t>> branches;
};

std::map<std::string, DesignRow> read_perf_logs(const std::string& folder) {
  std::map<std::string, DesignRow> rows;
  std::error_code code;
  for (const auto& file : std::filesystem::directory_iterator(folder, code)) {
    const std::string name = file.path().filename().string();
    if (name.rfind("perf-", 0) != 0 || file.path().extension() != ".log") continue;
    std::ifstream log(file.path());
    std::string line;
    std::map<std::string, std::string> fields;
    std::vector<std::pair<uint64_t, uint64_t>> branches;
    while (std::getline(log, line)) {
      bool perf = line.rfind("perf: ", 0) == 0;
      bool branch = line.rfind("perf_branch: ", 0) == 0;
      if (!perf && !branch) continue;
      std::istringstream words(line);
      std::string word;
      std::map<std::string, std::string> values;
      words >> word;
      while (words >> word) {
        size_t equal = word.find('=');
        if (equal != std::string::npos) values[word.substr(0, equal)] = word.substr(equal + 1);
      }
      if (perf) fields = values;
      if (branch) {
        branches.emplace_back(std::stoull(values["pc"], nullptr, 16), std::stoull(values["misses"]));
      }
    }
    if (fields["test"].empty() || fields["ctrl"] != "3ff" || rows.count(fields["program"])) continue;
    DesignRow& row = rows[fields["program"]];
    row.cond = std::stoull(fields["cond_warm"]);
    row.misses = std::stoull(fields["cond_warm_miss"]);
    row.branches = branches;
  }
  return rows;
}

std::string percent(uint64_t misses, uint64_t total) {
  if (total == 0) return "n/a";
  char text[16];
  std::snprintf(text, sizeof text, "%.2f%%", 100.0 * double(total - misses) / double(total));
  return text;
}

int usage() {
  std::fprintf(stderr,
               "usage: bound [--logs FOLDER] [--top N] [--config NAME]... PROGRAM...\n"
               "  PROGRAM is a path prefix of NAME.bin, NAME.base and NAME.trace\n"
               "  NAME is design or ideal with +modifiers: delay=N rows=N tags=N designtags designhist\n"
               "  hist=N noloop nosc scthr=N alt=N path tagskew alloc=N aging=N\n");
  return 2;
}

}  // namespace

int main(int argc, char** argv) {
  std::vector<std::string> programs;
  std::vector<Config> configs;
  std::string logs;
  int top = 0;
  for (int a = 1; a < argc; a++) {
    std::string arg = argv[a];
    if (arg == "--logs" && a + 1 < argc) {
      logs = argv[++a];
    } else if (arg == "--top" && a + 1 < argc) {
      top = std::atoi(argv[++a]);
    } else if (arg == "--config" && a + 1 < argc) {
      Config config;
      if (!make_config(argv[++a], &config)) {
        std::fprintf(stderr, "bound: unknown configuration %s\n", argv[a]);
        return usage();
      }
      configs.push_back(config);
    } else if (!arg.empty() && arg[0] == '-') {
      return usage();
    } else {
      programs.push_back(arg);
    }
  }
  if (programs.empty()) return usage();
  if (configs.empty()) {
    for (const char* name : {"design", "ideal"}) {
      Config config;
      make_config(name, &config);
      configs.push_back(config);
    }
  }
  std::map<std::string, DesignRow> design;
  if (!logs.empty()) {
    design = read_perf_logs(logs);
    if (design.empty()) {
      std::fprintf(stderr, "bound: no perf log in %s, run make perf first\n", logs.c_str());
      return 1;
    }
  }

  // Print one row per program, the design's figure first when the logs give it
  std::printf("%-10s %18s", "program", "make perf");
  for (const Config& config : configs) std::printf(" %22s", config.name.c_str());
  std::printf("\n");
  int failures = 0;
  std::map<std::string, std::vector<Result>> results;
  for (const std::string& prefix : programs) {
    tb::Program program;
    std::string error;
    if (!program.load(prefix, &error)) {
      std::fprintf(stderr, "bound: %s\n", error.c_str());
      failures++;
      continue;
    }
    const std::string& name = program.name();
    std::fflush(stdout);
    std::fprintf(stderr, "bound: running %s, %zu instructions\n", name.c_str(), program.path().size());
    std::string shown = "n/a";
    if (!logs.empty()) {
      auto found = design.find(name);
      if (found == design.end()) {
        std::fprintf(stderr, "bound: no perf log of %s at CTRL 0x3ff\n", name.c_str());
        failures++;
      } else {
        shown = percent(found->second.misses, found->second.cond) + " (" + std::to_string(found->second.misses) + ")";
      }
    }
    std::printf("%-10s %18s", name.c_str(), shown.c_str());
    for (const Config& config : configs) {
      Bound bound(config);
      Result result = bound.run(program, &error);
      if (!error.empty()) {
        std::fprintf(stderr, "bound: %s: %s\n", name.c_str(), error.c_str());
        failures++;
        break;
      }
      std::fprintf(stderr, "bound: %s under %s: %zu blocks with branches\n", name.c_str(), config.name.c_str(),
                   bound.branch_blocks());
      std::string text = percent(result.misses, result.cond) + " (" + std::to_string(result.misses) + ")";
      std::printf(" %22s", text.c_str());
      std::fflush(stdout);
      results[name].push_back(std::move(result));
    }
    std::printf("\n");
  }

  // List the branches with the most misses in the design's run, with each configuration's misses
  for (int pass = logs.empty() ? 1 : 0; pass < (logs.empty() ? 2 : 1) && top > 0; pass++) {
    for (const auto& entry : results) {
      const std::string& name = entry.first;
      const std::vector<Result>& runs = entry.second;
      std::vector<std::pair<uint64_t, uint64_t>> branches;
      if (pass == 0) {
        if (!design.count(name) || design[name].misses * 100 < design[name].cond * 2) continue;
        branches = design[name].branches;
      } else {
        if (runs.empty() || runs.back().misses * 100 < runs.back().cond * 2) continue;
        for (const auto& count : runs.back().by_pc) branches.emplace_back(count.first, count.second.misses);
        std::sort(branches.begin(), branches.end(),
                  [](const auto& a, const auto& b) { return a.second != b.second ? a.second > b.second : a.first < b.first; });
      }
      if (branches.size() > size_t(top)) branches.resize(size_t(top));
      std::printf("\n%s: %s, misses after the warmup\n", name.c_str(),
                  pass == 0 ? "branches with the most misses in make perf" : "branches with the most misses in the last configuration");
      std::printf("  %10s %9s %10s", "pc", "executed", "make perf");
      for (const Config& config : configs) std::printf(" %12.12s", config.name.c_str());
      std::printf("\n");
      for (const auto& branch : branches) {
        uint64_t executed = 0;
        if (!runs.empty() && runs[0].by_pc.count(branch.first)) executed = runs[0].by_pc.at(branch.first).executed;
        std::string seen = "-";
        if (design.count(name)) {
          for (const auto& row : design[name].branches) {
            if (row.first == branch.first) seen = std::to_string(row.second);
          }
        }
        std::printf("  %10s %9llu %10s", tb::hex(branch.first).c_str(), static_cast<unsigned long long>(executed),
                    seen.c_str());
        for (const Result& run : runs) {
          uint64_t misses = run.by_pc.count(branch.first) ? run.by_pc.at(branch.first).misses : 0;
          std::printf(" %12llu", static_cast<unsigned long long>(misses));
        }
        std::printf("\n");
      }
    }
  }
  if (failures) std::fprintf(stderr, "bound: %d failures\n", failures);
  return failures ? 1 : 0;
}
