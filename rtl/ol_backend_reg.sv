// Back-end port registers

module ol_backend_reg
  import ol_pkg::*;
#(
    parameter type redirect_t = ol_redirect_t,
    parameter type resolve_t  = ol_resolve_t,
    parameter type commit_t   = ol_commit_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Out of reset and its sweep
    input logic ready_i,

    // Back-end ports
    input  logic                         redir_valid_i,
    output logic                         redir_ready_o,
    input  redirect_t                    redir_i,
    input  logic      [ResolvePorts-1:0] resolve_valid_i,
    output logic                         resolve_ready_o,
    input  resolve_t  [ResolvePorts-1:0] resolve_i,
    input  logic      [ CommitWidth-1:0] commit_valid_i,
    output logic                         commit_ready_o,
    input  commit_t   [ CommitWidth-1:0] commit_i,

    // Transfers of the previous cycle
    output logic                         redir_valid_o,
    output redirect_t                    redir_o,
    output logic      [ResolvePorts-1:0] resolve_valid_o,
    output resolve_t  [ResolvePorts-1:0] resolve_o,
    output logic      [ CommitWidth-1:0] commit_valid_o,
    output commit_t   [ CommitWidth-1:0] commit_o
);

  logic redir_fire;
  logic [ResolvePorts-1:0] resolve_fire;
  logic [CommitWidth-1:0] commit_fire;

  // Accept whenever out of reset and sweep
  assign redir_ready_o = ready_i;
  assign resolve_ready_o = ready_i;
  assign commit_ready_o = ready_i;
  assign redir_fire = redir_valid_i && ready_i;
  assign resolve_fire = resolve_valid_i & {ResolvePorts{ready_i}};
  assign commit_fire = commit_valid_i & {CommitWidth{ready_i}};

  // Register the valid bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      redir_valid_o   <= 1'b0;
      resolve_valid_o <= '0;
      commit_valid_o  <= '0;
    end else begin
      redir_valid_o   <= redir_fire;
      resolve_valid_o <= resolve_fire;
      commit_valid_o  <= commit_fire;
    end
  end

  // Load a payload only with its transfer
  always_ff @(posedge clk_i) begin
    if (redir_fire) begin
      redir_o <= redir_i;
    end
    for (int l = 0; l < ResolvePorts; l++) begin
      if (resolve_fire[l]) begin
        resolve_o[l] <= resolve_i[l];
      end
    end
    for (int l = 0; l < CommitWidth; l++) begin
      if (commit_fire[l]) begin
        commit_o[l] <= commit_i[l];
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  RedirectForwarded_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      redir_valid_i && redir_ready_o |=> redir_valid_o && redir_o == $past(
      redir_i
  ));
  ResolveForwarded_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      resolve_ready_o |=> resolve_valid_o == $past(
      resolve_valid_i
  ));
  CommitForwarded_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      commit_ready_o |=> commit_valid_o == $past(
      commit_valid_i
  ));
  CommitLanesContiguous_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (commit_valid_o & (commit_valid_o + 1'b1)) == '0);
  ReadyHeldWhileForwarding_A :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      redir_valid_o || resolve_valid_o != '0 || commit_valid_o != '0 |-> ready_i);
`endif

endmodule
