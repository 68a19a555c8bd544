// Olifants-BPU reference model

#ifndef OL_MODEL_H
#define OL_MODEL_H

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

namespace ol {

// Build sizes
constexpr int kBlockParcels = 16;
constexpr int kFtqEntries = 32;
constexpr int kUbtbEntries = 32;
constexpr int kBtbSets = 512;
constexpr int kBtbWays = 4;
constexpr int kRegionEntries = 16;
constexpr int kSramRows = 256;
constexpr int kBimRowBits = 32;
constexpr int kBimHystRowBits = 8;
constexpr int kRasEntries = 32;
constexpr int kGhistRingBits = 512;
constexpr int kGhistUsedBits = 256;
constexpr int kCtxIds = 16;
constexpr int kUpdateQueue = 16;
constexpr int kCommitWidth = 4;
constexpr int kResolvePorts = 2;
constexpr int kTageTables = 6;
constexpr int kTageRows = 512;
constexpr int kIttTables = 3;
constexpr int kIttRows = 256;
constexpr int kLoopEntries = 32;
constexpr int kScThrReset = 16;
constexpr uint64_t kPcMask = (uint64_t(1) << 38) - 1;

// Branch kinds (br_kind_t)
enum BrKind : uint8_t {
  kBrCond = 0,
  kBrJal = 1,
  kBrCall = 2,
  kBrIjmp = 3,
  kBrIcall = 4,
  kBrRet = 5,
  kBrRetcall = 6,
  kBrNone = 7
};

// Return-stack operations (ras_op_t)
enum RasOp : uint8_t { kRasNone = 0, kRasPush = 1, kRasPop = 2, kRasPopPush = 3 };

// Redirect causes (redirect_cause_t)
enum Cause : uint8_t { kCauseBranch = 0, kCauseFencei = 1, kCauseTrap = 2, kCauseSerial = 3 };

// Flush sources (redirect_src_t)
enum Src : uint8_t { kSrcBackend = 0, kSrcDecode = 1, kSrcS4 = 2, kSrcS3 = 3 };

// Update sources (update_src_t)
enum UpdSrc : uint8_t { kUpdCommit = 0, kUpdDecode = 1 };

// Every pc below is pc[38:1], that is the byte address shifted right by one.

// slot_info_t
struct SlotInfo {
  bool valid = false;
  uint8_t pos = 0;
  uint8_t kind = 0;
  bool rvc = false;
  uint64_t target = 0;
};

// btb_slot_t
struct BtbSlot {
  bool valid = false;
  uint8_t pos = 0;
  uint8_t kind = 0;
  bool rvc = false;
  uint32_t offset = 0;  // 20 bits
  bool far_target = false;
  uint8_t region = 0;
};

// btb_entry_t
struct BtbEntry {
  uint16_t tag = 0;  // 12 bits
  uint8_t ctx = 0;
  uint8_t len = 0;  // 5 bits, 0 to 16
  BtbSlot slot[2];
};

// region_entry_t
struct RegionEntry {
  uint32_t upper = 0;  // 18 bits
  uint8_t ctx = 0;
  bool reclaimed = false;  // matches nothing until a training write replaces it
};

// blk_desc_t
struct BlkDesc {
  uint8_t len = 0;
  SlotInfo slot[2];
};

// ol_pred_t
struct Pred {
  uint64_t start = 0;
  uint8_t len = 0;
  SlotInfo slot[2];
  uint8_t dir = 0;  // bit s is slot s
  bool taken = false;
  uint8_t tslot = 0;
  uint64_t next = 0;
  uint8_t hist_cnt = 0;
  uint8_t hist_bits = 0;  // bit 0 pushed first
  bool path_push = false;
  uint8_t path_bits = 0;
  uint8_t ras_op = kRasNone;
  uint64_t ras_push = 0;
};

// ol_flush_t
struct Flush {
  bool valid = false;
  uint8_t src = 0;
  uint8_t id = 0;
  uint8_t cut = 0;  // 5 bits
  bool whole = false;
  uint64_t next = 0;
  bool next_from_ras = false;
  uint8_t hist_cnt = 0;
  uint8_t hist_bits = 0;
  bool path_push = false;
  uint8_t path_bits = 0;
  uint8_t ras_op = kRasNone;
  uint64_t ras_push = 0;
  bool fencei = false;
};

// tage_entry_t, and tage_line_t with entry s for slot s
struct TageEntry {
  uint16_t tag = 0;  // 12 bits, narrower tags in the low bits
  uint8_t ctr = 0;   // 3 bits
  uint8_t u = 0;     // 2 bits
};

struct TageLine {
  TageEntry entry[2];
};

// itt_entry_t
struct IttEntry {
  bool valid = false;
  uint16_t tag = 0;  // 10 bits
  uint8_t ctx = 0;
  uint32_t target = 0;  // target bits 25 to 1
  uint8_t conf = 0;     // 2 bits
  bool u = false;
};

// ol_tage_meta_t
struct TageMeta {
  uint16_t row[kTageTables] = {};
  uint16_t tag[kTageTables] = {};
  bool hit[2][kTageTables] = {};
  uint8_t ctr[2][kTageTables] = {};
  uint8_t u[2][kTageTables] = {};
};

// ol_loop_meta_t
struct LoopMeta {
  bool hit = false;
  uint8_t idx = 0;
  uint8_t slot = 0;
  bool used = false;
  uint16_t iter = 0;
};

// ol_sc_meta_t, bit s of each mask is slot s
struct ScMeta {
  bool read = false;
  uint8_t row = 0;
  uint8_t used = 0;
  uint8_t sc_dir = 0;
  uint8_t reversed = 0;
};

// ol_itt_meta_t, bit j of each mask is table j
struct IttMeta {
  bool read = false;
  uint8_t row[kIttTables] = {};
  uint16_t tag[kIttTables] = {};
  uint8_t hit = 0;
  uint8_t u = 0;
  bool used = false;
  uint64_t target = 0;
};

// ol_meta_t
struct Meta {
  bool ubtb_hit = false;
  uint8_t ubtb_idx = 0;
  bool btb_hit = false;
  uint8_t btb_way = 0;
  uint8_t bim_pred = 0;  // bit s is slot s
  uint8_t bim_hyst = 0;
  bool tage_read = false;
  TageMeta tage;
  uint8_t tage_dir = 0;
  LoopMeta loop;
  ScMeta sc;
  IttMeta itt;
};

// ol_update_t
struct Update {
  uint8_t src = kUpdCommit;
  uint64_t start = 0;
  uint8_t ctx = 0;
  SlotInfo slot[2];
  uint8_t cond_valid = 0;
  uint8_t cond_taken = 0;
  bool new_valid = false;
  uint8_t new_pos = 0;
  uint8_t new_kind = 0;
  bool new_rvc = false;
  uint64_t new_target = 0;
  bool new_taken = false;
  bool ind_valid = false;
  uint8_t ind_pos = 0;
  uint64_t ind_target = 0;
  Meta meta;
};

// ol_ctx_t
struct Context {
  uint8_t priv = 3;  // 0 user, 1 supervisor, 3 machine
  uint16_t asid = 0;
};

// ol_redirect_t
struct Redirect {
  uint8_t id = 0;
  uint8_t off = 0;
  bool rvc = false;
  uint8_t kind = kBrNone;
  bool taken = false;
  bool cut_before = false;
  uint64_t target = 0;
  uint8_t cause = kCauseBranch;
  Context ctx;
};

// ol_resolve_t
struct Resolve {
  uint8_t id = 0;
  uint8_t off = 0;
  bool rvc = false;
  uint8_t kind = kBrNone;
  bool taken = false;
  uint64_t target = 0;
};

// ol_commit_t
struct Commit {
  uint8_t id = 0;
  uint8_t off = 0;
  bool rvc = false;
  bool branch = false;
  bool last = false;
};

// ol_csr_req_t
struct CsrReq {
  bool write = false;
  uint16_t addr = 0;  // 12 bits
  uint64_t wdata = 0;
};

// ol_trace_t, every field as the RTL drives it in the cycle
struct Trace {
  bool s1_valid = false;
  uint8_t s1_id = 0;
  uint64_t s1_pc = 0;
  bool s1_ubtb_hit = false;
  uint64_t s1_next = 0;
  uint8_t s1_hist_cnt = 0;
  uint8_t s1_hist_bits = 0;
  std::array<uint64_t, 4> s1_ghist{};  // bit k of the 256 is word k / 64, bit k % 64
  uint16_t s1_path = 0;
  bool s1_replay = false;
  bool s2_way_hold = false;

