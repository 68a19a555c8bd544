// Loop predictor

module ol_loop
  import ol_pkg::*;
#(
    parameter ol_cfg_t Cfg = OL_CFG
) (
    input logic clk_i,
    input logic rst_ni,

    // Controls
    input logic enable_i,
    input logic clear_i,

    // S2 lookup, S3 result
    input  logic         rd_valid_i,
    input  pc_t          rd_pc_i,
    output ol_loop_rsp_t rsp_o,

    // S3 record of the block that rsp_o describes
    input logic    s3_valid_i,
    input ftq_id_t s3_id_i,
    // Only the slots, length and history bits of a prediction are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input ol_pred_t s3_pred_i,

    // Record rewrite or removal by each flush source, and the flush broadcast
    // The broadcast is read only by assertions, which check the local pick against it.
    input ol_flush_t redir_flush_i,
    input ol_flush_t ovr_s4_i,
    input ol_flush_t ovr_s3_i,
    input ol_flush_t flush_i,

    // Retire and training
    input logic       retire_valid_i,
    input ftq_id_t    retire_id_i,
    input logic       upd_valid_i,
    input ol_update_t upd_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Trace and counted events
    output loop_count_t [LoopEntries-1:0] spec_o,
    output logic                          read_o,
    output logic        [  LoopIdxBits:0] write_count_o
);

  localparam int unsigned Entries = Cfg.loop_entries;
  localparam int unsigned Records = Cfg.ftq_entries;
  localparam loop_count_t CountMax = '1;
  localparam logic [1:0] ConfMax = 2'd3;
  localparam logic [1:0] AgeMax = 2'd3;

  // Loop record of one block in flight
  // The record keeps the count before its block and a link to the next older kept record of its
  // entry, whose count after equals it. A flush then restores an entry from the oldest record it
  // removes, with no search of the surviving records. The slot position, the count of conditional
  // slots before it and the wrap bit are copies of what the FTQ holds. They stay here because the
  // flush carries only the cut and the history bits, and the wrap bit places a record against the
  // flush ID without the FTQ head pointer.
  typedef struct packed {
    logic        valid;
    logic        wrap;
    loop_idx_t   idx;
    parcel_t     pos;
    logic        conds_before;
    logic        kept;
    loop_count_t count_before;
    logic        prior_valid;
    ftq_id_t     prior_id;
  } loop_record_t;

  // Slot fate and count after a block
  typedef struct packed {
    logic        kept;
    logic        matched;
    loop_count_t count;
  } settled_t;

  typedef loop_record_t [Records-1:0] record_array_t;
  typedef logic [Records-1:0] record_mask_t;
  typedef loop_entry_t [Entries-1:0] table_array_t;
  typedef logic [Entries-1:0] table_mask_t;
  typedef loop_count_t [Entries-1:0] count_array_t;

  // Count one more iteration, saturating
  function automatic loop_count_t count_up(loop_count_t count);
    return count == CountMax ? count : count + loop_count_t'(1);
  endfunction

  // Decide whether a record's slot survives a block outcome, and its count after the block
  function automatic settled_t settle(parcel_t pos, logic conds_before, loop_count_t count_next,
                                      blk_len_t len, logic [1:0] hist_cnt, logic [1:0] hist_bits,
                                      logic dir);
    settled_t settled;
    logic outcome;
    settled.kept = blk_len_t'(pos) < len && 2'(conds_before) < hist_cnt;
    outcome = hist_bits[conds_before];
    settled.matched = outcome == dir;
    settled.count = settled.matched ? count_next : '0;
    return settled;
  endfunction

  // Keep the lowest set bit
  function automatic logic [Entries-1:0] lowest_bit(logic [Entries-1:0] bits);
    logic [Entries-1:0] below;
    below = bits;
    for (int span = 1; span < Entries; span = span * 2) begin
      below = below | (below << span);
    end
    return bits & ~(below << 1);
  endfunction

  // Keep the highest set bit
  function automatic logic [Records-1:0] highest_bit(logic [Records-1:0] bits);
    logic [Records-1:0] above;
    above = bits;
    for (int span = 1; span < Records; span = span * 2) begin
      above = above | (above >> span);
    end
    return bits & ~(above >> 1);
  endfunction

  // Encode a one-hot entry vector
  function automatic loop_idx_t encode(logic [Entries-1:0] onehot);
    loop_idx_t idx;
    idx = '0;
    for (int e = 0; e < Entries; e++) begin
      idx = idx | (onehot[e] ? loop_idx_t'(e) : '0);
    end
    return idx;
  endfunction

  // State
  table_array_t table_q;
  table_array_t table_d;
  record_array_t record_q;
  count_array_t spec_q;
  count_array_t spec_d;

  // Look up the block key in S2
  loop_tag_t rd_key;
  logic rd_fire;
  logic [1:0][Entries-1:0] rd_match;
  logic [Entries-1:0] rd_pick;

  assign rd_key  = loop_tag_of(rd_pc_i);
  assign rd_fire = rd_valid_i && enable_i;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      for (int s = 0; s < 2; s++) begin
        rd_match[s][e] = table_q[e].valid && table_q[e].tag == rd_key && table_q[e].slot == 1'(s);
      end
    end
    rd_pick = rd_match[0] != '0 ? lowest_bit(rd_match[0]) : lowest_bit(rd_match[1]);
  end

  // Carry the match to S3
  // The matched entry's fields are taken as the entry holds them at the start of the S3 cycle. The
  // response has its own flops, zero without a hit, so that loop_rsp_o leaves the block straight
  // from them. The S3 record reads separate copies, and its copy of the hit is inverted to keep
  // synthesis from merging it with the response flop.
  loop_idx_t rd_idx;
  logic rd_hit;
  logic rd_confident;
  logic rd_dir;
  loop_count_t rd_trip;
  loop_count_t rd_spec;
  logic rd_at_trip;
  ol_loop_rsp_t rsp_q;
  logic s3_miss_q;
  loop_idx_t s3_idx_q;
  logic s3_slot_q;
  logic s3_dir_q;
  loop_count_t s3_spec_q;

  assign rd_idx = encode(rd_pick);
  assign rd_hit = rd_pick != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q     <= '0;
      s3_miss_q <= 1'b1;
      s3_idx_q  <= '0;
      s3_slot_q <= 1'b0;
      s3_dir_q  <= 1'b0;
      s3_spec_q <= '0;
    end else begin
      rsp_q <= '0;
      s3_miss_q <= !(rd_fire && rd_hit && !clear_i);
      if (rd_fire && rd_hit && !clear_i) begin
        rsp_q.hit       <= 1'b1;
        rsp_q.idx       <= rd_idx;
        rsp_q.slot      <= rd_match[0] == '0;
        rsp_q.confident <= rd_confident;
        rsp_q.dir       <= rd_at_trip ? !rd_dir : rd_dir;
        rsp_q.iter      <= rd_spec;
        rsp_q.trip      <= rd_trip;
      end
      if (rd_fire) begin
        s3_idx_q  <= rd_idx;
        s3_slot_q <= rd_match[0] == '0;
        s3_dir_q  <= rd_dir;
        s3_spec_q <= rd_spec;
      end
    end
  end

  assign rsp_o = rsp_q;

  // Pick the flush of the sources ahead of the S3 override
  // An S3 override names the block in S3, which is younger than every record and has none of its
  // own, so it removes and restores nothing. Its late valid therefore only picks the settled S3
  // record, and every other flush term is formed from the redirect and S4 flushes.
  ol_flush_t flush;
  logic s3_override;

  always_comb begin
    if (redir_flush_i.valid) begin
      flush = redir_flush_i;
    end else if (ovr_s4_i.valid) begin
      flush = ovr_s4_i;
    end else begin
      flush = '0;
    end
  end

  assign s3_override = !flush.valid && ovr_s3_i.valid;

  // Decode the flush and the retire
  ftq_idx_t flush_idx;
  logic flush_keeps;
  ftq_idx_t retire_idx;

  assign flush_idx   = flush.id[FtqIdxBits-1:0];
  assign flush_keeps = flush.valid && !flush.whole;
  assign retire_idx  = retire_id_i[FtqIdxBits-1:0];

  // Place every record against the flushed block
  // The flushed index is decoded once and each record reads its own bits of the decode, which keeps
  // the fanout of the late flush ID low.
  logic [Records-1:0] flush_at;
  logic [Records-1:0] flush_above;
  logic [Records-1:0] younger;
  logic [Records-1:0] at_flush;

  assign flush_at = record_mask_t'(1) << flush_idx;

  always_comb begin
    for (int i = 0; i < Records; i++) begin
      flush_above[i] = ftq_idx_t'(i) > flush_idx;
      younger[i] = flush_above[i] ? record_q[i].wrap == flush.id[FtqIdxBits] :
          !flush_at[i] && record_q[i].wrap != flush.id[FtqIdxBits];
      at_flush[i] = flush_at[i] || younger[i];
    end
  end

  // Find the kept records that stay past this cycle's retire
  logic [Records-1:0] live;
  logic [Records-1:0] prior_live;

  always_comb begin
    for (int i = 0; i < Records; i++) begin
      live[i] = record_q[i].valid && record_q[i].kept &&
          !(retire_valid_i && retire_idx == ftq_idx_t'(i));
      prior_live[i] = record_q[i].prior_valid &&
          !(retire_valid_i && record_q[i].prior_id == retire_id_i);
    end
  end

  // Place the prior record of every record against the flushed block
  // A prior record that stays live is a valid record at its own index, so it reads the placement of
  // that record.
  logic [Records-1:0] prior_at_flush;

  always_comb begin
    for (int i = 0; i < Records; i++) begin
      prior_at_flush[i] = |(at_flush & (record_mask_t'(1) << record_q[i].prior_id[FtqIdxBits-1:0]));
    end
  end

  // Link the S3 record to the youngest kept record of its entry
  // Every record is older than the block in S3, so the youngest one is the first found going down
  // from the block's index and wrapping once. The link is found both with the retiring record and
  // without it, so that the late retire valid only picks one.
  logic [1:0][Records-1:0] s3_names;
  logic [1:0][Records-1:0] s3_older;
  logic [1:0][Records-1:0] s3_prior_pick;
  logic [Records-1:0] s3_below;
  logic [1:0] s3_prior_found;
  ftq_id_t [1:0] s3_prior_ids;
  logic s3_prior_valid;
  ftq_id_t s3_prior_id;

  always_comb begin
    for (int i = 0; i < Records; i++) begin
      s3_below[i] = ftq_idx_t'(i) < s3_id_i[FtqIdxBits-1:0];
    end
    for (int r = 0; r < 2; r++) begin
      for (int i = 0; i < Records; i++) begin
        s3_names[r][i] = record_q[i].valid && record_q[i].kept && record_q[i].idx == s3_idx_q &&
            !(r == 1 && retire_idx == ftq_idx_t'(i));
      end
      s3_older[r] = s3_names[r] & s3_below;
      s3_prior_pick[r] = highest_bit(s3_older[r] != '0 ? s3_older[r] : s3_names[r]);
      s3_prior_found[r] = s3_names[r] != '0;
      s3_prior_ids[r] = '0;
      for (int i = 0; i < Records; i++) begin
        s3_prior_ids[r] = s3_prior_ids[r] |
            (s3_prior_pick[r][i] ? {record_q[i].wrap, ftq_idx_t'(i)} : '0);
      end
    end
  end

  assign s3_prior_valid = retire_valid_i ? s3_prior_found[1] : s3_prior_found[0];
  assign s3_prior_id = retire_valid_i ? s3_prior_ids[1] : s3_prior_ids[0];

  // Form the S3 record
  // An override of the block in S3 settles its new record from the flush instead. The record is
  // settled for the S3 prediction, an earlier flush and the S3 override, and picked last.
  logic s3_slot_valid;
  br_kind_t s3_slot_kind;
  parcel_t s3_slot_pos;
  logic s3_takes_flush;
  logic s3_fire;
  loop_record_t s3_record;
  settled_t s3_settled;
  settled_t s3_pred_settled;
  settled_t s3_flush_settled;
  settled_t s3_override_settled;

  assign s3_slot_valid = s3_pred_i.slot[s3_slot_q].valid;
  assign s3_slot_kind = s3_pred_i.slot[s3_slot_q].kind;
  assign s3_slot_pos = s3_pred_i.slot[s3_slot_q].pos;
  assign s3_takes_flush = flush_keeps && flush.id == s3_id_i;
  assign s3_fire = s3_valid_i && (!flush.valid || s3_takes_flush);

  always_comb begin
    s3_record = '0;
    s3_record.valid = !s3_miss_q && s3_slot_valid && s3_slot_kind == BR_COND;
    s3_record.wrap = s3_id_i[FtqIdxBits];
    s3_record.idx = s3_idx_q;
    s3_record.pos = s3_slot_pos;
    s3_record.conds_before = s3_slot_q && s3_pred_i.slot[0].valid &&
        s3_pred_i.slot[0].kind == BR_COND;
    s3_record.count_before = s3_spec_q;
    s3_record.prior_valid = s3_prior_valid;
    s3_record.prior_id = s3_prior_id;
    s3_flush_settled = settle(
      s3_record.pos,
      s3_record.conds_before,
      count_up(
        s3_record.count_before
      ),
      flush.cut,
      flush.hist_cnt,
      flush.hist_bits,
      s3_dir_q
    );
    s3_override_settled = settle(
      s3_record.pos,
      s3_record.conds_before,
      count_up(
        s3_record.count_before
      ),
      ovr_s3_i.cut,
      ovr_s3_i.hist_cnt,
      ovr_s3_i.hist_bits,
      s3_dir_q
    );
    s3_pred_settled = settle(
      s3_record.pos,
      s3_record.conds_before,
      count_up(
        s3_record.count_before
      ),
      s3_pred_i.len,
      s3_pred_i.hist_cnt,
      s3_pred_i.hist_bits,
      s3_dir_q
    );
    if (s3_override) begin
      s3_settled = s3_override_settled;
    end else if (s3_takes_flush) begin
      s3_settled = s3_flush_settled;
    end else begin
      s3_settled = s3_pred_settled;
    end
    s3_record.kept = s3_settled.kept;
  end

  // Settle the record of a block that a flush keeps
  // Each record's entry direction and next count are formed ahead of the flush, so that the flush
  // only selects them.
  logic [Records-1:0] record_dir;
  loop_count_t [Records-1:0] record_next;
  logic flush_valid_record;
  loop_idx_t flush_entry;
  parcel_t flush_pos;
  logic flush_conds_before;
  loop_count_t flush_next;
  logic flush_dir;
  settled_t flush_settled;

  always_comb begin
    for (int i = 0; i < Records; i++) begin
      record_dir[i]  = table_q[record_q[i].idx].dir;
      record_next[i] = count_up(record_q[i].count_before);
    end
    flush_valid_record = 1'b0;
    flush_entry = '0;
    flush_pos = '0;
    flush_conds_before = 1'b0;
    flush_next = '0;
    flush_dir = 1'b0;
    for (int i = 0; i < Records; i++) begin
      flush_valid_record = flush_valid_record | (flush_at[i] && record_q[i].valid);
      flush_entry = flush_entry | (flush_at[i] ? record_q[i].idx : '0);
      flush_pos = flush_pos | (flush_at[i] ? record_q[i].pos : '0);
      flush_conds_before = flush_conds_before | (flush_at[i] && record_q[i].conds_before);
      flush_next = flush_next | (flush_at[i] ? record_next[i] : '0);
      flush_dir = flush_dir | (flush_at[i] && record_dir[i]);
    end
    flush_settled = settle(
      flush_pos,
      flush_conds_before,
      flush_next,
      flush.cut,
      flush.hist_cnt,
      flush.hist_bits,
      flush_dir
    );
  end

  // Select the one record written this cycle, its entry and the count after its block
  logic write_valid;
  ftq_idx_t write_idx;
  logic write_kept;
  loop_idx_t write_entry;
  loop_count_t write_after;
  loop_count_t write_next;
  logic write_matched;

  always_comb begin
    write_valid   = 1'b0;
    write_idx     = flush_idx;
    write_kept    = flush_valid_record && flush_settled.kept;
    write_entry   = flush_entry;
    write_after   = flush_settled.count;
    write_next    = flush_next;
    write_matched = flush_settled.matched;
    if (s3_fire) begin
      write_valid   = 1'b1;
      write_idx     = s3_id_i[FtqIdxBits-1:0];
      write_kept    = s3_record.valid && s3_record.kept;
      write_entry   = s3_record.idx;
      write_after   = s3_settled.count;
      write_next    = count_up(s3_spec_q);
      write_matched = s3_settled.matched;
    end else if (flush_keeps) begin
      write_valid = 1'b1;
    end
  end

  // Drop records at a flush and at retire, and links to a retired record
  logic [Records-1:0] removed;
  record_array_t record_d;

  always_comb begin
    for (int i = 0; i < Records; i++) begin
      removed[i] = flush.valid && (younger[i] || (flush.whole && flush_at[i]));
      removed[i] = removed[i] || (retire_valid_i && ftq_idx_t'(i) == retire_idx);
    end
  end

  // A flush rewrite changes only the kept bit of its record. A retire clears the links to it as the
  // records held them, because a new S3 record never links to the retiring one.
  always_comb begin
    record_d = record_q;
    for (int i = 0; i < Records; i++) begin
      if (s3_fire && s3_id_i[FtqIdxBits-1:0] == ftq_idx_t'(i)) begin
        record_d[i] = s3_record;
      end else begin
        if (flush_keeps && flush_at[i]) begin
          record_d[i].kept = flush_settled.kept;
        end
        if (retire_valid_i && record_q[i].prior_id == retire_id_i) begin
          record_d[i].prior_valid = 1'b0;
        end
      end
      if (removed[i]) begin
        record_d[i].valid = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q <= '0;
    end else if (clear_i) begin
      record_q <= '0;
    end else begin
      record_q <= record_d;
    end
  end

  // Train the committed entry at retire
  logic train_fire;
  loop_tag_t train_key;
  logic train_hit;
  loop_idx_t train_idx;
  logic train_slot;
  logic train_outcome;
  logic [Entries-1:0] train_at;
  logic [Entries-1:0] train_holds;
  logic train_same;
  logic [1:0] alloc_want;
  logic alloc_slot;
  logic alloc_outcome;
  logic [Entries-1:0] invalid_entries;
  logic [Entries-1:0] old_entries;
  logic [Entries-1:0] victim;

  assign train_fire = retire_valid_i && upd_valid_i && enable_i && !clear_i;
  assign train_key = loop_tag_of(upd_i.start);
  assign train_hit = upd_i.meta.loop.hit;
  assign train_idx = upd_i.meta.loop.idx;
  assign train_slot = upd_i.meta.loop.slot;
  assign train_outcome = upd_i.cond_taken[train_slot];

  // Find the trained entry
  // The index is decoded and each entry compares its own tag, so that no late field selects a
  // whole entry.
  assign train_at = table_mask_t'(1) << train_idx;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      train_holds[e] = train_at[e] && table_q[e].valid && table_q[e].tag == train_key &&
          table_q[e].slot == train_slot;
    end
  end

  assign train_same = train_hit && train_holds != '0 && upd_i.cond_valid[train_slot];

  // Pick the slot and entry of an allocation
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      alloc_want[s] = !train_hit && upd_i.cond_valid[s] &&
          upd_i.meta.tage_dir[s] != upd_i.cond_taken[s];
    end
    alloc_slot = !alloc_want[0];
    alloc_outcome = upd_i.cond_taken[alloc_slot];
    for (int e = 0; e < Entries; e++) begin
      invalid_entries[e] = !table_q[e].valid;
      old_entries[e] = table_q[e].valid && table_q[e].age == '0;
    end
    victim = invalid_entries != '0 ? lowest_bit(invalid_entries) : lowest_bit(old_entries);
  end

  // Count an iteration or settle an exit in every entry
  // An exit with no iteration drops the entry, because its dir does not continue a loop. Both
  // outcomes are formed for every entry, so that the late index and outcome only pick one.
  table_array_t continue_next;
  table_array_t exit_next;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      continue_next[e] = table_q[e];
      if (table_q[e].iter == CountMax) begin
        continue_next[e].valid = 1'b0;
      end else begin
        continue_next[e].iter = table_q[e].iter + loop_count_t'(1);
      end

      exit_next[e] = table_q[e];
      if (table_q[e].iter == '0) begin
        exit_next[e].valid = 1'b0;
      end else if (table_q[e].iter == table_q[e].trip) begin
        exit_next[e].conf = table_q[e].conf == ConfMax ? ConfMax : table_q[e].conf + 2'd1;
        exit_next[e].age  = AgeMax;
      end else begin
        exit_next[e].trip = table_q[e].iter;
        exit_next[e].conf = '0;
      end
      exit_next[e].iter = '0;
    end
  end

  // Form the next table
  always_comb begin
    table_d = table_q;
    if (clear_i) begin
      table_d = '0;
    end else if (train_fire && train_same) begin
      for (int e = 0; e < Entries; e++) begin
        if (train_at[e]) begin
          table_d[e] = train_outcome == table_q[e].dir ? continue_next[e] : exit_next[e];
        end
      end
    end else if (train_fire && alloc_want != 2'b00) begin
      if (victim != '0) begin
        for (int e = 0; e < Entries; e++) begin
          if (victim[e]) begin
            table_d[e] = '{
                valid: 1'b1,
                tag: train_key,
                slot: alloc_slot,
                dir: !alloc_outcome,
                trip: '0,
                iter: '0,
                conf: '0,
                age: AgeMax
            };
          end
        end
      end else begin
        for (int e = 0; e < Entries; e++) begin
          if (table_q[e].valid && table_q[e].age != '0) begin
            table_d[e].age = table_q[e].age - 2'd1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_q <= '0;
    end else begin
      table_q <= table_d;
    end
  end

  // Find the records that restore an entry at a flush
  // The oldest record of an entry that the flush removes or rewrites restores the count before its
  // block, which is the count after its prior record. Without a prior record that stays, the entry
  // falls back to its committed count.
  logic [Records-1:0] restores;
  logic [Entries-1:0] named;
  logic [Entries-1:0] restored;
  logic [Entries-1:0] restored_prior;
  count_array_t restored_count;

  always_comb begin
    for (int i = 0; i < Records; i++) begin
      restores[i] = live[i] && at_flush[i] && !(prior_live[i] && prior_at_flush[i]);
    end
    for (int e = 0; e < Entries; e++) begin
      named[e] = 1'b0;
      restored[e] = 1'b0;
      restored_prior[e] = 1'b0;
      restored_count[e] = '0;
      for (int i = 0; i < Records; i++) begin
        if (record_q[i].idx == loop_idx_t'(e)) begin
          named[e] = named[e] || live[i];
          restored[e] = restored[e] || restores[i];
          restored_prior[e] = restored_prior[e] || (restores[i] && prior_live[i]);
          restored_count[e] = restored_count[e] |
              (restores[i] && prior_live[i] ? record_q[i].count_before : '0);
        end
      end
    end
  end

  // Update the speculative counts
  // A record written in a cycle where its own block retires is dropped with it.
  logic write_counts;

  assign write_counts = write_valid && write_kept && !(retire_valid_i && retire_idx == write_idx);

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      if (write_counts && write_entry == loop_idx_t'(e)) begin
        spec_d[e] = write_after;
      end else if (flush.valid && restored[e]) begin
        spec_d[e] = restored_prior[e] ? restored_count[e] : table_d[e].iter;
      end else if (named[e]) begin
        spec_d[e] = spec_q[e];
      end else begin
        spec_d[e] = table_d[e].iter;
      end
    end
  end

  // Read the S2 match from the current table
  loop_entry_t rd_entry;
  loop_count_t rd_spec_kept;
  logic [Records-1:0] rd_records;
  logic rd_named;

  always_comb begin
    rd_entry = '0;
    rd_spec_kept = '0;
    for (int e = 0; e < Entries; e++) begin
      rd_entry = rd_entry | (rd_pick[e] ? table_q[e] : '0);
      rd_spec_kept = rd_spec_kept | (rd_pick[e] ? spec_q[e] : '0);
    end
    for (int i = 0; i < Records; i++) begin
      rd_records[i] = rd_hit && record_q[i].idx == rd_idx;
    end
    rd_named = |(live & rd_records);
  end

  // Find what training does to the S2 match
  // Every state that this cycle's training can leave in the matched entry is prepared from the
  // current table, and the commit update only picks one. Matching the lookup key stands in for
  // reading the trained entry's tag, because a matched entry holds that key.
  typedef enum logic [2:0] {
    RD_KEEP,
    RD_CONTINUE,
    RD_EXIT,
    RD_ALLOC,
    RD_CLEAR
  } rd_change_t;

  localparam int unsigned RdChanges = 5;

  logic rd_trained;
  logic [RdChanges-1:0] rd_change;

  assign rd_trained = train_fire && train_hit && rd_hit && train_idx == rd_idx &&
      train_key == rd_key && train_slot == rd_entry.slot && upd_i.cond_valid[train_slot];

  always_comb begin
    rd_change = '0;
    if (clear_i) begin
      rd_change[RD_CLEAR] = 1'b1;
    end else if (rd_trained) begin
      rd_change[RD_CONTINUE] = train_outcome == rd_entry.dir;
      rd_change[RD_EXIT] = train_outcome != rd_entry.dir;
    end else if (train_fire && alloc_want != 2'b00 && (victim & rd_pick) != '0) begin
      rd_change[RD_ALLOC] = 1'b1;
    end else begin
      rd_change[RD_KEEP] = 1'b1;
    end
  end

  // Prepare the matched entry after each change
  // An exit at count zero drops the entry and an exit at the trip count raises its confidence, and
  // both keep the trip count.
  loop_count_t [RdChanges-1:0] change_iter;
  loop_count_t [RdChanges-1:0] change_trip;
  logic [RdChanges-1:0] change_dir;
  logic [RdChanges-1:0] change_confident;

  always_comb begin
    change_iter = '0;
    change_trip = '0;
    change_dir = '0;
    change_confident = '0;

    change_iter[RD_KEEP] = rd_entry.iter;
    change_trip[RD_KEEP] = rd_entry.trip;
    change_dir[RD_KEEP] = rd_entry.dir;
    change_confident[RD_KEEP] = rd_entry.valid && rd_entry.conf == ConfMax;

    change_iter[RD_CONTINUE] = count_up(rd_entry.iter);
    change_trip[RD_CONTINUE] = rd_entry.trip;
    change_dir[RD_CONTINUE] = rd_entry.dir;
    change_confident[RD_CONTINUE] = change_confident[RD_KEEP] && rd_entry.iter != CountMax;

    change_trip[RD_EXIT] = rd_entry.iter == '0 ? rd_entry.trip : rd_entry.iter;
    change_dir[RD_EXIT] = rd_entry.dir;
    change_confident[RD_EXIT] = rd_entry.valid && rd_entry.iter != '0 &&
        rd_entry.iter == rd_entry.trip && rd_entry.conf >= ConfMax - 2'd1;

    change_dir[RD_ALLOC] = !alloc_outcome;
  end

  // Compare every count source with the trip count after each change
  // Records are compared one by one ahead of the flush, so that the flush and the retire only pick
  // the result.
  logic [Records-1:0][RdChanges-1:0] record_at_trip;
  logic [RdChanges-1:0] kept_at_trip;
  logic [RdChanges-1:0] iter_at_trip;

  always_comb begin
    for (int c = 0; c < RdChanges; c++) begin
      for (int i = 0; i < Records; i++) begin
        record_at_trip[i][c] = record_q[i].count_before == change_trip[c];
      end
      kept_at_trip[c] = rd_spec_kept == change_trip[c];
      iter_at_trip[c] = change_iter[c] == change_trip[c];
    end
  end

  // Restore the S2 match at a flush
  // The restore is formed once more for the matched entry alone, with no select of the next counts.
  logic [Records-1:0] rd_restores;
  logic rd_restored;
  logic rd_restored_prior;
  loop_count_t rd_restored_count;

  always_comb begin
    rd_restores = restores & rd_records;
    rd_restored = flush.valid && rd_restores != '0;
    rd_restored_prior = |(rd_restores & prior_live);
    rd_restored_count = '0;
    for (int i = 0; i < Records; i++) begin
      rd_restored_count = rd_restored_count |
          (rd_restores[i] && prior_live[i] ? record_q[i].count_before : '0);
    end
  end

  // Pick every count source but the record write
  logic [RdChanges-1:0] other_at_trip;
  loop_count_t [RdChanges-1:0] other_spec;

  always_comb begin
    for (int c = 0; c < RdChanges; c++) begin
      other_at_trip[c] = 1'b0;
      for (int i = 0; i < Records; i++) begin
        other_at_trip[c] = other_at_trip[c] |
            (rd_restores[i] && prior_live[i] && record_at_trip[i][c]);
      end
      if (rd_restored) begin
        other_spec[c] = rd_restored_prior ? rd_restored_count : change_iter[c];
        other_at_trip[c] = rd_restored_prior ? other_at_trip[c] : iter_at_trip[c];
      end else if (rd_named) begin
        other_spec[c] = rd_spec_kept;
        other_at_trip[c] = kept_at_trip[c];
      end else begin
        other_spec[c] = change_iter[c];
        other_at_trip[c] = iter_at_trip[c];
      end
    end
  end

  // Pick the change, then the record write
  // A record write is decided by the length and history bits of the flush, which arrive last, so
  // its count and compare are picked after the others.
  logic rd_from_write;
  loop_count_t rd_other_spec;
  logic rd_other_at_trip;
  logic [1:0] rd_write_at_trip;

  assign rd_from_write = write_counts && write_entry == rd_idx;

  always_comb begin
    rd_other_spec = '0;
    rd_other_at_trip = 1'b0;
    rd_write_at_trip = '0;
    rd_trip = '0;
    rd_dir = 1'b0;
    rd_confident = 1'b0;
    for (int c = 0; c < RdChanges; c++) begin
      rd_other_spec = rd_other_spec | (rd_change[c] ? other_spec[c] : '0);
      rd_other_at_trip = rd_other_at_trip | (rd_change[c] && other_at_trip[c]);
      rd_write_at_trip[0] = rd_write_at_trip[0] | (rd_change[c] && change_trip[c] == '0);
      rd_write_at_trip[1] = rd_write_at_trip[1] | (rd_change[c] && write_next == change_trip[c]);
      rd_trip = rd_trip | (rd_change[c] ? change_trip[c] : '0);
      rd_dir = rd_dir | (rd_change[c] && change_dir[c]);
      rd_confident = rd_confident | (rd_change[c] && change_confident[c]);
    end
    rd_spec = rd_from_write ? write_after : rd_other_spec;
    rd_at_trip = rd_from_write ? rd_write_at_trip[write_matched] : rd_other_at_trip;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spec_q <= '0;
    end else if (clear_i) begin
      spec_q <= '0;
    end else begin
      spec_q <= spec_d;
    end
  end

  // Count the entries written
  // The count is taken from the training decision, not from a compare of every next entry, because
  // the commit update arrives late in the cycle and the counter adder follows. A training write
  // always changes its entry and an allocation its victim. An allocation that finds no victim ages
  // every entry, because each one is then valid and not yet old.
  logic [LoopIdxBits:0] clear_count;

  always_comb begin
    clear_count = '0;
    for (int e = 0; e < Entries; e++) begin
      clear_count = clear_count + (LoopIdxBits + 1)'(table_q[e] != '0);
    end
  end

  always_comb begin
    if (clear_i) begin
      write_count_o = clear_count;
    end else if (train_fire && train_same) begin
      write_count_o = (LoopIdxBits + 1)'(1);
    end else if (train_fire && alloc_want != 2'b00) begin
      write_count_o = victim != '0 ? (LoopIdxBits + 1)'(1) : (LoopIdxBits + 1)'(Entries);
    end else begin
      write_count_o = '0;
    end
  end

  // Trace and counted events
  assign spec_o = spec_q;
  assign read_o = rd_fire;

  // Check parameters
  if (Entries != LoopEntries || Records != FtqEntries) begin : gen_size_check
    $error("ol_loop needs the package loop and FTQ sizes");
  end

`ifndef SYNTHESIS
  // Keep the count after the block of every record
  loop_count_t [Records-1:0] after_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_q <= '0;
    end else if (write_valid) begin
      after_q[write_idx] <= write_after;
    end
  end

  // Search the records by the definition, youngest by ID distance
  function automatic count_array_t search_counts(
      record_array_t records, loop_count_t [Records-1:0] after, table_array_t entries);
    count_array_t counts;
    logic [Entries-1:0] found;
    ftq_id_t [Entries-1:0] found_id;
    ftq_id_t id;
    ftq_id_t distance;
    for (int e = 0; e < Entries; e++) begin
      counts[e] = entries[e].iter;
    end
    found = '0;
    found_id = '0;
    for (int i = 0; i < Records; i++) begin
      if (records[i].valid && records[i].kept) begin
        id = {records[i].wrap, ftq_idx_t'(i)};
        distance = id - found_id[records[i].idx];
        if (!found[records[i].idx] || (distance != '0 && !distance[FtqIdxBits])) begin
          found[records[i].idx] = 1'b1;
          found_id[records[i].idx] = id;
          counts[records[i].idx] = after[i];
        end
      end
    end
    return counts;
  endfunction

  // Count the changed entries by the definition
  function automatic logic [LoopIdxBits:0] changed_entries(table_array_t old_table,
                                                           table_array_t new_table);
    logic [LoopIdxBits:0] count;
    count = '0;
    for (int e = 0; e < Entries; e++) begin
      count = count + (LoopIdxBits + 1)'(new_table[e] != old_table[e]);
    end
    return count;
  endfunction

  // Track the retire and S3 pointers
  ftq_id_t retire_ptr_q;
  ftq_id_t s3_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_ptr_q <= '0;
      s3_ptr_q <= '0;
    end else begin
      if (retire_valid_i) begin
        retire_ptr_q <= retire_id_i + ftq_id_t'(1);
      end
      if (flush_i.valid) begin
        s3_ptr_q <= flush_i.whole ? flush_i.id : flush_i.id + ftq_id_t'(1);
      end else if (s3_valid_i) begin
        s3_ptr_q <= s3_id_i + ftq_id_t'(1);
      end
    end
  end

  // Link the S3 record by the definition
  logic [Records-1:0] link_names;
  logic [Records-1:0] link_pick;
  ftq_id_t link_id;

  always_comb begin
    for (int i = 0; i < Records; i++) begin
      link_names[i] = live[i] && record_q[i].idx == s3_idx_q;
    end
    link_pick = highest_bit((link_names & s3_below) != '0 ? link_names & s3_below : link_names);
    link_id   = '0;
    for (int i = 0; i < Records; i++) begin
      link_id = link_id | (link_pick[i] ? {record_q[i].wrap, ftq_idx_t'(i)} : '0);
    end
  end

  // Form the broadcast from the local pick, and place the records against an S3 override
  ol_flush_t picked_flush;
  logic [Records-1:0] record_valid;
  logic [Records-1:0] override_younger;

  assign picked_flush = flush.valid ? flush : s3_override ? ovr_s3_i : '0;

  always_comb begin
    for (int i = 0; i < Records; i++) begin
      record_valid[i] = record_q[i].valid;
      override_younger[i] = ftq_idx_t'(i) > ovr_s3_i.id[FtqIdxBits-1:0] ?
          record_q[i].wrap == ovr_s3_i.id[FtqIdxBits] :
          ftq_idx_t'(i) != ovr_s3_i.id[FtqIdxBits-1:0] &&
          record_q[i].wrap != ovr_s3_i.id[FtqIdxBits];
    end
  end

  // Assertions
  for (genvar i = 0; i < Records; i++) begin : gen_record_checks
    RecordInFlight_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     record_q[i].valid |-> ftq_id_t'({record_q[i].wrap, ftq_idx_t'(i)} -
                                                      retire_ptr_q) <
                     s3_ptr_q - retire_ptr_q);
    PriorLinked_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     record_q[i].valid && record_q[i].prior_valid |->
                     record_q[record_q[i].prior_id[FtqIdxBits-1:0]].valid &&
                     record_q[record_q[i].prior_id[FtqIdxBits-1:0]].kept &&
                     record_q[record_q[i].prior_id[FtqIdxBits-1:0]].wrap ==
                     record_q[i].prior_id[FtqIdxBits] &&
                     record_q[record_q[i].prior_id[FtqIdxBits-1:0]].idx == record_q[i].idx &&
                     after_q[record_q[i].prior_id[FtqIdxBits-1:0]] == record_q[i].count_before);
  end
  S3SlotFree_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s3_fire |-> !record_q[s3_id_i[FtqIdxBits-1:0]].valid);
  S3InOrder_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s3_valid_i && !flush_i.valid |-> s3_id_i == s3_ptr_q);
  S3NotRecorded_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s3_valid_i && !flush_i.valid |-> !record_q[s3_id_i[FtqIdxBits-1:0]].valid);
  S3OverrideInS3_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s3_override |-> s3_valid_i && ovr_s3_i.id == s3_id_i && !ovr_s3_i.whole);
  S3OverrideRemovesNone_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s3_override |-> (override_younger & record_valid) == '0 &&
                   !record_q[s3_id_i[FtqIdxBits-1:0]].valid);
  S3LinkPick_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s3_prior_valid == (link_names != '0) && s3_prior_id == link_id);
  LinkNotRetiring_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s3_fire && retire_valid_i && s3_prior_valid |-> s3_prior_id != retire_id_i);
  FlushPick_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) picked_flush == flush_i);
  FlushRecordMatches_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   flush.valid && record_q[flush_idx].valid |->
                   record_q[flush_idx].wrap == flush.id[FtqIdxBits]);
  RetireRecordMatches_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   retire_valid_i && record_q[retire_idx].valid |->
                   record_q[retire_idx].wrap == retire_id_i[FtqIdxBits]);
  UpdateWithRetire_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_valid_i |-> retire_valid_i);
  S3HitCopy_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_q.hit == !s3_miss_q);
  S3FieldsCurrent_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_q.hit |-> s3_spec_q == spec_q[s3_idx_q] && rsp_q.iter == s3_spec_q &&
                   rsp_q.idx == s3_idx_q && rsp_q.slot == s3_slot_q &&
                   s3_dir_q == table_q[s3_idx_q].dir && rsp_q.trip == table_q[s3_idx_q].trip &&
                   rsp_q.dir == (spec_q[s3_idx_q] == table_q[s3_idx_q].trip ?
                                 !table_q[s3_idx_q].dir : table_q[s3_idx_q].dir) &&
                   rsp_q.confident == (table_q[s3_idx_q].valid &&
                                       table_q[s3_idx_q].conf == ConfMax));
  WriteCountChanged_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_count_o == changed_entries(
      table_q, table_d
  ));
  CountsMatchSearch_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spec_q == search_counts(
      record_q, after_q, table_q
  ));
`endif

endmodule
