// ============================================================================
// tb_gls_scn_mac_array.sv
// Reset X check of the matrix array netlist
// ============================================================================

`timescale 1ns / 1ps

module tb_gls_scn_mac_array;

  logic       clk;
  logic       rst_n;
  logic       arr_stg_chain_ready;
  logic       arr_stg_restore_ready;
  logic       arr_vec_row_valid;
  logic       arr_quant_save_valid;
  logic [7:0] arr_fault_busy;

  `include "tb_gls_reset.svh"

  scn_mac_array u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .arr_stg_chain_ready  (arr_stg_chain_ready),
      .arr_stg_restore_ready(arr_stg_restore_ready),
      .arr_vec_row_valid    (arr_vec_row_valid),
      .arr_quant_save_valid (arr_quant_save_valid),
      .arr_fault_busy       (arr_fault_busy)
  );

  function automatic int unsigned unknown_outputs();
    int unsigned unknown = 0;
    `GLS_KNOWN(arr_stg_chain_ready)
    `GLS_KNOWN(arr_stg_restore_ready)
    `GLS_KNOWN(arr_vec_row_valid)
    `GLS_KNOWN(arr_quant_save_valid)
    `GLS_KNOWN(arr_fault_busy)
    return unknown;
  endfunction

endmodule
