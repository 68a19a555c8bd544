// Predecode and instruction buffer unit test

module tb_predec;
  import ol_pkg::*;

  // Test plan
  localparam int unsigned Seeds = 8;
  localparam int unsigned RandomCycles = 12000;
  localparam int unsigned ResetCycle = 7000;
  localparam int unsigned StreamCycles = 3000;
  localparam int unsigned StreamWarmup = 200;
  localparam int unsigned RegionParcels = 8192;
  localparam int unsigned Ids = 2 * FtqEntries;
  localparam int unsigned CandidateMax = 64;
  localparam real StreamIpcTarget = 3.5;
  localparam real ShortBlockRateTarget = 0.95;

  // Expected instruction at the decode port
  typedef struct packed {
    logic [31:0] insn;
    pc_t         pc;
    parcel_t     off;
    logic        rvc;
    logic        last;
    logic        pred_taken;
    pc_t         pred_target;
    logic        fault;
  } exp_lane_t;

  // Expected decode redirect
  typedef struct packed {
    logic     valid;
    parcel_t  off;
    logic     rvc;
    br_kind_t kind;
    logic     taken;
    logic     cut_before;
    pc_t      target;
    logic     ras;
    logic     update;
  } exp_redir_t;

  // Delivered instruction a back-end redirect may name
  typedef struct packed {
    ftq_id_t id;
    parcel_t off;
    logic    rvc;
  } candidate_t;

  // Design under test

  logic clk;
  logic rst_n;
  ol_flush_t flush;
  ol_flush_t redir_flush;
  ol_flush_t ovr_s4;
  ol_flush_t ovr_s3;
  pc_t ras_pc;
  logic rsp_valid;
  logic rsp_ready;
  ol_fetch_rsp_t rsp;
  ftq_id_t rsp_id;
  ftq_id_t view_id;
  logic view_final;
  ol_pred_t view_pred;
  ctx_id_t view_ctx;
  logic view_next_valid;
  pc_t view_next_start;
  logic dec_redir_valid;
  ol_redirect_t dec_redir;
  logic dec_redir_ras;
  logic upd_valid;
  ol_update_t upd;
  logic [PredecWidth-1:0] pd_valid;
  logic pd_ready;
  logic ibuf_space;
  ol_decode_t [PredecWidth-1:0] pd_out;
  logic clear;
  logic backend_valid;
  ol_redirect_t backend_redir;
  ftq_id_t head_id;
  logic [DecodeWidth-1:0] dec_valid;
  logic dec_ready;
  ol_decode_t [DecodeWidth-1:0] dec;
  logic [2:0] ev_lpbuf;

  // Loop storage, written and read by the blocks of the replay cases
  ol_lpbuf_mark_t view_mark;
  logic cap_valid;
  lpbuf_blk_t cap_index;
  blk_len_t cap_len;
  logic cap_ok;
  logic [BlockParcels-1:0][15:0] cap_parcels;
  lpbuf_blk_t rep_index;
  blk_len_t rep_len;
  logic rep_served;
  lpbuf_blk_t rep_load_idx;
  logic [BlockParcels:0][15:0] rep_load_data;
  logic [PredecWidth-1:0] pd_replay;

  ol_predec u_predec (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .redir_flush_i    (redir_flush),
      .ovr_s4_i         (ovr_s4),
      .ovr_s3_i         (ovr_s3),
      .flush_i          (flush),
      .ras_restore_pc_i (ras_pc),
      .rsp_valid_i      (rsp_valid),
      .rsp_ready_o      (rsp_ready),
      .rsp_i            (rsp),
      .rsp_id_i         (rsp_id),
      .view_id_o        (view_id),
      .view_next_id_o   (),
      .view_final_i     (view_final),
      .view_pred_i      (view_pred),
      .view_ctx_i       (view_ctx),
      .view_mark_i      (view_mark),
      .view_next_valid_i(view_next_valid),
      .view_next_start_i(view_next_start),
      .dec_redir_valid_o(dec_redir_valid),
      .dec_redir_o      (dec_redir),
      .dec_redir_ras_o  (dec_redir_ras),
      .upd_valid_o      (upd_valid),
      .upd_o            (upd),
      .cap_valid_o      (cap_valid),
      .cap_index_o      (cap_index),
      .cap_len_o        (cap_len),
      .cap_ok_o         (cap_ok),
      .cap_parcels_o    (cap_parcels),
      .rep_index_o      (rep_index),
      .rep_len_o        (rep_len),
      .rep_served_i     (rep_served),
      .rep_load_idx_o   (rep_load_idx),
      .rep_load_data_i  (rep_load_data),
      .out_valid_o      (pd_valid),
      .out_ready_i      (pd_ready),
      .out_space_i      (ibuf_space),
      .out_o            (pd_out),
      .out_replay_o     (pd_replay)
  );

  ol_lpbuf u_lpbuf (
      .clk_i          (clk),
      .store_clk_en_i (1'b1),
      .rst_ni         (rst_n),
      .enable_i       (1'b1),
      .clear_i        (clear),
      .cap_valid_i    (cap_valid),
      .cap_index_i    (cap_index),
      .cap_len_i      (cap_len),
      .cap_ok_i       (cap_ok),
      .cap_parcels_i  (cap_parcels),
      .rep_index_i    (rep_index),
      .rep_len_i      (rep_len),
      .rep_served_o   (rep_served),
      .rep_load_idx_i (rep_load_idx),
      .rep_load_data_o(rep_load_data)
  );

  // Predecode is held in a flush cycle outside the buffer, as in the top
  assign pd_ready = ibuf_space && !flush.valid;

  ol_ibuf u_ibuf (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .flush_i         (flush),
      .backend_valid_i (backend_valid),
      .backend_redir_i (backend_redir),
      .head_i          (head_id),
      .in_valid_i      (pd_valid),
      .in_ready_o      (ibuf_space),
      .in_i            (pd_out),
      .in_replay_i     (pd_replay),
      .dec_valid_o     (dec_valid),
      .dec_ready_i     (dec_ready),
      .dec_o           (dec),
      .ev_lpbuf_insns_o(ev_lpbuf)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Random numbers, memory image and faults

  longint unsigned rng;
  longint unsigned salt;

  function automatic int unsigned rnd(int unsigned n);
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 7);
    rng = rng ^ (rng << 17);
    return int'((rng >> 11) % longint'(n));
  endfunction

  function automatic bit chance(int unsigned percent);
    return rnd(100) < percent;
  endfunction

  // Draw the losing overrides from a stream of their own, so the other draws stay as they were
  longint unsigned loser_rng = 64'h2545_F491_4F6C_DD1D;

  function automatic int unsigned loser_rnd(int unsigned n);
    loser_rng = loser_rng ^ (loser_rng << 13);
    loser_rng = loser_rng ^ (loser_rng >> 7);
    loser_rng = loser_rng ^ (loser_rng << 17);
    return int'((loser_rng >> 11) % longint'(n));
  endfunction

  function automatic longint unsigned mix(longint unsigned x);
    x = (x ^ salt) * 64'h9E37_79B9_7F4A_7C15;
    x = x ^ (x >> 29);
    x = x * 64'hBF58_476D_1CE4_E5B9;
    return x ^ (x >> 32);
  endfunction

  logic [15:0] region[RegionParcels];
  pc_t base;
  bit stream_mode;
  bit directed;
  int unsigned fault_rate;
  bit directed_fault;
  pc_t directed_fault_pc;

  // Blocks of a directed case, allocated before any random one
  ol_pred_t forced_pred[$];
  int forced_err[$];
  ol_lpbuf_mark_t forced_mark[$];
  bit forced_unserved[$];
  bit replay_mode;

  // Block 0 of a directed case as delivered
  bit dir_seen;
  int dir_count;
  int dir_checked;
  bit dir_raised;
  bit dir_carry;

  function automatic logic [15:0] mem(pc_t a);
    pc_t rel;
    rel = a - base;
    if (stream_mode) begin
      // c.nop, then addi a0, a0, 1 in two parcels
      case (a % 3)
        0: return 16'h0001;
        1: return 16'h0513;
        default: return 16'h0015;
      endcase
    end
    if (rel < pc_t'(RegionParcels)) return region[rel[$clog2(RegionParcels):1]];
    return 16'(mix(longint'(a)));
  endfunction

  // Faults cover whole 16-byte granules
  function automatic bit addr_fault(pc_t a);
    if (directed && directed_fault) return a == directed_fault_pc;
    if (stream_mode || fault_rate == 0) return 1'b0;
    return mix(longint'(a[VaddrBits-1:4]) + 64'h1234) % 1000 < longint'(fault_rate);
  endfunction

  function automatic pc_t region_pc();
    return base + pc_t'(rnd(RegionParcels - 32));
  endfunction

  // Instruction encodings and the reference decoder

  function automatic bit is_link(logic [4:0] r);
    return r == 5'd1 || r == 5'd5;
  endfunction

  function automatic logic [31:0] enc_jal(logic [4:0] rd, int imm);
    logic [20:0] i;
    i = 21'(imm);
    return {i[20], i[10:1], i[11], i[19:12], rd, 7'b1101111};
  endfunction

  function automatic logic [31:0] enc_branch(logic [2:0] f3, int imm);
    logic [12:0] i;
    i = 13'(imm);
    return {i[12], i[10:5], 5'd9, 5'd8, f3, i[4:1], i[11], 7'b1100011};
  endfunction

  function automatic logic [31:0] enc_jalr(logic [4:0] rd, logic [4:0] rs1, logic [2:0] f3);
    return {12'h010, rs1, f3, rd, 7'b1100111};
  endfunction

  function automatic logic [15:0] enc_cj(int imm);
    logic [11:0] i;
    i = 12'(imm);
    return {3'b101, i[11], i[4], i[9:8], i[10], i[6], i[7], i[3:1], i[5], 2'b01};
  endfunction

  function automatic logic [15:0] enc_cb(bit bnez, int imm);
    logic [8:0] i;
    i = 9'(imm);
    return {2'b11, bnez, i[8], i[4:3], 3'd2, i[7:6], i[2:1], i[5], 2'b01};
  endfunction

  // Branch kind, size and immediate in bytes, from the ISA encodings
  function automatic void ref_decode(input logic [31:0] w, output br_kind_t kind, output bit rvc,
                                     output longint imm);
    logic [4:0] rd;
    logic [4:0] rs1;
    kind = BR_NONE;
    imm  = 0;
    rvc  = w[1:0] != 2'b11;
    if (rvc) begin
      rs1 = w[11:7];
      if (w[1:0] == 2'b01 && w[15:13] == 3'b101) begin
        kind = BR_JAL;
        imm  = longint'($signed({w[12], w[8], w[10:9], w[6], w[7], w[2], w[11], w[5:3], 1'b0}));
      end else if (w[1:0] == 2'b01 && w[15:14] == 2'b11) begin
        kind = BR_COND;
        imm  = longint'($signed({w[12], w[6:5], w[2], w[11:10], w[4:3], 1'b0}));
      end else if (w[1:0] == 2'b10 && w[15:13] == 3'b100 && w[6:2] == 5'd0 && rs1 != 5'd0) begin
        // c.jr writes x0, c.jalr writes x1
        rd = w[12] ? 5'd1 : 5'd0;
        if (!is_link(rd)) begin
          kind = is_link(rs1) ? BR_RET : BR_IJMP;
        end else begin
          kind = (is_link(rs1) && rs1 != rd) ? BR_RETCALL : BR_ICALL;
        end
      end
    end else begin
      rd  = w[11:7];
      rs1 = w[19:15];
      if (w[6:0] == 7'b1101111) begin
        kind = is_link(rd) ? BR_CALL : BR_JAL;
        imm  = longint'($signed({w[31], w[19:12], w[20], w[30:21], 1'b0}));
      end else if (w[6:0] == 7'b1100111 && w[14:12] == 3'b000) begin
        if (!is_link(rd)) begin
          kind = is_link(rs1) ? BR_RET : BR_IJMP;
        end else begin
          kind = (is_link(rs1) && rs1 != rd) ? BR_RETCALL : BR_ICALL;
        end
      end else if (w[6:0] == 7'b1100011 && w[14:12] != 3'b010 && w[14:12] != 3'b011) begin
        kind = BR_COND;
        imm  = longint'($signed({w[31], w[7], w[30:25], w[11:8], 1'b0}));
      end
    end
  endfunction

  function automatic bit is_direct(br_kind_t kind);
    return kind == BR_COND || kind == BR_JAL || kind == BR_CALL;
  endfunction

  // Fill the memory image with a random instruction stream
  task automatic build_region();
    int unsigned p;
    p = 0;
    while (p < RegionParcels - 1) begin
      int unsigned pick;
      int dest;
      int imm;
      logic [4:0] regs[4];
      logic [31:0] w;
      bit wide;
      regs[0] = 5'd0;
      regs[1] = 5'd1;
      regs[2] = 5'd5;
      regs[3] = 5'd6;
      pick = rnd(100);
      dest = int'(rnd(RegionParcels - 16));
      imm = (dest - int'(p)) * 2;
      wide = 1'b1;
      if (pick < 30) begin
        w = {16'h0000, 16'(mix(longint'(p) + 77))};
        if (w[1:0] == 2'b11) w[1:0] = 2'b00;
        wide = 1'b0;
      end else if (pick < 58) begin
        w = 32'(mix(longint'(p) + 99));
        w[6:0] = 7'b0010011;
      end else if (pick < 65) begin
        if (imm > 1048000 || imm < -1048000) imm = 16;
        w = enc_jal(regs[rnd(4)], imm);
      end else if (pick < 70) begin
        if (imm > 2000 || imm < -2000) imm = -2 * int'(rnd(64));
        w = {16'h0000, enc_cj(imm)};
        wide = 1'b0;
      end else if (pick < 78) begin
        if (imm > 4000 || imm < -4000) imm = 2 * int'(rnd(200)) - 200;
        w = enc_branch(3'(rnd(8)), imm);
      end else if (pick < 83) begin
        if (imm > 250 || imm < -250) imm = 2 * int'(rnd(100)) - 100;
        w = {16'h0000, enc_cb(rnd(2) == 1, imm)};
        wide = 1'b0;
      end else if (pick < 89) begin
        w = enc_jalr(regs[rnd(4)], regs[rnd(4)], chance(90) ? 3'b000 : 3'b001);
      end else if (pick < 95) begin
        w = {16'h0000, 3'b100, rnd(2) == 1, regs[1+rnd(3)], 5'd0, 2'b10};
        if (chance(10)) w[11:7] = 5'd0;
        wide = 1'b0;
      end else begin
        // c.addiw, once c.jal on RV32
        w = {16'h0000, 3'b001, 13'(mix(longint'(p) + 5)) | 13'h0001};
        w[1:0] = 2'b01;
        wide = 1'b0;
      end
      region[p] = w[15:0];
      if (wide) begin
        region[p+1] = w[31:16];
        p += 2;
      end else begin
        p += 1;
      end
    end
    region[RegionParcels-1] = 16'h0001;
  endtask

  // Block records of the FTQ model

  bit b_live[Ids];
  bit b_final[Ids];
  int b_final_at[Ids];
  pc_t b_start[Ids];
  ol_pred_t b_pred[Ids];
  ctx_id_t b_ctx[Ids];
  logic [15:0] b_parcel[Ids][BlockParcels];
  bit b_err[Ids];
  int b_err_parcel[Ids];
  bit b_first[Ids];
  ol_lpbuf_mark_t b_mark[Ids];
  bit b_unserved[Ids];

  // Expectations
  bit x_valid[Ids];
  int x_count[Ids];
  int x_checked[Ids];
  exp_lane_t x_lane[Ids][BlockParcels];
  exp_redir_t x_redir[Ids];
  int x_redir_lane[Ids];
  bit x_carry[Ids];
  bit x_raised[Ids];
  bit x_acked[Ids];
  bit x_cut[Ids];

  // FTQ model state
  ftq_id_t head;
  ftq_id_t tail;
  pc_t next_start;
  bit next_first;
  ftq_id_t fetch_ptr;
  bit rsp_offer;
  ftq_id_t rsp_offer_id;
  ftq_id_t check_id;
  candidate_t candidate[$];
  bit ras_due;
  pc_t ras_value;
  logic [DecodeWidth-1:0] held_valid;
  ol_decode_t [DecodeWidth-1:0] held;
  bit upd_due;
  ol_update_t upd_exp;
  bit trap_valid;
  candidate_t trap;
  exp_redir_t dir_redir;
  exp_lane_t dir_last;
  int cycle;
  int errors;

  // Cases the reference model reached
  typedef enum int {
    CASE_JAL,
    CASE_RET,
    CASE_MISMATCH,
    CASE_INCOMPLETE,
    CASE_EMPTY,
    CASE_EMPTY_LONG,
    CASE_STRAD_JAL,
    CASE_STRAD_RET,
    CASE_STRAD_MISMATCH,
    CASE_STRAD_FAULT,
    CASE_STRAD_PLAIN,
    CASE_FAULT,
    CASE_FAULT_SPLIT,
    CASE_TAKEN_END,
    CASE_PLAIN_END,
    CASE_LATE_ERR,
    CASE_CROSS_JAL,
    CASE_CROSS_RET,
    CASE_CROSS_MISMATCH,
    CASE_CROSS_FAULT,
    CASE_CROSS_PLAIN,
    CASE_COUNT
  } case_t;
  localparam string CaseName[CASE_COUNT] = '{
      "jal",
      "return",
      "mismatch",
      "incomplete",
      "empty",
      "empty with own parcels",
      "straddling jal",
      "straddling return",
      "straddling mismatch",
      "straddling fault",
      "straddling plain",
      "fault",
      "split fault",
      "taken end",
      "fall-through end",
      "fault past the length",
      "crossing jal",
      "crossing return",
      "crossing mismatch",
      "crossing fault",
      "crossing plain"
  };
  int coverage[CASE_COUNT];

  // Statistics
  int st_blocks;
  int st_lanes;
  int st_dec_redirects;
  int st_preempted;
  int st_backend;
  int st_overrides;
  int st_faults;
  int st_straddles;
  int st_updates;
  int st_clears;
  int st_traps;
  int st_lpbuf;
  int exp_lpbuf;

  function automatic int live_count();
    return int'(ftq_id_t'(tail - head));
  endfunction

  function automatic bit id_live(ftq_id_t id);
    return ftq_id_t'(id - head) < ftq_id_t'(tail - head);
  endfunction

  // Form a prediction for a block the way the predictor would, from slots of the image
  function automatic ol_pred_t make_pred(pc_t start);
    blk_desc_t desc;
    logic [1:0] dir;
    int o;
    int found;
    desc = '0;
    desc.len = chance(50) ? blk_len_t'(16) : blk_len_t'(1 + rnd(16));
    o = 0;
    found = 0;
    while (o < int'(BlockParcels) && found < 2) begin
      br_kind_t kind;
      bit rvc;
      longint imm;
      ref_decode({mem(start + pc_t'(o) + pc_t'(1)), mem(start + pc_t'(o))}, kind, rvc, imm);
      if (kind != BR_NONE && chance(60)) begin
        slot_info_t slot;
        slot.valid = 1'b1;
        slot.pos = parcel_t'(o);
        slot.kind = kind;
        slot.rvc = rvc;
        slot.target = is_direct(kind) ? start + pc_t'(o) + pc_t'(imm / 2) : region_pc();
        // Partial-tag false hits
        if (chance(8)) slot.kind = br_kind_t'(rnd(7));
        if (chance(5)) slot.rvc = !slot.rvc;
        if (chance(5)) slot.target = slot.target + pc_t'(1);
        if (chance(4)) slot.target = start + pc_t'(o) + (slot.rvc ? pc_t'(1) : pc_t'(2));
        if (chance(4) && o < int'(BlockParcels) - 1) slot.pos = parcel_t'(o + 1);
        desc.slot[found] = slot;
        found++;
      end
      o += rvc ? 1 : 2;
    end
    if (found < 2 && chance(8)) begin
      slot_info_t slot;
      slot.valid = 1'b1;
      slot.pos = chance(30) ? '0 : parcel_t'(rnd(BlockParcels));
      slot.kind = br_kind_t'(rnd(7));
      slot.rvc = chance(50);
      slot.target = region_pc();
      if (found == 0 || slot.pos > desc.slot[0].pos) begin
        desc.slot[found] = slot;
        found++;
      end
    end
    if (found == 2 && desc.slot[1].pos <= desc.slot[0].pos) desc.slot[1] = '0;
    // A 32-bit slot never sits in the last parcel of an entry
    for (int s = 1; s >= 0; s--) begin
      if (desc.slot[s].valid && desc.slot[s].pos == parcel_t'(BlockParcels - 1) &&
          !desc.slot[s].rvc) begin
        desc.slot[s] = '0;
        if (s == 0) begin
          desc.slot[0] = desc.slot[1];
          desc.slot[1] = '0;
        end
      end
    end
    dir = 2'(rnd(4));
    return predict_block(start, desc, dir, region_pc());
  endfunction

  // Straight-line block for the throughput runs
  function automatic ol_pred_t stream_pred(pc_t start, int len);
    blk_desc_t desc;
    desc = '0;
    desc.len = blk_len_t'(len);
    return predict_block(start, desc, 2'b00, '0);
  endfunction

  // Fill the response of a block, faulting from the first unreadable parcel
  task automatic fill_response(ftq_id_t id);
    b_err[id] = 1'b0;
    b_err_parcel[id] = BlockParcels;
    if (!directed && !stream_mode && chance(4)) begin
      b_err[id] = 1'b1;
      b_err_parcel[id] = 1 + int'(rnd(BlockParcels - 1));
      // An error just past the block length faults only an instruction that crosses the length
      if (chance(40) && b_pred[id].len < blk_len_t'(BlockParcels)) begin
        b_err_parcel[id] = int'(b_pred[id].len);
      end
    end
    for (int i = 0; i < int'(BlockParcels); i++) begin
      if (addr_fault(b_start[id] + pc_t'(i)) && i < b_err_parcel[id]) begin
        b_err[id] = 1'b1;
        b_err_parcel[id] = i;
      end
    end
    for (int i = 0; i < int'(BlockParcels); i++) begin
      b_parcel[id][i] = i < b_err_parcel[id] ? mem(b_start[id] + pc_t'(i)) :
          16'(mix(longint'(cycle) + longint'(i)));
    end
  endtask

  task automatic allocate(ol_pred_t pred, int final_delay);
    ftq_id_t id;
    id = tail;
    b_live[id] = 1'b1;
    b_final[id] = 1'b0;
    b_final_at[id] = cycle + final_delay;
    b_start[id] = pred.start;
    b_pred[id] = pred;
    b_ctx[id] = ctx_id_t'(rnd(CtxIds));
    b_first[id] = next_first;
    b_mark[id] = '0;
    b_unserved[id] = 1'b0;
    x_valid[id] = 1'b0;
    x_count[id] = 0;
    x_checked[id] = 0;
    x_redir[id] = '0;
    x_raised[id] = 1'b0;
    x_acked[id] = 1'b0;
    x_cut[id] = 1'b0;
    x_carry[id] = 1'b0;
    fill_response(id);
    tail = tail + ftq_id_t'(1);
    next_start = pred.next;
    next_first = 1'b0;
  endtask

  // Allocate the next block of a directed case, with its fetch error
  task automatic allocate_forced();
    ftq_id_t id;
    int err_parcel;
    id = tail;
    err_parcel = forced_err.pop_front();
    allocate(forced_pred.pop_front(), 2);
    if (forced_mark.size() > 0) begin
      b_mark[id] = forced_mark.pop_front();
      b_unserved[id] = forced_unserved.pop_front();
    end
    if (err_parcel < int'(BlockParcels)) begin
      b_err[id] = 1'b1;
      b_err_parcel[id] = err_parcel;
      for (int i = err_parcel; i < int'(BlockParcels); i++) begin
        b_parcel[id][i] = 16'(mix(longint'(i) + 55));
      end
    end
  endtask

  // Reference predecode of one final block

  function automatic void push_lane(ftq_id_t id, logic [31:0] insn, parcel_t off, bit rvc, bit last,
                                    bit taken, pc_t target, bit fault);
    exp_lane_t lane;
    lane.insn = insn;
    lane.pc = b_start[id] + pc_t'(off);
    lane.off = off;
    lane.rvc = rvc;
    lane.last = last;
    lane.pred_taken = taken;
    lane.pred_target = target;
    lane.fault = fault;
    x_lane[id][x_count[id]] = lane;
    x_count[id]++;
  endfunction

  function automatic void name_insn(ftq_id_t id, parcel_t off, bit rvc, br_kind_t kind, bit taken,
                                    bit cut_before, pc_t target, bit ras, bit update);
    x_redir[id].valid = 1'b1;
    x_redir[id].off = off;
    x_redir[id].rvc = rvc;
    x_redir[id].kind = kind;
    x_redir[id].taken = taken;
    x_redir[id].cut_before = cut_before;
    x_redir[id].target = target;
    x_redir[id].ras = ras;
    x_redir[id].update = update;
  endfunction

  task automatic model_block(ftq_id_t id);
    ol_pred_t pred;
    pc_t start;
    int len;
    int skip;
    int o;
    bit err;
    int err_parcel;
    bit taken;
    slot_info_t tslot;
    pred = b_pred[id];
    start = b_start[id];
    len = int'(pred.len);
    err = b_err[id];
    err_parcel = b_err_parcel[id];
    taken = pred.taken && pred.slot[pred.tslot].valid;
    tslot = pred.slot[pred.tslot];
    skip = b_first[id] ? 0 : int'(x_carry[id-ftq_id_t'(1)]);
    x_valid[id] = 1'b1;
    x_count[id] = 0;
    x_redir_lane[id] = -1;
    x_carry[id] = 1'b0;
    if (skip == 1) st_straddles++;

    // A replayed block that the loop storage cannot serve is removed whole and fetched again
    if (b_unserved[id]) begin
      name_insn(id, 0, 1'b0, BR_NONE, 1'b0, 1'b1, start, 1'b0, 1'b0);
      return;
    end

    // Nothing of the block left but the tail of the previous instruction
    if (err && err_parcel >= len) coverage[CASE_LATE_ERR]++;
    if (skip == 1 && (len <= 1 || (taken && tslot.pos == 0))) begin
      coverage[len>1?CASE_EMPTY_LONG : CASE_EMPTY]++;
      name_insn(id, 0, 1'b1, BR_NONE, 1'b0, 1'b1, start + 1, 1'b0, 1'b0);
      return;
    end

    o = skip;
    while (o < len) begin
      logic [15:0] p;
      logic [31:0] w;
      bit rvc;
      br_kind_t kind;
      longint imm;
      pc_t pc;
      int size;
      bit same_kind;
      bit matched;
      bit contains;
      bit crossing;
      p   = b_parcel[id][o];
      rvc = p[1:0] != 2'b11;
      pc  = start + pc_t'(o);

      // Instruction with an unreadable parcel of this response ends the block
      if (err && (o >= err_parcel || (!rvc && o + 1 == err_parcel))) begin
        push_lane(id, '0, parcel_t'(o), o >= err_parcel, 1'b1, 1'b0,
                  pc + (o >= err_parcel ? pc_t'(1) : pc_t'(2)), 1'b1);
        if (o >= err_parcel) coverage[CASE_FAULT]++;
        else if (o + 1 == len) coverage[CASE_CROSS_FAULT]++;
        else coverage[CASE_FAULT_SPLIT]++;
        st_faults++;
        return;
      end

      // 32-bit instruction at parcel 15 that crosses the length, its second half in the next
      // block's response
      if (!rvc && o == len - 1 && o == int'(BlockParcels) - 1) begin
        if (pred.next != start + pc_t'(len)) begin
          coverage[CASE_INCOMPLETE]++;
          name_insn(id, parcel_t'(o), 1'b0, BR_NONE, 1'b0, 1'b1, pc, 1'b0, 1'b0);
          if (x_count[id] > 0) x_lane[id][x_count[id]-1].last = 1'b1;
          return;
        end
        if (addr_fault(start + pc_t'(len))) begin
          push_lane(id, '0, parcel_t'(o), 1'b0, 1'b1, 1'b0, pc + 2, 1'b1);
          coverage[CASE_STRAD_FAULT]++;
          x_carry[id] = 1'b1;
          st_faults++;
          return;
        end
        w = {mem(start + pc_t'(len)), p};
        ref_decode(w, kind, rvc, imm);
        if (kind == BR_JAL || kind == BR_CALL) begin
          coverage[CASE_STRAD_JAL]++;
          name_insn(id, parcel_t'(o), 1'b0, kind, 1'b1, 1'b0, pc + pc_t'(imm / 2), 1'b0, 1'b1);
          x_redir_lane[id] = x_count[id];
          push_lane(id, w, parcel_t'(o), 1'b0, 1'b1, 1'b1, pc + pc_t'(imm / 2), 1'b0);
        end else if (kind == BR_RET || kind == BR_RETCALL) begin
          coverage[CASE_STRAD_RET]++;
          name_insn(id, parcel_t'(o), 1'b0, kind, 1'b1, 1'b0, '0, 1'b1, 1'b1);
          x_redir_lane[id] = x_count[id];
          push_lane(id, w, parcel_t'(o), 1'b0, 1'b1, 1'b1, '0, 1'b0);
        end else if (taken && int'(tslot.pos) == o) begin
          coverage[CASE_STRAD_MISMATCH]++;
          name_insn(id, parcel_t'(o), 1'b0, kind, 1'b0, 1'b0, pc + 2, 1'b0, 1'b0);
          x_redir_lane[id] = x_count[id];
          push_lane(id, w, parcel_t'(o), 1'b0, 1'b1, 1'b0, pc + 2, 1'b0);
        end else begin
          push_lane(id, w, parcel_t'(o), 1'b0, 1'b1, 1'b0, pc + 2, 1'b0);
          coverage[CASE_STRAD_PLAIN]++;
          x_carry[id] = 1'b1;
        end
        return;
      end

      // Complete instruction inside the block
      w = rvc ? {16'h0000, p} : {b_parcel[id][o+1], p};
      ref_decode(w, kind, rvc, imm);
      size = rvc ? 1 : 2;
      // Rules 1 and 2 compare kind and target, rule 3 the size as well
      same_kind = taken && int'(tslot.pos) == o && kind == tslot.kind &&
          (!is_direct(tslot.kind) || pc + pc_t'(imm / 2) == tslot.target);
      matched = same_kind && rvc == tslot.rvc;
      contains = taken && int'(tslot.pos) >= o && int'(tslot.pos) < o + size;
      crossing = !rvc && o + size > len;
      if (!same_kind && (kind == BR_JAL || kind == BR_CALL)) begin
        coverage[crossing?CASE_CROSS_JAL : CASE_JAL]++;
        name_insn(id, parcel_t'(o), rvc, kind, 1'b1, 1'b0, pc + pc_t'(imm / 2), 1'b0, 1'b1);
        x_redir_lane[id] = x_count[id];
        push_lane(id, w, parcel_t'(o), rvc, 1'b1, 1'b1, pc + pc_t'(imm / 2), 1'b0);
        return;
      end
      if (!same_kind && (kind == BR_RET || kind == BR_RETCALL)) begin
        coverage[crossing?CASE_CROSS_RET : CASE_RET]++;
        name_insn(id, parcel_t'(o), rvc, kind, 1'b1, 1'b0, '0, 1'b1, 1'b1);
        x_redir_lane[id] = x_count[id];
        push_lane(id, w, parcel_t'(o), rvc, 1'b1, 1'b1, '0, 1'b0);
        return;
      end
      if (!matched && contains) begin
        coverage[crossing?CASE_CROSS_MISMATCH : CASE_MISMATCH]++;
        name_insn(id, parcel_t'(o), rvc, kind, 1'b0, 1'b0, pc + pc_t'(size), 1'b0, 1'b0);
        x_redir_lane[id] = x_count[id];
        push_lane(id, w, parcel_t'(o), rvc, 1'b1, 1'b0, pc + pc_t'(size), 1'b0);
        return;
      end

      // Crossing instruction without a rule: cut before it, or carry it into the next block
      if (crossing) begin
        if (pred.next != start + pc_t'(len)) begin
          coverage[CASE_INCOMPLETE]++;
          name_insn(id, parcel_t'(o), 1'b0, BR_NONE, 1'b0, 1'b1, pc, 1'b0, 1'b0);
          if (x_count[id] > 0) x_lane[id][x_count[id]-1].last = 1'b1;
          return;
        end
        coverage[CASE_CROSS_PLAIN]++;
        push_lane(id, w, parcel_t'(o), 1'b0, 1'b1, 1'b0, pc + 2, 1'b0);
        x_carry[id] = 1'b1;
        return;
      end
      push_lane(id, w, parcel_t'(o), rvc, 1'b0, 1'b0, pc + pc_t'(size), 1'b0);
      o += size;
    end

    // The block ends where the prediction says
    if (x_count[id] > 0) begin
      coverage[taken?CASE_TAKEN_END : CASE_PLAIN_END]++;
      x_lane[id][x_count[id]-1].last = 1'b1;
      x_lane[id][x_count[id]-1].pred_taken = taken;
      x_lane[id][x_count[id]-1].pred_target = pred.next;
    end
  endtask

  // Checks

  function automatic void fail(string what);
    errors++;
    if (errors <= 10) $display("  cycle %0d: %s", cycle, what);
  endfunction

  function automatic bit block_done(ftq_id_t id);
    return b_final[id] && x_valid[id] && x_checked[id] >= x_count[id] &&
        (!x_redir[id].valid || x_acked[id] || x_cut[id]);
  endfunction

  task automatic check_lane(ol_decode_t got);
    exp_lane_t want;
    while (check_id != got.id) begin
      if (!block_done(check_id)) begin
        fail($sformatf(
             "block %0d delivered while block %0d is incomplete (%0d of %0d lanes)",
             got.id,
             check_id,
             x_checked[check_id],
             x_count[check_id]
             ));
        check_id = got.id;
        break;
      end
      check_id = check_id + ftq_id_t'(1);
    end
    if (!id_live(got.id) || !b_final[got.id] || !x_valid[got.id]) begin
      fail($sformatf("instruction of block %0d, which is not final", got.id));
      return;
    end
    if (trap_valid && ftq_id_t'(got.id - head) > ftq_id_t'(trap.id - head)) begin
      fail($sformatf("block %0d delivered behind the fault of block %0d", got.id, trap.id));
    end
    if (x_checked[got.id] >= x_count[got.id]) begin
      fail($sformatf("extra instruction at offset %0d of block %0d", got.off, got.id));
      return;
    end
    if (x_checked[got.id] == x_redir_lane[got.id] && !x_acked[got.id]) begin
      fail($sformatf("named instruction of block %0d delivered before its redirect", got.id));
    end
    want = x_lane[got.id][x_checked[got.id]];
    if (got.insn != want.insn || got.pc != want.pc || got.off != want.off ||
        got.rvc != want.rvc || got.last != want.last || got.pred_taken != want.pred_taken ||
        got.pred_target != want.pred_target || got.fault != want.fault) begin
      fail({
           $sformatf(
               "block %0d lane %0d: got insn %h pc %h off %0d rvc %0d last %0d",
               got.id,
               x_checked[got.id],
               got.insn,
               got.pc,
               got.off,
               got.rvc,
               got.last
           ),
           $sformatf(" taken %0d target %h fault %0d,", got.pred_taken, got.pred_target, got.fault),
           $sformatf(
               " want insn %h pc %h off %0d rvc %0d last %0d taken %0d target %h fault %0d",
               want.insn,
               want.pc,
               want.off,
               want.rvc,
               want.last,
               want.pred_taken,
               want.pred_target,
               want.fault
           )
           });
    end
    x_checked[got.id]++;
    st_lanes++;
    if (b_mark[got.id].replay) exp_lpbuf++;

    // A fault is trapped later, other instructions may resolve as branches
    if (got.fault) begin
      trap_valid = 1'b1;
      trap = '{id: got.id, off: got.off, rvc: got.rvc};
    end else begin
      if (candidate.size() >= CandidateMax) void'(candidate.pop_front());
      candidate.push_back('{id: got.id, off: got.off, rvc: got.rvc});
    end
  endtask

  task automatic check_redirect();
    exp_redir_t want;
    ftq_id_t id;
    id = dec_redir.id;
    if (!id_live(id) || !x_valid[id]) begin
      fail($sformatf("decode redirect for block %0d, which is not final", id));
      return;
    end
    want = x_redir[id];
    if (!want.valid || x_raised[id]) begin
      fail($sformatf("unexpected decode redirect for block %0d offset %0d", id, dec_redir.off));
      return;
    end
    if (dec_redir.off != want.off || dec_redir.rvc != want.rvc || dec_redir.kind != want.kind ||
        dec_redir.taken != want.taken || dec_redir.cut_before != want.cut_before ||
        (!want.ras && dec_redir.target != want.target) || dec_redir_ras != want.ras ||
        dec_redir.cause != CAUSE_BRANCH) begin
      fail({
           $sformatf(
               "block %0d redirect: got off %0d rvc %0d kind %0d taken %0d cut %0d",
               id,
               dec_redir.off,
               dec_redir.rvc,
               dec_redir.kind,
               dec_redir.taken,
               dec_redir.cut_before
           ),
           $sformatf(" target %h ras %0d,", dec_redir.target, dec_redir_ras),
           $sformatf(
               " want off %0d rvc %0d kind %0d taken %0d cut %0d target %h ras %0d",
               want.off,
               want.rvc,
               want.kind,
               want.taken,
               want.cut_before,
               want.target,
               want.ras
           )
           });
    end
    x_raised[id] = 1'b1;
  endtask

  task automatic check_update();
    if (upd_valid && !upd_due) begin
      fail("unexpected decode update");
    end else if (!upd_valid && upd_due) begin
      fail("missing decode update");
    end else if (upd_valid && upd != upd_exp) begin
      fail($sformatf(
           "decode update: got start %h pos %0d kind %0d rvc %0d target %h, want %h %0d %0d %0d %h",
           upd.start,
           upd.new_pos,
           upd.new_kind,
           upd.new_rvc,
           upd.new_target,
           upd_exp.start,
           upd_exp.new_pos,
           upd_exp.new_kind,
           upd_exp.new_rvc,
           upd_exp.new_target
           ));
    end
    if (upd_valid) st_updates++;
  endtask

  // One cycle of the environment

  task automatic remove_from(ftq_id_t first);
    for (ftq_id_t id = first; id != tail; id++) begin
      b_live[id] = 1'b0;
    end
    tail = first;
    if (!id_live(fetch_ptr) && fetch_ptr != tail) fetch_ptr = tail;
    if (rsp_offer && !id_live(rsp_offer_id)) rsp_offer = 1'b0;
  endtask

  task automatic step(bit stream, int stream_len);
    bit backend;
    bit decode_ack;
    bit override;
    ftq_id_t flush_id;
    candidate_t named;
    pc_t target;
    ftq_id_t override_id;
    bit rsp_fire;
    bit trapping;

    @(negedge clk);
    cycle++;
    flush = '0;
    clear = 1'b0;
    backend = 1'b0;
    backend_valid = 1'b0;
    backend_redir = '0;
    decode_ack = 1'b0;
    override = 1'b0;

    // Check the outputs of this cycle
    if (dec_redir_valid) check_redirect();
    for (int k = 0; k < int'(DecodeWidth); k++) begin
      if (held_valid[k] && (!dec_valid[k] || dec[k] != held[k])) begin
        fail($sformatf("decode lane %0d changed while waiting", k));
      end
    end
    if ((dec_valid & ~held_valid) != '0 && held_valid != '0) begin
      fail("decode lanes added while waiting");
    end

    // Choose the flush of this cycle, sometimes the trap of a delivered fault
    trapping = 1'b0;
    if (!stream && trap_valid && chance(30)) begin
      backend  = 1'b1;
      trapping = 1'b1;
      named    = trap;
    end
    if (!stream && !trapping) begin
      bit want_backend;
      want_backend = !directed && (dec_redir_valid ? chance(15) : chance(3));
      if (want_backend && candidate.size() > 0) begin
        int pick;
        // Often name the newest delivered instruction, whose block may still be in predecode
        pick = chance(50) ? candidate.size() - 1 - int'(rnd(2)) : int'(rnd(candidate.size()));
        if (pick < 0) pick = 0;
        named = candidate[pick];
        if (id_live(named.id)) backend = 1'b1;
      end
      if (!backend && dec_redir_valid) begin
        decode_ack = 1'b1;
      end
      if (!directed && !backend && !decode_ack && chance(4)) begin
        for (ftq_id_t id = head; id != tail; id++) begin
          if (!b_final[id] && chance(40)) begin
            override = 1'b1;
            override_id = id;
            break;
          end
        end
      end
    end

    if (backend) begin
      bit cut_before;
      cut_before = trapping || chance(30);
      flush.valid = 1'b1;
      flush.src = SRC_BACKEND;
      flush.id = named.id;
      flush.cut = cut_before ? blk_len_t'(named.off) :
                               blk_len_t'(named.off) + (named.rvc ? blk_len_t'(1) : blk_len_t'(2));
      flush.whole = cut_before && named.off == '0;
      flush.next = region_pc();
      backend_valid = 1'b1;
      backend_redir.id = named.id;
      backend_redir.off = named.off;
      backend_redir.rvc = named.rvc;
      backend_redir.cut_before = cut_before;
    end else if (decode_ack) begin
      flush.valid = 1'b1;
      flush.src = SRC_DECODE;
      flush.id = dec_redir.id;
      flush.cut = dec_redir.cut_before ? blk_len_t'(dec_redir.off) :
          blk_len_t'(dec_redir.off) + (dec_redir.rvc ? blk_len_t'(1) : blk_len_t'(2));
      flush.next = dec_redir.target;
      flush.next_from_ras = dec_redir_ras;
      flush.whole = dec_redir.cut_before && dec_redir.off == '0;
    end else if (override) begin
      flush.valid = 1'b1;
      flush.src = chance(50) ? SRC_S3 : SRC_S4;
      flush.id = override_id;
    end

    // Split the flush into its sources, with an override that loses the select now and then
    redir_flush = '0;
    ovr_s4 = '0;
    ovr_s3 = '0;
    if (flush.valid && (flush.src == SRC_BACKEND || flush.src == SRC_DECODE)) begin
      redir_flush = flush;
    end else if (flush.valid && flush.src == SRC_S4) begin
      ovr_s4 = flush;
    end else if (flush.valid) begin
      ovr_s3 = flush;
    end
    if (flush.valid && flush.src != SRC_S3 && loser_rnd(100) < 30) begin
      ovr_s3.valid = 1'b1;
      ovr_s3.src = SRC_S3;
      ovr_s3.id = ftq_id_t'(loser_rnd(Ids));
    end
    if (redir_flush.valid && loser_rnd(100) < 30) begin
      ovr_s4.valid = 1'b1;
      ovr_s4.src = SRC_S4;
      ovr_s4.id = ftq_id_t'(loser_rnd(Ids));
    end

    // A clear of the loop buffer never drops instructions
    clear = !stream && !replay_mode && chance(2);

    // Return-stack value in the cycle after a decode redirect of a return
    ras_pc = ras_due ? ras_value : region_pc();

    // Decode port and buffer head, lanes taken with a back-end redirect are wrong-path ones
    dec_ready = stream || chance(backend ? 50 : 70);
    head_id = head;

    // Entry view
    view_final = id_live(view_id) && b_final[view_id];
    view_pred = b_pred[view_id];
    view_ctx = b_ctx[view_id];
    view_mark = b_mark[view_id];
    view_next_valid = id_live(view_id + ftq_id_t'(1));
    view_next_start = b_start[view_id+ftq_id_t'(1)];

    // Fetch responses in block order, none for a replayed block
    while (!rsp_offer && id_live(
        fetch_ptr
    ) && b_mark[fetch_ptr].replay) begin
      fetch_ptr = fetch_ptr + ftq_id_t'(1);
    end
    if (!rsp_offer && id_live(fetch_ptr) && (stream || chance(60))) begin
      rsp_offer = 1'b1;
      rsp_offer_id = fetch_ptr;
    end
    rsp_valid = rsp_offer;
    rsp_id = rsp_offer_id;
    rsp.parcels = '0;
    for (int i = 0; i < int'(BlockParcels); i++) begin
      rsp.parcels[i] = b_parcel[rsp_offer_id][i];
    end
    rsp.err = b_err[rsp_offer_id];
    rsp.err_parcel = parcel_t'(b_err_parcel[rsp_offer_id]);

    #1;
    check_update();
    upd_due  = 1'b0;
    ras_due  = 1'b0;
    rsp_fire = rsp_valid && rsp_ready;
    if (clear) st_clears++;
    held_valid = dec_ready || backend ? '0 : dec_valid;
    held = dec;
    if (dec_ready) begin
      for (int k = 0; k < int'(DecodeWidth); k++) begin
        if (dec_valid[k]) check_lane(dec[k]);
      end
    end
    st_lpbuf += int'(ev_lpbuf);

    // Apply the flush at the end of the cycle
    if (rsp_fire) begin
      rsp_offer = 1'b0;
      fetch_ptr = rsp_offer_id + ftq_id_t'(1);
    end
    if (backend) begin
      ftq_id_t first;
      st_backend++;
      if (trapping) st_traps++;
      if (dec_redir_valid) st_preempted++;
      if (trap_valid && ftq_id_t'(flush.id - head) <= ftq_id_t'(trap.id - head)) begin
        trap_valid = 1'b0;
      end
      first = flush.whole ? flush.id : flush.id + ftq_id_t'(1);
      if (!flush.whole) begin
        int kept;
        kept = 0;
        for (int i = 0; i < x_count[flush.id]; i++) begin
          if (blk_len_t'(x_lane[flush.id][i].off) < flush.cut) kept = i + 1;
        end
        x_count[flush.id] = kept;
        x_cut[flush.id]   = 1'b1;
      end
      remove_from(first);
      if (ftq_id_t'(check_id - head) > ftq_id_t'(first - head)) check_id = first;
      // Forget delivered instructions younger than the named one
      for (int i = candidate.size() - 1; i >= 0; i--) begin
        if (ftq_id_t'(candidate[i].id - head) > ftq_id_t'(flush.id - head) ||
            (candidate[i].id == flush.id && blk_len_t'(candidate[i].off) >= flush.cut)) begin
          candidate.delete(i);
        end
      end
      next_start = flush.next;
      next_first = 1'b1;
    end else if (decode_ack && flush.whole) begin
      // A decode cut at parcel 0 removes the block, and its ID is used again. A restart at the
      // block's own start reads from parcel 1 again after a straddling instruction.
      st_dec_redirects++;
      remove_from(flush.id);
      if (ftq_id_t'(check_id - head) > ftq_id_t'(flush.id - head)) check_id = flush.id;
      next_start = flush.next;
      next_first = flush.next != b_start[flush.id];
    end else if (decode_ack) begin
      ftq_id_t id;
      id = flush.id;
      st_dec_redirects++;
      x_acked[id] = 1'b1;
      next_start  = flush.next;
      if (x_redir[id].ras) begin
        ras_due = 1'b1;
        ras_value = region_pc();
        next_start = ras_value;
        x_lane[id][x_redir_lane[id]].pred_target = ras_value;
      end
      if (x_redir[id].update) begin
        upd_due = 1'b1;
        upd_exp = '0;
        upd_exp.src = UPD_DECODE;
        upd_exp.start = b_start[id];
        upd_exp.ctx = b_ctx[id];
        upd_exp.slot = b_pred[id].slot;
        upd_exp.new_valid = 1'b1;
        upd_exp.new_pos = x_redir[id].off;
        upd_exp.new_kind = x_redir[id].kind;
        upd_exp.new_rvc = x_redir[id].rvc;
        upd_exp.new_target = x_redir[id].ras ? ras_value : x_redir[id].target;
        upd_exp.new_taken = 1'b1;
      end
      remove_from(id + ftq_id_t'(1));
      next_first = 1'b0;
    end else if (override) begin
      st_overrides++;
      remove_from(override_id + ftq_id_t'(1));
      b_pred[override_id] = make_pred(b_start[override_id]);
      b_final_at[override_id] = cycle + 2;
      next_start = b_pred[override_id].next;
      next_first = 1'b0;
    end

    // Take block 0 of a directed case as delivered, before a trap cuts its fault away
    if (directed && !dir_seen && head == '0 && block_done(0)) begin
      dir_seen = 1'b1;
      dir_redir = x_redir[0];
      dir_count = x_count[0];
      dir_checked = x_checked[0];
      dir_raised = x_raised[0];
      dir_carry = x_carry[0];
      dir_last = x_lane[0][dir_count>0?dir_count-1 : 0];
    end

    // Retire finished blocks from the head, never one whose fault is not trapped yet
    if (head != tail && block_done(
            head
        ) && !(trap_valid && trap.id == head) && (stream || chance(
            50
        ))) begin
      if (x_redir[head].valid && !x_acked[head] && !x_cut[head]) begin
        fail($sformatf("block %0d retired without its decode redirect", head));
      end
      if (check_id == head) check_id = head + ftq_id_t'(1);
      while (candidate.size() > 0 && candidate[0].id == head) void'(candidate.pop_front());
      b_live[head] = 1'b0;
      head = head + ftq_id_t'(1);
    end

    // Make the oldest waiting block final
    for (ftq_id_t id = head; id != tail; id++) begin
      if (!b_final[id]) begin
        if (cycle >= b_final_at[id] && (stream || chance(70))) begin
          b_final[id] = 1'b1;
          model_block(id);
          st_blocks++;
        end
        break;
      end
    end

    // Allocate a new block
    if (!flush.valid && live_count() < int'(FtqEntries) && (stream || chance(80))) begin
      if (forced_pred.size() > 0) begin
        allocate_forced();
      end else begin
        allocate(stream ? stream_pred(next_start, stream_len) : replay_mode ? stream_pred(
                 next_start, BlockParcels) : make_pred(next_start), stream ? 3 : 2 + int'(rnd(6)));
      end
    end
  endtask

  // Test sequence

  task automatic reset_env();
    for (int i = 0; i < int'(Ids); i++) begin
      b_live[i]  = 1'b0;
      b_final[i] = 1'b0;
      x_valid[i] = 1'b0;
    end
    head = '0;
    tail = '0;
    fetch_ptr = '0;
    check_id = '0;
    rsp_offer = 1'b0;
    rsp_offer_id = '0;
    candidate.delete();
    ras_due = 1'b0;
    upd_due = 1'b0;
    trap_valid = 1'b0;
    forced_pred.delete();
    forced_err.delete();
    forced_mark.delete();
    forced_unserved.delete();
    held_valid = '0;
    next_first = 1'b1;
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    flush = '0;
    redir_flush = '0;
    ovr_s4 = '0;
    ovr_s3 = '0;
    backend_valid = 1'b0;
    backend_redir = '0;
    rsp_valid = 1'b0;
    dec_ready = 1'b0;
    clear = 1'b0;
    view_final = 1'b0;
    repeat (3) @(negedge clk);
    if (dec_valid != '0 || dec_redir_valid || upd_valid || pd_valid != '0) begin
      fail("valid output high in reset");
    end
    rst_n = 1'b1;
    reset_env();
  endtask

  task automatic run_random(int unsigned seed);
    rng = 64'h2545_F491_4F6C_DD1D ^ (longint'(seed) * 64'h9E37_79B9);
    salt = mix(longint'(seed));
    stream_mode = 1'b0;
    directed = 1'b0;
    fault_rate = seed % 2 == 0 ? 80 : 10;
    base = pc_t'(mix(longint'(seed) + 3)) & ~pc_t'(16'hFFFF);
    if (seed % 3 == 0) base = (base | pc_t'(20'hFFFFF)) - pc_t'(RegionParcels) / pc_t'(2);
    build_region();
    apply_reset();
    next_start = region_pc();
    for (int c = 0; c < int'(RandomCycles); c++) begin
      if (c == int'(ResetCycle)) begin
        apply_reset();
        next_start = region_pc();
      end
      step(1'b0, 0);
    end
  endtask

  // Directed cases, each from reset with its blocks first. The expected values are written out
  // here from the predecode rules and compared with the reference model, whose expectations the
  // checks of every cycle then hold the design to.

  typedef struct packed {
    logic     valid;
    parcel_t  off;
    logic     rvc;
    br_kind_t kind;
    logic     taken;
    logic     cut_before;
    pc_t      target;
    logic     ras;
  } want_redir_t;

  typedef struct packed {
    int   lanes;
    logic last_taken;
    pc_t  last_target;
    logic last_fault;
    logic carry;
  } want_block_t;

  localparam pc_t DirectedBase = pc_t'(32'h8000);
  localparam pc_t FarTarget = pc_t'(32'h9000);
  localparam logic [15:0] CNop = 16'h0001;

  function automatic blk_desc_t one_slot(int pos, br_kind_t kind, bit rvc, pc_t target);
    blk_desc_t desc;
    desc = '0;
    desc.len = blk_len_t'(BlockParcels);
    desc.slot[0].valid = 1'b1;
    desc.slot[0].pos = parcel_t'(pos);
    desc.slot[0].kind = kind;
    desc.slot[0].rvc = rvc;
    desc.slot[0].target = target;
    return desc;
  endfunction

  function automatic blk_desc_t no_slot(int len);
    blk_desc_t desc;
    desc = '0;
    desc.len = blk_len_t'(len);
    return desc;
  endfunction

  function automatic void put32(pc_t at, logic [31:0] w);
    int unsigned rel;
    rel = int'(at - DirectedBase);
    region[rel] = w[15:0];
    region[rel+1] = w[31:16];
  endfunction

  task automatic run_directed(string name, blk_desc_t desc, pc_t start, int err_parcel,
                              want_redir_t want, want_block_t want_blk, bit follow, output bit ok);
    exp_redir_t got;
    exp_lane_t last;
    int count;
    int checked;
    bit raised;
    bit carry;
    bit seen;
    int c;
    directed = 1'b1;
    stream_mode = 1'b0;
    fault_rate = 0;
    rng = 64'h1234_5678_9ABC_DEF1;
    salt = 64'd11;
    base = DirectedBase;
    errors = 0;
    apply_reset();
    forced_pred.push_back(predict_block(start, desc, 2'b00, region_pc()));
    forced_err.push_back(err_parcel);
    if (follow) begin
      forced_pred.push_back(predict_block(start + pc_t'(desc.len), no_slot(16), 2'b00, '0));
      forced_err.push_back(BlockParcels);
    end
    c = 0;
    dir_seen = 1'b0;
    while (c < 400 && ftq_id_t'(head - ftq_id_t'(0)) < ftq_id_t'(follow ? 2 : 1)) begin
      step(1'b0, 0);
      c++;
    end
    seen = dir_seen;
    got = dir_redir;
    count = dir_count;
    checked = dir_checked;
    raised = dir_raised;
    carry = dir_carry;
    last = dir_last;
    if (c >= 400 || !seen) fail($sformatf("%s: block 0 did not retire", name));
    if (got.valid != want.valid || raised != want.valid) begin
      fail($sformatf(
           "%s: redirect expected %0d, model %0d, design %0d", name, want.valid, got.valid, raised
           ));
    end else if (want.valid && (got.off != want.off || got.rvc != want.rvc ||
                                got.kind != want.kind || got.taken != want.taken ||
                                got.cut_before != want.cut_before || got.ras != want.ras ||
                                (!want.ras && got.target != want.target))) begin
      fail($sformatf(
           "%s: model redirect off %0d rvc %0d kind %0d taken %0d cut %0d target %h",
           name,
           got.off,
           got.rvc,
           got.kind,
           got.taken,
           got.cut_before,
           got.target
           ));
    end
    if (count != want_blk.lanes || checked != count) begin
      fail($sformatf(
           "%s: %0d lanes expected, model %0d, delivered %0d", name, want_blk.lanes, count, checked
           ));
    end else if (want_blk.lanes > 0 && (!last.last || last.pred_taken != want_blk.last_taken ||
                                        (!want.ras && last.pred_target != want_blk.last_target) ||
                                        last.fault != want_blk.last_fault)) begin
      fail($sformatf(
           "%s: last lane taken %0d target %h fault %0d",
           name,
           last.pred_taken,
           last.pred_target,
           last.fault
           ));
    end
    if (carry != want_blk.carry) fail($sformatf("%s: carry %0d", name, carry));
    if (follow && (x_count[1] == 0 || x_lane[1][0].off != parcel_t'(want_blk.carry))) begin
      fail($sformatf("%s: next block does not start at parcel %0d", name, want_blk.carry));
    end
    directed = 1'b0;
    ok = errors == 0;
    $display("directed %s: %s", name, ok ? "passed" : "FAILED");
  endtask

  task automatic run_directed_cases(inout int passed, inout int failed);
    pc_t start;
    pc_t jal_target;
    bit  ok;
    for (int i = 0; i < int'(RegionParcels); i++) region[i] = CNop;

    // A false 16-bit slot at parcel 0 on li a7, 93 gets rule 3, not rule 4
    start = DirectedBase + pc_t'(32'h19);
    put32(start, 32'h05d0_0893);
    run_directed("false 16-bit slot on a crossing instruction", one_slot(0, BR_JAL, 1'b1, FarTarget
                 ), start, BlockParcels,
                 '{1'b1, 4'd0, 1'b0, BR_NONE, 1'b0, 1'b0, pc_t'(32'h801b), 1'b0},
                 '{1, 1'b0, pc_t'(32'h801b), 1'b0, 1'b0}, 1'b0, ok);
    if (ok) passed++;
    else failed++;

    // A crossing jal under a 16-bit slot of its kind and target gets rule 3
    start = DirectedBase + pc_t'(32'h40);
    jal_target = start + pc_t'(5) + pc_t'(32'h80);
    put32(start + pc_t'(5), enc_jal(5'd0, 32'h100));
    run_directed("crossing jal under a slot of the other size", one_slot(5, BR_JAL, 1'b1, jal_target
                 ), start, BlockParcels,
                 '{1'b1, 4'd5, 1'b0, BR_JAL, 1'b0, 1'b0, start + pc_t'(7), 1'b0},
                 '{6, 1'b0, start + pc_t'(7), 1'b0, 1'b0}, 1'b0, ok);
    if (ok) passed++;
    else failed++;

    // The same jal under a slot with another target gets rule 1
    run_directed("crossing jal under a slot of another target", one_slot(5, BR_JAL, 1'b1, FarTarget
                 ), start, BlockParcels, '{1'b1, 4'd5, 1'b0, BR_JAL, 1'b1, 1'b0, jal_target, 1'b0},
                 '{6, 1'b1, jal_target, 1'b0, 1'b0}, 1'b0, ok);
    if (ok) passed++;
    else failed++;

    // A crossing return gets rule 2
    start = DirectedBase + pc_t'(32'h80);
    put32(start + pc_t'(3), enc_jalr(5'd0, 5'd1, 3'b000));
    run_directed("crossing return", one_slot(3, BR_JAL, 1'b1, FarTarget), start, BlockParcels,
                 '{1'b1, 4'd3, 1'b0, BR_RET, 1'b1, 1'b0, '0, 1'b1}, '{4, 1'b1, '0, 1'b0, 1'b0},
                 1'b0, ok);
    if (ok) passed++;
    else failed++;

    // A crossing instruction of a fall-through block is carried into the next block
    start = DirectedBase + pc_t'(32'hC0);
    put32(start + pc_t'(4), 32'h0015_0513);
    run_directed("crossing instruction carried", no_slot(5), start, BlockParcels,
                 '{1'b0, 4'd0, 1'b0, BR_NONE, 1'b0, 1'b0, '0, 1'b0},
                 '{5, 1'b0, start + pc_t'(6), 1'b0, 1'b1}, 1'b1, ok);
    if (ok) passed++;
    else failed++;

    // Its second half unreadable in the block's own response faults it
    start = DirectedBase + pc_t'(32'h140);
    put32(start + pc_t'(4), 32'h0015_0513);
    run_directed("crossing instruction with a faulting second half", no_slot(5), start, 5,
                 '{1'b0, 4'd0, 1'b0, BR_NONE, 1'b0, 1'b0, '0, 1'b0},
                 '{5, 1'b0, start + pc_t'(6), 1'b1, 1'b0}, 1'b0, ok);
    if (ok) passed++;
    else failed++;

    // The same slot aimed at the next parcel gets rule 3 once the next response completes it
    start = DirectedBase + pc_t'(32'h180);
    put32(start + pc_t'(15), 32'h0015_0513);
    run_directed("false 16-bit slot at parcel 15 aimed at the next block", one_slot(
                 15, BR_JAL, 1'b1, start + pc_t'(16)), start, BlockParcels,
                 '{1'b1, 4'd15, 1'b0, BR_NONE, 1'b0, 1'b0, start + pc_t'(17), 1'b0},
                 '{16, 1'b0, start + pc_t'(17), 1'b0, 1'b0}, 1'b1, ok);
    if (ok) passed++;
    else failed++;

    // A 32-bit instruction at parcel 15 under a false 16-bit slot gets rule 4
    start = DirectedBase + pc_t'(32'h100);
    put32(start + pc_t'(15), 32'h0015_0513);
    run_directed("false 16-bit slot at parcel 15", one_slot(15, BR_JAL, 1'b1, FarTarget), start,
                 BlockParcels, '{1'b1, 4'd15, 1'b0, BR_NONE, 1'b0, 1'b1, start + pc_t'(15), 1'b0},
                 '{15, 1'b0, start + pc_t'(15), 1'b0, 1'b0}, 1'b0, ok);
    if (ok) passed++;
    else failed++;

    // A 32-bit instruction at parcel 15 whose second half faults in the next block's response
    start = DirectedBase + pc_t'(32'h1C0);
    put32(start + pc_t'(15), 32'h0015_0513);
    directed_fault = 1'b1;
    directed_fault_pc = start + pc_t'(16);
    run_directed("straddling instruction with a faulting second half", no_slot(16), start,
                 BlockParcels, '{1'b0, 4'd0, 1'b0, BR_NONE, 1'b0, 1'b0, '0, 1'b0},
                 '{16, 1'b0, start + pc_t'(17), 1'b1, 1'b1}, 1'b0, ok);
    directed_fault = 1'b0;
    if (ok) passed++;
    else failed++;
  endtask

  // Replay cases: a two-block loop whose first block ends in a 32-bit instruction that crosses its
  // length, captured, replayed and left by a fetched closing block

  task automatic push_block(ol_pred_t pred, logic capture, logic replay, int index, bit unserved);
    forced_pred.push_back(pred);
    forced_err.push_back(BlockParcels);
    forced_mark.push_back('{capture: capture, replay: replay, index: lpbuf_blk_t'(index)});
    forced_unserved.push_back(unserved);
  endtask

  task automatic run_replay(string name, int len_a, int pos_b, bit unserved, output bit ok);
    localparam logic [31:0] Addi = 32'h0015_0513;
    pc_t top;
    pc_t start_b;
    ol_pred_t pred_a;
    ol_pred_t pred_b;
    int blocks;
    int c;
    directed = 1'b1;
    replay_mode = 1'b1;
    stream_mode = 1'b0;
    fault_rate = 0;
    rng = 64'h0FED_CBA9_8765_4321;
    salt = 64'd13;
    base = DirectedBase;
    errors = 0;
    apply_reset();
    st_lpbuf = 0;
    exp_lpbuf = 0;
    st_dec_redirects = 0;

    // Build the loop: the addi straddles into B, whose bne closes the loop
    top = DirectedBase + pc_t'(32'h300);
    start_b = top + pc_t'(len_a);
    for (int i = 0; i < 64; i++) region[int'(top-DirectedBase)+i] = CNop;
    put32(start_b - pc_t'(1), Addi);
    put32(start_b + pc_t'(pos_b), enc_branch(3'b001, -2 * (len_a + pos_b)));
    pred_a = predict_block(top, no_slot(len_a), 2'b00, '0);
    pred_b = predict_block(start_b, one_slot(pos_b, BR_COND, 1'b0, top), 2'b01, '0);

    // Capture both blocks, then replay them and leave through a fetched B, or replay a B whose
    // length differs from the captured one
    push_block(pred_a, 1'b1, 1'b0, 0, 1'b0);
    push_block(pred_b, 1'b1, 1'b0, 1, 1'b0);
    push_block(pred_a, 1'b0, 1'b1, 0, 1'b0);
    if (unserved) begin
      push_block(predict_block(start_b, one_slot(pos_b, BR_COND, 1'b0, top), 2'b00, '0), 1'b0, 1'b1,
                 1, 1'b1);
      blocks = 4;
    end else begin
      push_block(pred_b, 1'b0, 1'b1, 1, 1'b0);
      push_block(pred_a, 1'b0, 1'b1, 0, 1'b0);
      push_block(pred_b, 1'b0, 1'b0, 0, 1'b0);
      blocks = 6;
    end

    c = 0;
    while (c < 600 && ftq_id_t'(head) < ftq_id_t'(blocks)) begin
      step(1'b0, 0);
      c++;
    end
    if (c >= 600) fail($sformatf("%s: the loop blocks did not retire", name));

    // Every B, replayed or fetched, starts at parcel 1 after the whole addi
    for (int id = 0; id < blocks; id++) begin
      bit is_b;
      is_b = b_start[id] == start_b;
      if (x_count[id] == 0) begin
        fail($sformatf("%s: block %0d delivered nothing", name, id));
      end else if (is_b && x_lane[id][0].off != parcel_t'(1)) begin
        fail($sformatf("%s: block %0d starts at parcel %0d", name, id, x_lane[id][0].off));
      end else if (!is_b && (x_lane[id][x_count[id]-1].insn != Addi ||
                             x_lane[id][x_count[id]-1].off != parcel_t'(len_a - 1))) begin
        fail($sformatf("%s: block %0d does not end in the whole addi", name, id));
      end
    end
    if (unserved && (st_dec_redirects != 1 || b_mark[3].replay)) begin
      fail(
          $sformatf(
          "%s: %0d decode redirects, block 3 replayed %0d", name, st_dec_redirects, b_mark[3].replay
          ));
    end
    if (st_lpbuf != exp_lpbuf || exp_lpbuf == 0) begin
      fail($sformatf(
           "%s: %0d replayed instructions counted, %0d delivered", name, st_lpbuf, exp_lpbuf));
    end
    directed = 1'b0;
    replay_mode = 1'b0;
    ok = errors == 0;
    $display("replay %s: %0d replayed instructions: %s", name, exp_lpbuf, ok ? "passed" : "FAILED");
  endtask

  task automatic run_replay_cases(inout int passed, inout int failed);
    bit ok;
    $display("replay cases: a captured block ending in a straddling addi");
    run_replay("addi crossing the length at parcel 4", 5, 6, 1'b0, ok);
    if (ok) passed++;
    else failed++;
    run_replay("addi at parcel 15", 16, 4, 1'b0, ok);
    if (ok) passed++;
    else failed++;
    run_replay("replay of another length fetched again", 5, 6, 1'b1, ok);
    if (ok) passed++;
    else failed++;
  endtask

  // Measure delivered instructions per cycle on sequential blocks
  task automatic run_stream(int len, output real insn_rate, output real block_rate);
    int insns;
    int blocks;
    stream_mode = 1'b1;
    salt = 64'd7;
    base = '0;
    apply_reset();
    next_start = pc_t'(3 * 1000);
    for (int c = 0; c < int'(StreamWarmup); c++) step(1'b1, len);
    insns  = st_lanes;
    blocks = st_blocks;
    for (int c = 0; c < int'(StreamCycles); c++) step(1'b1, len);
    insn_rate   = real'(st_lanes - insns) / real'(StreamCycles);
    block_rate  = real'(st_blocks - blocks) / real'(StreamCycles);
    stream_mode = 1'b0;
  endtask

  function automatic void clear_stats();
    st_blocks = 0;
    st_lanes = 0;
    st_dec_redirects = 0;
    st_preempted = 0;
    st_backend = 0;
    st_overrides = 0;
    st_faults = 0;
    st_straddles = 0;
    st_updates = 0;
    st_clears = 0;
    st_traps = 0;
  endfunction

  initial begin
    int  passed;
    int  failed;
    real insn_rate;
    real block_rate;
    passed = 0;
    failed = 0;
    cycle = 0;
    directed = 1'b0;
    replay_mode = 1'b0;
    view_mark = '0;
    rst_n = 1'b0;
    flush = '0;
    redir_flush = '0;
    ovr_s4 = '0;
    ovr_s3 = '0;
    backend_valid = 1'b0;
    backend_redir = '0;
    ras_pc = '0;
    rsp_valid = 1'b0;
    rsp = '0;
    rsp_id = '0;
    view_final = 1'b0;
    view_pred = '0;
    view_ctx = '0;
    view_next_valid = 1'b0;
    view_next_start = '0;
    clear = 1'b0;
    head_id = '0;
    dec_ready = 1'b0;
    for (int c = 0; c < int'(CASE_COUNT); c++) coverage[c] = 0;

    // Random traffic with flushes, faults and a reset in the middle
    for (int unsigned seed = 1; seed <= Seeds; seed++) begin
      errors = 0;
      clear_stats();
      run_random(seed);
      $display("seed %0d: %0d blocks, %0d instructions, %0d faults, %0d straddles", seed,
               st_blocks, st_lanes, st_faults, st_straddles);
      $display("seed %0d: %0d decode redirects (%0d overtaken), %0d updates", seed,
               st_dec_redirects, st_preempted, st_updates);
      $display("seed %0d: %0d back-end redirects (%0d traps), %0d clears, %0d overrides: %s", seed,
               st_backend, st_traps, st_clears, st_overrides, errors == 0 ? "passed" : "FAILED");
      if (errors == 0 && st_lanes > 1000 && st_dec_redirects > 10) begin
        passed++;
      end else begin
        failed++;
      end
    end

    // Directed cases of the crossing and last-parcel rules
    run_directed_cases(passed, failed);

    // Replayed blocks with straddling instructions
    run_replay_cases(passed, failed);

    // Throughput on straight-line code, 32-byte blocks
    errors = 0;
    clear_stats();
    run_stream(16, insn_rate, block_rate);
    $display("stream of 32-byte blocks: %0.2f instructions per cycle, target %0.2f: %s", insn_rate,
             StreamIpcTarget, errors == 0 && insn_rate >= StreamIpcTarget ? "passed" : "FAILED");
    if (errors == 0 && insn_rate >= StreamIpcTarget) passed++;
    else failed++;

    // One block per cycle with short blocks
    errors = 0;
    clear_stats();
    run_stream(3, insn_rate, block_rate);
    $display("stream of 6-byte blocks: %0.2f blocks per cycle, target %0.2f: %s", block_rate,
             ShortBlockRateTarget,
             errors == 0 && block_rate >= ShortBlockRateTarget ? "passed" : "FAILED");
    if (errors == 0 && block_rate >= ShortBlockRateTarget) passed++;
    else failed++;

    // Every case of the rules must have been reached
    begin
      int missed;
      missed = 0;
      for (int c = 0; c < int'(CASE_COUNT); c++) begin
        $display("case %s: %0d blocks", CaseName[c], coverage[c]);
        if (coverage[c] == 0) missed++;
      end
      $display("rule cases reached: %0d of %0d: %s", int'(CASE_COUNT) - missed, int'(CASE_COUNT),
               missed == 0 ? "passed" : "FAILED");
      if (missed == 0) passed++;
      else failed++;
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "predecode test failed");
    end
    $finish;
  end

endmodule
