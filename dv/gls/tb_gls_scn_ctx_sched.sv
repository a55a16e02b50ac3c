// ============================================================================
// tb_gls_scn_ctx_sched.sv
// Reset X check of the scheduler netlist
// ============================================================================

`timescale 1ns / 1ps

module tb_gls_scn_ctx_sched;

  logic       clk;
  logic       rst_n;
  logic       sched_cmd_grant_valid;
  logic       sched_stg_cancel;
  logic       sched_fault_valid;
  logic [7:0] sched_fault_busy_inc;
  logic [7:0] sched_fault_stall_inc;

  `include "tb_gls_reset.svh"

  scn_ctx_sched u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .sched_cmd_grant_valid(sched_cmd_grant_valid),
      .sched_stg_cancel     (sched_stg_cancel),
      .sched_fault_valid    (sched_fault_valid),
      .sched_fault_busy_inc (sched_fault_busy_inc),
      .sched_fault_stall_inc(sched_fault_stall_inc)
  );

  function automatic int unsigned unknown_outputs();
    int unsigned unknown = 0;
    `GLS_KNOWN(sched_cmd_grant_valid)
    `GLS_KNOWN(sched_stg_cancel)
    `GLS_KNOWN(sched_fault_valid)
    `GLS_KNOWN(sched_fault_busy_inc)
    `GLS_KNOWN(sched_fault_stall_inc)
    return unknown;
  endfunction

endmodule
