// Verilated design under test

#include <verilated.h>

#include <cstdio>
#include <vector>

#include "Vtb_top.h"
#include "tb_dut.h"

namespace tb {

namespace {

constexpr int kMetaBits = 347;
constexpr int kTageLineBits = 34;
constexpr int kIttEntryBits = 43;

// Splits a packed struct port into its fields, taking the most significant field first
class FieldReader {
 public:
  template <std::size_t Words>
  FieldReader(const VlWide<Words>& port, int width) : position_(width) {
    for (std::size_t i = 0; i < Words; i++) words_.push_back(port[i]);
  }
  FieldReader(uint64_t port, int width) : position_(width) {
    words_.push_back(uint32_t(port));
    words_.push_back(uint32_t(port >> 32));
  }

  uint64_t take(int width) {
    position_ -= width;
    uint64_t value = 0;
    for (int bit = 0; bit < width; bit++) {
      int at = position_ + bit;
      value |= uint64_t((words_[size_t(at / 32)] >> (at % 32)) & 1) << bit;
    }
    return value;
  }

 private:
  std::vector<uint32_t> words_;
  int position_;
};

// ol_meta_t, whose packed arrays hold their highest index first
void read_meta(FieldReader in, ol::Meta& meta) {
  meta.ubtb_hit = in.take(1) != 0;
  meta.ubtb_idx = uint8_t(in.take(5));
  meta.btb_hit = in.take(1) != 0;
  meta.btb_way = uint8_t(in.take(2));
  meta.bim_pred = uint8_t(in.take(2));
  meta.bim_hyst = uint8_t(in.take(2));
  meta.tage_read = in.take(1) != 0;
  ol::TageMeta& tage = meta.tage;
  for (int t = ol::kTageTables - 1; t >= 0; t--) tage.row[t] = uint16_t(in.take(9));
  for (int t = ol::kTageTables - 1; t >= 0; t--) tage.tag[t] = uint16_t(in.take(12));
  for (int s = 1; s >= 0; s--) {
    for (int t = ol::kTageTables - 1; t >= 0; t--) tage.hit[s][t] = in.take(1) != 0;
  }
  for (int s = 1; s >= 0; s--) {
    for (int t = ol::kTageTables - 1; t >= 0; t--) tage.ctr[s][t] = uint8_t(in.take(3));
  }
  for (int s = 1; s >= 0; s--) {
    for (int t = ol::kTageTables - 1; t >= 0; t--) tage.u[s][t] = uint8_t(in.take(2));
  }
  meta.tage_dir = uint8_t(in.take(2));
  meta.loop.hit = in.take(1) != 0;
  meta.loop.idx = uint8_t(in.take(5));
  meta.loop.slot = uint8_t(in.take(1));
  meta.loop.used = in.take(1) != 0;
  meta.loop.iter = uint16_t(in.take(10));
  meta.sc.read = in.take(1) != 0;
  meta.sc.row = uint8_t(in.take(8));
  meta.sc.used = uint8_t(in.take(2));
  meta.sc.sc_dir = uint8_t(in.take(2));
  meta.sc.reversed = uint8_t(in.take(2));
  ol::IttMeta& itt = meta.itt;
  itt.read = in.take(1) != 0;
  for (int j = ol::kIttTables - 1; j >= 0; j--) itt.row[j] = uint8_t(in.take(8));
  for (int j = ol::kIttTables - 1; j >= 0; j--) itt.tag[j] = uint16_t(in.take(10));
  itt.hit = uint8_t(in.take(3));
  itt.u = uint8_t(in.take(3));
  itt.used = in.take(1) != 0;
  itt.target = in.take(38);
}

void read_tage_line(FieldReader& in, ol::TageLine& line) {
  for (int s = 1; s >= 0; s--) {
    line.entry[s].tag = uint16_t(in.take(12));
    line.entry[s].ctr = uint8_t(in.take(3));
    line.entry[s].u = uint8_t(in.take(2));
  }
}

void read_itt_entry(FieldReader& in, ol::IttEntry& entry) {
  entry.valid = in.take(1) != 0;
  entry.tag = uint16_t(in.take(10));
  entry.ctx = uint8_t(in.take(4));
  entry.target = uint32_t(in.take(25));
  entry.conf = uint8_t(in.take(2));
  entry.u = in.take(1) != 0;
}

class RtlDut : public Dut {
 public:
  RtlDut(int argc, char** argv, uint64_t seed) {
    context_.reset(new VerilatedContext);
    context_->randReset(2);
    context_->randSeed(int(seed & 0x7fffffff));
    context_->commandArgs(argc, argv);
    context_->fatalOnError(false);
    top_.reset(new Vtb_top(context_.get(), "top"));
    top_->clk_i = 0;
#ifdef OL_NETLIST
    // Say so in the log, because this build has none of the checkers bound into the RTL
    std::printf("harness: synthesized netlist, checked at its ports and trace port only\n");
#endif
  }

