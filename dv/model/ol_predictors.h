// Direction and target predictor models

#ifndef OL_PREDICTORS_H
#define OL_PREDICTORS_H

#include <cstdint>

#include "ol_model.h"

namespace ol {

constexpr int kTageHistLen[kTageTables] = {8, 16, 32, 64, 128, 256};
constexpr int kTageTagBits[kTageTables] = {9, 9, 10, 10, 11, 12};
constexpr int kIttHistLen[kIttTables] = {16, 64, 256};
constexpr int kLoopCountMax = 1023;
constexpr int kScCtrMax = 31;
constexpr int kScCtrMin = -32;
constexpr int kScThrMin = 6;
constexpr int kScThrMax = 63;
constexpr int kAgingCount = 1024;

// tage_pick_t, provider and alternate numbered from 1 (0 is the bimodal)
struct TagePick {
  int provider = 0;
  int alt = 0;
  bool use_alt = false;
  bool prov_dir = false;
  bool alt_dir = false;
  bool dir = false;
  bool low_conf = false;
};

// loop_entry_t
struct LoopEntry {
  bool valid = false;
  uint16_t tag = 0;
  uint8_t slot = 0;
  bool dir = false;
  uint16_t trip = 0;
  uint16_t iter = 0;
  uint8_t conf = 0;
  uint8_t age = 0;
};

// Rows and tags of a block's table reads, from its start and the history before it
struct TableIndex {
  uint16_t tage_row[kTageTables] = {};
  uint16_t tage_tag[kTageTables] = {};
  uint8_t itt_row[kIttTables] = {};
  uint16_t itt_tag[kIttTables] = {};
};

// The ring holds bit h[k] at (head - 1 - k) mod its size
TableIndex table_index(uint64_t start, const uint8_t* ring, int ring_bits, unsigned head,
                       uint16_t path);

uint16_t loop_tag_of(uint64_t start);
uint8_t sc_row_of(uint64_t start);
TagePick tage_pick(const TageMeta& meta, int slot, bool bim_pred, bool bim_hyst);
int sc_field(uint32_t line, int field);

// Loop direction at speculative count spec, and whether the corrector reverses a slot
bool loop_direction(const LoopEntry& entry, uint16_t spec);
bool sc_reverses(int counter, bool tage_dir, int thr);

// New rows of one update, computed from the array's current row
TageLine tage_train(int table, const Update& update, const TageLine& current);
TageLine tage_age(const TageLine& current);
uint32_t sc_train(const Update& update, uint32_t current);
IttEntry itt_train(int table, const Update& update, const IttEntry& current);

// Slots whose allocation found no table with a zero useful counter
int tage_aging_steps(const Update& update);

// Tables that a training rule names for an update (bit t is table t). An update has no work on
// any other table, and no silent completion there.
uint8_t tage_tables_named(const Update& update);
uint8_t itt_tables_named(const Update& update);
bool sc_named(const Update& update);

bool same_line(const TageLine& a, const TageLine& b);
bool same_itt(const IttEntry& a, const IttEntry& b);

// Loop table training at retire
struct LoopTable {
  LoopEntry entry[kLoopEntries];

  // Match for a block (lowest slot, then lowest entry), or -1
  int search(uint16_t key) const;
  void train(const Update& update);
  void clear();
};

// Differences between two metadata values, as the verification document lists them
std::string meta_diff(const Meta& expected, const Meta& seen, const Pred& pred);

}  // namespace ol

#endif  // OL_PREDICTORS_H
