// Olifants-BPU reference model

#include "ol_model.h"

#include <cstdio>
#include <sstream>

#include "ol_predictors.h"

namespace ol {

namespace {

constexpr uint64_t kOffsetMask = (uint64_t(1) << 20) - 1;
constexpr int kUbtbPlruBits = kUbtbEntries - 1;

// CTRL bits
constexpr uint32_t kCtrlUbtb = 1u << 0;
constexpr uint32_t kCtrlBtb = 1u << 1;
constexpr uint32_t kCtrlTage = 1u << 2;
constexpr uint32_t kCtrlSc = 1u << 3;
constexpr uint32_t kCtrlLoop = 1u << 4;
constexpr uint32_t kCtrlIttage = 1u << 5;
constexpr uint32_t kCtrlRas = 1u << 6;
constexpr uint32_t kCtrlLpbuf = 1u << 7;
constexpr uint32_t kCtrlWaypred = 1u << 9;
constexpr uint32_t kCtrlReset = 0x3FF;
constexpr uint32_t kCtrlStructures = 0xFF;

// CSR addresses
constexpr uint16_t kCsrCtrl = 0x000;
constexpr uint16_t kCsrFlush = 0x008;
constexpr uint64_t kReclaimSweepCycles = 512;
constexpr uint64_t kFlushSweepCycles = 256;

// Cycles an expected update may wait for its trace event
constexpr uint64_t kUpdateWait = 8;

// Loop buffer limits
constexpr size_t kLpbufBlocks = 8;
constexpr uint64_t kLpbufParcels = 128;

// Cycles of BTB writes kept for the micro-BTB fill rule, at least S1 to S3 with a way miss
constexpr uint64_t kSetWriteWindow = 4;

// Cycles the oldest block may wait to retire once it is done
constexpr uint64_t kRetireWait = 64;

uint64_t pc_add(uint64_t pc, uint64_t parcels) { return (pc + parcels) & kPcMask; }

int insn_parcels(bool rvc) { return rvc ? 1 : 2; }

bool is_call(uint8_t kind) { return kind == kBrCall || kind == kBrIcall || kind == kBrRetcall; }

bool is_ret(uint8_t kind) { return kind == kBrRet || kind == kBrRetcall; }

bool is_indirect(uint8_t kind) { return kind == kBrIjmp || kind == kBrIcall; }

bool is_direct(uint8_t kind) { return kind == kBrCond || kind == kBrJal || kind == kBrCall; }

bool is_link(unsigned reg) { return reg == 1 || reg == 5; }

uint8_t ras_op_of(uint8_t kind) {
  if (kind == kBrRet) return kRasPop;
  if (kind == kBrRetcall) return kRasPopPush;
  if (is_call(kind)) return kRasPush;
  return kRasNone;
}

std::string hex(uint64_t value) {
  char buffer[24];
  std::snprintf(buffer, sizeof(buffer), "0x%llx", static_cast<unsigned long long>(value));
  return buffer;
}

std::string slot_string(const SlotInfo& slot) {
  if (!slot.valid) return "-";
  std::ostringstream out;
  out << "{pos " << int(slot.pos) << " kind " << int(slot.kind) << " rvc " << slot.rvc
      << " target " << hex(slot.target) << "}";
  return out.str();
}

std::string btb_slot_string(const BtbSlot& slot) {
  if (!slot.valid) return "-";
  std::ostringstream out;
  out << "{pos " << int(slot.pos) << " kind " << int(slot.kind) << " rvc " << slot.rvc
      << " offset " << hex(slot.offset) << " far " << slot.far_target << " region "
      << int(slot.region) << "}";
  return out.str();
}

bool has_cond(const BlkDesc& desc) {
  for (const SlotInfo& slot : desc.slot) {
    if (slot.valid && slot.kind == kBrCond) return true;
  }
  return false;
}

bool same_slot(const SlotInfo& a, const SlotInfo& b) {
  if (a.valid != b.valid) return false;
  if (!a.valid) return true;
  return a.pos == b.pos && a.kind == b.kind && a.rvc == b.rvc && a.target == b.target;
}

bool same_btb_slot(const BtbSlot& a, const BtbSlot& b) {
  if (a.valid != b.valid) return false;
  if (!a.valid) return true;
  return a.pos == b.pos && a.kind == b.kind && a.rvc == b.rvc && a.offset == b.offset &&
         a.far_target == b.far_target && (!a.far_target || a.region == b.region);
}

// Field-by-field difference, empty when equal. Invalid slots compare only their valid bit, and a
// direction bit only where its slot is valid.
std::string pred_diff(const Pred& e, const Pred& s) {
  std::ostringstream out;
  if (e.start != s.start) out << " start";
  if (e.len != s.len) out << " len";
  for (int i = 0; i < 2; i++) {
    if (!same_slot(e.slot[i], s.slot[i])) out << " slot" << i;
    if (e.slot[i].valid && ((e.dir >> i) & 1) != ((s.dir >> i) & 1)) out << " dir" << i;
  }
  if (e.taken != s.taken) out << " taken";
  if (e.tslot != s.tslot) out << " tslot";
  if (e.next != s.next) out << " next";
  if (e.hist_cnt != s.hist_cnt) out << " hist_cnt";
  if (e.hist_bits != s.hist_bits) out << " hist_bits";
  if (e.path_push != s.path_push) out << " path_push";
  if (e.path_bits != s.path_bits) out << " path_bits";
  if (e.ras_op != s.ras_op) out << " ras_op";
  if (e.ras_push != s.ras_push) out << " ras_push";
  return out.str();
}

std::string entry_diff(const BtbEntry& e, const BtbEntry& s) {
  std::ostringstream out;
  if (e.tag != s.tag) out << " tag";
  if (e.ctx != s.ctx) out << " ctx";
  if (e.len != s.len) out << " len";
  for (int i = 0; i < 2; i++) {
    if (!same_btb_slot(e.slot[i], s.slot[i])) out << " slot" << i;
  }
  return out.str();
}

// The update's slots are those of the block's final prediction
std::string update_diff(const Update& e, const Update& s, bool with_meta) {
  std::ostringstream out;
  if (e.src != s.src) out << " src";
  if (e.start != s.start) out << " start";
  if (e.ctx != s.ctx) out << " ctx";
  for (int i = 0; i < 2; i++) {
    if (!same_slot(e.slot[i], s.slot[i])) out << " slot" << i;
  }
  if (e.cond_valid != s.cond_valid) out << " cond_valid";
  if ((e.cond_taken & e.cond_valid) != (s.cond_taken & e.cond_valid)) out << " cond_taken";
  if (e.new_valid != s.new_valid) out << " new_valid";
  if (e.new_valid) {
    if (e.new_pos != s.new_pos) out << " new_pos";
    if (e.new_kind != s.new_kind) out << " new_kind";
    if (e.new_rvc != s.new_rvc) out << " new_rvc";
    if (e.new_target != s.new_target) out << " new_target";
    if (e.new_taken != s.new_taken) out << " new_taken";
  }
  if (with_meta && e.ind_valid != s.ind_valid) out << " ind_valid";
  if (with_meta && e.ind_valid && e.ind_pos != s.ind_pos) out << " ind_pos";
  if (with_meta && e.ind_valid && e.ind_target != s.ind_target) out << " ind_target";
  Pred slots;
  slots.slot[0] = e.slot[0];
  slots.slot[1] = e.slot[1];
  Meta seen = s.meta;
  if (!with_meta) {
    Meta block_fields = e.meta;
    block_fields.ubtb_hit = seen.ubtb_hit;
    block_fields.ubtb_idx = seen.ubtb_idx;
    block_fields.btb_hit = seen.btb_hit;
    block_fields.btb_way = seen.btb_way;
    block_fields.bim_pred = seen.bim_pred;
    block_fields.bim_hyst = seen.bim_hyst;
    seen = block_fields;
  }
  std::string meta = meta_diff(e.meta, seen, slots);
  for (char letter : meta) {
    out << letter;
    if (letter == ' ') out << "meta.";
  }
  return out.str();
}

// Tree pseudo-LRU in heap order: node n has children 2n+1 and 2n+2, a bit of 0 puts the victim
// in the lower half and 1 in the upper half
unsigned plru_victim(uint64_t bits, int levels) {
  unsigned node = 0;
  unsigned index = 0;
  for (int level = 0; level < levels; level++) {
    unsigned bit = (bits >> node) & 1;
    index = (index << 1) | bit;
    node = 2 * node + 1 + bit;
  }
  return index;
}

uint64_t plru_touch(uint64_t bits, int levels, unsigned index) {
  unsigned node = 0;
  for (int level = 0; level < levels; level++) {
    unsigned side = (index >> (levels - 1 - level)) & 1;
    bits &= ~(uint64_t(1) << node);
    bits |= uint64_t(side ^ 1) << node;
    node = 2 * node + 1 + side;
  }
  return bits;
}

int sext(uint32_t value, int bits) {
  uint32_t sign = uint32_t(1) << (bits - 1);
  return int((value ^ sign) - sign);
}

// Instruction as predecode sees it
struct Decoded {
  bool rvc = false;
  uint8_t kind = kBrNone;
  int64_t offset_bytes = 0;
};

Decoded decode_insn(uint32_t insn) {
  Decoded d;
  if ((insn & 3) != 3) {
    d.rvc = true;
    uint32_t c = insn & 0xFFFF;
    unsigned quadrant = c & 3;
    unsigned funct3 = c >> 13;
    if (quadrant == 1 && funct3 == 5) {
      uint32_t imm = (((c >> 12) & 1) << 11) | (((c >> 11) & 1) << 4) | (((c >> 9) & 3) << 8) |
                     (((c >> 8) & 1) << 10) | (((c >> 7) & 1) << 6) | (((c >> 6) & 1) << 7) |
                     (((c >> 3) & 7) << 1) | (((c >> 2) & 1) << 5);
      d.kind = kBrJal;
      d.offset_bytes = sext(imm, 12);
    } else if (quadrant == 1 && (funct3 == 6 || funct3 == 7)) {
      uint32_t imm = (((c >> 12) & 1) << 8) | (((c >> 10) & 3) << 3) | (((c >> 5) & 3) << 6) |
                     (((c >> 3) & 3) << 1) | (((c >> 2) & 1) << 5);
      d.kind = kBrCond;
      d.offset_bytes = sext(imm, 9);
    } else if (quadrant == 2 && funct3 == 4) {
      unsigned bit12 = (c >> 12) & 1;
      unsigned rs1 = (c >> 7) & 31;
      unsigned rs2 = (c >> 2) & 31;
      if (rs2 == 0 && rs1 != 0) {
        if (bit12 == 0) {
          d.kind = is_link(rs1) ? kBrRet : kBrIjmp;
        } else if (is_link(rs1) && rs1 != 1) {
          d.kind = kBrRetcall;
        } else {
          d.kind = kBrIcall;
        }
      }
    }
    return d;
  }
  unsigned opcode = insn & 0x7F;
  unsigned rd = (insn >> 7) & 31;
  unsigned rs1 = (insn >> 15) & 31;
  unsigned funct3 = (insn >> 12) & 7;
  if (opcode == 0x6F) {
    uint32_t imm = (((insn >> 31) & 1) << 20) | (((insn >> 21) & 0x3FF) << 1) |
                   (((insn >> 20) & 1) << 11) | (((insn >> 12) & 0xFF) << 12);
    d.kind = is_link(rd) ? kBrCall : kBrJal;
    d.offset_bytes = sext(imm, 21);
  } else if (opcode == 0x67 && funct3 == 0) {
    if (is_link(rd) && is_link(rs1) && rs1 != rd) {
      d.kind = kBrRetcall;
    } else if (is_link(rd)) {
      d.kind = kBrIcall;
    } else if (is_link(rs1)) {
      d.kind = kBrRet;
    } else {
      d.kind = kBrIjmp;
    }
  } else if (opcode == 0x63) {
    uint32_t imm = (((insn >> 31) & 1) << 12) | (((insn >> 25) & 0x3F) << 5) |
                   (((insn >> 8) & 0xF) << 1) | (((insn >> 7) & 1) << 11);
    d.kind = kBrCond;
    d.offset_bytes = sext(imm, 13);
  }
  return d;
}

}  // namespace

// Shared helpers

uint16_t btb_set_of(uint64_t pc) { return uint16_t((pc & 0x1FF) ^ ((pc >> 9) & 0x1FF)); }

uint16_t btb_tag_of(uint64_t pc) {
  return uint16_t(((pc >> 9) & 0xFFF) ^ ((pc >> 21) & 0xFFF) ^ ((pc >> 33) & 0x1F));
}

uint16_t bim_block_of(uint64_t pc) { return uint16_t((pc & 0xFFF) ^ ((pc >> 12) & 0xFFF)); }

Pred predict_block(uint64_t start, const BlkDesc& desc, uint8_t dir, uint64_t ras_top) {
  Pred pred;
  pred.start = start;
  pred.slot[0] = desc.slot[0];
  pred.slot[1] = desc.slot[1];
  pred.dir = dir & 3;
  bool stop = false;
  for (int s = 0; s < 2; s++) {
    const SlotInfo& slot = desc.slot[s];
    bool slot_taken = slot.valid && (slot.kind != kBrCond || ((dir >> s) & 1));
    if (slot.valid && !stop) {
      if (slot.kind == kBrCond) {
        pred.hist_bits |= uint8_t(((dir >> s) & 1) << (pred.hist_cnt & 1));
        pred.hist_cnt = (pred.hist_cnt + 1) & 3;
      }
      if (slot_taken) {
        stop = true;
        pred.taken = true;
        pred.tslot = uint8_t(s);
      }
    }
  }
  if (pred.taken) {
    const SlotInfo& slot = desc.slot[pred.tslot];
    pred.len = uint8_t((slot.pos + insn_parcels(slot.rvc)) & 31);
    pred.next = is_ret(slot.kind) ? ras_top : slot.target;
    pred.path_push = true;
    pred.path_bits = uint8_t((start + slot.pos) & 3);
    pred.ras_op = ras_op_of(slot.kind);
    if (is_call(slot.kind)) pred.ras_push = pc_add(start, pred.len);
  } else {
    pred.len = desc.len;
    pred.next = pc_add(start, desc.len);
  }
  return pred;
}

std::string to_string(const Pred& pred) {
  std::ostringstream out;
  out << "{start " << hex(pred.start) << " len " << int(pred.len) << " slot0 "
      << slot_string(pred.slot[0]) << " slot1 " << slot_string(pred.slot[1]) << " dir "
      << int(pred.dir) << " taken " << pred.taken << " tslot " << int(pred.tslot) << " next "
      << hex(pred.next) << " hist " << int(pred.hist_cnt) << "/" << int(pred.hist_bits)
      << " path " << pred.path_push << "/" << int(pred.path_bits) << " ras "
      << int(pred.ras_op) << "/" << hex(pred.ras_push) << "}";
  return out.str();
}

std::string to_string(const Flush& flush) {
  if (!flush.valid) return "{none}";
  std::ostringstream out;
  out << "{src " << int(flush.src) << " id " << int(flush.id) << " cut " << int(flush.cut)
      << " whole " << flush.whole << " next " << hex(flush.next) << " next_from_ras "
      << flush.next_from_ras << " hist " << int(flush.hist_cnt) << "/" << int(flush.hist_bits)
      << " path " << flush.path_push << "/" << int(flush.path_bits) << " ras "
      << int(flush.ras_op) << "/" << hex(flush.ras_push) << " fencei " << flush.fencei << "}";
  return out.str();
}

std::string to_string(const Update& update) {
  std::ostringstream out;
  out << "{src " << int(update.src) << " start " << hex(update.start) << " ctx "
      << int(update.ctx) << " slot0 " << slot_string(update.slot[0]) << " slot1 "
      << slot_string(update.slot[1]) << " cond " << int(update.cond_valid) << "/"
      << int(update.cond_taken) << " new ";
  if (update.new_valid) {
    out << "{pos " << int(update.new_pos) << " kind " << int(update.new_kind) << " rvc "
        << update.new_rvc << " target " << hex(update.new_target) << " taken "
        << update.new_taken << "}";
  } else {
    out << "-";
  }
  out << " ind ";
  if (update.ind_valid) {
    out << "{pos " << int(update.ind_pos) << " target " << hex(update.ind_target) << "}";
  } else {
    out << "-";
  }
  out << " meta " << to_string(update.meta) << "}";
  return out.str();
}

std::string to_string(const BtbEntry& entry) {
  std::ostringstream out;
  out << "{tag " << hex(entry.tag) << " ctx " << int(entry.ctx) << " len " << int(entry.len)
      << " slot0 " << btb_slot_string(entry.slot[0]) << " slot1 "
      << btb_slot_string(entry.slot[1]) << "}";
  return out.str();
}

// Model state

struct UbtbEntry {
  bool valid = false;
  uint64_t start = 0;
  uint8_t ctx = 0;
  uint16_t set = 0;
  uint8_t way = 0;
  BlkDesc desc;
  uint8_t ctr[2] = {0, 0};
};

struct Outcome {
  uint8_t kind = kBrNone;
  bool rvc = false;
  bool taken = false;
  uint64_t target = 0;
};

struct NamedInsn {
  uint8_t off = 0;
  bool rvc = false;
  uint8_t kind = kBrNone;
  bool taken = false;
  bool cut_before = false;
  uint64_t target = 0;
};

struct Block {
  uint8_t id = 0;
  uint64_t start = 0;
  uint8_t ctx = 0;
  uint64_t s1_cycle = 0;
  Pred s1;
  Meta meta;
  BlkDesc desc;
  BtbEntry btb_entry;
  bool btb_read = false;
  bool direction_read = false;