  const DutOutputs& evaluate(const DutInputs& in) override {
    Vtb_top& top = *top_;
    top.clk_i = 0;
    top.rst_ni = in.rst_n;
    top.reset_pc_i = in.reset_pc;

    // Drive the redirect
    top.redir_valid_i = in.redir_valid;
    top.redir_id_i = in.redir.id;
    top.redir_off_i = in.redir.off;
    top.redir_rvc_i = in.redir.rvc;
    top.redir_kind_i = in.redir.kind;
    top.redir_taken_i = in.redir.taken;
    top.redir_cut_before_i = in.redir.cut_before;
    top.redir_target_i = in.redir.target;
    top.redir_cause_i = in.redir.cause;
    top.redir_priv_i = in.redir.ctx.priv;
    top.redir_asid_i = in.redir.ctx.asid;

    // Drive the resolutions
    top.resolve0_valid_i = in.resolve_valid[0];
    top.resolve0_id_i = in.resolve[0].id;
    top.resolve0_off_i = in.resolve[0].off;
    top.resolve0_rvc_i = in.resolve[0].rvc;
    top.resolve0_kind_i = in.resolve[0].kind;
    top.resolve0_taken_i = in.resolve[0].taken;
    top.resolve0_target_i = in.resolve[0].target;
    top.resolve1_valid_i = in.resolve_valid[1];
    top.resolve1_id_i = in.resolve[1].id;
    top.resolve1_off_i = in.resolve[1].off;
    top.resolve1_rvc_i = in.resolve[1].rvc;
    top.resolve1_kind_i = in.resolve[1].kind;
    top.resolve1_taken_i = in.resolve[1].taken;
    top.resolve1_target_i = in.resolve[1].target;

    // Drive the commit lanes
    top.commit0_valid_i = in.commit_valid[0];
    top.commit0_id_i = in.commit[0].id;
    top.commit0_off_i = in.commit[0].off;
    top.commit0_rvc_i = in.commit[0].rvc;
    top.commit0_branch_i = in.commit[0].branch;
    top.commit0_last_i = in.commit[0].last;
    top.commit1_valid_i = in.commit_valid[1];
    top.commit1_id_i = in.commit[1].id;
    top.commit1_off_i = in.commit[1].off;
    top.commit1_rvc_i = in.commit[1].rvc;
    top.commit1_branch_i = in.commit[1].branch;
    top.commit1_last_i = in.commit[1].last;
    top.commit2_valid_i = in.commit_valid[2];
    top.commit2_id_i = in.commit[2].id;
    top.commit2_off_i = in.commit[2].off;
    top.commit2_rvc_i = in.commit[2].rvc;
    top.commit2_branch_i = in.commit[2].branch;
    top.commit2_last_i = in.commit[2].last;
    top.commit3_valid_i = in.commit_valid[3];
    top.commit3_id_i = in.commit[3].id;
    top.commit3_off_i = in.commit[3].off;
    top.commit3_rvc_i = in.commit[3].rvc;
    top.commit3_branch_i = in.commit[3].branch;
    top.commit3_last_i = in.commit[3].last;

    // Drive the fetch side
    top.fetch_req_ready_i = in.fetch_req_ready;
    top.fetch_rsp_valid_i = in.fetch_rsp_valid;
    uint64_t words[4] = {0, 0, 0, 0};
    for (int i = 0; i < 16; i++) words[i / 4] |= uint64_t(in.parcels[i]) << (16 * (i % 4));
    top.fetch_rsp_parcels0_i = words[0];
    top.fetch_rsp_parcels1_i = words[1];
    top.fetch_rsp_parcels2_i = words[2];
    top.fetch_rsp_parcels3_i = words[3];
    top.fetch_rsp_err_i = in.fetch_err;
    top.fetch_rsp_err_parcel_i = in.fetch_err_parcel;
    top.prefetch_ready_i = in.prefetch_ready;

    // Drive decode and the CSR port
    top.dec_ready_i = in.dec_ready;
    top.csr_req_valid_i = in.csr_req_valid;
    top.csr_req_write_i = in.csr_req.write;
    top.csr_req_addr_i = in.csr_req.addr;
    top.csr_req_wdata_i = in.csr_req.wdata;
    top.csr_rsp_ready_i = in.csr_rsp_ready;

    top.eval();
    read_outputs();
    return out_;
  }

