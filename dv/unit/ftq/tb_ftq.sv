// Fetch target queue unit testbench

module tb_ftq;
  import ol_pkg::*;

  localparam int Ids = 2 * FtqEntries;
  // Register files other than the metadata file
  localparam int FtqFileReaders = 8 + ResolvePorts;

  // Scenario knobs, in percent unless named otherwise
  string scenario_name;
  int run_cycles;
  int p_alloc;
  int p_s3;
  int p_s4;
  int p_decode;
  int p_misp;
  int p_trap;
  int p_serial;
  int p_unknown;
  int p_fetch_ready;
  int max_latency;
  int p_rsp_ready;
  int p_deliver;
  int p_commit;
  int p_resolve;
  int p_redirect;
  int p_contiguous;
  int p_replay;
  int exec_delay;
  int reset_at;

  // Clock and DUT ports
  logic clk;
  logic rst_ni;
  logic ready;
  ctx_id_t ctx;
  logic alloc_ready;
  ftq_id_t alloc_id;
  logic alloc_valid;
  ol_pred_t alloc_pred;
  logic s3_valid;
  ftq_id_t s3_id;
  ol_pred_t s3_pred;
  logic final_valid;
  ftq_id_t final_id;
  ol_pred_t final_pred;
  ol_meta_t final_meta;
  ol_flush_t ovr_s3;
  ol_flush_t ovr_s4;
  logic dec_redir_valid;
  ol_redirect_t dec_redir;
  logic dec_redir_ras;
  logic redir_valid;
  ol_redirect_t redir;
  pc_t ras_restore_pc;
  ol_flush_t flush;
  logic [ResolvePorts-1:0] resolve_valid;
  ol_resolve_t [ResolvePorts-1:0] resolve;
  logic [CommitWidth-1:0] commit_valid;
  ol_commit_t [CommitWidth-1:0] commit;
  logic fetch_req_valid;
  logic fetch_req_ready;
  ol_fetch_req_t fetch_req;
  logic fetch_kill;
  logic fetch_rsp_fire;
  ftq_id_t rsp_id;
  logic prefetch_valid;
  logic prefetch_ready;
  ol_prefetch_req_t prefetch;
  ftq_id_t view_id;
  ftq_id_t view_next_id;
  logic view_final;
  ol_pred_t view_pred;
  ctx_id_t view_ctx;
  logic view_next_valid;
  pc_t view_next_start;
  ftq_id_t head;
  logic upd_valid;
  logic upd_replay;
  ol_lpbuf_mark_t alloc_mark;
  ol_lpbuf_mark_t view_mark;
  ol_update_t upd;
  logic retire_valid;
  ftq_id_t retire_id;
  logic [CtxIds-1:0] ctx_in_use;
  logic ev_fetch_req;
  logic ev_override_s3;
  logic ev_override_s4;
  logic ev_misp_decode;
  logic ev_misp_cond;
  logic ev_misp_indirect;
  logic ev_misp_return;
  logic ev_misp_other;
  logic [2:0] ev_commit_insns;

  ol_ftq u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_ni),
      .ready_i           (ready),
      .ctx_i             (ctx),
      .alloc_ready_o     (alloc_ready),
      .alloc_id_o        (alloc_id),
      .alloc_valid_i     (alloc_valid),
      .alloc_pred_i      (alloc_pred),
      .s3_valid_i        (s3_valid),
      .s3_id_i           (s3_id),
      .s3_pred_i         (s3_pred),
      .final_valid_i     (final_valid),
      .final_id_i        (final_id),
      .final_pred_i      (final_pred),
      .final_meta_i      (final_meta),
      .alloc_mark_i      (alloc_mark),
      .s3_mark_i         ('0),
      .ovr_s3_i          (ovr_s3),
      .ovr_s4_i          (ovr_s4),
      .dec_redir_valid_i (dec_redir_valid),
      .dec_redir_i       (dec_redir),
      .dec_redir_ras_i   (dec_redir_ras),
      .redir_valid_i     (redir_valid),
      .redir_i           (redir),
      .ras_restore_pc_i  (ras_restore_pc),
      .redir_flush_o     (),
      .flush_o           (flush),
      .resolve_valid_i   (resolve_valid),
      .resolve_i         (resolve),
      .commit_valid_i    (commit_valid),
      .commit_i          (commit),
      .fetch_req_valid_o (fetch_req_valid),
      .fetch_req_ready_i (fetch_req_ready),
      .fetch_req_o       (fetch_req),
      .fetch_kill_o      (fetch_kill),
      .fetch_rsp_fire_i  (fetch_rsp_fire),
      .rsp_id_o          (rsp_id),
      .prefetch_valid_o  (prefetch_valid),
      .prefetch_ready_i  (prefetch_ready),
      .prefetch_o        (prefetch),
      .view_id_i         (view_id),
      .view_next_id_i    (view_next_id),
      .view_final_o      (view_final),
      .view_pred_o       (view_pred),
      .view_ctx_o        (view_ctx),
      .view_mark_o       (view_mark),
      .view_next_valid_o (view_next_valid),
      .view_next_start_o (view_next_start),
      .head_o            (head),
      .upd_valid_o       (upd_valid),
      .upd_replay_o      (upd_replay),
      .upd_o             (upd),
      .retire_valid_o    (retire_valid),
      .retire_id_o       (retire_id),
      .ctx_in_use_o      (ctx_in_use),
      .ev_fetch_req_o    (ev_fetch_req),
      .ev_override_s3_o  (ev_override_s3),
      .ev_override_s4_o  (ev_override_s4),
      .ev_misp_decode_o  (ev_misp_decode),
      .ev_misp_cond_o    (ev_misp_cond),
      .ev_misp_indirect_o(ev_misp_indirect),
      .ev_misp_return_o  (ev_misp_return),
      .ev_misp_other_o   (ev_misp_other),
      .ev_commit_insns_o (ev_commit_insns)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Model of every block in flight, indexed by block ID
  bit m_live[Ids];
  int m_seq[Ids];
  ol_pred_t m_pred[Ids];
  bit m_tslot_known[Ids];
  bit m_final[Ids];
  ctx_id_t m_ctx[Ids];
  ol_meta_t m_meta[Ids];
  bit m_req[Ids];
  bit m_rsp[Ids];
  bit m_hinted[Ids];
  // Blocks served by the loop buffer, and those the fetch pointer has stepped over
  bit m_replay[Ids];
  bit m_stepped[Ids];
  // Cycles of the last allocation, next-address write and redirect record of each block
  int m_alloc_at[Ids];
  int m_next_at[Ids];
  int m_record_at[Ids];
  int m_ninsn[Ids];
  int m_ioff[Ids][17];
  bit m_irvc[Ids][17];
  br_kind_t m_ikind[Ids][17];
  bit m_cv[Ids][2];
  bit m_ct[Ids][2];
  bit m_tv[Ids];
  bit m_ts[Ids];
  bit m_trvc[Ids];
  pc_t m_tgt[Ids];
  bit m_nv[Ids];
  parcel_t m_npos[Ids];
  br_kind_t m_nkind[Ids];
  bit m_nrvc[Ids];
  pc_t m_ntgt[Ids];
  int m_prog[Ids];
  bit m_done[Ids];
  int m_first[Ids];
  bit m_built[Ids];
  bit m_straddle_out[Ids];
  pc_t m_end_pc[Ids];
  bit any_alloc;
  bit waiting_next;
  bit restart_valid;
  pc_t restart_pc;
  int chain;
  ftq_id_t m_head;
  ftq_id_t m_tail;
  int seq;

  // Prediction pipeline stages (block IDs)
  bit st_valid[2:4];
  ftq_id_t st_id[2:4];
  bit s1_blocked;

  // Instruction cache model
  ftq_id_t cache_id[$];
  int cache_time[$];
  ftq_id_t predec_q[$];

  // Back-end model
  typedef struct packed {
    ftq_id_t         id;
    parcel_t         off;
    logic            rvc;
    br_kind_t        kind;
    logic            last;
    logic            misp;
    logic            serial;
    redirect_cause_t cause;
    logic            taken;
    pc_t             target;
    logic            resolved;
    int              resolved_at;
    logic            redirected;
    int              ready_at;
  } rob_t;
  rob_t rob[$];

  // Pending next address from the return stack
  bit ras_fix_pending;
  ftq_id_t ras_fix_id;

  // Previous cycle's prefetch offer
  bit pf_offered;
  pc_t pf_offered_pc;

  int cycle;
  int n_passed;
  int n_failed;
  int errors;
  int checks;
  int n_retired;
  int n_updates;
  int n_kills;
  int n_hints;
  int n_be;
  int n_de;
  int n_ovr;
  int n_dropped_res;
  int n_latency_checks;
  int cov_multi_done;
  int cov_redirect_commit;
  int cov_whole;
  int cov_empty_retire;
  int cov_indirect_new;
  int cov_indirect_only;
  int cov_indirect_cut;
  int cov_full;
  int cov_older_after_younger;
  int cov_straddle_retire;
  int cov_carried_retire;
  int cov_carried_empty;
  int cov_rule5;
  int cov_rule4;
  int cov_replay_wait;
  int cov_replay_step;
  int cov_replay_retire;
  int cov_fresh_fetch;
  int cov_fresh_hint;
  int cov_fresh_next_start;
  int cov_fresh_view_next;
  int cov_fresh_record;
  // Register file reads of the FTQ, against every file but the metadata file read in every cycle
  longint file_reads;
  longint file_read_cycles;
  bit last_fetch_read;
  int cov_held_unread;
  bit last_be_valid;
  ftq_id_t last_be_id;
  parcel_t last_be_off;
  int latency_alloc_at;
  ftq_id_t latency_id;
  int be_at;

  // Print transfers by field
  function automatic string fmt_flush(ol_flush_t f);
    return $sformatf(
        "{valid %0d src %0d id %0d cut %0d whole %0d next %h ras_next %0d hist %0d:%b path %0d:%b ras %0d:%h fencei %0d}",
        f.valid,
        f.src,
        f.id,
        f.cut,
        f.whole,
        f.next,
        f.next_from_ras,
        f.hist_cnt,
        f.hist_bits,
        f.path_push,
        f.path_bits,
        f.ras_op,
        f.ras_push,
        f.fencei
    );
  endfunction

  function automatic string fmt_slot(slot_info_t slot);
    return
        $sformatf("%0d@%0d k%0d r%0d t%h", slot.valid, slot.pos, slot.kind, slot.rvc, slot.target);
  endfunction

  function automatic string fmt_pred(ol_pred_t p);
    return $sformatf(
        "{start %h len %0d slots [%s, %s] dir %b taken %0d slot %0d next %h hist %0d:%b path %0d:%b ras %0d:%h}",
        p.start,
        p.len,
        fmt_slot(
            p.slot[0]
        ),
        fmt_slot(
            p.slot[1]
        ),
        p.dir,
        p.taken,
        p.tslot,
        p.next,
        p.hist_cnt,
        p.hist_bits,
        p.path_push,
        p.path_bits,
        p.ras_op,
        p.ras_push
    );
  endfunction

  function automatic string fmt_update(ol_update_t u);
    return $sformatf(
        "{start %h ctx %0d slots [%s, %s] cond %b:%b new %0d@%0d k%0d r%0d t%h meta %h}",
        u.start,
        u.ctx,
        fmt_slot(
            u.slot[0]
        ),
        fmt_slot(
            u.slot[1]
        ),
        u.cond_valid,
        u.cond_taken,
        u.new_valid,
        u.new_pos,
        u.new_kind,
        u.new_rvc,
        u.new_target,
        u.meta
    );
  endfunction

  // Report a mismatch
  task automatic fail(string what);
    errors++;
    if (errors <= 20) begin
      $display("  ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      fail(what);
    end
  endtask

  function automatic bit chance(int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  function automatic pc_t random_pc();
    return {6'($urandom), $urandom};
  endfunction

  function automatic ftq_id_t age(ftq_id_t id);
    return id - m_head;
  endfunction

  function automatic int used();
    return int'(ftq_id_t'(m_tail - m_head));
  endfunction

  function automatic bit is_live(ftq_id_t id);
    return int'(age(id)) < used();
  endfunction

  function automatic int size_of(bit rvc);
    return rvc ? 1 : 2;
  endfunction

  function automatic br_kind_t random_kind();
    br_kind_t kinds[6] = '{BR_JAL, BR_CALL, BR_IJMP, BR_ICALL, BR_RET, BR_RETCALL};
    if (chance(50)) begin
      return BR_COND;
    end
    return kinds[$urandom_range(0, 5)];
  endfunction

  // Draw an override with arbitrary payload
  function automatic ol_flush_t random_flush();
    ol_flush_t f;
    f.valid = 1'b1;
    f.src = redirect_src_t'(2'($urandom));
    f.id = ftq_id_t'($urandom);
    f.cut = blk_len_t'($urandom);
    f.whole = 1'b0;
    f.next = random_pc();
    f.next_from_ras = 1'($urandom);
    f.hist_cnt = 2'($urandom);
    f.hist_bits = 2'($urandom);
    f.path_push = 1'($urandom);
    f.path_bits = 2'($urandom);
    f.ras_op = ras_op_t'(2'($urandom));
    f.ras_push = random_pc();
    f.fencei = 1'($urandom);
    return f;
  endfunction

  // Draw a block prediction with up to two slots
  function automatic ol_pred_t random_pred(pc_t start);
    blk_desc_t desc;
    int p;
    int slots;
    int slot_end;
    desc = '0;
    slots = $urandom_range(0, 2);
    p = $urandom_range(0, 6);
    slot_end = 1;
    for (int s = 0; s < 2; s++) begin
      if (s < slots && p <= 15) begin
        desc.slot[s].valid = 1'b1;
        desc.slot[s].pos = parcel_t'(p);
        desc.slot[s].kind = random_kind();
        desc.slot[s].rvc = p == 15 ? 1'b1 : 1'($urandom);
        desc.slot[s].target = random_pc();
        slot_end = p + size_of(desc.slot[s].rvc);
        p = slot_end + $urandom_range(0, 6);
      end
    end
    desc.len = chance(25) ? blk_len_t'($urandom_range(slot_end, 16)) : blk_len_t'(16);
    return predict_block(start, desc, 2'($urandom), random_pc());
  endfunction

  // Lay out the instructions of a final block
  function automatic void build_insns(ftq_id_t id);
    ol_pred_t pred;
    int p;
    int n;
    pred = m_pred[id];
    m_first[id] = m_built[id-1'b1] && m_straddle_out[id-1'b1] && m_end_pc[id-1'b1] == pred.start ?
        1 : 0;
    p = m_first[id];
    n = 0;
    while (p < int'(pred.len)) begin
      int hit;
      bit rvc;
      br_kind_t kind;
      hit = -1;
      for (int s = 0; s < 2; s++) begin
        if (pred.slot[s].valid && int'(pred.slot[s].pos) == p) begin
          hit = s;
        end
      end
      if (hit >= 0) begin
        kind = pred.slot[hit].kind;
        rvc  = pred.slot[hit].rvc;
      end else begin
        bit next_is_slot;
        next_is_slot = 1'b0;
        for (int s = 0; s < 2; s++) begin
          if (pred.slot[s].valid && int'(pred.slot[s].pos) == p + 1) begin
            next_is_slot = 1'b1;
          end
        end
        kind = chance(p_unknown) ? random_kind() : BR_NONE;
        rvc  = 1'($urandom);
        if (!rvc && (next_is_slot || (p + 2 > int'(pred.len) && p != 15))) begin
          rvc = 1'b1;
        end
      end
      m_ioff[id][n]  = p;
      m_irvc[id][n]  = rvc;
      m_ikind[id][n] = kind;
      n++;
      p += size_of(rvc);
    end
    m_ninsn[id] = n;
    m_built[id] = 1'b1;
    m_straddle_out[id] = n > 0 && m_ioff[id][n-1] + size_of(m_irvc[id][n-1]) > int'(pred.len);
    m_end_pc[id] = pred.start + pc_t'(pred.len);
  endfunction

  function automatic int slot_at(ftq_id_t id, int off);
    for (int s = 0; s < 2; s++) begin
      if (m_pred[id].slot[s].valid && int'(m_pred[id].slot[s].pos) == off) begin
        return s;
      end
    end
    return -1;
  endfunction

  // Hand a block's instructions to the back end with their actual outcomes
  task automatic deliver(ftq_id_t id, int count, int named, br_kind_t named_kind,
                         pc_t named_target);
    ol_pred_t pred;
    pred = m_pred[id];
    for (int i = 0; i < count; i++) begin
      rob_t r;
      int   s;
      pc_t  pc;
      pc_t  next_pc;
      r = '0;
      r.id = id;
      r.off = parcel_t'(m_ioff[id][i]);
      r.rvc = m_irvc[id][i];
      r.kind = m_ikind[id][i];
      r.last = i == count - 1;
      r.ready_at = cycle + $urandom_range(1, exec_delay);
      pc = pred.start + pc_t'(m_ioff[id][i]);
      next_pc = pc + pc_t'(size_of(r.rvc));
      r.target = next_pc;
      s = slot_at(id, m_ioff[id][i]);
      if (i == named) begin
        r.kind   = named_kind;
        r.taken  = named_kind != BR_NONE;
        r.target = named_target;
      end else if (s >= 0) begin
        bit predicted;
        predicted = pred.taken && int'(pred.tslot) == s;
        unique case (r.kind)
          BR_COND: begin
            r.taken  = predicted ^ chance(p_misp);
            r.misp   = r.taken != predicted;
            r.target = r.taken ? (predicted ? pred.slot[s].target : random_pc()) : next_pc;
          end
          BR_JAL, BR_CALL: begin
            r.taken  = 1'b1;
            r.target = pred.slot[s].target;
          end
          BR_RET, BR_RETCALL: begin
            r.taken  = 1'b1;
            r.misp   = chance(p_misp);
            r.target = r.misp ? random_pc() : pred.next;
          end
          default: begin
            r.taken  = 1'b1;
            r.misp   = chance(p_misp);
            r.target = r.misp ? random_pc() : (predicted ? pred.next : pred.slot[s].target);
            // Give some mispredicted indirect slots a shorter instruction than the slot records
            if (r.misp && !r.rvc && chance(30)) begin
              r.rvc = 1'b1;
            end
          end
        endcase
      end else if (r.kind == BR_COND) begin
        r.taken  = 1'($urandom);
        r.misp   = r.taken;
        r.target = r.taken ? random_pc() : next_pc;
      end else if (r.kind != BR_NONE) begin
        r.taken  = 1'b1;
        r.misp   = 1'b1;
        r.target = random_pc();
      end else if (chance(p_serial)) begin
        r.serial = 1'b1;
        r.cause  = chance(50) ? CAUSE_FENCEI : (chance(50) ? CAUSE_SERIAL : CAUSE_TRAP);
      end
      rob.push_back(r);
    end
  endtask

  // Expected flush of a back-end or decode redirect
  function automatic ol_flush_t expected_redirect_flush(ol_redirect_t rd, bit backend, bit ras);
    ol_flush_t f;
    ol_pred_t pred;
    int size;
    int cnt;
    bit named_taken;
    pred = m_pred[rd.id];
    size = size_of(rd.rvc);
    f = '0;
    f.valid = 1'b1;
    f.src = backend ? SRC_BACKEND : SRC_DECODE;
    f.id = rd.id;
    f.cut = blk_len_t'(rd.cut_before ? int'(rd.off) : int'(rd.off) + size);
    f.next = rd.target;
    f.next_from_ras = !backend && ras;
    f.fencei = backend && rd.cause == CAUSE_FENCEI;
    f.whole = rd.cut_before && rd.off == '0;
    cnt = 0;
    for (int s = 0; s < 2; s++) begin
      if (pred.slot[s].valid && pred.slot[s].kind == BR_COND && pred.slot[s].pos < rd.off &&
          cnt < 2) begin
        f.hist_bits[cnt] = 1'b0;
        cnt++;
      end
    end
    if (rd.kind == BR_COND && !rd.cut_before && cnt < 2) begin
      f.hist_bits[cnt] = rd.taken;
      cnt++;
    end
    f.hist_cnt  = 2'(cnt);
    named_taken = rd.kind != BR_NONE && rd.taken && !rd.cut_before;
    if (named_taken) begin
      pc_t pc;
      pc = pred.start + pc_t'(rd.off);
      f.path_push = 1'b1;
      f.path_bits = pc[2:1];
      if (rd.kind == BR_CALL || rd.kind == BR_ICALL) begin
        f.ras_op = RAS_PUSH;
      end else if (rd.kind == BR_RET) begin
        f.ras_op = RAS_POP;
      end else if (rd.kind == BR_RETCALL) begin
        f.ras_op = RAS_POPPUSH;
      end
      if (f.ras_op == RAS_PUSH || f.ras_op == RAS_POPPUSH) begin
        f.ras_push = pc + pc_t'(size);
      end
    end
    return f;
  endfunction

  // Expected commit update of a retiring block
  function automatic ol_update_t expected_update(ftq_id_t id);
    ol_update_t u;
    ol_pred_t   pred;
    pred = m_pred[id];
    u = '0;
    u.src = UPD_COMMIT;
    u.start = pred.start;
    u.ctx = m_ctx[id];
    u.slot = pred.slot;
    u.meta = m_meta[id];
    for (int s = 0; s < 2; s++) begin
      if (pred.slot[s].valid && pred.slot[s].kind == BR_COND &&
          blk_len_t'(pred.slot[s].pos) < pred.len &&
          m_cv[id][s]) begin
        u.cond_valid[s] = 1'b1;
        u.cond_taken[s] = m_ct[id][s];
      end
    end
    if (m_nv[id] && blk_len_t'(m_npos[id]) < pred.len) begin
      u.new_valid = 1'b1;
      u.new_pos = m_npos[id];
      u.new_kind = m_nkind[id];
      u.new_rvc = m_nrvc[id];
      u.new_target = m_ntgt[id];
      u.new_taken = 1'b1;
    end else if (m_tv[id]) begin
      slot_info_t slot;
      slot = pred.slot[m_ts[id]];
      if (slot.valid && is_indirect(
              slot.kind
          ) && blk_len_t'(slot.pos) < pred.len && m_meta[id].itt.target != m_tgt[id]) begin
        u.new_valid = 1'b1;
        u.new_pos = slot.pos;
        u.new_kind = slot.kind;
        u.new_rvc = m_trvc[id];
        u.new_target = m_tgt[id];
        u.new_taken = 1'b1;
      end
    end

    // The indirect tables train on a cut indirect branch or a resolved indirect slot
    if (m_nv[id] && blk_len_t'(m_npos[id]) < pred.len && is_indirect(m_nkind[id])) begin
      u.ind_valid  = 1'b1;
      u.ind_pos    = m_npos[id];
      u.ind_target = m_ntgt[id];
    end else if (m_tv[id]) begin
      slot_info_t slot;
      slot = pred.slot[m_ts[id]];
      if (slot.valid && is_indirect(slot.kind) && blk_len_t'(slot.pos) < pred.len) begin
        u.ind_valid  = 1'b1;
        u.ind_pos    = slot.pos;
        u.ind_target = m_tgt[id];
      end
    end
    return u;
  endfunction

  // An update is queued when any array needs it
  function automatic bit update_needed(ol_update_t u);
    return u.new_valid || u.cond_valid != 2'b00 || (u.ind_valid && u.meta.itt.read);
  endfunction

  // Oldest live block not yet requested or stepped over
  function automatic int next_request();
    for (int a = 0; a < used(); a++) begin
      ftq_id_t id;
      id = m_head + ftq_id_t'(a);
      if (!m_req[id] && !m_stepped[id]) begin
        return int'(id);
      end
    end
    return -1;
  endfunction

  // Tell whether a live block waits for its response
  function automatic bit request_outstanding();
    for (int a = 0; a < used(); a++) begin
      ftq_id_t id;
      id = m_head + ftq_id_t'(a);
      if (m_req[id] && !m_rsp[id]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int block_of_pc(pc_t pc);
    for (int a = 0; a < used(); a++) begin
      ftq_id_t id;
      id = m_head + ftq_id_t'(a);
      if (m_pred[id].start == pc) begin
        return int'(id);
      end
    end
    return -1;
  endfunction

  // Compare a view with the model's prediction
  // The taken slot is compared only where the block is known to be taken at one of its slots.
  function automatic bit same_pred(ol_pred_t a, ol_pred_t b, bit tslot_known);
    if (!(tslot_known && b.taken)) begin
      a.tslot = 1'b0;
      b.tslot = 1'b0;
    end
    return a == b;
  endfunction

  // Clear the model
  task automatic model_reset();
    for (int i = 0; i < Ids; i++) begin
      m_live[i] = 1'b0;
      m_final[i] = 1'b0;
      m_done[i] = 1'b0;
      m_built[i] = 1'b0;
      m_alloc_at[i] = -10;
      m_next_at[i] = -10;
      m_record_at[i] = -10;
    end
    any_alloc = 1'b0;
    view_next_id = '0;
    restart_valid = 1'b0;
    chain = 0;
    m_head = '0;
    m_tail = '0;
    for (int s = 2; s <= 4; s++) begin
      st_valid[s] = 1'b0;
    end
    s1_blocked = 1'b0;
    cache_id.delete();
    cache_time.delete();
    predec_q.delete();
    rob.delete();
    ras_fix_pending = 1'b0;
    pf_offered = 1'b0;
    last_be_valid = 1'b0;
    be_at = -10;
    latency_alloc_at = -10;
  endtask

  // Drive every input to idle
  task automatic idle_inputs();
    ctx = '0;
    alloc_valid = 1'b0;
    alloc_pred = '0;
    alloc_mark = '0;
    s3_valid = 1'b0;
    s3_id = '0;
    s3_pred = '0;
    final_valid = 1'b0;
    final_id = '0;
    final_pred = '0;
    final_meta = '0;
    ovr_s3 = '0;
    ovr_s4 = '0;
    dec_redir_valid = 1'b0;
    dec_redir = '0;
    dec_redir_ras = 1'b0;
    redir_valid = 1'b0;
    redir = '0;
    ras_restore_pc = '0;
    resolve_valid = '0;
    resolve = '0;
    commit_valid = '0;
    commit = '0;
    fetch_req_ready = 1'b0;
    fetch_rsp_fire = 1'b0;
    prefetch_ready = 1'b0;
    view_id = '0;
  endtask

  // Remove every block younger than the flush
  task automatic apply_flush(ftq_id_t keep_tail);
    int keep;
    keep = int'(age(keep_tail));
    for (int a = keep; a < used(); a++) begin
      ftq_id_t id;
      id = m_head + ftq_id_t'(a);
      m_live[id] = 1'b0;
    end
    m_tail = keep_tail;
    for (int s = 2; s <= 4; s++) begin
      if (st_valid[s] && int'(age(st_id[s])) >= keep) begin
        st_valid[s] = 1'b0;
      end
    end
    for (int i = predec_q.size() - 1; i >= 0; i--) begin
      if (int'(age(predec_q[i])) >= keep) begin
        predec_q.delete(i);
      end
    end
    if (ras_fix_pending && int'(age(ras_fix_id)) >= keep) begin
      ras_fix_pending = 1'b0;
    end
  endtask

  // One clock cycle of stimulus, checks and model update
  task automatic step(bit traffic);
    bit be;
    bit de;
    bit s4o;
    bit s3o;
    int rob_named;
    bit flush_expected;
    ol_flush_t flush_exp;
    ftq_id_t keep_tail;
    bit kill_expected;
    int de_named;
    int start_parcel;
    bit deliver_now;
    int de_count;
    ftq_id_t de_block;
    bit [ResolvePorts-1:0] res_drop;
    int res_rob[ResolvePorts];
    int lanes;
    int branches;
    bit fetch_fire;
    int nreq;
    bit rsp_valid;
    bit alloc;
    pc_t ras_value;
    int misp_kind;
    int blocks_done;
    bit trap_first;
    bit rule5;
    int step_block;

    @(negedge clk);
    idle_inputs();
    ready = 1'b1;
    blocks_done = 0;
    waiting_next = 1'b0;
    cov_full += int'(used() == FtqEntries);
    ctx = ctx_id_t'(seq % CtxIds);
    ras_value = random_pc();
    ras_restore_pc = ras_value;

    // Back-end redirect: a mispredicted or serializing instruction, or a trap at the oldest
    be = 1'b0;
    rob_named = -1;
    if (traffic && rob.size() > 0 && chance(p_redirect)) begin
      int cands[$];
      for (int i = 0; i < rob.size(); i++) begin
        if ((rob[i].misp || rob[i].serial) && !rob[i].redirected && cycle >= rob[i].ready_at) begin
          cands.push_back(i);
        end
      end
      if (cands.size() > 0) begin
        rob_named = cands[$urandom_range(0, cands.size()-1)];
        redir.id = rob[rob_named].id;
        redir.off = rob[rob_named].off;
        redir.rvc = rob[rob_named].rvc;
        redir.kind = rob[rob_named].kind;
        redir.taken = rob[rob_named].taken;
        redir.cut_before = 1'b0;
        redir.target = rob[rob_named].target;
        redir.cause = rob[rob_named].serial ? rob[rob_named].cause : CAUSE_BRANCH;
        redir.ctx = '0;
        be = 1'b1;
      end
    end
    trap_first = p_trap > 0 && rob.size() > 0 && rob[0].off == 1 && m_first[rob[0].id] == 1;
    if (traffic && !be && rob.size() > 0 && (chance(p_trap) || (trap_first && chance(60)))) begin
      // Name the oldest instruction, or one that older instructions will still commit ahead of
      rob_named = trap_first || chance(50) ? 0 : $urandom_range(0, rob.size() - 1);
      redir.id = rob[rob_named].id;
      redir.off = rob[rob_named].off;
      redir.rvc = rob[rob_named].rvc;
      redir.kind = rob[rob_named].kind;
      redir.taken = 1'b0;
      redir.cut_before = 1'b1;
      redir.target = random_pc();
      redir.cause = CAUSE_TRAP;
      be = 1'b1;
    end
    redir_valid = be;

    // Resolutions, possibly of instructions younger than this cycle's redirect
    begin
      int cands[$];
      for (int i = 0; i < rob.size(); i++) begin
        if (rob[i].kind != BR_NONE && !rob[i].misp && !rob[i].resolved &&
            cycle >= rob[i].ready_at) begin
          cands.push_back(i);
        end
      end
      cands.shuffle();
      for (int l = 0; l < ResolvePorts; l++) begin
        res_rob[l] = -1;
        if (traffic && cands.size() > l && chance(p_resolve)) begin
          int i;
          i = cands[l];
          res_rob[l] = i;
          resolve_valid[l] = 1'b1;
          resolve[l].id = rob[i].id;
          resolve[l].off = rob[i].off;
          resolve[l].rvc = rob[i].rvc;
          resolve[l].kind = rob[i].kind;
          resolve[l].taken = rob[i].taken;
          resolve[l].target = rob[i].target;
        end
        res_drop[l] = be && res_rob[l] >= 0 &&
            (res_rob[l] > rob_named || (res_rob[l] == rob_named && redir.cut_before));
      end
    end

    // Commit from the oldest instruction, after this cycle's redirect
    lanes = 0;
    branches = 0;
    if (traffic && chance(p_commit)) begin
      int limit;
      limit = be ? (redir.cut_before ? rob_named : rob_named + 1) : rob.size();
      for (int i = 0; i < limit && lanes < CommitWidth; i++) begin
        bit ok;
        bit is_branch;
        is_branch = rob[i].kind != BR_NONE;
        if (rob[i].misp || rob[i].serial) begin
          ok = rob[i].redirected || (be && i == rob_named);
        end else if (rob[i].kind inside {BR_COND, BR_IJMP, BR_ICALL, BR_RET, BR_RETCALL}) begin
          ok = rob[i].resolved && rob[i].resolved_at < cycle;
        end else begin
          ok = cycle >= rob[i].ready_at;
        end
        if (is_branch && branches == 2) begin
          ok = 1'b0;
        end
        if (!ok || chance(3)) begin
          break;
        end
        commit_valid[lanes] = 1'b1;
        commit[lanes].id = rob[i].id;
        commit[lanes].off = rob[i].off;
        commit[lanes].rvc = rob[i].rvc;
        commit[lanes].branch = is_branch;
        commit[lanes].last = rob[i].last;
        lanes++;
        branches += int'(is_branch);
      end
    end

    // Decode redirect at the delivery of the next block
    de = 1'b0;
    de_named = -1;
    de_count = 0;
    de_block = '0;
    deliver_now = traffic && predec_q.size() > 0 && m_final[predec_q[0]] && rob.size() < 48 &&
        chance(p_deliver);
    if (deliver_now) begin
      de_block = predec_q[0];
      de_count = m_ninsn[de_block];
      rule5 = m_first[de_block] == 1 && (m_pred[de_block].len <= 1 ||
          (m_pred[de_block].taken && m_pred[de_block].slot[m_pred[de_block].tslot].pos == 0));
      if (m_straddle_out[de_block] && !is_live(de_block + 1'b1)) begin
        // Wait for the block that holds the second half of the last instruction
        deliver_now  = 1'b0;
        waiting_next = 1'b1;
      end else if (m_straddle_out[de_block] &&
                   m_pred[de_block+1'b1].start != m_end_pc[de_block]) begin
        // Cut before a last instruction whose second half is not in the next block
        dec_redir = '0;
        dec_redir.id = de_block;
        dec_redir.off = parcel_t'(m_ioff[de_block][de_count-1]);
        dec_redir.rvc = m_irvc[de_block][de_count-1];
        dec_redir.kind = BR_NONE;
        dec_redir.cut_before = 1'b1;
        dec_redir.target = m_pred[de_block].start + pc_t'(m_ioff[de_block][de_count-1]);
        de_named = de_count - 1;
        de_count = de_count - 1;
        de = 1'b1;
        cov_rule4++;
      end else if (rule5 && chance(70)) begin
        // Hold a block that predecode removes by rule 5, often until the previous block commits
        deliver_now = 1'b0;
      end else if (rule5) begin
        // Remove a block that holds only the carried half of the previous block's instruction
        dec_redir = '0;
        dec_redir.id = de_block;
        dec_redir.rvc = 1'b1;
        dec_redir.kind = BR_NONE;
        dec_redir.cut_before = 1'b1;
        dec_redir.target = m_pred[de_block].start + 1'b1;
        de_named = 0;
        de_count = 0;
        de = 1'b1;
        cov_rule5++;
      end else if (de_count > 0 && chance(p_decode)) begin
        int  k;
        int  rule;
        pc_t pc;
        k = $urandom_range(0, de_count - 1);
        pc = m_pred[de_block].start + pc_t'(m_ioff[de_block][k]);
        rule = $urandom_range(0, 3);
        dec_redir = '0;
        dec_redir.id = de_block;
        dec_redir.off = parcel_t'(m_ioff[de_block][k]);
        dec_redir.rvc = m_irvc[de_block][k];
        unique case (rule)
          0: begin
            dec_redir.kind   = BR_NONE;
            dec_redir.target = pc + pc_t'(size_of(dec_redir.rvc));
          end
          1: begin
            dec_redir.kind   = chance(50) ? BR_JAL : BR_CALL;
            dec_redir.taken  = 1'b1;
            dec_redir.target = random_pc();
          end
          2: begin
            dec_redir.kind  = chance(50) ? BR_RET : BR_RETCALL;
            dec_redir.taken = 1'b1;
            dec_redir_ras   = 1'b1;
          end
          default: begin
            dec_redir.kind = BR_NONE;
            dec_redir.cut_before = 1'b1;
            dec_redir.target = pc;
          end
        endcase
        de_named = k;
        de_count = rule == 3 ? k : k + 1;
        de = 1'b1;
      end
    end
    dec_redir_valid = de;

    // S4 writes the final prediction, S3 the main one, either may override
    s4o = 1'b0;
    s3o = 1'b0;
    if (traffic && st_valid[4]) begin
      final_valid = 1'b1;
      final_id = st_id[4];
      final_pred = m_pred[st_id[4]];
      final_meta = ol_meta_t'(13'($urandom));
      final_meta.itt.read = chance(50);
      if (chance(p_s4)) begin
        final_pred = random_pred(m_pred[st_id[4]].start);
        s4o = 1'b1;
        ovr_s4 = random_flush();
        ovr_s4.src = SRC_S4;
        ovr_s4.id = st_id[4];
        ovr_s4.whole = 1'b0;
      end

      // Keep the predicted target of a taken indirect slot, which an S4 override may take from
      // the indirect tables instead of the slot
      final_meta.itt.target = '0;
      if (final_pred.taken && is_indirect(final_pred.slot[final_pred.tslot].kind)) begin
        if (s4o && chance(50)) begin
          final_pred.next = random_pc();
        end
        final_meta.itt.target = final_pred.next;
      end
    end
    if (traffic && st_valid[3]) begin
      s3_valid = 1'b1;
      s3_id = st_id[3];
      s3_pred = m_pred[st_id[3]];
      if (chance(p_s3)) begin
        s3_pred = random_pred(m_pred[st_id[3]].start);
        s3o = 1'b1;
        ovr_s3 = random_flush();
        ovr_s3.src = SRC_S3;
        ovr_s3.id = st_id[3];
        ovr_s3.whole = 1'b0;
      end
    end

    // Expected flush by priority
    flush_expected = be || de || s4o || s3o;
    flush_exp = '0;
    if (be) begin
      flush_exp = expected_redirect_flush(redir, 1'b1, 1'b0);
    end else if (de) begin
      flush_exp = expected_redirect_flush(dec_redir, 1'b0, dec_redir_ras);
    end else if (s4o) begin
      flush_exp = ovr_s4;
    end else if (s3o) begin
      flush_exp = ovr_s3;
    end
    keep_tail = flush_exp.whole ? flush_exp.id : flush_exp.id + 1'b1;

    // S1 allocates when no flush is broadcast and the queue has room
    alloc = 1'b0;
    if (traffic && !flush_expected && !s1_blocked && used() < FtqEntries && (chance(
            p_alloc
        ) || waiting_next)) begin
      alloc = 1'b1;
      alloc_valid = 1'b1;
      start_parcel = seq * 1024 + int'($urandom_range(0, 15));
      // Every redirect ends a loop-buffer lock, so the first block of a new path is fetched
      if (!restart_valid && chance(p_replay)) begin
        alloc_mark.replay = 1'b1;
        alloc_mark.index  = lpbuf_blk_t'($urandom);
      end
      if (restart_valid) begin
        alloc_pred = random_pred(restart_pc);
        restart_valid = 1'b0;
        chain = 0;
      end else if (any_alloc && chain < 16 && chance(p_contiguous)) begin
        alloc_pred = random_pred(m_pred[m_tail-1'b1].start + pc_t'(m_pred[m_tail-1'b1].len));
        chain++;
      end else begin
        alloc_pred = random_pred(pc_t'(start_parcel));
        chain = 0;
      end
    end

    // Instruction cache handshakes and the view port
    fetch_req_ready = chance(p_fetch_ready);
    prefetch_ready = chance(50);
    rsp_valid = cache_id.size() > 0 && cache_time[0] <= cycle;
    // Announce the block to view one cycle ahead, as predecode does
    view_id = view_next_id;
    view_next_id = chance(70) && used() > 0 ? m_head + ftq_id_t'($urandom_range(0, used() - 1)) :
        ftq_id_t'($urandom);

    #1;

    // Count register file reads
    file_reads += longint'($countones(u_dut.start_re));
    file_reads += 2 * longint'(u_dut.view_read);
    if (u_dut.retire_read) begin
      file_reads += longint'($countones(u_dut.u_outcome.resolve_wanted));
      file_reads += longint'(u_dut.u_outcome.redirect_wanted);
    end
    file_read_cycles++;
    cov_held_unread += int'(fetch_req_valid && !last_fetch_read);
    last_fetch_read = u_dut.start_re[0];

    // Check the flush, kill and fetch request
    check(flush == flush_exp, $sformatf(
          "flush %s expected %s", fmt_flush(flush), fmt_flush(flush_exp)));
    kill_expected = 1'b0;
    if (flush_expected) begin
      for (int a = int'(age(keep_tail)); a < used(); a++) begin
        ftq_id_t id;
        id = m_head + ftq_id_t'(a);
        if (m_req[id] && !m_rsp[id]) begin
          kill_expected = 1'b1;
        end
      end
    end
    check(fetch_kill == kill_expected, $sformatf("kill %0b expected %0b", fetch_kill, kill_expected
          ));
    check(alloc_ready == (used() < FtqEntries), "alloc_ready");
    check(alloc_id == m_tail, $sformatf("alloc_id %0d expected %0d", alloc_id, m_tail));
    nreq = next_request();
    if (nreq >= 0 && flush_expected && age(ftq_id_t'(nreq)) >= age(keep_tail)) begin
      nreq = -1;
    end

    // A replayed block gets no request, and fetch steps over it once no request is outstanding
    step_block = -1;
    if (nreq >= 0 && m_replay[nreq]) begin
      if (request_outstanding()) begin
        cov_replay_wait++;
      end else begin
        step_block = nreq;
        cov_replay_step++;
      end
      nreq = -1;
    end
    check(fetch_req_valid == (nreq >= 0), $sformatf(
          "fetch valid %0b expected block %0d", fetch_req_valid, nreq));
    if (fetch_req_valid && nreq >= 0) begin
      check(fetch_req.id == ftq_id_t'(nreq) && fetch_req.pc == m_pred[nreq].start, $sformatf(
            "fetch request %0d expected %0d", fetch_req.id, nreq));
      cov_fresh_fetch += int'(m_alloc_at[nreq] == cycle - 1);
    end
    if (latency_alloc_at == cycle - 1 && be_at == cycle - 3 && !flush_expected) begin
      n_latency_checks++;
      check(fetch_req_valid && fetch_req.id == latency_id,
            "first request of the new path not three cycles after the redirect");
    end
    fetch_fire = fetch_req_valid && fetch_req_ready;

    // Take a response unless the cache discards it
    fetch_rsp_fire = rsp_valid && !fetch_kill && chance(p_rsp_ready);
    #1;
    if (fetch_rsp_fire) begin
      check(rsp_id == cache_id[0], $sformatf("rsp_id %0d expected %0d", rsp_id, cache_id[0]));
    end

    // Check prefetch hints
    if (prefetch_valid) begin
      int id;
      int distance;
      id = block_of_pc(prefetch.pc);
      check(id >= 0, "prefetch of a block not in flight");
      if (id >= 0) begin
        check(!m_replay[id], $sformatf("prefetch of replayed block %0d", id));
        cov_fresh_hint += int'(m_alloc_at[id] == cycle - 1);
        distance = next_request() < 0 ? 0 :
            int'(age(ftq_id_t'(id))) - int'(age(ftq_id_t'(next_request())));
        if (!(pf_offered && pf_offered_pc == prefetch.pc)) begin
          check(next_request() >= 0 && distance >= 2, $sformatf("prefetch distance %0d", distance));
        end else begin
          check(next_request() >= 0 && distance >= 1, "held prefetch reached by fetch");
        end
        if (prefetch_ready) begin
          check(!m_hinted[id], "block hinted twice");
          m_hinted[id] = 1'b1;
          n_hints++;
        end
      end
    end
    pf_offered = prefetch_valid && !prefetch_ready;
    pf_offered_pc = prefetch.pc;

    // Check retirement and the commit update
    if (used() > 0 && m_done[m_head]) begin
      check(retire_valid && retire_id == m_head, $sformatf("block %0d done but not retired", m_head
            ));
    end else begin
      check(!retire_valid, $sformatf("retire of block %0d before it is done", retire_id));
    end
    if (retire_valid && used() > 0 && retire_id == m_head) begin
      ol_update_t u;
      u = expected_update(m_head);
      check(upd_replay == m_replay[m_head], $sformatf(
            "replay flag %0b at the retire of block %0d", upd_replay, m_head));
      cov_replay_retire += int'(m_replay[m_head]);
      check(upd_valid == update_needed(u), $sformatf(
            "update valid %0b for block %0d", upd_valid, m_head));
      if (u.new_valid && !(m_nv[m_head] && blk_len_t'(m_npos[m_head]) < m_pred[m_head].len)) begin
        cov_indirect_new++;
      end
      if (u.ind_valid && u.meta.itt.read && !u.new_valid && u.cond_valid == 2'b00) begin
        cov_indirect_only++;
      end
      if (u.ind_valid && m_nv[m_head] && blk_len_t'(m_npos[m_head]) < m_pred[m_head].len) begin
        cov_indirect_cut++;
      end
      if (upd_valid) begin
        check(upd == u, $sformatf("update %s expected %s", fmt_update(upd), fmt_update(u)));
        n_updates++;
        cov_fresh_record += int'(m_record_at[m_head] == cycle - 1);
      end
    end else begin
      check(!upd_valid, "update without retirement");
    end

    // Check the view port, head and context IDs
    check(head == m_head, "head");
    check(view_final == (is_live(view_id) && m_final[view_id]), "view final flag");
    // The view carries the fields predecode takes, and only a final block's are defined
    if (is_live(view_id) && m_final[view_id]) begin
      ol_pred_t expected;
      expected = '0;
      expected.start = m_pred[view_id].start;
      expected.len = m_pred[view_id].len;
      expected.slot = m_pred[view_id].slot;
      expected.taken = m_pred[view_id].taken;
      expected.tslot = m_pred[view_id].tslot;
      expected.next = m_pred[view_id].next;
      if (ras_fix_pending && ras_fix_id == view_id) begin
        expected.next = ras_value;
      end
      check(same_pred(view_pred, expected, m_tslot_known[view_id]), $sformatf(
            "view of block %0d %s expected %s", view_id, fmt_pred(view_pred), fmt_pred(expected)));
      check(view_ctx == m_ctx[view_id], "view context");
      check(view_mark.replay == m_replay[view_id], "view replay mark");
      cov_fresh_view_next += int'(m_next_at[view_id] == cycle - 1);
    end
    check(view_next_valid == is_live(view_id + 1'b1), "view next valid");
    if (is_live(view_id + 1'b1)) begin
      check(view_next_start == m_pred[view_id+1'b1].start, "view next start");
      cov_fresh_next_start += int'(m_alloc_at[view_id+1'b1] == cycle - 1);
    end
    begin
      logic [CtxIds-1:0] in_use;
      in_use = '0;
      for (int a = 0; a < used(); a++) begin
        in_use[m_ctx[m_head+ftq_id_t'(a)]] = 1'b1;
      end
      check(ctx_in_use == in_use, "contexts in use");
    end

    // Check the event pulses
    misp_kind = -1;
    if (be && redir.cause == CAUSE_BRANCH) begin
      misp_kind = redir.kind == BR_COND ? 0 :
          is_indirect(redir.kind) ? 1 : is_ret(redir.kind) ? 2 : 3;
    end
    check(ev_fetch_req == fetch_fire, "fetch event");
    check(ev_override_s3 == (s3o && !be && !de && !s4o), "S3 override event");
    check(ev_override_s4 == (s4o && !be && !de), "S4 override event");
    check(ev_misp_decode == (de && !be), "decode mispredict event");
    check(
        {ev_misp_cond, ev_misp_indirect, ev_misp_return, ev_misp_other} ==
          {misp_kind == 0, misp_kind == 1, misp_kind == 2, misp_kind == 3},
        "mispredict events");
    check(int'(ev_commit_insns) == lanes, "commit count event");

    @(posedge clk);

    // Apply the pending return-stack next address unless a redirect rewrites that block
    if (ras_fix_pending) begin
      if (!((be || de) && flush_exp.id == ras_fix_id)) begin
        m_pred[ras_fix_id].next = ras_value;
        m_next_at[ras_fix_id]   = cycle;
      end
      ras_fix_pending = 1'b0;
    end

    // Retire the oldest block
    if (retire_valid && used() > 0 && retire_id == m_head) begin
      cov_empty_retire += int'(m_prog[m_head] == 0);
      cov_straddle_retire += int'(m_prog[m_head] == 17);
      cov_carried_retire += m_first[m_head];
      m_live[m_head] = 1'b0;
      m_head = m_head + 1'b1;
      n_retired++;
    end

    // Apply the redirect to its block
    if (be || de) begin
      ol_redirect_t rd;
      ftq_id_t x;
      int s;
      rd = be ? redir : dec_redir;
      x = rd.id;
      m_straddle_out[x] = 1'b0;
      m_pred[x].len = flush_exp.cut;
      m_pred[x].taken = rd.kind != BR_NONE && rd.taken && !rd.cut_before;
      m_pred[x].next = rd.target;
      m_next_at[x] = cycle;
      m_pred[x].hist_cnt = flush_exp.hist_cnt;
      m_pred[x].hist_bits = flush_exp.hist_bits;
      m_pred[x].path_push = flush_exp.path_push;
      m_pred[x].path_bits = flush_exp.path_bits;
      m_pred[x].ras_op = flush_exp.ras_op;
      m_pred[x].ras_push = flush_exp.ras_push;
      s = -1;
      for (int t = 0; t < 2; t++) begin
        if (m_pred[x].slot[t].valid && m_pred[x].slot[t].pos == rd.off &&
            m_pred[x].slot[t].kind == rd.kind) begin
          s = t;
        end
      end

      // A taken redirect at a predicted slot makes that slot the taken one
      m_tslot_known[x] = m_pred[x].taken && s >= 0;
      m_pred[x].tslot  = s == 1;
      if (be) begin
        if (!rd.cut_before && s >= 0 && rd.kind == BR_COND) begin
          m_cv[x][s] = 1'b1;
          m_ct[x][s] = rd.taken;
        end
        if (!rd.cut_before && s >= 0 && is_indirect(rd.kind)) begin
          m_tv[x]   = 1'b1;
          m_ts[x]   = 1'(s);
          m_trvc[x] = rd.rvc;
          m_tgt[x]  = rd.target;
        end
        m_nv[x] = m_pred[x].taken && s < 0;
        if (m_nv[x] || (!rd.cut_before && s >= 0 && is_indirect(rd.kind))) begin
          m_record_at[x] = cycle;
        end
        m_npos[x]  = rd.off;
        m_nkind[x] = rd.kind;
        m_nrvc[x]  = rd.rvc;
        m_ntgt[x]  = rd.target;
        n_be++;
        cov_whole += int'(flush_exp.whole);
        if (last_be_valid && is_live(
                last_be_id
            ) && (age(
                x
            ) < age(
                last_be_id
            ) || (x == last_be_id && rd.off < last_be_off))) begin
          cov_older_after_younger++;
        end
        last_be_valid = 1'b1;
        last_be_id = x;
        last_be_off = rd.off;
        be_at = cycle;
      end else begin
        n_de++;
        if (dec_redir_ras) begin
          ras_fix_pending = 1'b1;
          ras_fix_id = x;
        end
      end
      if (!flush_exp.whole && int'(flush_exp.cut) <= (m_prog[x] > m_first[x] ? m_prog[x] : m_first[x]))
      begin
        cov_carried_empty += int'(m_prog[x] < m_first[x]);
        m_done[x] = 1'b1;
        blocks_done++;
      end
    end else if (s4o || s3o) begin
      n_ovr++;
    end

    // Apply resolutions that were not dropped
    for (int l = 0; l < ResolvePorts; l++) begin
      if (res_rob[l] >= 0 && res_drop[l]) begin
        n_dropped_res++;
      end else if (res_rob[l] >= 0) begin
        ftq_id_t x;
        int s;
        x = resolve[l].id;
        s = -1;
        for (int t = 0; t < 2; t++) begin
          if (m_pred[x].slot[t].valid && m_pred[x].slot[t].pos == resolve[l].off &&
              m_pred[x].slot[t].kind == resolve[l].kind) begin
            s = t;
          end
        end
        if (s >= 0 && resolve[l].kind == BR_COND) begin
          m_cv[x][s] = 1'b1;
          m_ct[x][s] = resolve[l].taken;
        end
        if (s >= 0 && is_indirect(resolve[l].kind)) begin
          m_tv[x]   = 1'b1;
          m_ts[x]   = 1'(s);
          m_trvc[x] = resolve[l].rvc;
          m_tgt[x]  = resolve[l].target;
        end
        rob[res_rob[l]].resolved = 1'b1;
        rob[res_rob[l]].resolved_at = cycle;
      end
    end
    if (be) begin
      rob[rob_named].redirected = 1'b1;
    end

    // Apply commits
    for (int l = 0; l < lanes; l++) begin
      ftq_id_t x;
      x = commit[l].id;
      m_prog[x] = int'(commit[l].off) + size_of(commit[l].rvc);
      if (commit[l].last || m_prog[x] >= int'(m_pred[x].len)) begin
        m_done[x] = 1'b1;
        blocks_done++;
      end
      if (be && commit[l].id == redir.id && commit[l].off == redir.off) begin
        cov_redirect_commit++;
      end
    end
    if (blocks_done >= 2) begin
      cov_multi_done++;
    end
    for (int l = 0; l < lanes; l++) begin
      void'(rob.pop_front());
    end
    if (be) begin
      int keep;
      keep = redir.cut_before ? rob_named - lanes : rob_named - lanes + 1;
      while (rob.size() > keep) begin
        void'(rob.pop_back());
      end
    end

    // Apply prediction writes
    if (final_valid) begin
      m_pred[final_id] = final_pred;
      m_tslot_known[final_id] = 1'b1;
      m_final[final_id] = 1'b1;
      m_meta[final_id] = final_meta;
      m_next_at[final_id] = cycle;
      build_insns(final_id);
    end
    if (s3_valid) begin
      if (!(final_valid && final_id == s3_id)) begin
        m_pred[s3_id] = s3_pred;
        m_tslot_known[s3_id] = 1'b1;
      end
    end

    // Track fetch requests, responses and kills
    if (fetch_fire) begin
      m_req[fetch_req.id] = 1'b1;
      cache_id.push_back(fetch_req.id);
      cache_time.push_back(cycle + $urandom_range(1, max_latency));
    end
    if (fetch_rsp_fire) begin
      m_rsp[cache_id[0]] = 1'b1;
      predec_q.push_back(cache_id[0]);
      void'(cache_id.pop_front());
      void'(cache_time.pop_front());
    end

    // Hand a replayed block to predecode as the loop buffer does, in FTQ order
    if (step_block >= 0) begin
      m_stepped[step_block] = 1'b1;
      predec_q.push_back(ftq_id_t'(step_block));
    end
    if (fetch_kill) begin
      n_kills++;
      cache_id.delete();
      cache_time.delete();
    end

    // Advance the prediction pipeline and remove flushed blocks
    st_valid[4] = st_valid[3];
    st_id[4] = st_id[3];
    st_valid[3] = st_valid[2];
    st_id[3] = st_id[2];
    st_valid[2] = 1'b0;
    if (flush_expected) begin
      apply_flush(keep_tail);
      if (s4o && !be && !de) begin
        st_valid[4] = 1'b0;
      end
    end
    if (fetch_kill) begin
      for (int a = 0; a < used(); a++) begin
        ftq_id_t id;
        id = m_head + ftq_id_t'(a);
        if (m_req[id] && !m_rsp[id]) begin
          m_req[id] = 1'b0;
        end
      end
    end
    s1_blocked = be || de;
    if (be || de) begin
      restart_valid = 1'b1;
      restart_pc = de && dec_redir_ras ? random_pc() : flush_exp.next;
    end
    if (alloc) begin
      ftq_id_t id;
      id = m_tail;
      m_live[id] = 1'b1;
      m_seq[id] = seq;
      m_pred[id] = alloc_pred;
      m_tslot_known[id] = 1'b1;
      m_final[id] = 1'b0;
      m_ctx[id] = ctx;
      m_req[id] = 1'b0;
      m_rsp[id] = 1'b0;
      m_hinted[id] = 1'b0;
      m_replay[id] = alloc_mark.replay;
      m_stepped[id] = 1'b0;
      m_alloc_at[id] = cycle;
      m_next_at[id] = -10;
      m_record_at[id] = -10;
      m_cv[id] = '{0, 0};
      m_tv[id] = 1'b0;
      m_nv[id] = 1'b0;
      m_prog[id] = 0;
      m_done[id] = 1'b0;
      m_built[id] = 1'b0;
      m_first[id] = 0;
      any_alloc = 1'b1;
      m_tail = m_tail + 1'b1;
      st_valid[2] = 1'b1;
      st_id[2] = id;
      seq++;
      if (be_at == cycle - 2) begin
        latency_alloc_at = cycle;
        latency_id = id;
      end
    end

    // Deliver the next final block once its response is in
    if (deliver_now && m_live[de_block] && predec_q.size() > 0 && predec_q[0] == de_block) begin
      if (de && !be) begin
        m_ninsn[de_block] = de_count;
        deliver(de_block, de_count, de_named, dec_redir.kind, dec_redir.target);
      end else begin
        deliver(de_block, m_ninsn[de_block], -1, BR_NONE, '0);
      end
      void'(predec_q.pop_front());
    end

    cycle++;
  endtask

  task automatic run_scenario(string name, int cycles_to_run);
    int start_errors;
    int drain;
    scenario_name = name;
    start_errors = errors;
    n_retired = 0;
    n_updates = 0;
    n_kills = 0;
    n_hints = 0;
    n_be = 0;
    n_de = 0;
    n_ovr = 0;
    n_dropped_res = 0;
    n_latency_checks = 0;
    $display("scenario %s: %0d cycles", name, cycles_to_run);

    // Reset with the ports idle and check the outputs stay quiet
    rst_ni = 1'b0;
    ready  = 1'b0;
    idle_inputs();
    model_reset();
    repeat (3) begin
      @(negedge clk);
      #1;
      check(!fetch_req_valid && !fetch_kill && !prefetch_valid && !retire_valid && !upd_valid,
            "outputs active in reset");
    end
    rst_ni = 1'b1;
    repeat (2) begin
      @(negedge clk);
      #1;
      check(!fetch_req_valid && !prefetch_valid && !retire_valid, "outputs active before ready");
    end

    for (int c = 0; c < cycles_to_run; c++) begin
      if (c == reset_at) begin
        // Reset in mid-traffic
        @(negedge clk);
        rst_ni = 1'b0;
        ready  = 1'b0;
        idle_inputs();
        model_reset();
        #1;
        check(!fetch_req_valid && !fetch_kill && !retire_valid && !upd_valid,
              "outputs active in mid-traffic reset");
        @(negedge clk);
        rst_ni = 1'b1;
        $display("  reset in mid-traffic at cycle %0d", cycle);
      end
      step(1'b1);
      if (c % 2000 == 1999) begin
        $display("  cycle %0d: %0d blocks retired, %0d errors", c + 1, n_retired,
                 errors - start_errors);
      end
    end

    // Drain: no new blocks, the back end finishes every instruction
    drain = 0;
    p_misp = 0;
    p_serial = 0;
    p_trap = 0;
    p_decode = 0;
    p_unknown = 0;
    p_s3 = 0;
    p_s4 = 0;
    p_alloc = 0;
    p_redirect = 100;
    while (used() > 0 && drain < 3000) begin
      step(1'b1);
      drain++;
    end
    check(used() == 0, $sformatf("%0d blocks never retired", used()));
    $display("  retired %0d, updates %0d, kills %0d, hints %0d, back-end redirects %0d,",
             n_retired, n_updates, n_kills, n_hints, n_be);
    $display("  decode redirects %0d, overrides %0d, dropped resolutions %0d, latency checks %0d",
             n_de, n_ovr, n_dropped_res, n_latency_checks);
    if (errors == start_errors) begin
      n_passed++;
      $display("scenario %s: passed", name);
    end else begin
      n_failed++;
      $display("scenario %s: FAILED with %0d errors", name, errors - start_errors);
    end
  endtask

  // Default knobs of a scenario
  task automatic defaults();
    run_cycles = 4000;
    p_alloc = 80;
    p_s3 = 0;
    p_s4 = 0;
    p_decode = 0;
    p_misp = 0;
    p_trap = 0;
    p_serial = 0;
    p_unknown = 0;
    p_fetch_ready = 90;
    max_latency = 3;
    p_rsp_ready = 90;
    p_deliver = 90;
    p_commit = 90;
    p_resolve = 60;
    p_redirect = 40;
    p_contiguous = 30;
    p_replay = 0;
    exec_delay = 8;
    reset_at = -1;
  endtask

  initial begin
    n_passed = 0;
    n_failed = 0;
    errors = 0;
    checks = 0;
    cycle = 0;
    seq = 1;

    defaults();
    run_scenario("straight", 3000);

    defaults();
    p_s3 = 15;
    p_s4 = 10;
    max_latency = 12;
    p_rsp_ready = 60;
    run_scenario("overrides_and_kills", 5000);

    defaults();
    p_misp = 15;
    p_unknown = 5;
    p_serial = 3;
    p_trap = 2;
    p_resolve = 80;
    run_scenario("backend_redirects", 6000);

    defaults();
    p_decode = 25;
    p_misp   = 5;
    run_scenario("decode_redirects", 4000);

    defaults();
    p_commit = 15;
    p_fetch_ready = 40;
    p_misp = 5;
    run_scenario("queue_full", 4000);

    defaults();
    p_s3 = 8;
    p_s4 = 5;
    p_decode = 10;
    p_misp = 10;
    p_unknown = 3;
    p_serial = 3;
    p_trap = 3;
    max_latency = 8;
    p_fetch_ready = 70;
    p_rsp_ready = 70;
    p_redirect = 30;
    reset_at = 3000;
    run_scenario("mixed_with_reset", 8000);

    // Blocks served by the loop buffer among fetched ones, with responses often outstanding
    defaults();
    p_replay = 35;
    p_s3 = 5;
    p_s4 = 5;
    p_decode = 5;
    p_misp = 5;
    max_latency = 8;
    p_rsp_ready = 70;
    run_scenario("replayed_blocks", 4000);

    // Every corner case must have been reached
    $display("coverage: several blocks done in a cycle %0d, redirect with its commit %0d,",
             cov_multi_done, cov_redirect_commit);
    $display("  whole-block flushes %0d, emptied blocks retired %0d, indirect new branches %0d,",
             cov_whole, cov_empty_retire, cov_indirect_new);
    $display("  queue full %0d, older redirect after younger %0d, straddling ends retired %0d,",
             cov_full, cov_older_after_younger, cov_straddle_retire);
    $display("  blocks with a carried half retired %0d, emptied to it %0d, removed by rule 5 %0d,",
             cov_carried_retire, cov_carried_empty, cov_rule5);
    $display(
        "  straddling ends cut by rule 4 %0d, indirect-only updates %0d, cut indirect jumps %0d",
        cov_rule4, cov_indirect_only, cov_indirect_cut);
    $display("  a cycle after their writes: requests %0d, hints %0d, next starts %0d,",
             cov_fresh_fetch, cov_fresh_hint, cov_fresh_next_start);
    $display("  viewed next addresses %0d, updates from a redirect record %0d",
             cov_fresh_view_next, cov_fresh_record);
    $display("  replayed blocks waiting for a response %0d, stepped over %0d, retired %0d",
             cov_replay_wait, cov_replay_step, cov_replay_retire);
    if (cov_fresh_fetch == 0 || cov_fresh_hint == 0 || cov_fresh_next_start == 0 ||
        cov_fresh_view_next == 0 || cov_fresh_record == 0 || cov_indirect_only == 0 || cov_indirect_cut == 0 || cov_rule4 == 0 || cov_multi_done == 0 || cov_redirect_commit == 0 || cov_whole == 0 || cov_empty_retire == 0 ||
        cov_indirect_new == 0 || cov_full == 0 || cov_older_after_younger == 0 ||
        cov_straddle_retire == 0 || cov_carried_retire == 0 || cov_carried_empty == 0 ||
        cov_rule5 == 0 || cov_replay_wait == 0 || cov_replay_step == 0 ||
        cov_replay_retire == 0) begin
      $display("coverage: FAILED, a corner case was never reached");
      n_failed++;
    end
    $display(
        "register file reads: %0d in %0d cycles, %0.2f per cycle against %0d with every read enabled",
        file_reads, file_read_cycles, real'(file_reads) / real'(file_read_cycles), FtqFileReaders);
    $display("  requests offered from a row held without a read %0d", cov_held_unread);
    $display("%0d checks, %0d errors", checks, errors);
    $display("%0d passed, %0d failed", n_passed, n_failed);
    if (n_failed != 0) begin
      $fatal(1, "tb_ftq failed");
    end
    $finish;
  end

endmodule
