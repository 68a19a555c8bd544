// Reference model self-test

#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "ol_model.h"

namespace {

using ol::Inputs;
using ol::Trace;

struct Cycle {
  Inputs in;
  Trace trace;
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

ol::BtbSlot& btb_write(Script& script, uint64_t cycle, uint16_t set, uint8_t way) {
  Trace& trace = script[cycle].trace;
  trace.btb_wr_valid = true;
  trace.btb_wr_set = set;
  trace.btb_wr_way = way;
  trace.btb_wr_entry = ol::BtbEntry{};
  trace.btb_wr_entry.tag = 1;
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
  ol::BtbSlot& w8 = btb_write(script, 8, 0x11E, 0);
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
  ol::BtbSlot& w15 = btb_write(script, 15, 0x01F, 0);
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
  ol::BtbSlot& w24 = btb_write(script, 24, 0x12E, 0);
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
  ol::BtbSlot& w6 = btb_write(script, 6, 0x11E, 0);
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

// A jump is learned at the start of the block after kStart. Predecode then finds there either
// only the carried half of the nop, and removes the block whole by rule 5, or the whole nop, an
// incomplete instruction that holds the slot, and keeps it by rule 3.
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
  ol::BtbSlot& w6 = btb_write(script, 6, 0x12E, 0);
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

  // Rule 5 removes the block whole and restarts one parcel on, rule 3 keeps the nop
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

  // Both keep the history
  if (flush_command) {
    s1(script, 7, 1, kTarget, add(kTarget, 16), 1, 2);
    final_pred(script, 10, 1, kTarget);
  } else {
    s1(script, 6, 1, kTarget, add(kTarget, 16), 1, 2);
    final_pred(script, 9, 1, kTarget);
  }
  return script;
}

// Run a script, returning the cycle of the first mismatch or -1
long run(const Script& script, std::string* error, const Image* image = nullptr,
         uint64_t reset_pc = kStart) {
  ol::OlModel model(reset_pc);
  if (image != nullptr) {
    model.set_memory([image](uint64_t pc, uint16_t* parcel) {
      auto found = image->find(pc);
      *parcel = found == image->end() ? 0 : found->second;
      return true;
    });
  }
  for (uint64_t cycle = 0; cycle <= kLastCycle; cycle++) {
    auto found = script.find(cycle);
    Cycle empty;
    const Cycle& now = found == script.end() ? empty : found->second;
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
int run_mutants(const char* title, const std::function<Script()>& make, const Image* image,
                const std::vector<Mutant>& mutants, uint64_t reset_pc = kStart) {
  int failures = 0;
  std::string error;
  std::printf("selftest: %s\n", title);
  long bad = run(make(), &error, image, reset_pc);
  if (bad >= 0) {
    std::printf("selftest: FAIL, the model rejects the correct sequence\n%s\n", error.c_str());
    failures++;
  } else {
    std::printf("selftest: correct sequence accepted\n");
  }
  for (const Mutant& mutant : mutants) {
    Script script = make();
    mutant.apply(script[mutant.cycle]);
    long cycle = run(script, &error, image, reset_pc);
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
  failures += run_mutants("scenario with a slot inside an incomplete instruction",
                          [] { return learned_jump_scenario(false); }, &nop, nop_mutants,
                          add(kStart, 16));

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
      {"history cleared by an array flush", 7, [](Cycle& c) { c.trace.s1_ghist[0] = 0; }},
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

  std::printf("selftest: %d failed\n", failures);
  return failures == 0 ? 0 : 1;
}