  bool final_valid = false;
  uint8_t final_id = 0;
  Pred final_pred;
  uint8_t final_ras_ptr = 0;
  uint64_t final_ras_top = 0;

  Flush flush;

  bool upd_commit_valid = false;
  bool upd_commit_drop = false;
  Update upd_commit;
  bool upd_decode_valid = false;
  bool upd_decode_drop = false;
  Update upd_decode;

  bool btb_wr_valid = false;
  uint16_t btb_wr_set = 0;
  uint8_t btb_wr_way = 0;
  BtbEntry btb_wr_entry;

  // Write offered to the BTB training port (valid and write), granted or not
  bool btb_offer_valid = false;
  uint16_t btb_offer_set = 0;
  bool btb_offer_region = false;

  bool bim_wr_valid = false;
  uint8_t bim_wr_row = 0;
  uint32_t bim_wr_pred = 0;
  uint8_t bim_wr_hyst = 0;

  bool retire_valid = false;
  uint8_t retire_id = 0;

  Meta final_meta;

  bool tage_wr_valid[kTageTables] = {};
  bool tage_wr_aging[kTageTables] = {};
  uint16_t tage_wr_row[kTageTables] = {};
  TageLine tage_wr_data[kTageTables];

  bool sc_wr_valid = false;
  uint8_t sc_wr_row = 0;
  uint32_t sc_wr_data = 0;  // field f in bits 8f + 7 to 8f
  uint8_t sc_thr = kScThrReset;

