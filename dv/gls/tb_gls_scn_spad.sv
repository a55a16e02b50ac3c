// ============================================================================
// tb_gls_scn_spad.sv
// Reset X check of the scratchpad netlist
// ============================================================================

`timescale 1ns / 1ps

module tb_gls_scn_spad;

  logic       clk;
  logic       rst_n;
  logic [5:0] spad_stg_req_ready;
  logic [5:0] spad_stg_rdata_valid;
  logic [3:0] spad_wb_req_ready;
  logic [3:0] spad_vec_req_ready;
  logic [3:0] spad_vec_rdata_valid;
  logic [1:0] spad_dma_rd_req_ready;
  logic [1:0] spad_dma_rd_rdata_valid;
  logic [1:0] spad_dma_wr_req_ready;
  logic       spad_fault_valid;
  logic [7:0] spad_fault_busy;
  logic       spad_fault_scrub_done;

  `include "tb_gls_reset.svh"

  scn_spad u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .spad_stg_req_ready     (spad_stg_req_ready),
      .spad_stg_rdata_valid   (spad_stg_rdata_valid),
      .spad_wb_req_ready      (spad_wb_req_ready),
      .spad_vec_req_ready     (spad_vec_req_ready),
      .spad_vec_rdata_valid   (spad_vec_rdata_valid),
      .spad_dma_rd_req_ready  (spad_dma_rd_req_ready),
      .spad_dma_rd_rdata_valid(spad_dma_rd_rdata_valid),
      .spad_dma_wr_req_ready  (spad_dma_wr_req_ready),
      .spad_fault_valid       (spad_fault_valid),
      .spad_fault_busy        (spad_fault_busy),
      .spad_fault_scrub_done  (spad_fault_scrub_done)
  );

  function automatic int unsigned unknown_outputs();
    int unsigned unknown = 0;
    `GLS_KNOWN(spad_stg_req_ready)
    `GLS_KNOWN(spad_stg_rdata_valid)
    `GLS_KNOWN(spad_wb_req_ready)
    `GLS_KNOWN(spad_vec_req_ready)
    `GLS_KNOWN(spad_vec_rdata_valid)
    `GLS_KNOWN(spad_dma_rd_req_ready)
    `GLS_KNOWN(spad_dma_rd_rdata_valid)
    `GLS_KNOWN(spad_dma_wr_req_ready)
    `GLS_KNOWN(spad_fault_valid)
    `GLS_KNOWN(spad_fault_busy)
    `GLS_KNOWN(spad_fault_scrub_done)
    return unknown;
  endfunction

endmodule
