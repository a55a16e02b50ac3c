// ============================================================================
// tb_gls_reset.svh
// Reset sequence and X check of a unit netlist
// ============================================================================

// The including testbench declares clk, rst_n and the function
// unknown_outputs(), which counts the control outputs that hold X or Z.
// Every other input of the netlist is left open and pulled to 0.

`define GLS_KNOWN(signal) \
  if ($isunknown(signal)) begin \
    $display("unknown %s = %b", `"signal`", signal); \
    unknown++; \
  end

localparam int unsigned ResetCycles = 8;
localparam int unsigned CheckCycles = 16;

// ----------------------------------------------------------------------------
// Clock
// ----------------------------------------------------------------------------
initial begin
  clk = 1'b0;
  forever #1.25 clk = ~clk;
end

// ----------------------------------------------------------------------------
// Reset and check
// ----------------------------------------------------------------------------
// The flops start at X. rst_n is asserted at time 0 and released after a
// falling edge, as the synchronizer in the top would release it. The outputs
// are checked in the last cycle of reset and in every cycle after it.
initial begin : reset_check
  int unsigned failed_cycles;
  failed_cycles = 0;
  rst_n = 1'b0;
  repeat (ResetCycles) @(negedge clk);
  if (unknown_outputs() != 0) begin
    $display("cycle -1: control outputs unknown in reset");
    failed_cycles++;
  end
  rst_n = 1'b1;
  for (int cycle = 0; cycle < CheckCycles; cycle++) begin
    @(negedge clk);
    if (unknown_outputs() != 0) begin
      $display("cycle %0d: control outputs unknown after reset", cycle);
      failed_cycles++;
    end
  end
  if (failed_cycles != 0) begin
    $fatal(1, "FAIL %m: unknown control outputs in %0d of %0d cycles", failed_cycles,
           CheckCycles + 1);
  end
  $display("PASS %m: every control output known in reset and %0d cycles after", CheckCycles);
  $finish;
end
