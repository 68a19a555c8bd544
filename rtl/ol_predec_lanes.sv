// Predecode lane packing

module ol_predec_lanes
  import ol_pkg::*;
#(
    parameter ol_cfg_t Cfg = OL_CFG,
    parameter type decode_t = ol_decode_t
) (
    // Block and the lane its first instruction takes
    input logic                                       valid_i,
    input blk_len_t                                   first_lane_i,
    input ftq_id_t                                    id_i,
    input pc_t                                        start_i,
    input logic                                       taken_i,
    input pc_t                                        next_i,
    input logic         [Cfg.block_parcels-1:0]       last_mask_i,
    input logic         [Cfg.block_parcels-1:0]       rem_i,
    input logic         [Cfg.block_parcels-1:0][31:0] word_i,
    input logic         [Cfg.block_parcels-1:0]       rvc_i,
    input logic                                       hold_last_i,
    input predec_last_t                               last_i,
    input logic                                       fault_rvc_i,
    input logic                                       named_taken_i,
    input pc_t                                        named_target_i,

    // Lanes and the instructions they take
    output logic    [ Cfg.predec_width-1:0] valid_o,
    output decode_t [ Cfg.predec_width-1:0] lane_o,
    output logic    [Cfg.block_parcels-1:0] delivered_o,
    output parcel_t                         last_off_o
);

  localparam int unsigned Parcels = Cfg.block_parcels;
  localparam int unsigned Lanes = Cfg.predec_width;
  localparam int unsigned LaneCountBits = $clog2(Parcels + 1);

  typedef logic [Parcels-1:0] parcel_mask_t;
  typedef logic [LaneCountBits-1:0] lane_count_t;

  localparam int unsigned PcLowBits = 5;

  parcel_mask_t allowed;
  parcel_mask_t [Lanes-1:0] pick;

  // Encode the last instruction to deliver
  always_comb begin
    last_off_o = '0;
    for (int unsigned i = 0; i < Parcels; i++) begin
      if (last_mask_i[i]) last_off_o |= parcel_t'(i);
    end
  end

  assign allowed = rem_i & ~(hold_last_i ? last_mask_i : '0);

  // Pick the parcel of each lane from the first free one, by the count below each instruction
  // Each count is compared with the lane less the first lane, which is formed from registers, so
  // that no adder follows the counts. The valid input gates only the valid and delivered bits.
  always_comb begin
    lane_count_t [Parcels-1:0] below;
    lane_count_t room;
    room = first_lane_i < blk_len_t'(Lanes) ? lane_count_t'(Lanes) - lane_count_t'(first_lane_i) :
        '0;
    for (int unsigned i = 0; i < Parcels; i++) begin
      below[i] =
          lane_count_t'($countones(allowed & ((parcel_mask_t'(1) << i) - parcel_mask_t'(1))));
      delivered_o[i] = valid_i && allowed[i] && below[i] < room;
    end
    for (int unsigned k = 0; k < Lanes; k++) begin
      for (int unsigned i = 0; i < Parcels; i++) begin
        pick[k][i] = blk_len_t'(k) >= first_lane_i && allowed[i] &&
            below[i] == lane_count_t'(blk_len_t'(k) - first_lane_i);
      end
      valid_o[k] = valid_i && pick[k] != '0;
    end
  end

  // End offset of the instruction at each parcel, and of a faulted one
  blk_len_t [Parcels-1:0] end_off;
  blk_len_t [Parcels-1:0] fault_end_off;

  always_comb begin
    for (int unsigned i = 0; i < Parcels; i++) begin
      end_off[i] = blk_len_t'(i) + (rvc_i[i] ? blk_len_t'(1) : blk_len_t'(2));
      fault_end_off[i] = blk_len_t'(i) + (fault_rvc_i ? blk_len_t'(1) : blk_len_t'(2));
    end
  end

  // Increment the upper start bits ahead, so that only a short add follows the lane pick
  localparam int unsigned PcBits = $bits(pc_t);

  typedef logic [PcBits-1:0] pc_bits_t;

  pc_bits_t start_bits;
  logic [PcBits-1:PcLowBits] start_inc;

  assign start_bits = pc_bits_t'(start_i);
  assign start_inc  = start_bits[PcBits-1:PcLowBits] + 1'b1;

  function automatic pc_t start_plus(pc_bits_t start, logic [PcBits-1:PcLowBits] start_up,
                                     blk_len_t offset);
    logic [PcLowBits:0] low;
    low = {1'b0, start[PcLowBits-1:0]} + (PcLowBits + 1)'(offset);
    return pc_t'({low[PcLowBits] ? start_up : start[PcBits-1:PcLowBits], low[PcLowBits-1:0]});
  endfunction

  // Fill the lanes with and-or selects on the picks
  always_comb begin
    for (int unsigned k = 0; k < Lanes; k++) begin
      parcel_t off;
      logic [31:0] word;
      blk_len_t lane_end;
      blk_len_t lane_fault_end;
      logic last;
      logic fault;
      logic rvc;
      off = '0;
      word = '0;
      lane_end = '0;
      lane_fault_end = '0;
      for (int unsigned i = 0; i < Parcels; i++) begin
        if (pick[k][i]) begin
          off |= parcel_t'(i);
          word |= word_i[i];
          lane_end |= end_off[i];
          lane_fault_end |= fault_end_off[i];
        end
      end
      last = (pick[k] & last_mask_i) != '0;
      fault = last && last_i == LAST_FAULT;
      rvc = fault ? fault_rvc_i : (pick[k] & rvc_i) != '0;
      lane_o[k] = '0;
      lane_o[k].pc = start_plus(start_bits, start_inc, blk_len_t'(off));
      lane_o[k].id = id_i;
      lane_o[k].off = off;
      lane_o[k].rvc = rvc;
      lane_o[k].last = last;
      lane_o[k].fault = fault;
      lane_o[k].pred_target = start_plus(start_bits, start_inc, fault ? lane_fault_end : lane_end);
      if (!fault) begin
        lane_o[k].insn = rvc ? {16'h0000, word[15:0]} : word;
      end
      if (last && last_i == LAST_NATURAL) begin
        lane_o[k].pred_taken  = taken_i;
        lane_o[k].pred_target = next_i;
      end
      if (last && last_i == LAST_NAMED) begin
        lane_o[k].pred_taken  = named_taken_i;
        lane_o[k].pred_target = named_target_i;
      end
    end
  end

endmodule
