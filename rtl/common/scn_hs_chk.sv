// ============================================================================
// scn_hs_chk.sv
// Valid/ready handshake checker
// ============================================================================

module scn_hs_chk #(
    parameter int unsigned WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] data
);

  // Set by reset and cleared by the first clock edge after it. A reset pulse
  // that falls between two edges leaves no trace in $past, so it is caught here.
  logic reset_recent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_recent_q <= 1'b1;
    end else begin
      reset_recent_q <= 1'b0;
    end
  end

  // ----------------------------------------------------------------------------
  // Known control
  // ----------------------------------------------------------------------------

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid))
  else $error("%m: valid is unknown");

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> !$isunknown(ready))
  else $error("%m: ready is unknown while valid");

  // ----------------------------------------------------------------------------
  // Hold until accepted
  // ----------------------------------------------------------------------------

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid || reset_recent_q)
  else $error("%m: valid dropped before ready");

  a_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(
      data
  ) || reset_recent_q)
  else $error("%m: data changed while valid was held");

  // ----------------------------------------------------------------------------
  // Cover
  // ----------------------------------------------------------------------------

  c_transfer :
  cover property (@(posedge clk) disable iff (!rst_n) valid && ready);

  c_stall :
  cover property (@(posedge clk) disable iff (!rst_n) valid && !ready);

endmodule