  // A way miss keeps the block in S2 for a second cycle, which reads the other valid ways
  uint8_t hold = 0;
  uint8_t second_ways = 0;

  // Loop buffer marks
  bool replay = false;
  bool first_replay = false;
  bool captured = false;
  bool capture_dropped = false;  // the capture was dropped before the block's delivery may start
  bool bim_read = false;
  uint16_t ckpt_head = 0;
  uint16_t ckpt_path = 0;

  // Direction and target predictor reads
  TableIndex index;
  uint32_t sc_line = 0;
  IttEntry itt_entry[kIttTables];
  uint8_t s3_dir = 0;

  // Loop record, and whether a loop-table clear took the block's match with it
  bool loop_rec = false;
  uint16_t loop_after = 0;
  bool loop_cleared = false;

  bool s3_done = false;
  Pred s3;
  uint8_t s3_ras_ptr = 0;
  uint64_t s3_ras_top = 0;
  bool is_final = false;

  // Return-stack record
  bool ras_rec = false;
  uint8_t ras_ptr_before = 0;
  uint8_t ras_op = kRasNone;
  uint64_t ras_value = 0;

  uint8_t len = 0;
  std::map<uint8_t, Outcome> outcomes;
  bool cut_branch = false;
  Redirect cut_redirect;
  bool cut_before = false;
  uint8_t cut_off = 0;

  bool saw_last = false;
  int committed_end = 0;
  bool any_commit = false;

  // Predecode view
  bool walked = false;
  uint8_t first_off = 0;
  bool straddle_out = false;
  bool walk_found = false;
  NamedInsn walk_named;
  bool decode_flushed = false;
  bool complete = false;
  bool oldest_done = false;
  uint64_t complete_cycle = 0;

  uint64_t s2_last_cycle() const { return s1_cycle + 1 + hold; }
  uint64_t s3_cycle() const { return s1_cycle + 2 + hold; }
  uint64_t s4_cycle() const { return s1_cycle + 3 + hold; }
};

struct BtbWrite;
struct BimWrite;

// Loop buffer sequencer states
enum class Sequencer { kIdle, kCapture, kLocked };

struct PendingUpdate {
  Update update;
  uint64_t cycle = 0;
  uint8_t id = 0;
};

class OlModelImpl {
 public:
  OlModelImpl() = default;
  explicit OlModelImpl(uint64_t reset_pc) { reset(reset_pc); }

  void reset(uint64_t reset_pc);
  bool step(uint64_t cycle, const Inputs& in, const Trace& trace);

  bool training_waits(uint64_t cycle, uint64_t cycles) const;
  const LoopTable& loop_table() const { return loop_; }
  uint64_t capture_start() const { return sequencer_ == Sequencer::kCapture ? armed_start_ : 0; }
  bool captured(uint8_t id) const {
    const int index = block_index(id);
    return index >= 0 && blocks_[index].captured;
  }
  void load_btb(uint16_t set, uint8_t way, const BtbEntry& entry) {
    btb_[set][way] = entry;
    btb_valid_[set] |= uint8_t(1u << way);
  }
  void load_loop(int index, const LoopEntry& entry) { loop_.entry[index] = entry; }

  std::string error;
  Stats stats;
  bool verbose = false;
  uint32_t check_groups = kCheckAll;
  bool fault_free = false;
  std::function<bool(uint64_t, uint16_t*)> read_parcel;

 private:
  // Failure reporting
  bool fail(const std::string& what, const std::string& expected, const std::string& seen);
  void note(const std::string& text);

  // Contexts
  int context_id(const Context& ctx);

  // Reads
  int ubtb_lookup(uint64_t start, uint8_t ctx) const;
  bool btb_lookup(uint64_t start, uint8_t ctx, uint8_t* way, BtbEntry* entry,
                  uint8_t ways = 0xF) const;
  void btb_read_s1(Block& block);
  void btb_read_second(Block& block);
  void btb_hit(Block& block, uint8_t way);
  BlkDesc expand(uint64_t start, const BtbEntry& entry, uint8_t ctx) const;
  uint64_t ras_value_at(uint8_t pos, const Block* below) const;
  uint64_t ras_top() const { return ras_value_at(ras_ptr_, nullptr); }
  uint64_t ras_top_s1(unsigned* pending, unsigned* pops) const;
  std::array<uint64_t, 4> ghist() const;

  // Blocks
  Block* find_block(uint8_t id);
  int block_index(uint8_t id) const;
  void remove_younger(int index);

  // Steps
  bool check_s1(const Trace& trace);
  Pred s3_predict(const Block& block, Meta* meta) const;
  bool expected_redirect_flush(const Redirect& redirect, Flush* flush, NamedInsn* named);
  bool expected_decode_flush(const Trace& trace, Flush* flush, NamedInsn* named,
                             Update* decode_update, bool* checked);
  bool compare_flush(const Flush& expected, const Flush& seen, unsigned checks);
  void apply_cut_flush(Block& block, const Flush& flush, const NamedInsn& named,
                       uint64_t next_start);
  void do_s3(Block& block);
  void do_s3_ubtb(const Block& block, uint8_t dir);
  bool set_written_in_flight(const Block& block) const;
  void walk_block(Block& block, bool rules);
  bool form_commit_update(Block& block, Update* update);
  bool check_retire(const Trace& trace);
  bool check_updates(const Trace& trace);
  BtbWrite btb_merge(const Update& update) const;
  bool check_btb_write(const Trace& trace);
  void invalidate_ubtb_copies();
  BimWrite bim_train(const Update& update) const;
  bool check_bim_write(const Trace& trace);
  void apply_csr(const CsrReq& req);
  void clear_ubtb();
  void start_flush_command(uint32_t mask, uint64_t cycle);
  bool discards(uint32_t array) const;
  void apply_flush_command();
  void start_reclaim(uint8_t id);
  bool reclaim_busy() const;
  void lookup_context(const Context& ctx);
  bool check_reclaim_sweep(const Trace& trace);
  void apply_reclaim(uint8_t id);
  void reclaim_indirect(uint8_t id);
  void clear_ras();
  void queue_update(const PendingUpdate& pending);

  // Direction and target predictors
  void predictor_reads_s1(Block& block);
  void predictor_reads_s2(Block& block);
  uint8_t s3_directions(const Block& block, Meta* meta) const;
  Pred s4_predict(const Block& block, Meta* meta) const;
  uint16_t loop_spec(int entry) const;
  void write_loop_record(Block& block, uint8_t len, uint8_t hist_cnt, uint8_t hist_bits);
  void train_at_retire(const Update& update);
  void queue_predictor_update(const PendingUpdate& pending);
  bool check_predictor_state(const Trace& trace);
  bool check_tage_writes(const Trace& trace);
  bool check_sc_write(const Trace& trace);
  bool check_itt_writes(const Trace& trace);
  void reset_predictors();
  void clear_predictor_queues();
  void flush_predictors(uint32_t mask);
  void clear_predictor_flops();
  bool bim_front_silent() const;
  bool tage_front_silent(int t) const;
  bool sc_front_silent() const;
  bool itt_front_silent(int j) const;
  bool check_silent(const Trace& trace, bool first_pass);
  std::string write_owner(const PendingUpdate& pending) const;

  // Loop buffer
  bool closing_block(const Block& block, const Pred& pred, const Meta& meta) const;
  bool eligible(const Block& block, const Pred& pred, const Meta& meta) const;
  bool sequencer_locks(const Block& block, const Pred& pred, const Meta& meta) const;
  void sequencer_s3(Block& block, bool lock, Sequencer at_start);
  void end_sequencer(const char* why);
  void drop_capture();

  // History
  void push_hist(unsigned bit);
  void push_path(unsigned bits) { path_ = uint16_t(((path_ << 2) | (bits & 3)) & 0xFFFF); }

  uint64_t cycle_ = 0;
  uint32_t ctrl_ = kCtrlReset;

  // Contexts
  bool ctx_valid_[kCtxIds] = {};
  Context ctx_key_[kCtxIds];
  uint8_t ctx_cur_ = 0;
  uint64_t ctx_last_use_[kCtxIds] = {};

  // Micro-BTB
  UbtbEntry ubtb_[kUbtbEntries];
  uint64_t ubtb_plru_ = 0;

  // BTB
  BtbEntry btb_[kBtbSets][kBtbWays];
  uint8_t btb_valid_[kBtbSets] = {};
  uint8_t btb_plru_[kBtbSets] = {};
  RegionEntry region_[kRegionEntries];
  uint8_t region_rr_ = 0;
  struct Touch {
    uint64_t cycle;
    uint16_t set;
    uint8_t way;
  };
  std::deque<Touch> btb_touches_;
  void add_touch(const Touch& touch) {
    auto at = btb_touches_.end();
    while (at != btb_touches_.begin() && std::prev(at)->cycle > touch.cycle) --at;
    btb_touches_.insert(at, touch);
  }
  bool ubtb_stale_ = false;
  bool ubtb_stale_all_ = false;
  uint16_t ubtb_stale_set_ = 0;
  struct SetWrite {
    uint64_t cycle;
    uint16_t set;
    bool region;
  };
  std::deque<SetWrite> btb_set_writes_;
  uint8_t s1_valid_start_ = 0;
  uint8_t s1_plru_start_ = 0;

  // Bimodal
  uint8_t bim_pred_[kSramRows * kBimRowBits] = {};
  uint8_t bim_hyst_[kSramRows * kBimHystRowBits] = {};

  // Return stack
  uint64_t ras_value_[kRasEntries] = {};
  uint8_t ras_ctx_[kRasEntries] = {};
  uint8_t ras_ptr_ = 0;

  // History
  uint8_t ring_[kGhistRingBits] = {};
  uint16_t head_ = 0;
  uint16_t path_ = 0;

  // FTQ mirror, oldest first
  std::deque<Block> blocks_;
  bool have_next_id_ = false;
  uint8_t next_id_ = 0;
  uint64_t next_start_ = 0;
  uint64_t last_s1_cycle_ = 0;
  bool any_s1_ = false;
  uint64_t no_s1_cycle_ = ~uint64_t(0);
  bool prev_straddle_out_ = false;
  uint64_t prev_end_ = 0;

  // Update path
  std::deque<PendingUpdate> expect_commit_;
  std::deque<PendingUpdate> expect_decode_;
  std::deque<PendingUpdate> btb_queue_;
  std::deque<PendingUpdate> bim_queue_;

  // Tagged tables, corrector, indirect tables and loop predictor
  TageLine tage_[kTageTables][kTageRows];
  uint32_t sc_[kSramRows] = {};
  uint8_t sc_thr_ = kScThrReset;
  IttEntry itt_[kIttTables][kIttRows];
  LoopTable loop_;
  std::deque<PendingUpdate> tage_queue_[kTageTables];
  std::deque<PendingUpdate> sc_queue_;
  std::deque<PendingUpdate> itt_queue_[kIttTables];
  int aging_count_ = 0;
  uint64_t aging_wraps_ = 0;
  int aging_last_row_[kTageTables] = {};
  uint64_t aging_pass_wrap_[kTageTables] = {};
  uint32_t predictor_clear_mask_ = 0;
  uint64_t sc_sweep_last_ = 0;
  bool loop_clear_seen_ = false;
  uint64_t loop_clear_cycle_ = 0;
  bool silent_bim_ = false;
  bool silent_tage_[kTageTables] = {};
  bool silent_sc_ = false;
  bool silent_itt_[kIttTables] = {};
  uint64_t predictor_clear_cycle_ = 0;

  // Flush command in progress
  bool flush_cmd_ = false;
  uint64_t flush_cmd_cycle_ = 0;
  uint32_t flush_cmd_mask_ = 0;
  bool flush_cmd_discard_ = false;
  bool ras_clear_ = false;
  uint64_t ras_clear_cycle_ = 0;
  bool lock_end_ = false;
  uint64_t lock_end_cycle_ = 0;

  // Context ID reclaim in progress, from its lookup to the end of its sweep in cycle d + 513
  bool reclaim_ = false;
  uint8_t reclaim_id_ = 0;
  bool reclaim_apply_ = false;
  uint64_t reclaim_drain_cycle_ = 0;
  bool reclaim_sweep_ = false;

  // Context lookup that waits for a free ID or for the end of a reclaim
  bool lookup_pending_ = false;
  Context lookup_ctx_;

  // Loop buffer sequencer, and the run of blocks at S3 since the last taken one
  struct Recorded {
    uint64_t start = 0;
    BlkDesc desc;
    uint8_t dir = 0;
  };
  struct RunBlock {
    uint64_t start = 0;
    uint8_t len = 0;
    uint8_t hist_cnt = 0;
  };
  Sequencer sequencer_ = Sequencer::kIdle;
  uint64_t closing_pc_ = 0;
  uint64_t armed_start_ = 0;
  uint8_t loop_index_ = 0;
  uint16_t lock_trip_ = 0;
  std::vector<Recorded> recording_;
  size_t replay_next_ = 0;
  uint16_t replay_count_ = 0;
  bool replay_first_ = false;
  std::vector<RunBlock> run_;
  size_t run_length_ = 0;
  bool redirect_pending_ = false;
  uint8_t redirect_block_ = 0;

