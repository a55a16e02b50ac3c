// ============================================================================
// scn_rr_arb_chk.sv
// Assertions for scn_rr_arb
// ============================================================================

module scn_rr_arb_chk #(
    parameter int unsigned N = 4,
    localparam int unsigned INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [          N-1:0] req,
    input logic                   grant_accept,
    input logic [          N-1:0] grant,
    input logic [INDEX_WIDTH-1:0] grant_index,
    input logic                   grant_valid
);

  // ----------------------------------------------------------------------------
  // Grant shape
  // ----------------------------------------------------------------------------

  a_req_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({req, grant_accept}))
  else $error("%m: request or accept is unknown");

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("%m: grant is not one-hot");

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0)
  else $error("%m: grant to an idle requester");

  a_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid == (|req) && grant_valid == (|grant))
  else $error("%m: grant_valid disagrees with requests");

  a_grant_index :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> grant[grant_index])
  else $error("%m: grant_index disagrees with grant");

  // ----------------------------------------------------------------------------
  // Rotation
  // ----------------------------------------------------------------------------

  // Grant accepted in the previous cycle, zero when none was
  logic [N-1:0] accepted_grant_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_grant_q <= '0;
    end else begin
      accepted_grant_q <= (grant_valid && grant_accept) ? grant : '0;
    end
  end

  // An accepted requester that keeps requesting is not granted again while
  // another requester is waiting
  a_no_repeat :
  assert property (@(posedge clk) disable iff (!rst_n)
      (req & ~accepted_grant_q) != '0 |-> (grant & accepted_grant_q) == '0)
  else $error("%m: requester granted twice in a row while others wait");

endmodule
