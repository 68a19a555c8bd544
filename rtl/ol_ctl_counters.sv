// Event counters

module ol_ctl_counters
  import ol_pkg::*;
#(
    parameter int unsigned Counters = 26
) (
    input logic clk_i,
    input logic rst_ni,

    // Events and clear
    input ol_events_t events_i,
    input logic       clear_i,

    // Read of one counter
    input  logic [$clog2(Counters)-1:0] sel_i,
    output logic [                63:0] value_o
);

  // Counter split
  // Events arrive late in the cycle, so only a short low part adds them. Its carry reaches the
  // high part a cycle later, and a read adds a carry still on its way.
  localparam int unsigned LowBits = 8;
  localparam int unsigned HighBits = 64 - LowBits;

  // Increments as wide as the widest event, the count of loop entries changed in a cycle
  localparam int unsigned IncBits = $bits(events_i.loop_write);

  // Counter order, one register each from address 0x100
  localparam int unsigned CntUbtbReads = 0;
  localparam int unsigned CntUbtbWrites = 1;
  localparam int unsigned CntBtbReads = 2;
  localparam int unsigned CntBtbWrites = 3;
  localparam int unsigned CntBimReads = 4;
  localparam int unsigned CntBimWrites = 5;
  localparam int unsigned CntTageReads = 6;
  localparam int unsigned CntTageWrites = 7;
  localparam int unsigned CntScReads = 8;
  localparam int unsigned CntScWrites = 9;
  localparam int unsigned CntLoopReads = 10;
  localparam int unsigned CntLoopWrites = 11;
  localparam int unsigned CntIttageReads = 12;
  localparam int unsigned CntIttageWrites = 13;
  localparam int unsigned CntFetchReqs = 14;
  localparam int unsigned CntLpbufInsns = 15;
  localparam int unsigned CntOverrideS3 = 16;
  localparam int unsigned CntOverrideS4 = 17;
  localparam int unsigned CntMispDecode = 18;
  localparam int unsigned CntMispCond = 19;
  localparam int unsigned CntMispIndirect = 20;
  localparam int unsigned CntMispReturn = 21;
  localparam int unsigned CntMispOther = 22;
  localparam int unsigned CntUpdateDrops = 23;
  localparam int unsigned CntCommitInsns = 24;
  localparam int unsigned CntCycles = 25;

  // Counters whose units register their counts, so that their events arrive a cycle late
  localparam logic [Counters-1:0] LateEvents = (Counters)'(1) << CntBtbReads |
      (Counters)'(1) << CntBtbWrites | (Counters)'(1) << CntBimReads |
      (Counters)'(1) << CntBimWrites | (Counters)'(1) << CntTageReads |
      (Counters)'(1) << CntTageWrites | (Counters)'(1) << CntIttageReads |
      (Counters)'(1) << CntIttageWrites;

  typedef logic [LowBits-1:0] low_t;
  typedef logic [HighBits-1:0] high_t;
  typedef logic [IncBits-1:0] inc_t;

  low_t count_low_q[Counters];
  high_t count_high_q[Counters];
  logic [Counters-1:0] carry_q;
  logic [Counters-1:0] low_wrap;
  logic clear_q;
  high_t count_high_now[Counters];
  high_t count_high_read[Counters];
  low_t count_low_read[Counters];
  inc_t count_inc[Counters];

  // Gather increments in register order
  always_comb begin
    count_inc[CntUbtbReads] = inc_t'(events_i.ubtb_read);
    count_inc[CntUbtbWrites] = inc_t'(events_i.ubtb_write);
    count_inc[CntBtbReads] = inc_t'(events_i.btb_read);
    count_inc[CntBtbWrites] = inc_t'(events_i.btb_write);
    count_inc[CntBimReads] = inc_t'(events_i.bim_read);
    count_inc[CntBimWrites] = inc_t'(events_i.bim_write);
    count_inc[CntTageReads] = inc_t'(events_i.tage_read);
    count_inc[CntTageWrites] = inc_t'(events_i.tage_write);
    count_inc[CntScReads] = inc_t'(events_i.sc_read);
    count_inc[CntScWrites] = inc_t'(events_i.sc_write);
    count_inc[CntLoopReads] = inc_t'(events_i.loop_read);
    count_inc[CntLoopWrites] = inc_t'(events_i.loop_write);
    count_inc[CntIttageReads] = inc_t'(events_i.ittage_read);
    count_inc[CntIttageWrites] = inc_t'(events_i.ittage_write);
    count_inc[CntFetchReqs] = inc_t'(events_i.fetch_req);
    count_inc[CntLpbufInsns] = inc_t'(events_i.lpbuf_insns);
    count_inc[CntOverrideS3] = inc_t'(events_i.override_s3);
    count_inc[CntOverrideS4] = inc_t'(events_i.override_s4);
    count_inc[CntMispDecode] = inc_t'(events_i.mispredict_decode);
    count_inc[CntMispCond] = inc_t'(events_i.mispredict_cond);
    count_inc[CntMispIndirect] = inc_t'(events_i.mispredict_indirect);
    count_inc[CntMispReturn] = inc_t'(events_i.mispredict_return);
    count_inc[CntMispOther] = inc_t'(events_i.mispredict_other);
    count_inc[CntUpdateDrops] = inc_t'(events_i.update_drop);
    count_inc[CntCommitInsns] = inc_t'(events_i.commit_insns);
    count_inc[CntCycles] = inc_t'(1);
  end

  // Drop the late events of the cycle of a clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= clear_i;
    end
  end

  // Count in two parts, the carry into the high part lands one cycle later
  for (genvar k = 0; k < Counters; k++) begin : gen_counter
    inc_t inc;
    logic [LowBits:0] low_sum;
    assign inc = LateEvents[k] && clear_q ? '0 : count_inc[k];
    assign low_sum = {1'b0, count_low_q[k]} + (LowBits + 1)'(inc);

    // Add the carry on its way before the read select, so that the CSR address only selects
    assign count_high_now[k] = count_high_q[k] + high_t'(carry_q[k]);

    // Read a late counter with the events still on their way, so that every read returns the
    // count of the cycles before it. The low part has just wrapped when carry_q is set, so it
    // cannot wrap again in the same cycle and one increment of the high part is enough.
    if (LateEvents[k]) begin : gen_late
      assign count_high_read[k] = count_high_q[k] + high_t'(carry_q[k] || low_sum[LowBits]);
      assign count_low_read[k]  = low_sum[LowBits-1:0];
    end else begin : gen_now
      assign count_high_read[k] = count_high_now[k];
      assign count_low_read[k]  = count_low_q[k];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_low_q[k] <= '0;
        count_high_q[k] <= '0;
        carry_q[k] <= 1'b0;
      end else if (clear_i) begin
        count_low_q[k] <= '0;
        count_high_q[k] <= '0;
        carry_q[k] <= 1'b0;
      end else begin
        count_low_q[k] <= low_sum[LowBits-1:0];
        count_high_q[k] <= count_high_now[k];
        carry_q[k] <= low_sum[LowBits];
      end
    end

    assign low_wrap[k] = low_sum[LowBits];
  end

  // Read one counter
  assign value_o = {count_high_read[sel_i], count_low_read[sel_i]};

  if (LowBits < IncBits + 1) begin : gen_split_check
    $error("ol_ctl_counters needs a low part wider than an increment");
  end

  // Check that no event is wider than the loop entry count
  localparam int unsigned EventWidths[25] = '{
      $bits(events_i.ubtb_read),
      $bits(events_i.ubtb_write),
      $bits(events_i.btb_read),
      $bits(events_i.btb_write),
      $bits(events_i.bim_read),
      $bits(events_i.bim_write),
      $bits(events_i.tage_read),
      $bits(events_i.tage_write),
      $bits(events_i.sc_read),
      $bits(events_i.sc_write),
      $bits(events_i.loop_read),
      $bits(events_i.loop_write),
      $bits(events_i.ittage_read),
      $bits(events_i.ittage_write),
      $bits(events_i.fetch_req),
      $bits(events_i.lpbuf_insns),
      $bits(events_i.override_s3),
      $bits(events_i.override_s4),
      $bits(events_i.mispredict_decode),
      $bits(events_i.mispredict_cond),
      $bits(events_i.mispredict_indirect),
      $bits(events_i.mispredict_return),
      $bits(events_i.mispredict_other),
      $bits(events_i.update_drop),
      $bits(events_i.commit_insns)
  };

  for (genvar k = 0; k < 25; k++) begin : gen_width_check
    if (EventWidths[k] > IncBits) begin : gen_error
      $error("ol_ctl_counters has an event wider than its increment");
    end
  end

`ifndef SYNTHESIS
  SelectInRange_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(sel_i) < Counters);

  OneWrapPerRead_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (carry_q & low_wrap) == '0);
`endif

endmodule
