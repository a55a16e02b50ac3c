// ============================================================================
// scn_dma_issue.sv
// Burst arbitration, token buckets and read address channel
// ============================================================================

module scn_dma_issue
  import scn_pkg::*;
  import scn_dma_pkg::*;
#(
    parameter  int unsigned NUM_CTX   = NumCtx,
    localparam int unsigned CtxIndexW = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  scn_ctx_cfg_t   [   NUM_CTX-1:0]                 host_all_ctx_cfg,
    input  logic           [   NUM_CTX-1:0]                 fault_all_stop,
    input  logic           [   NUM_CTX-1:0]                 fault_all_clear,
    input  logic           [   NUM_CTX-1:0]                 halted,
    // Descriptor fetches and walker heads
    input  logic           [   NUM_CTX-1:0]                 fetch_pending,
    input  logic           [   NUM_CTX-1:0]                 fetch_window_ok,
    input  logic           [   NUM_CTX-1:0][  MemAddrW-1:0] fetch_addr,
    input  logic           [   NUM_CTX-1:0][BeatCountW-1:0] fetch_beats,
    input  logic           [   NUM_CTX-1:0]                 fetch_last,
    input  logic           [   NUM_CTX-1:0][  RingIdxW-1:0] fetch_desc_idx,
    input  logic           [   NUM_CTX-1:0]                 head_valid,
    input  scn_dma_burst_t [   NUM_CTX-1:0]                 head,
    // Tag room
    input  logic                                            rd_ok_high,
    input  logic                                            rd_ok_low,
    input  logic                                            wr_ok_high,
    input  logic                                            wr_ok_low,
    input  logic                                            wr_slot_free,
    input  logic                                            wr_limited_free,
    input  logic                                            wr_low_limited_free,
    input  logic           [   NUM_CTX-1:0]                 wr_ctx_room,
    input  logic           [  ReadTagW-1:0]                 rd_alloc_tag,
    input  logic           [ WriteTagW-1:0]                 wr_alloc_tag,
    // Write addresses issued by the store path
    input  logic                                            wr_charge_valid,
    input  logic           [      CtxW-1:0]                 wr_charge_ctx,
    input  logic           [BeatCountW-1:0]                 wr_charge_beats,
    output logic           [   NUM_CTX-1:0]                 token_negative,
    output logic           [   NUM_CTX-1:0]                 token_unlimited,
    // Issue decisions
    output logic           [   NUM_CTX-1:0]                 fetch_ready,
    output logic           [   NUM_CTX-1:0]                 burst_ready,
    output logic           [   NUM_CTX-1:0]                 fetch_issue,
    output logic           [   NUM_CTX-1:0]                 burst_issue,
    output logic                                            rd_alloc,
    output logic                                            rd_alloc_low,
    output scn_dma_rtag_t                                   rd_alloc_entry,
    output logic                                            wr_alloc,
    output logic                                            wr_alloc_low,
    output scn_dma_store_t                                  wr_issue,
    // AXI4 read address
    output logic                                            m_axi_arvalid,
    input  logic                                            m_axi_arready,
    output logic           [    MemIdW-1:0]                 m_axi_arid,
    output logic           [  MemAddrW-1:0]                 m_axi_araddr,
    output logic           [   MemLenW-1:0]                 m_axi_arlen,
    output logic           [  MemUserW-1:0]                 m_axi_aruser
);

  // --------------------------------------------------------------------------
  // Priority views
  // --------------------------------------------------------------------------
  // Registered for the same reason as the zero rate of the token buckets
  logic [NUM_CTX-1:0] ctx_high;
  logic [NUM_CTX-1:0] ctx_low;
  logic [NUM_CTX-1:0] high_prio_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_prio_q <= '0;
    end else begin
      for (int c = 0; c < int'(NUM_CTX); c++) begin
        high_prio_q[c] <= host_all_ctx_cfg[c].high_prio;
      end
    end
  end

  assign ctx_high = high_prio_q;
  assign ctx_low  = ~high_prio_q;

  // --------------------------------------------------------------------------
  // Token buckets
  // --------------------------------------------------------------------------
  // Reads are charged when their address is registered. A store is charged
  // when the store path issues its write address, which it reports from a
  // register one cycle later.
  logic [NUM_CTX-1:0] read_token_ok;
  logic [NUM_CTX-1:0] store_token_ok;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_bucket
    logic read_charge;
    logic store_take;

    assign read_charge = fetch_issue[c] | (burst_issue[c] & ~head[c].store);
    assign store_take  = burst_issue[c] & head[c].store;

    scn_dma_tbkt u_tbkt (
        .clk               (clk),
        .rst_n             (rst_n),
        .clear             (fault_all_clear[c]),
        .rate              (host_all_ctx_cfg[c].tb_rate),
        .depth             (host_all_ctx_cfg[c].tb_depth),
        .charge_valid      (read_charge),
        .charge_beats      (fetch_issue[c] ? fetch_beats[c] : head[c].beats),
        .store_valid       (store_take),
        .store_beats       (head[c].beats),
        .write_charge_valid(wr_charge_valid & (wr_charge_ctx == CtxW'(c))),
        .write_charge_beats(wr_charge_beats),
        .read_ok           (read_token_ok[c]),
        .store_ok          (store_token_ok[c]),
        .negative          (token_negative[c]),
        .unlimited         (token_unlimited[c])
    );
  end

  // --------------------------------------------------------------------------
  // Issue arbitration
  // --------------------------------------------------------------------------
  logic                 ar_free;
  logic [  NUM_CTX-1:0] fetch_eligible;
  logic [  NUM_CTX-1:0] burst_eligible;
  logic [  NUM_CTX-1:0] fetch_grant;
  logic [CtxIndexW-1:0] fetch_grant_index;
  logic                 fetch_grant_valid;
  logic [  NUM_CTX-1:0] burst_grant;
  logic [CtxIndexW-1:0] burst_grant_index;
  logic                 burst_grant_valid;
  logic                 issue_fetch;
  logic                 issue_burst;
  logic                 arvalid_q;

  assign ar_free = ~arvalid_q | m_axi_arready;

  always_comb begin
    for (int c = 0; c < int'(NUM_CTX); c++) begin
      fetch_ready[c] = fetch_pending[c] & fetch_window_ok[c] & ~fault_all_stop[c] & ~halted[c];
      fetch_eligible[c] = fetch_ready[c] & read_token_ok[c] & ar_free &
                          (ctx_low[c] ? rd_ok_low : rd_ok_high);
      burst_ready[c] = head_valid[c] & head[c].window_ok & ~fault_all_stop[c] & ~halted[c];
      burst_eligible[c] = burst_ready[c] &
                          (head[c].store ?
                           (store_token_ok[c] &
                            wr_ctx_room[c] &
                            (token_unlimited[c] ? wr_slot_free :
                             (ctx_low[c] ? wr_low_limited_free : wr_limited_free)) &
                            (ctx_low[c] ? wr_ok_low : wr_ok_high)) :
                           (read_token_ok[c] & ar_free & (ctx_low[c] ? rd_ok_low : rd_ok_high)));
    end
  end

  scn_rr_arb #(
      .N(NUM_CTX)
  ) u_fetch_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (fetch_eligible),
      .grant_accept(issue_fetch),
      .grant       (fetch_grant),
      .grant_index (fetch_grant_index),
      .grant_valid (fetch_grant_valid)
  );

  scn_prio_rr_arb #(
      .N(NUM_CTX)
  ) u_burst_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (burst_eligible),
      .req_high    (ctx_high),
      .grant_accept(issue_burst),
      .grant       (burst_grant),
      .grant_index (burst_grant_index),
      .grant_valid (burst_grant_valid)
  );

  assign issue_fetch = fetch_grant_valid;
  assign issue_burst = ~fetch_grant_valid & burst_grant_valid;
  assign fetch_issue = issue_fetch ? fetch_grant : '0;
  assign burst_issue = issue_burst ? burst_grant : '0;

  // --------------------------------------------------------------------------
  // Issued burst
  // --------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  scn_dma_burst_t                               grant_burst;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  scn_ctx_cfg_t                                 grant_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [CtxIndexW-1:0]               grant_ctx;
  logic           [  NUM_CTX-1:0][ReadTagW-1:0] last_rd_tag_q;
  logic                                         grant_fetch_last;

  assign grant_ctx        = issue_fetch ? fetch_grant_index : burst_grant_index;
  assign grant_burst      = head[burst_grant_index];
  assign grant_cfg        = host_all_ctx_cfg[grant_ctx];
  assign grant_fetch_last = fetch_last[fetch_grant_index];
  assign rd_alloc         = issue_fetch | (issue_burst & ~grant_burst.store);
  assign rd_alloc_low     = ctx_low[grant_ctx];
  assign wr_alloc         = issue_burst & grant_burst.store;
  assign wr_alloc_low     = ctx_low[grant_ctx];

  always_comb begin
    rd_alloc_entry           = '0;
    rd_alloc_entry.ctx       = CtxW'(grant_ctx);
    rd_alloc_entry.high_prio = ctx_high[grant_ctx];
    rd_alloc_entry.low_class = ctx_low[grant_ctx];
    if (issue_fetch) begin
      rd_alloc_entry.fetch      = 1'b1;
      rd_alloc_entry.fetch_last = grant_fetch_last;
      rd_alloc_entry.desc_idx   = fetch_desc_idx[fetch_grant_index];
      rd_alloc_entry.mem_addr   = fetch_addr[fetch_grant_index];
      rd_alloc_entry.beats      = fetch_beats[fetch_grant_index];
      rd_alloc_entry.last_end   = BeatEndW'(64);
    end else begin
      rd_alloc_entry.job          = grant_burst.job;
      rd_alloc_entry.desc_idx     = grant_burst.desc_idx;
      rd_alloc_entry.mem_addr     = grant_burst.mem_addr;
      rd_alloc_entry.beats        = grant_burst.beats;
      rd_alloc_entry.first_offset = grant_burst.first_offset;
      rd_alloc_entry.last_end     = grant_burst.last_end;
      rd_alloc_entry.beat_base    = grant_burst.beat_base;
      rd_alloc_entry.row_end      = grant_burst.row_end;
      rd_alloc_entry.head_seam    = grant_burst.head_seam;
      rd_alloc_entry.tail_seam    = grant_burst.tail_seam;
      rd_alloc_entry.prev_tag     = last_rd_tag_q[grant_ctx];
    end
  end

  always_comb begin
    wr_issue              = '0;
    wr_issue.ctx          = CtxW'(grant_ctx);
    wr_issue.high_prio    = ctx_high[grant_ctx];
    wr_issue.low_class    = ctx_low[grant_ctx];
    wr_issue.stream_id    = grant_cfg.stream_id;
    wr_issue.job          = grant_burst.job;
    wr_issue.desc_idx     = grant_burst.desc_idx;
    wr_issue.mem_addr     = grant_burst.mem_addr;
    wr_issue.len          = grant_burst.len;
    wr_issue.spad_addr    = grant_burst.spad_addr;
    wr_issue.beat_base    = grant_burst.beat_base;
    wr_issue.beats        = grant_burst.beats;
    wr_issue.first_offset = grant_burst.first_offset;
    wr_issue.last_end     = grant_burst.last_end;
    wr_issue.tag          = wr_alloc_tag;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_rd_tag_q <= '0;
    end else begin
      for (int c = 0; c < int'(NUM_CTX); c++) begin
        if (fault_all_clear[c]) begin
          last_rd_tag_q[c] <= '0;
        end else if (burst_issue[c] & ~head[c].store) begin
          last_rd_tag_q[c] <= rd_alloc_tag;
        end
      end
    end
  end

  // Read address register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arvalid_q <= 1'b0;
    end else if (rd_alloc) begin
      arvalid_q <= 1'b1;
    end else if (m_axi_arready) begin
      arvalid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_alloc) begin
      m_axi_arid   <= MemIdW'(rd_alloc_tag);
      m_axi_araddr <= {rd_alloc_entry.mem_addr[MemAddrW-1:BeatOffW], BeatOffW'(0)};
      m_axi_arlen  <= MemLenW'(rd_alloc_entry.beats - BeatCountW'(1));
      m_axi_aruser <= grant_cfg.stream_id;
    end
  end

  assign m_axi_arvalid = arvalid_q;


endmodule
