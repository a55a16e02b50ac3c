// ============================================================================
// tb_gls_scn_dma.sv
// Reset X check of the DMA engine netlist
// ============================================================================

`timescale 1ns / 1ps

module tb_gls_scn_dma;

  logic       clk;
  logic       rst_n;
  logic       m_axi_awvalid;
  logic       m_axi_wvalid;
  logic       m_axi_bready;
  logic       m_axi_arvalid;
  logic       m_axi_rready;
  logic       cmd_dma_fetch_ready;
  logic       dma_cmd_fetch_valid;
  logic       cmd_dma_job_ready;
  logic [1:0] dma_cmd_slot_free;
  logic       dma_cmd_done_valid;
  logic       dma_fault_valid;
  logic [1:0] dma_fault_busy;
  logic [1:0] dma_sched_wait;
  logic       dma_fault_read_bytes_valid;
  logic       dma_fault_write_bytes_valid;
  logic [3:0] dma_spad_rd_req_valid;
  logic [3:0] dma_spad_wr_req_valid;

  `include "tb_gls_reset.svh"

  scn_dma u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .m_axi_awvalid              (m_axi_awvalid),
      .m_axi_wvalid               (m_axi_wvalid),
      .m_axi_bready               (m_axi_bready),
      .m_axi_arvalid              (m_axi_arvalid),
      .m_axi_rready               (m_axi_rready),
      .cmd_dma_fetch_ready        (cmd_dma_fetch_ready),
      .dma_cmd_fetch_valid        (dma_cmd_fetch_valid),
      .cmd_dma_job_ready          (cmd_dma_job_ready),
      .dma_cmd_slot_free          (dma_cmd_slot_free),
      .dma_cmd_done_valid         (dma_cmd_done_valid),
      .dma_fault_valid            (dma_fault_valid),
      .dma_fault_busy             (dma_fault_busy),
      .dma_sched_wait             (dma_sched_wait),
      .dma_fault_read_bytes_valid (dma_fault_read_bytes_valid),
      .dma_fault_write_bytes_valid(dma_fault_write_bytes_valid),
      .dma_spad_rd_req_valid      (dma_spad_rd_req_valid),
      .dma_spad_wr_req_valid      (dma_spad_wr_req_valid)
  );

  function automatic int unsigned unknown_outputs();
    int unsigned unknown = 0;
    `GLS_KNOWN(m_axi_awvalid)
    `GLS_KNOWN(m_axi_wvalid)
    `GLS_KNOWN(m_axi_bready)
    `GLS_KNOWN(m_axi_arvalid)
    `GLS_KNOWN(m_axi_rready)
    `GLS_KNOWN(cmd_dma_fetch_ready)
    `GLS_KNOWN(dma_cmd_fetch_valid)
    `GLS_KNOWN(cmd_dma_job_ready)
    `GLS_KNOWN(dma_cmd_slot_free)
    `GLS_KNOWN(dma_cmd_done_valid)
    `GLS_KNOWN(dma_fault_valid)
    `GLS_KNOWN(dma_fault_busy)
    `GLS_KNOWN(dma_sched_wait)
    `GLS_KNOWN(dma_fault_read_bytes_valid)
    `GLS_KNOWN(dma_fault_write_bytes_valid)
    `GLS_KNOWN(dma_spad_rd_req_valid)
    `GLS_KNOWN(dma_spad_wr_req_valid)
    return unknown;
  endfunction

endmodule
