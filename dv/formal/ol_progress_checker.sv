// Training progress checker

module ol_progress_checker
  import ol_pkg::*;
#(
    parameter int unsigned Depth = UpdateQueue,
    // Cycles the oldest update of an array may wait before it completes
    parameter int unsigned WaitBound = 22
) (
    input logic clk_i,
    input logic rst_ni,

    input ol_enable_t      enable_i,
    input ol_struct_mask_t discard_i,
    input ol_sweep_t       sweep_i,

    input logic       commit_valid_i,
    input ol_update_t commit_i,
    input logic       decode_valid_i,
    input logic       commit_drop_o,
    input logic       decode_drop_o,

    input ol_btb_upd_req_t                     btb_req_o,
    input ol_btb_upd_rsp_t                     btb_rsp_i,
    input ol_bim_upd_req_t                     bim_req_o,
    input ol_bim_upd_rsp_t                     bim_rsp_i,
    input ol_tage_upd_req_t [  TageTables-1:0] tage_req_o,
    input ol_tage_upd_rsp_t [  TageTables-1:0] tage_rsp_i,
    input ol_sc_upd_req_t                      sc_req_o,
    input ol_sc_upd_rsp_t                      sc_rsp_i,
    input ol_itt_upd_req_t  [IttageTables-1:0] itt_req_o,
    input ol_itt_upd_rsp_t  [IttageTables-1:0] itt_rsp_i,

    input logic                    hold_o,
    input logic                    bim_silent_o,
    input logic [  TageTables-1:0] tage_silent_o,
    input logic                    sc_silent_o,
    input logic [IttageTables-1:0] itt_silent_o,

    input logic [3+TageTables+IttageTables-1:0] commit_need
);

  localparam int unsigned ArrayBtb = 0;
  localparam int unsigned ArrayBim = 1;
  localparam int unsigned ArraySc = 2;
  localparam int unsigned ArrayTage = 3;
  localparam int unsigned ArrayItt = ArrayTage + TageTables;
  localparam int unsigned Arrays = ArrayItt + IttageTables;
  localparam int unsigned RowBits = 9;
  localparam int unsigned CountBits = $clog2(Depth + 1);
  localparam int unsigned WaitBits = $clog2(WaitBound + 2);

  typedef logic [Arrays-1:0] array_mask_t;
  typedef logic [RowBits-1:0] row_t;
  typedef logic [CountBits-1:0] count_t;
  typedef logic [WaitBits-1:0] wait_t;

  // Gather the port view per array
  array_mask_t kill;
  array_mask_t sweeping;
  array_mask_t req_valid;
  array_mask_t req_write;
  array_mask_t gnt;
  array_mask_t rdata_valid;
  array_mask_t silent;
  array_mask_t write_done;
  array_mask_t complete;
  array_mask_t free_port;
  row_t [Arrays-1:0] req_row;
  row_t [Arrays-1:0] rdata_row;
  logic hold_q;

  always_comb begin
    kill = '0;
    kill[ArrayBtb] = discard_i.btb || !enable_i.btb;
    kill[ArrayBim] = discard_i.tage || !enable_i.tage;
    kill[ArraySc] = discard_i.sc || !enable_i.sc;
    kill[ArrayTage+:TageTables] = {TageTables{discard_i.tage || !enable_i.tage}};
    kill[ArrayItt+:IttageTables] = {IttageTables{discard_i.ittage || !enable_i.ittage}};
    sweeping = '0;
    sweeping[ArrayBtb] = sweep_i.valid && sweep_i.mask.btb;
    sweeping[ArrayBim] = sweep_i.valid && sweep_i.mask.tage;
    sweeping[ArraySc] = sweep_i.valid && sweep_i.mask.sc;
    sweeping[ArrayTage+:TageTables] = {TageTables{sweep_i.valid && sweep_i.mask.tage}};
    sweeping[ArrayItt+:IttageTables] = {IttageTables{sweep_i.valid && sweep_i.mask.ittage}};

    req_valid[ArrayBtb] = btb_req_o.valid;
    req_write[ArrayBtb] = btb_req_o.write;
    req_row[ArrayBtb] = row_t'(btb_req_o.set);
    gnt[ArrayBtb] = btb_rsp_i.gnt;
    rdata_valid[ArrayBtb] = btb_rsp_i.rdata_valid;
    rdata_row[ArrayBtb] = row_t'(btb_rsp_i.rdata_set);
    silent[ArrayBtb] = 1'b0;
    req_valid[ArrayBim] = bim_req_o.valid;
    req_write[ArrayBim] = bim_req_o.write;
    req_row[ArrayBim] = row_t'(bim_req_o.row);
    gnt[ArrayBim] = bim_rsp_i.gnt;
    rdata_valid[ArrayBim] = bim_rsp_i.rdata_valid;
    rdata_row[ArrayBim] = row_t'(bim_rsp_i.rdata_row);
    silent[ArrayBim] = bim_silent_o;
    req_valid[ArraySc] = sc_req_o.valid;
    req_write[ArraySc] = sc_req_o.write;
    req_row[ArraySc] = row_t'(sc_req_o.row);
    gnt[ArraySc] = sc_rsp_i.gnt;
    rdata_valid[ArraySc] = sc_rsp_i.rdata_valid;
    rdata_row[ArraySc] = row_t'(sc_rsp_i.rdata_row);
    silent[ArraySc] = sc_silent_o;
    for (int t = 0; t < TageTables; t++) begin
      req_valid[ArrayTage+t] = tage_req_o[t].valid;
      req_write[ArrayTage+t] = tage_req_o[t].write;
      req_row[ArrayTage+t] = row_t'(tage_req_o[t].row);
      gnt[ArrayTage+t] = tage_rsp_i[t].gnt;
      rdata_valid[ArrayTage+t] = tage_rsp_i[t].rdata_valid;
      rdata_row[ArrayTage+t] = row_t'(tage_rsp_i[t].rdata_row);
      silent[ArrayTage+t] = tage_silent_o[t];
    end
    for (int j = 0; j < IttageTables; j++) begin
      req_valid[ArrayItt+j] = itt_req_o[j].valid;
      req_write[ArrayItt+j] = itt_req_o[j].write;
      req_row[ArrayItt+j] = row_t'(itt_req_o[j].row);
      gnt[ArrayItt+j] = itt_rsp_i[j].gnt;
      rdata_valid[ArrayItt+j] = itt_rsp_i[j].rdata_valid;
      rdata_row[ArrayItt+j] = row_t'(itt_rsp_i[j].rdata_row);
      silent[ArrayItt+j] = itt_silent_o[j];
    end

    // Count update writes and silent completions, leaving out aging rewrites
    write_done = req_valid & req_write & gnt;
    for (int t = 0; t < TageTables; t++) begin
      if (tage_req_o[t].aging) write_done[ArrayTage+t] = 1'b0;
    end
    complete = write_done | silent;

    // Mark the cycles in which a held S1 leaves each macro free
    free_port = '0;
    free_port[ArrayBtb] = hold_o && (hold_q || !enable_i.waypred);
    free_port[ArrayBim] = hold_o;
    free_port[ArraySc] = hold_q;
    free_port[ArrayTage+:TageTables] = {TageTables{hold_o}};
    free_port[ArrayItt+:IttageTables] = {IttageTables{hold_q}};
  end

  // Count the queued updates with work on each array
  logic commit_want;
  array_mask_t commit_work;
  array_mask_t decode_work;
  count_t waiting_q[Arrays];

  assign commit_want = commit_valid_i && (commit_i.new_valid || |commit_i.cond_valid ||
                                          (commit_i.ind_valid && commit_i.meta.itt.read));
  assign commit_work = commit_want && !commit_drop_o ? commit_need & ~kill : '0;
  assign decode_work = decode_valid_i && !decode_drop_o && !kill[ArrayBtb] ?
      array_mask_t'(1 << ArrayBtb) : '0;

  // Find the cycles in which the environment breaks the port rules: a macro left free refuses the
  // oldest update, or a granted read does not return its row in the next cycle
  array_mask_t read_owed_q;
  row_t [Arrays-1:0] read_row_q;
  array_mask_t unfair;

  always_comb begin
    for (int a = 0; a < Arrays; a++) begin
      unfair[a] = (free_port[a] && req_valid[a] && !gnt[a]) ||
          (read_owed_q[a] && !(rdata_valid[a] && rdata_row[a] == read_row_q[a]));
    end
  end

  always_ff @(posedge clk_i) read_row_q <= req_row;

  // Time the wait of each array's oldest update since it became the oldest
  wait_t wait_q[Arrays];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= 1'b0;
      read_owed_q <= '0;
      for (int a = 0; a < Arrays; a++) begin
        waiting_q[a] <= '0;
        wait_q[a] <= '0;
      end
    end else begin
      hold_q <= hold_o;
      read_owed_q <= req_valid & ~req_write & gnt;
      for (int a = 0; a < Arrays; a++) begin
        if (kill[a]) begin
          waiting_q[a] <= '0;
        end else begin
          waiting_q[a] <= waiting_q[a] - count_t'(complete[a] && waiting_q[a] != '0) +
              count_t'(commit_work[a]) + count_t'(decode_work[a]);
        end
        if (waiting_q[a] == '0 || complete[a] || kill[a] || sweeping[a] || unfair[a]) begin
          wait_q[a] <= '0;
        end else if (wait_q[a] <= wait_t'(WaitBound)) begin
          wait_q[a] <= wait_q[a] + wait_t'(1);
        end
      end
    end
  end

  // Check every array
  array_mask_t within_bound;

  always_comb begin
    for (int a = 0; a < Arrays; a++) within_bound[a] = wait_q[a] <= wait_t'(WaitBound);
  end

`ifndef OL_FORMAL_PROGRESS_ARRAYS
  `define OL_FORMAL_PROGRESS_ARRAYS '1
`endif

`ifdef FORMAL
  localparam array_mask_t CheckArrays = `OL_FORMAL_PROGRESS_ARRAYS;

  // Keep the port rules that the bound rests on
  always_comb begin
    if (rst_ni) assume ((unfair & CheckArrays) == '0);
  end

  WaitWithinBound_A :
  assert property (@(posedge clk_i) !rst_ni || (within_bound | ~CheckArrays) == '1);
`else
  for (genvar a = 0; a < Arrays; a++) begin : g_array
    WaitWithinBound_A :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q[a] <= wait_t'(WaitBound));
  end
`endif

endmodule
