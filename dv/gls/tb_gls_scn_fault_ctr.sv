// ============================================================================
// tb_gls_scn_fault_ctr.sv
// Reset X check of the fault unit netlist
// ============================================================================

`timescale 1ns / 1ps

module tb_gls_scn_fault_ctr;

  logic        clk;
  logic        rst_n;
  logic        fault_spad_scrub_valid;
  logic [ 7:0] fault_all_stop;
  logic [31:0] fault_all_epoch;
  logic [ 7:0] fault_all_clear;
  logic [23:0] fault_host_state;
  logic [ 7:0] fault_host_busy;
  logic [ 7:0] fault_host_irq;
  logic        fault_host_rd_valid;

  `include "tb_gls_reset.svh"

  scn_fault_ctr u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .fault_spad_scrub_valid(fault_spad_scrub_valid),
      .fault_all_stop        (fault_all_stop),
      .fault_all_epoch       (fault_all_epoch),
      .fault_all_clear       (fault_all_clear),
      .fault_host_state      (fault_host_state),
      .fault_host_busy       (fault_host_busy),
      .fault_host_irq        (fault_host_irq),
      .fault_host_rd_valid   (fault_host_rd_valid)
  );

  function automatic int unsigned unknown_outputs();
    int unsigned unknown = 0;
    `GLS_KNOWN(fault_spad_scrub_valid)
    `GLS_KNOWN(fault_all_stop)
    `GLS_KNOWN(fault_all_epoch)
    `GLS_KNOWN(fault_all_clear)
    `GLS_KNOWN(fault_host_state)
    `GLS_KNOWN(fault_host_busy)
    `GLS_KNOWN(fault_host_irq)
    `GLS_KNOWN(fault_host_rd_valid)
    return unknown;
  endfunction

endmodule
