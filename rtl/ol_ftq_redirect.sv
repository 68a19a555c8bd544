// Flush of a back-end or decode redirect

module ol_ftq_redirect
  import ol_pkg::*;
#(
    parameter type redirect_t = ol_redirect_t
) (
    // Redirect and the named block's final prediction
    // The redirect context goes to ol_ctl, not to the flush
    /* verilator lint_off UNUSEDSIGNAL */
    input redirect_t        redir_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic             backend_i,
    input logic             ras_i,
    input pc_t              start_i,
    input slot_info_t [1:0] slots_i,

    // Flush and the facts the queue records
    output ol_flush_t       flush_o,
    output blk_len_t        cut_o,
    output logic            whole_o,
    output logic            taken_o,
    output logic            cond_o,
    output logic      [1:0] slot_hit_o
);

  blk_len_t size;
  blk_len_t insn_end;
  logic push;
  logic [1:0] older_conds;

  assign size = insn_parcels(redir_i.rvc);
  assign insn_end = blk_len_t'(redir_i.off) + size;
  assign cut_o = redir_i.cut_before ? blk_len_t'(redir_i.off) : insn_end;
  assign taken_o = redir_i.taken && redir_i.kind != BR_NONE && !redir_i.cut_before;
  assign cond_o = redir_i.kind == BR_COND && !redir_i.cut_before;
  assign push = taken_o && is_call(redir_i.kind);

  // A cut before the first parcel leaves nothing of the block, so remove it
  assign whole_o = redir_i.cut_before && redir_i.off == '0;

  // Compare the named instruction with the predicted slots
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      older_conds[s] = slots_i[s].valid && slots_i[s].kind == BR_COND && slots_i[s].pos < redir_i.off;
      slot_hit_o[s] = slots_i[s].valid && slots_i[s].pos == redir_i.off &&
          slots_i[s].kind == redir_i.kind;
    end
  end

  always_comb begin
    flush_o = '0;
    flush_o.valid = 1'b1;
    flush_o.src = backend_i ? SRC_BACKEND : SRC_DECODE;
    flush_o.id = redir_i.id;
    flush_o.cut = cut_o;
    flush_o.whole = whole_o;
    flush_o.next = redir_i.target;
    flush_o.next_from_ras = !backend_i && ras_i;
    flush_o.fencei = backend_i && redir_i.cause == CAUSE_FENCEI;

    // Push a zero per older conditional slot, then the named outcome, two bits at most
    case (older_conds)
      2'b00: begin
        flush_o.hist_cnt  = {1'b0, cond_o};
        flush_o.hist_bits = {1'b0, cond_o && redir_i.taken};
      end
      2'b01, 2'b10: begin
        flush_o.hist_cnt  = cond_o ? 2'd2 : 2'd1;
        flush_o.hist_bits = {cond_o && redir_i.taken, 1'b0};
      end
      default: begin
        flush_o.hist_cnt  = 2'd2;
        flush_o.hist_bits = 2'b00;
      end
    endcase

    // Push the path bits of a taken branch
    flush_o.path_push = taken_o;
    flush_o.path_bits = taken_o ? start_i[2:1] + redir_i.off[1:0] : 2'b00;

    // Replace the return-stack operation
    if (taken_o) begin
      case (redir_i.kind)
        BR_CALL, BR_ICALL: flush_o.ras_op = RAS_PUSH;
        BR_RET: flush_o.ras_op = RAS_POP;
        BR_RETCALL: flush_o.ras_op = RAS_POPPUSH;
        default: flush_o.ras_op = RAS_NONE;
      endcase
    end
    flush_o.ras_push = push ? start_i + pc_t'(insn_end) : '0;
  end

endmodule
