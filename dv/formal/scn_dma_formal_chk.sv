// ============================================================================
// scn_dma_formal_chk.sv
// DMA window, AXI ID and steering assertions
// ============================================================================

module scn_dma_formal_chk
  import scn_pkg::*;
  import scn_dma_pkg::*;
#(
    parameter int unsigned NUM_CTX = NumCtx,
    parameter int unsigned RD_TAGS = NumReadTags,
    parameter int unsigned WR_TAGS = NumWriteTags
) (
    input logic                        clk,
    input logic                        rst_n,
    input scn_ctx_cfg_t [ NUM_CTX-1:0] host_all_ctx_cfg,
    input logic                        m_axi_arvalid,
    input logic                        m_axi_arready,
    input logic         [  MemIdW-1:0] m_axi_arid,
    input logic         [MemAddrW-1:0] m_axi_araddr,
    input logic         [ MemLenW-1:0] m_axi_arlen,
    input logic         [MemUserW-1:0] m_axi_aruser,
    input logic                        m_axi_rvalid,
    input logic                        m_axi_rready,
    input logic         [  MemIdW-1:0] m_axi_rid,
    input logic                        m_axi_rlast,
    input logic                        m_axi_awvalid,
    input logic                        m_axi_awready,
    input logic         [  MemIdW-1:0] m_axi_awid,
    input logic         [MemAddrW-1:0] m_axi_awaddr,
    input logic         [ MemLenW-1:0] m_axi_awlen,
    input logic         [MemUserW-1:0] m_axi_awuser,
    input logic                        m_axi_bvalid,
    input logic                        m_axi_bready,
    input logic         [  MemIdW-1:0] m_axi_bid
);

  // ----------------------------------------------------------------------------
  // Stream ID decode
  // ----------------------------------------------------------------------------

  // A stream ID shared by two contexts names no single owner. Window checks
  // then accept any context with that ID, and owner checks are skipped.
  function automatic logic [NUM_CTX-1:0] user_match(input logic [MemUserW-1:0] user);
    for (int c = 0; c < int'(NUM_CTX); c++) begin
      user_match[c] = (host_all_ctx_cfg[c].stream_id == user);
    end
  endfunction

  function automatic logic [CtxW-1:0] user_ctx(input logic [MemUserW-1:0] user);
    user_ctx = '0;
    for (int c = 0; c < int'(NUM_CTX); c++) begin
      if (host_all_ctx_cfg[c].stream_id == user) begin
        user_ctx = CtxW'(c);
      end
    end
  endfunction

  function automatic logic burst_allowed(input logic [NUM_CTX-1:0] owners, input logic write,
                                         input logic [MemAddrW-1:0] addr,
                                         input logic [MemLenW-1:0] len);
    logic [MemAddrW-1:0] last;
    logic [   PageW-1:0] page;
    last = addr + MemAddrW'({len, 6'd0}) + MemAddrW'(63);
    page = addr[MemAddrW-1:12];
    burst_allowed = 1'b0;
    for (int c = 0; c < int'(NUM_CTX); c++) begin
      for (int w = 0; w < int'(NumWindows); w++) begin
        burst_allowed = burst_allowed | (owners[c] &&
            (write ? host_all_ctx_cfg[c].window[w].write_en :
                     host_all_ctx_cfg[c].window[w].read_en) &&
            (page >= host_all_ctx_cfg[c].window[w].base_page) &&
            (page <= host_all_ctx_cfg[c].window[w].limit_page));
      end
    end
    burst_allowed = burst_allowed && (last[MemAddrW-1:12] == page);
  endfunction

  // ----------------------------------------------------------------------------
  // Outstanding bursts
  // ----------------------------------------------------------------------------

  logic                         ar_fire;
  logic                         r_last_fire;
  logic                         aw_fire;
  logic                         b_fire;
  logic [RD_TAGS-1:0]           read_open_q;
  logic [RD_TAGS-1:0]           read_known_q;
  logic [RD_TAGS-1:0][CtxW-1:0] read_ctx_q;
  logic [WR_TAGS-1:0]           write_open_q;
  logic [WR_TAGS-1:0]           write_known_q;
  logic [WR_TAGS-1:0][CtxW-1:0] write_ctx_q;

  assign ar_fire     = m_axi_arvalid && m_axi_arready;
  assign r_last_fire = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  assign aw_fire     = m_axi_awvalid && m_axi_awready;
  assign b_fire      = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open_q   <= '0;
      read_known_q  <= '0;
      read_ctx_q    <= '0;
      write_open_q  <= '0;
      write_known_q <= '0;
      write_ctx_q   <= '0;
    end else begin
      if (r_last_fire) begin
        read_open_q[m_axi_rid] <= 1'b0;
      end
      if (ar_fire) begin
        read_open_q[m_axi_arid]  <= 1'b1;
        read_known_q[m_axi_arid] <= $onehot(user_match(m_axi_aruser));
        read_ctx_q[m_axi_arid]   <= user_ctx(m_axi_aruser);
      end
      if (b_fire) begin
        write_open_q[WriteTagW'(m_axi_bid)] <= 1'b0;
      end
      if (aw_fire) begin
        write_open_q[WriteTagW'(m_axi_awid)]  <= 1'b1;
        write_known_q[WriteTagW'(m_axi_awid)] <= $onehot(user_match(m_axi_awuser));
        write_ctx_q[WriteTagW'(m_axi_awid)]   <= user_ctx(m_axi_awuser);
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Issue
  // ----------------------------------------------------------------------------

  a_ar_window :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> burst_allowed(
      user_match(m_axi_aruser), 1'b0, m_axi_araddr, m_axi_arlen
  ))
  else $error("%m: read burst outside the windows of its context");

  a_ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !read_open_q[m_axi_arid])
  else $error("%m: read ID reused while outstanding");

  a_aw_window :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> burst_allowed(
      user_match(m_axi_awuser), 1'b1, m_axi_awaddr, m_axi_awlen
  ))
  else $error("%m: write burst outside the windows of its context");

  a_aw_id_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_fire |-> (m_axi_awid < MemIdW'(WR_TAGS)) && !write_open_q[WriteTagW'(m_axi_awid)])
  else $error("%m: write ID reused while outstanding");

  // ----------------------------------------------------------------------------
  // Response steering
  // ----------------------------------------------------------------------------

  logic                 beat_fire;
  logic [ ReadTagW-1:0] beat_tag;
  logic                 read_free;
  logic [ ReadTagW-1:0] read_free_tag;
  logic                 b_event;
  logic [WriteTagW-1:0] b_tag;

  assign beat_fire     = scn_dma.u_rd.beat_fire;
  assign beat_tag      = scn_dma.u_rd.tag;
  assign read_free     = scn_dma.u_rd.free_any;
  assign read_free_tag = scn_dma.u_rd.free_tag;
  assign b_event       = scn_dma.u_wr.b_event;
  assign b_tag         = scn_dma.u_wr.b_tag;

  a_r_tag_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_fire |-> scn_dma.u_rd.tag_valid_q[beat_tag])
  else $error("%m: read beat steered to a free tag");

  a_r_own_ctx :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_fire && read_known_q[beat_tag] |-> scn_dma.u_rd.entry.ctx == read_ctx_q[beat_tag])
  else $error("%m: read beat steered to another context");

  a_r_free_complete :
  assert property (@(posedge clk) disable iff (!rst_n) read_free |-> !read_open_q[read_free_tag])
  else $error("%m: read tag freed before its last beat");

  a_b_tag_live :
  assert property (@(posedge clk) disable iff (!rst_n) b_event |-> scn_dma.u_wr.wtag_valid_q[b_tag])
  else $error("%m: write response steered to a free tag");

  a_b_own_ctx :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_event && write_known_q[b_tag] |-> scn_dma.u_wr.b_entry.ctx == write_ctx_q[b_tag])
  else $error("%m: write response steered to another context");