  bool itt_wr_valid[kIttTables] = {};
  uint8_t itt_wr_row[kIttTables] = {};
  IttEntry itt_wr_data[kIttTables];

  uint16_t loop_spec[kLoopEntries] = {};

  bool bim_silent = false;
  bool tage_silent[kTageTables] = {};
  bool sc_silent = false;
  bool itt_silent[kIttTables] = {};
};

// Top-level inputs transferred in one cycle (valid and ready both high)
struct Inputs {
  bool redirect_fire = false;
  Redirect redirect;
  bool resolve_fire[kResolvePorts] = {false, false};
  Resolve resolve[kResolvePorts];
  bool commit_fire[kCommitWidth] = {false, false, false, false};  // contiguous from lane 0
  Commit commit[kCommitWidth];
  bool csr_fire = false;
  CsrReq csr;
};

// Check counts, for the end-of-test summary
struct Stats {
  uint64_t cycles = 0;
  uint64_t s1_checks = 0;
  uint64_t final_checks = 0;
  uint64_t flush_checks = 0;
  uint64_t backend_flushes = 0;
  uint64_t decode_flushes = 0;
  uint64_t s3_overrides = 0;
  uint64_t update_checks = 0;
  uint64_t update_drops = 0;
  uint64_t btb_write_checks = 0;
  uint64_t bim_write_checks = 0;
  uint64_t retires = 0;
  uint64_t s4_overrides = 0;
  uint64_t meta_checks = 0;
  uint64_t tage_write_checks = 0;
  uint64_t aging_write_checks = 0;
  uint64_t sc_write_checks = 0;
  uint64_t itt_write_checks = 0;
  uint64_t silent_writes = 0;
  uint64_t loop_trainings = 0;
  uint64_t loop_entry_changes = 0;  // per cycle, the loop entries whose contents changed
  uint64_t lpbuf_locks = 0;
  uint64_t last_lock_cycle = 0;
  uint64_t s1_returns_pending = 0;
  uint64_t s1_returns_two_pops = 0;

