// ============================================================================
// tb_gls_scn_operand_stager.sv
// Reset X check of the operand stager netlist
// ============================================================================

`timescale 1ns / 1ps

module tb_gls_scn_operand_stager;

  logic        clk;
  logic        rst_n;
  logic        cmd_stg_tile_ready;
  logic        stg_all_commit_valid;
  logic        stg_all_cancel_valid;
  logic        stg_sched_slot_free;
  logic        stg_sched_pending_valid;
  logic        stg_sched_owner_valid;
  logic [11:0] stg_spad_req_valid;
  logic        stg_arr_blk_valid;
  logic        stg_arr_restore_valid;
  logic [ 7:0] stg_fault_busy;

  `include "tb_gls_reset.svh"

  scn_operand_stager u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cmd_stg_tile_ready     (cmd_stg_tile_ready),
      .stg_all_commit_valid   (stg_all_commit_valid),
      .stg_all_cancel_valid   (stg_all_cancel_valid),
      .stg_sched_slot_free    (stg_sched_slot_free),
      .stg_sched_pending_valid(stg_sched_pending_valid),
      .stg_sched_owner_valid  (stg_sched_owner_valid),
      .stg_spad_req_valid     (stg_spad_req_valid),
      .stg_arr_blk_valid      (stg_arr_blk_valid),
      .stg_arr_restore_valid  (stg_arr_restore_valid),
      .stg_fault_busy         (stg_fault_busy)
  );

  function automatic int unsigned unknown_outputs();
    int unsigned unknown = 0;
    `GLS_KNOWN(cmd_stg_tile_ready)
    `GLS_KNOWN(stg_all_commit_valid)
    `GLS_KNOWN(stg_all_cancel_valid)
    `GLS_KNOWN(stg_sched_slot_free)
    `GLS_KNOWN(stg_sched_pending_valid)
    `GLS_KNOWN(stg_sched_owner_valid)
    `GLS_KNOWN(stg_spad_req_valid)
    `GLS_KNOWN(stg_arr_blk_valid)
    `GLS_KNOWN(stg_arr_restore_valid)
    `GLS_KNOWN(stg_fault_busy)
    return unknown;
  endfunction

endmodule
