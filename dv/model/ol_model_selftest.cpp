// Reference model self-test

#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "ol_model.h"
#include "ol_predictors.h"

namespace {

using ol::Inputs;
using ol::Trace;

struct Cycle {
  Inputs in;
  Trace trace;

  // Backdoor load applied just before the cycle's step
  std::function<void(ol::OlModel&)> backdoor;
};

using Script = std::map<uint64_t, Cycle>;

// Block start used by the scenario (byte address 0x80001234) and the branch target
constexpr uint64_t kStart = 0x4000091A;
constexpr uint64_t kTarget = 0x40000A1A;
constexpr uint64_t kLastCycle = 30;

uint64_t add(uint64_t pc, uint64_t parcels) { return (pc + parcels) & ol::kPcMask; }

void s1(Script& script, uint64_t cycle, uint8_t id, uint64_t pc, uint64_t next, uint64_t ghist,
        uint16_t path, bool ubtb_hit = false, uint8_t hist_cnt = 0, uint8_t hist_bits = 0) {
  Trace& trace = script[cycle].trace;
  trace.s1_valid = true;
  trace.s1_id = id;
  trace.s1_pc = pc;
  trace.s1_next = next;
  trace.s1_ghist[0] = ghist;
  trace.s1_path = path;
  trace.s1_ubtb_hit = ubtb_hit;
  trace.s1_hist_cnt = hist_cnt;
  trace.s1_hist_bits = hist_bits;
}

// Final event of a block with no taken slot
ol::Pred& final_pred(Script& script, uint64_t cycle, uint8_t id, uint64_t start) {
  Trace& trace = script[cycle].trace;
  trace.final_valid = true;
  trace.final_id = id;
  trace.final_pred = ol::Pred{};
  trace.final_pred.start = start;
  trace.final_pred.len = 16;
  trace.final_pred.next = add(start, 16);
  return trace.final_pred;
}

ol::Flush& flush(Script& script, uint64_t cycle, uint8_t src, uint8_t id, uint8_t cut,
                 uint64_t next) {
  ol::Flush& value = script[cycle].trace.flush;
  value = ol::Flush{};
  value.valid = true;
  value.src = src;
  value.id = id;
  value.cut = cut;
  value.next = next;
  return value;
}

ol::Redirect& redirect(Script& script, uint64_t cycle, uint8_t id, uint8_t off, bool rvc,
                       uint8_t kind, uint64_t target) {
  Inputs& in = script[cycle].in;
  in.redirect_fire = true;
  in.redirect = ol::Redirect{};
  in.redirect.id = id;
  in.redirect.off = off;
  in.redirect.rvc = rvc;
  in.redirect.kind = kind;
  in.redirect.taken = true;
  in.redirect.target = target;
  in.redirect.ctx = ol::Context{3, 5};
  return in.redirect;
}

void commit(Script& script, uint64_t cycle, int lane, uint8_t id, uint8_t off, bool rvc,
            bool branch, bool last) {
  Inputs& in = script[cycle].in;
  in.commit_fire[lane] = true;
  in.commit[lane] = ol::Commit{id, off, rvc, branch, last};
}

ol::Update& update(Script& script, uint64_t cycle, uint64_t start) {
  Trace& trace = script[cycle].trace;
  trace.upd_commit_valid = true;
  trace.upd_commit = ol::Update{};
  trace.upd_commit.start = start;
  trace.upd_commit.meta.bim_hyst = 3;
  return trace.upd_commit;
}

ol::BtbSlot& btb_write(Script& script, uint64_t cycle, uint64_t start, uint8_t way) {
  Trace& trace = script[cycle].trace;
  trace.btb_wr_valid = true;
  trace.btb_wr_set = ol::btb_set_of(start);
  trace.btb_wr_way = way;
  trace.btb_wr_entry = ol::BtbEntry{};
  trace.btb_wr_entry.tag = ol::btb_tag_of(start);
  trace.btb_wr_entry.len = 16;
  trace.btb_wr_entry.slot[0].valid = true;
  return trace.btb_wr_entry.slot[0];
}

// Blocks at kStart, a taken branch learned by a back-end redirect, an S3 override from the new
// BTB entry, a bimodal write and finally a micro-BTB hit
Script scenario() {
  Script script;
  const uint64_t p16 = add(kStart, 16);
  const uint64_t p32 = add(kStart, 32);

  // Three sequential blocks
  s1(script, 0, 0, kStart, p16, 0, 0);
  s1(script, 1, 1, p16, p32, 0, 0);
  s1(script, 2, 2, p32, add(kStart, 48), 0, 0);
  final_pred(script, 3, 0, kStart);
  final_pred(script, 4, 1, p16);
  final_pred(script, 5, 2, p32);

  // Taken conditional at offset 4 of block 0, with a dropped younger resolution
  redirect(script, 6, 0, 4, false, ol::kBrCond, kTarget);
  Inputs& in6 = script[6].in;
  in6.resolve_fire[0] = true;
  in6.resolve[0] = ol::Resolve{0, 4, false, ol::kBrCond, true, kTarget};
  in6.resolve_fire[1] = true;
  in6.resolve[1] = ol::Resolve{1, 0, true, ol::kBrCond, false, add(p16, 1)};
  ol::Flush& f6 = flush(script, 6, ol::kSrcBackend, 0, 6, kTarget);
  f6.hist_cnt = 1;
  f6.hist_bits = 1;
  f6.path_push = true;
  f6.path_bits = 2;
  commit(script, 6, 0, 0, 0, false, false, false);
  commit(script, 6, 1, 0, 2, false, false, false);
  commit(script, 6, 2, 0, 4, false, true, false);

  // Retire block 0 and learn the branch
  script[7].trace.retire_valid = true;
  script[7].trace.retire_id = 0;
  ol::Update& u7 = update(script, 7, kStart);
  u7.new_valid = true;
  u7.new_pos = 4;
  u7.new_kind = ol::kBrCond;
  u7.new_target = kTarget;
  u7.new_taken = true;
  s1(script, 8, 1, kTarget, add(kTarget, 16), 1, 2);
  ol::BtbSlot& w8 = btb_write(script, 8, kStart, 0);
  w8.pos = 4;
  w8.kind = ol::kBrCond;
  w8.offset = 0x00A1A;
  final_pred(script, 11, 1, kTarget);

  // Indirect jump at offset 0 of the block at kTarget back to kStart
  redirect(script, 12, 1, 0, true, ol::kBrIjmp, kStart);
  ol::Flush& f12 = flush(script, 12, ol::kSrcBackend, 1, 1, kStart);
  f12.path_push = true;
  f12.path_bits = 2;
  commit(script, 13, 0, 1, 0, true, true, false);
  script[14].trace.retire_valid = true;
  script[14].trace.retire_id = 1;
  ol::Update& u14 = update(script, 14, kTarget);
  u14.new_valid = true;
  u14.new_pos = 0;
  u14.new_kind = ol::kBrIjmp;
  u14.new_rvc = true;
  u14.new_target = kStart;
  u14.new_taken = true;
  ol::BtbSlot& w15 = btb_write(script, 15, kTarget, 0);
  w15.pos = 0;
  w15.kind = ol::kBrIjmp;
  w15.rvc = true;
  w15.offset = 0x0091A;

  // BTB hit at kStart, the main prediction pushes a history bit the micro-BTB missed
  s1(script, 14, 2, kStart, p16, 1, 0xA);
  s1(script, 15, 3, p16, p32, 1, 0xA);
  ol::Flush& f16 = flush(script, 16, ol::kSrcS3, 2, 16, p16);
  f16.hist_cnt = 1;
  s1(script, 17, 3, p16, p32, 2, 0xA);
  ol::Pred& p17 = final_pred(script, 17, 2, kStart);
  p17.slot[0] = ol::SlotInfo{true, 4, ol::kBrCond, false, kTarget};
  p17.hist_cnt = 1;

  // Resolve and commit block 2, the conditional was not taken
  Inputs& in18 = script[18].in;
  in18.resolve_fire[0] = true;
  in18.resolve[0] = ol::Resolve{2, 4, false, ol::kBrCond, false, add(kStart, 6)};
  commit(script, 19, 0, 2, 0, false, false, false);
  commit(script, 19, 1, 2, 2, false, false, false);
  commit(script, 19, 2, 2, 4, false, true, false);
  commit(script, 19, 3, 2, 6, false, false, false);
  commit(script, 20, 0, 2, 8, false, false, false);
  commit(script, 20, 1, 2, 10, false, false, false);
  commit(script, 20, 2, 2, 12, false, false, false);
  commit(script, 20, 3, 2, 14, false, false, true);
  final_pred(script, 20, 3, p16);
  script[20].trace.retire_valid = true;
  script[20].trace.retire_id = 2;
  ol::Update& u20 = update(script, 20, kStart);
  u20.slot[0] = p17.slot[0];
  u20.cond_valid = 1;
  u20.meta.btb_hit = true;
  Trace& t21 = script[21].trace;
  t21.bim_wr_valid = true;
  t21.bim_wr_row = 0x91;
  t21.bim_wr_pred = 0;
  t21.bim_wr_hyst = 0xDF;

  // Taken conditional at offset 0 of block 3 loops back to kStart
  redirect(script, 22, 3, 0, false, ol::kBrCond, kStart);
  ol::Flush& f22 = flush(script, 22, ol::kSrcBackend, 3, 2, kStart);
  f22.hist_cnt = 1;
  f22.hist_bits = 1;
  f22.path_push = true;
  f22.path_bits = 2;
  commit(script, 23, 0, 3, 0, false, true, false);
  script[23].trace.retire_valid = true;
  script[23].trace.retire_id = 3;
  ol::Update& u23 = update(script, 23, p16);
  u23.new_valid = true;
  u23.new_pos = 0;
  u23.new_kind = ol::kBrCond;
  u23.new_target = kStart;
  u23.new_taken = true;
  ol::BtbSlot& w24 = btb_write(script, 24, p16, 0);
  w24.pos = 0;
  w24.kind = ol::kBrCond;
  w24.offset = 0x0091A;

  // Micro-BTB hit at kStart, both levels predict not taken
  s1(script, 24, 4, kStart, p16, 5, 0x2A, true, 1, 0);
  ol::Pred& p27 = final_pred(script, 27, 4, kStart);
  p27.slot[0] = p17.slot[0];
  p27.hist_cnt = 1;

  // Interrupt before the first instruction of block 4 removes the block
  ol::Redirect& r28 = redirect(script, 28, 4, 0, false, ol::kBrNone, kStart);
  r28.taken = false;
  r28.cut_before = true;
  r28.cause = ol::kCauseTrap;
  ol::Flush& f28 = flush(script, 28, ol::kSrcBackend, 4, 0, kStart);
  f28.whole = true;
  s1(script, 30, 4, kStart, p16, 5, 0x2A, true, 1, 0);
  return script;
}

// Program image of the decode scenario: a 32-bit nop, then a JAL 256 bytes ahead
using Image = std::map<uint64_t, uint16_t>;
constexpr uint64_t kJalTarget = 0x4000099C;

Image decode_image() {
  return Image{{kStart, 0x0013}, {add(kStart, 1), 0x0000}, {add(kStart, 2), 0x006F},
               {add(kStart, 3), 0x1000}};
}

// The predicted path misses the JAL at offset 2, predecode redirects and trains the BTB
Script decode_scenario() {
  Script script;
  s1(script, 0, 0, kStart, add(kStart, 16), 0, 0);
  s1(script, 1, 1, add(kStart, 16), add(kStart, 32), 0, 0);
  final_pred(script, 3, 0, kStart);
  final_pred(script, 4, 1, add(kStart, 16));
  ol::Flush& f5 = flush(script, 5, ol::kSrcDecode, 0, 4, kJalTarget);
  f5.path_push = true;
  f5.path_bits = 0;
  Trace& t5 = script[5].trace;
  t5.upd_decode_valid = true;
  t5.upd_decode.src = ol::kUpdDecode;
  t5.upd_decode.start = kStart;
  t5.upd_decode.new_valid = true;
  t5.upd_decode.new_pos = 2;
  t5.upd_decode.new_kind = ol::kBrJal;
  t5.upd_decode.new_target = kJalTarget;
  t5.upd_decode.new_taken = true;
  ol::BtbSlot& w6 = btb_write(script, 6, kStart, 0);
  w6.pos = 2;
  w6.kind = ol::kBrJal;
  w6.offset = 0x0099C;
  s1(script, 7, 1, kJalTarget, add(kJalTarget, 16), 0, 0);
  commit(script, 8, 0, 0, 0, false, false, false);
  commit(script, 8, 1, 0, 2, false, false, true);
  script[9].trace.retire_valid = true;
  script[9].trace.retire_id = 0;
  final_pred(script, 10, 1, kJalTarget);
  return script;
}

// Program images of the learned-jump scenario. A 32-bit nop either sits at the last parcel of
// the block at kStart, so the block after it starts with the nop's second half, or starts the
// block after it.
Image straddle_image() { return Image{{add(kStart, 15), 0x0013}, {add(kStart, 16), 0x0000}}; }

Image nop_image() { return Image{{add(kStart, 16), 0x0013}, {add(kStart, 17), 0x0000}}; }

// A 16-bit jump is learned at the start of the block after kStart. Predecode then finds there
// either only the carried half of the nop, and removes the block whole by rule 5, or a whole
// 32-bit instruction that crosses the length and holds the slot, and keeps it by rule 3.
Script learned_jump_scenario(bool carried) {
  Script script;
  const uint64_t half = add(kStart, 16);

  // The back end finds a 16-bit jump at the first parcel of a block at half
  s1(script, 0, 0, half, add(half, 16), 0, 0);
  final_pred(script, 3, 0, half);
  ol::Redirect& r4 = redirect(script, 4, 0, 0, true, ol::kBrJal, kStart);
  r4.ctx = ol::Context{3, 0};
  ol::Flush& f4 = flush(script, 4, ol::kSrcBackend, 0, 1, kStart);
  f4.path_push = true;
  f4.path_bits = 2;
  commit(script, 4, 0, 0, 0, true, true, false);
  script[5].trace.retire_valid = true;
  script[5].trace.retire_id = 0;
  ol::Update& u5 = update(script, 5, half);
  u5.new_valid = true;
  u5.new_pos = 0;
  u5.new_kind = ol::kBrJal;
  u5.new_rvc = true;
  u5.new_target = kStart;
  u5.new_taken = true;
  ol::BtbSlot& w6 = btb_write(script, 6, half, 0);
  w6.kind = ol::kBrJal;
  w6.rvc = true;
  w6.offset = 0x0091A;

  // The block at kStart straddles into half, whose BTB hit overrides in S3
  s1(script, 6, 1, kStart, half, 0, 2);
  s1(script, 7, 2, half, add(half, 16), 0, 2);
  s1(script, 8, 3, add(half, 16), add(half, 32), 0, 2);
  final_pred(script, 9, 1, kStart);
  ol::Flush& f9 = flush(script, 9, ol::kSrcS3, 2, 1, kStart);
  f9.path_push = true;
  f9.path_bits = 2;
  s1(script, 10, 3, kStart, half, 0, 0xA);
  ol::Pred& p10 = final_pred(script, 10, 2, half);
  p10.len = 1;
  p10.slot[0] = ol::SlotInfo{true, 0, ol::kBrJal, true, kStart};
  p10.taken = true;
  p10.next = kStart;
  p10.path_push = true;
  p10.path_bits = 2;

  // Rule 5 removes the block whole and restarts one parcel on, rule 3 keeps the instruction
  if (carried) {
    ol::Flush& f11 = flush(script, 11, ol::kSrcDecode, 2, 0, add(half, 1));
    f11.whole = true;
    s1(script, 13, 2, add(half, 1), add(half, 17), 0, 2);
    final_pred(script, 16, 2, add(half, 1));
  } else {
    flush(script, 11, ol::kSrcDecode, 2, 2, add(half, 2));
    s1(script, 13, 3, add(half, 2), add(half, 18), 0, 2);
    final_pred(script, 16, 3, add(half, 2));
  }
  return script;
}

// A branch is learned, then a CSR write in the retire cycle either flushes or disables the BTB
Script csr_scenario(bool flush_command) {
  Script script;
  s1(script, 0, 0, kStart, add(kStart, 16), 0, 0);
  final_pred(script, 3, 0, kStart);
  redirect(script, 4, 0, 4, false, ol::kBrCond, kTarget);
  ol::Flush& f4 = flush(script, 4, ol::kSrcBackend, 0, 6, kTarget);
  f4.hist_cnt = 1;
  f4.hist_bits = 1;
  f4.path_push = true;
  f4.path_bits = 2;
  commit(script, 4, 0, 0, 0, false, false, false);
  commit(script, 4, 1, 0, 2, false, false, false);
  commit(script, 4, 2, 0, 4, false, true, false);
  script[5].trace.retire_valid = true;
  script[5].trace.retire_id = 0;
  ol::Update& u5 = update(script, 5, kStart);
  u5.new_valid = true;
  u5.new_pos = 4;
  u5.new_kind = ol::kBrCond;
  u5.new_target = kTarget;
  u5.new_taken = true;
  Inputs& in5 = script[5].in;
  in5.csr_fire = true;
  in5.csr.write = true;
  in5.csr.addr = flush_command ? 0x008 : 0x000;
  in5.csr.wdata = flush_command ? 0x2 : 0x3FD;

  // Both keep the history. The flush command drains in cycle 6, clears in cycle 7 and resumes
  // after the sweep.
  if (flush_command) {
    s1(script, 270, 1, kTarget, add(kTarget, 16), 1, 2);
    final_pred(script, 273, 1, kTarget);
  } else {
    s1(script, 6, 1, kTarget, add(kTarget, 16), 1, 2);
    final_pred(script, 9, 1, kTarget);
  }
  return script;
}

// Two block starts 16 GiB up with one BTB set and tag (245 and 0). They lie in neighbouring
// 2 MiB regions, so the jump learned at kAliasHome is a far slot. kAlias holds a 32-bit JAL to
// itself.
constexpr uint64_t kAliasHome = 0x1FFFFFF0A;
constexpr uint64_t kAlias = 0x2000002F4;

Image alias_image() { return Image{{kAlias, 0x006F}, {add(kAlias, 1), 0x0000}}; }

// A 16-bit jump to kAlias is learned at kAliasHome. At kAlias, predecode first adds
// the 32-bit JAL by rule 1, and before that update is written the aliased entry predicts it as a
// 16-bit slot of the same kind and target, which only rule 3 catches.
Script alias_scenario() {
  Script script;
  const ol::SlotInfo narrow{true, 0, ol::kBrJal, true, kAlias};

  // The 16-bit jump at kAliasHome is learned
  s1(script, 0, 0, kAliasHome, add(kAliasHome, 16), 0, 0);
  final_pred(script, 3, 0, kAliasHome);
  redirect(script, 4, 0, 0, true, ol::kBrJal, kAlias).ctx = ol::Context{3, 0};
  ol::Flush& f4 = flush(script, 4, ol::kSrcBackend, 0, 1, kAlias);
  f4.path_push = true;
  f4.path_bits = 2;
  commit(script, 4, 0, 0, 0, true, true, false);
  script[5].trace.retire_valid = true;
  script[5].trace.retire_id = 0;
  ol::Update& u5 = update(script, 5, kAliasHome);
  u5.new_valid = true;
  u5.new_kind = ol::kBrJal;
  u5.new_rvc = true;
  u5.new_target = kAlias;
  u5.new_taken = true;
  // The write lands after the S1 read of the first block at kAlias, which therefore misses
  ol::BtbSlot& w7 = btb_write(script, 7, kAliasHome, 0);
  w7.kind = ol::kBrJal;
  w7.rvc = true;
  w7.offset = uint32_t(kAlias & 0xFFFFF);
  w7.far_target = true;

  // The first block at kAlias misses and rule 1 adds the JAL
  s1(script, 6, 1, kAlias, add(kAlias, 16), 0, 2);
  final_pred(script, 9, 1, kAlias);
  ol::Flush& f10 = flush(script, 10, ol::kSrcDecode, 1, 2, kAlias);
  f10.path_push = true;
  Trace& t10 = script[10].trace;
  t10.upd_decode_valid = true;
  t10.upd_decode.src = ol::kUpdDecode;
  t10.upd_decode.start = kAlias;
  t10.upd_decode.new_valid = true;
  t10.upd_decode.new_kind = ol::kBrJal;
  t10.upd_decode.new_target = kAlias;
  t10.upd_decode.new_taken = true;
  commit(script, 11, 0, 1, 0, false, true, true);
  script[12].trace.retire_valid = true;
  script[12].trace.retire_id = 1;

  // The next block hits the entry of kAliasHome in S3 and overrides with the 16-bit slot
  s1(script, 12, 2, kAlias, add(kAlias, 16), 0, 0x8);
  s1(script, 13, 3, add(kAlias, 16), add(kAlias, 32), 0, 0x8);
  ol::Flush& f14 = flush(script, 14, ol::kSrcS3, 2, 1, kAlias);
  f14.path_push = true;
  s1(script, 15, 3, kAlias, kAlias, 0, 0x20, true);
  ol::Pred& p15 = final_pred(script, 15, 2, kAlias);
  p15.len = 1;
  p15.slot[0] = narrow;
  p15.taken = true;
  p15.next = kAlias;
  p15.path_push = true;

  // Rule 3 keeps the JAL not taken, and the back end then takes it
  flush(script, 16, ol::kSrcDecode, 2, 2, add(kAlias, 2));
  ol::Flush& f17 = flush(script, 17, ol::kSrcBackend, 2, 2, kAlias);
  f17.path_push = true;
  redirect(script, 17, 2, 0, false, ol::kBrJal, kAlias).ctx = ol::Context{3, 0};
  commit(script, 17, 0, 2, 0, false, true, true);
  script[18].trace.retire_valid = true;
  script[18].trace.retire_id = 2;
  return script;
}

// Block starts of the far-slot scenario. SX and TJ share their upper bits, and every far start
// has upper bits of its own.
constexpr uint64_t kFarHome = 0x00100000;
constexpr uint64_t kFarJump = 0x00100040;
constexpr int kFarBlocks = 16;

uint64_t far_start(int index) { return (uint64_t(0x10 + index) << 20) | uint64_t(8 * index + 4); }

// Redirect of a taken 32-bit branch at offset 0 and the flush it gives
ol::Flush& taken_at_zero(Script& script, uint64_t cycle, uint8_t id, uint8_t kind,
                         uint64_t target, ol::Context ctx) {
  ol::Redirect& value = redirect(script, cycle, id, 0, false, kind, target);
  value.ctx = ctx;
  ol::Flush& result = flush(script, cycle, ol::kSrcBackend, id, 2, target);
  result.path_push = true;
  if (kind == ol::kBrCond) {
    result.hist_cnt = 1;
    result.hist_bits = 1;
  }
  commit(script, cycle, 0, id, 0, false, true, false);
  return result;
}

// The block at kFarHome learns a far conditional at offset 0 (region entry 0) and a near JAL at
// offset 4. Sixteen far jumps under another context then take every region entry in turn, so
// entry 0 ends up holding that context. Back at kFarHome the far slot is dropped and the JAL
// predicts from slot 0.
Script far_slot_scenario() {
  Script script;
  const ol::Context machine{3, 0};
  const ol::Context user{0, 1};

  // First visit learns the JAL
  s1(script, 0, 0, kFarHome, add(kFarHome, 16), 0, 0);
  final_pred(script, 3, 0, kFarHome);
  redirect(script, 4, 0, 4, false, ol::kBrJal, kFarJump).ctx = machine;
  ol::Flush& f4 = flush(script, 4, ol::kSrcBackend, 0, 6, kFarJump);
  f4.path_push = true;
  commit(script, 4, 0, 0, 0, false, false, false);
  commit(script, 4, 1, 0, 2, false, false, false);
  commit(script, 4, 2, 0, 4, false, true, false);
  script[5].trace.retire_valid = true;
  script[5].trace.retire_id = 0;
  ol::Update& u5 = update(script, 5, kFarHome);
  u5.new_valid = true;
  u5.new_pos = 4;
  u5.new_kind = ol::kBrJal;
  u5.new_target = kFarJump;
  u5.new_taken = true;
  ol::BtbSlot& w6 = btb_write(script, 6, kFarHome, 0);
  w6.pos = 4;
  w6.kind = ol::kBrJal;
  w6.offset = uint32_t(kFarJump & 0xFFFFF);

  // The jump target leads back
  s1(script, 6, 1, kFarJump, add(kFarJump, 16), 0, 0);
  final_pred(script, 9, 1, kFarJump);
  taken_at_zero(script, 10, 1, ol::kBrJal, kFarHome, machine);
  script[11].trace.retire_valid = true;
  script[11].trace.retire_id = 1;
  ol::Update& u11 = update(script, 11, kFarJump);
  u11.new_valid = true;
  u11.new_kind = ol::kBrJal;
  u11.new_target = kFarHome;
  u11.new_taken = true;
  ol::BtbSlot& w12 = btb_write(script, 12, kFarJump, 0);
  w12.kind = ol::kBrJal;
  w12.offset = uint32_t(kFarHome & 0xFFFFF);

  // Second visit predicts the JAL in S3, then learns the far conditional
  const ol::SlotInfo jal{true, 4, ol::kBrJal, false, kFarJump};
  s1(script, 12, 2, kFarHome, add(kFarHome, 16), 0, 0);
  s1(script, 13, 3, add(kFarHome, 16), add(kFarHome, 32), 0, 0);
  ol::Flush& f14 = flush(script, 14, ol::kSrcS3, 2, 6, kFarJump);
  f14.path_push = true;
  s1(script, 15, 3, kFarJump, add(kFarJump, 16), 0, 0);
  ol::Pred& p15 = final_pred(script, 15, 2, kFarHome);
  p15.len = 6;
  p15.slot[0] = jal;
  p15.taken = true;
  p15.next = kFarJump;
  p15.path_push = true;
  taken_at_zero(script, 16, 2, ol::kBrCond, far_start(1), user);
  script[17].trace.retire_valid = true;
  script[17].trace.retire_id = 2;
  ol::Update& u17 = update(script, 17, kFarHome);
  u17.slot[0] = jal;
  u17.new_valid = true;
  u17.new_kind = ol::kBrCond;
  u17.new_target = far_start(1);
  u17.new_taken = true;
  u17.meta.btb_hit = true;
  ol::BtbSlot& w18 = btb_write(script, 18, kFarHome, 0);
  ol::BtbEntry& e18 = script[18].trace.btb_wr_entry;
  w18.kind = ol::kBrCond;
  w18.offset = uint32_t(far_start(1) & 0xFFFFF);
  w18.far_target = true;
  e18.slot[1] = ol::BtbSlot{true, 4, ol::kBrJal, false, uint32_t(kFarJump & 0xFFFFF), false, 0};

  // Sixteen far jumps under the user context take region entries 1 to 15, then 0
  for (int index = 1; index <= kFarBlocks; index++) {
    uint64_t cycle = 18 + 6 * uint64_t(index - 1);
    uint8_t id = uint8_t(2 + index);
    uint64_t start = far_start(index);
    bool home = index == kFarBlocks;
    uint64_t target = home ? kFarHome : far_start(index + 1);
    s1(script, cycle, id, start, add(start, 16), 1, 0);
    final_pred(script, cycle + 3, id, start);
    taken_at_zero(script, cycle + 4, id, ol::kBrJal, target, home ? machine : user);
    script[cycle + 5].trace.retire_valid = true;
    script[cycle + 5].trace.retire_id = id;
    ol::Update& learned = update(script, cycle + 5, start);
    learned.ctx = 1;
    learned.new_valid = true;
    learned.new_kind = ol::kBrJal;
    learned.new_target = target;
    learned.new_taken = true;
    ol::BtbSlot& written = btb_write(script, cycle + 6, start, 0);
    script[cycle + 6].trace.btb_wr_entry.ctx = 1;
    written.kind = ol::kBrJal;
    written.offset = uint32_t(target & 0xFFFFF);
    written.far_target = true;
    written.region = uint8_t(index % ol::kRegionEntries);
  }

  // Back home, slot 1 moves down and its JAL overrides the S1 prediction
  s1(script, 114, 19, kFarHome, add(kFarHome, 16), 1, 0);
  s1(script, 115, 20, add(kFarHome, 16), add(kFarHome, 32), 1, 0);
  ol::Flush& f116 = flush(script, 116, ol::kSrcS3, 19, 6, kFarJump);
  f116.path_push = true;
  s1(script, 117, 20, kFarJump, add(kFarJump, 16), 1, 0);
  ol::Pred& p117 = final_pred(script, 117, 19, kFarHome);
  p117.len = 6;
  p117.slot[0] = jal;
  p117.taken = true;
  p117.next = kFarJump;
  p117.path_push = true;
  return script;
}

// Blocks of the return-stack scenario, with a return at the start of kRasReturn
constexpr uint64_t kRasFirst = 0x00200000;
constexpr uint64_t kRasCall = 0x00200100;
constexpr uint64_t kRasReturn = 0x00200200;

Image ras_image() { return Image{{kRasReturn, 0x8082}}; }

// Two calls are committed, then a return-stack flush command is written while the block with the
// return is in S1. The flush command's d is cycle 16, so the stack clears at the end of cycle 17.
// Predecode redirects the unpredicted return either in cycle 17, whose restore and pop come
// before the clear, or in cycle 18, which restores the block's own pointer over zero values.
Script ras_flush_scenario(bool after_clear) {
  Script script;
  const ol::Context machine{3, 0};
  s1(script, 0, 0, kRasFirst, add(kRasFirst, 16), 0, 0);
  final_pred(script, 3, 0, kRasFirst);
  ol::Flush& f4 = taken_at_zero(script, 4, 0, ol::kBrCall, kRasCall, machine);
  f4.ras_op = ol::kRasPush;
  f4.ras_push = add(kRasFirst, 2);
  script[5].trace.retire_valid = true;
  script[5].trace.retire_id = 0;
  ol::Update& u5 = update(script, 5, kRasFirst);
  u5.new_valid = true;
  u5.new_kind = ol::kBrCall;
  u5.new_target = kRasCall;
  u5.new_taken = true;

  s1(script, 6, 1, kRasCall, add(kRasCall, 16), 0, 0);
  final_pred(script, 9, 1, kRasCall);
  script[9].trace.final_ras_ptr = 1;
  script[9].trace.final_ras_top = add(kRasFirst, 2);
  ol::Flush& f10 = taken_at_zero(script, 10, 1, ol::kBrCall, kRasReturn, machine);
  f10.ras_op = ol::kRasPush;
  f10.ras_push = add(kRasCall, 2);
  script[11].trace.retire_valid = true;
  script[11].trace.retire_id = 1;
  ol::Update& u11 = update(script, 11, kRasCall);
  u11.new_valid = true;
  u11.new_kind = ol::kBrCall;
  u11.new_target = kRasReturn;
  u11.new_taken = true;

  // Flush command for the return stack while the return's block is in S1
  s1(script, 12, 2, kRasReturn, add(kRasReturn, 16), 0, 0);
  Inputs& in12 = script[12].in;
  in12.csr_fire = true;
  in12.csr.write = true;
  in12.csr.addr = 0x008;
  in12.csr.wdata = 0x40;
  final_pred(script, 15, 2, kRasReturn);
  script[15].trace.final_ras_ptr = 2;
  script[15].trace.final_ras_top = add(kRasCall, 2);

  // Decode redirect of the return, with the value it pops
  uint64_t cycle = after_clear ? 18 : 17;
  // Both find the stack cleared, the one in the clear cycle before its own restore
  uint64_t popped = 0;
  ol::Flush& decode = flush(script, cycle, ol::kSrcDecode, 2, 1, popped);
  decode.next_from_ras = true;
  decode.path_push = true;
  decode.ras_op = ol::kRasPop;
  Trace& trace = script[cycle].trace;
  trace.upd_decode_valid = true;
  trace.upd_decode.src = ol::kUpdDecode;
  trace.upd_decode.start = kRasReturn;
  trace.upd_decode.new_valid = true;
  trace.upd_decode.new_kind = ol::kBrRet;
  trace.upd_decode.new_rvc = true;
  trace.upd_decode.new_target = popped;
  trace.upd_decode.new_taken = true;

  // The next block sees the pointer cleared, or restored after the clear
  s1(script, cycle + 2, 3, popped, add(popped, 16), 0, 0);
  final_pred(script, cycle + 5, 3, popped);
  script[cycle + 5].trace.final_ras_ptr = after_clear ? 1 : 0;
  return script;
}

// Tagged-table metadata of a block read with fewer than eight history bits, so that every fold
// is the history itself (bit 0 newest). Every entry reads as swept: tag 0, ctr 3, u 0.
ol::Meta tage_read_meta(uint64_t start, uint32_t history) {
  static const int kTagBits[ol::kTageTables] = {9, 9, 10, 10, 11, 12};
  ol::Meta meta;
  meta.bim_hyst = 3;
  meta.tage_read = true;
  for (int t = 0; t < ol::kTageTables; t++) {
    uint32_t row = uint32_t((start & 0x1FF) ^ ((start >> 9) & 0x1FF)) ^ history;
    uint32_t tag = uint32_t((start & 0xFFF) ^ ((start >> 12) & 0xFFF)) ^ history ^ (history << 1);
    meta.tage.row[t] = uint16_t(row & 0x1FF);
    meta.tage.tag[t] = uint16_t(tag & ((1u << kTagBits[t]) - 1));
    for (int s = 0; s < 2; s++) meta.tage.ctr[s][t] = 3;
  }
  return meta;
}

// Corrector row of kStart, and the tagged-table row and tag of table 0 after one taken bit
constexpr uint8_t kScRow = 0x13;
constexpr uint16_t kTageRow = 0x11F;
constexpr uint16_t kTageTag = 0x119;

// A conditional branch at kStart is learned, then mispredicted by the bimodal with one history
// bit. Its update allocates in tagged table 0, trains the corrector and allocates a loop entry.
Script predictor_scenario() {
  Script script;
  const uint64_t p16 = add(kStart, 16);
  const uint64_t p32 = add(kStart, 32);
  const ol::SlotInfo branch{true, 4, ol::kBrCond, false, kTarget};

  // Block 0 learns the branch from a back-end redirect
  s1(script, 0, 0, kStart, p16, 0, 0);
  final_pred(script, 3, 0, kStart);
  const ol::Meta meta0 = tage_read_meta(kStart, 0);
  script[3].trace.final_meta = meta0;
  redirect(script, 4, 0, 4, false, ol::kBrCond, kTarget);
  ol::Flush& f4 = flush(script, 4, ol::kSrcBackend, 0, 6, kTarget);
  f4.hist_cnt = 1;
  f4.hist_bits = 1;
  f4.path_push = true;
  f4.path_bits = 2;
  commit(script, 4, 0, 0, 0, false, false, false);
  commit(script, 4, 1, 0, 2, false, false, false);
  commit(script, 4, 2, 0, 4, false, true, false);
  script[5].trace.retire_valid = true;
  script[5].trace.retire_id = 0;
  ol::Update& u5 = update(script, 5, kStart);
  u5.new_valid = true;
  u5.new_pos = 4;
  u5.new_kind = ol::kBrCond;
  u5.new_target = kTarget;
  u5.new_taken = true;
  u5.meta = meta0;
  ol::BtbSlot& w6 = btb_write(script, 6, kStart, 0);
  w6.pos = 4;
  w6.kind = ol::kBrCond;
  w6.offset = 0x00A1A;

  // Block 1 at kTarget ends at an indirect jump back to kStart
  s1(script, 6, 1, kTarget, add(kTarget, 16), 1, 2);
  final_pred(script, 9, 1, kTarget);
  const ol::Meta meta1 = tage_read_meta(kTarget, 1);
  script[9].trace.final_meta = meta1;
  redirect(script, 10, 1, 0, true, ol::kBrIjmp, kStart);
  ol::Flush& f10 = flush(script, 10, ol::kSrcBackend, 1, 1, kStart);
  f10.path_push = true;
  f10.path_bits = 2;
  commit(script, 11, 0, 1, 0, true, true, false);
  script[12].trace.retire_valid = true;
  script[12].trace.retire_id = 1;
  ol::Update& u12 = update(script, 12, kTarget);
  u12.new_valid = true;
  u12.new_kind = ol::kBrIjmp;
  u12.new_rvc = true;
  u12.new_target = kStart;
  u12.new_taken = true;
  u12.ind_valid = true;
  u12.ind_target = kStart;
  u12.meta = meta1;

  // Block 2 hits the BTB, no tagged table hits and the weak bimodal predicts not taken, so the
  // corrector is read but its zero counter cannot reach the threshold
  s1(script, 12, 2, kStart, p16, 1, 0xA);
  s1(script, 13, 3, p16, p32, 1, 0xA);
  ol::Flush& f14 = flush(script, 14, ol::kSrcS3, 2, 16, p16);
  f14.hist_cnt = 1;
  s1(script, 15, 3, p16, p32, 2, 0xA);
  ol::Pred& p15 = final_pred(script, 15, 2, kStart);
  p15.slot[0] = branch;
  p15.hist_cnt = 1;
  ol::Meta meta2 = tage_read_meta(kStart, 1);
  meta2.btb_hit = true;
  meta2.sc.read = true;
  meta2.sc.row = kScRow;
  meta2.sc.used = 1;
  meta2.sc.sc_dir = 1;
  script[15].trace.final_meta = meta2;

  // The branch is taken
  redirect(script, 16, 2, 4, false, ol::kBrCond, kTarget);
  ol::Flush& f16 = flush(script, 16, ol::kSrcBackend, 2, 6, kTarget);
  f16.hist_cnt = 1;
  f16.hist_bits = 1;
  f16.path_push = true;
  f16.path_bits = 2;
  commit(script, 16, 0, 2, 0, false, false, false);
  commit(script, 16, 1, 2, 2, false, false, false);
  commit(script, 16, 2, 2, 4, false, true, false);
  script[17].trace.retire_valid = true;
  script[17].trace.retire_id = 2;
  ol::Update& u17 = update(script, 17, kStart);
  u17.slot[0] = branch;
  u17.cond_valid = 1;
  u17.cond_taken = 1;
  u17.meta = meta2;

  // Training writes: bimodal counter 1 to 2, a new entry in table 0, corrector field 0 to +1
  Trace& t18 = script[18].trace;
  t18.bim_wr_valid = true;
  t18.bim_wr_row = 0x91;
  t18.bim_wr_pred = 0x100000;
  t18.bim_wr_hyst = 0xDF;
  t18.tage_wr_valid[0] = true;
  t18.tage_wr_row[0] = kTageRow;
  t18.tage_wr_data[0].entry[0] = ol::TageEntry{kTageTag, 4, 0};
  t18.tage_wr_data[0].entry[1] = ol::TageEntry{0, 3, 0};
  Trace& t19 = script[19].trace;
  t19.sc_wr_valid = true;
  t19.sc_wr_row = kScRow;
  t19.sc_wr_data = 0x01;
  return script;
}

// Targets of the indirect jump at kStart + 2, with a JAL back to kStart at offset 1 of kTarget and
// at offset 0 of kOtherTarget. Every taken branch but the JAL at kTarget + 1 pushes path bits 0.
constexpr uint64_t kOtherTarget = 0x40000B1C;
constexpr uint8_t kIttRow = 0x10;
constexpr uint16_t kIttTag = 0x118;

// Final prediction of a block at kStart that ends at its indirect jump, taken to target
void jump_block(Script& script, uint64_t cycle, uint8_t id, uint64_t target) {
  ol::Pred& pred = final_pred(script, cycle, id, kStart);
  pred.len = 3;
  pred.slot[0] = ol::SlotInfo{true, 2, ol::kBrIjmp, true, kTarget};
  pred.taken = true;
  pred.next = target;
  pred.path_push = true;
}

// Commit the three 16-bit instructions of a block at kStart
void commit_jump_block(Script& script, uint64_t cycle, uint8_t id) {
  commit(script, cycle, 0, id, 0, true, false, false);
  commit(script, cycle, 1, id, 1, true, false, false);
  commit(script, cycle, 2, id, 2, true, true, false);
}

// Dropped update of a JAL back to kStart learned at a target block
void dropped_jal_update(Script& script, uint64_t cycle, uint64_t start, uint8_t pos) {
  ol::Update& update_value = update(script, cycle, start);
  update_value.new_valid = true;
  update_value.new_pos = pos;
  update_value.new_kind = ol::kBrJal;
  update_value.new_rvc = true;
  update_value.new_target = kStart;
  update_value.new_taken = true;
  script[cycle].trace.upd_commit_drop = true;
}

// The indirect jump at kStart goes to kTarget, then to kOtherTarget with path history 3, where
// the indirect table learns it. With path history 0x30 it goes to kTarget and misses the table.
// Back at path history 3 the table hits, and S4 overrides the BTB target.
Script indirect_scenario() {
  Script script;

  // The jump is learned with kTarget
  s1(script, 0, 0, kStart, add(kStart, 16), 0, 0);
  final_pred(script, 3, 0, kStart);
  redirect(script, 4, 0, 2, true, ol::kBrIjmp, kTarget);
  flush(script, 4, ol::kSrcBackend, 0, 3, kTarget).path_push = true;
  commit_jump_block(script, 4, 0);
  script[5].trace.retire_valid = true;
  script[5].trace.retire_id = 0;
  ol::Update& u5 = update(script, 5, kStart);
  u5.new_valid = true;
  u5.new_pos = 2;
  u5.new_kind = ol::kBrIjmp;
  u5.new_rvc = true;
  u5.new_target = kTarget;
  u5.new_taken = true;
  ol::BtbSlot& w6 = btb_write(script, 6, kStart, 0);
  w6.pos = 2;
  w6.kind = ol::kBrIjmp;
  w6.rvc = true;
  w6.offset = 0x00A1A;

  // kTarget jumps back
  s1(script, 6, 1, kTarget, add(kTarget, 16), 0, 0);
  final_pred(script, 9, 1, kTarget);
  redirect(script, 10, 1, 1, true, ol::kBrJal, kStart);
  ol::Flush& f10 = flush(script, 10, ol::kSrcBackend, 1, 2, kStart);
  f10.path_push = true;
  f10.path_bits = 3;
  commit(script, 10, 0, 1, 0, true, false, false);
  commit(script, 10, 1, 1, 1, true, true, false);
  script[11].trace.retire_valid = true;
  script[11].trace.retire_id = 1;
  dropped_jal_update(script, 11, kTarget, 1);

  // The BTB predicts kTarget, the jump goes to kOtherTarget
  s1(script, 12, 2, kStart, add(kStart, 16), 0, 3);
  s1(script, 13, 3, add(kStart, 16), add(kStart, 32), 0, 3);
  flush(script, 14, ol::kSrcS3, 2, 3, kTarget).path_push = true;
  s1(script, 15, 3, kTarget, add(kTarget, 16), 0, 0xC);
  jump_block(script, 15, 2, kTarget);
  redirect(script, 16, 2, 2, true, ol::kBrIjmp, kOtherTarget);
  flush(script, 16, ol::kSrcBackend, 2, 3, kOtherTarget).path_push = true;
  commit_jump_block(script, 16, 2);
  script[17].trace.retire_valid = true;
  script[17].trace.retire_id = 2;
  ol::Update& u17 = update(script, 17, kStart);
  u17.slot[0] = ol::SlotInfo{true, 2, ol::kBrIjmp, true, kTarget};
  u17.new_valid = true;
  u17.new_pos = 2;
  u17.new_kind = ol::kBrIjmp;
  u17.new_rvc = true;
  u17.new_target = kOtherTarget;
  u17.new_taken = true;
  u17.meta.btb_hit = true;

  // Table 0 takes the target, because no table hit and the BTB target was wrong
  Trace& t18 = script[18].trace;
  t18.itt_wr_valid[0] = true;
  t18.itt_wr_row[0] = kIttRow;
  t18.itt_wr_data[0] = ol::IttEntry{true, kIttTag, 0, 0xB1C, 0, false};

  // kOtherTarget jumps back
  s1(script, 18, 3, kOtherTarget, add(kOtherTarget, 16), 0, 0xC);
  final_pred(script, 21, 3, kOtherTarget);
  redirect(script, 22, 3, 0, true, ol::kBrJal, kStart);
  flush(script, 22, ol::kSrcBackend, 3, 1, kStart).path_push = true;
  commit(script, 22, 0, 3, 0, true, true, false);
  script[23].trace.retire_valid = true;
  script[23].trace.retire_id = 3;
  dropped_jal_update(script, 23, kOtherTarget, 0);

  // Path history 0x30 reads another row, so the micro-BTB and BTB target stands
  s1(script, 24, 4, kStart, kTarget, 0, 0x30, true);
  s1(script, 25, 5, kTarget, add(kTarget, 16), 0, 0xC0);
  jump_block(script, 27, 4, kTarget);
  final_pred(script, 28, 5, kTarget);
  Inputs& in28 = script[28].in;
  in28.resolve_fire[0] = true;
  in28.resolve[0] = ol::Resolve{4, 2, true, ol::kBrIjmp, true, kTarget};
  redirect(script, 29, 5, 1, true, ol::kBrJal, kStart);
  ol::Flush& f29 = flush(script, 29, ol::kSrcBackend, 5, 2, kStart);
  f29.path_push = true;
  f29.path_bits = 3;
  commit_jump_block(script, 29, 4);
  commit(script, 30, 0, 5, 0, true, false, false);
  commit(script, 30, 1, 5, 1, true, true, false);
  script[30].trace.retire_valid = true;
  script[30].trace.retire_id = 4;
  ol::Update& u30 = update(script, 30, kStart);
  u30.slot[0] = ol::SlotInfo{true, 2, ol::kBrIjmp, true, kTarget};
  u30.meta.ubtb_hit = true;
  u30.meta.btb_hit = true;

  // The filtered micro-BTB hit holds no conditional slot, so the bimodal was not read
  u30.meta.bim_hyst = 0;
  script[31].trace.retire_valid = true;
  script[31].trace.retire_id = 5;
  dropped_jal_update(script, 31, kTarget, 1);

  // Path history 3 again: the table hits and S4 overrides with kOtherTarget
  s1(script, 31, 6, kStart, kTarget, 0, 0x303, true);
  s1(script, 32, 7, kTarget, add(kTarget, 16), 0, 0xC0C);
  s1(script, 33, 8, add(kTarget, 16), add(kTarget, 32), 0, 0xC0C);
  flush(script, 34, ol::kSrcS4, 6, 3, kOtherTarget).path_push = true;
  jump_block(script, 34, 6, kOtherTarget);
  s1(script, 35, 7, kOtherTarget, add(kOtherTarget, 16), 0, 0xC0C);
  return script;
}

// The S4 target from the indirect table resolves correct, so the update needs no BTB write even
// though the BTB slot still holds kTarget
Script indirect_hit_scenario() {
  Script script = indirect_scenario();
  Inputs& in36 = script[36].in;
  in36.resolve_fire[0] = true;
  in36.resolve[0] = ol::Resolve{6, 2, true, ol::kBrIjmp, true, kOtherTarget};
  commit_jump_block(script, 37, 6);
  final_pred(script, 38, 7, kOtherTarget);
  script[38].trace.retire_valid = true;
  script[38].trace.retire_id = 6;
  ol::Update& u38 = update(script, 38, kStart);
  u38.slot[0] = ol::SlotInfo{true, 2, ol::kBrIjmp, true, kTarget};
  u38.meta.ubtb_hit = true;
  u38.meta.btb_hit = true;
  u38.meta.bim_hyst = 0;
  u38.ind_valid = true;
  u38.ind_pos = 2;
  u38.ind_target = kOtherTarget;

  // Table 0 gains confidence and sets its useful bit
  Trace& t39 = script[39].trace;
  t39.itt_wr_valid[0] = true;
  t39.itt_wr_row[0] = kIttRow;
  t39.itt_wr_data[0] = ol::IttEntry{true, kIttTag, 0, 0xB1C, 1, true};
  return script;
}

int check_case(const char* name, bool passed) {
  std::printf("selftest: %-40s %s\n", name, passed ? "pass" : "FAIL");
  return passed ? 0 : 1;
}

bool same_entry(const ol::TageEntry& entry, uint16_t tag, uint8_t ctr, uint8_t u) {
  return entry.tag == tag && entry.ctr == ctr && entry.u == u;
}

// Tagged tables: allocation, the alternate of a new entry, training and aging
int tage_cases() {
  int failures = 0;
  const ol::TageLine swept{{ol::TageEntry{0, 3, 0}, ol::TageEntry{0, 3, 0}}};

  // No table hits, the bimodal says taken and the branch is not taken. Table 0 is busy.
  ol::Update miss;
  miss.start = kStart;
  miss.cond_valid = 1;
  miss.meta.tage_read = true;
  miss.meta.bim_pred = 1;
  miss.meta.bim_hyst = 1;
  for (int t = 0; t < ol::kTageTables; t++) {
    miss.meta.tage.row[t] = 7;
    miss.meta.tage.tag[t] = uint16_t(0x100 + t);
  }
  miss.meta.tage.u[0][0] = 1;
  ol::TageLine table1 = ol::tage_train(1, miss, swept);
  failures += check_case("allocation skips a busy table",
                         same_entry(table1.entry[0], 0x101, 3, 0) &&
                             same_entry(table1.entry[1], 0, 3, 0) &&
                             ol::same_line(ol::tage_train(0, miss, swept), swept) &&
                             ol::same_line(ol::tage_train(2, miss, swept), swept));

  // The new entry hits with ctr 3 and u 0, so the bimodal alternate gives the direction
  ol::Update fresh;
  fresh.start = kStart;
  fresh.cond_valid = 1;
  fresh.cond_taken = 1;
  fresh.meta.tage_read = true;
  fresh.meta.bim_pred = 1;
  fresh.meta.bim_hyst = 1;
  fresh.meta.tage.tag[1] = 0x101;
  fresh.meta.tage.hit[0][1] = true;
  fresh.meta.tage.ctr[0][1] = 3;
  ol::TagePick pick = ol::tage_pick(fresh.meta.tage, 0, true, true);
  failures += check_case("new entry defers to the alternate",
                         pick.provider == 2 && pick.alt == 0 && pick.use_alt && !pick.prov_dir &&
                             pick.alt_dir && pick.dir && pick.low_conf);

  // A taken outcome counts the provider up and leaves its u at 0, with no allocation
  ol::TageLine trained = ol::tage_train(1, fresh, table1);
  failures += check_case("provider trained towards the outcome",
                         same_entry(trained.entry[0], 0x101, 4, 0) &&
                             ol::same_line(ol::tage_train(2, fresh, swept), swept) &&
                             ol::tage_aging_steps(fresh) == 0);

  // Two hits: table 3 is new, so table 0 is the alternate and both train
  ol::Update both;
  both.start = kStart;
  both.cond_valid = 1;
  both.meta.tage_read = true;
  both.meta.tage.tag[0] = 0x55;
  both.meta.tage.tag[3] = 0x66;
  both.meta.tage.hit[0][0] = true;
  both.meta.tage.ctr[0][0] = 1;
  both.meta.tage.hit[0][3] = true;
  both.meta.tage.ctr[0][3] = 4;
  pick = ol::tage_pick(both.meta.tage, 0, true, false);
  ol::TageLine table0{{ol::TageEntry{0x55, 1, 2}, ol::TageEntry{0, 3, 0}}};
  ol::TageLine table3{{ol::TageEntry{0x66, 4, 0}, ol::TageEntry{0, 3, 0}}};
  failures += check_case("lower hitting table as the alternate",
                         pick.provider == 4 && pick.alt == 1 && pick.use_alt && !pick.dir &&
                             same_entry(ol::tage_train(0, both, table0).entry[0], 0x55, 0, 2) &&
                             same_entry(ol::tage_train(3, both, table3).entry[0], 0x66, 3, 0));

  // A provider whose tag changed since the read is left alone
  ol::TageLine replaced{{ol::TageEntry{0x67, 4, 1}, ol::TageEntry{0, 3, 0}}};
  failures += check_case("provider replaced since the read kept",
                         ol::same_line(ol::tage_train(3, both, replaced), replaced));

  // Provider table 4 in slot 1 is wrong and table 5 is busy, so table 5 ages instead
  ol::Update full;
  full.start = kStart;
  full.cond_valid = 2;
  full.meta.tage_read = true;
  full.meta.tage.tag[4] = 0x77;
  full.meta.tage.hit[1][4] = true;
  full.meta.tage.ctr[1][4] = 6;
  full.meta.tage.u[1][4] = 1;
  full.meta.tage.u[1][5] = 2;
  ol::TageLine table5{{ol::TageEntry{0x123, 7, 3}, ol::TageEntry{0x456, 2, 2}}};
  ol::TageLine aged5 = ol::tage_train(5, full, table5);
  failures += check_case("failed allocation ages the tables above",
                         same_entry(aged5.entry[0], 0x123, 7, 3) &&
                             same_entry(aged5.entry[1], 0x456, 2, 1) &&
                             ol::tage_aging_steps(full) == 1);

  // An aging write halves both useful counters
  ol::TageLine aging = ol::tage_age(table5);
  failures += check_case("aging write shifts both u fields",
                         same_entry(aging.entry[0], 0x123, 7, 1) &&
                             same_entry(aging.entry[1], 0x456, 2, 1));
  return failures;
}

// Loop predictor: allocation, confidence after four equal trips, and the exit prediction
int loop_cases() {
  int failures = 0;
  ol::LoopTable table;
  ol::Update update;
  update.start = kStart;
  update.cond_valid = 1;
  update.meta.tage_dir = 1;
  table.train(update);
  const ol::LoopEntry& entry = table.entry[0];
  failures += check_case("exit mispredicted by TAGE allocates",
                         entry.valid && entry.tag == 0x091A && entry.slot == 0 && entry.dir &&
                             entry.trip == 0 && entry.iter == 0 && entry.conf == 0 &&
                             entry.age == 3);

  // The loop continues on taken and exits on not taken, three iterations per trip
  update.meta.loop.hit = true;
  update.meta.loop.idx = 0;
  update.meta.loop.slot = 0;
  bool confident_early = false;
  for (int trip = 0; trip < 4; trip++) {
    confident_early |= entry.conf == 3;
    for (int i = 0; i < 3; i++) {
      update.cond_taken = 1;
      table.train(update);
    }
    update.cond_taken = 0;
    table.train(update);
  }
  failures += check_case("four equal trips make the entry confident",
                         !confident_early && entry.trip == 3 && entry.conf == 3 &&
                             entry.iter == 0 && entry.age == 3);
  failures += check_case("confident entry predicts its exit",
                         ol::loop_direction(entry, 2) && !ol::loop_direction(entry, 3));

  // A different trip count drops the confidence
  for (int i = 0; i < 5; i++) {
    update.cond_taken = 1;
    table.train(update);
  }
  update.cond_taken = 0;
  table.train(update);
  failures += check_case("new trip count drops the confidence",
                         entry.trip == 5 && entry.conf == 0 && entry.iter == 0);

  // An exit with no iteration since the last one invalidates the entry
  update.cond_taken = 0;
  table.train(update);
  failures += check_case("exit after no iteration invalidates", !entry.valid);

  // A block of the next run still in flight retires against the invalid entry
  update.cond_taken = 1;
  table.train(update);
  failures += check_case("invalid entry of the same key and slot untrained",
                         !entry.valid && entry.iter == 0 && entry.tag == 0x091A);

  // A cold branch first mispredicted taken allocates with dir not taken, then taken kills it
  ol::LoopTable cold;
  ol::Update first;
  first.start = kStart;
  first.cond_valid = 1;
  first.cond_taken = 1;
  cold.train(first);
  const ol::LoopEntry& fresh = cold.entry[0];
  bool allocated = fresh.valid && !fresh.dir && fresh.iter == 0 && fresh.trip == 0;
  first.meta.loop.hit = true;
  first.meta.loop.idx = 0;
  first.meta.loop.slot = 0;
  cold.train(first);
  failures += check_case("cold taken branch gains no confidence", allocated && !fresh.valid);

  // The search takes the lowest slot before the lowest entry
  ol::LoopTable both;
  const uint16_t key = ol::loop_tag_of(kStart);
  both.entry[2] = ol::LoopEntry{true, key, 1, true, 3, 0, 3, 3};
  both.entry[5] = ol::LoopEntry{true, key, 0, true, 3, 0, 3, 3};
  failures += check_case("search prefers slot 0 over a lower entry", both.search(key) == 5);
  both.entry[5].valid = false;
  failures += check_case("search falls back to slot 1", both.search(key) == 2);
  return failures;
}

// Corrector: reversal against the threshold and field training
int corrector_cases() {
  int failures = 0;
  failures += check_case("sum at the threshold reverses",
                         ol::sc_reverses(8, false, 16) && ol::sc_reverses(-9, true, 16));
  failures += check_case("sum below the threshold or agreeing keeps",
                         !ol::sc_reverses(7, false, 16) && !ol::sc_reverses(8, true, 16) &&
                             !ol::sc_reverses(-8, true, 16));
  ol::Update update;
  update.cond_valid = 3;
  update.cond_taken = 1;
  update.meta.tage_dir = 2;
  update.meta.sc.used = 3;
  uint32_t line = ol::sc_train(update, 0x0000001F);
  failures += check_case("fields count towards the outcome", line == 0xFF00001F);
  update.meta.sc.used = 2;
  failures += check_case("unused slot leaves its field", ol::sc_train(update, 0) == 0xFF000000);
  return failures;
}

// Indirect tables: provider training, allocation above it, and the useful-bit clear
int indirect_cases() {
  int failures = 0;
  const uint64_t actual = (kStart & ~uint64_t(0x1FFFFFF)) | 0x123456;
  ol::Update update;
  update.start = kStart;
  update.ctx = 2;
  update.ind_valid = true;
  update.ind_target = actual;
  update.meta.itt.read = true;
  update.meta.itt.tag[0] = 0x11;
  update.meta.itt.tag[1] = 0x22;
  update.meta.itt.tag[2] = 0x33;
  update.meta.itt.hit = 1;
  update.meta.itt.u = 2;
  update.meta.itt.target = kTarget;
  const ol::IttEntry provider{true, 0x11, 2, 0x0ABCDE, 1, false};
  ol::IttEntry weaker = ol::itt_train(0, update, provider);
  ol::IttEntry allocated = ol::itt_train(2, update, ol::IttEntry{});
  failures += check_case("wrong provider loses confidence",
                         ol::same_itt(weaker, ol::IttEntry{true, 0x11, 2, 0x0ABCDE, 0, false}));
  failures += check_case("allocation skips a busy table",
                         ol::same_itt(allocated, ol::IttEntry{true, 0x33, 2, 0x123456, 0, false}) &&
                             ol::same_itt(ol::itt_train(1, update, ol::IttEntry{}),
                                          ol::IttEntry{}));

  // A hit with the right target gains confidence and u, and allocates nothing
  update.meta.itt.target = actual;
  const ol::IttEntry right{true, 0x11, 2, 0x123456, 1, false};
  failures += check_case("right provider gains confidence",
                         ol::same_itt(ol::itt_train(0, update, right),
                                      ol::IttEntry{true, 0x11, 2, 0x123456, 2, true}) &&
                             ol::same_itt(ol::itt_train(2, update, ol::IttEntry{}),
                                          ol::IttEntry{}));

  // Every table above the provider busy clears their u, and a far target allocates nothing
  update.meta.itt.target = kTarget;
  update.meta.itt.u = 6;
  const ol::IttEntry busy{true, 0x3FF, 1, 0x42, 3, true};
  failures += check_case("no free table clears u above",
                         ol::same_itt(ol::itt_train(2, update, busy),
                                      ol::IttEntry{true, 0x3FF, 1, 0x42, 3, false}));
  update.meta.itt.u = 0;
  update.ind_target = actual ^ (uint64_t(1) << 30);
  failures += check_case("far target allocates nothing",
                         ol::same_itt(ol::itt_train(1, update, ol::IttEntry{}), ol::IttEntry{}));
  return failures;
}

// Backdoor loads of a scenario, applied before its first cycle
using Preload = std::function<void(ol::OlModel&)>;

// Run a script, returning the cycle of the first mismatch or -1
long run(const Script& script, std::string* error, const Image* image, uint64_t reset_pc,
         uint32_t checks, const Preload& preload) {
  ol::OlModel model(reset_pc);
  model.set_checks(checks);
  if (preload) preload(model);
  if (image != nullptr) {
    model.set_memory([image](uint64_t pc, uint16_t* parcel) {
      auto found = image->find(pc);
      *parcel = found == image->end() ? 0 : found->second;
      return true;
    });
  }
  uint64_t last = std::max(kLastCycle, script.empty() ? 0 : script.rbegin()->first);
  for (uint64_t cycle = 0; cycle <= last; cycle++) {
    auto found = script.find(cycle);
    Cycle empty;
    const Cycle& now = found == script.end() ? empty : found->second;
    if (now.backdoor) now.backdoor(model);
    if (!model.step(cycle, now.in, now.trace)) {
      *error = model.error();
      return long(cycle);
    }
  }
  return -1;
}

struct Mutant {
  const char* name;
  uint64_t cycle;
  std::function<void(Cycle&)> apply;
  uint64_t caught_by = 0;
};

// Plant each fault in a copy of the script and check that the model stops where it should
// Scenarios written before the direction metadata was traced leave it out
constexpr uint32_t kBlockChecks = ol::kCheckAll & ~uint32_t(ol::kCheckMeta);

int run_mutants(const char* title, const std::function<Script()>& make, const Image* image,
                const std::vector<Mutant>& mutants, uint64_t reset_pc = kStart,
                uint32_t checks = kBlockChecks, const Preload& preload = nullptr) {
  int failures = 0;
  std::string error;
  std::printf("selftest: %s\n", title);
  long bad = run(make(), &error, image, reset_pc, checks, preload);
  if (bad >= 0) {
    std::printf("selftest: FAIL, the model rejects the correct sequence\n%s\n", error.c_str());
    failures++;
  } else {
    std::printf("selftest: correct sequence accepted\n");
  }
  for (const Mutant& mutant : mutants) {
    Script script = make();
    mutant.apply(script[mutant.cycle]);
    long cycle = run(script, &error, image, reset_pc, checks, preload);
    uint64_t expected = mutant.caught_by != 0 ? mutant.caught_by : mutant.cycle;
    bool caught = cycle == long(expected);
    std::printf("selftest: %-40s %s", mutant.name, caught ? "caught" : "MISSED");
    if (cycle >= 0) std::printf(" at cycle %ld", cycle);
    std::printf("\n");
    if (!caught) {
      if (cycle >= 0) std::printf("%s\n", error.c_str());
      failures++;
    }
  }
  return failures;
}

// Micro-BTB inclusion. The branch learned at kStart (set 0x11E) jumps to a block whose BTB entry
// is preloaded with no slots, so its own S3 fills the micro-BTB in cycle 7 unless the BTB write
// of the learned branch, in cycle `write_cycle`, blocks or removes the copy before the block
// starts again in cycle 11. Without the copy, a target in set 0x11E reads way 0, the most
// recently used way after the touches of cycle 6 (way 1) and of the write (way 0), so the block
// misses that way and stays in S2 in cycle 12 to read way 1.
constexpr uint64_t kSameSet = 0x4004091A;   // set 0x11E, tag 0x004
constexpr uint64_t kOtherSet = 0x4000095A;  // set 0x15E, near kStart
constexpr uint64_t kFarSet = 0x4010095A;    // set 0x15E, upper bits 0x401

ol::BtbEntry empty_entry(uint64_t start) {
  ol::BtbEntry entry;
  entry.tag = ol::btb_tag_of(start);
  entry.len = 16;
  return entry;
}

Script inclusion_scenario(uint64_t target, uint64_t write_cycle, bool hit_again,
                          bool way_prediction = true) {
  Script script;
  const bool far = (target >> 20) != (kStart >> 20);

  // Without way prediction every way of the set is read
  if (!way_prediction) {
    Inputs& in2 = script[2].in;
    in2.csr_fire = true;
    in2.csr.write = true;
    in2.csr.addr = 0x000;
    in2.csr.wdata = 0x1FF;
  }
  s1(script, 0, 0, kStart, add(kStart, 16), 0, 0);
  final_pred(script, 3, 0, kStart);
  redirect(script, 4, 0, 4, false, ol::kBrCond, target);
  ol::Flush& f4 = flush(script, 4, ol::kSrcBackend, 0, 6, target);
  f4.hist_cnt = 1;
  f4.hist_bits = 1;
  f4.path_push = true;
  f4.path_bits = 2;
  commit(script, 4, 0, 0, 0, false, false, false);
  commit(script, 4, 1, 0, 2, false, false, false);
  commit(script, 4, 2, 0, 4, false, true, false);
  script[5].trace.retire_valid = true;
  script[5].trace.retire_id = 0;
  ol::Update& u5 = update(script, 5, kStart);
  u5.new_valid = true;
  u5.new_pos = 4;
  u5.new_kind = ol::kBrCond;
  u5.new_target = target;
  u5.new_taken = true;

  // The new entry takes way 0, the lowest invalid way of set 0x11E
  ol::BtbSlot& slot = btb_write(script, write_cycle, kStart, 0);
  slot.pos = 4;
  slot.kind = ol::kBrCond;
  slot.offset = uint32_t(target & 0xFFFFF);
  slot.far_target = far;

  // The target block and the one after it, removed whole by an interrupt
  s1(script, 5, 1, target, add(target, 16), 1, 2);
  s1(script, 6, 2, add(target, 16), add(target, 32), 1, 2);
  final_pred(script, 8, 1, target);
  final_pred(script, 9, 2, add(target, 16));
  ol::Redirect& r10 = redirect(script, 10, 2, 0, false, ol::kBrNone, target);
  r10.taken = false;
  r10.cut_before = true;
  r10.cause = ol::kCauseTrap;
  flush(script, 10, ol::kSrcBackend, 2, 0, target).whole = true;
  s1(script, 11, 2, target, add(target, 16), 1, 2, hit_again);
  const bool way_miss = !hit_again && ol::btb_set_of(target) == 0x11E && way_prediction;
  script[12].trace.s2_way_hold = way_miss;
  final_pred(script, way_miss ? 15 : 14, 2, target);
  return script;
}

Preload preload_empty(uint64_t start, uint8_t way) {
  return [start, way](ol::OlModel& model) {
    model.load_btb(ol::btb_set_of(start), way, empty_entry(start));
  };
}

// Blocks of the S1 return-stack scenario: a call, its leaf of one return, and a jump back
constexpr uint64_t kNearCall = 0x00300000;
constexpr uint64_t kNearLeaf = 0x00300100;
constexpr uint64_t kNearBack = 0x00300002;

ol::BtbEntry near_entry(uint64_t start, uint8_t kind, bool rvc, uint64_t target) {
  ol::BtbEntry entry;
  entry.tag = ol::btb_tag_of(start);
  entry.len = 16;
  entry.slot[0] = ol::BtbSlot{true, 0, kind, rvc, uint32_t(target & 0xFFFFF), false, 0};
  return entry;
}

Preload preload_near() {
  return [](ol::OlModel& model) {
    model.load_btb(ol::btb_set_of(kNearCall), 0, near_entry(kNearCall, ol::kBrCall, false, kNearLeaf));
    model.load_btb(ol::btb_set_of(kNearLeaf), 0, near_entry(kNearLeaf, ol::kBrRet, true, 0));
    model.load_btb(ol::btb_set_of(kNearBack), 0, near_entry(kNearBack, ol::kBrJal, false, kNearCall));
  };
}

// Final event of a block that ends at a taken slot 0
ol::Pred& near_final(Script& script, uint64_t cycle, uint8_t id, uint64_t start, uint8_t kind,
                     bool rvc, uint64_t next) {
  ol::Pred& pred = final_pred(script, cycle, id, start);
  pred.len = rvc ? 1 : 2;
  const uint64_t target = kind == ol::kBrRet ? start & ~uint64_t(0xFFFFF) : next;
  pred.slot[0] = ol::SlotInfo{true, 0, kind, rvc, target};
  pred.taken = true;
  pred.next = next;
  pred.path_push = true;
  pred.path_bits = uint8_t(start & 3);
  if (kind == ol::kBrCall) {
    pred.ras_op = ol::kRasPush;
    pred.ras_push = add(start, 2);
  }
  if (kind == ol::kBrRet) pred.ras_op = ol::kRasPop;
  return pred;
}

// S3 override of a block that ends at a taken slot 0
ol::Flush& near_override(Script& script, uint64_t cycle, uint8_t id, uint64_t start, uint8_t kind,
                         bool rvc, uint64_t next) {
  ol::Flush& value = flush(script, cycle, ol::kSrcS3, id, rvc ? 1 : 2, next);
  value.path_push = true;
  value.path_bits = uint8_t(start & 3);
  if (kind == ol::kBrCall) {
    value.ras_op = ol::kRasPush;
    value.ras_push = add(start, 2);
  }
  if (kind == ol::kBrRet) value.ras_op = ol::kRasPop;
  return value;
}

// The call, leaf and jump back miss the micro-BTB once and are overridden from the preloaded BTB.
// On the second pass every block hits, and the leaf at S1 in cycle 10 returns to the value the
// call in S2 pushes, which reaches the stack only at the call's S3 in cycle 11.
Script near_return_scenario() {
  Script script;
  const uint64_t back = add(kNearCall, 2);
  s1(script, 0, 0, kNearCall, add(kNearCall, 16), 0, 0);
  s1(script, 1, 1, add(kNearCall, 16), add(kNearCall, 32), 0, 0);
  near_override(script, 2, 0, kNearCall, ol::kBrCall, false, kNearLeaf);
  s1(script, 3, 1, kNearLeaf, add(kNearLeaf, 16), 0, 0);
  near_final(script, 3, 0, kNearCall, ol::kBrCall, false, kNearLeaf);
  s1(script, 4, 2, add(kNearLeaf, 16), add(kNearLeaf, 32), 0, 0);
  near_override(script, 5, 1, kNearLeaf, ol::kBrRet, true, back);
  s1(script, 6, 2, back, add(back, 16), 0, 0);
  near_final(script, 6, 1, kNearLeaf, ol::kBrRet, true, back);
  script[6].trace.final_ras_ptr = 1;
  script[6].trace.final_ras_top = back;
  s1(script, 7, 3, add(back, 16), add(back, 32), 0, 0);
  near_override(script, 8, 2, back, ol::kBrJal, false, kNearCall);

  // Second pass from the micro-BTB
  s1(script, 9, 3, kNearCall, kNearLeaf, 0, 0x2, true);
  near_final(script, 9, 2, back, ol::kBrJal, false, kNearCall);
  s1(script, 10, 4, kNearLeaf, back, 0, 0x8, true);
  s1(script, 11, 5, back, kNearCall, 0, 0x20, true);
  s1(script, 12, 6, kNearCall, kNearLeaf, 0, 0x82, true);
  near_final(script, 12, 3, kNearCall, ol::kBrCall, false, kNearLeaf);
  near_final(script, 13, 4, kNearLeaf, ol::kBrRet, true, back);
  script[13].trace.final_ras_ptr = 1;
  script[13].trace.final_ras_top = back;
  near_final(script, 14, 5, back, ol::kBrJal, false, kNearCall);
  near_final(script, 15, 6, kNearCall, ol::kBrCall, false, kNearLeaf);
  return script;
}

// Way prediction with lookup filtering off. The learned branch of kStart takes way 0 of set
// 0x11E in cycle 6, so the block at kSameSet in cycle 7 reads way 0, the most recently used, and
// misses it: it stays in S2 in cycle 8 and hits way 1 with its second read. That touch makes way 1
// the most recently used, so the same block in cycle 14 reads way 1 first and hits it.
Script way_scenario() {
  Script script = inclusion_scenario(kSameSet, 6, false);
  for (uint64_t cycle = 5; cycle <= kLastCycle; cycle++) {
    script[cycle].trace.s1_valid = false;
    script[cycle].trace.final_valid = false;
    script[cycle].trace.flush = ol::Flush{};
    script[cycle].trace.s2_way_hold = false;
    script[cycle].in.redirect_fire = false;
  }
  Inputs& in2 = script[2].in;
  in2.csr_fire = true;
  in2.csr.write = true;
  in2.csr.addr = 0x000;
  in2.csr.wdata = 0x2FF;

  s1(script, 7, 1, kSameSet, add(kSameSet, 16), 1, 2);
  script[8].trace.s2_way_hold = true;
  s1(script, 9, 2, add(kSameSet, 16), add(kSameSet, 32), 1, 2);
  final_pred(script, 11, 1, kSameSet);
  final_pred(script, 12, 2, add(kSameSet, 16));
  ol::Redirect& r13 = redirect(script, 13, 2, 0, false, ol::kBrNone, kSameSet);
  r13.taken = false;
  r13.cut_before = true;
  r13.cause = ol::kCauseTrap;
  flush(script, 13, ol::kSrcBackend, 2, 0, kSameSet).whole = true;
  s1(script, 14, 2, kSameSet, add(kSameSet, 16), 1, 2, true);
  final_pred(script, 17, 2, kSameSet);
  return script;
}

// Interrupt that removes block 2 whole and restarts at `target`
void restart(Script& script, uint64_t cycle, uint64_t target) {
  ol::Redirect& value = redirect(script, cycle, 2, 0, false, ol::kBrNone, target);
  value.taken = false;
  value.cut_before = true;
  value.cause = ol::kCauseTrap;
  flush(script, cycle, ol::kSrcBackend, 2, 0, target).whole = true;
}

void write_ctrl(Script& script, uint64_t cycle, uint64_t value) {
  Inputs& in = script[cycle].in;
  in.csr_fire = true;
  in.csr.write = true;
  in.csr.addr = 0x000;
  in.csr.wdata = value;
}

// After the way scenario, kStart misses way 1 and hits way 0 in a second read, which makes way 0
// the most recently used. A filtered micro-BTB hit of kSameSet then touches way 1. CTRL.UBTB is
// cleared so that kStart misses the micro-BTB, whose hit would read its entry's way, and its BTB
// read, with filtering off, misses way 1 again.
Script filtered_touch_scenario() {
  Script script = way_scenario();
  restart(script, 18, kStart);
  s1(script, 19, 2, kStart, add(kStart, 16), 1, 2);
  script[20].trace.s2_way_hold = true;
  ol::Flush& f22 = flush(script, 22, ol::kSrcS3, 2, 16, add(kStart, 16));
  f22.hist_cnt = 1;
  ol::Pred& p23 = final_pred(script, 23, 2, kStart);
  p23.slot[0] = ol::SlotInfo{true, 4, ol::kBrCond, false, kSameSet};
  p23.hist_cnt = 1;

  // Filtered hit of kSameSet in cycle 25
  restart(script, 24, kSameSet);
  write_ctrl(script, 24, 0x3FF);
  s1(script, 25, 2, kSameSet, add(kSameSet, 16), 1, 2, true);
  write_ctrl(script, 26, 0x2FF);
  final_pred(script, 28, 2, kSameSet);

  // kStart from the BTB alone, with its read of way 1
  write_ctrl(script, 28, 0x2FE);
  restart(script, 29, kStart);
  s1(script, 30, 2, kStart, add(kStart, 16), 1, 2);
  script[31].trace.s2_way_hold = true;
  flush(script, 33, ol::kSrcS3, 2, 16, add(kStart, 16)).hist_cnt = 1;
  ol::Pred& p34 = final_pred(script, 34, 2, kStart);
  p34.slot[0] = p23.slot[0];
  p34.hist_cnt = 1;
  return script;
}

// The way scenario with CTRL.BTB clear in the first S2 cycle of the block at kSameSet, which
// then makes no second read and misses. Nothing touches way 1, so the block at kSameSet in cycle
// 14 misses the micro-BTB, reads way 0 first and needs a second read again.
Script way_btb_off_scenario() {
  Script script = way_scenario();
  write_ctrl(script, 7, 0x2FD);
  write_ctrl(script, 8, 0x2FF);
  script[14].trace.s1_ubtb_hit = false;
  script[15].trace.s2_way_hold = true;
  script[17].trace.final_valid = false;
  final_pred(script, 18, 2, kSameSet);
  return script;
}

// The filtered hit of kSameSet in cycle 25 finds a write offered to its set, so it reads the BTB
// as a micro-BTB miss would. Way 0 is the most recently used, so the read misses it and holds S2
// in cycle 26 for the second read of way 1.
Script offered_write_scenario(uint16_t set, bool region) {
  Script script = filtered_touch_scenario();
  Trace& trace = script[25].trace;
  trace.btb_offer_valid = true;
  trace.btb_offer_set = set;
  trace.btb_offer_region = region;
  script[26].trace.s2_way_hold = true;
  script[28].trace.final_valid = false;

  // Everything from the restart on comes one cycle later
  Script shifted;
  for (auto& entry : script) {
    shifted[entry.first >= 29 ? entry.first + 1 : entry.first] = entry.second;
  }
  final_pred(shifted, 29, 2, kSameSet);
  return shifted;
}

int inclusion_cases() {
  int failures = 0;
  struct Case {
    const char* title;
    uint64_t target;
    uint64_t write_cycle;
    bool hit_again;
  };
  const Case cases[] = {
      {"micro-BTB fill blocked by a BTB write to the set in S2", kSameSet, 6, false},
      {"micro-BTB copy of another way invalidated by a set write", kSameSet, 8, false},
      {"micro-BTB copy kept until a later set write", kSameSet, 12, true},
      {"micro-BTB copy of another set kept by a near write", kOtherSet, 8, true},
      {"micro-BTB copy of another set invalidated by a region write", kFarSet, 8, false},
      {"micro-BTB fill blocked by a region write in S2", kFarSet, 6, false},
      {"micro-BTB fill invalidated by a region write of its cycle", kFarSet, 7, false},
  };
  for (const Case& c : cases) {
    const bool hit = c.hit_again;
    std::vector<Mutant> mutants = {
        {hit ? "copy lost" : "copy still used", 11,
         [hit](Cycle& cycle) { cycle.trace.s1_ubtb_hit = !hit; }},
    };
    if (c.target == kSameSet && hit) {
      mutants.push_back({"BTB read by a filtered micro-BTB hit", 12,
                         [](Cycle& cycle) { cycle.trace.s2_way_hold = true; }});
    } else if (c.target == kSameSet) {
      mutants.push_back({"way miss not held", 12,
                         [](Cycle& cycle) { cycle.trace.s2_way_hold = false; }});
      mutants.push_back({"S1 in the way-miss hold cycle", 12, [](Cycle& cycle) {
                           cycle.trace.s1_valid = true;
                           cycle.trace.s1_id = 3;
                           cycle.trace.s1_pc = add(kSameSet, 16);
                           cycle.trace.s1_next = add(kSameSet, 32);
                         }});
      mutants.push_back({"block in S3 one cycle early", 14, [](Cycle& cycle) {
                           cycle.trace.final_valid = true;
                           cycle.trace.final_id = 2;
                         }});
    } else {
      mutants.push_back({"only valid way not predicted", 12,
                         [](Cycle& cycle) { cycle.trace.s2_way_hold = true; }});
    }
    failures += run_mutants(
        c.title, [c] { return inclusion_scenario(c.target, c.write_cycle, c.hit_again); },
        nullptr, mutants, kStart, kBlockChecks, preload_empty(c.target, 1));
  }
  const std::vector<Mutant> way_mutants = {
      {"way miss of the most recently used way not held", 8,
       [](Cycle& cycle) { cycle.trace.s2_way_hold = false; }},
      {"hit in the most recently used way held", 15,
       [](Cycle& cycle) { cycle.trace.s2_way_hold = true; }},
      {"block of a way miss final after three cycles", 10,
       [](Cycle& cycle) {
         cycle.trace.final_valid = true;
         cycle.trace.final_id = 1;
         cycle.trace.final_pred = ol::Pred{};
         cycle.trace.final_pred.start = kSameSet;
         cycle.trace.final_pred.len = 16;
         cycle.trace.final_pred.next = add(kSameSet, 16);
       }},
  };
  failures += run_mutants("scenario with a way miss and a way hit", way_scenario, nullptr,
                          way_mutants, kStart, kBlockChecks, preload_empty(kSameSet, 1));

  const std::vector<Mutant> touch_mutants = {
      {"way miss after the second read not held", 20,
       [](Cycle& cycle) { cycle.trace.s2_way_hold = false; }},
      {"filtered hit left the tree alone", 31,
       [](Cycle& cycle) { cycle.trace.s2_way_hold = false; }},
  };
  failures += run_mutants("scenario with the BTB touch of a filtered micro-BTB hit",
                          filtered_touch_scenario, nullptr, touch_mutants, kStart, kBlockChecks,
                          preload_empty(kSameSet, 1));

  const std::vector<Mutant> btb_off_mutants = {
      {"second read with CTRL.BTB clear hit", 14,
       [](Cycle& cycle) { cycle.trace.s1_ubtb_hit = true; }},
  };
  failures += run_mutants("way miss that finds CTRL.BTB clear", way_btb_off_scenario, nullptr,
                          btb_off_mutants, kStart, kBlockChecks, preload_empty(kSameSet, 1));

  const std::vector<Mutant> offer_mutants = {
      {"filtered hit read the BTB for another set", 25,
       [](Cycle& cycle) { cycle.trace.btb_offer_set = 0x11F; }, 26},
      {"filtered hit skipped the read for an offer", 26,
       [](Cycle& cycle) { cycle.trace.s2_way_hold = false; }},
  };
  failures += run_mutants(
      "filtered hit with a write offered to its set",
      [] { return offered_write_scenario(0x11E, false); }, nullptr, offer_mutants, kStart, kBlockChecks, preload_empty(kSameSet, 1));
  failures += run_mutants(
      "filtered hit with a region write offered",
      [] { return offered_write_scenario(0x01F, true); }, nullptr, {}, kStart, kBlockChecks, preload_empty(kSameSet, 1));

  const std::vector<Mutant> full_read_mutants = {
      {"way miss without way prediction", 12,
       [](Cycle& cycle) { cycle.trace.s2_way_hold = true; }},
  };
  failures += run_mutants(
      "micro-BTB fill blocked, with every way read",
      [] { return inclusion_scenario(kSameSet, 6, false, false); }, nullptr, full_read_mutants,
      kStart, kBlockChecks, preload_empty(kSameSet, 1));
  return failures;
}

// Loop buffer. The block at kLoop holds one backward conditional branch at parcel 6 to its own
// start, and a confident loop entry with trip count 3 predicts it. TAGE, the corrector and the
// indirect tables are off.
constexpr uint64_t kLoop = 0x40001000;
constexpr uint8_t kLoopBranch = 6;
constexpr uint16_t kLoopTrip = 3;
constexpr uint64_t kLoopCtrl = 0x3D3;

ol::SlotInfo loop_slot() { return ol::SlotInfo{true, kLoopBranch, ol::kBrCond, false, kLoop}; }

Preload preload_loop(uint16_t trip = kLoopTrip) {
  return [trip](ol::OlModel& model) {
    ol::BtbEntry entry;
    entry.tag = ol::btb_tag_of(kLoop);
    entry.len = 8;
    entry.slot[0] = ol::BtbSlot{true, kLoopBranch, ol::kBrCond, false, uint32_t(kLoop & 0xFFFFF),
                                false, 0};
    model.load_btb(ol::btb_set_of(kLoop), 0, entry);
    model.load_loop(0, kLoop, 0, true, trip, 3);
  };
}

// Final prediction of the loop block, taken back to its start or falling through
void loop_final(Script& script, uint64_t cycle, uint8_t id, bool taken) {
  ol::Pred& pred = final_pred(script, cycle, id, kLoop);
  pred.len = 8;
  pred.slot[0] = loop_slot();
  pred.dir = taken;
  pred.taken = taken;
  pred.next = taken ? kLoop : add(kLoop, 8);
  pred.hist_cnt = 1;
  pred.hist_bits = taken;
  pred.path_push = taken;
  pred.path_bits = taken ? 2 : 0;
}

ol::Flush& loop_override(Script& script, uint64_t cycle, uint8_t id, bool taken) {
  ol::Flush& value = flush(script, cycle, ol::kSrcS3, id, 8, taken ? kLoop : add(kLoop, 8));
  value.hist_cnt = 1;
  value.hist_bits = taken;
  value.path_push = taken;
  value.path_bits = taken ? 2 : 0;
  return value;
}

// Commit the four 32-bit instructions of a taken loop block
void commit_loop_block(Script& script, uint64_t cycle, uint8_t id) {
  for (int lane = 0; lane < 4; lane++) {
    commit(script, cycle, lane, id, uint8_t(2 * lane), false, lane == 3, lane == 3);
  }
}

ol::Update& loop_update(Script& script, uint64_t cycle, bool ubtb_hit) {
  ol::Update& value = update(script, cycle, kLoop);
  value.slot[0] = loop_slot();
  value.cond_valid = 1;
  value.cond_taken = 1;
  value.meta.ubtb_hit = ubtb_hit;
  value.meta.btb_hit = true;
  value.meta.bim_hyst = 0;
  return value;
}

enum class LoopVariant {
  kBase,
  kTrain,
  kDropped,
  kDisabled,
  kLoopOff,
  kUnlocked,
  kRasOff,
  kTageOn,
  kFilterOff,
  kFlushed,
  kEmptyFlush,
  kLoopOffInS2,
  kRasOffInS2
};

// Block 0 misses the micro-BTB, its S3 overrides with the loop entry and arms the sequencer.
// Block 1 comes back to the same branch from the micro-BTB, and its S3 locks with an override
// of its own prediction, at count 2. Block 2 is replayed and counts 3, so block 3 is predicted by
// the arrays again, and its S3 predicts the exit.
//
// kTrain retires blocks 0 to 2, the replayed one without an update, and removes blocks 3 and 4,
// so that the next block at kLoop finds the committed count 3 and predicts the exit. kDropped
// has the capture not kept, so decode redirects block 2 to its own start.
Script loop_buffer_scenario(LoopVariant variant) {
  Script script;
  Inputs& in0 = script[0].in;
  in0.csr_fire = true;
  in0.csr.write = true;
  in0.csr.addr = 0x000;
  in0.csr.wdata = variant == LoopVariant::kDisabled ? kLoopCtrl & ~uint64_t(0x80) : kLoopCtrl;

  s1(script, 1, 0, kLoop, add(kLoop, 16), 0, 0);
  s1(script, 2, 1, add(kLoop, 16), add(kLoop, 32), 0, 0);
  loop_override(script, 3, 0, true);
  loop_final(script, 4, 0, true);
  s1(script, 4, 1, kLoop, kLoop, 1, 2, true, 1, 1);
  s1(script, 5, 2, kLoop, kLoop, 3, 0xA, true, 1, 1);

  // Without the loop buffer the arrays predict every block, and block 3 exits
  if (variant == LoopVariant::kDisabled) {
    s1(script, 6, 3, kLoop, kLoop, 7, 0x2A, true, 1, 1);
    s1(script, 7, 4, kLoop, kLoop, 0xF, 0xAA, true, 1, 1);
    loop_final(script, 7, 1, true);
    loop_final(script, 8, 2, true);
    loop_override(script, 8, 3, false);
    loop_final(script, 9, 3, false);
    s1(script, 9, 4, add(kLoop, 8), add(kLoop, 24), 0xE, 0x2A);
    final_pred(script, 12, 4, add(kLoop, 8));
    for (uint64_t cycle = 4; cycle <= 8; cycle++) {
      script[cycle].trace.loop_spec[0] = cycle < 7 ? 1 : cycle < 8 ? 2 : 3;
    }
    return script;
  }
  loop_override(script, 6, 1, true);
  s1(script, 7, 2, kLoop, kLoop, 3, 0xA, false, 1, 1);
  script[7].trace.s1_replay = true;
  loop_final(script, 7, 1, true);

  // With trip count 4, clearing CTRL.LPBUF in cycle 7 ends the lock, so the arrays predict block
  // 3 on, and block 4 exits. Clearing CTRL.RAS ends it the same way, and block 2, replayed,
  // arms nothing at its S3, so block 3 arms the sequencer and block 4 exits before a lock.
  // Setting CTRL.TAGE, clearing CTRL.FILTER and CTRL.WAYPRED, or a FLUSH write with no bit set
  // keeps the lock instead, and block 3 is replayed.
  if (variant == LoopVariant::kUnlocked || variant == LoopVariant::kRasOff ||
      variant == LoopVariant::kTageOn || variant == LoopVariant::kFilterOff ||
      variant == LoopVariant::kEmptyFlush) {
    const bool unlocked = variant == LoopVariant::kUnlocked || variant == LoopVariant::kRasOff;
    Inputs& in7 = script[7].in;
    in7.csr_fire = true;
    in7.csr.write = true;
    in7.csr.addr = 0x000;
    in7.csr.wdata = unlocked ? kLoopCtrl & ~uint64_t(0x80) : kLoopCtrl | 0x4;
    if (variant == LoopVariant::kRasOff) in7.csr.wdata = kLoopCtrl & ~uint64_t(0x40);
    if (variant == LoopVariant::kFilterOff) in7.csr.wdata = kLoopCtrl & ~uint64_t(0x300);
    if (variant == LoopVariant::kEmptyFlush) {
      in7.csr.addr = 0x008;
      in7.csr.wdata = 0;
    }
    s1(script, 8, 3, kLoop, kLoop, 7, 0x2A, unlocked, 1, 1);
    script[8].trace.s1_replay = !unlocked;
    s1(script, 9, 4, kLoop, kLoop, 0xF, 0xAA, true, 1, 1);
    s1(script, 10, 5, kLoop, kLoop, 0x1F, 0x2AA, true, 1, 1);
    loop_final(script, 10, 2, true);
    loop_override(script, 11, 4, false);
    loop_final(script, 11, 3, true);
    s1(script, 12, 5, add(kLoop, 8), add(kLoop, 24), 0x1E, 0xAA);
    loop_final(script, 12, 4, false);
    final_pred(script, 15, 5, add(kLoop, 8));
    for (uint64_t cycle = 4; cycle <= 11; cycle++) {
      script[cycle].trace.loop_spec[0] = uint16_t(cycle < 7 ? 1 : cycle < 10 ? 2 : cycle - 7);
    }
    return script;
  }

  // With trip count 4, block 3 would be replayed too. Clearing CTRL.LOOP in cycle 7 ends the
  // lock, so the micro-BTB predicts block 3. Block 2 finds no loop entry in S2, and its S3
  // predicts not taken, which overrides.
  if (variant == LoopVariant::kLoopOff) {
    Inputs& in7 = script[7].in;
    in7.csr_fire = true;
    in7.csr.write = true;
    in7.csr.addr = 0x000;
    in7.csr.wdata = kLoopCtrl & ~uint64_t(0x10);
    s1(script, 8, 3, kLoop, kLoop, 7, 0x2A, true, 1, 1);
    loop_override(script, 9, 2, false);
    s1(script, 10, 3, add(kLoop, 8), add(kLoop, 24), 6, 0xA);
    loop_final(script, 10, 2, false);
    final_pred(script, 13, 3, add(kLoop, 8));
    for (uint64_t cycle = 4; cycle <= kLastCycle; cycle++) {
      script[cycle].trace.loop_spec[0] = cycle < 7 ? 1 : 2;
    }
    return script;
  }
  // With trip count 4, a flush command of the corrector accepted in cycle 7 holds S1 from cycle
  // 8. Block 2, replayed, reaches S3 in cycle 9 while the lock still stands, so it arms nothing.
  // The drain ends in cycle 11 and the lock ends with the clear in cycle 12. After the sweep,
  // block 3 arms the sequencer at its S3 without an override, and block 4 predicts the exit.
  if (variant == LoopVariant::kFlushed) {
    Inputs& in7 = script[7].in;
    in7.csr_fire = true;
    in7.csr.write = true;
    in7.csr.addr = 0x008;
    in7.csr.wdata = 0x8;
    loop_final(script, 10, 2, true);
    s1(script, 270, 3, kLoop, kLoop, 7, 0x2A, true, 1, 1);
    s1(script, 271, 4, kLoop, kLoop, 0xF, 0xAA, true, 1, 1);
    s1(script, 272, 5, kLoop, kLoop, 0x1F, 0x2AA, true, 1, 1);
    loop_override(script, 273, 4, false);
    loop_final(script, 273, 3, true);
    s1(script, 274, 5, add(kLoop, 8), add(kLoop, 24), 0x1E, 0xAA);
    loop_final(script, 274, 4, false);
    final_pred(script, 277, 5, add(kLoop, 8));
    for (uint64_t cycle = 4; cycle <= 273; cycle++) {
      const int count = cycle < 7 ? 1 : cycle < 10 ? 2 : cycle < 273 ? 3 : 4;
      script[cycle].trace.loop_spec[0] = uint16_t(count);
    }
    return script;
  }

  // Clearing CTRL.RAS in cycle 8, the S2 cycle of replayed block 2, ends the lock after S1 has
  // fired block 3 as a replay too. Neither replayed block arms the sequencer at its S3, so block
  // 4, the first from the arrays, arms it, and block 5 locks at count 6 against trip count 8.
  if (variant == LoopVariant::kRasOffInS2) {
    Inputs& in8 = script[8].in;
    in8.csr_fire = true;
    in8.csr.write = true;
    in8.csr.addr = 0x000;
    in8.csr.wdata = kLoopCtrl & ~uint64_t(0x40);
    s1(script, 8, 3, kLoop, kLoop, 7, 0x2A, false, 1, 1);
    script[8].trace.s1_replay = true;
    s1(script, 9, 4, kLoop, kLoop, 0xF, 0xAA, true, 1, 1);
    s1(script, 10, 5, kLoop, kLoop, 0x1F, 0x2AA, true, 1, 1);
    loop_final(script, 10, 2, true);
    s1(script, 11, 6, kLoop, kLoop, 0x3F, 0xAAA, true, 1, 1);
    loop_final(script, 11, 3, true);
    loop_override(script, 12, 5, true);
    loop_final(script, 12, 4, true);
    s1(script, 13, 6, kLoop, kLoop, 0x3F, 0xAAA, false, 1, 1);
    script[13].trace.s1_replay = true;
    loop_final(script, 13, 5, true);
    loop_final(script, 16, 6, true);
    for (uint64_t cycle = 4; cycle <= kLastCycle; cycle++) {
      const int count = cycle < 7 ? 1 : cycle < 10 ? 2 : cycle < 13 ? cycle - 7 : cycle < 16 ? 6 : 7;
      script[cycle].trace.loop_spec[0] = uint16_t(count);
    }
    return script;
  }

  s1(script, 8, 3, kLoop, kLoop, 7, 0x2A, true, 1, 1);
  s1(script, 9, 4, kLoop, kLoop, 0xF, 0xAA, true, 1, 1);
  loop_final(script, 10, 2, true);
  loop_override(script, 10, 3, false);

  // Count of the loop entry after the youngest block that records it
  for (uint64_t cycle = 4; cycle <= 10; cycle++) {
    script[cycle].trace.loop_spec[0] = cycle < 7 ? 1 : cycle < 10 ? 2 : 3;
  }

  if (variant == LoopVariant::kDropped) {
    flush(script, 11, ol::kSrcDecode, 2, 0, kLoop).whole = true;
    s1(script, 13, 2, kLoop, kLoop, 3, 0xA, true, 1, 1);
    loop_final(script, 16, 2, true);
    for (uint64_t cycle = 12; cycle <= kLastCycle; cycle++) {
      script[cycle].trace.loop_spec[0] = cycle < 16 ? 2 : 3;
    }
    return script;
  }
  loop_final(script, 11, 3, false);
  s1(script, 11, 4, add(kLoop, 8), add(kLoop, 24), 0xE, 0x2A);
  final_pred(script, 14, 4, add(kLoop, 8));
  if (variant == LoopVariant::kBase) return script;

  // Clearing CTRL.LOOP in cycle 8, the S2 cycle of block 2, leaves block 2 its loop direction
  // at S3, because the bit is sampled when the search is launched. Block 3 is searched in cycle
  // 9 with the bit clear, so it has no record and the count stays at block 2's.
  if (variant == LoopVariant::kLoopOffInS2) {
    Inputs& in8 = script[8].in;
    in8.csr_fire = true;
    in8.csr.write = true;
    in8.csr.addr = 0x000;
    in8.csr.wdata = kLoopCtrl & ~uint64_t(0x10);
    for (uint64_t cycle = 11; cycle <= kLastCycle; cycle++) script[cycle].trace.loop_spec[0] = 3;
    return script;
  }

  // Resolve and retire blocks 0 to 2
  Inputs& in12 = script[12].in;
  in12.resolve_fire[0] = true;
  in12.resolve[0] = ol::Resolve{0, kLoopBranch, false, ol::kBrCond, true, kLoop};
  in12.resolve_fire[1] = true;
  in12.resolve[1] = ol::Resolve{1, kLoopBranch, false, ol::kBrCond, true, kLoop};
  Inputs& in13 = script[13].in;
  in13.resolve_fire[0] = true;
  in13.resolve[0] = ol::Resolve{2, kLoopBranch, false, ol::kBrCond, true, kLoop};
  for (uint8_t id = 0; id < 3; id++) {
    commit_loop_block(script, 12 + id, id);
    script[13 + id].trace.retire_valid = true;
    script[13 + id].trace.retire_id = id;
  }
  loop_update(script, 13, false);
  loop_update(script, 14, true);

  // An interrupt removes blocks 3 and 4, and block 3 again predicts the exit
  ol::Redirect& r16 = redirect(script, 16, 3, 0, false, ol::kBrNone, kLoop);
  r16.taken = false;
  r16.cut_before = true;
  r16.cause = ol::kCauseTrap;
  flush(script, 16, ol::kSrcBackend, 3, 0, kLoop).whole = true;
  s1(script, 17, 3, kLoop, kLoop, 7, 0x2A, true, 1, 1);
  loop_override(script, 19, 3, false);
  loop_final(script, 20, 3, false);
  for (uint64_t cycle = 17; cycle <= 19; cycle++) script[cycle].trace.loop_spec[0] = 3;
  return script;
}

// Two-block loop: the block at kBody has no BTB entry and falls through to kClose, whose branch
// at parcel 6 goes back to kBody. The sequencer arms on block 1, records blocks 2 and 3 and locks
// on block 3 at count 2. Blocks 4 and 5 are replayed, and the exit at count 3 comes from the
// micro-BTB entry of kClose again, which S3 overrides with the loop entry.
constexpr uint64_t kBody = 0x40002000;
constexpr uint64_t kClose = 0x40002010;

Preload preload_two_blocks() {
  return [](ol::OlModel& model) {
    ol::BtbEntry entry;
    entry.tag = ol::btb_tag_of(kClose);
    entry.len = 8;
    entry.slot[0] = ol::BtbSlot{true, kLoopBranch, ol::kBrCond, false, uint32_t(kBody & 0xFFFFF),
                                false, 0};
    model.load_btb(ol::btb_set_of(kClose), 0, entry);
    model.load_loop(0, kClose, 0, true, kLoopTrip, 3);
  };
}

void close_final(Script& script, uint64_t cycle, uint8_t id, bool taken) {
  ol::Pred& pred = final_pred(script, cycle, id, kClose);
  pred.len = 8;
  pred.slot[0] = ol::SlotInfo{true, kLoopBranch, ol::kBrCond, false, kBody};
  pred.dir = taken;
  pred.taken = taken;
  pred.next = taken ? kBody : add(kClose, 8);
  pred.hist_cnt = 1;
  pred.hist_bits = taken;
  pred.path_push = taken;
  pred.path_bits = taken ? 2 : 0;
}

ol::Flush& close_override(Script& script, uint64_t cycle, uint8_t id, bool taken) {
  ol::Flush& value = flush(script, cycle, ol::kSrcS3, id, 8, taken ? kBody : add(kClose, 8));
  value.hist_cnt = 1;
  value.hist_bits = taken;
  value.path_push = taken;
  value.path_bits = taken ? 2 : 0;
  return value;
}

// With `redirected`, a back-end redirect of block 3's branch in cycle 11 removes the replayed
// blocks and ends the lock. The loop then runs from the arrays and exits at block 7. Block 3 does
// not retire, so the redirect stays pending and block 5 arms nothing.
Script two_block_scenario(bool redirected) {
  Script script;
  Inputs& in0 = script[0].in;
  in0.csr_fire = true;
  in0.csr.write = true;
  in0.csr.addr = 0x000;
  in0.csr.wdata = kLoopCtrl;

  // First pass, the S3 of block 1 arms the sequencer
  s1(script, 1, 0, kBody, kClose, 0, 0);
  s1(script, 2, 1, kClose, add(kClose, 16), 0, 0);
  s1(script, 3, 2, add(kClose, 16), add(kClose, 32), 0, 0);
  close_override(script, 4, 1, true);
  final_pred(script, 4, 0, kBody);
  s1(script, 5, 2, kBody, kClose, 1, 2);
  close_final(script, 5, 1, true);
  s1(script, 6, 3, kClose, kBody, 1, 2, true, 1, 1);
  s1(script, 7, 4, kBody, kClose, 3, 0xA);

  // Block 3 locks, blocks 4 and 5 are replayed
  close_override(script, 8, 3, true);
  final_pred(script, 8, 2, kBody);
  s1(script, 9, 4, kBody, kClose, 3, 0xA);
  script[9].trace.s1_replay = true;
  close_final(script, 9, 3, true);
  s1(script, 10, 5, kClose, kBody, 3, 0xA, false, 1, 1);
  script[10].trace.s1_replay = true;
  if (redirected) {
    ol::Redirect& r11 = redirect(script, 11, 3, kLoopBranch, false, ol::kBrCond, kBody);
    r11.ctx = ol::Context{3, 0};
    ol::Flush& f11 = flush(script, 11, ol::kSrcBackend, 3, 8, kBody);
    f11.hist_cnt = 1;
    f11.hist_bits = 1;
    f11.path_push = true;
    f11.path_bits = 2;
    s1(script, 12, 4, kBody, kClose, 3, 0xA);
    s1(script, 13, 5, kClose, kBody, 3, 0xA, true, 1, 1);
    s1(script, 14, 6, kBody, kClose, 7, 0x2A);
    s1(script, 15, 7, kClose, kBody, 7, 0x2A, true, 1, 1);
    s1(script, 16, 8, kBody, kClose, 0xF, 0xAA);
    final_pred(script, 15, 4, kBody);
    close_final(script, 16, 5, true);
    final_pred(script, 17, 6, kBody);
    close_override(script, 17, 7, false);
    s1(script, 18, 8, add(kClose, 8), add(kClose, 24), 0xE, 0x2A);
    close_final(script, 18, 7, false);
    final_pred(script, 21, 8, add(kClose, 8));
    for (uint64_t cycle = 5; cycle <= 17; cycle++) {
      script[cycle].trace.loop_spec[0] = cycle < 9 ? 1 : cycle < 16 ? 2 : 3;
    }
    return script;
  }
  s1(script, 11, 6, kBody, kClose, 7, 0x2A);
  script[11].trace.s1_replay = true;

  // Count 3 reaches the trip count, block 7 comes from the micro-BTB and exits at S3
  s1(script, 12, 7, kClose, kBody, 7, 0x2A, true, 1, 1);
  final_pred(script, 12, 4, kBody);
  s1(script, 13, 8, kBody, kClose, 0xF, 0xAA);
  close_final(script, 13, 5, true);
  close_override(script, 14, 7, false);
  final_pred(script, 14, 6, kBody);
  s1(script, 15, 8, add(kClose, 8), add(kClose, 24), 0xE, 0x2A);
  close_final(script, 15, 7, false);
  final_pred(script, 18, 8, add(kClose, 8));
  for (uint64_t cycle = 5; cycle <= 14; cycle++) {
    script[cycle].trace.loop_spec[0] = cycle < 9 ? 1 : cycle < 13 ? 2 : 3;
  }
  return script;
}

// Five-block loop whose body from kLong to the end of the block at kLoop spans 72 parcels. The
// first pass arms the sequencer, the second captures the body and locks on block 9 at count 2, and
// the blocks from cycle 15 on are replayed.
constexpr uint64_t kLong = kLoop - 64;

Preload preload_long_body() {
  return [](ol::OlModel& model) {
    ol::BtbEntry entry;
    entry.tag = ol::btb_tag_of(kLoop);
    entry.len = 8;
    entry.slot[0] = ol::BtbSlot{true, kLoopBranch, ol::kBrCond, false, uint32_t(kLong & 0xFFFFF),
                                false, 0};
    model.load_btb(ol::btb_set_of(kLoop), 0, entry);
    model.load_loop(0, kLoop, 0, true, 10, 3);
  };
}

// Final prediction of the closing block at kLoop, taken back to kLong
void long_close_final(Script& script, uint64_t cycle, uint8_t id) {
  ol::Pred& pred = final_pred(script, cycle, id, kLoop);
  pred.len = 8;
  pred.slot[0] = ol::SlotInfo{true, kLoopBranch, ol::kBrCond, false, kLong};
  pred.dir = 1;
  pred.taken = true;
  pred.next = kLong;
  pred.hist_cnt = 1;
  pred.hist_bits = 1;
  pred.path_push = true;
  pred.path_bits = 2;
}

ol::Flush& long_close_override(Script& script, uint64_t cycle, uint8_t id) {
  ol::Flush& value = flush(script, cycle, ol::kSrcS3, id, 8, kLong);
  value.hist_cnt = 1;
  value.hist_bits = 1;
  value.path_push = true;
  value.path_bits = 2;
  return value;
}

Script long_body_scenario() {
  Script script;
  Inputs& in0 = script[0].in;
  in0.csr_fire = true;
  in0.csr.write = true;
  in0.csr.addr = 0x000;
  in0.csr.wdata = kLoopCtrl;

  // First pass, the closing block misses the micro-BTB and its S3 override arms the sequencer
  for (uint8_t k = 0; k < 4; k++) {
    s1(script, 1 + k, k, add(kLong, 16 * k), add(kLong, 16 * k + 16), 0, 0);
    final_pred(script, 4 + k, k, add(kLong, 16 * k));
  }
  s1(script, 5, 4, kLoop, add(kLoop, 16), 0, 0);
  s1(script, 6, 5, add(kLoop, 16), add(kLoop, 32), 0, 0);
  long_close_override(script, 7, 4);
  long_close_final(script, 8, 4);

  // Second pass, captured, and the closing block from the micro-BTB locks at S3
  for (uint8_t k = 0; k < 4; k++) {
    s1(script, 8 + k, uint8_t(5 + k), add(kLong, 16 * k), add(kLong, 16 * k + 16), 1, 2);
    final_pred(script, 11 + k, uint8_t(5 + k), add(kLong, 16 * k));
  }
  s1(script, 12, 9, kLoop, kLong, 1, 2, true, 1, 1);
  s1(script, 13, 10, kLong, add(kLong, 16), 3, 0xA);
  long_close_override(script, 14, 9);
  long_close_final(script, 15, 9);

  // Replay the five recorded blocks until the end of the script
  const uint64_t ghist[] = {3, 7, 0xF, 0x1F};
  const uint16_t path[] = {0xA, 0x2A, 0xAA, 0x2AA};
  for (uint64_t cycle = 15; cycle <= kLastCycle; cycle++) {
    const unsigned step = unsigned(cycle - 15);
    const unsigned block = step % 5;
    const uint8_t id = uint8_t(10 + step);
    const bool closing = block == 4;
    const uint64_t start = closing ? kLoop : add(kLong, 16 * block);
    s1(script, cycle, id, start, closing ? kLong : add(start, 16), ghist[step / 5], path[step / 5],
       false, closing, closing);
    script[cycle].trace.s1_replay = true;
    if (cycle + 3 <= kLastCycle) {
      if (closing) {
        long_close_final(script, cycle + 3, id);
      } else {
        final_pred(script, cycle + 3, id, start);
      }
    }
  }

  // Count the closing blocks at S3
  for (uint64_t cycle = 8; cycle <= kLastCycle; cycle++) {
    script[cycle].trace.loop_spec[0] = cycle < 15 ? 1 : cycle < 22 ? 2 : cycle < 27 ? 3 : 4;
  }
  return script;
}

// Two-block loop whose first block holds a conditional branch at parcel 2 that is never taken,
// so the run before the closing block is not clean and the loop buffer never arms
constexpr uint64_t kBodyTarget = kBody + 0x40;

Preload preload_unclean() {
  return [](ol::OlModel& model) {
    preload_two_blocks()(model);
    ol::BtbEntry entry;
    entry.tag = ol::btb_tag_of(kBody);
    entry.len = 16;
    entry.slot[0] = ol::BtbSlot{true, 2, ol::kBrCond, false, uint32_t(kBodyTarget & 0xFFFFF),
                                false, 0};
    model.load_btb(ol::btb_set_of(kBody), 0, entry);
  };
}

// Final prediction of the body block, its branch not taken
void body_final(Script& script, uint64_t cycle, uint8_t id) {
  ol::Pred& pred = final_pred(script, cycle, id, kBody);
  pred.slot[0] = ol::SlotInfo{true, 2, ol::kBrCond, false, kBodyTarget};
  pred.hist_cnt = 1;
}

Script unclean_scenario() {
  Script script;
  Inputs& in0 = script[0].in;
  in0.csr_fire = true;
  in0.csr.write = true;
  in0.csr.addr = 0x000;
  in0.csr.wdata = kLoopCtrl;

  // First pass, both blocks overridden at S3
  s1(script, 1, 0, kBody, kClose, 0, 0);
  s1(script, 2, 1, kClose, add(kClose, 16), 0, 0);
  flush(script, 3, ol::kSrcS3, 0, 16, kClose).hist_cnt = 1;
  s1(script, 4, 1, kClose, add(kClose, 16), 0, 0);
  body_final(script, 4, 0);
  s1(script, 5, 2, add(kClose, 16), add(kClose, 32), 0, 0);
  close_override(script, 6, 1, true);

  // Later passes from the micro-BTB, with no lock at the S3 of blocks 3 and 5
  const uint64_t ghist[] = {1, 2, 5, 0xA, 0x15, 0x2A, 0x55};
  const uint16_t path[] = {2, 2, 0xA, 0xA, 0x2A, 0x2A, 0xAA};
  for (int k = 0; k < 7; k++) {
    const bool body = k % 2 == 0;
    s1(script, uint64_t(7 + k), uint8_t(2 + k), body ? kBody : kClose, body ? kClose : kBody,
       ghist[k], path[k], true, 1, body ? 0 : 1);
  }
  close_final(script, 7, 1, true);
  for (uint8_t id = 2; id < 7; id++) {
    if (id % 2 == 0) {
      body_final(script, uint64_t(id + 8), id);
    } else {
      close_final(script, uint64_t(id + 8), id, true);
    }
  }

  // Block 7 exits at the trip count
  close_override(script, 14, 7, false);
  s1(script, 15, 8, add(kClose, 8), add(kClose, 24), 0x54, 0x2A);
  close_final(script, 15, 7, false);
  final_pred(script, 18, 8, add(kClose, 8));
  for (uint64_t cycle = 7; cycle <= 14; cycle++) {
    script[cycle].trace.loop_spec[0] = cycle < 11 ? 1 : cycle < 13 ? 2 : 3;
  }
  return script;
}

// Program image of the two-block loop with a 32-bit ADDI at the last parcel of the body block, so
// the body block straddles into the closing block, whose BEQ at parcel 6 goes back 44 bytes. The
// ADDI's second half reads as a C.J to itself, which a walk of the closing block from parcel 0
// would take for an unpredicted jump.
Image straddling_loop_image() {
  Image image;
  for (int k = 0; k < 15; k++) image[add(kBody, k)] = 0x0001;
  image[add(kBody, 15)] = 0x0013;
  image[kClose] = 0xA001;
  for (int k = 1; k < 6; k++) image[add(kClose, k)] = 0x0001;
  image[add(kClose, 6)] = 0x0AE3;
  image[add(kClose, 7)] = 0xFC00;
  return image;
}

// A fault that the model cannot see may leave the capture not kept, so decode may remove block 4,
// the first replayed one, and S1 restarts at its start
Script straddling_capture_scenario() {
  Script script = two_block_scenario(false);
  for (uint64_t cycle = 13; cycle <= kLastCycle; cycle++) script.erase(cycle);
  flush(script, 13, ol::kSrcDecode, 4, 0, kBody).whole = true;
  s1(script, 15, 4, kBody, kClose, 3, 0xA);
  final_pred(script, 18, 4, kBody);
  script[13].trace.loop_spec[0] = 3;
  for (uint64_t cycle = 14; cycle <= kLastCycle; cycle++) script[cycle].trace.loop_spec[0] = 2;
  return script;
}

// The capture is kept, so every instruction of the blocks up to block 4 commits, and block 4
// retires with no decode redirect. Block 5, replayed, and block 7, predicted by the arrays, both
// start at parcel 1 after a replayed body block.
Script straddling_replay_scenario() {
  Script script = two_block_scenario(false);
  uint64_t cycle = 13;
  for (uint8_t id = 0; id < 5; id++) {
    const bool body = id % 2 == 0;
    std::vector<std::pair<uint8_t, bool>> insns;
    if (body) {
      for (uint8_t off = 0; off < 15; off++) insns.push_back({off, true});
      insns.push_back({15, false});
    } else {
      for (uint8_t off = 1; off < 6; off++) insns.push_back({off, true});
      insns.push_back({6, false});
    }
    for (size_t k = 0; k < insns.size(); k++) {
      const bool last = k + 1 == insns.size();
      commit(script, cycle, int(k % 4), id, insns[k].first, insns[k].second, !body && last, last);
      if (k % 4 == 3 || last) cycle++;
    }
    script[cycle].trace.retire_valid = true;
    script[cycle].trace.retire_id = id;
  }
  return script;
}

// Loop-table clear with a block in flight. The block at kStart holds a conditional branch at
// parcel 4 to kLoop, which the back end finds taken. Block 1 at kLoop matches loop entry 0, and a
// flush command of the loop predictor in cycle 8 clears the table and every record at the end of
// cycle 11. Block 0 then retires, and its exit mispredicted by TAGE allocates entry 0 again. The
// back end finds block 1's branch not taken in cycle 15, which keeps its slot but gives it no
// record, so entry 0 keeps its committed count 0.
Preload preload_loop_flush() {
  return [](ol::OlModel& model) {
    preload_loop()(model);
    ol::BtbEntry entry;
    entry.tag = ol::btb_tag_of(kStart);
    entry.len = 16;
    entry.slot[0] = ol::BtbSlot{true, 4, ol::kBrCond, false, uint32_t(kLoop & 0xFFFFF), false, 0};
    model.load_btb(ol::btb_set_of(kStart), 0, entry);
  };
}

Script loop_flush_scenario() {
  Script script;
  write_ctrl(script, 0, kLoopCtrl & ~uint64_t(0x80));
  const ol::SlotInfo branch{true, 4, ol::kBrCond, false, kLoop};

  // Block 0 predicts its branch not taken
  s1(script, 1, 0, kStart, add(kStart, 16), 0, 0);
  s1(script, 2, 1, add(kStart, 16), add(kStart, 32), 0, 0);
  flush(script, 3, ol::kSrcS3, 0, 16, add(kStart, 16)).hist_cnt = 1;
  s1(script, 4, 1, add(kStart, 16), add(kStart, 32), 0, 0);
  ol::Pred& p4 = final_pred(script, 4, 0, kStart);
  p4.slot[0] = branch;
  p4.hist_cnt = 1;
  ol::Redirect& r5 = redirect(script, 5, 0, 4, false, ol::kBrCond, kLoop);
  r5.ctx = ol::Context{3, 0};
  ol::Flush& f5 = flush(script, 5, ol::kSrcBackend, 0, 6, kLoop);
  f5.hist_cnt = 1;
  f5.hist_bits = 1;
  f5.path_push = true;
  f5.path_bits = 2;

  // Block 1 takes a record with count 1, and the flush command follows
  s1(script, 6, 1, kLoop, add(kLoop, 16), 1, 2);
  s1(script, 7, 2, add(kLoop, 16), add(kLoop, 32), 1, 2);
  loop_override(script, 8, 1, true);
  script[8].in.csr_fire = true;
  script[8].in.csr.write = true;
  script[8].in.csr.addr = 0x008;
  script[8].in.csr.wdata = 0x10;
  loop_final(script, 9, 1, true);
  for (uint64_t cycle = 9; cycle <= 11; cycle++) script[cycle].trace.loop_spec[0] = 1;

  // Block 0 retires after the clear
  commit(script, 12, 0, 0, 0, false, false, false);
  commit(script, 12, 1, 0, 2, false, false, false);
  commit(script, 12, 2, 0, 4, false, true, false);
  script[13].trace.retire_valid = true;
  script[13].trace.retire_id = 0;
  ol::Update& u13 = update(script, 13, kStart);
  u13.slot[0] = branch;
  u13.cond_valid = 1;
  u13.cond_taken = 1;
  u13.meta.btb_hit = true;
  u13.meta.bim_hyst = 0;

  // Block 1's branch is not taken
  ol::Redirect& r15 = redirect(script, 15, 1, kLoopBranch, false, ol::kBrCond, add(kLoop, 8));
  r15.taken = false;
  r15.ctx = ol::Context{3, 0};
  flush(script, 15, ol::kSrcBackend, 1, 8, add(kLoop, 8)).hist_cnt = 1;
  return script;
}

// Back-end redirect pending. An interrupt at parcel 2 of block 0 at kEntry restarts at kLoop in
// cycle 5, and block 0 retires in cycle 11. The S3 of blocks 1 and 2, in cycles 8 and 11, arms
// nothing while the redirect is pending, so block 2 does not lock. Block 3 arms in cycle 12 and
// block 4 locks in cycle 13.
constexpr uint64_t kEntry = kLoop - 0x100;

Script pending_scenario() {
  Script script;
  write_ctrl(script, 0, kLoopCtrl);

  // Interrupt after the first instruction of block 0
  s1(script, 1, 0, kEntry, add(kEntry, 16), 0, 0);
  final_pred(script, 4, 0, kEntry);
  ol::Redirect& r5 = redirect(script, 5, 0, 2, false, ol::kBrNone, kLoop);
  r5.taken = false;
  r5.cut_before = true;
  r5.cause = ol::kCauseTrap;
  r5.ctx = ol::Context{3, 0};
  flush(script, 5, ol::kSrcBackend, 0, 2, kLoop);

  // Loop blocks from the arrays while block 0 waits to retire
  s1(script, 6, 1, kLoop, add(kLoop, 16), 0, 0);
  s1(script, 7, 2, add(kLoop, 16), add(kLoop, 32), 0, 0);
  loop_override(script, 8, 1, true);
  const uint64_t ghist[] = {1, 3, 7, 0xF};
  const uint16_t path[] = {2, 0xA, 0x2A, 0xAA};
  for (uint8_t k = 0; k < 4; k++) {
    s1(script, 9 + k, uint8_t(2 + k), kLoop, kLoop, ghist[k], path[k], true, 1, 1);
  }
  loop_final(script, 9, 1, true);
  loop_final(script, 12, 2, true);
  loop_final(script, 13, 3, true);
  commit(script, 10, 0, 0, 0, false, false, true);
  script[11].trace.retire_valid = true;
  script[11].trace.retire_id = 0;

  // Block 4 locks, and block 5 is replayed
  loop_override(script, 13, 4, true);
  s1(script, 14, 5, kLoop, kLoop, 0xF, 0xAA, false, 1, 1);
  script[14].trace.s1_replay = true;
  loop_final(script, 14, 4, true);
  loop_final(script, 17, 5, true);
  for (uint64_t cycle = 9; cycle <= kLastCycle; cycle++) {
    script[cycle].trace.loop_spec[0] = uint16_t(cycle < 12 ? 1 : cycle < 15 ? cycle - 10 : cycle < 17 ? 4 : 5);
  }
  return script;
}

int loop_buffer_cases() {
  const std::vector<Mutant> mutants = {
      {"lock without its override", 6, [](Cycle& c) { c.trace.flush = ol::Flush{}; }},
      {"S1 after the lock override", 6,
       [](Cycle& c) {
         c.trace.s1_valid = true;
         c.trace.s1_id = 2;
         c.trace.s1_pc = kLoop;
       }},
      {"replayed block not marked", 7, [](Cycle& c) { c.trace.s1_replay = false; }},
      {"replayed block reads the micro-BTB", 7, [](Cycle& c) { c.trace.s1_ubtb_hit = true; }},
      {"closing block replayed at the trip count", 8, [](Cycle& c) {
         c.trace.s1_replay = true;
         c.trace.s1_ubtb_hit = false;
       }},
      {"exit not predicted after the replay", 10, [](Cycle& c) { c.trace.flush = ol::Flush{}; }},
  };
  int failures = run_mutants(
      "scenario with a loop-buffer lock, a replay and the exit",
      [] { return loop_buffer_scenario(LoopVariant::kBase); }, nullptr, mutants, kLoop,
      kBlockChecks, preload_loop());

  const std::vector<Mutant> retire_mutants = {
      {"replayed block left the loop count alone", 17,
       [](Cycle& c) { c.trace.loop_spec[0] = 2; }},
      {"update of a replayed block", 15,
       [](Cycle& c) {
         c.trace.upd_commit_valid = true;
         c.trace.upd_commit = ol::Update{};
         c.trace.upd_commit.start = kLoop;
         c.trace.upd_commit.slot[0] = loop_slot();
         c.trace.upd_commit.cond_valid = 1;
         c.trace.upd_commit.cond_taken = 1;
       }},
      {"exit missed after the replayed training", 19,
       [](Cycle& c) { c.trace.flush = ol::Flush{}; }},
  };
  const std::vector<Mutant> pending_mutants = {
      {"lock armed while a redirect is pending", 11,
       [](Cycle& c) {
         Script lock;
         loop_override(lock, 0, 2, true);
         c.trace.flush = lock[0].trace.flush;
       }},
      {"lock armed in the retire cycle", 12,
       [](Cycle& c) {
         Script lock;
         loop_override(lock, 0, 3, true);
         c.trace.flush = lock[0].trace.flush;
       }},
      {"no lock after the retire", 13, [](Cycle& c) { c.trace.flush = ol::Flush{}; }},
      {"block after the lock not replayed", 14, [](Cycle& c) { c.trace.s1_replay = false; }},
  };
  failures += run_mutants(
      "scenario with a lock refused while a back-end redirect is pending",
      pending_scenario, nullptr, pending_mutants, kEntry, kBlockChecks, preload_loop(20));

  failures += run_mutants(
      "scenario with replayed blocks retiring",
      [] { return loop_buffer_scenario(LoopVariant::kTrain); }, nullptr, retire_mutants, kLoop,
      kBlockChecks, preload_loop());

  const std::vector<Mutant> two_block_mutants = {
      {"recording replayed out of order", 9, [](Cycle& c) { c.trace.s1_pc = kClose; }},
      {"first recorded block not replayed", 9, [](Cycle& c) { c.trace.s1_replay = false; }},
      {"second iteration not replayed", 11, [](Cycle& c) { c.trace.s1_replay = false; }},
      {"closing block replayed at the trip count", 12,
       [](Cycle& c) {
         c.trace.s1_replay = true;
         c.trace.s1_ubtb_hit = false;
       }},
  };
  failures += run_mutants("scenario with a two-block loop in the loop buffer",
                          [] { return two_block_scenario(false); }, nullptr, two_block_mutants,
                          kBody, kBlockChecks, preload_two_blocks());
  const std::vector<Mutant> redirect_mutants = {
      {"replay after a back-end redirect", 12, [](Cycle& c) { c.trace.s1_replay = true; }},
  };
  failures += run_mutants("scenario with a back-end redirect while locked",
                          [] { return two_block_scenario(true); }, nullptr, redirect_mutants,
                          kBody, kBlockChecks, preload_two_blocks());

  const std::vector<Mutant> loop_off_mutants = {
      {"replay after CTRL.LOOP was cleared", 8,
       [](Cycle& c) {
         c.trace.s1_replay = true;
         c.trace.s1_ubtb_hit = false;
       }},
      {"override of a replayed block missing", 9, [](Cycle& c) { c.trace.flush = ol::Flush{}; }},
      {"replay after an override of a replayed block", 10,
       [](Cycle& c) { c.trace.s1_replay = true; }},
  };
  failures += run_mutants(
      "scenario with CTRL.LOOP cleared while locked",
      [] { return loop_buffer_scenario(LoopVariant::kLoopOff); }, nullptr, loop_off_mutants, kLoop,
      kBlockChecks, preload_loop(4));

  const std::vector<Mutant> loop_off_in_s2_mutants = {
      {"override of a block whose S2 saw CTRL.LOOP set", 9,
       [](Cycle& c) {
         c.trace.flush = ol::Flush{};
         c.trace.flush.valid = true;
         c.trace.flush.src = ol::kSrcS3;
         c.trace.flush.id = 2;
         c.trace.flush.cut = 8;
         c.trace.flush.next = add(kLoop, 8);
         c.trace.flush.hist_cnt = 1;
       }},
  };
  failures += run_mutants(
      "scenario with CTRL.LOOP cleared in the S2 cycle of a replayed block",
      [] { return loop_buffer_scenario(LoopVariant::kLoopOffInS2); }, nullptr,
      loop_off_in_s2_mutants, kLoop, kBlockChecks, preload_loop());

  const std::vector<Mutant> unlocked_mutants = {
      {"replay after CTRL.LPBUF was cleared", 8,
       [](Cycle& c) {
         c.trace.s1_replay = true;
         c.trace.s1_ubtb_hit = false;
       }},
  };
  failures += run_mutants(
      "scenario with CTRL.LPBUF cleared while locked",
      [] { return loop_buffer_scenario(LoopVariant::kUnlocked); }, nullptr, unlocked_mutants,
      kLoop, kBlockChecks, preload_loop(4));
  const std::vector<Mutant> ras_off_mutants = {
      {"replay after CTRL.RAS was cleared", 8,
       [](Cycle& c) {
         c.trace.s1_replay = true;
         c.trace.s1_ubtb_hit = false;
       }},
      {"lock on a capture armed by a replayed block", 10,
       [](Cycle& c) {
         Script lock;
         loop_override(lock, 0, 3, true);
         c.trace.flush = lock[0].trace.flush;
       }},
  };
  failures += run_mutants(
      "scenario with CTRL.RAS cleared while locked",
      [] { return loop_buffer_scenario(LoopVariant::kRasOff); }, nullptr, ras_off_mutants,
      kLoop, kBlockChecks, preload_loop(4));
  const std::vector<Mutant> ras_off_in_s2_mutants = {
      {"replayed closing block armed a capture", 10,
       [](Cycle& c) {
         Script lock;
         loop_override(lock, 0, 3, true);
         c.trace.flush = lock[0].trace.flush;
       }},
      {"lock missing after the first block from the arrays", 12,
       [](Cycle& c) { c.trace.flush = ol::Flush{}; }},
      {"block after the new lock not replayed", 13, [](Cycle& c) { c.trace.s1_replay = false; }},
  };
  failures += run_mutants(
      "scenario with CTRL.RAS cleared in the S2 cycle of a replayed closing block",
      [] { return loop_buffer_scenario(LoopVariant::kRasOffInS2); }, nullptr,
      ras_off_in_s2_mutants, kLoop, kBlockChecks, preload_loop(8));
  const std::vector<Mutant> tage_on_mutants = {
      {"lock ended by a CTRL write that clears no bit", 8,
       [](Cycle& c) {
         c.trace.s1_replay = false;
         c.trace.s1_ubtb_hit = true;
       }},
  };
  failures += run_mutants(
      "scenario with CTRL.TAGE set while locked",
      [] { return loop_buffer_scenario(LoopVariant::kTageOn); }, nullptr, tage_on_mutants,
      kLoop, kBlockChecks, preload_loop(4));
  const std::vector<Mutant> filter_off_mutants = {
      {"lock ended by clearing CTRL.FILTER", 8,
       [](Cycle& c) {
         c.trace.s1_replay = false;
         c.trace.s1_ubtb_hit = true;
       }},
  };
  failures += run_mutants(
      "scenario with CTRL.FILTER and CTRL.WAYPRED cleared while locked",
      [] { return loop_buffer_scenario(LoopVariant::kFilterOff); }, nullptr, filter_off_mutants,
      kLoop, kBlockChecks, preload_loop(4));
  const std::vector<Mutant> empty_flush_mutants = {
      {"lock ended by a FLUSH write with no bit", 8,
       [](Cycle& c) {
         c.trace.s1_replay = false;
         c.trace.s1_ubtb_hit = true;
       }},
  };
  failures += run_mutants(
      "scenario with a FLUSH write of no bit while locked",
      [] { return loop_buffer_scenario(LoopVariant::kEmptyFlush); }, nullptr, empty_flush_mutants,
      kLoop, kBlockChecks, preload_loop(4));
  const std::vector<Mutant> flushed_mutants = {
      {"replay after a corrector flush command", 270,
       [](Cycle& c) {
         c.trace.s1_replay = true;
         c.trace.s1_ubtb_hit = false;
       }},
      {"S1 in the clear cycle", 12,
       [](Cycle& c) {
         c.trace.s1_valid = true;
         c.trace.s1_id = 3;
         c.trace.s1_pc = kLoop;
       }},
      {"lock from a capture armed in the drain", 272,
       [](Cycle& c) {
         Script lock;
         loop_override(lock, 0, 3, true);
         c.trace.flush = lock[0].trace.flush;
       }},
  };
  failures += run_mutants(
      "scenario with a corrector flush command while locked",
      [] { return loop_buffer_scenario(LoopVariant::kFlushed); }, nullptr, flushed_mutants,
      kLoop, kBlockChecks, preload_loop(4));

  const std::vector<Mutant> loop_flush_mutants = {
      {"count kept over the loop-table clear", 12, [](Cycle& c) { c.trace.loop_spec[0] = 1; }},
      {"record given again after the clear", 16, [](Cycle& c) { c.trace.loop_spec[0] = 1; }},
  };
  failures += run_mutants("scenario with a loop flush command and a later redirect",
                          loop_flush_scenario, nullptr, loop_flush_mutants, kStart, kBlockChecks,
                          preload_loop_flush());

  const std::vector<Mutant> long_mutants = {
      {"no lock on a body of 72 parcels", 14, [](Cycle& c) { c.trace.flush = ol::Flush{}; }},
      {"first block of the replay fetched", 15, [](Cycle& c) { c.trace.s1_replay = false; }},
  };
  failures += run_mutants("scenario with a loop body of 72 parcels", long_body_scenario, nullptr,
                          long_mutants, kLong, kBlockChecks, preload_long_body());

  const std::vector<Mutant> unclean_mutants = {
      {"lock after a run with a conditional", 12,
       [](Cycle& c) {
         c.trace.s1_valid = false;
         c.trace.flush = ol::Flush{};
         c.trace.flush.valid = true;
         c.trace.flush.src = ol::kSrcS3;
         c.trace.flush.id = 5;
         c.trace.flush.cut = 8;
         c.trace.flush.next = kBody;
         c.trace.flush.hist_cnt = 1;
         c.trace.flush.hist_bits = 1;
         c.trace.flush.path_push = true;
         c.trace.flush.path_bits = 2;
       }},
  };
  failures += run_mutants("scenario with a conditional branch in the loop body",
                          unclean_scenario, nullptr, unclean_mutants, kBody, kBlockChecks,
                          preload_unclean());

  const Image straddling = straddling_loop_image();
  const std::vector<Mutant> straddling_mutants = {
      {"decode redirect of the first replayed block to the next block", 13,
       [](Cycle& c) { c.trace.flush.next = kClose; }},
  };
  failures += run_mutants("scenario with a capture removed by decode", straddling_capture_scenario,
                          &straddling, straddling_mutants, kBody, kBlockChecks,
                          preload_two_blocks());
  const std::vector<Mutant> replay_mutants = {
      {"block after a replayed straddle walked from parcel 0", 16,
       [](Cycle& c) {
         ol::Flush& value = c.trace.flush;
         value = ol::Flush{};
         value.valid = true;
         value.src = ol::kSrcDecode;
         value.id = 7;
         value.cut = 1;
         value.next = kClose;
         value.path_push = true;
       }},
  };
  failures += run_mutants("scenario with a capture that ends in a straddling instruction",
                          straddling_replay_scenario, &straddling, replay_mutants, kBody,
                          kBlockChecks, preload_two_blocks());

  const std::vector<Mutant> disabled_mutants = {
      {"lock with CTRL.LPBUF clear", 6,
       [](Cycle& c) {
         c.trace.s1_valid = false;
         c.trace.flush = ol::Flush{};
         c.trace.flush.valid = true;
         c.trace.flush.src = ol::kSrcS3;
         c.trace.flush.id = 1;
         c.trace.flush.cut = 8;
         c.trace.flush.next = kLoop;
         c.trace.flush.hist_cnt = 1;
         c.trace.flush.hist_bits = 1;
         c.trace.flush.path_push = true;
         c.trace.flush.path_bits = 2;
       }},
      {"replay with CTRL.LPBUF clear", 7,
       [](Cycle& c) {
         c.trace.s1_replay = true;
         c.trace.s1_ubtb_hit = false;
       }},
  };
  failures += run_mutants(
      "scenario with the loop buffer disabled",
      [] { return loop_buffer_scenario(LoopVariant::kDisabled); }, nullptr, disabled_mutants,
      kLoop, kBlockChecks, preload_loop());
  const std::vector<Mutant> dropped_mutants = {
      {"loop-buffer decode redirect not whole", 11,
       [](Cycle& c) { c.trace.flush.whole = false; }},
      {"loop-buffer decode redirect to the next block", 11,
       [](Cycle& c) { c.trace.flush.next = add(kLoop, 8); }},
      {"S1 in the cycle after the decode redirect", 12,
       [](Cycle& c) {
         c.trace.s1_valid = true;
         c.trace.s1_id = 2;
         c.trace.s1_pc = kLoop;
       }},
  };
  failures += run_mutants(
      "scenario with a capture that was not kept",
      [] { return loop_buffer_scenario(LoopVariant::kDropped); }, nullptr, dropped_mutants, kLoop,
      kBlockChecks, preload_loop());

  // Refuse the same decode redirect when no fetch fault can occur, because the capture is kept
  std::string error;
  const Preload fault_free = [](ol::OlModel& model) {
    preload_loop()(model);
    model.set_fault_free(true);
  };
  const long refused = run(loop_buffer_scenario(LoopVariant::kDropped), &error, nullptr, kLoop,
                           kBlockChecks, fault_free);
  std::printf("selftest: %-40s %s", "first replayed block not served",
              refused == 11 ? "caught" : "MISSED");
  if (refused >= 0) std::printf(" at cycle %ld", refused);
  std::printf("\n");
  if (refused != 11) {
    if (refused >= 0) std::printf("%s\n", error.c_str());
    failures++;
  }
  return failures;
}

// Clear CTRL.FILTER in every CTRL write of a script, and from cycle 1 on when it writes none in
// cycle 0. Nothing in cycle 0 depends on the bit, because the micro-BTB is still empty.
Script without_filter(Script script) {
  bool written = false;
  for (auto& entry : script) {
    Inputs& in = entry.second.in;
    if (in.csr_fire && in.csr.write && in.csr.addr == 0x000) {
      in.csr.wdata &= ~uint64_t(0x100);
      written |= entry.first == 0;
    }
  }
  if (!written) write_ctrl(script, 0, 0x2FF);
  return script;
}

// The filtered touch scenario with the BTB copy of kSameSet turned, by backdoor, into a jump that
// the micro-BTB entry does not hold. The filtered hit of cycle 25 must still predict from the
// entry, in both settings, because the prediction never uses a filtered read. The jump keeps
// the tag of kSameSet, so kStart still misses way 1 later.
Script unused_read_scenario(bool filter) {
  Script script = filter ? filtered_touch_scenario() : without_filter(filtered_touch_scenario());
  script[24].backdoor = [](ol::OlModel& model) {
    ol::BtbEntry jump = empty_entry(kSameSet);
    jump.slot[0].valid = true;
    jump.slot[0].pos = 4;
    jump.slot[0].kind = ol::kBrJal;
    jump.slot[0].offset = uint32_t(kOtherSet & 0xFFFFF);
    model.load_btb(ol::btb_set_of(kSameSet), 1, jump);
  };
  return script;
}

// Lookup filtering changes no prediction, metadata or training, so every scenario below must
// give the same trace with CTRL.FILTER clear
int filter_cases() {
  int failures = 0;
  const std::vector<Mutant> predictor_mutants = {
      {"corrector read without a low-confidence branch", 3,
       [](Cycle& c) { c.trace.final_meta.sc.read = true; }},
      {"indirect read without an indirect slot", 3,
       [](Cycle& c) { c.trace.final_meta.itt.read = true; }},
  };
  failures += run_mutants("predictor scenario with filtering off",
                          [] { return without_filter(predictor_scenario()); }, nullptr,
                          predictor_mutants, kStart, ol::kCheckAll);

  const std::vector<Mutant> indirect_mutants = {
      {"bimodal read on a micro-BTB hit without a conditional", 30,
       [](Cycle& c) { c.trace.upd_commit.meta.bim_hyst = 3; }},
  };
  failures += run_mutants("indirect-table scenario with filtering off",
                          [] { return without_filter(indirect_scenario()); }, nullptr,
                          indirect_mutants);

  const std::vector<Mutant> touch_mutants = {
      {"micro-BTB hit read the most recently used way", 26,
       [](Cycle& c) { c.trace.s2_way_hold = true; }},
      {"micro-BTB hit with filtering off left the tree alone", 31,
       [](Cycle& c) { c.trace.s2_way_hold = false; }},
  };
  failures += run_mutants("micro-BTB hit of another way with filtering off",
                          [] { return without_filter(filtered_touch_scenario()); }, nullptr,
                          touch_mutants, kStart, kBlockChecks, preload_empty(kSameSet, 1));
  failures += run_mutants(
      "micro-BTB hit with a write offered to its set, with filtering off",
      [] { return without_filter(offered_write_scenario(0x11E, false)); }, nullptr, {}, kStart,
      kBlockChecks, preload_empty(kSameSet, 1));
  failures += run_mutants(
      "micro-BTB copy kept until a later set write, with filtering off",
      [] { return without_filter(inclusion_scenario(kSameSet, 12, true)); }, nullptr, {}, kStart,
      kBlockChecks, preload_empty(kSameSet, 1));
  failures += run_mutants(
      "loop-buffer lock with filtering off",
      [] { return without_filter(loop_buffer_scenario(LoopVariant::kTrain)); }, nullptr, {},
      kLoop, kBlockChecks, preload_loop());
  // Check that neither setting predicts from the read of a filtered hit
  const std::vector<Mutant> unused_mutants = {
      {"filtered hit predicted from its BTB read", 28,
       [](Cycle& c) {
         ol::Pred& pred = c.trace.final_pred;
         pred.len = 6;
         pred.taken = true;
         pred.tslot = 0;
         pred.slot[0] = ol::SlotInfo{true, 4, ol::kBrJal, false, kOtherSet};
         pred.next = kOtherSet;
       }},
  };
  for (const bool filter : {true, false}) {
    const std::string title = std::string("micro-BTB hit whose BTB read differs, filtering ") +
                              (filter ? "on" : "off");
    failures += run_mutants(
        title.c_str(), [filter] { return unused_read_scenario(filter); }, nullptr,
        unused_mutants, kStart, kBlockChecks, preload_empty(kSameSet, 1));
  }
  failures += run_mutants("two-block loop with filtering off",
                          [] { return without_filter(two_block_scenario(false)); }, nullptr, {},
                          kBody, kBlockChecks, preload_two_blocks());
  return failures;
}

}  // namespace

