// ============================================================================
// tb_gls_scn_quantizer.sv
// Reset X check of the quantizer netlist
// ============================================================================

`timescale 1ns / 1ps

module tb_gls_scn_quantizer;

  logic       clk;
  logic       rst_n;
  logic       vec_quant_row_ready;
  logic       arr_quant_save_ready;
  logic [7:0] wb_spad_req_valid;
  logic       quant_cmd_blk_done_valid;
  logic       quant_stg_save_ack_valid;
  logic [7:0] quant_fault_busy;

  `include "tb_gls_reset.svh"

  scn_quantizer u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .vec_quant_row_ready     (vec_quant_row_ready),
      .arr_quant_save_ready    (arr_quant_save_ready),
      .wb_spad_req_valid       (wb_spad_req_valid),
      .quant_cmd_blk_done_valid(quant_cmd_blk_done_valid),
      .quant_stg_save_ack_valid(quant_stg_save_ack_valid),
      .quant_fault_busy        (quant_fault_busy)
  );

  function automatic int unsigned unknown_outputs();
    int unsigned unknown = 0;
    `GLS_KNOWN(vec_quant_row_ready)
    `GLS_KNOWN(arr_quant_save_ready)
    `GLS_KNOWN(wb_spad_req_valid)
    `GLS_KNOWN(quant_cmd_blk_done_valid)
    `GLS_KNOWN(quant_stg_save_ack_valid)
    `GLS_KNOWN(quant_fault_busy)
    return unknown;
  endfunction

endmodule