  // S3 override requests whose direction came from a confident loop entry, by the flush taken
  uint64_t s3_loop_overrides = 0;
  uint64_t s3_loop_with_backend = 0;
  uint64_t s3_loop_with_decode = 0;
  uint64_t s3_loop_with_s4 = 0;

  // Retires whose loop training changes an entry that the same cycle searches at S2 or reads at
  // S3, replaces there, restores by a flush, writes an S3 record of, or clears by a LOOP flush
  uint64_t loop_train_lookup = 0;
  uint64_t loop_train_replace = 0;
  uint64_t loop_train_flush = 0;
  uint64_t loop_train_record = 0;
  uint64_t loop_train_clear = 0;
};

// Check groups, every one on after construction
enum CheckGroup : uint32_t {
  kCheckMeta = 1u << 0,            // final_meta and the direction metadata of commit updates
  kCheckPredictorState = 1u << 1,  // sc_thr and loop_spec
  kCheckAll = kCheckMeta | kCheckPredictorState
};

class OlModelImpl;

class OlModel {
 public:
  explicit OlModel(uint64_t reset_pc);
  ~OlModel();
  OlModel(const OlModel&) = delete;
  OlModel& operator=(const OlModel&) = delete;

  // Call for every reset of the block (the array sweep is not a cycle-exact part of the model)
  void reset(uint64_t reset_pc);

  // Call once per cycle out of reset with the inputs transferred and the trace seen in that
  // cycle. Returns false at the first mismatch, after which error() describes it.
  bool step(uint64_t cycle, const Inputs& in, const Trace& trace);
  const std::string& error() const;

  // Optional program image, used to check decode redirects. The reader stores the image's
  // parcel at pc[38:1]. Its result is not used, because the check reads through fetch faults.
  void set_memory(std::function<bool(uint64_t pc, uint16_t* parcel)> read_parcel);

  // Declare that no fetch fault can occur in the run. Every capture is then kept, so the model
  // also requires the first replayed block of a lock to be served.
  void set_fault_free(bool fault_free);

  // Print one line per checked event on stderr
  void set_verbose(bool verbose);

  // Turn check groups on or off (CheckGroup bits)
  void set_checks(uint32_t groups);

  const Stats& stats() const;

  // Backdoor loads for directed tests: a valid BTB way, and a loop entry for the slot of a
  // block start with iteration count 0 and age 3
  void load_btb(uint16_t set, uint8_t way, const BtbEntry& entry);
  void load_loop(int index, uint64_t start, uint8_t slot, bool dir, uint16_t trip, uint8_t conf);

  // Valid loop entries, and the start of the block that armed a loop-buffer capture (0 when the
  // sequencer is not capturing)
  int loop_valid_entries() const;
  uint64_t capture_start() const;

  // Whether the block in flight with this ID was recorded by a loop-buffer capture
  bool captured(uint8_t id) const;

  // Whether the oldest queued update of some array reached the queue at least `cycles` cycles
  // before `cycle`, which a training-port starvation hold of S1 needs
  bool training_waits(uint64_t cycle, uint64_t cycles) const;

 private:
  std::unique_ptr<OlModelImpl> impl_;
};

// Helpers shared with the harness
uint16_t btb_set_of(uint64_t pc);
uint16_t btb_tag_of(uint64_t pc);
uint16_t bim_block_of(uint64_t pc);
Pred predict_block(uint64_t start, const BlkDesc& desc, uint8_t dir, uint64_t ras_top);
std::string to_string(const Pred& pred);
std::string to_string(const Flush& flush);
std::string to_string(const Update& update);
std::string to_string(const BtbEntry& entry);
std::string to_string(const Meta& meta);
std::string to_string(const TageLine& line);
std::string to_string(const IttEntry& entry);

}  // namespace ol

#endif  // OL_MODEL_H
