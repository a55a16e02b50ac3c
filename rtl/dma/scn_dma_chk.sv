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
    input logic                            clk,
    input logic                            rst_n,
    input scn_ctx_cfg_t   [   NUM_CTX-1:0] host_all_ctx_cfg,
    input logic           [   NUM_CTX-1:0] fault_all_clear,
    input logic                            m_axi_arvalid,
    input logic                            m_axi_arready,
    input logic           [    MemIdW-1:0] m_axi_arid,
    input logic           [  MemAddrW-1:0] m_axi_araddr,
    input logic           [   MemLenW-1:0] m_axi_arlen,
    input logic           [  MemUserW-1:0] m_axi_aruser,
    input logic                            m_axi_rvalid,
    input logic                            m_axi_rready,
    input logic           [    MemIdW-1:0] m_axi_rid,
    input logic                            m_axi_rlast,
    input logic                            m_axi_awvalid,
    input logic                            m_axi_awready,
    input logic           [    MemIdW-1:0] m_axi_awid,
    input logic           [  MemAddrW-1:0] m_axi_awaddr,
    input logic           [   MemLenW-1:0] m_axi_awlen,
    input logic           [  MemUserW-1:0] m_axi_awuser,
    input logic                            m_axi_wvalid,
    input logic                            m_axi_wready,
    input logic                            m_axi_wlast,
    input logic           [  MemStrbW-1:0] m_axi_wstrb,
    input logic                            m_axi_bvalid,
    input logic                            m_axi_bready,
    input logic           [    MemIdW-1:0] m_axi_bid,
    input logic                            cmd_dma_job_valid,
    input logic                            cmd_dma_job_ready,
    input logic                            cmd_dma_fetch_valid,
    input logic                            cmd_dma_fetch_ready,
    input logic                            dma_fault_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input scn_fault_t                      dma_fault,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [DmaRdLanes-1:0] dma_spad_rd_req_valid,
    input scn_spad_req_t  [DmaRdLanes-1:0] dma_spad_rd_req,
    input logic           [DmaRdLanes-1:0] spad_dma_rd_req_ready,
    input logic           [DmaWrLanes-1:0] dma_spad_wr_req_valid,
    input scn_spad_req_t  [DmaWrLanes-1:0] dma_spad_wr_req,
    input logic           [DmaWrLanes-1:0] spad_dma_wr_req_ready,
    input logic                            rd_alloc,
    input logic                            rd_alloc_low,
    /* verilator lint_off UNUSEDSIGNAL */
    input scn_dma_rtag_t                   rd_alloc_entry,
    input logic                            wr_alloc_low,
    input scn_dma_store_t                  wr_issue,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [  ReadTagW-1:0] rd_alloc_tag,
    input logic           [   RD_TAGS-1:0] rd_tag_valid,
    input logic                            wr_alloc,
    input logic           [ WriteTagW-1:0] wr_alloc_tag,
    input logic           [   WR_TAGS-1:0] wr_tag_valid,
    input logic           [           5:0] rd_used_q,
    input logic           [           5:0] rd_low_used_q,
    input logic           [           4:0] wr_used_q,
    input logic           [           4:0] wr_low_used_q,
    input logic           [           2:0] wr_low_held,
    input logic                            any_high_q,
    input logic           [           5:0] lp_read_tags_q,
    input logic           [           4:0] lp_write_tags_q,
    input logic           [   NUM_CTX-1:0] fault_all_stop,
    input logic           [   NUM_CTX-1:0] burst_issue,
    input logic           [   NUM_CTX-1:0] fetch_issue,
    input logic                            berr_take_rd,
    input logic                            berr_take_wr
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

  // A low-class store enters a write buffer only below the cap, not
  // counting the buffered stores that wait for tokens
  a_wr_low_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      any_high_q && wr_alloc && wr_alloc_low |->
      ((wr_low_used_q - 5'(wr_low_held)) < lp_write_tags_q));

  // Each context holds at most one read tag for a seam whose next burst has
  // not issued, so the tags open to the low class must outnumber the low
  // contexts
  if (NUM_CTX + 1 >= RD_TAGS) begin : g_seam_tags
    $error("%0d read tags leave no room for the seams of %0d contexts", RD_TAGS, NUM_CTX);
  end

  a_one_issue :
  assert property (@(posedge clk) disable iff (!rst_n) $countones({burst_issue, fetch_issue}) <= 1);

  // --------------------------------------------------------------------------
  // Low-class reads at the port
  // --------------------------------------------------------------------------
  // A read is open on the port from its AR handshake to its last R beat. The
  // count of open low-class reads never passes the count that the cap is
  // applied to, which follows each read from its allocation to its last beat.
  logic [RD_TAGS-1:0] rtag_low_q;
  logic [        5:0] port_low_open_q;
  logic               port_low_open;
  logic               port_low_close;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtag_low_q <= '0;
    end else if (rd_alloc) begin
      rtag_low_q[rd_alloc_tag] <= rd_alloc_low;
    end
  end

  assign port_low_open  = m_axi_arvalid & m_axi_arready & rtag_low_q[m_axi_arid];
  assign port_low_close = m_axi_rvalid & m_axi_rready & m_axi_rlast & rtag_low_q[m_axi_rid];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_low_open_q <= '0;
    end else begin
      port_low_open_q <= port_low_open_q + 6'(port_low_open) - 6'(port_low_close);
    end
  end

  a_rd_low_port :
  assert property (@(posedge clk) disable iff (!rst_n) port_low_open_q <= rd_low_used_q);

  c_rd_low_port_cap :
  cover property (@(posedge clk) disable iff (!rst_n)
      any_high_q && (port_low_open_q == lp_read_tags_q) && (lp_read_tags_q != '0));

  // --------------------------------------------------------------------------
  // Low-class writes at the port
  // --------------------------------------------------------------------------
  // A write is open from the first cycle of its AW to its B handshake. In the
  // first AW cycle of a low-class write, the low-class writes already open
  // are below the cap of the cycle before, in which the address was chosen,
  // if a high context was enabled then. A cap lowered while writes are open
  // therefore holds back new writes until enough have closed.
  logic [WR_TAGS-1:0] wtag_low_q;
  logic [        4:0] port_wlow_open_q;
  logic               aw_wait_q;
  logic               aw_low_first;
  logic               b_low_close;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wtag_low_q <= '0;
      aw_wait_q  <= 1'b0;
    end else begin
      if (wr_alloc) begin
        wtag_low_q[wr_alloc_tag] <= wr_alloc_low;
      end
      aw_wait_q <= m_axi_awvalid & ~m_axi_awready;
    end
  end

  assign aw_low_first = m_axi_awvalid & ~aw_wait_q & wtag_low_q[WriteTagW'(m_axi_awid)];
  assign b_low_close  = m_axi_bvalid & m_axi_bready & wtag_low_q[WriteTagW'(m_axi_bid)];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_wlow_open_q <= '0;
    end else begin
      port_wlow_open_q <= port_wlow_open_q + 5'(aw_low_first) - 5'(b_low_close);
    end
  end

  a_wr_low_port_cap :
  assert property (@(posedge clk) disable iff (!rst_n) aw_low_first && $past(
      any_high_q
  ) |-> port_wlow_open_q < $past(
      lp_write_tags_q
  ))
  else $error("%m: low-class write address beside %0d open writes", port_wlow_open_q);

  a_wr_low_port :
  assert property (@(posedge clk) disable iff (!rst_n) port_wlow_open_q <= wr_low_used_q);

  c_wr_low_port_cap :
  cover property (@(posedge clk) disable iff (!rst_n)
      any_high_q && (port_wlow_open_q == lp_write_tags_q) && (lp_write_tags_q != '0));

  // --------------------------------------------------------------------------
  // Token buckets at the port
  // --------------------------------------------------------------------------
  // A model of each bucket, charged in the first cycle of every AR and AW of
  // its context. A read is charged under the rate of its issue cycle and a
  // write under the rate of its AW cycle, as the engine does.
  localparam int unsigned FracW = 8;

  logic        [NUM_CTX-1:0]             model_unlimited_q;
  logic        [NUM_CTX-1:0]             model_unlimited_prev_q;
  logic signed [NUM_CTX-1:0][TokenW-1:0] model_bucket_q;
  logic        [RD_TAGS-1:0][  CtxW-1:0] rtag_ctx_q;
  logic        [WR_TAGS-1:0][  CtxW-1:0] wtag_ctx_q;
  logic                                  ar_held_q;
  logic                                  aw_held_q;
  logic                                  ar_first;
  logic                                  aw_first;
  logic        [   CtxW-1:0]             ar_ctx;
  logic        [   CtxW-1:0]             aw_ctx;
  logic                                  ar_limited;
  logic                                  aw_limited;
  logic                                  ar_bucket_negative;
  logic                                  aw_bucket_negative;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held_q <= 1'b0;
      aw_held_q <= 1'b0;
    end else begin
      ar_held_q <= m_axi_arvalid & ~m_axi_arready;
      aw_held_q <= m_axi_awvalid & ~m_axi_awready;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_alloc) begin
      rtag_ctx_q[rd_alloc_tag] <= rd_alloc_entry.ctx;
    end
    if (wr_alloc) begin
      wtag_ctx_q[wr_alloc_tag] <= wr_issue.ctx;
    end
  end

  assign ar_first           = m_axi_arvalid & ~ar_held_q;
  assign aw_first           = m_axi_awvalid & ~aw_held_q;
  assign ar_ctx             = rtag_ctx_q[m_axi_arid];
  assign aw_ctx             = wtag_ctx_q[m_axi_awid];
  assign ar_limited         = ~model_unlimited_prev_q[ar_ctx];
  assign aw_limited         = ~model_unlimited_prev_q[aw_ctx];
  assign ar_bucket_negative = model_bucket_q[ar_ctx][TokenW-1];
  assign aw_bucket_negative = model_bucket_q[aw_ctx][TokenW-1];

  // The rate and depth reach the bucket one cycle late, as in the engine
  logic [NUM_CTX-1:0][TokenW-1:0] model_rate_q;
  logic [NUM_CTX-1:0][TokenW-1:0] model_depth_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_unlimited_q      <= '1;
      model_unlimited_prev_q <= '1;
      model_bucket_q         <= '0;
      model_rate_q           <= '0;
      model_depth_q          <= '0;
    end else begin
      for (int c = 0; c < int'(NUM_CTX); c++) begin
        logic signed [TokenW-1:0] depth_fixed;
        logic signed [TokenW-1:0] cost;
        logic signed [TokenW-1:0] filled;
        depth_fixed = TokenW'({host_all_ctx_cfg[c].tb_depth, FracW'(0)});
        filled = $signed(model_bucket_q[c]) + $signed(model_rate_q[c]);
        cost = '0;
        if (ar_first && (ar_ctx == CtxW'(c)) && ~model_unlimited_prev_q[c]) begin
          cost = cost + TokenW'({m_axi_arlen[BeatCountW-1:0] + BeatCountW'(1), BeatOffW'(0), FracW'(0)});
        end
        if (aw_first && (aw_ctx == CtxW'(c)) && ~model_unlimited_q[c]) begin
          cost = cost + TokenW'({m_axi_awlen[BeatCountW-1:0] + BeatCountW'(1), BeatOffW'(0), FracW'(0)});
        end
        model_unlimited_q[c] <= (host_all_ctx_cfg[c].tb_rate == '0);
        model_unlimited_prev_q[c] <= model_unlimited_q[c];
        model_rate_q[c] <= TokenW'(host_all_ctx_cfg[c].tb_rate);
        model_depth_q[c] <= depth_fixed;
        if (fault_all_clear[c] | model_unlimited_q[c]) begin
          model_bucket_q[c] <= depth_fixed;
        end else if (filled > $signed(model_depth_q[c])) begin
          model_bucket_q[c] <= model_depth_q[c] - cost;
        end else begin
          model_bucket_q[c] <= filled - cost;
        end
      end
    end
  end

  // No address of a limited context while its bucket is negative
  a_ar_bucket :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_first && ar_limited |-> !ar_bucket_negative);

  a_aw_bucket :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_first && aw_limited |-> !aw_bucket_negative);

  c_aw_bucket_low :
  cover property (@(posedge clk) disable iff (!rst_n) aw_first && aw_limited && ($signed(
      model_bucket_q[aw_ctx]
  ) < TokenW'(256 * 1024)));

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
