// ============================================================================
// scn_dma_wr_formal_chk.sv
// Write responses closing their own burst once
// ============================================================================

module scn_dma_wr_formal_chk
  import scn_pkg::*;
  import scn_dma_pkg::*;
#(
    parameter int unsigned NUM_CTX = NumCtx,
    parameter int unsigned WR_TAGS = NumWriteTags,
    parameter int unsigned B_BOUND = 3
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  issue_valid,
    input scn_dma_store_t                        issue,
    input logic           [     NUM_CTX-1:0]     stop,
    input logic                                  m_axi_awvalid,
    input logic                                  m_axi_awready,
    input logic           [      MemIdW-1:0]     m_axi_awid,
    input logic           [   StreamIdW-1:0]     m_axi_awuser,
    input logic                                  m_axi_bvalid,
    input logic                                  m_axi_bready,
    input logic           [      MemIdW-1:0]     m_axi_bid,
    input logic           [             1:0]     m_axi_bresp,
    input logic                                  fault_valid,
    input scn_fault_t                            fault,
    input logic                                  fault_ready,
    input logic                                  error_valid,
    input logic           [     DmaJobW-1:0]     error_job,
    input logic           [     WR_TAGS-1:0]     tag_valid,
    input logic                                  free_valid,
    input scn_dma_free_t                         free
);

  localparam int unsigned AgeW = 8;

  // ----------------------------------------------------------------------------
  // Burst records
  // ----------------------------------------------------------------------------

  logic [     WR_TAGS-1:0]                open_q;
  logic [     WR_TAGS-1:0]                aw_done_q;
  logic [     WR_TAGS-1:0]                b_done_q;
  logic [     WR_TAGS-1:0]                b_error_q;
  logic [     WR_TAGS-1:0][     CtxW-1:0] ctx_q;
  logic [     WR_TAGS-1:0][  DmaJobW-1:0] job_q;
  logic [     WR_TAGS-1:0]                low_class_q;
  logic [     WR_TAGS-1:0][StreamIdW-1:0] stream_q;
  logic [     WR_TAGS-1:0][     AgeW-1:0] b_age_q;
  logic [     WR_TAGS-1:0]                fell;
  logic [     WR_TAGS-1:0]                tag_valid_q;
  logic                                   free_valid_q;
  scn_dma_free_t                          free_q;
  logic [     NUM_CTX-1:0]                stop_q;
  logic                                   fault_taken_q;
  scn_fault_t                             fault_info_q;
  logic                                   error_valid_q;
  logic [     DmaJobW-1:0]                error_job_q;
  logic                                   fault_stall;
  logic                                   aw_fire;
  logic                                   b_fire;
  logic [   WriteTagW-1:0]                aw_tag;
  logic [   WriteTagW-1:0]                b_tag;

  assign aw_fire     = m_axi_awvalid && m_axi_awready;
  assign b_fire      = m_axi_bvalid && m_axi_bready;
  assign aw_tag      = WriteTagW'(m_axi_awid);
  assign b_tag       = WriteTagW'(m_axi_bid);
  assign fault_stall = fault_valid && !fault_ready;

  // A tag falls in the cycle after its close
  assign fell        = tag_valid_q & ~tag_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q   <= '0;
      free_valid_q  <= 1'b0;
      free_q        <= '0;
      stop_q        <= '0;
      fault_taken_q <= 1'b0;
      fault_info_q  <= '0;
      error_valid_q <= 1'b0;
      error_job_q   <= '0;
    end else begin
      tag_valid_q   <= tag_valid;
      free_valid_q  <= free_valid;
      free_q        <= free;
      stop_q        <= stop;
      fault_taken_q <= fault_valid && fault_ready;
      fault_info_q  <= fault;
      error_valid_q <= error_valid;
      error_job_q   <= error_job;
    end
  end

  // Cycles in which the fault port stalls are not counted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= '0;
      aw_done_q   <= '0;
      b_done_q    <= '0;
      b_error_q   <= '0;
      ctx_q       <= '0;
      job_q       <= '0;
      low_class_q <= '0;
      stream_q    <= '0;
      b_age_q     <= '0;
    end else begin
      for (int t = 0; t < int'(WR_TAGS); t++) begin
        if (open_q[t] && b_done_q[t] && !fault_stall && (b_age_q[t] != '1)) begin
          b_age_q[t] <= b_age_q[t] + AgeW'(1);
        end
      end
      open_q <= open_q & tag_valid;
      if (aw_fire) begin
        aw_done_q[aw_tag] <= 1'b1;
      end
      if (b_fire) begin
        b_done_q[b_tag]  <= 1'b1;
        b_error_q[b_tag] <= m_axi_bresp[1];
        b_age_q[b_tag]   <= '0;
      end
      if (issue_valid) begin
        open_q[issue.tag]      <= 1'b1;
        aw_done_q[issue.tag]   <= 1'b0;
        b_done_q[issue.tag]    <= 1'b0;
        b_error_q[issue.tag]   <= 1'b0;
        ctx_q[issue.tag]       <= issue.ctx;
        job_q[issue.tag]       <= issue.job;
        low_class_q[issue.tag] <= issue.low_class;
        stream_q[issue.tag]    <= issue.stream_id;
        b_age_q[issue.tag]     <= '0;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Memory side
  // ----------------------------------------------------------------------------

  a_b_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid |-> (m_axi_bid < MemIdW'(WR_TAGS)) && open_q[b_tag] && aw_done_q[b_tag] &&
      !b_done_q[b_tag])
  else $error("%m: write response for a burst with no address outstanding");

  // ----------------------------------------------------------------------------
  // Response properties
  // ----------------------------------------------------------------------------

  a_tag_table :
  assert property (@(posedge clk) disable iff (!rst_n) tag_valid == (open_q & ~fell))
  else $error("%m: write tag valid without an issue");

  a_close_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      $countones(fell) == 32'(free_valid_q))
  else $error("%m: write tag closes and free reports differ");

  a_aw_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> (m_axi_awid < MemIdW'(WR_TAGS)) && open_q[aw_tag] &&
      !aw_done_q[aw_tag] && (m_axi_awuser == stream_q[aw_tag]))
  else $error("%m: write address for a tag not issued or with another stream ID");

  for (genvar t = 0; t < WR_TAGS; t++) begin : g_tag
    a_close_record :
    assert property (@(posedge clk) disable iff (!rst_n)
        fell[t] |-> (free_q.ctx == ctx_q[t]) && (free_q.job == job_q[t]) &&
        (free_q.low_class == low_class_q[t]) && !free_q.fetch)
    else $error("%m: write burst closed for another context or job");

    a_close_cause :
    assert property (@(posedge clk) disable iff (!rst_n)
        fell[t] |-> b_done_q[t] || (!aw_done_q[t] && stop_q[ctx_q[t]]))
    else $error("%m: write burst closed before its response");

    a_close_error :
    assert property (@(posedge clk) disable iff (!rst_n)
        fell[t] && b_done_q[t] |-> error_valid_q == b_error_q[t])
    else $error("%m: write response error not reported with its close");

    a_error_job :
    assert property (@(posedge clk) disable iff (!rst_n)
        fell[t] && b_done_q[t] && b_error_q[t] |-> error_job_q == job_q[t])
    else $error("%m: write response error reported for another job");

    a_fault_ctx :
    assert property (@(posedge clk) disable iff (!rst_n)
        fell[t] && b_done_q[t] && b_error_q[t] && !stop_q[ctx_q[t]] |->
        fault_taken_q && (fault_info_q.ctx == ctx_q[t]) && (fault_info_q.unit == UNIT_DMA))
    else $error("%m: write response fault raised for another context");

    a_b_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        open_q[t] && b_done_q[t] |-> b_age_q[t] <= AgeW'(B_BOUND))
    else $error("%m: write response not closed within its bound");
  end

endmodule

bind scn_dma_wr scn_dma_wr_formal_chk #(
    .NUM_CTX(NUM_CTX),
    .WR_TAGS(WR_TAGS)
) u_scn_dma_wr_formal_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .issue_valid  (issue_valid),
    .issue        (issue),
    .stop         (stop),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awuser (m_axi_awuser),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_bresp  (m_axi_bresp),
    .fault_valid  (fault_valid),
    .fault        (fault),
    .fault_ready  (fault_ready),
    .error_valid  (error_valid),
    .error_job    (error_job),
    .tag_valid    (tag_valid),
    .free_valid   (free_valid),
    .free         (free)
);
