// Olifants-BPU shared definitions

package ol_pkg;

  // Build configuration
  typedef struct packed {
    int unsigned vaddr_bits;
    int unsigned block_parcels;
    int unsigned ftq_entries;
    int unsigned ubtb_entries;
    int unsigned btb_sets;
    int unsigned btb_ways;
    int unsigned btb_tag_bits;
    int unsigned btb_offset_bits;
    int unsigned region_entries;
    int unsigned bim_entries;
    int unsigned bim_hyst_entries;
    int unsigned tage_tables;
    int unsigned tage_rows;
    int unsigned ittage_tables;
    int unsigned ittage_entries;
    int unsigned loop_entries;
    int unsigned ras_entries;
    int unsigned ghist_ring_bits;
    int unsigned ghist_used_bits;
    int unsigned path_bits;
    int unsigned ctx_ids;
    int unsigned update_queue;
    int unsigned ibuf_insns;
    int unsigned lpbuf_parcels;
    int unsigned lpbuf_blocks;
    int unsigned decode_width;
    int unsigned predec_width;
    int unsigned commit_width;
    int unsigned resolve_ports;
    int unsigned sram_rows;
  } ol_cfg_t;

  localparam ol_cfg_t OL_CFG = '{
      vaddr_bits: 39,
      block_parcels: 16,
      ftq_entries: 32,
      ubtb_entries: 32,
      btb_sets: 512,
      btb_ways: 4,
      btb_tag_bits: 12,
      btb_offset_bits: 20,
      region_entries: 16,
      bim_entries: 8192,
      bim_hyst_entries: 2048,
      tage_tables: 6,
      tage_rows: 512,
      ittage_tables: 3,
      ittage_entries: 256,
      loop_entries: 32,
      ras_entries: 32,
      ghist_ring_bits: 512,
      ghist_used_bits: 256,
      path_bits: 16,
      ctx_ids: 16,
      update_queue: 16,
      ibuf_insns: 24,
      lpbuf_parcels: 128,
      lpbuf_blocks: 8,
      decode_width: 4,
      predec_width: 8,
      commit_width: 4,
      resolve_ports: 2,
      sram_rows: 256
  };

  // Derived sizes
  localparam int unsigned VaddrBits = OL_CFG.vaddr_bits;
  localparam int unsigned BlockParcels = OL_CFG.block_parcels;
  localparam int unsigned FtqEntries = OL_CFG.ftq_entries;
  localparam int unsigned FtqIdxBits = $clog2(OL_CFG.ftq_entries);
  localparam int unsigned UbtbEntries = OL_CFG.ubtb_entries;
  localparam int unsigned UbtbIdxBits = $clog2(OL_CFG.ubtb_entries);
  localparam int unsigned BtbSets = OL_CFG.btb_sets;
  localparam int unsigned BtbSetBits = $clog2(OL_CFG.btb_sets);
  localparam int unsigned BtbWays = OL_CFG.btb_ways;
  localparam int unsigned BtbWayBits = $clog2(OL_CFG.btb_ways);
  localparam int unsigned BtbTagBits = OL_CFG.btb_tag_bits;
  localparam int unsigned OffsetBits = OL_CFG.btb_offset_bits;
  localparam int unsigned UpperBits = VaddrBits - 1 - OL_CFG.btb_offset_bits;
  localparam int unsigned RegionEntries = OL_CFG.region_entries;
  localparam int unsigned RegionIdxBits = $clog2(OL_CFG.region_entries);
  localparam int unsigned SramRows = OL_CFG.sram_rows;
  localparam int unsigned SramRowBits = $clog2(OL_CFG.sram_rows);
  localparam int unsigned BimIdxBits = $clog2(OL_CFG.bim_entries);
  localparam int unsigned BimRowBits = OL_CFG.bim_entries / OL_CFG.sram_rows;
  localparam int unsigned BimHystRowBits = OL_CFG.bim_hyst_entries / OL_CFG.sram_rows;
  localparam int unsigned RasEntries = OL_CFG.ras_entries;
  localparam int unsigned RasPtrBits = $clog2(OL_CFG.ras_entries);
  localparam int unsigned GhistRingBits = OL_CFG.ghist_ring_bits;
  localparam int unsigned GhistPtrBits = $clog2(OL_CFG.ghist_ring_bits);
  localparam int unsigned GhistUsedBits = OL_CFG.ghist_used_bits;
  localparam int unsigned PathBits = OL_CFG.path_bits;
  localparam int unsigned CtxIds = OL_CFG.ctx_ids;
  localparam int unsigned CtxIdBits = $clog2(OL_CFG.ctx_ids);
  localparam int unsigned UpdateQueue = OL_CFG.update_queue;
  localparam int unsigned DecodeWidth = OL_CFG.decode_width;
  localparam int unsigned PredecWidth = OL_CFG.predec_width;
  localparam int unsigned CommitWidth = OL_CFG.commit_width;
  localparam int unsigned ResolvePorts = OL_CFG.resolve_ports;
  localparam int unsigned ParcelBits = $clog2(OL_CFG.block_parcels);
  localparam int unsigned LenBits = ParcelBits + 1;
  localparam int unsigned TageTables = OL_CFG.tage_tables;
  localparam int unsigned IttageTables = OL_CFG.ittage_tables;

  // Folded history widths
  localparam int unsigned TageIdxBits = $clog2(OL_CFG.tage_rows);
  localparam int unsigned IttageIdxBits = $clog2(OL_CFG.ittage_entries);
  localparam int unsigned IttageTagBits = 10;
  localparam int unsigned TageTagMax = 12;

  localparam int unsigned TageHistLen[6] = '{8, 16, 32, 64, 128, 256};
  localparam int unsigned TageTagBits[6] = '{9, 9, 10, 10, 11, 12};
  localparam int unsigned IttageHistLen[3] = '{16, 64, 256};

  // Tagged-table, loop, corrector and indirect-table geometry
  localparam int unsigned TageCtrBits = 3;
  localparam int unsigned TageUsefulBits = 2;
  localparam int unsigned TageProvBits = $clog2(OL_CFG.tage_tables + 1);
  localparam int unsigned LoopEntries = OL_CFG.loop_entries;
  localparam int unsigned LoopIdxBits = $clog2(OL_CFG.loop_entries);
  localparam int unsigned LoopCountBits = 10;
  localparam int unsigned LoopTagBits = 14;
  localparam int unsigned ScFields = 4;
  localparam int unsigned ScFieldBits = 8;
  localparam int unsigned ScCtrMax = 31;
  localparam int unsigned ScThrBits = 6;
  localparam int unsigned ScThrReset = 16;
  localparam int unsigned ScThrMin = 6;
  localparam int unsigned IttTargetBits = 25;
  localparam int unsigned TageAgingCountBits = 10;

  // Addresses, held as pc[38:1]
  typedef logic [VaddrBits-1:1] pc_t;
  typedef logic [FtqIdxBits:0] ftq_id_t;
  typedef logic [FtqIdxBits-1:0] ftq_idx_t;
  typedef logic [ParcelBits-1:0] parcel_t;
  typedef logic [LenBits-1:0] blk_len_t;
  typedef logic [CtxIdBits-1:0] ctx_id_t;
  typedef logic [BtbSetBits-1:0] btb_set_t;
  typedef logic [BtbWayBits-1:0] btb_way_t;
  typedef logic [BtbTagBits-1:0] btb_tag_t;
  typedef logic [UbtbIdxBits-1:0] ubtb_idx_t;
  typedef logic [RegionIdxBits-1:0] region_idx_t;
  typedef logic [UpperBits-1:0] upper_t;
  typedef logic [OffsetBits-1:0] offset_t;
  typedef logic [RasPtrBits-1:0] ras_ptr_t;
  typedef logic [GhistPtrBits-1:0] ghist_ptr_t;
  typedef logic [PathBits-1:0] path_t;
  typedef logic [SramRowBits-1:0] sram_row_t;
  typedef logic [TageIdxBits-1:0] tage_row_t;
  typedef logic [TageTagMax-1:0] tage_tag_t;
  typedef logic [TageProvBits-1:0] tage_prov_t;
  typedef logic [LoopIdxBits-1:0] loop_idx_t;
  typedef logic [LoopCountBits-1:0] loop_count_t;
  typedef logic [LoopTagBits-1:0] loop_tag_t;
  typedef logic [ScThrBits-1:0] sc_thr_t;
  typedef logic [IttageIdxBits-1:0] itt_row_t;
  typedef logic [IttageTagBits-1:0] itt_tag_t;

  // Branch kinds, shared by slots, redirects and resolutions
  typedef enum logic [2:0] {
    BR_COND    = 3'd0,
    BR_JAL     = 3'd1,
    BR_CALL    = 3'd2,
    BR_IJMP    = 3'd3,
    BR_ICALL   = 3'd4,
    BR_RET     = 3'd5,
    BR_RETCALL = 3'd6,
    BR_NONE    = 3'd7
  } br_kind_t;

  typedef enum logic [1:0] {
    RAS_NONE    = 2'd0,
    RAS_PUSH    = 2'd1,
    RAS_POP     = 2'd2,
    RAS_POPPUSH = 2'd3
  } ras_op_t;

  typedef enum logic [1:0] {
    CAUSE_BRANCH = 2'd0,
    CAUSE_FENCEI = 2'd1,
    CAUSE_TRAP   = 2'd2,
    CAUSE_SERIAL = 2'd3
  } redirect_cause_t;

  typedef enum logic [1:0] {
    SRC_BACKEND = 2'd0,
    SRC_DECODE  = 2'd1,
    SRC_S4      = 2'd2,
    SRC_S3      = 2'd3
  } redirect_src_t;

  // Privilege levels as the back end reports them
  localparam logic [1:0] PrivUser = 2'd0;
  localparam logic [1:0] PrivSupervisor = 2'd1;
  localparam logic [1:0] PrivMachine = 2'd3;

  typedef struct packed {
    logic [1:0]  priv;
    logic [15:0] asid;
  } ol_ctx_t;

  // BTB storage
  typedef struct packed {
    logic        valid;
    parcel_t     pos;
    br_kind_t    kind;
    logic        rvc;
    offset_t     offset;
    logic        far_target;
    region_idx_t region;
  } btb_slot_t;

  typedef struct packed {
    btb_tag_t        tag;
    ctx_id_t         ctx;
    blk_len_t        len;
    btb_slot_t [1:0] slot;
  } btb_entry_t;

  localparam int unsigned BtbEntryBits = $bits(btb_entry_t);

  typedef struct packed {
    upper_t  upper;
    ctx_id_t ctx;
  } region_entry_t;

  // Slot with its target expanded
  typedef struct packed {
    logic     valid;
    parcel_t  pos;
    br_kind_t kind;
    logic     rvc;
    pc_t      target;
  } slot_info_t;

  // Block description as a predictor level sees it
  typedef struct packed {
    blk_len_t         len;
    slot_info_t [1:0] slot;
  } blk_desc_t;

  // Block prediction
  typedef struct packed {
    pc_t              start;
    blk_len_t         len;
    slot_info_t [1:0] slot;
    logic [1:0]       dir;
    logic             taken;
    logic             tslot;
    pc_t              next;
    logic [1:0]       hist_cnt;
    logic [1:0]       hist_bits;
    logic             path_push;
    logic [1:0]       path_bits;
    ras_op_t          ras_op;
    pc_t              ras_push;
  } ol_pred_t;

  // History state before a block (checkpoint)
  localparam int unsigned TageFoldBits = 9 + 9 + 10 + 10 + 11 + 12;
  typedef struct packed {
    ghist_ptr_t                                 head;
    path_t                                      path;
    logic [TageTables-1:0][TageIdxBits-1:0]     tage_idx;
    logic [TageTables-1:0][TageTagMax-1:0]      tage_tag_a;
    logic [TageTables-1:0][TageTagMax-2:0]      tage_tag_b;
    logic [IttageTables-1:0][IttageIdxBits-1:0] itt_idx;
    logic [IttageTables-1:0][IttageTagBits-1:0] itt_tag;
  } ol_ckpt_t;

  // Tagged-table entry and row, slot 1 in the upper half
  typedef struct packed {
    tage_tag_t                 tag;
    logic [TageCtrBits-1:0]    ctr;
    logic [TageUsefulBits-1:0] u;
  } tage_entry_t;

  typedef tage_entry_t [1:0] tage_line_t;

  // Loop predictor entry
  typedef struct packed {
    logic        valid;
    loop_tag_t   tag;
    logic        slot;
    logic        dir;
    loop_count_t trip;
    loop_count_t iter;
    logic [1:0]  conf;
    logic [1:0]  age;
  } loop_entry_t;

  // Corrector row, field 2s + d for slot s and TAGE direction d, each a signed counter
  typedef logic [ScFields-1:0][ScFieldBits-1:0] sc_line_t;

  // Indirect-table entry, target bits 25 to 1 below the block's upper bits
  typedef struct packed {
    logic                     valid;
    itt_tag_t                 tag;
    ctx_id_t                  ctx;
    logic [IttTargetBits-1:0] target;
    logic [1:0]               conf;
    logic                     u;
  } itt_entry_t;

  // What a block's tagged-table read found, per slot and table
  typedef struct packed {
    tage_row_t [TageTables-1:0]                     row;
    tage_tag_t [TageTables-1:0]                     tag;
    logic [1:0][TageTables-1:0]                     hit;
    logic [1:0][TageTables-1:0][TageCtrBits-1:0]    ctr;
    logic [1:0][TageTables-1:0][TageUsefulBits-1:0] u;
  } ol_tage_meta_t;

  // TAGE decision for one slot
  typedef struct packed {
    tage_prov_t provider;
    tage_prov_t alt;
    logic       use_alt;
    logic       prov_dir;
    logic       alt_dir;
    logic       dir;
    logic       low_conf;
  } tage_pick_t;

  // Loop predictor use by a block
  typedef struct packed {
    logic        hit;
    loop_idx_t   idx;
    logic        slot;
    logic        used;
    loop_count_t iter;
  } ol_loop_meta_t;

  // Corrector use by a block
  typedef struct packed {
    logic       read;
    sram_row_t  row;
    logic [1:0] used;
    logic [1:0] sc_dir;
    logic [1:0] reversed;
  } ol_sc_meta_t;

  // Indirect-table use by a block
  typedef struct packed {
    logic                        read;
    itt_row_t [IttageTables-1:0] row;
    itt_tag_t [IttageTables-1:0] tag;
    logic [IttageTables-1:0]     hit;
    logic [IttageTables-1:0]     u;
    logic                        used;
    pc_t                         target;
  } ol_itt_meta_t;

  // uBTB entry
  typedef struct packed {
    pc_t             start;
    ctx_id_t         ctx;
    btb_set_t        set;
    btb_way_t        way;
    blk_desc_t       desc;
    logic [1:0][1:0] ctr;
  } ubtb_entry_t;

  // Prediction-time metadata kept in the FTQ array for the update
  typedef struct packed {
    logic          ubtb_hit;
    ubtb_idx_t     ubtb_idx;
    logic          btb_hit;
    btb_way_t      btb_way;
    logic [1:0]    bim_pred;
    logic [1:0]    bim_hyst;
    logic          tage_read;
    ol_tage_meta_t tage;
    logic [1:0]    tage_dir;
    ol_loop_meta_t loop;
    ol_sc_meta_t   sc;
    ol_itt_meta_t  itt;
  } ol_meta_t;

  // Top-level transfer structs
  typedef struct packed {
    pc_t     pc;
    ftq_id_t id;
  } ol_fetch_req_t;

  typedef struct packed {
    logic [BlockParcels-1:0][15:0] parcels;
    logic                          err;
    parcel_t                       err_parcel;
  } ol_fetch_rsp_t;

  typedef struct packed {pc_t pc;} ol_prefetch_req_t;

  typedef struct packed {
    ftq_id_t         id;
    parcel_t         off;
    logic            rvc;
    br_kind_t        kind;
    logic            taken;
    logic            cut_before;
    pc_t             target;
    redirect_cause_t cause;
    ol_ctx_t         ctx;
  } ol_redirect_t;

  typedef struct packed {
    ftq_id_t  id;
    parcel_t  off;
    logic     rvc;
    br_kind_t kind;
    logic     taken;
    pc_t      target;
  } ol_resolve_t;

  typedef struct packed {
    ftq_id_t id;
    parcel_t off;
    logic    rvc;
    logic    branch;
    logic    last;
  } ol_commit_t;

  typedef struct packed {
    logic [31:0] insn;
    pc_t         pc;
    ftq_id_t     id;
    parcel_t     off;
    logic        rvc;
    logic        last;
    logic        pred_taken;
    pc_t         pred_target;
    logic        fault;
  } ol_decode_t;

  // Predecode rule that names an instruction
  typedef enum logic [2:0] {
    RULE_JAL        = 3'd0,
    RULE_RET        = 3'd1,
    RULE_MISMATCH   = 3'd2,
    RULE_INCOMPLETE = 3'd3,
    RULE_EMPTY      = 3'd4,
    RULE_UNKEPT     = 3'd5
  } predec_rule_t;

  // How the last delivered instruction of a block ends it
  typedef enum logic [1:0] {
    LAST_NATURAL = 2'd0,
    LAST_NAMED   = 2'd1,
    LAST_FALL    = 2'd2,
    LAST_FAULT   = 2'd3
  } predec_last_t;

  typedef struct packed {
    logic        write;
    logic [11:0] addr;
    logic [63:0] wdata;
  } ol_csr_req_t;

  typedef struct packed {
    logic [63:0] rdata;
    logic        err;
  } ol_csr_rsp_t;

  // Flush broadcast, one per cycle at most
  typedef struct packed {
    logic          valid;
    redirect_src_t src;
    ftq_id_t       id;
    blk_len_t      cut;
    logic          whole;
    pc_t           next;
    logic          next_from_ras;
    logic [1:0]    hist_cnt;
    logic [1:0]    hist_bits;
    logic          path_push;
    logic [1:0]    path_bits;
    ras_op_t       ras_op;
    pc_t           ras_push;
    logic          fencei;
  } ol_flush_t;

  // Decode-time and commit-time training requests
  typedef enum logic {
    UPD_COMMIT = 1'b0,
    UPD_DECODE = 1'b1
  } update_src_t;

  typedef struct packed {
    update_src_t      src;
    pc_t              start;
    ctx_id_t          ctx;
    slot_info_t [1:0] slot;
    logic [1:0]       cond_valid;
    logic [1:0]       cond_taken;
    logic             new_valid;
    parcel_t          new_pos;
    br_kind_t         new_kind;
    logic             new_rvc;
    pc_t              new_target;
    logic             new_taken;
    logic             ind_valid;
    parcel_t          ind_pos;
    pc_t              ind_target;
    ol_meta_t         meta;
  } ol_update_t;

  // Training ports of the arrays
  typedef struct packed {
    logic          valid;
    logic          write;
    btb_set_t      set;
    logic          alloc;
    btb_way_t      way;
    btb_entry_t    entry;
    logic          region_write;
    region_idx_t   region_idx;
    region_entry_t region_entry;
  } ol_btb_upd_req_t;

  typedef struct packed {
    logic                     gnt;
    logic                     rdata_valid;
    btb_set_t                 rdata_set;
    btb_entry_t [BtbWays-1:0] rdata;
    logic [BtbWays-1:0]       rvalid;
  } ol_btb_upd_rsp_t;

  typedef struct packed {
    logic                      valid;
    logic                      write;
    sram_row_t                 row;
    logic [BimRowBits-1:0]     pred;
    logic [BimHystRowBits-1:0] hyst;
  } ol_bim_upd_req_t;

  typedef struct packed {
    logic                      gnt;
    logic                      rdata_valid;
    sram_row_t                 rdata_row;
    logic [BimRowBits-1:0]     pred;
    logic [BimHystRowBits-1:0] hyst;
  } ol_bim_upd_rsp_t;

  // Direction read result at S2
  typedef struct packed {
    logic [1:0]       dir;
    logic [1:0]       bim_pred;
    logic [1:0]       bim_hyst;
    tage_pick_t [1:0] pick;
    ol_tage_meta_t    meta;
  } ol_dir_rsp_t;

  // Loop lookup result at S3
  typedef struct packed {
    logic        hit;
    loop_idx_t   idx;
    logic        slot;
    logic        confident;
    logic        dir;
    loop_count_t iter;
    loop_count_t trip;
  } ol_loop_rsp_t;

  // Indirect-table read result at S3
  typedef struct packed {
    logic         hit;
    pc_t          target;
    ol_itt_meta_t meta;
  } ol_itt_rsp_t;

  // Training ports of the tagged tables, the corrector and the indirect tables. Every read of
  // the macro, prediction or training, returns its row and data one cycle later.
  typedef struct packed {
    logic       valid;
    logic       write;
    logic       aging;
    tage_row_t  row;
    tage_line_t wdata;
  } ol_tage_upd_req_t;

  typedef struct packed {
    logic       gnt;
    logic       rdata_valid;
    tage_row_t  rdata_row;
    tage_line_t rdata;
  } ol_tage_upd_rsp_t;

  typedef struct packed {
    logic      valid;
    logic      write;
    sram_row_t row;
    sc_line_t  wdata;
  } ol_sc_upd_req_t;

  typedef struct packed {
    logic      gnt;
    logic      rdata_valid;
    sram_row_t rdata_row;
    sc_line_t  rdata;
  } ol_sc_upd_rsp_t;

  typedef struct packed {
    logic       valid;
    logic       write;
    itt_row_t   row;
    itt_entry_t wdata;
  } ol_itt_upd_req_t;

  typedef struct packed {
    logic       gnt;
    logic       rdata_valid;
    itt_row_t   rdata_row;
    itt_entry_t rdata;
  } ol_itt_upd_rsp_t;

  // BTB read result at S2
  typedef struct packed {
    logic      hit;
    btb_way_t  way;
    btb_set_t  set;
    blk_desc_t desc;
  } ol_btb_rsp_t;

  // Loop buffer marks of an FTQ entry
  localparam int unsigned LpbufBlocks = OL_CFG.lpbuf_blocks;
  localparam int unsigned LpbufBlockBits = $clog2(OL_CFG.lpbuf_blocks);
  typedef logic [LpbufBlockBits-1:0] lpbuf_blk_t;

  typedef struct packed {
    logic       capture;
    logic       replay;
    lpbuf_blk_t index;
  } ol_lpbuf_mark_t;

  // Fields of the S1 prediction that S3 compares against
  typedef struct packed {
    pc_t        next;
    logic [1:0] hist_cnt;
    logic [1:0] hist_bits;
    logic       path_push;
    logic [1:0] path_bits;
  } ol_s1_outcome_t;

  // Return-stack operation of the S1 prediction
  typedef struct packed {
    ras_op_t op;
    pc_t     push;
  } ol_s1_ras_t;

  // Block registered at S1
  typedef struct packed {
    ftq_id_t        id;
    pc_t            start;
    ctx_id_t        ctx;
    ol_s1_outcome_t s1;
    ol_s1_ras_t     s1_ras;
    logic           ubtb_hit;
    ubtb_idx_t      ubtb_idx;
    logic           btb_read;
    logic           dir_read;
    logic           dir_filtered;
    logic           filtered;
    btb_set_t       ubtb_set;
    btb_way_t       ubtb_way;
    blk_desc_t      ubtb_desc;
    logic           replay;
    lpbuf_blk_t     replay_index;
    ol_ckpt_t       ckpt;
  } ol_s2_stage_t;

  // Block registered at the end of S2
  typedef struct packed {
    ftq_id_t        id;
    pc_t            start;
    ctx_id_t        ctx;
    ol_s1_outcome_t s1;
    ol_s1_ras_t     s1_ras;
    logic           ubtb_hit;
    ubtb_idx_t      ubtb_idx;
    logic           btb_hit;
    btb_set_t       btb_set;
    btb_way_t       btb_way;
    logic           btb_written;
    blk_desc_t      desc;
    logic           dir_read;
    logic [1:0]     tage_dir;
    logic [1:0]     low_conf;
    ol_tage_meta_t  tage;
    logic [1:0]     bim_pred;
    logic [1:0]     bim_hyst;
    logic           loop_read;
    logic           sc_read;
    logic           itt_read;
    logic           replay;
    ol_ckpt_t       ckpt;
  } ol_s3_stage_t;

  // CSR control view
  typedef struct packed {
    logic ubtb;
    logic btb;
    logic tage;
    logic sc;
    logic loop;
    logic ittage;
    logic ras;
    logic lpbuf;
    logic filter;
    logic waypred;
  } ol_enable_t;

  typedef struct packed {
    logic ubtb;
    logic btb;
    logic tage;
    logic sc;
    logic loop;
    logic ittage;
    logic ras;
    logic lpbuf;
  } ol_struct_mask_t;

  typedef struct packed {
    logic            valid;
    ol_struct_mask_t mask;
    sram_row_t       row;
    logic            ctx_only;
    logic            phase;
    ctx_id_t         ctx;
  } ol_sweep_t;

  // Counted events, pulses or small counts per cycle
  typedef struct packed {
    logic                 ubtb_read;
    logic [3:0]           btb_read;
    logic [2:0]           bim_read;
    logic [3:0]           tage_read;
    logic [1:0]           sc_read;
    logic                 loop_read;
    logic [2:0]           ittage_read;
    logic                 ubtb_write;
    logic                 btb_write;
    logic [1:0]           bim_write;
    logic [2:0]           tage_write;
    logic                 sc_write;
    logic [LoopIdxBits:0] loop_write;
    logic [1:0]           ittage_write;
    logic                 fetch_req;
    logic [2:0]           lpbuf_insns;
    logic                 override_s3;
    logic                 override_s4;
    logic                 mispredict_decode;
    logic                 mispredict_cond;
    logic                 mispredict_indirect;
    logic                 mispredict_return;
    logic                 mispredict_other;
    logic [1:0]           update_drop;
    logic [2:0]           commit_insns;
  } ol_events_t;

  // Verification trace, left unconnected in synthesis
  typedef struct packed {
    logic                          s1_valid;
    ftq_id_t                       s1_id;
    pc_t                           s1_pc;
    logic                          s1_ubtb_hit;
    pc_t                           s1_next;
    logic [1:0]                    s1_hist_cnt;
    logic [1:0]                    s1_hist_bits;
    logic [GhistUsedBits-1:0]      s1_ghist;
    path_t                         s1_path;
    logic                          s1_replay;
    logic                          s2_way_hold;
    logic                          final_valid;
    ftq_id_t                       final_id;
    ol_pred_t                      final_pred;
    ras_ptr_t                      final_ras_ptr;
    pc_t                           final_ras_top;
    ol_flush_t                     flush;
    logic                          upd_commit_valid;
    logic                          upd_commit_drop;
    ol_update_t                    upd_commit;
    logic                          upd_decode_valid;
    logic                          upd_decode_drop;
    ol_update_t                    upd_decode;
    logic                          btb_wr_valid;
    btb_set_t                      btb_wr_set;
    btb_way_t                      btb_wr_way;
    btb_entry_t                    btb_wr_entry;
    logic                          btb_offer_valid;
    btb_set_t                      btb_offer_set;
    logic                          btb_offer_region;
    logic                          bim_wr_valid;
    sram_row_t                     bim_wr_row;
    logic [BimRowBits-1:0]         bim_wr_pred;
    logic [BimHystRowBits-1:0]     bim_wr_hyst;
    logic                          retire_valid;
    ftq_id_t                       retire_id;
    ol_meta_t                      final_meta;
    logic [TageTables-1:0]         tage_wr_valid;
    logic [TageTables-1:0]         tage_wr_aging;
    tage_row_t [TageTables-1:0]    tage_wr_row;
    tage_line_t [TageTables-1:0]   tage_wr_data;
    logic                          sc_wr_valid;
    sram_row_t                     sc_wr_row;
    sc_line_t                      sc_wr_data;
    sc_thr_t                       sc_thr;
    logic [IttageTables-1:0]       itt_wr_valid;
    itt_row_t [IttageTables-1:0]   itt_wr_row;
    itt_entry_t [IttageTables-1:0] itt_wr_data;
    loop_count_t [LoopEntries-1:0] loop_spec;
    logic                          bim_silent;
    logic [TageTables-1:0]         tage_silent;
    logic                          sc_silent;
    logic [IttageTables-1:0]       itt_silent;
  } ol_trace_t;

  // Index and tag hashes
  function automatic btb_set_t btb_set_of(pc_t pc);
    return pc[BtbSetBits:1] ^ pc[2*BtbSetBits:BtbSetBits+1];
  endfunction

  function automatic btb_tag_t btb_tag_of(pc_t pc);
    return pc[21:10] ^ pc[33:22] ^ {7'b0000000, pc[38:34]};
  endfunction

  function automatic logic [BimIdxBits-2:0] bim_block_of(pc_t pc);
    return pc[12:1] ^ pc[24:13];
  endfunction

  // Instruction size in parcels
  function automatic blk_len_t insn_parcels(logic rvc);
    return rvc ? blk_len_t'(1) : blk_len_t'(2);
  endfunction

  function automatic logic is_call(br_kind_t kind);
    return kind == BR_CALL || kind == BR_ICALL || kind == BR_RETCALL;
  endfunction

  function automatic logic is_ret(br_kind_t kind);
    return kind == BR_RET || kind == BR_RETCALL;
  endfunction

  function automatic logic is_indirect(br_kind_t kind);
    return kind == BR_IJMP || kind == BR_ICALL;
  endfunction

  // Tell whether a + b equals c, without a carry chain
  // Bit i of a ^ b ^ c is the carry that bit i must receive, and each such carry must be the
  // carry out of the bit below.
  function automatic logic sum_equals(pc_t a, pc_t b, pc_t c);
    logic [$bits(pc_t)-1:0] x;
    logic [$bits(pc_t)-1:0] y;
    logic [$bits(pc_t)-1:0] carry_in;
    logic [$bits(pc_t)-2:0] carry_out;
    x = a;
    y = b;
    carry_in = a ^ b ^ c;
    for (int i = 0; i < $bits(pc_t) - 1; i++) begin
      carry_out[i] = (x[i] && y[i]) || (x[i] && carry_in[i]) || (y[i] && carry_in[i]);
    end
    return !carry_in[0] && carry_in[$bits(pc_t)-1:1] == carry_out;
  endfunction

  // Age of a block in flight against a flushed block
  function automatic logic ftq_id_younger(ftq_id_t id, ftq_id_t flushed);
    ftq_idx_t idx;
    ftq_idx_t flushed_idx;
    idx = id[FtqIdxBits-1:0];
    flushed_idx = flushed[FtqIdxBits-1:0];
    if (idx > flushed_idx) begin
      return id[FtqIdxBits] == flushed[FtqIdxBits];
    end else if (idx < flushed_idx) begin
      return id[FtqIdxBits] != flushed[FtqIdxBits];
    end
    return 1'b0;
  endfunction

  // Tagged-table row and tag of table t for a block
  function automatic tage_row_t tage_row_of(pc_t start, ol_ckpt_t ckpt, int unsigned t);
    return start[TageIdxBits:1] ^ start[2*TageIdxBits:TageIdxBits+1] ^ ckpt.tage_idx[t];
  endfunction

  function automatic tage_tag_t tage_tag_of(pc_t start, ol_ckpt_t ckpt, int unsigned t);
    tage_tag_t tag;
    tage_tag_t mask;
    tag = start[TageTagMax:1] ^ start[2*TageTagMax:TageTagMax+1] ^ ckpt.tage_tag_a[t] ^
        {ckpt.tage_tag_b[t], 1'b0};
    mask = tage_tag_t'((1 << TageTagBits[t]) - 1);
    return tag & mask;
  endfunction

  // Provider, alternate and direction of slot s
  function automatic tage_pick_t tage_pick(ol_tage_meta_t meta, int unsigned s, logic bim_pred,
                                           logic bim_hyst);
    tage_pick_t pick;
    logic [TageCtrBits-1:0] ctr;
    logic [TageUsefulBits-1:0] useful;
    pick = '0;
    for (int t = 0; t < TageTables; t++) begin
      if (meta.hit[s][t]) begin
        pick.alt = pick.provider;
        pick.provider = tage_prov_t'(t + 1);
      end
    end
    pick.alt_dir = bim_pred;
    for (int t = 0; t < TageTables; t++) begin
      if (pick.alt == tage_prov_t'(t + 1)) begin
        pick.alt_dir = meta.ctr[s][t][TageCtrBits-1];
      end
    end
    if (pick.provider == '0) begin
      pick.prov_dir = bim_pred;
      pick.dir = bim_pred;
      pick.low_conf = bim_pred != bim_hyst;
    end else begin
      ctr = '0;
      useful = '0;
      for (int t = 0; t < TageTables; t++) begin
        if (pick.provider == tage_prov_t'(t + 1)) begin
          ctr = meta.ctr[s][t];
          useful = meta.u[s][t];
        end
      end
      pick.prov_dir = ctr[TageCtrBits-1];
      pick.use_alt = (ctr == 3'd3 || ctr == 3'd4) && useful == '0;
      pick.dir = pick.use_alt ? pick.alt_dir : pick.prov_dir;
      pick.low_conf = ctr != 3'd0 && ctr != 3'd1 && ctr != 3'd6 && ctr != 3'd7;
    end
    return pick;
  endfunction

  // Loop predictor key
  function automatic loop_tag_t loop_tag_of(pc_t start);
    return start[LoopTagBits:1] ^ start[2*LoopTagBits:LoopTagBits+1];
  endfunction

  // Corrector row
  function automatic sram_row_t sc_row_of(pc_t start);
    return start[SramRowBits:1] ^ start[2*SramRowBits:SramRowBits+1] ^
        start[3*SramRowBits:2*SramRowBits+1];
  endfunction

  // Indirect-table row and tag of table t for a block
  function automatic itt_row_t itt_row_of(pc_t start, ol_ckpt_t ckpt, int unsigned t);
    return start[IttageIdxBits:1] ^ start[2*IttageIdxBits:IttageIdxBits+1] ^ ckpt.itt_idx[t] ^
        ckpt.path[IttageIdxBits-1:0];
  endfunction

  function automatic itt_tag_t itt_tag_of(pc_t start, ol_ckpt_t ckpt, int unsigned t);
    return start[IttageTagBits:1] ^ start[2*IttageTagBits:IttageTagBits+1] ^ ckpt.itt_tag[t];
  endfunction

  // Block prediction from a block description and slot directions
  function automatic ol_pred_t predict_block(pc_t start, blk_desc_t desc, logic [1:0] dir,
                                             pc_t ras_top);
    ol_pred_t pred;
    logic [1:0] slot_taken;
    logic stop;
    pred = '0;
    pred.start = start;
    pred.slot = desc.slot;
    pred.dir = dir;
    stop = 1'b0;
    for (int s = 0; s < 2; s++) begin
      slot_taken[s] = desc.slot[s].valid && (desc.slot[s].kind != BR_COND || dir[s]);
      if (desc.slot[s].valid && !stop) begin
        if (desc.slot[s].kind == BR_COND) begin
          pred.hist_bits[pred.hist_cnt[0]] = dir[s];
          pred.hist_cnt = pred.hist_cnt + 2'd1;
        end
        if (slot_taken[s]) begin
          stop = 1'b1;
          pred.taken = 1'b1;
          pred.tslot = 1'(s);
        end
      end
    end
    if (pred.taken) begin
      pred.len = blk_len_t'(desc.slot[pred.tslot].pos) + insn_parcels(desc.slot[pred.tslot].rvc);
      pred.next = is_ret(desc.slot[pred.tslot].kind) ? ras_top : desc.slot[pred.tslot].target;
      pred.path_push = 1'b1;
      pred.path_bits = 2'(start + pc_t'(desc.slot[pred.tslot].pos));
      if (desc.slot[pred.tslot].kind == BR_RET) begin
        pred.ras_op = RAS_POP;
      end else if (desc.slot[pred.tslot].kind == BR_RETCALL) begin
        pred.ras_op = RAS_POPPUSH;
      end else if (is_call(desc.slot[pred.tslot].kind)) begin
        pred.ras_op = RAS_PUSH;
      end
      if (is_call(desc.slot[pred.tslot].kind)) begin
        pred.ras_push = start + pc_t'(pred.len);
      end
    end else begin
      pred.len  = desc.len;
      pred.next = start + pc_t'(desc.len);
    end
    return pred;
  endfunction

endpackage
