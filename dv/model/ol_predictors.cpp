// Direction and target predictor models

#include "ol_predictors.h"

#include <cstdio>
#include <sstream>

namespace ol {

namespace {

constexpr uint32_t kIttTargetMask = (uint32_t(1) << 25) - 1;

int step_ctr(int value, bool up, int low, int high) {
  if (up) return value < high ? value + 1 : high;
  return value > low ? value - 1 : low;
}

uint32_t fold(const uint8_t* ring, int ring_bits, unsigned head, int length, int width) {
  uint32_t folded = 0;
  for (int k = 0; k < length; k++) {
    unsigned index = (head + unsigned(ring_bits) - 1 - unsigned(k)) % unsigned(ring_bits);
    if (ring[index]) folded ^= uint32_t(1) << (k % width);
  }
  return folded;
}

int itt_provider(const IttMeta& meta) {
  int provider = -1;
  for (int j = 0; j < kIttTables; j++) {
    if ((meta.hit >> j) & 1) provider = j;
  }
  return provider;
}

std::string hex(uint64_t value) {
  char buffer[24];
  std::snprintf(buffer, sizeof(buffer), "0x%llx", static_cast<unsigned long long>(value));
  return buffer;
}

}  // namespace

TableIndex table_index(uint64_t start, const uint8_t* ring, int ring_bits, unsigned head,
                       uint16_t path) {
  TableIndex index;
  for (int t = 0; t < kTageTables; t++) {
    int length = kTageHistLen[t];
    int tag_bits = kTageTagBits[t];
    uint32_t idx_fold = fold(ring, ring_bits, head, length, 9);
    uint32_t tag_a = fold(ring, ring_bits, head, length, tag_bits);
    uint32_t tag_b = fold(ring, ring_bits, head, length, tag_bits - 1);
    index.tage_row[t] = uint16_t(((start & 0x1FF) ^ ((start >> 9) & 0x1FF) ^ idx_fold) & 0x1FF);
    uint32_t tag = uint32_t((start & 0xFFF) ^ ((start >> 12) & 0xFFF)) ^ tag_a ^ (tag_b << 1);
    index.tage_tag[t] = uint16_t(tag & ((1u << tag_bits) - 1));
  }
  for (int j = 0; j < kIttTables; j++) {
    int length = kIttHistLen[j];
    uint32_t idx_fold = fold(ring, ring_bits, head, length, 8);
    uint32_t tag_fold = fold(ring, ring_bits, head, length, 10);
    index.itt_row[j] =
        uint8_t(((start & 0xFF) ^ ((start >> 8) & 0xFF) ^ idx_fold ^ (path & 0xFF)) & 0xFF);
    index.itt_tag[j] = uint16_t(((start & 0x3FF) ^ ((start >> 10) & 0x3FF) ^ tag_fold) & 0x3FF);
  }
  return index;
}

uint16_t loop_tag_of(uint64_t start) { return uint16_t((start ^ (start >> 14)) & 0x3FFF); }

uint8_t sc_row_of(uint64_t start) { return uint8_t((start ^ (start >> 8) ^ (start >> 16)) & 0xFF); }

TagePick tage_pick(const TageMeta& meta, int slot, bool bim_pred, bool bim_hyst) {
  TagePick pick;
  for (int t = 0; t < kTageTables; t++) {
    if (meta.hit[slot][t]) {
      pick.alt = pick.provider;
      pick.provider = t + 1;
    }
  }
  pick.alt_dir = pick.alt != 0 ? ((meta.ctr[slot][pick.alt - 1] >> 2) & 1) : bim_pred;
  if (pick.provider == 0) {
    pick.prov_dir = bim_pred;
    pick.dir = bim_pred;
    pick.low_conf = bim_pred != bim_hyst;
    return pick;
  }
  uint8_t ctr = meta.ctr[slot][pick.provider - 1];
  uint8_t useful = meta.u[slot][pick.provider - 1];
  pick.prov_dir = (ctr >> 2) & 1;
  pick.use_alt = (ctr == 3 || ctr == 4) && useful == 0;
  pick.dir = pick.use_alt ? pick.alt_dir : pick.prov_dir;
  pick.low_conf = ctr >= 2 && ctr <= 5;
  return pick;
}

int sc_field(uint32_t line, int field) { return int(int8_t(uint8_t(line >> (8 * field)))); }

bool loop_direction(const LoopEntry& entry, uint16_t spec) {
  return spec == entry.trip ? !entry.dir : entry.dir;
}

bool sc_reverses(int counter, bool tage_dir, int thr) {
  int sum = 2 * counter + 1;
  bool sc_dir = counter >= 0;
  return sc_dir != tage_dir && (sum < 0 ? -sum : sum) >= thr;
}

// Training of the tagged tables

TageLine tage_train(int table, const Update& update, const TageLine& current) {
  TageLine line = current;
  const Meta& meta = update.meta;
  if (!meta.tage_read) return line;
  for (int s = 0; s < 2; s++) {
    if (!((update.cond_valid >> s) & 1)) continue;
    bool taken = (update.cond_taken >> s) & 1;
    TagePick pick = tage_pick(meta.tage, s, (meta.bim_pred >> s) & 1, (meta.bim_hyst >> s) & 1);
    TageEntry& entry = line.entry[s];

    // Train the provider
    if (pick.provider != 0 && table == pick.provider - 1 &&
        entry.tag == meta.tage.tag[table]) {
      entry.ctr = uint8_t(step_ctr(entry.ctr, taken, 0, 7));
      if (pick.prov_dir != pick.alt_dir) {
        entry.u = uint8_t(step_ctr(entry.u, pick.prov_dir == taken, 0, 3));
      }
    }

    // Train the alternate that gave the direction
    if (pick.use_alt && pick.alt != 0 && table == pick.alt - 1 &&
        entry.tag == meta.tage.tag[table]) {
      entry.ctr = uint8_t(step_ctr(entry.ctr, taken, 0, 7));
    }

    // Allocate above the provider, or age the candidates
    if (pick.dir != taken && pick.provider != kTageTables) {
      int target = -1;
      for (int t = pick.provider; t < kTageTables && target < 0; t++) {
        if (meta.tage.u[s][t] == 0) target = t;
      }
      if (target == table) {
        entry.tag = meta.tage.tag[table];
        entry.ctr = taken ? 4 : 3;
        entry.u = 0;
      } else if (target < 0 && table >= pick.provider) {
        entry.u = uint8_t(step_ctr(entry.u, false, 0, 3));
      }
    }
  }
  return line;
}

int tage_aging_steps(const Update& update) {
  const Meta& meta = update.meta;
  if (!meta.tage_read) return 0;
  int steps = 0;
  for (int s = 0; s < 2; s++) {
    if (!((update.cond_valid >> s) & 1)) continue;
    bool taken = (update.cond_taken >> s) & 1;
    TagePick pick = tage_pick(meta.tage, s, (meta.bim_pred >> s) & 1, (meta.bim_hyst >> s) & 1);
    if (pick.dir == taken || pick.provider == kTageTables) continue;
    bool free = false;
    for (int t = pick.provider; t < kTageTables; t++) free |= meta.tage.u[s][t] == 0;
    if (!free) steps++;
  }
  return steps;
}

uint8_t tage_tables_named(const Update& update) {
  const Meta& meta = update.meta;
  if (!meta.tage_read) return 0;
  uint8_t named = 0;
  for (int s = 0; s < 2; s++) {
    if (!((update.cond_valid >> s) & 1)) continue;
    bool taken = (update.cond_taken >> s) & 1;
    TagePick pick = tage_pick(meta.tage, s, (meta.bim_pred >> s) & 1, (meta.bim_hyst >> s) & 1);

    // Provider, and the alternate that gave the direction
    if (pick.provider != 0) named |= uint8_t(1u << (pick.provider - 1));
    if (pick.use_alt && pick.alt != 0) named |= uint8_t(1u << (pick.alt - 1));

    // Table that allocates, or every table above the provider
    if (pick.dir != taken && pick.provider != kTageTables) {
      int target = -1;
      for (int t = pick.provider; t < kTageTables && target < 0; t++) {
        if (meta.tage.u[s][t] == 0) target = t;
      }
      if (target >= 0) {
        named |= uint8_t(1u << target);
      } else {
        for (int t = pick.provider; t < kTageTables; t++) named |= uint8_t(1u << t);
      }
    }
  }
  return named;
}

uint8_t itt_tables_named(const Update& update) {
  const IttMeta& meta = update.meta.itt;
  if (!update.ind_valid || !meta.read) return 0;
  uint8_t named = 0;
  int provider = itt_provider(meta);
  if (provider >= 0) named |= uint8_t(1u << provider);
  bool same_region = (update.ind_target >> 25) == (update.start >> 25);
  if (meta.target != update.ind_target && same_region && provider != kIttTables - 1) {
    int target = -1;
    for (int j = provider + 1; j < kIttTables && target < 0; j++) {
      if (!((meta.u >> j) & 1)) target = j;
    }
    if (target >= 0) {
      named |= uint8_t(1u << target);
    } else {
      for (int j = provider + 1; j < kIttTables; j++) named |= uint8_t(1u << j);
    }
  }
  return named;
}

bool sc_named(const Update& update) { return (update.cond_valid & update.meta.sc.used) != 0; }

TageLine tage_age(const TageLine& current) {
  TageLine line = current;
  for (auto& entry : line.entry) entry.u = uint8_t(entry.u >> 1);
  return line;
}

// Training of the corrector

uint32_t sc_train(const Update& update, uint32_t current) {
  uint32_t line = current;
  const ScMeta& sc = update.meta.sc;
  for (int s = 0; s < 2; s++) {
    if (!((update.cond_valid >> s) & 1) || !((sc.used >> s) & 1)) continue;
    int field = 2 * s + ((update.meta.tage_dir >> s) & 1);
    int value = step_ctr(sc_field(line, field), (update.cond_taken >> s) & 1, kScCtrMin, kScCtrMax);
    line &= ~(uint32_t(0xFF) << (8 * field));
    line |= uint32_t(uint8_t(value)) << (8 * field);
  }
  return line;
}

// Training of the indirect tables

IttEntry itt_train(int table, const Update& update, const IttEntry& current) {
  IttEntry entry = current;
  const IttMeta& meta = update.meta.itt;
  if (!update.ind_valid || !meta.read) return entry;
  uint64_t actual = update.ind_target;
  uint32_t actual_bits = uint32_t(actual & kIttTargetMask);
  int provider = itt_provider(meta);

  // Train the provider
  if (provider == table && entry.valid && entry.tag == meta.tag[table] &&
      entry.ctx == update.ctx) {
    if (entry.target == actual_bits) {
      entry.conf = uint8_t(step_ctr(entry.conf, true, 0, 3));
      entry.u = true;
    } else if (entry.conf == 0) {
      entry.target = actual_bits;
    } else {
      entry.conf--;
    }
  }

  // Allocate above the provider, or clear the useful bits there
  bool same_region = (actual >> 25) == (update.start >> 25);
  if (meta.target != actual && same_region && provider != kIttTables - 1) {
    int target = -1;
    for (int j = provider + 1; j < kIttTables && target < 0; j++) {
      if (!((meta.u >> j) & 1)) target = j;
    }
    if (target == table) {
      entry = IttEntry{true, meta.tag[table], update.ctx, actual_bits, 0, false};
    } else if (target < 0 && table > provider) {
      entry.u = false;
    }
  }
  return entry;
}

bool same_line(const TageLine& a, const TageLine& b) {
  for (int s = 0; s < 2; s++) {
    if (a.entry[s].tag != b.entry[s].tag || a.entry[s].ctr != b.entry[s].ctr ||
        a.entry[s].u != b.entry[s].u) {
      return false;
    }
  }
  return true;
}

bool same_itt(const IttEntry& a, const IttEntry& b) {
  return a.valid == b.valid && a.tag == b.tag && a.ctx == b.ctx && a.target == b.target &&
         a.conf == b.conf && a.u == b.u;
}

// Loop predictor

int LoopTable::search(uint16_t key) const {
  for (int s = 0; s < 2; s++) {
    for (int e = 0; e < kLoopEntries; e++) {
      if (entry[e].valid && entry[e].tag == key && entry[e].slot == s) return e;
    }
  }
  return -1;
}

void LoopTable::train(const Update& update) {
  const LoopMeta& loop = update.meta.loop;
  uint16_t key = loop_tag_of(update.start);
  if (loop.hit) {
    int s = loop.slot;
    LoopEntry& e = entry[loop.idx];
    if (!((update.cond_valid >> s) & 1) || !e.valid || e.tag != key || e.slot != s) return;
    bool taken = (update.cond_taken >> s) & 1;
    if (taken == e.dir) {
      if (e.iter == kLoopCountMax) {
        e.valid = false;
      } else {
        e.iter++;
      }
      return;
    }

    // An exit after no iteration means dir does not continue a loop
    if (e.iter == 0) {
      e.valid = false;
      return;
    }
    if (e.iter == e.trip) {
      e.conf = uint8_t(step_ctr(e.conf, true, 0, 3));
      e.age = 3;
    } else {
      e.trip = e.iter;
      e.conf = 0;
    }
    e.iter = 0;
    return;
  }

  // Allocate for the lowest slot that TAGE mispredicted
  for (int s = 0; s < 2; s++) {
    if (!((update.cond_valid >> s) & 1)) continue;
    bool taken = (update.cond_taken >> s) & 1;
    if (((update.meta.tage_dir >> s) & 1) == taken) continue;
    int victim = -1;
    for (int e = 0; e < kLoopEntries && victim < 0; e++) {
      if (!entry[e].valid) victim = e;
    }
    for (int e = 0; e < kLoopEntries && victim < 0; e++) {
      if (entry[e].age == 0) victim = e;
    }
    if (victim < 0) {
      for (auto& e : entry) {
        if (e.valid && e.age > 0) e.age--;
      }
      return;
    }
    entry[victim] = LoopEntry{true, key, uint8_t(s), !taken, 0, 0, 0, 3};
    return;
  }
}

void LoopTable::clear() {
  for (auto& e : entry) e = LoopEntry{};
}

// Metadata comparison

std::string meta_diff(const Meta& e, const Meta& s, const Pred& pred) {
  std::ostringstream out;
  if (e.ubtb_hit != s.ubtb_hit) out << " ubtb_hit";
  if (e.ubtb_hit && e.ubtb_idx != s.ubtb_idx) out << " ubtb_idx";
  if (e.btb_hit != s.btb_hit) out << " btb_hit";
  if (e.btb_hit && e.btb_way != s.btb_way) out << " btb_way";
  if (e.bim_pred != s.bim_pred) out << " bim_pred";
  if (e.bim_hyst != s.bim_hyst) out << " bim_hyst";

  // Tagged tables
  if (e.tage_read != s.tage_read) out << " tage_read";
  for (int t = 0; t < kTageTables; t++) {
    if (e.tage_read && e.tage.row[t] != s.tage.row[t]) out << " tage.row" << t;
    if (e.tage_read && e.tage.tag[t] != s.tage.tag[t]) out << " tage.tag" << t;
    for (int slot = 0; slot < 2; slot++) {
      std::string name = std::to_string(slot) + "." + std::to_string(t);
      if (e.tage.hit[slot][t] != s.tage.hit[slot][t]) out << " tage.hit" << name;
      if (e.tage.ctr[slot][t] != s.tage.ctr[slot][t]) out << " tage.ctr" << name;
      if (e.tage.u[slot][t] != s.tage.u[slot][t]) out << " tage.u" << name;
    }
  }
  for (int slot = 0; slot < 2; slot++) {
    bool cond = pred.slot[slot].valid && pred.slot[slot].kind == kBrCond;
    if (cond && ((e.tage_dir ^ s.tage_dir) >> slot & 1)) out << " tage_dir" << slot;
  }

  // Loop predictor
  if (e.loop.hit != s.loop.hit) out << " loop.hit";
  if (e.loop.hit && e.loop.idx != s.loop.idx) out << " loop.idx";
  if (e.loop.hit && e.loop.slot != s.loop.slot) out << " loop.slot";
  if (e.loop.hit && e.loop.iter != s.loop.iter) out << " loop.iter";
  if (e.loop.used != s.loop.used) out << " loop.used";

  // Corrector
  if (e.sc.read != s.sc.read) out << " sc.read";
  if (e.sc.read && e.sc.row != s.sc.row) out << " sc.row";
  if (e.sc.used != s.sc.used) out << " sc.used";
  if ((e.sc.sc_dir ^ s.sc.sc_dir) & e.sc.used) out << " sc.sc_dir";
  if (e.sc.reversed != s.sc.reversed) out << " sc.reversed";

  // Indirect tables
  if (e.itt.read != s.itt.read) out << " itt.read";
  if (e.itt.read) {
    for (int j = 0; j < kIttTables; j++) {
      if (e.itt.row[j] != s.itt.row[j]) out << " itt.row" << j;
      if (e.itt.tag[j] != s.itt.tag[j]) out << " itt.tag" << j;
    }
    if (e.itt.hit != s.itt.hit) out << " itt.hit";
    if (e.itt.u != s.itt.u) out << " itt.u";
  }
  if (e.itt.used != s.itt.used) out << " itt.used";
  if (e.itt.target != s.itt.target) out << " itt.target";
  return out.str();
}

std::string to_string(const Meta& meta) {
  std::ostringstream out;
  out << "{ubtb " << meta.ubtb_hit << "/" << int(meta.ubtb_idx) << " btb " << meta.btb_hit << "/"
      << int(meta.btb_way) << " bim " << int(meta.bim_pred) << "/" << int(meta.bim_hyst)
      << " tage " << meta.tage_read;
  if (meta.tage_read) {
    out << " [";
    for (int t = 0; t < kTageTables; t++) {
      out << (t ? " " : "") << "t" << t << " row " << hex(meta.tage.row[t]) << " tag "
          << hex(meta.tage.tag[t]);
      for (int s = 0; s < 2; s++) {
        out << " s" << s << " " << meta.tage.hit[s][t] << "/" << int(meta.tage.ctr[s][t]) << "/"
            << int(meta.tage.u[s][t]);
      }
    }
    out << "]";
  }
  out << " tage_dir " << int(meta.tage_dir) << " loop " << meta.loop.hit;
  if (meta.loop.hit) {
    out << "/" << int(meta.loop.idx) << "/" << int(meta.loop.slot) << "/" << meta.loop.used
        << "/" << meta.loop.iter;
  }
  out << " sc " << meta.sc.read;
  if (meta.sc.read) {
    out << "/" << hex(meta.sc.row) << " used " << int(meta.sc.used) << " dir "
        << int(meta.sc.sc_dir) << " reversed " << int(meta.sc.reversed);
  }
  out << " itt " << meta.itt.read;
  if (meta.itt.read) {
    for (int j = 0; j < kIttTables; j++) {
      out << " t" << j << " " << hex(meta.itt.row[j]) << "/" << hex(meta.itt.tag[j]);
    }
    out << " hit " << int(meta.itt.hit) << " u " << int(meta.itt.u);
  }
  out << " used " << meta.itt.used << " target " << hex(meta.itt.target) << "}";
  return out.str();
}

std::string to_string(const TageLine& line) {
  std::ostringstream out;
  out << "{";
  for (int s = 0; s < 2; s++) {
    out << (s ? " " : "") << "s" << s << " tag " << hex(line.entry[s].tag) << " ctr "
        << int(line.entry[s].ctr) << " u " << int(line.entry[s].u);
  }
  out << "}";
  return out.str();
}

std::string to_string(const IttEntry& entry) {
  std::ostringstream out;
  out << "{valid " << entry.valid << " tag " << hex(entry.tag) << " ctx " << int(entry.ctx)
      << " target " << hex(entry.target) << " conf " << int(entry.conf) << " u " << entry.u
      << "}";
  return out.str();
}

}  // namespace ol