  void tick() override {
    top_->clk_i = 1;
    top_->eval();
    context_->timeInc(1);
    top_->clk_i = 0;
    top_->eval();
    context_->timeInc(1);
  }

  void finish() override { top_->final(); }

  bool assertion_failed() const override { return context_->gotError(); }

 private:
  void read_outputs() {
    const Vtb_top& top = *top_;
    DutOutputs& out = out_;
    out.redir_ready = top.redir_ready_o;
    out.resolve_ready = top.resolve_ready_o;
    out.commit_ready = top.commit_ready_o;
    out.fetch_req_valid = top.fetch_req_valid_o;
    out.fetch_req_pc = top.fetch_req_pc_o;
    out.fetch_req_id = top.fetch_req_id_o;
    out.fetch_kill = top.fetch_kill_o;
    out.fetch_rsp_ready = top.fetch_rsp_ready_o;
    out.prefetch_valid = top.prefetch_valid_o;
    out.prefetch_pc = top.prefetch_pc_o;
    read_lane(0, top.dec0_valid_o, top.dec0_insn_o, top.dec0_pc_o, top.dec0_id_o, top.dec0_off_o,
              top.dec0_rvc_o, top.dec0_last_o, top.dec0_pred_taken_o, top.dec0_pred_target_o,
              top.dec0_fault_o);
    read_lane(1, top.dec1_valid_o, top.dec1_insn_o, top.dec1_pc_o, top.dec1_id_o, top.dec1_off_o,
              top.dec1_rvc_o, top.dec1_last_o, top.dec1_pred_taken_o, top.dec1_pred_target_o,
              top.dec1_fault_o);
    read_lane(2, top.dec2_valid_o, top.dec2_insn_o, top.dec2_pc_o, top.dec2_id_o, top.dec2_off_o,
              top.dec2_rvc_o, top.dec2_last_o, top.dec2_pred_taken_o, top.dec2_pred_target_o,
              top.dec2_fault_o);
    read_lane(3, top.dec3_valid_o, top.dec3_insn_o, top.dec3_pc_o, top.dec3_id_o, top.dec3_off_o,
              top.dec3_rvc_o, top.dec3_last_o, top.dec3_pred_taken_o, top.dec3_pred_target_o,
              top.dec3_fault_o);
    out.csr_req_ready = top.csr_req_ready_o;
    out.csr_rsp_valid = top.csr_rsp_valid_o;
    out.csr_rdata = top.csr_rsp_rdata_o;
    out.csr_err = top.csr_rsp_err_o;
    read_trace(top, out.trace);
  }

