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
    input logic         [Cfg.block_parcels-1:0]       keep_i,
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

  parcel_mask_t last_mask;
  parcel_mask_t allowed;
  parcel_t [Lanes-1:0] lane_off;

  // Find the last instruction to deliver
  always_comb begin
    last_off_o = '0;
    for (int unsigned i = 0; i < Parcels; i++) begin
      last_mask[i] = keep_i[i] && (keep_i >> (i + 1)) == '0;
      if (last_mask[i]) last_off_o |= parcel_t'(i);
    end
  end

  assign allowed = valid_i ? rem_i & ~(hold_last_i ? last_mask : '0) : '0;

  // Pack the instructions into the lanes from the first free one, by the count below each one
  always_comb begin
    delivered_o = '0;
    valid_o = '0;
    lane_off = '0;
    for (int unsigned i = 0; i < Parcels; i++) begin
      lane_count_t below;
      below = lane_count_t'(first_lane_i) +
          lane_count_t'($countones(allowed & ((parcel_mask_t'(1) << i) - parcel_mask_t'(1))));
      if (allowed[i] && below < lane_count_t'(Lanes)) begin
        delivered_o[i] = 1'b1;
        valid_o[below[$clog2(Lanes)-1:0]] = 1'b1;
        lane_off[below[$clog2(Lanes)-1:0]] |= parcel_t'(i);
      end
    end
  end

  // Fill the lanes, forming pc and pc plus size with two parallel adds
  always_comb begin
    for (int unsigned k = 0; k < Lanes; k++) begin
      logic last;
      logic fault;
      logic rvc;
      blk_len_t end_off;
      last = lane_off[k] == last_off_o;
      fault = last && last_i == LAST_FAULT;
      rvc = fault ? fault_rvc_i : rvc_i[lane_off[k]];
      end_off = blk_len_t'(lane_off[k]) + (rvc ? blk_len_t'(1) : blk_len_t'(2));
      lane_o[k] = '0;
      lane_o[k].pc = start_i + pc_t'(lane_off[k]);
      lane_o[k].id = id_i;
      lane_o[k].off = lane_off[k];
      lane_o[k].rvc = rvc;
      lane_o[k].last = last;
      lane_o[k].fault = fault;
      lane_o[k].pred_target = start_i + pc_t'(end_off);
      if (!fault) begin
        lane_o[k].insn = rvc ? {16'h0000, word_i[lane_off[k]][15:0]} : word_i[lane_off[k]];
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
