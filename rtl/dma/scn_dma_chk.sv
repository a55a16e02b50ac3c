// ============================================================================
// scn_dma_chk.sv
// DMA engine port and issue assertions
// ============================================================================

module scn_dma_chk
  import scn_pkg::*;
  import scn_dma_pkg::*;
#(
    parameter int unsigned NUM_CTX = NumCtx,
    parameter int unsigned RD_TAGS = NumReadTags,
    parameter int unsigned WR_TAGS = NumWriteTags
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           m_axi_arvalid,
    input logic                           m_axi_arready,
    input logic          [    MemIdW-1:0] m_axi_arid,
    input logic          [  MemAddrW-1:0] m_axi_araddr,
    input logic          [   MemLenW-1:0] m_axi_arlen,
    input logic          [  MemUserW-1:0] m_axi_aruser,
    input logic                           m_axi_awvalid,
    input logic                           m_axi_awready,
    input logic          [    MemIdW-1:0] m_axi_awid,
    input logic          [  MemAddrW-1:0] m_axi_awaddr,
    input logic          [   MemLenW-1:0] m_axi_awlen,
    input logic          [  MemUserW-1:0] m_axi_awuser,
    input logic                           m_axi_wvalid,
    input logic                           m_axi_wready,
    input logic                           m_axi_wlast,
    input logic          [  MemStrbW-1:0] m_axi_wstrb,
    input logic                           cmd_dma_job_valid,
    input logic                           cmd_dma_job_ready,
    input logic                           cmd_dma_fetch_valid,
    input logic                           cmd_dma_fetch_ready,
    input logic                           dma_fault_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input scn_fault_t                     dma_fault,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [DmaRdLanes-1:0] dma_spad_rd_req_valid,
    input scn_spad_req_t [DmaRdLanes-1:0] dma_spad_rd_req,
    input logic          [DmaRdLanes-1:0] spad_dma_rd_req_ready,
    input logic          [DmaWrLanes-1:0] dma_spad_wr_req_valid,
    input scn_spad_req_t [DmaWrLanes-1:0] dma_spad_wr_req,
    input logic          [DmaWrLanes-1:0] spad_dma_wr_req_ready,
    input logic                           rd_alloc,
    input logic                           rd_alloc_low,
    input logic                           wr_alloc_low,
    input logic          [  ReadTagW-1:0] rd_alloc_tag,
    input logic          [   RD_TAGS-1:0] rd_tag_valid,
    input logic                           wr_alloc,
    input logic          [ WriteTagW-1:0] wr_alloc_tag,
    input logic          [   WR_TAGS-1:0] wr_tag_valid,
    input logic          [           5:0] rd_used_q,
    input logic          [           5:0] rd_low_used_q,
    input logic          [           4:0] wr_used_q,
    input logic          [           4:0] wr_low_used_q,
    input logic                           any_high_q,
    input logic          [           5:0] lp_read_tags_q,
    input logic          [           4:0] lp_write_tags_q,
    input logic          [   NUM_CTX-1:0] fault_all_stop,
    input logic          [   NUM_CTX-1:0] burst_issue,
    input logic          [   NUM_CTX-1:0] fetch_issue,
    input logic                           berr_take_rd,
    input logic                           berr_take_wr
);

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------
  scn_hs_chk #(
      .WIDTH(MemIdW + MemAddrW + MemLenW + MemUserW)
  ) u_ar_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_arvalid),
      .ready(m_axi_arready),
      .data ({m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_aruser})
  );

  scn_hs_chk #(
      .WIDTH(MemIdW + MemAddrW + MemLenW + MemUserW)
  ) u_aw_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_awvalid),
      .ready(m_axi_awready),
      .data ({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awuser})
  );

  scn_hs_chk #(
      .WIDTH(MemStrbW + 1)
  ) u_w_chk (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_wvalid),
      .ready(m_axi_wready),
      .data ({m_axi_wstrb, m_axi_wlast})
  );

  for (genvar l = 0; l < DmaRdLanes; l++) begin : g_rd_lane
    scn_hs_chk #(
        .WIDTH($bits(scn_spad_req_t))
    ) u_lane_chk (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(dma_spad_rd_req_valid[l]),
        .ready(spad_dma_rd_req_ready[l]),
        .data (dma_spad_rd_req[l])
    );
  end

  for (genvar l = 0; l < DmaWrLanes; l++) begin : g_wr_lane
    scn_hs_chk #(
        .WIDTH($bits(scn_spad_req_t))
    ) u_lane_chk (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(dma_spad_wr_req_valid[l]),
        .ready(spad_dma_wr_req_ready[l]),
        .data (dma_spad_wr_req[l])
    );
  end

  // --------------------------------------------------------------------------
  // Burst shape
  // --------------------------------------------------------------------------
  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> (m_axi_arlen < MemLenW'(MaxBurstBeat)));

  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> ((13'(m_axi_araddr[11:0]) + 13'({m_axi_arlen[4:0] + 5'd1, 6'd0})) <= 13'd4096));

  a_aw_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> (m_axi_awlen < MemLenW'(MaxBurstBeat)));

  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> ((13'(m_axi_awaddr[11:0]) + 13'({m_axi_awlen[4:0] + 5'd1, 6'd0})) <= 13'd4096));

  // W beats of a burst follow each other without gaps
  a_w_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && m_axi_wready && !m_axi_wlast |=> m_axi_wvalid);

  // --------------------------------------------------------------------------
  // Tags
  // --------------------------------------------------------------------------
  a_rd_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n) rd_alloc |-> !rd_tag_valid[rd_alloc_tag]);

  a_wr_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n) wr_alloc |-> !wr_tag_valid[wr_alloc_tag]);

  a_rd_count :
  assert property (@(posedge clk) disable iff (!rst_n) rd_used_q == 6'($countones(rd_tag_valid)));

  a_wr_count :
  assert property (@(posedge clk) disable iff (!rst_n) wr_used_q == 5'($countones(wr_tag_valid)));

  // A low-class allocation never passes the caps while a high context is enabled
  a_rd_low_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      any_high_q && rd_alloc && rd_alloc_low |->
      (rd_low_used_q < lp_read_tags_q) && (rd_used_q < 6'(RD_TAGS - 2)));

  a_wr_low_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      any_high_q && wr_alloc && wr_alloc_low |->
      (wr_low_used_q < lp_write_tags_q));

  a_one_issue :
  assert property (@(posedge clk) disable iff (!rst_n) $countones({burst_issue, fetch_issue}) <= 1);

  // --------------------------------------------------------------------------
  // Completion and faults
  // --------------------------------------------------------------------------
  a_fault_unit :
  assert property (@(posedge clk) disable iff (!rst_n) dma_fault_valid |-> dma_fault.unit == UNIT_DMA);

  a_berr_one_path :
  assert property (@(posedge clk) disable iff (!rst_n) !(berr_take_rd && berr_take_wr));

  a_no_issue_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((burst_issue | fetch_issue) & fault_all_stop) == '0);

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  a_quiet_in_reset :
  assert property (@(posedge clk)
      !rst_n |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && !cmd_dma_job_ready &&
                 !cmd_dma_fetch_ready && (dma_spad_rd_req_valid == '0) &&
                 (dma_spad_wr_req_valid == '0));

  c_low_cap_reached :
  cover property (@(posedge clk) disable iff (!rst_n)
      any_high_q && (rd_low_used_q == lp_read_tags_q));

  c_job_valid :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_dma_job_valid && cmd_dma_job_ready);

  c_fetch_valid :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_dma_fetch_valid && cmd_dma_fetch_ready);

endmodule

bind scn_dma scn_dma_chk #(
    .NUM_CTX(NUM_CTX),
    .RD_TAGS(RD_TAGS),
    .WR_TAGS(WR_TAGS)
) u_scn_dma_chk (.*);