  void read_lane(int lane, bool valid, uint32_t insn, uint64_t pc, uint8_t id, uint8_t off, bool rvc,
                 bool last, bool pred_taken, uint64_t pred_target, bool fault) {
    out_.dec_valid[lane] = valid;
    DecodeLane& dec = out_.dec[lane];
    dec.insn = insn;
    dec.pc = pc;
    dec.id = id;
    dec.off = off;
    dec.rvc = rvc;
    dec.last = last;
    dec.pred_taken = pred_taken;
    dec.pred_target = pred_target;
    dec.fault = fault;
  }

  static void read_trace(const Vtb_top& top, ol::Trace& trace) {
  trace.s1_valid = top.trace_s1_valid_o != 0;
  trace.s1_id = top.trace_s1_id_o;
  trace.s1_pc = top.trace_s1_pc_o;
  trace.s1_ubtb_hit = top.trace_s1_ubtb_hit_o != 0;
  trace.s1_replay = top.trace_s1_replay_o != 0;
  trace.s1_next = top.trace_s1_next_o;
  trace.s1_hist_cnt = top.trace_s1_hist_cnt_o;
  trace.s1_hist_bits = top.trace_s1_hist_bits_o;
  trace.s1_ghist[0] = top.trace_s1_ghist0_o;
  trace.s1_ghist[1] = top.trace_s1_ghist1_o;
  trace.s1_ghist[2] = top.trace_s1_ghist2_o;
  trace.s1_ghist[3] = top.trace_s1_ghist3_o;
  trace.s1_path = top.trace_s1_path_o;
  trace.s2_way_hold = top.trace_s2_way_hold_o != 0;
  trace.final_valid = top.trace_final_valid_o != 0;
  trace.final_id = top.trace_final_id_o;
  trace.final_pred.start = top.trace_final_pred_start_o;
  trace.final_pred.len = top.trace_final_pred_len_o;
  trace.final_pred.slot[0].valid = top.trace_final_pred_slot0_valid_o != 0;
  trace.final_pred.slot[0].pos = top.trace_final_pred_slot0_pos_o;
  trace.final_pred.slot[0].kind = top.trace_final_pred_slot0_kind_o;
  trace.final_pred.slot[0].rvc = top.trace_final_pred_slot0_rvc_o != 0;
  trace.final_pred.slot[0].target = top.trace_final_pred_slot0_target_o;
  trace.final_pred.slot[1].valid = top.trace_final_pred_slot1_valid_o != 0;
  trace.final_pred.slot[1].pos = top.trace_final_pred_slot1_pos_o;
  trace.final_pred.slot[1].kind = top.trace_final_pred_slot1_kind_o;
  trace.final_pred.slot[1].rvc = top.trace_final_pred_slot1_rvc_o != 0;
  trace.final_pred.slot[1].target = top.trace_final_pred_slot1_target_o;
  trace.final_pred.dir = top.trace_final_pred_dir_o;
  trace.final_pred.taken = top.trace_final_pred_taken_o != 0;
  trace.final_pred.tslot = top.trace_final_pred_tslot_o != 0;
  trace.final_pred.next = top.trace_final_pred_next_o;
  trace.final_pred.hist_cnt = top.trace_final_pred_hist_cnt_o;
  trace.final_pred.hist_bits = top.trace_final_pred_hist_bits_o;
  trace.final_pred.path_push = top.trace_final_pred_path_push_o != 0;
  trace.final_pred.path_bits = top.trace_final_pred_path_bits_o;
  trace.final_pred.ras_op = top.trace_final_pred_ras_op_o;
  trace.final_pred.ras_push = top.trace_final_pred_ras_push_o;
  trace.final_ras_ptr = top.trace_final_ras_ptr_o;
  trace.final_ras_top = top.trace_final_ras_top_o;
  trace.flush.valid = top.trace_flush_valid_o != 0;
  trace.flush.src = top.trace_flush_src_o;
  trace.flush.id = top.trace_flush_id_o;
  trace.flush.cut = top.trace_flush_cut_o;
  trace.flush.whole = top.trace_flush_whole_o != 0;
  trace.flush.next = top.trace_flush_next_o;
  trace.flush.next_from_ras = top.trace_flush_next_from_ras_o != 0;
  trace.flush.hist_cnt = top.trace_flush_hist_cnt_o;
  trace.flush.hist_bits = top.trace_flush_hist_bits_o;
  trace.flush.path_push = top.trace_flush_path_push_o != 0;
  trace.flush.path_bits = top.trace_flush_path_bits_o;
  trace.flush.ras_op = top.trace_flush_ras_op_o;
  trace.flush.ras_push = top.trace_flush_ras_push_o;
  trace.flush.fencei = top.trace_flush_fencei_o != 0;
  trace.upd_commit_valid = top.trace_upd_commit_valid_o != 0;
  trace.upd_commit_drop = top.trace_upd_commit_drop_o != 0;
  trace.upd_commit.src = top.trace_upd_commit_src_o != 0;
  trace.upd_commit.start = top.trace_upd_commit_start_o;
  trace.upd_commit.ctx = top.trace_upd_commit_ctx_o;
  trace.upd_commit.slot[0].valid = top.trace_upd_commit_slot0_valid_o != 0;
  trace.upd_commit.slot[0].pos = top.trace_upd_commit_slot0_pos_o;
  trace.upd_commit.slot[0].kind = top.trace_upd_commit_slot0_kind_o;
  trace.upd_commit.slot[0].rvc = top.trace_upd_commit_slot0_rvc_o != 0;
  trace.upd_commit.slot[0].target = top.trace_upd_commit_slot0_target_o;
  trace.upd_commit.slot[1].valid = top.trace_upd_commit_slot1_valid_o != 0;
  trace.upd_commit.slot[1].pos = top.trace_upd_commit_slot1_pos_o;
  trace.upd_commit.slot[1].kind = top.trace_upd_commit_slot1_kind_o;
  trace.upd_commit.slot[1].rvc = top.trace_upd_commit_slot1_rvc_o != 0;
  trace.upd_commit.slot[1].target = top.trace_upd_commit_slot1_target_o;
  trace.upd_commit.cond_valid = top.trace_upd_commit_cond_valid_o;
  trace.upd_commit.cond_taken = top.trace_upd_commit_cond_taken_o;
  trace.upd_commit.new_valid = top.trace_upd_commit_new_valid_o != 0;
  trace.upd_commit.new_pos = top.trace_upd_commit_new_pos_o;
  trace.upd_commit.new_kind = top.trace_upd_commit_new_kind_o;
  trace.upd_commit.new_rvc = top.trace_upd_commit_new_rvc_o != 0;
  trace.upd_commit.new_target = top.trace_upd_commit_new_target_o;
  trace.upd_commit.new_taken = top.trace_upd_commit_new_taken_o != 0;
  trace.upd_commit.ind_valid = top.trace_upd_commit_ind_valid_o != 0;
  trace.upd_commit.ind_pos = top.trace_upd_commit_ind_pos_o;
  trace.upd_commit.ind_target = top.trace_upd_commit_ind_target_o;
  read_meta(FieldReader(top.trace_upd_commit_meta_o, kMetaBits), trace.upd_commit.meta);
  trace.upd_decode_valid = top.trace_upd_decode_valid_o != 0;
  trace.upd_decode_drop = top.trace_upd_decode_drop_o != 0;
  trace.upd_decode.src = top.trace_upd_decode_src_o != 0;
  trace.upd_decode.start = top.trace_upd_decode_start_o;
  trace.upd_decode.ctx = top.trace_upd_decode_ctx_o;
  trace.upd_decode.slot[0].valid = top.trace_upd_decode_slot0_valid_o != 0;
  trace.upd_decode.slot[0].pos = top.trace_upd_decode_slot0_pos_o;
  trace.upd_decode.slot[0].kind = top.trace_upd_decode_slot0_kind_o;
  trace.upd_decode.slot[0].rvc = top.trace_upd_decode_slot0_rvc_o != 0;
  trace.upd_decode.slot[0].target = top.trace_upd_decode_slot0_target_o;
  trace.upd_decode.slot[1].valid = top.trace_upd_decode_slot1_valid_o != 0;
  trace.upd_decode.slot[1].pos = top.trace_upd_decode_slot1_pos_o;
  trace.upd_decode.slot[1].kind = top.trace_upd_decode_slot1_kind_o;
  trace.upd_decode.slot[1].rvc = top.trace_upd_decode_slot1_rvc_o != 0;
  trace.upd_decode.slot[1].target = top.trace_upd_decode_slot1_target_o;
  trace.upd_decode.cond_valid = top.trace_upd_decode_cond_valid_o;
  trace.upd_decode.cond_taken = top.trace_upd_decode_cond_taken_o;
  trace.upd_decode.new_valid = top.trace_upd_decode_new_valid_o != 0;
  trace.upd_decode.new_pos = top.trace_upd_decode_new_pos_o;
  trace.upd_decode.new_kind = top.trace_upd_decode_new_kind_o;
  trace.upd_decode.new_rvc = top.trace_upd_decode_new_rvc_o != 0;
  trace.upd_decode.new_target = top.trace_upd_decode_new_target_o;
  trace.upd_decode.new_taken = top.trace_upd_decode_new_taken_o != 0;
  trace.upd_decode.ind_valid = top.trace_upd_decode_ind_valid_o != 0;
  trace.upd_decode.ind_pos = top.trace_upd_decode_ind_pos_o;
  trace.upd_decode.ind_target = top.trace_upd_decode_ind_target_o;
  read_meta(FieldReader(top.trace_upd_decode_meta_o, kMetaBits), trace.upd_decode.meta);
  trace.btb_wr_valid = top.trace_btb_wr_valid_o != 0;
  trace.btb_offer_valid = top.trace_btb_offer_valid_o != 0;
  trace.btb_offer_set = top.trace_btb_offer_set_o;
  trace.btb_offer_region = top.trace_btb_offer_region_o != 0;
  trace.btb_wr_set = top.trace_btb_wr_set_o;
  trace.btb_wr_way = top.trace_btb_wr_way_o;
  trace.btb_wr_entry.tag = top.trace_btb_wr_entry_tag_o;
  trace.btb_wr_entry.ctx = top.trace_btb_wr_entry_ctx_o;
  trace.btb_wr_entry.len = top.trace_btb_wr_entry_len_o;
  trace.btb_wr_entry.slot[0].valid = top.trace_btb_wr_entry_slot0_valid_o != 0;
  trace.btb_wr_entry.slot[0].pos = top.trace_btb_wr_entry_slot0_pos_o;
  trace.btb_wr_entry.slot[0].kind = top.trace_btb_wr_entry_slot0_kind_o;
  trace.btb_wr_entry.slot[0].rvc = top.trace_btb_wr_entry_slot0_rvc_o != 0;
  trace.btb_wr_entry.slot[0].offset = top.trace_btb_wr_entry_slot0_offset_o;
  trace.btb_wr_entry.slot[0].far_target = top.trace_btb_wr_entry_slot0_far_target_o != 0;
  trace.btb_wr_entry.slot[0].region = top.trace_btb_wr_entry_slot0_region_o;
  trace.btb_wr_entry.slot[1].valid = top.trace_btb_wr_entry_slot1_valid_o != 0;
  trace.btb_wr_entry.slot[1].pos = top.trace_btb_wr_entry_slot1_pos_o;
  trace.btb_wr_entry.slot[1].kind = top.trace_btb_wr_entry_slot1_kind_o;
  trace.btb_wr_entry.slot[1].rvc = top.trace_btb_wr_entry_slot1_rvc_o != 0;
  trace.btb_wr_entry.slot[1].offset = top.trace_btb_wr_entry_slot1_offset_o;
  trace.btb_wr_entry.slot[1].far_target = top.trace_btb_wr_entry_slot1_far_target_o != 0;
  trace.btb_wr_entry.slot[1].region = top.trace_btb_wr_entry_slot1_region_o;
  trace.bim_wr_valid = top.trace_bim_wr_valid_o != 0;
  trace.bim_wr_row = top.trace_bim_wr_row_o;
  trace.bim_wr_pred = top.trace_bim_wr_pred_o;
  trace.bim_wr_hyst = top.trace_bim_wr_hyst_o;
  trace.retire_valid = top.trace_retire_valid_o != 0;
  trace.retire_id = top.trace_retire_id_o;
  read_predictor_trace(top, trace);
  }