int main() {
  int failures = 0;

  // Learned branch, S3 override, micro-BTB hit and a whole-block flush
  const std::vector<Mutant> mutants = {
      {"S1 history misses the redirect bit", 8, [](Cycle& c) { c.trace.s1_ghist[0] = 0; }},
      {"S1 start", 8, [](Cycle& c) { c.trace.s1_pc = add(kTarget, 1); }},
      {"back-end flush history bit", 6, [](Cycle& c) { c.trace.flush.hist_bits = 0; }},
      {"back-end flush cut", 6, [](Cycle& c) { c.trace.flush.cut = 5; }},
      {"resolution of a block not in flight", 6, [](Cycle& c) { c.in.resolve[1].id = 9; }},
      {"BTB write way", 8, [](Cycle& c) { c.trace.btb_wr_way = 1; }},
      {"BTB write offset", 15, [](Cycle& c) { c.trace.btb_wr_entry.slot[0].offset = 0x91B; }},
      {"commit update new position", 7, [](Cycle& c) { c.trace.upd_commit.new_pos = 5; }},
      {"commit update missing", 7, [](Cycle& c) { c.trace.upd_commit_valid = false; }, 8},
      {"S3 override missing", 16, [](Cycle& c) { c.trace.flush = ol::Flush{}; }},
      {"S3 override cut", 16, [](Cycle& c) { c.trace.flush.cut = 15; }},
      {"final prediction next", 17, [](Cycle& c) { c.trace.final_pred.next = 0; }},
      {"final prediction slot", 17, [](Cycle& c) { c.trace.final_pred.slot[0].pos = 2; }},
      {"bimodal hysteresis", 21, [](Cycle& c) { c.trace.bim_wr_hyst = 0xFF; }},
      {"micro-BTB hit missing", 24, [](Cycle& c) { c.trace.s1_ubtb_hit = false; }},
      {"retire out of order", 23, [](Cycle& c) { c.trace.retire_id = 4; }},
      {"whole-block flush flag", 28, [](Cycle& c) { c.trace.flush.whole = false; }},
      {"block ID after a whole-block flush", 30, [](Cycle& c) { c.trace.s1_id = 5; }},
      {"S1 in the cycle after a redirect", 13,
       [](Cycle& c) {
         c.trace.s1_valid = true;
         c.trace.s1_id = 2;
         c.trace.s1_pc = kStart;
       }},
  };
  failures += run_mutants("scenario with a learned branch, an S3 override and a micro-BTB hit",
                          scenario, nullptr, mutants);

  // Decode redirect of an unpredicted JAL
  const Image image = decode_image();
  const std::vector<Mutant> decode_mutants = {
      {"decode flush cut", 5, [](Cycle& c) { c.trace.flush.cut = 3; }},
      {"decode flush next", 5, [](Cycle& c) { c.trace.flush.next = kTarget; }},
      {"decode update target", 5, [](Cycle& c) { c.trace.upd_decode.new_target = kTarget; }},
      {"decode redirect missing", 5,
       [](Cycle& c) {
         c.trace.flush = ol::Flush{};
         c.trace.upd_decode_valid = false;
       },
       6},
  };
  failures += run_mutants("scenario with a decode redirect of an unpredicted jump",
                          decode_scenario, &image, decode_mutants);

  // Block that holds only the carried half of an instruction
  const Image carried = straddle_image();
  const std::vector<Mutant> carried_mutants = {
      {"whole flag of a carried-half decode flush", 11,
       [](Cycle& c) { c.trace.flush.whole = false; }},
      {"next of a carried-half decode flush", 11,
       [](Cycle& c) { c.trace.flush.next = add(kStart, 16); }},
      {"block ID after a whole decode flush", 13, [](Cycle& c) { c.trace.s1_id = 3; }},
  };
  failures += run_mutants("scenario with a block that holds only a carried half",
                          [] { return learned_jump_scenario(true); }, &carried, carried_mutants,
                          add(kStart, 16));

  // Incomplete instruction that holds the predicted slot
  const Image nop = nop_image();
  const std::vector<Mutant> nop_mutants = {
      {"rule 4 applied before rule 3", 11,
       [](Cycle& c) {
         c.trace.flush.cut = 0;
         c.trace.flush.whole = true;
         c.trace.flush.next = add(kStart, 16);
       }},
  };
  failures += run_mutants("scenario with a slot inside a 32-bit instruction",
                          [] { return learned_jump_scenario(false); }, &nop, nop_mutants,
                          add(kStart, 16));

  // 32-bit JAL of the slot's kind and target where a 16-bit one was learned
  const Image alias = alias_image();
  const std::vector<Mutant> alias_mutants = {
      {"rule 3 blind to the slot size", 16, [](Cycle& c) { c.trace.flush = ol::Flush{}; }, 18},
      {"rule 1 applied to a JAL of the slot", 16,
       [](Cycle& c) {
         c.trace.flush.cut = 2;
         c.trace.flush.next = kAlias;
         c.trace.flush.path_push = true;
       }},
  };
  failures += run_mutants("scenario with a JAL of another size than its slot", alias_scenario,
                          &alias, alias_mutants, kAliasHome);

  // Far slot dropped for its context
  const std::vector<Mutant> far_mutants = {
      {"far slot of another context kept", 116,
       [](Cycle& c) { c.trace.flush.next = far_start(1); }},
      {"slot 1 left in place", 117,
       [](Cycle& c) {
         c.trace.final_pred.slot[1] = c.trace.final_pred.slot[0];
         c.trace.final_pred.slot[0] = ol::SlotInfo{};
         c.trace.final_pred.tslot = 1;
       }},
      {"region entry reused under its old context", 102,
       [](Cycle& c) { c.trace.btb_wr_entry.slot[0].region = 0; }},
  };
  failures += run_mutants("scenario with a far slot dropped for its context", far_slot_scenario,
                          nullptr, far_mutants, kFarHome);

  // Return-stack flush command around a decode redirect of a return
  const Image ras = ras_image();
  const std::vector<Mutant> ras_during_mutants = {
      {"return popped from before the clear", 17,
       [](Cycle& c) { c.trace.upd_decode.new_target = add(kRasCall, 2); }},
      {"pointer kept over the clear", 22, [](Cycle& c) { c.trace.final_ras_ptr = 1; }},
  };
  failures += run_mutants("scenario with a return redirected in the return-stack clear cycle",
                          [] { return ras_flush_scenario(false); }, &ras, ras_during_mutants,
                          kRasFirst);
  const std::vector<Mutant> ras_after_mutants = {
      {"return popped from before the clear", 18,
       [](Cycle& c) { c.trace.upd_decode.new_target = add(kRasCall, 2); }},
      {"pointer of a later restore lost", 23, [](Cycle& c) { c.trace.final_ras_ptr = 0; }},
  };
  failures += run_mutants("scenario with a return redirected after the return-stack clear",
                          [] { return ras_flush_scenario(true); }, &ras, ras_after_mutants,
                          kRasFirst);

  // Return predicted at S1 right behind its call
  const std::vector<Mutant> near_mutants = {
      {"S1 return from the stack as S3 leaves it", 10, [](Cycle& c) { c.trace.s1_next = 0; }},
  };
  failures += run_mutants("scenario with a return at S1 behind its call in S2",
                          near_return_scenario, nullptr, near_mutants, kNearCall, kBlockChecks,
                          preload_near());

  // Flush command and disabled BTB
  const std::vector<Mutant> flush_mutants = {
      {"S1 while a flush command holds it", 6,
       [](Cycle& c) {
         c.trace.s1_valid = true;
         c.trace.s1_id = 1;
         c.trace.s1_pc = kTarget;
       }},
      {"BTB write of a discarded update", 8,
       [](Cycle& c) {
         c.trace.btb_wr_valid = true;
         c.trace.btb_wr_set = 0x11E;
       }},
      {"S1 in the clear cycle", 7,
       [](Cycle& c) {
         c.trace.s1_valid = true;
         c.trace.s1_id = 1;
         c.trace.s1_pc = kTarget;
       }},
      {"history cleared by an array flush", 270, [](Cycle& c) { c.trace.s1_ghist[0] = 0; }},
  };
  failures += run_mutants("scenario with a BTB flush command after a learned branch",
                          [] { return csr_scenario(true); }, nullptr, flush_mutants);
  const std::vector<Mutant> disable_mutants = {
      {"BTB write while the BTB is disabled", 7,
       [](Cycle& c) {
         c.trace.btb_wr_valid = true;
         c.trace.btb_wr_set = 0x11E;
       }},
  };
  failures += run_mutants("scenario with the BTB disabled after a learned branch",
                          [] { return csr_scenario(false); }, nullptr, disable_mutants);

  // Micro-BTB inclusion of the BTB
  failures += inclusion_cases();

  // Loop buffer sequencing
  failures += loop_buffer_cases();

  // Lookup filtering off
  failures += filter_cases();

  // Predictor structures, case by case
  std::printf("selftest: hand-worked predictor cases\n");
  failures += tage_cases();
  failures += loop_cases();
  failures += corrector_cases();
  failures += indirect_cases();

  // Predictor reads, metadata and training writes with every check on
  const std::vector<Mutant> predictor_mutants = {
      {"final metadata row", 15, [](Cycle& c) { c.trace.final_meta.tage.row[2] ^= 1; }},
      {"final metadata corrector use", 15, [](Cycle& c) { c.trace.final_meta.sc.used = 0; }},
      {"final metadata tagged hit", 9, [](Cycle& c) { c.trace.final_meta.tage.hit[0][4] = true; }},
      {"commit update TAGE direction", 17, [](Cycle& c) { c.trace.upd_commit.meta.tage_dir = 1; }},
      {"commit update indirect target", 12,
       [](Cycle& c) { c.trace.upd_commit.ind_target = kTarget; }},
      {"tagged-table write counter", 18,
       [](Cycle& c) { c.trace.tage_wr_data[0].entry[0].ctr = 3; }},
      {"tagged-table write in the wrong table", 18,
       [](Cycle& c) {
         c.trace.tage_wr_valid[0] = false;
         c.trace.tage_wr_valid[1] = true;
         c.trace.tage_wr_row[1] = kTageRow;
         c.trace.tage_wr_data[1] = c.trace.tage_wr_data[0];
       }},
      {"aging write before the count wrapped", 19,
       [](Cycle& c) {
         c.trace.tage_wr_valid[3] = true;
         c.trace.tage_wr_aging[3] = true;
         c.trace.tage_wr_row[3] = 5;
         c.trace.tage_wr_data[3] = ol::TageLine{{ol::TageEntry{0, 3, 0}, ol::TageEntry{0, 3, 0}}};
       }},
      {"silent completion of a changed row", 18,
       [](Cycle& c) {
         c.trace.tage_wr_valid[0] = false;
         c.trace.tage_silent[0] = true;
       }},
      {"silent completion in a table with no work", 18,
       [](Cycle& c) { c.trace.tage_silent[3] = true; }},
      {"write in a table with no work", 18,
       [](Cycle& c) {
         c.trace.tage_wr_valid[2] = true;
         c.trace.tage_wr_row[2] = c.trace.tage_wr_row[0];
         c.trace.tage_wr_data[2] = ol::TageLine{{ol::TageEntry{0, 3, 0}, ol::TageEntry{0, 3, 0}}};
       }},
      {"silent completion with nothing queued", 19, [](Cycle& c) { c.trace.bim_silent = true; }},
      {"corrector write direction", 19, [](Cycle& c) { c.trace.sc_wr_data = 0xFF; }},
      {"corrector threshold", 20, [](Cycle& c) { c.trace.sc_thr = 17; }},
      {"speculative loop count", 18, [](Cycle& c) { c.trace.loop_spec[0] = 1; }},
      {"S4 override without a reason", 15,
       [](Cycle& c) {
         c.trace.flush = ol::Flush{};
         c.trace.flush.valid = true;
         c.trace.flush.src = ol::kSrcS4;
         c.trace.flush.id = 2;
         c.trace.flush.cut = 16;
         c.trace.flush.next = add(kStart, 16);
         c.trace.flush.hist_cnt = 1;
         c.trace.s1_valid = false;
       }},
  };
  failures += run_mutants("scenario with a TAGE allocation, a corrector read and a loop entry",
                          predictor_scenario, nullptr, predictor_mutants, kStart, ol::kCheckAll);

  // Indirect-table allocation, a miss on another path and an S4 override
  const std::vector<Mutant> indirect_mutants = {
      {"indirect-table write row", 18, [](Cycle& c) { c.trace.itt_wr_row[0] = 0x13; }},
      {"indirect-table write in the wrong table", 18,
       [](Cycle& c) {
         c.trace.itt_wr_valid[0] = false;
         c.trace.itt_wr_valid[1] = true;
         c.trace.itt_wr_row[1] = kIttRow;
         c.trace.itt_wr_data[1] = c.trace.itt_wr_data[0];
       }},
      {"S4 override missing", 34, [](Cycle& c) { c.trace.flush = ol::Flush{}; }},
      {"S4 override next", 34, [](Cycle& c) { c.trace.flush.next = kTarget; }},
      {"S4 override as an S3 override", 34, [](Cycle& c) { c.trace.flush.src = ol::kSrcS3; }},
      {"final prediction with the BTB target", 34,
       [](Cycle& c) { c.trace.final_pred.next = kTarget; }},
      {"S1 in the S4 override cycle", 34,
       [](Cycle& c) {
         c.trace.s1_valid = true;
         c.trace.s1_id = 9;
         c.trace.s1_pc = add(kTarget, 32);
       }},
      {"S1 on the overridden path", 35, [](Cycle& c) { c.trace.s1_pc = kTarget; }},
      {"bimodal read on a filtered hit without a conditional", 30,
       [](Cycle& c) { c.trace.upd_commit.meta.bim_hyst = 3; }},
  };
  failures += run_mutants("scenario with an indirect-table allocation and an S4 override",
                          indirect_scenario, nullptr, indirect_mutants);

  // Correctly predicted indirect jump whose BTB slot holds another target
  const std::vector<Mutant> indirect_hit_mutants = {
      {"new branch for a correct table target", 38,
       [](Cycle& c) {
         ol::Update& value = c.trace.upd_commit;
         value.new_valid = true;
         value.new_pos = 2;
         value.new_kind = ol::kBrIjmp;
         value.new_rvc = true;
         value.new_target = kOtherTarget;
         value.new_taken = true;
       }},
  };
  failures += run_mutants("scenario with a correct indirect-table target", indirect_hit_scenario,
                          nullptr, indirect_hit_mutants);

  std::printf("selftest: %d failed\n", failures);
  return failures == 0 ? 0 : 1;
}
