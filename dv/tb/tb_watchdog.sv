// ============================================================================
// tb_watchdog.sv
// Cycle limit that fails a hung test
// ============================================================================

module tb_watchdog
  import tb_top_pkg::*;
(
    input logic            clk,
    input longint unsigned cycle
);

  longint unsigned limit = 2_000_000;
  string           activity = "start";

  always @(posedge clk) begin
    if (cycle >= limit) begin
      fail($sformatf("watchdog expired after %0d cycles during %s", cycle, activity));
    end
  end

endmodule
