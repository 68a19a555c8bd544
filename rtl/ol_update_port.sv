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
    parameter int unsigned Pushes = 1,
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

  // Queued item as the entry file and the window keep it
  typedef struct packed {
    row_t  row;
    work_t work;
    pos_t  idx;
  } entry_t;

  // Queue positions
  pos_t head_q;
  count_t count_q;

  // Items at the head and the four behind it, in flops because each is matched against the
  // returned row every cycle. Later items sit only in the entry file. The fifth is read from the
  // file when the head leaves and stays in the file's read data until the next such read.
  entry_t [Window:0] window_q;
  entry_t [Window:0] window_next;
  entry_t [1:0][Window:0] window_move;
  logic [1:0] fifth_move;
  logic fifth_in_file_q;
  logic fifth_in_file_next;
  entry_t [Window:0] member;

  // Entry file port
  entry_t [1:0] push_entry;
  logic [1:0] push_to_file;
  logic refill;
  pos_t refill_pos;
  entry_t file_rdata;

  // Captured rows, one slot per window position, in flops because every write and returned row
  // refreshes them in place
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

  // Copy updates by member and by slot
  logic head_fill;
  logic [1:0][Window:0] member_patch;
  logic [1:0][Window:0] member_fill;
  logic [1:0][Window:0] member_clear;
  logic [1:0][Window-1:0] slot_valid_move;
  logic [1:0][Window-1:0] slot_patch_move;
  logic [1:0][Window-1:0] slot_fill_move;
  logic [Window-1:0] slot_valid_next;
  logic [Window-1:0] slot_patch;
  logic [Window-1:0] slot_fill;

  // Arrival positions
  pos_t tail;
  pos_t push_pos[2];
  count_t push_count;
  count_t [2:0][1:0] count_step;
  pos_t [1:0] head_step;

  // Find the head item, a background row only when nothing waits
  assign idle_active = count_q == '0 && idle_valid_i && !kill_i;
  assign head_valid = count_q != '0 || idle_active;
  assign head_slot = slot_t'(head_q);
  assign head_row = count_q == '0 ? idle_row_i : window_q[0].row;
  assign head_has_row = copy_valid_q[head_slot];

  // List the window members
  always_comb begin
    member = window_q;
    if (fifth_in_file_q) begin
      member[Window] = file_rdata;
    end
    for (int k = 0; k <= Window; k++) begin
      member_valid[k] = count_t'(k) < count_q;
      member_row[k]   = member[k].row;
      member_slot[k]  = slot_t'(head_q + pos_t'(k));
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

  assign head_work_o = window_q[0].work;
  assign head_data_o = copy_q[head_slot];
  assign head_idle_o = idle_active;

  assign done_o = complete && !idle_active;
  assign done_idx_o = window_q[0].idx;
  assign silent_o = done_o && silent;
  assign idle_done_o = complete && idle_active;

  // Count waits of an update without a grant
  assign waiting = count_q != '0 && !kill_i && req_valid_o && !gnt_i;

  // Place arrivals behind the waiting items
  assign tail = head_q + pos_t'(count_q);
  assign push_pos[0] = tail;
  assign push_pos[1] = tail + pos_t'(push_valid_i[0]);
  assign push_count = count_t'(push_valid_i[0]) + count_t'(push_valid_i[1]);

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      push_entry[p] = '{row: push_row_i[p], work: push_work_i[p], idx: push_idx_i[p]};
    end
  end

  // Move the window to the next head, taking arrivals that land in it and the fifth item from
  // the entry file. Both outcomes of the head are prepared, and its completion picks one last
  // because the grant behind it comes late in the cycle. The places behind the queue take the
  // arrivals' fields whether they arrive or not, which keeps the late arrival valids off the
  // window's selects, and those places are not read until an arrival fills them.
  always_comb begin
    count_t place;
    for (int d = 0; d < 2; d++) begin
      window_move[d] = window_q;
      fifth_move[d]  = fifth_in_file_q && !kill_i;
      for (int k = 0; k <= Window; k++) begin
        place = count_t'(k) + count_t'(d);
        if (place < count_q) begin
          if (d == 1 && k < Window) begin
            window_move[d][k] = member[k+1];
          end else if (d == 1) begin
            fifth_move[d] = !kill_i;
          end
        end else begin
          if (k == Window) begin
            fifth_move[d] = 1'b0;
          end
          if (place == count_q) begin
            window_move[d][k] = push_entry[0];
          end else if (place == count_q + count_t'(1)) begin
            window_move[d][k] = push_entry[1];
          end
        end
      end
    end
  end

  assign window_next = window_move[done_o];
  assign fifth_in_file_next = fifth_move[done_o];

  always_ff @(posedge clk_i) begin
    window_q <= window_next;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifth_in_file_q <= 1'b0;
    end else begin
      fifth_in_file_q <= fifth_in_file_next;
    end
  end

  // Read the item that becomes the fifth when the head leaves
  assign refill = done_o && count_q > count_t'(Window + 1);
  assign refill_pos = head_q + pos_t'(Window + 1);

  // Write the arrivals that land behind the window to the entry file, one bank per arrival when
  // two can arrive
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      push_to_file[p] = push_valid_i[p] && !kill_i &&
          count_q + count_t'(p) > count_t'(Window) + count_t'(done_o);
    end
  end

  if (Pushes == 1) begin : gen_one_bank
    // A second arrival never comes to a port built for one
    logic unused_second_push;
    assign unused_second_push = push_to_file[1];

    ol_regfile #(
        .Depth(Depth),
        .Width($bits(entry_t))
    ) u_entries (
        .clk_i  (clk_i),
        .we_i   (push_to_file[0]),
        .waddr_i(push_pos[0]),
        .wdata_i(push_entry[0]),
        .re_i   (refill),
        .raddr_i(refill_pos),
        .rdata_o(file_rdata)
    );
  end else begin : gen_two_banks
    // Arrivals of one cycle sit at adjacent positions, so each bank takes at most one of them
    localparam int unsigned BankDepth = Depth / 2;

    typedef logic [IdxBits-2:0] bank_pos_t;

    logic [1:0] bank_we;
    bank_pos_t [1:0] bank_waddr;
    entry_t [1:0] bank_wdata;
    entry_t [1:0] bank_rdata;
    logic read_bank_q;

    always_comb begin
      for (int b = 0; b < 2; b++) begin
        bank_we[b] = 1'b0;
        bank_waddr[b] = '0;
        bank_wdata[b] = push_entry[0];
        for (int p = 0; p < 2; p++) begin
          if (push_to_file[p] && push_pos[p][0] == 1'(b)) begin
            bank_we[b] = 1'b1;
            bank_waddr[b] = bank_pos_t'(push_pos[p] >> 1);
            bank_wdata[b] = push_entry[p];
          end
        end
      end
    end

    for (genvar b = 0; b < 2; b++) begin : gen_bank
      ol_regfile #(
          .Depth(BankDepth),
          .Width($bits(entry_t))
      ) u_entries (
          .clk_i  (clk_i),
          .we_i   (bank_we[b]),
          .waddr_i(bank_waddr[b]),
          .wdata_i(bank_wdata[b]),
          .re_i   (refill && refill_pos[0] == 1'(b)),
          .raddr_i(bank_pos_t'(refill_pos >> 1)),
          .rdata_o(bank_rdata[b])
      );
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_bank_q <= 1'b0;
      end else if (refill) begin
        read_bank_q <= refill_pos[0];
      end
    end

    assign file_rdata = bank_rdata[read_bank_q];
  end

  // Advance the head and count, with every count prepared and the arrivals and completion last
  always_comb begin
    for (int p = 0; p < 3; p++) begin
      for (int d = 0; d < 2; d++) begin
        count_step[p][d] = count_q + count_t'(p) - count_t'(d);
      end
    end
    head_step = {head_q + pos_t'(1), head_q};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      count_q <= '0;
    end else if (kill_i) begin
      count_q <= '0;
    end else begin
      head_q  <= head_step[done_o];
      count_q <= count_step[push_count][done_o];
    end
  end

  // Decide what each member does with its copy. A write also gives its row to every member of
  // that row, because it writes the whole current row. Both outcomes of the head are prepared,
  // and its completion picks one last.
  assign head_fill = !head_has_row && head_arriving;

  always_comb begin
    logic active;
    member_patch = '0;
    member_fill  = '0;
    member_clear = '0;
    for (int c = 0; c < 2; c++) begin
      for (int k = 1; k <= Window; k++) begin
        active = member_valid[k] && (k < Window || (c == 1 && !idle_active));
        if (active && c == 1 && member_row[k] == head_row) begin
          member_patch[c][k] = PatchOnWrite;
          member_clear[c][k] = !PatchOnWrite;
        end else if (active && (k == Window || !copy_valid_q[member_slot[k]]) && rdata_valid_i &&
                     rdata_row_i == member_row[k]) begin
          member_fill[c][k] = 1'b1;
        end
      end
    end
  end

  // Route the members' decisions to their copy slots, the fifth member to the head's slot
  always_comb begin
    slot_t offset;
    for (int c = 0; c < 2; c++) begin
      for (int s = 0; s < Window; s++) begin
        offset = slot_t'(s) - head_slot;
        slot_valid_move[c][s] = copy_valid_q[s];
        slot_patch_move[c][s] = member_patch[c][{1'b0, offset}];
        slot_fill_move[c][s] = member_fill[c][{1'b0, offset}];
        if (offset == '0) begin
          slot_fill_move[c][s]  = head_fill || member_fill[c][Window];
          slot_patch_move[c][s] = member_patch[c][Window];
          if (c == 1) begin
            slot_valid_move[c][s] = 1'b0;
          end else if (head_valid && head_arriving) begin
            slot_valid_move[c][s] = 1'b1;
          end
          if (member_patch[c][Window] || member_fill[c][Window]) begin
            slot_valid_move[c][s] = 1'b1;
          end else if (member_clear[c][Window]) begin
            slot_valid_move[c][s] = 1'b0;
          end
        end else if (member_patch[c][{1'b0, offset}] || member_fill[c][{1'b0, offset}]) begin
          slot_valid_move[c][s] = 1'b1;
        end else if (member_clear[c][{1'b0, offset}]) begin
          slot_valid_move[c][s] = 1'b0;
        end
      end
    end
  end

  // Drop a background row that an arrival or a stop replaces, with the arrivals last
  always_comb begin
    for (int s = 0; s < Window; s++) begin
      slot_valid_next[s] = slot_valid_move[complete][s] &&
          !(slot_t'(s) == head_slot && count_q == '0 && (push_count != '0 || !idle_active));
    end
  end

  assign slot_patch = slot_patch_move[complete];
  assign slot_fill  = slot_fill_move[complete];

  // Keep the copies
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_valid_q <= '0;
    end else if (kill_i || drop_i) begin
      copy_valid_q <= '0;
    end else begin
      copy_valid_q <= slot_valid_next;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < Window; s++) begin
      if (slot_patch[s]) begin
        copy_q[s] <= merged_i;
      end else if (slot_fill[s]) begin
        copy_q[s] <= rdata_i;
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

  if (Pushes != 1 && Pushes != 2) begin : gen_pushes_check
    $error("ol_update_port takes one or two arrivals per cycle");
  end

`ifdef FORMAL
  // List rows and slots by queue position for the queue proofs, whose queue fits in the window
  row_t row_view[Depth];
  pos_t idx_view[Depth];

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      row_view[i] = member[pos_t'(i)-head_q].row;
      idx_view[i] = member[pos_t'(i)-head_q].idx;
    end
  end

  if (Depth > Window + 1) begin : gen_formal_depth_check
    $error("the queue proofs need a queue that fits in the window");
  end
`endif

  // Assertions
`ifndef SYNTHESIS
  CountInRange_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= count_t'(Depth));

  NoOverflow_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !kill_i |-> count_q + push_count <= count_t'(Depth));

  FifthInFile_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fifth_in_file_q |-> count_q > count_t'(Window));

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