  // Loop entries that this cycle searches at S2 or reads at S3, the keys searched, the entries
  // whose records its flush removes or rewrites, and those that its S3 gives a record
  uint32_t loop_looked_up_ = 0;
  std::vector<uint16_t> loop_keys_searched_;
  uint32_t loop_flushed_ = 0;
  uint32_t loop_recorded_ = 0;
  uint32_t loop_trained_ = 0;
};

void OlModelImpl::reset(uint64_t reset_pc) {
  Stats kept_stats = stats;
  bool kept_verbose = verbose;
  uint32_t kept_checks = check_groups;
  bool kept_fault_free = fault_free;
  std::function<bool(uint64_t, uint16_t*)> kept_reader = read_parcel;
  *this = OlModelImpl();
  stats = kept_stats;
  verbose = kept_verbose;
  check_groups = kept_checks;
  fault_free = kept_fault_free;
  read_parcel = kept_reader;
  ctx_valid_[0] = true;
  ctx_key_[0] = Context{3, 0};
  next_start_ = reset_pc & kPcMask;
  for (auto& bit : bim_hyst_) bit = 1;
  reset_predictors();
}

// Failure reporting

bool OlModelImpl::fail(const std::string& what, const std::string& expected,
                       const std::string& seen) {
  std::ostringstream out;
  out << "cycle " << cycle_ << ": " << what << "\n  expected " << expected << "\n  seen     "
      << seen;
  error = out.str();
  return false;
}

void OlModelImpl::note(const std::string& text) {
  if (verbose) {
    std::fprintf(stderr, "model %llu: %s\n", static_cast<unsigned long long>(cycle_),
                 text.c_str());
  }
}

// Contexts

// A new context takes the lowest free ID. Without one, the least recently used ID that no block
// in flight and no queued update carries is reclaimed (see start_reclaim).
int OlModelImpl::context_id(const Context& ctx) {
  Context key = ctx;
  if (key.priv == 3) key.asid = 0;
  int id = -1;
  for (int i = 0; i < kCtxIds && id < 0; i++) {
    if (ctx_valid_[i] && ctx_key_[i].priv == key.priv && ctx_key_[i].asid == key.asid) id = i;
  }
  for (int i = 0; i < kCtxIds && id < 0; i++) {
    if (!ctx_valid_[i]) id = i;
  }
  if (id < 0) {
    bool carried[kCtxIds] = {};
    carried[ctx_cur_] = true;
    for (const Block& block : blocks_) carried[block.ctx] = true;
    std::vector<const std::deque<PendingUpdate>*> queues = {&btb_queue_, &bim_queue_, &sc_queue_,
                                                            &expect_commit_, &expect_decode_};
    for (const auto& queue : tage_queue_) queues.push_back(&queue);
    for (const auto& queue : itt_queue_) queues.push_back(&queue);
    for (const auto* queue : queues) {
      for (const PendingUpdate& pending : *queue) carried[pending.update.ctx] = true;
    }
    for (int i = 0; i < kCtxIds; i++) {
      if (!carried[i] && (id < 0 || ctx_last_use_[i] < ctx_last_use_[id])) id = i;
    }
    if (id < 0) return -1;
    start_reclaim(uint8_t(id));
  }
  ctx_valid_[id] = true;
  ctx_key_[id] = key;
  ctx_last_use_[ctx_cur_] = cycle_;
  ctx_last_use_[id] = cycle_;
  return id;
}

// Reads

int OlModelImpl::ubtb_lookup(uint64_t start, uint8_t ctx) const {
  if (!(ctrl_ & kCtrlUbtb) || !(ctrl_ & kCtrlBtb)) return -1;
  for (int i = 0; i < kUbtbEntries; i++) {
    if (ubtb_[i].valid && ubtb_[i].start == start && ubtb_[i].ctx == ctx) return i;
  }
  return -1;
}

BlkDesc OlModelImpl::expand(uint64_t start, const BtbEntry& entry, uint8_t ctx) const {
  BlkDesc desc;
  desc.len = entry.len;
  for (int s = 0; s < 2; s++) {
    const BtbSlot& slot = entry.slot[s];
    SlotInfo& info = desc.slot[s];
    info.valid = slot.valid;
    info.pos = slot.pos;
    info.kind = slot.kind;
    info.rvc = slot.rvc;
    uint64_t upper = slot.far_target ? region_[slot.region].upper : (start >> 20);
    info.target = ((upper << 20) | (slot.offset & kOffsetMask)) & kPcMask;
    const RegionEntry& region = region_[slot.region];
    if (slot.far_target && (region.ctx != ctx || region.reclaimed)) info.valid = false;
  }

  // Move slot 1 down when slot 0 was dropped for its context
  if (!desc.slot[0].valid && desc.slot[1].valid) {
    desc.slot[0] = desc.slot[1];
    desc.slot[1] = SlotInfo{};
  }
  return desc;
}

bool OlModelImpl::btb_lookup(uint64_t start, uint8_t ctx, uint8_t* way, BtbEntry* found,
                             uint8_t ways) const {
  uint16_t set = btb_set_of(start);
  uint16_t tag = btb_tag_of(start);
  for (int w = 0; w < kBtbWays; w++) {
    const BtbEntry& entry = btb_[set][w];
    if (((btb_valid_[set] & ways) >> w & 1) && entry.tag == tag && entry.ctx == ctx) {
      *way = uint8_t(w);
      *found = entry;
      return true;
    }
  }
  return false;
}

// The hit way is touched at the end of the cycle after its read, and the targets are expanded
// then, because the region table is read in S2
void OlModelImpl::btb_hit(Block& block, uint8_t way) {
  block.meta.btb_hit = true;
  block.meta.btb_way = way;
  add_touch(Touch{cycle_ + 1, btb_set_of(block.start), way});
  block.desc = expand(block.start, block.btb_entry, block.ctx);
}

// With way prediction the valid bits and tree at the start of the cycle choose the one way to
// read: the most recently used way when it is valid, else the lowest valid way
void OlModelImpl::btb_read_s1(Block& block) {
  uint8_t way = 0;
  if (!(ctrl_ & kCtrlWaypred)) {
    if (btb_lookup(block.start, block.ctx, &way, &block.btb_entry)) btb_hit(block, way);
    return;
  }

  const uint8_t valid = s1_valid_start_;
  if (valid == 0) return;
  const uint8_t tree = s1_plru_start_;
  const unsigned side = ~tree & 1;
  unsigned predicted = side ? 2 + (~tree >> 2 & 1) : (~tree >> 1 & 1);
  if (!(valid >> predicted & 1)) {
    predicted = 0;
    while (!(valid >> predicted & 1)) predicted++;
  }
  if (btb_lookup(block.start, block.ctx, &way, &block.btb_entry, uint8_t(1u << predicted))) {
    btb_hit(block, way);
    return;
  }
  block.second_ways = uint8_t(valid & ~(1u << predicted));
  block.hold = block.second_ways != 0;
}

// The second read of a way miss, in the first S2 cycle, decides the hit in the second. The
// predicted way keeps its first-read miss, and CTRL.BTB clear in that cycle leaves the block a
// miss with no second read.
void OlModelImpl::btb_read_second(Block& block) {
  if (!(ctrl_ & kCtrlBtb)) return;
  uint8_t way = 0;
  if (btb_lookup(block.start, block.ctx, &way, &block.btb_entry, block.second_ways)) {
    btb_hit(block, way);
  }
}

// Value at a stack position: the youngest surviving block that pushed there, else the committed
// value. With below set, only blocks older than it count.
uint64_t OlModelImpl::ras_value_at(uint8_t pos, const Block* below) const {
  bool skipping = below != nullptr;
  for (auto it = blocks_.rbegin(); it != blocks_.rend(); ++it) {
    if (skipping) {
      if (&*it == below) skipping = false;
      continue;
    }
    if (!it->ras_rec) continue;
    int push_pos = -1;
    if (it->ras_op == kRasPush) push_pos = (it->ras_ptr_before + 1) % kRasEntries;
    if (it->ras_op == kRasPopPush) push_pos = it->ras_ptr_before;
    if (push_pos == pos) return it->ctx == ctx_cur_ ? it->ras_value : 0;
  }
  return ras_ctx_[pos] == ctx_cur_ ? ras_value_[pos] : 0;
}

// S1 reads the top as the S1 predictions of the blocks in S2 and S3 leave it. Their operations
// are not yet on the stack, because each lands at its own S3.
uint64_t OlModelImpl::ras_top_s1(unsigned* pending, unsigned* pops) const {
  *pending = 0;
  *pops = 0;
  if (!(ctrl_ & kCtrlRas)) return ras_top();

  // Apply the pending operations, oldest first
  uint8_t ptr = ras_ptr_;
  std::map<uint8_t, uint64_t> pushed;
  for (const Block& block : blocks_) {
    if (block.s3_done || block.s1.ras_op == kRasNone) continue;
    const uint64_t value = block.ctx == ctx_cur_ ? block.s1.ras_push : 0;
    *pending += 1;
    *pops += block.s1.ras_op == kRasPop;
    if (block.s1.ras_op == kRasPush) {
      ptr = uint8_t((ptr + 1) % kRasEntries);
      pushed[ptr] = value;
    } else if (block.s1.ras_op == kRasPop) {
      ptr = uint8_t((ptr + kRasEntries - 1) % kRasEntries);
    } else if (block.s1.ras_op == kRasPopPush) {
      pushed[ptr] = value;
    }
  }

  auto found = pushed.find(ptr);
  return found != pushed.end() ? found->second : ras_value_at(ptr, nullptr);
}

std::array<uint64_t, 4> OlModelImpl::ghist() const {
  std::array<uint64_t, 4> bits{};
  for (int k = 0; k < kGhistUsedBits; k++) {
    unsigned index = (head_ + kGhistRingBits - 1 - k) % kGhistRingBits;
    if (ring_[index]) bits[k / 64] |= uint64_t(1) << (k % 64);
  }
  return bits;
}

void OlModelImpl::push_hist(unsigned bit) {
  ring_[head_] = uint8_t(bit & 1);
  head_ = uint16_t((head_ + 1) % kGhistRingBits);
}

// Blocks

int OlModelImpl::block_index(uint8_t id) const {
  for (size_t i = 0; i < blocks_.size(); i++) {
    if (blocks_[i].id == id) return int(i);
  }
  return -1;
}

Block* OlModelImpl::find_block(uint8_t id) {
  int index = block_index(id);
  return index < 0 ? nullptr : &blocks_[index];
}

void OlModelImpl::remove_younger(int index) {
  blocks_.erase(blocks_.begin() + index + 1, blocks_.end());
}

// S1

bool OlModelImpl::check_s1(const Trace& trace) {
  if (!trace.s1_valid) return true;
  stats.s1_checks++;
  std::string id_text = "block " + std::to_string(trace.s1_id);
  if (trace.flush.valid) return fail("S1 fired in a flush cycle", "no S1", id_text);
  if (cycle_ == no_s1_cycle_) {
    return fail("S1 fired in the cycle after a redirect", "no S1", id_text);
  }
  if (blocks_.size() >= size_t(kFtqEntries)) {
    return fail("S1 fired with every FTQ entry in use", "no S1", id_text);
  }
  if ((flush_cmd_ && cycle_ > flush_cmd_cycle_) || lock_end_) {
    return fail("S1 fired during a flush command", "no S1", id_text);
  }
  if (have_next_id_ && trace.s1_id != next_id_) {
    return fail("S1 block ID", std::to_string(next_id_), std::to_string(trace.s1_id));
  }
  if (trace.s1_pc != next_start_) {
    return fail("S1 start of " + id_text, hex(next_start_), hex(trace.s1_pc));
  }

  Block block;
  block.id = trace.s1_id;
  block.start = trace.s1_pc;
  block.ctx = ctx_cur_;
  block.s1_cycle = cycle_;
  block.ckpt_head = head_;
  block.ckpt_path = path_;

  // Compare the history before the block
  std::array<uint64_t, 4> bits = ghist();
  for (int word = 0; word < 4; word++) {
    if (bits[word] != trace.s1_ghist[word]) {
      std::string expected;
      std::string seen;
      for (int w = 3; w >= 0; w--) {
        expected += hex(bits[w]) + " ";
        seen += hex(trace.s1_ghist[w]) + " ";
      }
      return fail("S1 global history of " + id_text + " (words 3 to 0)", expected, seen);
    }
  }
  if (path_ != trace.s1_path) {
    return fail("S1 path history of " + id_text, hex(path_), hex(trace.s1_path));
  }

  // While locked, every block comes from the recording, except a closing block whose count has
  // reached the trip count kept at the lock, which the arrays predict
  bool replay = false;
  const Recorded* recorded = nullptr;
  if (sequencer_ == Sequencer::kLocked) {
    recorded = &recording_[replay_next_];
    const bool closing = replay_next_ + 1 == recording_.size();
    if (closing && replay_count_ == lock_trip_) {
      end_sequencer("exit at the trip count");
    } else {
      replay = true;
      block.replay = true;
      block.first_replay = replay_first_;
      replay_first_ = false;
      replay_next_ = closing ? 0 : replay_next_ + 1;
      if (closing) replay_count_++;
    }
  }
  if (trace.s1_replay != replay) {
    return fail("S1 replay of " + id_text + " at " + hex(block.start), std::to_string(replay),
                std::to_string(trace.s1_replay));
  }

  // Search the micro-BTB
  BlkDesc miss;
  miss.len = kBlockParcels;
  int hit = replay ? -1 : ubtb_lookup(block.start, block.ctx);
  uint8_t dir = 0;
  if (hit >= 0) {
    dir = uint8_t((((ubtb_[hit].ctr[1] >> 1) & 1) << 1) | ((ubtb_[hit].ctr[0] >> 1) & 1));
  }
  unsigned pending = 0;
  unsigned pops = 0;
  const uint64_t top = ras_top_s1(&pending, &pops);
  if (replay) {
    block.s1 = predict_block(block.start, recorded->desc, recorded->dir, top);
  } else {
    block.s1 = predict_block(block.start, hit >= 0 ? ubtb_[hit].desc : miss, dir, top);
  }

  // Count the returns that read operations not yet on the stack
  if (block.s1.taken && is_ret(block.s1.slot[block.s1.tslot].kind)) {
    stats.s1_returns_pending += pending > 0;
    stats.s1_returns_two_pops += pops == 2;
  }
  block.meta.ubtb_hit = hit >= 0;
  block.meta.ubtb_idx = hit >= 0 ? uint8_t(hit) : 0;
  if (trace.s1_ubtb_hit != (hit >= 0)) {
    return fail("S1 micro-BTB hit of " + id_text + " at " + hex(block.start),
                std::to_string(hit >= 0), std::to_string(trace.s1_ubtb_hit));
  }
  unsigned mask = (1u << block.s1.hist_cnt) - 1;
  if (trace.s1_next != block.s1.next || trace.s1_hist_cnt != block.s1.hist_cnt ||
      (trace.s1_hist_bits & mask) != (block.s1.hist_bits & mask)) {
    std::ostringstream expected;
    std::ostringstream seen;
    expected << "next " << hex(block.s1.next) << " hist " << int(block.s1.hist_cnt) << "/"
             << int(block.s1.hist_bits);
    seen << "next " << hex(trace.s1_next) << " hist " << int(trace.s1_hist_cnt) << "/"
         << int(trace.s1_hist_bits);
    return fail("S1 prediction of " + id_text + " at " + hex(block.start), expected.str(),
                seen.str());
  }

  // A micro-BTB hit stands in for the BTB read and, without a conditional branch, for the
  // direction reads, whatever CTRL.FILTER holds. A write offered to the BTB port for the entry's
  // set, or one that writes a region entry, makes the block read as a micro-BTB miss would. A
  // granted write was offered in its cycle too.
  block.desc = replay ? recorded->desc : miss;
  bool filtered = hit >= 0;
  if (filtered) {
    const uint16_t set = ubtb_[hit].set;
    const bool offered =
        trace.btb_offer_valid && (trace.btb_offer_set == set || trace.btb_offer_region);
    const bool granted = ubtb_stale_ && (ubtb_stale_all_ || ubtb_stale_set_ == set);
    if (offered || granted) filtered = false;
  }
  block.btb_read = (ctrl_ & kCtrlBtb) && !filtered && !replay;
  block.direction_read =
      (ctrl_ & kCtrlTage) && !(filtered && !has_cond(ubtb_[hit].desc)) && !replay;

  // Take the description, BTB fields and pseudo-LRU touch of a filtered hit from the entry. With
  // CTRL.FILTER clear the BTB read may still be made, but its result is never used.
  if (filtered) {
    const UbtbEntry& entry = ubtb_[hit];
    block.desc = entry.desc;
    block.meta.btb_hit = true;
    block.meta.btb_way = entry.way;
    add_touch(Touch{cycle_ + 1, entry.set, entry.way});
  }

  // Launch the bimodal read
  if (block.direction_read) {
    block.bim_read = true;
    for (int s = 0; s < 2; s++) {
      unsigned index = (unsigned(bim_block_of(block.start)) << 1) | unsigned(s);
      block.meta.bim_pred |= uint8_t(bim_pred_[index] << s);
      block.meta.bim_hyst |= uint8_t(bim_hyst_[index >> 2] << s);
    }
  }

  predictor_reads_s1(block);

  // Touch the hit entry and push the S1 bits
  if (hit >= 0) ubtb_plru_ = plru_touch(ubtb_plru_, 5, unsigned(hit));
  for (int k = 0; k < block.s1.hist_cnt; k++) push_hist((block.s1.hist_bits >> k) & 1);
  if (block.s1.path_push) push_path(block.s1.path_bits);

  note("S1 block " + std::to_string(block.id) + " " + to_string(block.s1));
  next_id_ = uint8_t((block.id + 1) & 63);
  have_next_id_ = true;
  next_start_ = block.s1.next;
  last_s1_cycle_ = cycle_;
  any_s1_ = true;
  blocks_.push_back(block);
  return true;
}

// S3

Pred OlModelImpl::s3_predict(const Block& block, Meta* meta) const {
  *meta = block.meta;
  uint8_t dir = s3_directions(block, meta);
  return predict_block(block.start, block.desc, dir, ras_top());
}

void OlModelImpl::do_s3(Block& block) {
  block.s3_dir = s3_directions(block, &block.meta);
  Pred pred = predict_block(block.start, block.desc, block.s3_dir, ras_top());
  block.s3 = pred;
  block.s3_ras_ptr = ras_ptr_;
  block.s3_ras_top = ras_top();
  block.s3_done = true;
  block.len = pred.len;

  // Apply the return-stack operation
  block.ras_rec = true;
  block.ras_ptr_before = ras_ptr_;
  block.ras_op = (ctrl_ & kCtrlRas) ? pred.ras_op : uint8_t(kRasNone);
  block.ras_value = pred.ras_push;
  if (block.ras_op == kRasPush) ras_ptr_ = uint8_t((ras_ptr_ + 1) % kRasEntries);
  if (block.ras_op == kRasPop) ras_ptr_ = uint8_t((ras_ptr_ + kRasEntries - 1) % kRasEntries);

  write_loop_record(block, pred.len, pred.hist_cnt, pred.hist_bits);
  if (block.loop_rec) loop_recorded_ |= 1u << block.meta.loop.idx;
  if ((ctrl_ & kCtrlUbtb) && (ctrl_ & kCtrlBtb) && !block.replay &&
      !set_written_in_flight(block)) {
    do_s3_ubtb(block, pred.dir);
  }
  if (verbose) note("S3 block " + std::to_string(block.id) + " " + to_string(block.meta));
}

// A BTB write to the block's set, or any region write, from its S1 cycle up to the cycle before
// its S3 may have changed what the block read, so its S3 neither fills nor invalidates a
// micro-BTB entry
bool OlModelImpl::set_written_in_flight(const Block& block) const {
  uint16_t set = btb_set_of(block.start);
  for (const SetWrite& write : btb_set_writes_) {
    const bool relevant = write.set == set || write.region;
    if (relevant && write.cycle >= block.s1_cycle && write.cycle < cycle_) return true;
  }
  return false;
}

// The victim comes from the pseudo-LRU tree with the S1 touch of the cycle applied
void OlModelImpl::do_s3_ubtb(const Block& block, uint8_t dir) {
  int match = -1;
  for (int i = 0; i < kUbtbEntries; i++) {
    if (ubtb_[i].valid && ubtb_[i].start == block.start && ubtb_[i].ctx == block.ctx) {
      match = i;
      break;
    }
  }
  if (!block.meta.btb_hit) {
    if (match >= 0) ubtb_[match].valid = false;
    return;
  }
  UbtbEntry entry;
  int index = match;
  for (int s = 0; s < 2; s++) {
    unsigned taken = (dir >> s) & 1;
    if (match >= 0) {
      uint8_t ctr = ubtb_[match].ctr[s];
      entry.ctr[s] = taken ? uint8_t(ctr < 3 ? ctr + 1 : 3) : uint8_t(ctr > 0 ? ctr - 1 : 0);
    } else {
      entry.ctr[s] = taken ? 2 : 1;
    }
  }
  if (index < 0) {
    for (int i = 0; i < kUbtbEntries && index < 0; i++) {
      if (!ubtb_[i].valid) index = i;
    }
    if (index < 0) index = int(plru_victim(ubtb_plru_, 5));
  }
  entry.valid = true;
  entry.start = block.start;
  entry.ctx = block.ctx;
  entry.set = btb_set_of(block.start);
  entry.way = block.meta.btb_way;
  entry.desc = block.desc;
  ubtb_[index] = entry;
  ubtb_plru_ = plru_touch(ubtb_plru_, 5, unsigned(index));
}

// Loop buffer

// A closing block ends at the taken backward branch of a confident loop entry that continues
// on taken, with a body of at most 128 parcels
bool OlModelImpl::closing_block(const Block& block, const Pred& pred, const Meta& meta) const {
  if (!pred.taken || pred.hist_cnt != 1) return false;
  const SlotInfo& slot = pred.slot[pred.tslot];
  if (slot.kind != kBrCond || !meta.loop.used || meta.loop.slot != pred.tslot) return false;
  if (!loop_.entry[meta.loop.idx].dir) return false;
  const uint64_t slot_pc = pc_add(block.start, slot.pos);
  const uint64_t end = pc_add(block.start, pred.len);
  return pred.next <= slot_pc && end - pred.next <= kLpbufParcels;
}

// The run since the last taken block must be contiguous fall-through blocks without a
// conditional, start at the target, and hold at most eight blocks with the closing one. No
// back-end redirect may be pending.
bool OlModelImpl::eligible(const Block& block, const Pred& pred, const Meta& meta) const {
  if (redirect_pending_ || !closing_block(block, pred, meta)) return false;
  if (run_length_ + 1 > kLpbufBlocks) return false;
  uint64_t expected = pred.next;
  for (const RunBlock& earlier : run_) {
    if (earlier.start != expected || earlier.hist_cnt != 0) return false;
    expected = pc_add(earlier.start, earlier.len);
  }
  return block.start == expected;
}

bool OlModelImpl::sequencer_locks(const Block& block, const Pred& pred, const Meta& meta) const {
  if (sequencer_ != Sequencer::kCapture || !(ctrl_ & kCtrlLpbuf)) return false;
  if (recording_.size() >= kLpbufBlocks || !pred.taken) return false;
  const uint64_t slot_pc = pc_add(block.start, pred.slot[pred.tslot].pos);
  return slot_pc == closing_pc_ && eligible(block, pred, meta);
}

// A replayed block in flight may find the capture gone when its delivery starts
void OlModelImpl::drop_capture() {
  for (Block& block : blocks_) block.capture_dropped |= block.replay;
}

void OlModelImpl::end_sequencer(const char* why) {
  if (sequencer_ == Sequencer::kIdle) return;
  sequencer_ = Sequencer::kIdle;
  recording_.clear();
  note(std::string("loop buffer idle, ") + why);
}

// Arm on an eligible closing block, record every later block at S3, and lock on the block that
// comes back to the armed closing slot. Every block at S3 extends or restarts the run.
//
// A replayed block never arms, because the blocks behind it may already have fired as replays
// and would then reach S3 during the capture.
void OlModelImpl::sequencer_s3(Block& block, bool lock, Sequencer at_start) {
  const Pred& pred = block.s3;
  if (lock) {
    recording_.push_back(Recorded{block.start, block.desc, uint8_t(1u << pred.tslot)});
    block.captured = true;
    sequencer_ = Sequencer::kLocked;
    replay_next_ = 0;
    replay_count_ = block.loop_after;
    replay_first_ = true;
    stats.lpbuf_locks++;
    stats.last_lock_cycle = cycle_;
    note("loop buffer locked with " + std::to_string(recording_.size()) + " blocks, count " +
         std::to_string(replay_count_));
  } else if (sequencer_ == Sequencer::kCapture) {
    if (recording_.size() >= kLpbufBlocks) {
      end_sequencer("ninth block");
    } else {
      recording_.push_back(Recorded{block.start, block.desc, 0});
      block.captured = true;
      if (pred.taken) end_sequencer("taken block that does not lock");
    }
  } else if (at_start == Sequencer::kIdle && (ctrl_ & kCtrlLpbuf) && !block.replay &&
             eligible(block, pred, block.meta)) {
    sequencer_ = Sequencer::kCapture;
    closing_pc_ = pc_add(block.start, pred.slot[pred.tslot].pos);
    armed_start_ = block.start;
    loop_index_ = block.meta.loop.idx;
    recording_.clear();
    note("loop buffer armed at " + hex(closing_pc_));
  }

  // Extend or restart the run
  if (pred.taken) {
    run_.clear();
    run_length_ = 0;
  } else {
    run_length_++;
    if (run_.size() < kLpbufBlocks) run_.push_back(RunBlock{block.start, pred.len, pred.hist_cnt});
  }
}

// Flushes

// Flush fields of a redirect that names one instruction of its block
static void cut_fields(const Block& block, const NamedInsn& named, Flush* flush) {
  int size = insn_parcels(named.rvc);
  flush->cut = uint8_t(named.cut_before ? named.off : named.off + size);
  flush->hist_cnt = 0;
  flush->hist_bits = 0;
  for (int s = 0; s < 2; s++) {
    const SlotInfo& slot = block.s3.slot[s];
    if (slot.valid && slot.kind == kBrCond && slot.pos < named.off && flush->hist_cnt < 2) {
      flush->hist_cnt++;
    }
  }
  if (named.kind == kBrCond && !named.cut_before && flush->hist_cnt < 2) {
    flush->hist_bits |= uint8_t(named.taken << flush->hist_cnt);
    flush->hist_cnt++;
  }
  uint64_t pc = pc_add(block.start, named.off);
  bool taken = named.kind != kBrNone && named.taken && !named.cut_before;
  flush->path_push = taken;
  flush->path_bits = taken ? uint8_t(pc & 3) : 0;
  flush->ras_op = taken ? ras_op_of(named.kind) : uint8_t(kRasNone);
  flush->ras_push = taken && is_call(named.kind) ? pc_add(pc, size) : 0;
}

bool OlModelImpl::expected_redirect_flush(const Redirect& redirect, Flush* flush,
                                          NamedInsn* named) {
  Block* block = find_block(redirect.id);
  if (block == nullptr || !block->is_final) {
    return fail("back-end redirect names a block that is not final and in flight",
                "a final block", "block " + std::to_string(redirect.id));
  }
  named->off = redirect.off;
  named->rvc = redirect.rvc;
  named->kind = redirect.kind;
  named->taken = redirect.taken;
  named->cut_before = redirect.cut_before;
  named->target = redirect.target;
  flush->valid = true;
  flush->src = kSrcBackend;
  flush->id = redirect.id;
  flush->next = redirect.target;
  flush->next_from_ras = false;
  flush->fencei = redirect.cause == kCauseFencei;
  flush->whole = redirect.cut_before && redirect.off == 0;
  cut_fields(*block, *named, flush);
  return true;
}

bool OlModelImpl::expected_decode_flush(const Trace& trace, Flush* flush, NamedInsn* named,
                                        Update* decode_update, bool* checked) {
  Block* block = find_block(trace.flush.id);
  if (block == nullptr || !block->is_final) {
    return fail("decode redirect names a block that is not final and in flight",
                "a final block", "block " + std::to_string(trace.flush.id));
  }
  // A replayed block is redirected when it is the first of a lock whose capture was not kept, when
  // the capture was dropped while it waited, or when an S3 override changed its length from that
  // of its captured block. Only a fetch fault leaves a capture not kept, because a decode
  // redirect of a captured block removes every replayed block of its lock.
  if (block->replay) {
    const bool maybe_not_kept = block->first_replay && !fault_free;
    if (!maybe_not_kept && !block->capture_dropped && block->s3.len == block->s1.len) {
      const char* what = block->first_replay
                             ? "decode redirect of the first replayed block of a lock in a run "
                               "without fetch faults"
                             : "decode redirect of a replayed block after the first of its lock";
      return fail(what, "none", to_string(trace.flush));
    }
    *checked = true;
    *named = NamedInsn{0, false, kBrNone, false, true, block->start};
    flush->valid = true;
    flush->src = kSrcDecode;
    flush->id = block->id;
    flush->next = block->start;
    flush->whole = true;
    cut_fields(*block, *named, flush);
    return true;
  }
  *checked = bool(read_parcel);
  if (!*checked) {
    *flush = trace.flush;
    named->off = trace.flush.cut;
    named->cut_before = false;
    if (trace.flush.next_from_ras) {
      const bool clearing = ras_clear_ && cycle_ == ras_clear_cycle_;
      flush->next = clearing ? 0 : ras_value_at(block->ras_ptr_before, block);
    }
    return true;
  }
  if (!block->walk_found) {
    return fail("decode redirect of block " + std::to_string(block->id) + " at " +
                    hex(block->start),
                "no predecode rule applies", to_string(trace.flush));
  }
  *named = block->walk_named;
  bool from_ras = is_ret(named->kind) && named->taken;
  if (from_ras) {
    // A redirect in the clear cycle finds the stack already cleared
    const bool clearing = ras_clear_ && cycle_ == ras_clear_cycle_;
    named->target = clearing ? 0 : ras_value_at(block->ras_ptr_before, block);
  }
  flush->valid = true;
  flush->src = kSrcDecode;
  flush->id = block->id;
  flush->next = named->target;
  flush->next_from_ras = from_ras;
  flush->fencei = false;
  flush->whole = named->cut_before && named->off == 0;
  cut_fields(*block, *named, flush);
  if (named->taken) {
    decode_update->src = kUpdDecode;
    decode_update->start = block->start;
    decode_update->ctx = block->ctx;
    decode_update->slot[0] = block->s3.slot[0];
    decode_update->slot[1] = block->s3.slot[1];
    decode_update->new_valid = true;
    decode_update->new_pos = named->off;
    decode_update->new_kind = named->kind;
    decode_update->new_rvc = named->rvc;
    decode_update->new_target = named->target;
    decode_update->new_taken = true;
    decode_update->meta = Meta{};
  }
  return true;
}

// Check bits of compare_flush
enum : unsigned { kCheckCut = 1, kCheckNext = 2, kCheckFromRas = 4 };

bool OlModelImpl::compare_flush(const Flush& e, const Flush& s, unsigned checks) {
  std::ostringstream diff;
  if (e.src != s.src) diff << " src";
  if (e.id != s.id) diff << " id";
  if ((checks & kCheckCut) && e.cut != s.cut) diff << " cut";
  if ((checks & kCheckNext) && e.next != s.next) diff << " next";
  if ((checks & kCheckFromRas) && e.next_from_ras != s.next_from_ras) diff << " next_from_ras";
  unsigned mask = (1u << e.hist_cnt) - 1;
  if (e.hist_cnt != s.hist_cnt) diff << " hist_cnt";
  if ((e.hist_bits & mask) != (s.hist_bits & mask)) diff << " hist_bits";
  if (e.path_push != s.path_push) diff << " path_push";
  if (e.path_push && e.path_bits != s.path_bits) diff << " path_bits";
  if (e.ras_op != s.ras_op) diff << " ras_op";
  if ((e.ras_op == kRasPush || e.ras_op == kRasPopPush) && e.ras_push != s.ras_push) {
    diff << " ras_push";
  }
  if (e.whole != s.whole) diff << " whole";
  if (e.fencei != s.fencei) diff << " fencei";
  if (diff.str().empty()) return true;
  return fail("flush fields differ:" + diff.str(), to_string(e), to_string(s));
}

// A whole-block flush removes the block too and restores the state from before it
void OlModelImpl::apply_cut_flush(Block& block, const Flush& flush, const NamedInsn& named,
                                  uint64_t next_start) {
  if (flush.whole) {
    int index = block_index(block.id);
    uint8_t id = block.id;
    head_ = block.ckpt_head;
    path_ = block.ckpt_path;
    ras_ptr_ = block.ras_ptr_before;

    // The older block still straddles into a restart at the same start
    prev_straddle_out_ = block.walked && block.first_off == 1;
    prev_end_ = block.start;
    blocks_.erase(blocks_.begin() + index, blocks_.end());
    next_start_ = next_start;
    next_id_ = id;
    have_next_id_ = true;
    no_s1_cycle_ = cycle_ + 1;
    return;
  }
  remove_younger(block_index(block.id));
  block.len = flush.cut;
  for (auto it = block.outcomes.begin(); it != block.outcomes.end();) {
    bool removed = it->first > named.off || (it->first == named.off && named.cut_before);
    it = removed ? block.outcomes.erase(it) : std::next(it);
  }

  // Restore the history and push the block's new bits
  head_ = block.ckpt_head;
  path_ = block.ckpt_path;
  for (int k = 0; k < flush.hist_cnt; k++) push_hist((flush.hist_bits >> k) & 1);
  if (flush.path_push) push_path(flush.path_bits);

  // Restore the return stack and apply the rewritten operation
  ras_ptr_ = block.ras_ptr_before;
  block.ras_op = (ctrl_ & kCtrlRas) ? flush.ras_op : uint8_t(kRasNone);
  block.ras_value = flush.ras_push;
  if (block.ras_op == kRasPush) ras_ptr_ = uint8_t((ras_ptr_ + 1) % kRasEntries);
  if (block.ras_op == kRasPop) ras_ptr_ = uint8_t((ras_ptr_ + kRasEntries - 1) % kRasEntries);
  write_loop_record(block, flush.cut, flush.hist_cnt, flush.hist_bits);

  block.straddle_out = false;
  prev_straddle_out_ = false;
  prev_end_ = pc_add(block.start, block.len);
  next_start_ = next_start;
  next_id_ = uint8_t((block.id + 1) & 63);
  have_next_id_ = true;
  no_s1_cycle_ = cycle_ + 1;
}

// Predecode walk of a final block, finding the first instruction that a decode redirect names.
// The walk reads through fetch faults. A fault can only hide a redirect at or after the faulting
// instruction, and the back end then traps that instruction, which the retire check allows for.
// Without rules the walk only finds where the block's last instruction ends.
void OlModelImpl::walk_block(Block& block, bool rules) {
  block.walked = true;
  block.first_off = (prev_straddle_out_ && prev_end_ == block.start) ? 1 : 0;
  block.straddle_out = false;
  block.walk_found = false;
  int length = block.s3.len;
  const SlotInfo* taken_slot = block.s3.taken ? &block.s3.slot[block.s3.tslot] : nullptr;

  // Rule 5, the prediction ends inside the carried half
  if (rules && block.first_off == 1 &&
      (length <= 1 || (taken_slot != nullptr && taken_slot->pos == 0))) {
    block.walk_found = true;
    block.walk_named = NamedInsn{0, false, kBrNone, false, true, pc_add(block.start, 1)};
    return;
  }

  int off = block.first_off;
  while (off < length) {
    uint64_t pc = pc_add(block.start, uint64_t(off));
    uint16_t low = 0;
    uint16_t high = 0;
    read_parcel(pc, &low);
    bool rvc = (low & 3) != 3;
    int size = insn_parcels(rvc);
    uint32_t insn = low;
    if (!rvc) {
      read_parcel(pc_add(pc, 1), &high);
      insn |= uint32_t(high) << 16;
    }
    Decoded decoded = decode_insn(insn);

    // Only a 32-bit instruction at parcel 15 lacks its second parcel in the response. It takes
    // that parcel from the next block when that block starts right after this one, and else
    // escapes rules 1 to 3.
    bool successor = block.s3.next == pc_add(block.start, uint64_t(length));
    bool incomplete = off + size > kBlockParcels && !successor;
    if (incomplete) decoded.kind = kBrNone;

    uint64_t direct_target = (pc + uint64_t(decoded.offset_bytes / 2)) & kPcMask;
    NamedInsn named;
    named.off = uint8_t(off);
    named.rvc = rvc;
    named.kind = decoded.kind;
    bool found = false;

    // Rule 1, unpredicted or wrong direct jump
    if (decoded.kind == kBrJal || decoded.kind == kBrCall) {
      if (!(taken_slot && taken_slot->pos == off && taken_slot->kind == decoded.kind &&
            taken_slot->target == direct_target)) {
        named.taken = true;
        named.target = direct_target;
        found = true;
      }
    } else if (is_ret(decoded.kind)) {
      // Rule 2, unpredicted return
      if (!(taken_slot && taken_slot->pos == off && taken_slot->kind == decoded.kind)) {
        named.taken = true;
        found = true;
      }
    }

    // Rule 3, the predicted taken slot is not this branch
    if (!found && !incomplete && taken_slot && taken_slot->pos >= off &&
        taken_slot->pos < off + size) {
      bool same = taken_slot->pos == off && taken_slot->kind == decoded.kind &&
                  taken_slot->rvc == rvc &&
                  (!is_direct(decoded.kind) || taken_slot->target == direct_target);
      if (!same) {
        named.taken = false;
        named.target = pc_add(pc, uint64_t(size));
        found = true;
      }
    }

    // Rule 4, incomplete last instruction without its successor. A complete instruction that
    // crosses the length stays whole, and the next block reads past its first half only when
    // it starts right after this block.
    if ((!found || !rules) && off + size > length) {
      if (incomplete) {
        named.taken = false;
        named.cut_before = true;
        named.target = pc;
        found = true;
      } else {
        block.straddle_out = successor;
      }
    }

    if (found && rules) {
      block.walk_found = true;
      block.walk_named = named;
      block.straddle_out = false;
      return;
    }
    off += size;
  }
}

// Training

bool OlModelImpl::form_commit_update(Block& block, Update* update) {
  update->src = kUpdCommit;
  update->start = block.start;
  update->ctx = block.ctx;
  update->slot[0] = block.s3.slot[0];
  update->slot[1] = block.s3.slot[1];
  update->meta = block.meta;
  for (int s = 0; s < 2; s++) {
    const SlotInfo& slot = block.s3.slot[s];
    if (!slot.valid || slot.kind != kBrCond || slot.pos >= block.len) continue;
    auto found = block.outcomes.find(slot.pos);
    if (found == block.outcomes.end()) continue;
    update->cond_valid |= uint8_t(1u << s);
    update->cond_taken |= uint8_t(unsigned(found->second.taken) << s);
  }

  // New branch from a back-end cut
  const Redirect& cut = block.cut_redirect;
  if (block.cut_branch && cut.kind != kBrNone && cut.taken && !cut.cut_before) {
    bool known = false;
    for (const SlotInfo& slot : block.s3.slot) {
      if (slot.valid && slot.pos == cut.off && slot.kind == cut.kind) known = true;
    }
    if (!known) {
      update->new_valid = true;
      update->new_pos = cut.off;
      update->new_kind = cut.kind;
      update->new_rvc = cut.rvc;
      update->new_target = cut.target;
      update->new_taken = true;
    }
  }

  // New target of an indirect slot
  for (int s = 0; s < 2 && !update->new_valid; s++) {
    const SlotInfo& slot = block.s3.slot[s];
    if (!slot.valid || !is_indirect(slot.kind) || slot.pos >= block.len) continue;
    auto found = block.outcomes.find(slot.pos);
    if (found == block.outcomes.end() || found->second.target == block.meta.itt.target) continue;
    update->new_valid = true;
    update->new_pos = slot.pos;
    update->new_kind = found->second.kind;
    update->new_rvc = found->second.rvc;
    update->new_target = found->second.target;
    update->new_taken = found->second.taken;
  }

  // Target of the indirect branch that ends the block
  const SlotInfo& tslot = block.s3.slot[block.s3.tslot];
  if (block.cut_branch && is_indirect(cut.kind) && cut.taken && !cut.cut_before) {
    update->ind_valid = true;
    update->ind_pos = cut.off;
    update->ind_target = cut.target;
  } else if (block.s3.taken && is_indirect(tslot.kind) && tslot.pos < block.len) {
    auto found = block.outcomes.find(tslot.pos);
    if (found != block.outcomes.end()) {
      update->ind_valid = true;
      update->ind_pos = tslot.pos;
      update->ind_target = found->second.target;
    }
  }
  return update->new_valid || update->cond_valid != 0 ||
         (update->ind_valid && update->meta.itt.read);
}

bool OlModelImpl::check_retire(const Trace& trace) {
  if (!trace.retire_valid) return true;
  if (blocks_.empty()) {
    return fail("retire with no block in flight", "no retire",
                "block " + std::to_string(trace.retire_id));
  }
  Block& block = blocks_.front();
  if (block.id != trace.retire_id) {
    return fail("retire order", "block " + std::to_string(block.id),
                "block " + std::to_string(trace.retire_id));
  }
  if (!block.is_final || !block.complete) {
    return fail("retire of block " + std::to_string(block.id) + " before it is done",
                "its last instruction committed or cut away", "retire");
  }
  if (read_parcel && block.walk_found && !block.decode_flushed) {
    const NamedInsn& named = block.walk_named;
    bool cut_earlier = block.cut_redirect.off < named.off ||
                       (block.cut_redirect.off == named.off && block.cut_before);
    if (!(block.cut_branch && cut_earlier)) {
      return fail("block " + std::to_string(block.id) + " at " + hex(block.start) +
                      " retired without its decode redirect",
                  "decode redirect at offset " + std::to_string(named.off), "none");
    }
  }

  // Write the committed return stack
  if (block.ras_rec && (block.ras_op == kRasPush || block.ras_op == kRasPopPush)) {
    unsigned pos = block.ras_op == kRasPush ? (block.ras_ptr_before + 1) % kRasEntries
                                            : block.ras_ptr_before;
    ras_value_[pos] = block.ras_value;
    ras_ctx_[pos] = block.ctx;
    note("committed return stack " + std::to_string(pos) + " " + hex(block.ras_value));
  }

  if (block.replay && block.s3.len != block.s1.len && !block.decode_flushed) {
    return fail("block " + std::to_string(block.id) + " replayed with a length other than its capture's",
                "decode redirect of its own start", "retire");
  }

  // A replayed block trains only the loop predictor
  Update update;
  bool needed = form_commit_update(block, &update);
  train_at_retire(update);
  if (needed && !block.replay) expect_commit_.push_back(PendingUpdate{update, cycle_, block.id});
  note("retire block " + std::to_string(block.id));
  stats.retires++;
  blocks_.pop_front();
  return true;
}

// Writes of a disabled array are skipped
void OlModelImpl::queue_update(const PendingUpdate& pending) {
  const Update& update = pending.update;
  if (update.new_valid && (ctrl_ & kCtrlBtb) && !discards(kCtrlBtb)) {
    btb_queue_.push_back(PendingUpdate{update, cycle_, pending.id});
  }
  if (update.cond_valid && (ctrl_ & kCtrlTage) && !discards(kCtrlTage)) {
    bim_queue_.push_back(PendingUpdate{update, cycle_, pending.id});
  }
  queue_predictor_update(PendingUpdate{update, cycle_, pending.id});
}

bool OlModelImpl::check_updates(const Trace& trace) {
  if (trace.upd_commit_valid) {
    if (expect_commit_.empty()) {
      return fail("commit update that no retired block needs", "none",
                  to_string(trace.upd_commit));
    }
    PendingUpdate pending = expect_commit_.front();
    const Update& expected = pending.update;
    expect_commit_.pop_front();
    std::string diff = update_diff(expected, trace.upd_commit, check_groups & kCheckMeta);
    if (!diff.empty()) {
      return fail("commit update fields differ:" + diff, to_string(expected),
                  to_string(trace.upd_commit));
    }
    stats.update_checks++;
    if (trace.upd_commit_drop) {
      stats.update_drops++;
    } else {
      queue_update(pending);
    }
  }
  if (trace.upd_decode_valid) {
    PendingUpdate pending{trace.upd_decode, cycle_, 0};
    Update& expected = pending.update;
    if (read_parcel) {
      if (expect_decode_.empty()) {
        return fail("decode update without a decode redirect that adds a branch", "none",
                    to_string(trace.upd_decode));
      }
      pending = expect_decode_.front();
      expect_decode_.pop_front();
      std::string diff = update_diff(expected, trace.upd_decode, check_groups & kCheckMeta);
      if (!diff.empty()) {
        return fail("decode update fields differ:" + diff, to_string(expected),
                    to_string(trace.upd_decode));
      }
      stats.update_checks++;
    }
    if (trace.upd_decode_drop) {
      stats.update_drops++;
    } else {
      queue_update(pending);
    }
  }
  if (!expect_commit_.empty() && cycle_ > expect_commit_.front().cycle + kUpdateWait) {
    return fail("commit update missing", to_string(expect_commit_.front().update), "none");
  }
  if (!expect_decode_.empty() && cycle_ > expect_decode_.front().cycle + kUpdateWait) {
    return fail("decode update missing", to_string(expect_decode_.front().update), "none");
  }
  return true;
}

// Row a BTB training write gives, and whether it would change the array
struct BtbWrite {
  uint16_t set = 0;
  uint8_t way = 0;
  BtbEntry entry;
  bool region_write = false;
  uint8_t region_index = 0;
  RegionEntry region_entry;
};

// An allocating write picks its victim after the prediction touch of its cycle
BtbWrite OlModelImpl::btb_merge(const Update& update) const {
  BtbWrite write;
  write.set = btb_set_of(update.start);
  uint16_t set = write.set;
  uint16_t tag = btb_tag_of(update.start);
  BtbEntry& entry = write.entry;
  int match = -1;
  for (int w = 0; w < kBtbWays && match < 0; w++) {
    const BtbEntry& old = btb_[set][w];
    if (((btb_valid_[set] >> w) & 1) && old.tag == tag && old.ctx == update.ctx) match = w;
  }
  bool hit = match >= 0;
  if (hit) {
    entry = btb_[set][match];
  } else {
    for (int w = 0; w < kBtbWays && match < 0; w++) {
      if (!((btb_valid_[set] >> w) & 1)) match = w;
    }
    if (match < 0) match = int(plru_victim(btb_plru_[set], 2));
    entry = BtbEntry{};
    entry.tag = tag;
    entry.ctx = update.ctx;
    entry.len = kBlockParcels;
  }
  write.way = uint8_t(match);

  // Merge the new slot
  std::vector<BtbSlot> slots;
  for (const BtbSlot& slot : entry.slot) {
    if (slot.valid) slots.push_back(slot);
  }
  if (!update.new_rvc && update.new_pos == kBlockParcels - 1) {
    entry.len = kBlockParcels - 1;
    std::vector<BtbSlot> kept;
    for (const BtbSlot& slot : slots) {
      if (slot.pos < kBlockParcels - 1) kept.push_back(slot);
    }
    slots = kept;
  } else {
    BtbSlot added;
    added.valid = true;
    added.pos = update.new_pos;
    added.kind = update.new_kind;
    added.rvc = update.new_rvc;
    added.offset = uint32_t(update.new_target & kOffsetMask);
    uint32_t upper = uint32_t(update.new_target >> 20);
    added.far_target = upper != uint32_t(update.start >> 20);

    // A return keeps no target
    if (is_ret(update.new_kind)) {
      added.offset = 0;
      added.far_target = false;
    }
    if (added.far_target) {
      int found = -1;
      for (int i = 0; i < kRegionEntries && found < 0; i++) {
        const RegionEntry& region = region_[i];
        if (!region.reclaimed && region.upper == upper && region.ctx == update.ctx) found = i;
      }
      if (found < 0) {
        found = region_rr_;
        write.region_write = true;
        write.region_index = uint8_t(found);
        write.region_entry.upper = upper;
        write.region_entry.ctx = update.ctx;
      }
      added.region = uint8_t(found);
    }
    bool replaced = false;
    for (BtbSlot& slot : slots) {
      if (slot.pos == added.pos) {
        slot = added;
        replaced = true;
      }
    }
    if (!replaced) {
      size_t at = 0;
      while (at < slots.size() && slots[at].pos < added.pos) at++;
      slots.insert(slots.begin() + long(at), added);
    }
    if (added.pos >= entry.len) entry.len = kBlockParcels;
    if (slots.size() > 2) {
      entry.len = slots[2].pos;
      slots.resize(2);
    }
  }
  for (int s = 0; s < 2; s++) {
    entry.slot[s] = s < int(slots.size()) ? slots[s] : BtbSlot{};
  }
  return write;
}

bool OlModelImpl::check_btb_write(const Trace& trace) {
  // Apply the prediction touches due now
  while (!btb_touches_.empty() && btb_touches_.front().cycle <= cycle_) {
    const Touch& touch = btb_touches_.front();
    btb_plru_[touch.set] = uint8_t(plru_touch(btb_plru_[touch.set], 2, touch.way));
    btb_touches_.pop_front();
  }
  if (!trace.btb_wr_valid) return true;
  if (!(ctrl_ & kCtrlBtb)) {
    return fail("BTB write while CTRL.BTB is clear", "no write", to_string(trace.btb_wr_entry));
  }

  if (btb_queue_.empty()) {
    return fail("BTB write with no pending update that changes the array", "none",
                to_string(trace.btb_wr_entry));
  }
  PendingUpdate pending = btb_queue_.front();
  btb_queue_.pop_front();
  BtbWrite write = btb_merge(pending.update);

  stats.btb_write_checks++;
  std::string diff = entry_diff(write.entry, trace.btb_wr_entry);
  if (trace.btb_wr_set != write.set || trace.btb_wr_way != write.way || !diff.empty()) {
    return fail("BTB write for " + write_owner(pending) + diff,
                "set " + std::to_string(write.set) + " way " + std::to_string(write.way) + " " +
                    to_string(write.entry),
                "set " + std::to_string(trace.btb_wr_set) + " way " +
                    std::to_string(trace.btb_wr_way) + " " + to_string(trace.btb_wr_entry));
  }

  // Apply the write and its touch, and invalidate the micro-BTB copies later in the cycle
  btb_[write.set][write.way] = write.entry;
  btb_valid_[write.set] |= uint8_t(1u << write.way);
  btb_plru_[write.set] = uint8_t(plru_touch(btb_plru_[write.set], 2, write.way));
  if (write.region_write) {
    region_[write.region_index] = write.region_entry;
    region_rr_ = uint8_t((region_rr_ + 1) % kRegionEntries);
  }
  ubtb_stale_ = true;
  ubtb_stale_all_ = write.region_write;
  ubtb_stale_set_ = write.set;
  btb_set_writes_.push_back(SetWrite{cycle_, write.set, write.region_write});
  while (btb_set_writes_.front().cycle + kSetWriteWindow < cycle_) btb_set_writes_.pop_front();
  note("BTB write set " + std::to_string(write.set) + " way " + std::to_string(write.way) + " " +
       to_string(write.entry));
  return true;
}

// A BTB write invalidates the copies of its whole set, and a region write every entry, which
// keeps the tree
void OlModelImpl::invalidate_ubtb_copies() {
  if (!ubtb_stale_) return;
  ubtb_stale_ = false;
  for (auto& cached : ubtb_) {
    if (cached.valid && (ubtb_stale_all_ || cached.set == ubtb_stale_set_)) cached.valid = false;
  }
  ubtb_stale_all_ = false;
}

// Row of the bimodal that an update writes, with its counters trained in slot order
struct BimWrite {
  unsigned row = 0;
  uint32_t pred = 0;
  uint32_t hyst = 0;
  bool silent = false;
};

BimWrite OlModelImpl::bim_train(const Update& update) const {
  BimWrite write;
  unsigned block = bim_block_of(update.start);
  unsigned row = block >> 4;
  write.row = row;
  uint8_t pred[kBimRowBits];
  uint8_t hyst[kBimHystRowBits];
  for (int i = 0; i < kBimRowBits; i++) pred[i] = bim_pred_[row * kBimRowBits + i];
  for (int i = 0; i < kBimHystRowBits; i++) hyst[i] = bim_hyst_[row * kBimHystRowBits + i];
  uint32_t old_pred = 0;
  uint32_t old_hyst = 0;
  for (int i = 0; i < kBimRowBits; i++) old_pred |= uint32_t(pred[i]) << i;
  for (int i = 0; i < kBimHystRowBits; i++) old_hyst |= uint32_t(hyst[i]) << i;

  for (int s = 0; s < 2; s++) {
    if (!((update.cond_valid >> s) & 1)) continue;
    unsigned index = ((block << 1) | unsigned(s)) & 31;
    unsigned counter = (unsigned(pred[index]) << 1) | hyst[index >> 2];
    if ((update.cond_taken >> s) & 1) {
      counter = counter < 3 ? counter + 1 : 3;
    } else {
      counter = counter > 0 ? counter - 1 : 0;
    }
    pred[index] = uint8_t(counter >> 1);
    hyst[index >> 2] = uint8_t(counter & 1);
  }
  for (int i = 0; i < kBimRowBits; i++) write.pred |= uint32_t(pred[i]) << i;
  for (int i = 0; i < kBimHystRowBits; i++) write.hyst |= uint32_t(hyst[i]) << i;
  write.silent = write.pred == old_pred && write.hyst == old_hyst;
  return write;
}

bool OlModelImpl::check_bim_write(const Trace& trace) {
  if (!trace.bim_wr_valid) return true;
  if (!(ctrl_ & kCtrlTage)) {
    return fail("bimodal write while CTRL.TAGE is clear", "no write",
                "row " + std::to_string(trace.bim_wr_row));
  }
  if (bim_queue_.empty()) {
    return fail("bimodal write with no pending update that changes the array", "none",
                "row " + std::to_string(trace.bim_wr_row));
  }
  PendingUpdate pending = bim_queue_.front();
  bim_queue_.pop_front();
  BimWrite write = bim_train(pending.update);
  if (write.silent) {
    return fail("bimodal write for " + write_owner(pending) + ", whose row does not change",
                "a silent completion", "row " + std::to_string(trace.bim_wr_row));
  }

  stats.bim_write_checks++;
  if (trace.bim_wr_row != write.row || trace.bim_wr_pred != write.pred ||
      trace.bim_wr_hyst != write.hyst) {
    return fail("bimodal write for " + write_owner(pending),
                "row " + std::to_string(write.row) + " pred " + hex(write.pred) + " hyst " +
                    hex(write.hyst),
                "row " + std::to_string(trace.bim_wr_row) + " pred " + hex(trace.bim_wr_pred) +
                    " hyst " + hex(trace.bim_wr_hyst));
  }
  for (int i = 0; i < kBimRowBits; i++) {
    bim_pred_[write.row * kBimRowBits + i] = uint8_t((write.pred >> i) & 1);
  }
  for (int i = 0; i < kBimHystRowBits; i++) {
    bim_hyst_[write.row * kBimHystRowBits + i] = uint8_t((write.hyst >> i) & 1);
  }
  return true;
}

// Direction and target predictors

void OlModelImpl::reset_predictors() {
  for (auto& table : tage_) {
    for (auto& line : table) line = TageLine{{TageEntry{0, 3, 0}, TageEntry{0, 3, 0}}};
  }
  for (auto& row : sc_) row = 0;
  for (auto& table : itt_) {
    for (auto& entry : table) entry = IttEntry{};
  }
  loop_.clear();
  sc_thr_ = kScThrReset;
  aging_count_ = 0;
  aging_wraps_ = 0;
  for (int t = 0; t < kTageTables; t++) {
    aging_last_row_[t] = -1;
    aging_pass_wrap_[t] = 0;
  }
}

std::string OlModelImpl::write_owner(const PendingUpdate& pending) const {
  return "the update of block " + std::to_string(pending.id) + " at " +
         hex(pending.update.start);
}

// The tagged tables are read with the history before the block, in its S1 cycle
void OlModelImpl::predictor_reads_s1(Block& block) {
  block.index = table_index(block.start, ring_, kGhistRingBits, head_, path_);
  if (!block.direction_read) return;
  TageMeta& meta = block.meta.tage;
  block.meta.tage_read = true;
  for (int t = 0; t < kTageTables; t++) {
    meta.row[t] = block.index.tage_row[t];
    meta.tag[t] = block.index.tage_tag[t];
    const TageLine& line = tage_[t][meta.row[t]];
    for (int s = 0; s < 2; s++) {
      meta.hit[s][t] = line.entry[s].tag == meta.tag[t];
      meta.ctr[s][t] = line.entry[s].ctr;
      meta.u[s][t] = line.entry[s].u;
    }
  }
}

// The loop table is searched with its state at the start of the S2 cycle, and the corrector and
// indirect tables see the writes of that cycle
void OlModelImpl::predictor_reads_s2(Block& block) {
  Meta& meta = block.meta;
  uint8_t cond_slots = 0;
  bool low_conf = false;
  bool indirect = false;
  for (int s = 0; s < 2; s++) {
    const SlotInfo& slot = block.desc.slot[s];
    if (!slot.valid) continue;
    if (slot.kind == kBrCond) {
      cond_slots |= uint8_t(1u << s);
      TagePick pick =
          tage_pick(meta.tage, s, (meta.bim_pred >> s) & 1, (meta.bim_hyst >> s) & 1);
      low_conf |= pick.low_conf;
    }
    indirect |= is_indirect(slot.kind);
  }

  // Use the match only when its slot is a valid conditional slot of the S2 description. The
  // filter skips the search for a description with no such slot.
  if ((ctrl_ & kCtrlLoop) && cond_slots != 0) {
    int match = loop_.search(loop_tag_of(block.start));
    loop_keys_searched_.push_back(loop_tag_of(block.start));
    if (match >= 0 && ((cond_slots >> loop_.entry[match].slot) & 1)) {
      meta.loop.hit = true;
      meta.loop.idx = uint8_t(match);
      meta.loop.slot = loop_.entry[match].slot;
      loop_looked_up_ |= 1u << match;
    }
  }

  // A read that the filter skips, or would skip, is recorded as not made in both settings
  if ((ctrl_ & kCtrlSc) && meta.tage_read && low_conf) {
    meta.sc.read = true;
    meta.sc.row = sc_row_of(block.start);
    block.sc_line = sc_[meta.sc.row];
  }

  if ((ctrl_ & kCtrlIttage) && indirect && !block.replay) {
    meta.itt.read = true;
    for (int j = 0; j < kIttTables; j++) {
      meta.itt.row[j] = block.index.itt_row[j];
      meta.itt.tag[j] = block.index.itt_tag[j];
      const IttEntry& entry = itt_[j][meta.itt.row[j]];
      block.itt_entry[j] = entry;
      bool hit = entry.valid && entry.tag == meta.itt.tag[j] && entry.ctx == block.ctx;
      meta.itt.hit |= uint8_t(unsigned(hit) << j);
      meta.itt.u |= uint8_t(unsigned(entry.valid && entry.u) << j);
    }
  }
}

uint16_t OlModelImpl::loop_spec(int entry) const {
  for (auto it = blocks_.rbegin(); it != blocks_.rend(); ++it) {
    if (it->loop_rec && it->meta.loop.idx == entry) return it->loop_after;
  }
  return loop_.entry[entry].iter;
}

// S3 directions: TAGE, replaced by a confident loop entry, with the corrector sum formed for the
// low-confidence slots that the loop predictor left alone
uint8_t OlModelImpl::s3_directions(const Block& block, Meta* meta) const {
  uint8_t dir = 0;
  meta->tage_dir = 0;
  meta->loop.used = false;
  meta->sc.used = 0;
  meta->sc.sc_dir = 0;
  meta->sc.reversed = 0;
  if (meta->loop.hit) meta->loop.iter = loop_spec(meta->loop.idx);
  for (int s = 0; s < 2; s++) {
    const SlotInfo& slot = block.desc.slot[s];
    if (!slot.valid || slot.kind != kBrCond) continue;
    TagePick pick =
        tage_pick(meta->tage, s, (meta->bim_pred >> s) & 1, (meta->bim_hyst >> s) & 1);
    bool tage_dir = meta->tage_read && pick.dir;
    bool slot_dir = tage_dir;
    meta->tage_dir |= uint8_t(unsigned(tage_dir) << s);
    bool loop_used = false;
    // A match exists only when CTRL.LOOP was set in the S2 cycle that launched the search, and
    // a CTRL write accepted since does not take it back
    if (meta->loop.hit && meta->loop.slot == s) {
      const LoopEntry& entry = loop_.entry[meta->loop.idx];
      if (entry.valid && entry.conf == 3) {
        slot_dir = loop_direction(entry, meta->loop.iter);
        loop_used = true;
        meta->loop.used = true;
      }
    }
    if (meta->sc.read && pick.low_conf && !loop_used) {
      int counter = sc_field(block.sc_line, 2 * s + int(tage_dir));
      meta->sc.used |= uint8_t(1u << s);
      meta->sc.sc_dir |= uint8_t(unsigned(counter >= 0) << s);
    }
    dir |= uint8_t(unsigned(slot_dir) << s);
  }
  return dir;
}

// S4: corrector reversals with the threshold at the start of the cycle, then the indirect target
Pred OlModelImpl::s4_predict(const Block& block, Meta* meta) const {
  uint8_t dir = block.s3_dir;
  meta->sc.reversed = 0;
  for (int s = 0; s < 2; s++) {
    if (!((meta->sc.used >> s) & 1)) continue;
    bool tage_dir = (meta->tage_dir >> s) & 1;
    int counter = sc_field(block.sc_line, 2 * s + int(tage_dir));
    if (sc_reverses(counter, tage_dir, sc_thr_)) {
      meta->sc.reversed |= uint8_t(1u << s);
      dir ^= uint8_t(1u << s);
    }
  }
  Pred pred = predict_block(block.start, block.desc, dir, block.s3_ras_top);
  meta->itt.used = false;
  meta->itt.target = 0;
  if (pred.taken && is_indirect(pred.slot[pred.tslot].kind)) {
    int provider = -1;
    for (int j = 0; j < kIttTables; j++) {
      if ((meta->itt.hit >> j) & 1) provider = j;
    }
    if (provider >= 0) {
      uint64_t upper = block.start & ~uint64_t((1u << 25) - 1);
      pred.next = upper | block.itt_entry[provider].target;
      meta->itt.used = true;
    }
    meta->itt.target = pred.next;
  }
  return pred;
}

// A block keeps its record while its loop slot lies inside its length and pushed a history bit,
// and has none after a loop-table clear
void OlModelImpl::write_loop_record(Block& block, uint8_t len, uint8_t hist_cnt,
                                    uint8_t hist_bits) {
  block.loop_rec = false;
  if (!block.meta.loop.hit || block.loop_cleared) return;
  int slot = block.meta.loop.slot;
  int before = 0;
  for (int s = 0; s < slot; s++) {
    if (block.desc.slot[s].valid && block.desc.slot[s].kind == kBrCond) before++;
  }
  if (block.desc.slot[slot].pos >= len || before >= hist_cnt) return;
  bool taken = (hist_bits >> before) & 1;
  uint16_t count = block.meta.loop.iter;
  block.loop_rec = true;
  block.loop_after = taken == loop_.entry[block.meta.loop.idx].dir
                         ? uint16_t(count < kLoopCountMax ? count + 1 : kLoopCountMax)
                         : uint16_t(0);
}

// Loop table and threshold training, whether or not the update queue takes the update. The
// threshold stays at its reset value in every cycle of a corrector sweep.
void OlModelImpl::train_at_retire(const Update& update) {
  if (ctrl_ & kCtrlLoop) {
    const LoopTable before = loop_;
    loop_.train(update);
    if (update.cond_valid) stats.loop_trainings++;

    // Count the entries that the training changes in more than their age, against the lookups,
    // S3 records and flush restores of the cycle
    uint32_t trained = 0;
    uint32_t replaced = 0;
    for (int e = 0; e < kLoopEntries; e++) {
      const LoopEntry& old_entry = before.entry[e];
      const LoopEntry& new_entry = loop_.entry[e];
      const bool keyed = old_entry.valid != new_entry.valid || old_entry.tag != new_entry.tag ||
                         old_entry.slot != new_entry.slot;
      if (!keyed && old_entry.dir == new_entry.dir && old_entry.trip == new_entry.trip &&
          old_entry.iter == new_entry.iter && old_entry.conf == new_entry.conf) {
        continue;
      }
      trained |= 1u << e;
      bool searched = false;
      for (uint16_t key : loop_keys_searched_) searched |= new_entry.valid && key == new_entry.tag;
      if (keyed && (((loop_looked_up_ >> e) & 1) || searched)) replaced |= 1u << e;
    }
    loop_trained_ = trained;
    stats.loop_train_lookup += (trained & loop_looked_up_) != 0;
    stats.loop_train_replace += replaced != 0;
    stats.loop_train_flush += (trained & loop_flushed_) != 0;
    stats.loop_train_record += (trained & loop_recorded_) != 0;
  }
  if (!(ctrl_ & kCtrlSc) || cycle_ <= sc_sweep_last_) return;
  const ScMeta& sc = update.meta.sc;
  for (int s = 0; s < 2; s++) {
    if (!((update.cond_valid & sc.used & sc.reversed) >> s & 1)) continue;
    bool taken = (update.cond_taken >> s) & 1;
    if (taken == bool((sc.sc_dir >> s) & 1)) {
      if (sc_thr_ > kScThrMin) sc_thr_--;
    } else if (sc_thr_ < kScThrMax) {
      sc_thr_++;
    }
  }
}

// A queued update waits in the queue of every table that a training rule names for it, and
// leaves it with a write or a silent completion
void OlModelImpl::queue_predictor_update(const PendingUpdate& pending) {
  const Update& update = pending.update;
  if (update.cond_valid && update.meta.tage_read && (ctrl_ & kCtrlTage) &&
      !discards(kCtrlTage)) {
    const uint8_t named = tage_tables_named(update);
    for (int t = 0; t < kTageTables; t++) {
      if ((named >> t) & 1) tage_queue_[t].push_back(pending);
    }
    aging_count_ += tage_aging_steps(update);
    if (aging_count_ >= kAgingCount) {
      aging_count_ -= kAgingCount;
      aging_wraps_++;
      note("tagged-table aging count wrapped");
    }
  }
  if (sc_named(update) && (ctrl_ & kCtrlSc) && !discards(kCtrlSc)) sc_queue_.push_back(pending);
  if (update.ind_valid && update.meta.itt.read && (ctrl_ & kCtrlIttage) &&
      !discards(kCtrlIttage)) {
    const uint8_t named = itt_tables_named(update);
    for (int j = 0; j < kIttTables; j++) {
      if ((named >> j) & 1) itt_queue_[j].push_back(pending);
    }
  }
}

bool OlModelImpl::check_predictor_state(const Trace& trace) {
  if (!(check_groups & kCheckPredictorState)) return true;
  if (trace.sc_thr != sc_thr_) {
    return fail("corrector threshold", std::to_string(sc_thr_), std::to_string(trace.sc_thr));
  }
  // Every count is zero in the cycle after a loop-table clear
  const bool just_cleared = loop_clear_seen_ && loop_clear_cycle_ + 1 == cycle_;
  for (int e = 0; e < kLoopEntries; e++) {
    if (just_cleared && trace.loop_spec[e] != 0) {
      return fail("speculative count of loop entry " + std::to_string(e) +
                      " after the loop table was cleared",
                  "0", std::to_string(trace.loop_spec[e]));
    }
    if (!loop_.entry[e].valid) continue;
    uint16_t count = loop_spec(e);
    if (trace.loop_spec[e] != count) {
      std::string owner = "committed";
      for (auto it = blocks_.rbegin(); it != blocks_.rend(); ++it) {
        if (it->loop_rec && it->meta.loop.idx == e) {
          owner = "block " + std::to_string(it->id);
          break;
        }
      }
      return fail("speculative count of loop entry " + std::to_string(e) + " (" + owner + ")",
                  std::to_string(count), std::to_string(trace.loop_spec[e]));
    }
  }
  return true;
}

bool OlModelImpl::check_tage_writes(const Trace& trace) {
  for (int t = 0; t < kTageTables; t++) {
    if (!trace.tage_wr_valid[t]) continue;
    std::string table = "tagged table " + std::to_string(t);
    uint16_t row = trace.tage_wr_row[t];
    if (!(ctrl_ & kCtrlTage)) {
      return fail(table + " write while CTRL.TAGE is clear", "no write",
                  "row " + std::to_string(row) + " " + to_string(trace.tage_wr_data[t]));
    }

    std::deque<PendingUpdate>& queue = tage_queue_[t];
    if (trace.tage_wr_aging[t]) {
      const TageLine& current = tage_[t][row];
      TageLine aged = tage_age(current);
      std::string seen = "row " + std::to_string(row) + " " + to_string(trace.tage_wr_data[t]);
      if (aging_wraps_ == 0) {
        return fail(table + " aging write before the aging count wrapped", "no write", seen);
      }
      if (int(row) <= aging_last_row_[t]) {
        if (aging_pass_wrap_[t] >= aging_wraps_) {
          return fail(table + " aging write out of row order",
                      "a row above " + std::to_string(aging_last_row_[t]), seen);
        }
        aging_pass_wrap_[t] = aging_wraps_;
      } else if (aging_last_row_[t] < 0) {
        aging_pass_wrap_[t] = aging_wraps_;
      }
      if (same_line(aged, current)) {
        return fail(table + " silent aging write", "no write", seen);
      }
      stats.aging_write_checks++;
      if (!same_line(aged, trace.tage_wr_data[t])) {
        return fail(table + " aging write of row " + std::to_string(row),
                    "row " + std::to_string(row) + " " + to_string(aged), seen);
      }
      tage_[t][row] = aged;
      aging_last_row_[t] = row;
      continue;
    }

    if (queue.empty()) {
      return fail(table + " write with no pending update that changes it", "none",
                  "row " + std::to_string(row) + " " + to_string(trace.tage_wr_data[t]));
    }
    PendingUpdate pending = queue.front();
    queue.pop_front();
    uint16_t expected_row = pending.update.meta.tage.row[t];
    TageLine next = tage_train(t, pending.update, tage_[t][expected_row]);
    if (same_line(next, tage_[t][expected_row])) {
      return fail(table + " write for " + write_owner(pending) + ", whose row does not change",
                  "a silent completion",
                  "row " + std::to_string(row) + " " + to_string(trace.tage_wr_data[t]));
    }
    stats.tage_write_checks++;
    if (row != expected_row || !same_line(next, trace.tage_wr_data[t])) {
      return fail(table + " write for " + write_owner(pending),
                  "row " + std::to_string(expected_row) + " " + to_string(next),
                  "row " + std::to_string(row) + " " + to_string(trace.tage_wr_data[t]));
    }
    tage_[t][row] = next;
  }
  return true;
}

bool OlModelImpl::check_sc_write(const Trace& trace) {
  if (!trace.sc_wr_valid) return true;
  std::string seen = "row " + std::to_string(trace.sc_wr_row) + " " + hex(trace.sc_wr_data);
  if (!(ctrl_ & kCtrlSc)) return fail("corrector write while CTRL.SC is clear", "no write", seen);
  if (sc_queue_.empty()) {
    return fail("corrector write with no pending update that changes it", "none", seen);
  }
  PendingUpdate pending = sc_queue_.front();
  sc_queue_.pop_front();
  uint8_t row = pending.update.meta.sc.row;
  uint32_t next = sc_train(pending.update, sc_[row]);
  if (next == sc_[row]) {
    return fail("corrector write for " + write_owner(pending) + ", whose row does not change",
                "a silent completion", seen);
  }
  stats.sc_write_checks++;
  if (trace.sc_wr_row != row || trace.sc_wr_data != next) {
    return fail("corrector write for " + write_owner(pending),
                "row " + std::to_string(row) + " " + hex(next), seen);
  }
  sc_[row] = next;
  return true;
}

bool OlModelImpl::check_itt_writes(const Trace& trace) {
  for (int j = 0; j < kIttTables; j++) {
    if (!trace.itt_wr_valid[j]) continue;
    std::string table = "indirect table " + std::to_string(j);
    std::string seen =
        "row " + std::to_string(trace.itt_wr_row[j]) + " " + to_string(trace.itt_wr_data[j]);
    if (!(ctrl_ & kCtrlIttage)) {
      return fail(table + " write while CTRL.ITTAGE is clear", "no write", seen);
    }
    std::deque<PendingUpdate>& queue = itt_queue_[j];
    if (queue.empty()) {
      return fail(table + " write with no pending update that changes it", "none", seen);
    }
    PendingUpdate pending = queue.front();
    queue.pop_front();
    uint8_t row = pending.update.meta.itt.row[j];
    IttEntry next = itt_train(j, pending.update, itt_[j][row]);
    if (same_itt(next, itt_[j][row])) {
      return fail(table + " write for " + write_owner(pending) + ", whose row does not change",
                  "a silent completion", seen);
    }
    stats.itt_write_checks++;
    if (trace.itt_wr_row[j] != row || !same_itt(next, trace.itt_wr_data[j])) {
      return fail(table + " write for " + write_owner(pending),
                  "row " + std::to_string(row) + " " + to_string(next), seen);
    }
    itt_[j][row] = next;
  }
  return true;
}

void OlModelImpl::clear_predictor_queues() {
  if (!(ctrl_ & kCtrlTage)) {
    for (auto& queue : tage_queue_) queue.clear();
  }
  if (!(ctrl_ & kCtrlSc)) sc_queue_.clear();
  if (!(ctrl_ & kCtrlIttage)) {
    for (auto& queue : itt_queue_) queue.clear();
  }
}

// The arrays clear with the flush command's other arrays. The loop table, its records and the
// threshold are flops that clear a cycle later, after that cycle's retire.
void OlModelImpl::flush_predictors(uint32_t mask) {
  if (mask & kCtrlTage) {
    for (auto& table : tage_) {
      for (auto& line : table) line = TageLine{{TageEntry{0, 3, 0}, TageEntry{0, 3, 0}}};
    }
    for (auto& queue : tage_queue_) queue.clear();
    aging_count_ = 0;
    aging_wraps_ = 0;
    for (int t = 0; t < kTageTables; t++) {
      aging_last_row_[t] = -1;
      aging_pass_wrap_[t] = 0;
    }
  }
  if (mask & kCtrlSc) {
    for (auto& row : sc_) row = 0;
    sc_queue_.clear();
    sc_sweep_last_ = cycle_ + 1 + kFlushSweepCycles;
  }
  if (mask & kCtrlIttage) {
    for (auto& table : itt_) {
      for (auto& entry : table) entry = IttEntry{};
    }
    for (auto& queue : itt_queue_) queue.clear();
  }
  if (mask & (kCtrlSc | kCtrlLoop)) {
    predictor_clear_mask_ |= mask & (kCtrlSc | kCtrlLoop);
    predictor_clear_cycle_ = cycle_ + 1;
  }
}

bool OlModelImpl::training_waits(uint64_t cycle, uint64_t cycles) const {
  std::vector<const std::deque<PendingUpdate>*> queues = {&btb_queue_, &bim_queue_, &sc_queue_};
  for (const auto& queue : tage_queue_) queues.push_back(&queue);
  for (const auto& queue : itt_queue_) queues.push_back(&queue);
  for (const auto* queue : queues) {
    if (!queue->empty() && queue->front().cycle + cycles <= cycle) return true;
  }
  return false;
}

// Silent completions

bool OlModelImpl::bim_front_silent() const {
  return !bim_queue_.empty() && bim_train(bim_queue_.front().update).silent;
}

bool OlModelImpl::tage_front_silent(int t) const {
  const std::deque<PendingUpdate>& queue = tage_queue_[t];
  if (queue.empty()) return false;
  const TageLine& current = tage_[t][queue.front().update.meta.tage.row[t]];
  return same_line(tage_train(t, queue.front().update, current), current);
}

bool OlModelImpl::sc_front_silent() const {
  if (sc_queue_.empty()) return false;
  const Update& update = sc_queue_.front().update;
  return sc_train(update, sc_[update.meta.sc.row]) == sc_[update.meta.sc.row];
}

bool OlModelImpl::itt_front_silent(int j) const {
  const std::deque<PendingUpdate>& queue = itt_queue_[j];
  if (queue.empty()) return false;
  const IttEntry& current = itt_[j][queue.front().update.meta.itt.row[j]];
  return same_itt(itt_train(j, queue.front().update, current), current);
}

// Each silent pulse retires the oldest update of its array, whose new row must equal the current
// row. The first pass takes the pulses whose oldest update is silent before the writes of the
// cycle, and the second pass the pulses left after them.
bool OlModelImpl::check_silent(const Trace& trace, bool first_pass) {
  auto retire = [&](bool* pulse, bool silent, std::deque<PendingUpdate>& queue,
                    const std::string& array) {
    if (!*pulse) return true;
    if (first_pass && !silent) return true;
    *pulse = false;
    if (queue.empty()) {
      return fail(array + " silent completion with no pending update", "none", "silent");
    }
    if (!silent) {
      return fail(array + " silent completion for " + write_owner(queue.front()) +
                      ", whose new row differs from the current row",
                  "a write", "silent");
    }
    queue.pop_front();
    stats.silent_writes++;
    return true;
  };
  if (first_pass) {
    silent_bim_ = trace.bim_silent;
    silent_sc_ = trace.sc_silent;
    for (int t = 0; t < kTageTables; t++) silent_tage_[t] = trace.tage_silent[t];
    for (int j = 0; j < kIttTables; j++) silent_itt_[j] = trace.itt_silent[j];
  }
  if (!retire(&silent_bim_, bim_front_silent(), bim_queue_, "bimodal")) return false;
  for (int t = 0; t < kTageTables; t++) {
    if (!retire(&silent_tage_[t], tage_front_silent(t), tage_queue_[t],
                "tagged table " + std::to_string(t))) {
      return false;
    }
  }
  if (!retire(&silent_sc_, sc_front_silent(), sc_queue_, "corrector")) return false;
  for (int j = 0; j < kIttTables; j++) {
    if (!retire(&silent_itt_[j], itt_front_silent(j), itt_queue_[j],
                "indirect table " + std::to_string(j))) {
      return false;
    }
  }
  return true;
}

void OlModelImpl::clear_predictor_flops() {
  if (predictor_clear_mask_ & kCtrlSc) sc_thr_ = kScThrReset;
  if (predictor_clear_mask_ & kCtrlLoop) {
    loop_clear_seen_ = true;
    loop_clear_cycle_ = cycle_;
    stats.loop_train_clear += loop_trained_ != 0;
    loop_.clear();

    // Clear every record with its match, so no later flush gives a block a record again
    for (Block& block : blocks_) {
      block.loop_rec = false;
      block.loop_cleared = true;
    }
  }
  predictor_clear_mask_ = 0;
  note("loop table and corrector threshold cleared");
}

// Registers

void OlModelImpl::clear_ubtb() {
  for (auto& entry : ubtb_) entry.valid = false;
  ubtb_plru_ = 0;
}

void OlModelImpl::apply_csr(const CsrReq& req) {
  if (!req.write || (req.addr & 7) != 0) return;
  if (req.addr == kCsrCtrl) {
    const uint32_t cleared = ctrl_ & ~uint32_t(req.wdata);
    ctrl_ = uint32_t(req.wdata & kCtrlReset);

    // End the lock or capture, because a disabled structure may no longer give the recording.
    // FILTER and WAYPRED change no prediction and leave it alone.
    if ((cleared & kCtrlStructures) != 0) end_sequencer("CTRL enable cleared");
    if (!(ctrl_ & kCtrlLpbuf)) drop_capture();
    if (!(ctrl_ & kCtrlUbtb) || !(ctrl_ & kCtrlBtb)) clear_ubtb();
    if (!(ctrl_ & kCtrlBtb)) btb_queue_.clear();
    if (!(ctrl_ & kCtrlTage)) bim_queue_.clear();
    clear_predictor_queues();
    note("CTRL " + hex(ctrl_));
  } else if (req.addr == kCsrFlush && (req.wdata & kCtrlStructures) != 0) {
    start_flush_command(uint32_t(req.wdata & kCtrlStructures), cycle_);
  }
}

void OlModelImpl::start_flush_command(uint32_t mask, uint64_t cycle) {
  flush_cmd_ = true;
  flush_cmd_cycle_ = cycle;
  flush_cmd_mask_ |= mask;
  flush_cmd_discard_ = false;
  note("flush command " + hex(flush_cmd_mask_));
}

// Updates of the named arrays are discarded from the first cycle after the command in which S2
// to S4 are empty, through the end of that cycle
bool OlModelImpl::discards(uint32_t array) const {
  return flush_cmd_ && flush_cmd_discard_ && (flush_cmd_mask_ & array);
}

// The structures clear at the end of the discard cycle. Prediction is held until the sweep
// ends, so a later clear within the sweep would look the same.
void OlModelImpl::apply_flush_command() {
  if (reclaim_) {
    reclaim_ = false;
    reclaim_apply_ = true;
    reclaim_sweep_ = true;
    reclaim_drain_cycle_ = cycle_;
  }

  // End the lock and the capture with the clear in cycle d + 1, while S1 is still held
  lock_end_ = true;
  lock_end_cycle_ = cycle_ + 1;

  uint32_t mask = flush_cmd_mask_;
  flush_cmd_ = false;
  flush_cmd_discard_ = false;
  flush_cmd_mask_ = 0;
  if (mask & (kCtrlUbtb | kCtrlBtb)) clear_ubtb();
  if (mask & kCtrlLpbuf) drop_capture();
  if (mask & kCtrlBtb) {
    for (auto& set : btb_) {
      for (auto& entry : set) entry = BtbEntry{};
    }
    for (auto& valid : btb_valid_) valid = 0;
    for (auto& plru : btb_plru_) plru = 0;
    for (auto& region : region_) region = RegionEntry{};
    region_rr_ = 0;
    btb_touches_.clear();
    btb_queue_.clear();
  }
  if (mask & kCtrlTage) {
    for (auto& bit : bim_pred_) bit = 0;
    for (auto& bit : bim_hyst_) bit = 1;
    bim_queue_.clear();
  }
  if (mask & kCtrlRas) {
    ras_clear_ = true;
    ras_clear_cycle_ = cycle_ + 1;
  }
  flush_predictors(mask);
  // The history is cleared only by the reset sweep
  note("flush command applied");
}

// Context ID reclaim

// A reclaim holds S1 and drains as a flush command does, but names no structure and discards no
// update, because none carries the ID
void OlModelImpl::start_reclaim(uint8_t id) {
  start_flush_command(0, cycle_);
  reclaim_ = true;
  reclaim_id_ = id;
  note("context ID " + std::to_string(id) + " reclaimed");
}

// Invalidate only the entries that carry the ID, at the end of cycle d + 1. No prediction read
// and no BTB or indirect training write is made during the sweep, so its result can be applied
// at once.
void OlModelImpl::apply_reclaim(uint8_t id) {
  reclaim_apply_ = false;

  // Micro-BTB entries
  for (auto& entry : ubtb_) {
    if (entry.valid && entry.ctx == id) entry.valid = false;
  }

  // Region entries
  for (auto& region : region_) {
    if (region.ctx == id) region.reclaimed = true;
  }

  // BTB ways
  for (int set = 0; set < kBtbSets; set++) {
    for (int way = 0; way < kBtbWays; way++) {
      if (btb_[set][way].ctx == id) btb_valid_[set] &= uint8_t(~(1u << way));
    }
  }

  // Committed return-stack values
  for (int pos = 0; pos < kRasEntries; pos++) {
    if (ras_ctx_[pos] == id) ras_value_[pos] = 0;
  }

  reclaim_indirect(id);
  note("entries of context ID " + std::to_string(id) + " invalidated");
}

// A reclaim runs from its lookup to the end of its sweep
bool OlModelImpl::reclaim_busy() const {
  return reclaim_ || reclaim_apply_ ||
         (reclaim_sweep_ && cycle_ <= reclaim_drain_cycle_ + 1 + kReclaimSweepCycles);
}

// A lookup that finds no ID to reclaim is repeated every cycle, with S1 held
void OlModelImpl::lookup_context(const Context& ctx) {
  int id = context_id(ctx);
  lookup_pending_ = id < 0;
  lookup_ctx_ = ctx;
  if (id >= 0) {
    ctx_cur_ = uint8_t(id);
  } else {
    note("no context ID to reclaim, lookup repeated");
  }
}

// The sweep of cycles d + 2 to d + 513 holds S1 and grants no BTB or indirect training write
bool OlModelImpl::check_reclaim_sweep(const Trace& trace) {
  if (!reclaim_sweep_) return true;
  const uint64_t first = reclaim_drain_cycle_ + 2;
  const uint64_t last = reclaim_drain_cycle_ + 1 + kReclaimSweepCycles;
  if (cycle_ > last) {
    reclaim_sweep_ = false;
    return true;
  }
  if (trace.s1_valid) {
    return fail("S1 fired before the context sweep ended",
                "no S1 up to cycle " + std::to_string(last), "block " + std::to_string(trace.s1_id));
  }
  if (cycle_ < first) return true;
  if (trace.btb_wr_valid) {
    return fail("BTB training write during the context sweep", "no write",
                "set " + std::to_string(trace.btb_wr_set));
  }
  for (int j = 0; j < kIttTables; j++) {
    if (trace.itt_wr_valid[j]) {
      return fail("indirect table " + std::to_string(j) + " training write during the context sweep",
                  "no write", "row " + std::to_string(trace.itt_wr_row[j]));
    }
  }
  return true;
}

// Every indirect entry that carries the ID loses its valid bit
void OlModelImpl::reclaim_indirect(uint8_t id) {
  for (auto& table : itt_) {
    for (auto& entry : table) {
      if (entry.ctx == id) entry.valid = false;
    }
  }
}

// The return stack clears at the end of cycle d + 1, over the restores and committed pushes of
// that cycle. The other structures cannot change in d + 1, so only this one waits. The values
// pushed by blocks in flight are cleared too, so no return address from before the clear
// survives. Their records keep the pointers, which a later restore still uses. A redirect of
// cycle d + 1 restores and pops before the clear, as the model applies a restore in the redirect
// cycle.
void OlModelImpl::clear_ras() {
  ras_clear_ = false;
  for (auto& value : ras_value_) value = 0;
  for (auto& ctx : ras_ctx_) ctx = 0;
  for (auto& block : blocks_) block.ras_value = 0;
  ras_ptr_ = 0;
  note("return stack cleared");
}

// One cycle

bool OlModelImpl::step(uint64_t cycle, const Inputs& in, const Trace& trace) {
  if (!error.empty()) return false;
  cycle_ = cycle;
  stats.cycles++;
  loop_looked_up_ = 0;
  loop_keys_searched_.clear();
  loop_flushed_ = 0;
  loop_recorded_ = 0;
  loop_trained_ = 0;

  // Keep the valid bits and tree of the set that S1 reads as they stand at the start of the cycle
  if (trace.s1_valid) {
    const uint16_t set = btb_set_of(trace.s1_pc);
    s1_valid_start_ = btb_valid_[set];
    s1_plru_start_ = btb_plru_[set];
  }
  if (flush_cmd_ && cycle_ > flush_cmd_cycle_) {
    bool busy = false;
    for (const Block& block : blocks_) {
      busy |= block.s4_cycle() >= cycle_ && block.s1_cycle < cycle_;
    }
    flush_cmd_discard_ = !busy;
  }

  if (!check_reclaim_sweep(trace)) return false;

  // Compare the predictor state at the start of the cycle
  if (!check_predictor_state(trace)) return false;

  // Apply the training writes and silent completions of the cycle ahead of its prediction reads
  if (!check_silent(trace, true)) return false;
  if (!check_btb_write(trace)) return false;
  if (!check_bim_write(trace)) return false;
  if (!check_tage_writes(trace)) return false;
  if (!check_sc_write(trace)) return false;
  if (!check_itt_writes(trace)) return false;
  if (!check_silent(trace, false)) return false;

  // Launch the S2 reads
  for (Block& block : blocks_) {
    if (block.s2_last_cycle() == cycle_) predictor_reads_s2(block);
  }

  // Form the final prediction of the block in S4 and whether it overrides
  int s4_id = -1;
  Pred s4_pred;
  Meta s4_meta;
  bool s4_override = false;
  for (const Block& block : blocks_) {
    if (!block.s3_done || block.is_final || block.s4_cycle() != cycle_) continue;
    s4_id = block.id;
    s4_meta = block.meta;
    s4_pred = s4_predict(block, &s4_meta);
    s4_override = s4_pred.next != block.s3.next || s4_pred.hist_cnt != block.s3.hist_cnt ||
                  s4_pred.hist_bits != block.s3.hist_bits ||
                  s4_pred.path_push != block.s3.path_push ||
                  s4_pred.path_bits != block.s3.path_bits;
  }

  // Find the block in S3 and whether it overrides
  int s3_id = -1;
  Pred s3_pred;
  Meta s3_meta;
  bool override = false;
  for (const Block& block : blocks_) {
    if (block.s3_done) continue;
    if (block.s3_cycle() < cycle_) {
      return fail("model lost block " + std::to_string(block.id), "S3", "none");
    }
    if (block.s3_cycle() == cycle_) {
      s3_id = block.id;
      s3_pred = s3_predict(block, &s3_meta);
      override = s3_pred.next != block.s1.next || s3_pred.hist_cnt != block.s1.hist_cnt ||
                 s3_pred.hist_bits != block.s1.hist_bits ||
                 s3_pred.path_push != block.s1.path_push ||
                 s3_pred.path_bits != block.s1.path_bits;
      if (s3_meta.loop.hit) loop_looked_up_ |= 1u << s3_meta.loop.idx;
    }
  }
  const bool s3_loop_request = override && s3_meta.loop.used;

  // The loop buffer locks as an S3 override of the closing block with its own prediction, unless
  // an older flush removes the block. S3 arms only from the state at the start of the cycle, so
  // not in the cycle of an exit at S1.
  const Sequencer sequencer_at_start = sequencer_;
  bool lock = false;
  const bool older_flush =
      in.redirect_fire || (trace.flush.valid && trace.flush.src == kSrcDecode) || s4_override;
  if (s3_id >= 0 && !older_flush) {
    lock = sequencer_locks(*find_block(uint8_t(s3_id)), s3_pred, s3_meta);
    override |= lock;

    // Keep the trip count that the closing block's S3 read, which later training does not change
    if (lock) lock_trip_ = loop_.entry[s3_meta.loop.idx].trip;
  }

  // Expected flush by priority
  enum { kNone, kBackend, kDecode, kS4Override, kOverride } source = kNone;
  Flush expected;
  NamedInsn named;
  Update decode_update;
  bool decode_checked = false;
  unsigned checks = 0;
  if (in.redirect_fire) {
    source = kBackend;
    if (!expected_redirect_flush(in.redirect, &expected, &named)) return false;
    checks = kCheckCut | kCheckNext | kCheckFromRas;
  } else if (trace.flush.valid && trace.flush.src == kSrcDecode) {
    source = kDecode;
    if (!expected_decode_flush(trace, &expected, &named, &decode_update, &decode_checked)) {
      return false;
    }
    checks = kCheckCut | kCheckFromRas | (expected.next_from_ras ? 0u : unsigned(kCheckNext));
  } else if (s4_override) {
    source = kS4Override;
    expected.valid = true;
    expected.src = kSrcS4;
    expected.id = uint8_t(s4_id);
    expected.cut = s4_pred.len;
    expected.next = s4_pred.next;
    expected.hist_cnt = s4_pred.hist_cnt;
    expected.hist_bits = s4_pred.hist_bits;
    expected.path_push = s4_pred.path_push;
    expected.path_bits = s4_pred.path_bits;
    expected.ras_op = s4_pred.ras_op;
    expected.ras_push = s4_pred.ras_push;
    checks = kCheckCut | kCheckNext;
  } else if (override) {
    source = kOverride;
    expected.valid = true;
    expected.src = kSrcS3;
    expected.id = uint8_t(s3_id);
    expected.cut = s3_pred.len;
    expected.next = s3_pred.next;
    expected.hist_cnt = s3_pred.hist_cnt;
    expected.hist_bits = s3_pred.hist_bits;
    expected.path_push = s3_pred.path_push;
    expected.path_bits = s3_pred.path_bits;
    expected.ras_op = s3_pred.ras_op;
    expected.ras_push = s3_pred.ras_push;
    checks = kCheckCut | kCheckNext;
  }
  if (s3_loop_request) {
    switch (source) {
      case kBackend: stats.s3_loop_with_backend++; break;
      case kDecode: stats.s3_loop_with_decode++; break;
      case kS4Override: stats.s3_loop_with_s4++; break;
      default: break;
    }
  }
  if (source == kOverride && s3_meta.loop.used) stats.s3_loop_overrides++;
  if (trace.flush.valid != expected.valid) {
    std::string context;
    if (s4_id >= 0) context += ", S4 block " + std::to_string(s4_id) + " " + to_string(s4_meta);
    if (s3_id >= 0) context += ", S3 block " + std::to_string(s3_id) + " " + to_string(s3_meta);
    return fail("flush" + context, to_string(expected), to_string(trace.flush));
  }
  if (expected.valid) {
    if (source != kDecode || decode_checked) {
      stats.flush_checks++;
      if (!compare_flush(expected, trace.flush, checks)) return false;
    }
  }

  // A way miss holds its block in S2 and S1 in its first S2 cycle. Every flush of that cycle
  // removes the block and ends the way miss.
  bool way_hold = false;
  for (const Block& block : blocks_) way_hold |= block.hold && block.s1_cycle + 1 == cycle_;
  way_hold &= !trace.flush.valid;
  if (trace.s2_way_hold != way_hold) {
    return fail("S2 way-miss hold", std::to_string(way_hold), std::to_string(trace.s2_way_hold));
  }
  if (way_hold && trace.s1_valid) {
    return fail("S1 fired while a way miss holds S2", "no S1",
                "block " + std::to_string(trace.s1_id));
  }

  if (trace.s1_valid && lookup_pending_) {
    return fail("S1 fired while the context lookup waits", "no S1",
                "block " + std::to_string(trace.s1_id));
  }
  if (!check_s1(trace)) return false;

  // Repeat a waiting context lookup
  if (lookup_pending_ && !in.redirect_fire && !reclaim_busy()) lookup_context(lookup_ctx_);

  // Record resolutions, dropping those younger than a redirect of this cycle
  int redirect_index = in.redirect_fire ? block_index(in.redirect.id) : -1;
  for (int lane = 0; lane < kResolvePorts; lane++) {
    if (!in.resolve_fire[lane]) continue;
    const Resolve& res = in.resolve[lane];
    int index = block_index(res.id);
    if (index < 0) {
      return fail("resolution names a block not in flight", "a block in flight",
                  "block " + std::to_string(res.id));
    }
    if (in.redirect_fire) {
      const Redirect& redirect = in.redirect;
      bool younger = index > redirect_index ||
                     (index == redirect_index &&
                      (res.off > redirect.off || (res.off == redirect.off && redirect.cut_before)));
      if (younger) continue;
    }
    if (res.kind == kBrJal || res.kind == kBrCall) continue;
    blocks_[index].outcomes[res.off] = Outcome{res.kind, res.rvc, res.taken, res.target};
  }

  // Every flush ends a lock, except the one that takes it, and every flush but an S3 override
  // ends a capture and the run, so the next block at S3 starts a new run
  if (source == kBackend || source == kDecode || source == kS4Override) {
    end_sequencer("flush");
    run_.clear();
    run_length_ = 0;
  }
  if (source == kOverride && !lock && sequencer_ == Sequencer::kLocked) end_sequencer("override");

  // Keep the loop records before the flush, to find the entries whose counts it restores
  auto loop_records = [this](std::array<int32_t, 64>* records) {
    records->fill(-1);
    for (const Block& block : blocks_) {
      if (block.loop_rec) (*records)[block.id & 63] = int32_t(block.meta.loop.idx) << 16 | block.loop_after;
    }
  };
  std::array<int32_t, 64> records_before;
  loop_records(&records_before);

  // Apply the flush
  std::vector<uint8_t> removed_s4;
  if (source == kBackend || source == kDecode) {
    Block& block = *find_block(expected.id);
    for (const Block& other : blocks_) {
      if (other.s4_cycle() == cycle_ && &other != &block) removed_s4.push_back(other.id);
    }
    if (source == kBackend) {
      stats.backend_flushes++;
      const Redirect& redirect = in.redirect;
      if (redirect.kind != kBrNone && !redirect.cut_before) {
        block.outcomes[redirect.off] =
            Outcome{redirect.kind, redirect.rvc, redirect.taken, redirect.target};
      }
      block.cut_branch = true;
      block.cut_redirect = redirect;
      block.cut_before = redirect.cut_before;
      block.cut_off = redirect.off;
      apply_cut_flush(block, expected, named, redirect.target);

      // Let S1 fire in the next cycle, because the registered redirect was read a cycle earlier
      no_s1_cycle_ = ~uint64_t(0);

      if (reclaim_busy()) {
        lookup_pending_ = true;
        lookup_ctx_ = redirect.ctx;
      } else {
        lookup_context(redirect.ctx);
      }
      if (redirect.cause == kCauseFencei) clear_ubtb();
      note("back-end flush " + to_string(expected));
    } else {
      stats.decode_flushes++;
      block.decode_flushed = true;
      if (named.cut_before) {
        block.cut_before = true;
        block.cut_off = named.off;
      }
      apply_cut_flush(block, expected, named, expected.next);
      if (decode_checked && decode_update.new_valid) {
        expect_decode_.push_back(PendingUpdate{decode_update, cycle_, block.id});
      }
      note("decode flush " + to_string(expected));
    }
  }

  // Restore to the S4 block and apply its final prediction
  if (source == kS4Override) {
    Block& block = *find_block(uint8_t(s4_id));
    stats.s4_overrides++;
    remove_younger(block_index(block.id));
    head_ = block.ckpt_head;
    path_ = block.ckpt_path;
    for (int k = 0; k < s4_pred.hist_cnt; k++) push_hist((s4_pred.hist_bits >> k) & 1);
    if (s4_pred.path_push) push_path(s4_pred.path_bits);
    ras_ptr_ = block.ras_ptr_before;
    block.ras_op = (ctrl_ & kCtrlRas) ? s4_pred.ras_op : uint8_t(kRasNone);
    block.ras_value = s4_pred.ras_push;
    if (block.ras_op == kRasPush) ras_ptr_ = uint8_t((ras_ptr_ + 1) % kRasEntries);
    if (block.ras_op == kRasPop) ras_ptr_ = uint8_t((ras_ptr_ + kRasEntries - 1) % kRasEntries);
    write_loop_record(block, s4_pred.len, s4_pred.hist_cnt, s4_pred.hist_bits);
    next_start_ = s4_pred.next;
    next_id_ = uint8_t((block.id + 1) & 63);
    have_next_id_ = true;
    note("S4 override " + to_string(expected));
  }

  // Note the entries whose records the flush removed or rewrote
  std::array<int32_t, 64> records_after;
  loop_records(&records_after);
  for (int id = 0; id < 64; id++) {
    if (records_before[id] == records_after[id]) continue;
    if (records_before[id] >= 0) loop_flushed_ |= 1u << (records_before[id] >> 16);
    if (records_after[id] >= 0) loop_flushed_ |= 1u << (records_after[id] >> 16);
  }

  // S3 of the surviving block
  Block* s3_block = s3_id >= 0 ? find_block(uint8_t(s3_id)) : nullptr;
  if (s3_block != nullptr && !s3_block->s3_done && s3_block->s3_cycle() == cycle_) {
    do_s3(*s3_block);
    sequencer_s3(*s3_block, lock, sequencer_at_start);
    if (source == kOverride) {
      stats.s3_overrides++;
      remove_younger(block_index(s3_block->id));
      head_ = s3_block->ckpt_head;
      path_ = s3_block->ckpt_path;
      for (int k = 0; k < s3_pred.hist_cnt; k++) push_hist((s3_pred.hist_bits >> k) & 1);
      if (s3_pred.path_push) push_path(s3_pred.path_bits);
      next_start_ = s3_pred.next;
      next_id_ = uint8_t((s3_block->id + 1) & 63);
      have_next_id_ = true;
      note("S3 override " + to_string(expected));
    }
  }

  // Final predictions
  Block* final_block = s4_id >= 0 ? find_block(uint8_t(s4_id)) : nullptr;
  if (final_block != nullptr) {
    final_block->s3 = s4_pred;
    final_block->meta = s4_meta;
    final_block->len = s4_pred.len;
  }
  if (trace.final_valid) {
    bool tolerated = false;
    for (uint8_t id : removed_s4) tolerated |= id == trace.final_id;
    if (final_block == nullptr && !tolerated) {
      return fail("final prediction of a block not in S4", "none",
                  "block " + std::to_string(trace.final_id));
    }
  }
  if (final_block != nullptr) {
    std::string name = "block " + std::to_string(final_block->id);
    if (!trace.final_valid || trace.final_id != final_block->id) {
      return fail("final prediction", name,
                  trace.final_valid ? "block " + std::to_string(trace.final_id) : "none");
    }
    stats.final_checks++;
    std::string diff = pred_diff(final_block->s3, trace.final_pred);
    if (!diff.empty()) {
      return fail("final prediction of " + name + " differs:" + diff,
                  to_string(final_block->s3), to_string(trace.final_pred));
    }
    diff = (check_groups & kCheckMeta) ? meta_diff(final_block->meta, trace.final_meta, final_block->s3)
                                 : std::string();
    if (check_groups & kCheckMeta) stats.meta_checks++;
    if (!diff.empty()) {
      return fail("final metadata of " + name + " at " + hex(final_block->start) +
                      " differs:" + diff,
                  to_string(final_block->meta), to_string(trace.final_meta));
    }
    if (trace.final_ras_ptr != final_block->s3_ras_ptr ||
        trace.final_ras_top != final_block->s3_ras_top) {
      return fail("return-stack top used by the S3 of " + name,
                  std::to_string(final_block->s3_ras_ptr) + " " + hex(final_block->s3_ras_top),
                  std::to_string(trace.final_ras_ptr) + " " + hex(trace.final_ras_top));
    }
    final_block->is_final = true;
    note("final " + name + " return stack " + std::to_string(final_block->s3_ras_ptr) + " " +
         hex(final_block->s3_ras_top));
    // Predecode checks no replayed block, but one that ends in a straddling instruction
    // delivers it whole, so the next block starts at parcel 1 too
    if (read_parcel) {
      walk_block(*final_block, !final_block->replay);
      prev_straddle_out_ = final_block->straddle_out;
    }
    prev_end_ = pc_add(final_block->start, final_block->s3.len);
  }

  // Commits, after the redirect of the same cycle
  for (int lane = 0; lane < kCommitWidth; lane++) {
    if (!in.commit_fire[lane]) continue;
    const Commit& commit = in.commit[lane];
    Block* block = find_block(commit.id);
    if (block == nullptr || !block->is_final) {
      return fail("commit names a block that is not final and in flight", "a final block",
                  "block " + std::to_string(commit.id));
    }
    block->any_commit = true;
    int end = commit.off + insn_parcels(commit.rvc);
    if (end > block->committed_end) block->committed_end = end;
    if (commit.last) block->saw_last = true;
  }
  for (Block& block : blocks_) {
    if (block.complete || !block.is_final) continue;
    bool done = block.saw_last || (block.any_commit && block.committed_end >= block.len);
    if (block.cut_before) {
      int first = block.walked ? block.first_off : 1;
      done |= block.committed_end >= block.cut_off || block.cut_off <= first;
    }
    block.complete = done;
  }

  if (!check_retire(trace)) return false;
  // Expect the oldest block to retire soon after it is done
  if (!blocks_.empty() && blocks_.front().complete) {
    Block& oldest = blocks_.front();
    if (!oldest.oldest_done) {
      oldest.oldest_done = true;
      oldest.complete_cycle = cycle_;
    }
    if (cycle_ > oldest.complete_cycle + kRetireWait) {
      return fail("block " + std::to_string(oldest.id) + " never retired", "retire", "none");
    }
  }
  if (!check_updates(trace)) return false;
  invalidate_ubtb_copies();

  // A training write of this cycle is seen by the BTB read launched in it
  for (Block& block : blocks_) {
    if (block.s1_cycle == cycle_ && block.btb_read) btb_read_s1(block);
    if (block.hold && block.s1_cycle + 1 == cycle_) btb_read_second(block);
  }
  if (ras_clear_ && cycle_ >= ras_clear_cycle_) clear_ras();
  if (reclaim_apply_ && cycle_ > reclaim_drain_cycle_) apply_reclaim(reclaim_id_);
  if (lock_end_ && cycle_ >= lock_end_cycle_) {
    lock_end_ = false;
    end_sequencer("clear of a flush command or reclaim");
  }

  // Track the block named by the latest back-end redirect until it retires. A redirect that
  // removes its block whole leaves the ID to the next block allocated, whose retire ends the wait.
  if (source == kBackend) {
    redirect_pending_ = true;
    redirect_block_ = in.redirect.id;
  }
  if (redirect_pending_ && trace.retire_valid && trace.retire_id == redirect_block_) {
    redirect_pending_ = false;
    note("back-end redirect of block " + std::to_string(redirect_block_) + " no longer pending");
  }
  if (predictor_clear_mask_ != 0 && cycle_ >= predictor_clear_cycle_) clear_predictor_flops();
  if (flush_cmd_ && flush_cmd_discard_) apply_flush_command();
  if (in.csr_fire) apply_csr(in.csr);
  return true;
}

// Public face

OlModel::OlModel(uint64_t reset_pc) : impl_(new OlModelImpl(reset_pc)) {}

OlModel::~OlModel() = default;

void OlModel::reset(uint64_t reset_pc) { impl_->reset(reset_pc); }

bool OlModel::step(uint64_t cycle, const Inputs& in, const Trace& trace) {
  const LoopTable before = impl_->loop_table();
  const bool passed = impl_->step(cycle, in, trace);

  // Count the loop entries that the cycle changed
  auto same = [](const LoopEntry& a, const LoopEntry& b) {
    return a.valid == b.valid && a.tag == b.tag && a.slot == b.slot && a.dir == b.dir &&
           a.trip == b.trip && a.iter == b.iter && a.conf == b.conf && a.age == b.age;
  };
  for (int e = 0; e < kLoopEntries; e++) {
    impl_->stats.loop_entry_changes += !same(before.entry[e], impl_->loop_table().entry[e]);
  }
  return passed;
}

const std::string& OlModel::error() const { return impl_->error; }

void OlModel::set_memory(std::function<bool(uint64_t pc, uint16_t* parcel)> read_parcel) {
  impl_->read_parcel = std::move(read_parcel);
}

void OlModel::set_fault_free(bool fault_free) { impl_->fault_free = fault_free; }

void OlModel::set_verbose(bool verbose) { impl_->verbose = verbose; }

void OlModel::set_checks(uint32_t groups) { impl_->check_groups = groups; }

const Stats& OlModel::stats() const { return impl_->stats; }

void OlModel::load_btb(uint16_t set, uint8_t way, const BtbEntry& entry) {
  impl_->load_btb(set, way, entry);
}

void OlModel::load_loop(int index, uint64_t start, uint8_t slot, bool dir, uint16_t trip,
                        uint8_t conf) {
  impl_->load_loop(index, LoopEntry{true, loop_tag_of(start), slot, dir, trip, 0, conf, 3});
}

int OlModel::loop_valid_entries() const {
  int count = 0;
  for (const LoopEntry& entry : impl_->loop_table().entry) count += entry.valid;
  return count;
}

uint64_t OlModel::capture_start() const { return impl_->capture_start(); }

bool OlModel::captured(uint8_t id) const { return impl_->captured(id); }

bool OlModel::training_waits(uint64_t cycle, uint64_t cycles) const {
  return impl_->training_waits(cycle, cycles);
}

}  // namespace ol
