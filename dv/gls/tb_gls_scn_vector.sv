// ============================================================================
// tb_gls_scn_vector.sv
// Reset X check of the vector unit netlist
// ============================================================================

`timescale 1ns / 1ps

module tb_gls_scn_vector;

  logic       clk;
  logic       rst_n;
  logic       arr_vec_row_ready;
  logic       cmd_vec_job_ready;
  logic       vec_quant_row_valid;
  logic [7:0] vec_spad_req_valid;
  logic [7:0] vec_fault_busy;

  `include "tb_gls_reset.svh"

  scn_vector u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .arr_vec_row_ready  (arr_vec_row_ready),
      .cmd_vec_job_ready  (cmd_vec_job_ready),
      .vec_quant_row_valid(vec_quant_row_valid),
      .vec_spad_req_valid (vec_spad_req_valid),
      .vec_fault_busy     (vec_fault_busy)
  );

  function automatic int unsigned unknown_outputs();
    int unsigned unknown = 0;
    `GLS_KNOWN(arr_vec_row_ready)
    `GLS_KNOWN(cmd_vec_job_ready)
    `GLS_KNOWN(vec_quant_row_valid)
    `GLS_KNOWN(vec_spad_req_valid)
    `GLS_KNOWN(vec_fault_busy)
    return unknown;
  endfunction

endmodule
