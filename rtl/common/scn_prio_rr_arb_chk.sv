// ============================================================================
// scn_prio_rr_arb_chk.sv
// Assertions for scn_prio_rr_arb
// ============================================================================

module scn_prio_rr_arb_chk #(
    parameter int unsigned N = 4,
    localparam int unsigned INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [          N-1:0] req,
    input logic [          N-1:0] req_high,
    input logic                   grant_accept,
    input logic [          N-1:0] grant,
    input logic [INDEX_WIDTH-1:0] grant_index,
    input logic                   grant_valid
);

  a_class_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({req, req_high, grant_accept}))
  else $error("%m: request, class or accept is unknown");

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant) && (grant & ~req) == '0)
  else $error("%m: grant is not a one-hot pick of the requests");

  a_grant_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid == (|req) && (grant_valid -> grant[grant_index]))
  else $error("%m: grant_valid or grant_index disagrees with grant");

  a_high_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (req & req_high) != '0 |-> (grant & req_high) != '0)
  else $error("%m: low class granted over a high request");

endmodule