endmodule

bind scn_dma scn_dma_formal_chk #(
    .NUM_CTX(NUM_CTX),
    .RD_TAGS(RD_TAGS),
    .WR_TAGS(WR_TAGS)
) u_scn_dma_formal_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .host_all_ctx_cfg(host_all_ctx_cfg),
    .m_axi_arvalid   (m_axi_arvalid),
    .m_axi_arready   (m_axi_arready),
    .m_axi_arid      (m_axi_arid),
    .m_axi_araddr    (m_axi_araddr),
    .m_axi_arlen     (m_axi_arlen),
    .m_axi_aruser    (m_axi_aruser),
    .m_axi_rvalid    (m_axi_rvalid),
    .m_axi_rready    (m_axi_rready),
    .m_axi_rid       (m_axi_rid),
    .m_axi_rlast     (m_axi_rlast),
    .m_axi_awvalid   (m_axi_awvalid),
    .m_axi_awready   (m_axi_awready),
    .m_axi_awid      (m_axi_awid),
    .m_axi_awaddr    (m_axi_awaddr),
    .m_axi_awlen     (m_axi_awlen),
    .m_axi_awuser    (m_axi_awuser),
    .m_axi_bvalid    (m_axi_bvalid),
    .m_axi_bready    (m_axi_bready),
    .m_axi_bid       (m_axi_bid)
);