  static void read_predictor_trace(const Vtb_top& top, ol::Trace& trace) {
    read_meta(FieldReader(top.trace_final_meta_o, kMetaBits), trace.final_meta);

    // Tagged-table writes, table 5 in the upper bits
    FieldReader tage_row(top.trace_tage_wr_row_o, ol::kTageTables * 9);
    FieldReader tage_data(top.trace_tage_wr_data_o, ol::kTageTables * kTageLineBits);
    for (int t = ol::kTageTables - 1; t >= 0; t--) {
      trace.tage_wr_valid[t] = (top.trace_tage_wr_valid_o >> t) & 1;
      trace.tage_wr_aging[t] = (top.trace_tage_wr_aging_o >> t) & 1;
      trace.tage_wr_row[t] = uint16_t(tage_row.take(9));
      read_tage_line(tage_data, trace.tage_wr_data[t]);
    }

    // Corrector
    trace.sc_wr_valid = top.trace_sc_wr_valid_o != 0;
    trace.sc_wr_row = top.trace_sc_wr_row_o;
    trace.sc_wr_data = top.trace_sc_wr_data_o;
    trace.sc_thr = top.trace_sc_thr_o;

    // Indirect-table writes
    FieldReader itt_row(top.trace_itt_wr_row_o, ol::kIttTables * 8);
    FieldReader itt_data(top.trace_itt_wr_data_o, ol::kIttTables * kIttEntryBits);
    for (int j = ol::kIttTables - 1; j >= 0; j--) {
      trace.itt_wr_valid[j] = (top.trace_itt_wr_valid_o >> j) & 1;
      trace.itt_wr_row[j] = uint8_t(itt_row.take(8));
      read_itt_entry(itt_data, trace.itt_wr_data[j]);
    }

    // Loop counts, entry 31 in the upper bits
    FieldReader loop(top.trace_loop_spec_o, ol::kLoopEntries * 10);
    for (int e = ol::kLoopEntries - 1; e >= 0; e--) trace.loop_spec[e] = uint16_t(loop.take(10));

    // Silent completions
    trace.bim_silent = top.trace_bim_silent_o != 0;
    for (int t = 0; t < ol::kTageTables; t++) trace.tage_silent[t] = (top.trace_tage_silent_o >> t) & 1;
    trace.sc_silent = top.trace_sc_silent_o != 0;
    for (int j = 0; j < ol::kIttTables; j++) trace.itt_silent[j] = (top.trace_itt_silent_o >> j) & 1;
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_top> top_;
  DutOutputs out_;
};

}  // namespace

std::unique_ptr<Dut> make_rtl_dut(int argc, char** argv, uint64_t seed) {
  return std::unique_ptr<Dut>(new RtlDut(argc, argv, seed));
}

}  // namespace tb
