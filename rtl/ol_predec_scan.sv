// Predecode block scan

module ol_predec_scan
  import ol_pkg::*;
#(
    parameter ol_cfg_t Cfg = OL_CFG
) (
    // Response parcels and fault
    input logic    [Cfg.block_parcels-1:0][15:0] parcels_i,
    input logic                                  err_i,
    input parcel_t                               err_parcel_i,
    input logic                                  skip_i,
    input logic                                  check_i,

    // Final prediction of the block
    input pc_t              start_i,
    input blk_len_t         len_i,
    input slot_info_t [1:0] slots_i,
    input logic             taken_i,
    input logic             tslot_i,
    input pc_t              next_i,

    // Instructions kept and the one that ends the block
    output logic         [Cfg.block_parcels-1:0] keep_o,
    output logic                                 named_o,
    output parcel_t                              named_off_o,
    output predec_rule_t                         rule_o,
    output predec_last_t                         last_o,
    output logic                                 fault_kept_o,
    output logic                                 fault_rvc_o,
    output logic                                 cross_kept_o,
    output logic                                 strad_kept_o
);

  localparam int unsigned Parcels = Cfg.block_parcels;

  typedef logic [Parcels-1:0] parcel_mask_t;

  parcel_mask_t rvc;
  parcel_mask_t insn_start;
  parcel_mask_t in_block;
  parcel_mask_t fault;
  parcel_mask_t crossing;
  parcel_mask_t strad;
  parcel_mask_t full;
  parcel_mask_t jal;
  parcel_mask_t ret;
  parcel_mask_t contains;
  parcel_mask_t fire;
  parcel_mask_t cut;
  parcel_mask_t ge_err;
  parcel_mask_t stop;
  parcel_mask_t upto;
  parcel_mask_t first;
  parcel_mask_t incomplete;
  parcel_mask_t rule_jal;
  parcel_mask_t rule_ret;
  logic empty;
  br_kind_t [Parcels-1:0] kind;
  pc_t [Parcels-1:0] imm;
  slot_info_t taken_slot;
  logic slot_taken;
  pc_t toffset;
  logic match_kind;
  logic match;
  logic seq;

  assign taken_slot = slots_i[tslot_i];
  assign slot_taken = taken_i && taken_slot.valid;

  // Decode every parcel position
  for (genvar i = 0; i < Parcels; i++) begin : gen_scan_insn
    logic [15:0] upper;
    if (i + 1 < Parcels) begin : gen_upper
      assign upper = parcels_i[i+1];
    end else begin : gen_last
      assign upper = '0;
    end
    ol_predec_insn u_insn (
        .insn_i({upper, parcels_i[i]}),
        .rvc_o (rvc[i]),
        .kind_o(kind[i]),
        .imm_o (imm[i])
    );
  end

  // Walk instruction starts from parcel 0, or 1 after a straddling instruction
  // A parcel starts an instruction unless the one before it started a 32-bit instruction.
  always_comb begin
    logic start;
    start = !skip_i;
    for (int unsigned i = 0; i < Parcels; i++) begin
      insn_start[i] = start;
      start = !start || rvc[i];
    end
  end

  // Classify each instruction start
  // A 32-bit instruction that crosses the length below parcel 15 is whole in the response, so its
  // second half is read, and faults, from this response. Only one at parcel 15 waits for the next.
  always_comb begin
    for (int unsigned i = 0; i < Parcels; i++) begin
      logic upper_err;
      upper_err = i + 1 < Parcels && parcel_t'(i + 1) == err_parcel_i;
      in_block[i] = insn_start[i] && blk_len_t'(i) < len_i;
      ge_err[i] = parcel_t'(i) >= err_parcel_i;
      fault[i] = in_block[i] && err_i && (ge_err[i] || (!rvc[i] && upper_err));
      crossing[i] = in_block[i] && !rvc[i] && !fault[i] && blk_len_t'(i + 1) == len_i;
      strad[i] = crossing[i] && i + 1 == Parcels;
      full[i] = in_block[i] && !fault[i] && !strad[i];
      jal[i] = kind[i] == BR_JAL || kind[i] == BR_CALL;
      ret[i] = kind[i] == BR_RET || kind[i] == BR_RETCALL;
      contains[i] = taken_slot.pos == parcel_t'(i) ||
          (!rvc[i] && i + 1 < Parcels && taken_slot.pos == parcel_t'(i + 1));
    end
  end

  // Compare the predicted taken slot with the instruction at its position
  // The slot offset is formed from registers alone, so that no adder follows the decode. Rules 1
  // and 2 compare kind and target only, and rule 3 compares the size as well.
  assign toffset = taken_slot.target - (start_i + pc_t'(taken_slot.pos));
  always_comb begin
    match_kind = kind[taken_slot.pos] == taken_slot.kind;
    if (taken_slot.kind == BR_COND || taken_slot.kind == BR_JAL || taken_slot.kind == BR_CALL) begin
      match_kind = match_kind && imm[taken_slot.pos] == toffset;
    end
    match = match_kind && rvc[taken_slot.pos] == taken_slot.rvc;
  end

  // Apply rules 1 to 3 to complete instructions, then rule 4 to a crossing last one
  assign seq = next_i == start_i + pc_t'(len_i);
  always_comb begin
    for (int unsigned i = 0; i < Parcels; i++) begin
      logic at_slot;
      logic mismatch;
      at_slot = slot_taken && taken_slot.pos == parcel_t'(i);
      rule_jal[i] = jal[i] && !(at_slot && match_kind);
      rule_ret[i] = ret[i] && !(at_slot && match_kind);
      mismatch = slot_taken && contains[i] && !(at_slot && match);
      fire[i] = check_i && full[i] && (rule_jal[i] || rule_ret[i] || mismatch);
      cut[i] = check_i && crossing[i] && !seq;
      incomplete[i] = cut[i] && !fire[i];
    end
  end

  // Name parcel 0 of a block that holds only the tail of the previous instruction, or whose
  // taken slot sits on that tail. The cut to length zero lets the FTQ retire a block of which no
  // instruction would ever commit.
  assign empty = skip_i && (len_i <= blk_len_t'(1) || (slot_taken && taken_slot.pos == '0));

  // Pick the first instruction that ends the block
  // A rule 4 candidate stops the walk whether or not a lower rule also applies to it
  assign stop = in_block & (fire | fault | cut);
  assign first = stop & (~stop + parcel_mask_t'(1));
  assign upto = first | (first - parcel_mask_t'(1));
  assign keep_o = empty ? '0 : in_block & upto & ~(first & incomplete);
  assign named_o = empty || (first & (fire | incomplete)) != '0;
  assign fault_kept_o = !empty && (first & fault) != '0;
  assign fault_rvc_o = (first & fault & ge_err) != '0;
  assign cross_kept_o = (keep_o & crossing) != '0;
  assign strad_kept_o = (keep_o & strad) != '0;

  // Name the instruction and the rule with the lowest number
  always_comb begin
    named_off_o = '0;
    for (int unsigned i = 0; i < Parcels; i++) begin
      if (!empty && first[i]) named_off_o |= parcel_t'(i);
    end
    if (empty) begin
      rule_o = RULE_EMPTY;
    end else if ((first & incomplete) != '0) begin
      rule_o = RULE_INCOMPLETE;
    end else if ((first & rule_jal) != '0) begin
      rule_o = RULE_JAL;
    end else if ((first & rule_ret) != '0) begin
      rule_o = RULE_RET;
    end else begin
      rule_o = RULE_MISMATCH;
    end
  end

  // Say how the last kept instruction ends the block
  always_comb begin
    if (named_o) begin
      last_o = rule_o == RULE_INCOMPLETE ? LAST_FALL : LAST_NAMED;
    end else if (fault_kept_o) begin
      last_o = LAST_FAULT;
    end else if (cross_kept_o) begin
      last_o = LAST_FALL;
    end else begin
      last_o = LAST_NATURAL;
    end
  end

endmodule
