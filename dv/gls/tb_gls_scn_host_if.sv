// ============================================================================
// tb_gls_scn_host_if.sv
// Reset X check of the host interface netlist
// ============================================================================

`timescale 1ns / 1ps

module tb_gls_scn_host_if;

  logic          clk;
  logic          rst_n;
  logic          s_axil_awready;
  logic          s_axil_wready;
  logic          s_axil_bvalid;
  logic          s_axil_arready;
  logic          s_axil_rvalid;
  logic [   7:0] irq;
  logic          host_cmd_doorbell_valid;
  logic [   7:0] host_cmd_ring_reset;
  logic [   7:0] host_fault_reset_req;
  logic          host_fault_rd_valid;
  logic [  58:0] host_all_glb_cfg;
  logic [4207:0] host_all_ctx_cfg;

  `include "tb_gls_reset.svh"

  scn_host_if u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_axil_awready         (s_axil_awready),
      .s_axil_wready          (s_axil_wready),
      .s_axil_bvalid          (s_axil_bvalid),
      .s_axil_arready         (s_axil_arready),
      .s_axil_rvalid          (s_axil_rvalid),
      .irq                    (irq),
      .host_cmd_doorbell_valid(host_cmd_doorbell_valid),
      .host_cmd_ring_reset    (host_cmd_ring_reset),
      .host_fault_reset_req   (host_fault_reset_req),
      .host_fault_rd_valid    (host_fault_rd_valid),
      .host_all_glb_cfg       (host_all_glb_cfg),
      .host_all_ctx_cfg       (host_all_ctx_cfg)
  );

  function automatic int unsigned unknown_outputs();
    int unsigned unknown = 0;
    `GLS_KNOWN(s_axil_awready)
    `GLS_KNOWN(s_axil_wready)
    `GLS_KNOWN(s_axil_bvalid)
    `GLS_KNOWN(s_axil_arready)
    `GLS_KNOWN(s_axil_rvalid)
    `GLS_KNOWN(irq)
    `GLS_KNOWN(host_cmd_doorbell_valid)
    `GLS_KNOWN(host_cmd_ring_reset)
    `GLS_KNOWN(host_fault_reset_req)
    `GLS_KNOWN(host_fault_rd_valid)
    `GLS_KNOWN(host_all_glb_cfg)
    `GLS_KNOWN(host_all_ctx_cfg)
    return unknown;
  endfunction

endmodule
