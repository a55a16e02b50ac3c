// ============================================================================
// scn_rst_sync_chk.sv
// Assertions for scn_rst_sync
// ============================================================================

module scn_rst_sync_chk #(
    parameter int unsigned STAGES = 2
) (
    input logic clk,
    input logic rst_n,
    input logic rst_sync_n
);

  // These run through reset on purpose, so they have no disable clause
  a_assert_passes :
  assert property (@(posedge clk) !rst_n |-> !rst_sync_n)
  else $error("%m: output released while the input is asserted");

  a_release_delayed :
  assert property (@(posedge clk) $rose(rst_sync_n) |-> $past(rst_n, STAGES))
  else $error("%m: output released early");

endmodule
