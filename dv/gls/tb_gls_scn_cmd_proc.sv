// ============================================================================
// tb_gls_scn_cmd_proc.sv
// Reset X check of the command processor netlist
// ============================================================================

`timescale 1ns / 1ps

module tb_gls_scn_cmd_proc;

  logic        clk;
  logic        rst_n;
  logic [25:0] cmd_host_tail;
  logic [25:0] cmd_host_head;
  logic [25:0] cmd_host_retire;
  logic [ 1:0] cmd_host_done_irq;
  logic        cmd_dma_fetch_valid;
  logic        cmd_dma_job_valid;
  logic [ 1:0] cmd_sched_tile_ready;
  logic [ 1:0] cmd_sched_wd_count;
  logic [ 1:0] cmd_sched_progress;
  logic [ 1:0] cmd_sched_work;
  logic        cmd_sched_tile_valid;
  logic        cmd_stg_tile_valid;
  logic        cmd_vec_job_valid;
  logic        cmd_fault_valid;
  logic [ 1:0] cmd_fault_busy;

  `include "tb_gls_reset.svh"

  scn_cmd_proc u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cmd_host_tail       (cmd_host_tail),
      .cmd_host_head       (cmd_host_head),
      .cmd_host_retire     (cmd_host_retire),
      .cmd_host_done_irq   (cmd_host_done_irq),
      .cmd_dma_fetch_valid (cmd_dma_fetch_valid),
      .cmd_dma_job_valid   (cmd_dma_job_valid),
      .cmd_sched_tile_ready(cmd_sched_tile_ready),
      .cmd_sched_wd_count  (cmd_sched_wd_count),
      .cmd_sched_progress  (cmd_sched_progress),
      .cmd_sched_work      (cmd_sched_work),
      .cmd_sched_tile_valid(cmd_sched_tile_valid),
      .cmd_stg_tile_valid  (cmd_stg_tile_valid),
      .cmd_vec_job_valid   (cmd_vec_job_valid),
      .cmd_fault_valid     (cmd_fault_valid),
      .cmd_fault_busy      (cmd_fault_busy)
  );

  function automatic int unsigned unknown_outputs();
    int unsigned unknown = 0;
    `GLS_KNOWN(cmd_host_tail)
    `GLS_KNOWN(cmd_host_head)
    `GLS_KNOWN(cmd_host_retire)
    `GLS_KNOWN(cmd_host_done_irq)
    `GLS_KNOWN(cmd_dma_fetch_valid)
    `GLS_KNOWN(cmd_dma_job_valid)
    `GLS_KNOWN(cmd_sched_tile_ready)
    `GLS_KNOWN(cmd_sched_wd_count)
    `GLS_KNOWN(cmd_sched_progress)
    `GLS_KNOWN(cmd_sched_work)
    `GLS_KNOWN(cmd_sched_tile_valid)
    `GLS_KNOWN(cmd_stg_tile_valid)
    `GLS_KNOWN(cmd_vec_job_valid)
    `GLS_KNOWN(cmd_fault_valid)
    `GLS_KNOWN(cmd_fault_busy)
    return unknown;
  endfunction

endmodule
