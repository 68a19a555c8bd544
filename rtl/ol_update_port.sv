// Training port engine

module ol_update_port
  import ol_pkg::*;
#(
    parameter int unsigned Depth = UpdateQueue,
    parameter type row_t = sram_row_t,
    parameter type data_t = logic,
    parameter type work_t = logic,
    parameter bit PatchOnWrite = 1'b1,
    parameter bit SuppressSilent = 1'b1,
    localparam int unsigned IdxBits = $clog2(Depth)
) (
    input logic clk_i,
    input logic rst_ni,

    // Controls
    input logic kill_i,
    input logic drop_i,

    // Arrivals in queue order
    input logic  [1:0]              push_valid_i,
    input logic  [1:0][IdxBits-1:0] push_idx_i,
    input row_t  [1:0]              push_row_i,
    input work_t [1:0]              push_work_i,

    // Background rewrite that runs only while no update waits
    input  logic idle_valid_i,
    input  row_t idle_row_i,
    output logic idle_done_o,

    // Merge of the head item
    output work_t head_work_o,
    output data_t head_data_o,
    output logic  head_idle_o,
    input  data_t merged_i,

    // Array port
    output logic  req_valid_o,
    output logic  req_write_o,
    output row_t  req_row_o,
    input  logic  gnt_i,
    input  logic  rdata_valid_i,
    input  row_t  rdata_row_i,
    input  data_t rdata_i,

    // Completion and status
    output logic               done_o,
    output logic [IdxBits-1:0] done_idx_o,
    output logic               silent_o,
    output logic               hold_o,
    output logic               empty_o
);

  localparam int unsigned Window = 4;
  localparam int unsigned SlotBits = $clog2(Window);
  localparam int unsigned WaitLimit = 8;
  localparam int unsigned WaitBits = $clog2(WaitLimit);

  typedef logic [IdxBits-1:0] pos_t;
  typedef logic [IdxBits:0] count_t;
  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [WaitBits-1:0] wait_t;

  // Queue of waiting items
  row_t row_q[Depth];
  work_t work_q[Depth];
  pos_t idx_q[Depth];
  pos_t head_q;
  count_t count_q;

  // Captured rows, one slot per window position
  logic [Window-1:0] copy_valid_q;
  data_t copy_q[Window];

  // Own read in flight and starvation count
  logic read_wait_q;
  wait_t wait_q;
  logic hold_q;

  // Head item
  logic idle_active;
  logic head_valid;
  slot_t head_slot;
  row_t head_row;
  logic head_has_row;
  logic head_arriving;
  logic silent;
  logic read_req;
  logic write_req;
  logic complete;
  logic waiting;

  // Window members, the fifth enters when the head leaves
  logic [Window:0] member_valid;
  row_t [Window:0] member_row;
  slot_t [Window:0] member_slot;

  // Arrival positions
  pos_t tail;
  pos_t push_pos[2];
  count_t push_count;

  // Find the head item, a background row only when nothing waits
  assign idle_active = count_q == '0 && idle_valid_i && !kill_i;
  assign head_valid = count_q != '0 || idle_active;
  assign head_slot = slot_t'(head_q);
  assign head_row = count_q == '0 ? idle_row_i : row_q[head_q];
  assign head_has_row = copy_valid_q[head_slot];

  // List the window members
  always_comb begin
    pos_t pos;
    for (int k = 0; k <= Window; k++) begin
      pos = head_q + pos_t'(k);
      member_valid[k] = count_t'(k) < count_q;
      member_row[k] = row_q[pos];
      member_slot[k] = slot_t'(pos);
    end
    member_valid[0] = head_valid;
    member_row[0]   = head_row;
  end

  // Decide the head's request
  assign head_arriving = rdata_valid_i && rdata_row_i == head_row;
  assign silent = SuppressSilent && head_has_row && merged_i == copy_q[head_slot];
  assign write_req = head_valid && !kill_i && !drop_i && head_has_row && !silent;
  assign read_req = head_valid && !kill_i && !drop_i && !head_has_row && !read_wait_q &&
      !head_arriving;
  assign complete = head_valid && !kill_i && !drop_i && head_has_row && (silent || gnt_i);

  assign req_valid_o = write_req || read_req;
  assign req_write_o = write_req;
  assign req_row_o = head_row;

  assign head_work_o = work_q[head_q];
  assign head_data_o = copy_q[head_slot];
  assign head_idle_o = idle_active;

  assign done_o = complete && !idle_active;
  assign done_idx_o = idx_q[head_q];
  assign silent_o = done_o && silent;
  assign idle_done_o = complete && idle_active;

  // Count waits of an update without a grant
  assign waiting = count_q != '0 && !kill_i && req_valid_o && !gnt_i;

  // Place arrivals behind the waiting items
  assign tail = head_q + pos_t'(count_q);
  assign push_pos[0] = tail;
  assign push_pos[1] = tail + pos_t'(push_valid_i[0]);
  assign push_count = count_t'(push_valid_i[0]) + count_t'(push_valid_i[1]);

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < 2; p++) begin
      if (push_valid_i[p] && !kill_i) begin
        row_q[push_pos[p]]  <= push_row_i[p];
        work_q[push_pos[p]] <= push_work_i[p];
        idx_q[push_pos[p]]  <= push_idx_i[p];
      end
    end
  end

  // Advance the head and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      count_q <= '0;
    end else if (kill_i) begin
      count_q <= '0;
    end else begin
      head_q  <= head_q + pos_t'(done_o);
      count_q <= count_q + push_count - count_t'(done_o);
    end
  end

  // Capture returned rows and keep copies current with the head's completion. A write also
  // gives its row to every member of that row, because it writes the whole current row.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_valid_q <= '0;
    end else if (kill_i || drop_i) begin
      copy_valid_q <= '0;
    end else begin
      for (int k = 0; k <= Window; k++) begin
        if (k == 0) begin
          if (complete) begin
            copy_valid_q[member_slot[k]] <= 1'b0;
          end else if (head_valid && head_arriving) begin
            copy_valid_q[member_slot[k]] <= 1'b1;
          end
        end else if (member_valid[k] && (k < Window || done_o)) begin
          if (complete && member_row[k] == head_row) begin
            copy_valid_q[member_slot[k]] <= PatchOnWrite;
          end else if ((k == Window || !copy_valid_q[member_slot[k]]) && rdata_valid_i &&
                       rdata_row_i == member_row[k]) begin
            copy_valid_q[member_slot[k]] <= 1'b1;
          end
        end
      end

      // Drop a background row that an arrival or a stop replaces
      if (count_q == '0 && (push_count != '0 || !idle_active)) begin
        copy_valid_q[head_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k <= Window; k++) begin
      if (k == 0) begin
        if (!head_has_row && head_arriving) begin
          copy_q[member_slot[k]] <= rdata_i;
        end
      end else if (member_valid[k] && (k < Window || done_o)) begin
        if (complete && member_row[k] == head_row) begin
          // Leave a dropped copy as it is, to avoid a wide merge mux in front of every copy.
          if (PatchOnWrite) begin
            copy_q[member_slot[k]] <= merged_i;
          end
        end else if ((k == Window || !copy_valid_q[member_slot[k]]) && rdata_valid_i &&
                     rdata_row_i == member_row[k]) begin
          copy_q[member_slot[k]] <= rdata_i;
        end
      end
    end
  end

  // Track the own read and the starvation hold
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_wait_q <= 1'b0;
      wait_q <= '0;
      hold_q <= 1'b0;
    end else begin
      read_wait_q <= read_req && gnt_i && !kill_i;
      hold_q <= waiting && wait_q == wait_t'(WaitLimit - 1);
      if (waiting) begin
        wait_q <= wait_q + wait_t'(1);
      end else if ((req_valid_o && gnt_i) || complete || count_q == '0 || kill_i) begin
        wait_q <= '0;
      end
    end
  end

  assign hold_o  = hold_q;
  assign empty_o = count_q == '0;

  // Check parameters
  if (Depth % Window != 0) begin : gen_depth_check
    $error("ol_update_port needs a depth that is a multiple of the window");
  end

  // Assertions
`ifndef SYNTHESIS
  CountInRange_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= count_t'(Depth));

  NoOverflow_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !kill_i |-> count_q + push_count <= count_t'(Depth));

  PushInOrder_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid_i[1] |-> push_valid_i[0]);

  WriteHasRow_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_write_o |-> head_has_row);

  OwnReadReturns_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_wait_q |-> rdata_valid_i);

  WriteHeld_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_write_o && !gnt_i && count_q != '0 ##1 !kill_i && !drop_i |->
                   req_write_o && $stable(
      req_row_o
  ));
`endif

endmodule
