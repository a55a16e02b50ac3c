// ============================================================================
// scn_dma.sv
// DMA engine top, job intake, issue and completion
// ============================================================================

module scn_dma
  import scn_pkg::*;
  import scn_dma_pkg::*;
#(
    parameter  int unsigned NUM_CTX    = NumCtx,
    parameter  int unsigned RD_TAGS    = NumReadTags,
    parameter  int unsigned WR_TAGS    = NumWriteTags,
    // Response entries per write lane
    parameter  int unsigned RESP_DEPTH = 8,
    localparam int unsigned NUM_JOBS   = NUM_CTX * JobsPerCtx
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    // AXI4 master, write address
    output logic                                              m_axi_awvalid,
    input  logic                                              m_axi_awready,
    output logic           [    MemIdW-1:0]                   m_axi_awid,
    output logic           [  MemAddrW-1:0]                   m_axi_awaddr,
    output logic           [   MemLenW-1:0]                   m_axi_awlen,
    output logic           [           2:0]                   m_axi_awsize,
    output logic           [           1:0]                   m_axi_awburst,
    output logic                                              m_axi_awlock,
    output logic           [           3:0]                   m_axi_awcache,
    output logic           [           2:0]                   m_axi_awprot,
    output logic           [  MemUserW-1:0]                   m_axi_awuser,
    // AXI4 master, write data and response
    output logic                                              m_axi_wvalid,
    input  logic                                              m_axi_wready,
    output logic           [  MemDataW-1:0]                   m_axi_wdata,
    output logic           [  MemStrbW-1:0]                   m_axi_wstrb,
    output logic                                              m_axi_wlast,
    input  logic                                              m_axi_bvalid,
    output logic                                              m_axi_bready,
    input  logic           [    MemIdW-1:0]                   m_axi_bid,
    input  logic           [           1:0]                   m_axi_bresp,
    // AXI4 master, read address and data
    output logic                                              m_axi_arvalid,
    input  logic                                              m_axi_arready,
    output logic           [    MemIdW-1:0]                   m_axi_arid,
    output logic           [  MemAddrW-1:0]                   m_axi_araddr,
    output logic           [   MemLenW-1:0]                   m_axi_arlen,
    output logic           [           2:0]                   m_axi_arsize,
    output logic           [           1:0]                   m_axi_arburst,
    output logic                                              m_axi_arlock,
    output logic           [           3:0]                   m_axi_arcache,
    output logic           [           2:0]                   m_axi_arprot,
    output logic           [  MemUserW-1:0]                   m_axi_aruser,
    input  logic                                              m_axi_rvalid,
    output logic                                              m_axi_rready,
    input  logic           [    MemIdW-1:0]                   m_axi_rid,
    input  logic           [  MemDataW-1:0]                   m_axi_rdata,
    input  logic           [           1:0]                   m_axi_rresp,
    input  logic                                              m_axi_rlast,
    // Command processor
    input  logic                                              cmd_dma_fetch_valid,
    output logic                                              cmd_dma_fetch_ready,
    input  scn_fetch_req_t                                    cmd_dma_fetch,
    output logic                                              dma_cmd_fetch_valid,
    output scn_fetch_rsp_t                                    dma_cmd_fetch,
    input  logic                                              cmd_dma_job_valid,
    output logic                                              cmd_dma_job_ready,
    input  scn_dma_cmd_t                                      cmd_dma_job,
    output logic           [   NUM_CTX-1:0]                   dma_cmd_slot_free,
    output logic                                              dma_cmd_done_valid,
    output scn_dma_done_t                                     dma_cmd_done,
    // Configuration and context control
    input  scn_ctx_cfg_t   [   NUM_CTX-1:0]                   host_all_ctx_cfg,
    // Only the tag caps of the global configuration concern the engine
    /* verilator lint_off UNUSEDSIGNAL */
    input  scn_glb_cfg_t                                      host_all_glb_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [   NUM_CTX-1:0]                   fault_all_stop,
    input  logic           [   NUM_CTX-1:0][      EpochW-1:0] fault_all_epoch,
    input  logic           [   NUM_CTX-1:0]                   fault_all_clear,
    // Faults, status and counters
    output logic                                              dma_fault_valid,
    output scn_fault_t                                        dma_fault,
    output logic           [   NUM_CTX-1:0]                   dma_fault_busy,
    output logic           [   NUM_CTX-1:0]                   dma_sched_wait,
    output logic                                              dma_fault_read_bytes_valid,
    output logic           [      CtxW-1:0]                   dma_fault_read_bytes_ctx,
    output logic           [ByteCountW-1:0]                   dma_fault_read_bytes,
    output logic                                              dma_fault_write_bytes_valid,
    output logic           [      CtxW-1:0]                   dma_fault_write_bytes_ctx,
    output logic           [ByteCountW-1:0]                   dma_fault_write_bytes,
    // Scratchpad read lanes (store data)
    output logic           [DmaRdLanes-1:0]                   dma_spad_rd_req_valid,
    output scn_spad_req_t  [DmaRdLanes-1:0]                   dma_spad_rd_req,
    input  logic           [DmaRdLanes-1:0]                   spad_dma_rd_req_ready,
    input  logic           [DmaRdLanes-1:0]                   spad_dma_rd_rdata_valid,
    input  logic           [DmaRdLanes-1:0][SpadWordBits-1:0] spad_dma_rd_rdata,
    // Scratchpad write lanes (load data)
    output logic           [DmaWrLanes-1:0]                   dma_spad_wr_req_valid,
    output scn_spad_req_t  [DmaWrLanes-1:0]                   dma_spad_wr_req,
    input  logic           [DmaWrLanes-1:0]                   spad_dma_wr_req_ready
);

  localparam logic [2:0] BeatSize = 3'd6;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheValue = 4'b0011;
  localparam logic [2:0] ProtValue = 3'b010;
  localparam int unsigned RdCountW = 6;
  localparam int unsigned WrCountW = 5;
  localparam int unsigned ReservedHpTags = 2;
  // Context, job and read tag indices at the built sizes
  localparam int unsigned CtxIndexW = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;
  localparam int unsigned JobIndexW = CtxIndexW + $clog2(JobsPerCtx);
  localparam int unsigned ReadTagIndexW = (RD_TAGS > 1) ? $clog2(RD_TAGS) : 1;

  // --------------------------------------------------------------------------
  // Configuration views
  // --------------------------------------------------------------------------
  logic       any_high_q;
  logic [5:0] lp_read_tags_q;
  logic [4:0] lp_write_tags_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      any_high_q <= 1'b0;
    end else begin
      any_high_q <= 1'b0;
      for (int c = 0; c < int'(NUM_CTX); c++) begin
        if (host_all_ctx_cfg[c].enable & host_all_ctx_cfg[c].high_prio) begin
          any_high_q <= 1'b1;
        end
      end
    end
  end

  // The tag caps are registered, because the port input would otherwise
  // start the issue arbitration path half a cycle late
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lp_read_tags_q  <= '0;
      lp_write_tags_q <= '0;
    end else begin
      lp_read_tags_q  <= host_all_glb_cfg.lp_read_tags;
      lp_write_tags_q <= host_all_glb_cfg.lp_write_tags;
    end
  end

  // --------------------------------------------------------------------------
  // Job intake
  // --------------------------------------------------------------------------
  logic                         job_in_valid_q;
  scn_dma_cmd_t                 job_in_q;
  logic                         job_in_accept;
  logic                         job_in_stale;
  logic                         job_in_start;
  logic                         job_in_drop;
  logic         [  NUM_CTX-1:0] walker_idle;
  logic         [  NUM_CTX-1:0] walker_busy;
  logic         [  NUM_CTX-1:0] job_slot_q;
  logic         [ NUM_JOBS-1:0] entry_valid;
  logic         [  DmaJobW-1:0] job_in_entry;
  logic         [CtxIndexW-1:0] job_in_ctx;
  logic         [JobIndexW-1:0] job_in_index;

  // Intake readies stay low until the first edge after reset
  logic                         intake_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intake_enable_q <= 1'b0;
    end else begin
      intake_enable_q <= 1'b1;
    end
  end

  assign cmd_dma_job_ready = intake_enable_q & ~job_in_valid_q;
  assign job_in_accept = cmd_dma_job_valid & cmd_dma_job_ready;
  assign job_in_ctx = job_in_q.ctx[CtxIndexW-1:0];
  assign job_in_entry = {job_in_q.ctx, job_slot_q[job_in_ctx]};
  assign job_in_index = {job_in_ctx, job_slot_q[job_in_ctx]};
  assign job_in_stale      = fault_all_stop[job_in_ctx] |
                             (job_in_q.epoch != fault_all_epoch[job_in_ctx]);
  assign job_in_drop = job_in_valid_q & job_in_stale;
  assign job_in_start      = job_in_valid_q & ~job_in_stale & walker_idle[job_in_ctx] &
                             ~entry_valid[job_in_index];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_in_valid_q <= 1'b0;
    end else if (job_in_accept) begin
      job_in_valid_q <= 1'b1;
    end else if (job_in_start | job_in_drop) begin
      job_in_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (job_in_accept) begin
      job_in_q <= cmd_dma_job;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_slot_q <= '0;
    end else begin
      for (int c = 0; c < int'(NUM_CTX); c++) begin
        if (fault_all_clear[c]) begin
          job_slot_q[c] <= 1'b0;
        end else if (job_in_start & (job_in_q.ctx == CtxW'(c))) begin
          job_slot_q[c] <= ~job_slot_q[c];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Context walkers
  // --------------------------------------------------------------------------
  logic           [NUM_CTX-1:0]              head_valid;
  scn_dma_burst_t [NUM_CTX-1:0]              head;
  logic           [NUM_CTX-1:0]              head_pop;
  logic           [NUM_CTX-1:0]              head_drop;
  logic           [NUM_CTX-1:0]              push_valid;
  logic           [NUM_CTX-1:0][DmaJobW-1:0] push_job;
  logic           [NUM_CTX-1:0]              gen_end_valid;
  logic           [NUM_CTX-1:0][DmaJobW-1:0] gen_end_job;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_walk
    logic walk_start;

    assign walk_start = job_in_start & (job_in_q.ctx == CtxW'(c));

    scn_dma_walk u_walk (
        .clk          (clk),
        .rst_n        (rst_n),
        .start_valid  (walk_start),
        .start_job    (job_in_q),
        .start_slot   (job_slot_q[c]),
        .stop         (fault_all_stop[c]),
        .window       (host_all_ctx_cfg[c].window),
        .idle         (walker_idle[c]),
        .busy         (walker_busy[c]),
        .head_valid   (head_valid[c]),
        .head         (head[c]),
        .head_pop     (head_pop[c]),
        .push_valid   (push_valid[c]),
        .push_job     (push_job[c]),
        .gen_end_valid(gen_end_valid[c]),
        .gen_end_job  (gen_end_job[c])
    );
  end

  // --------------------------------------------------------------------------
  // Descriptor fetches
  // --------------------------------------------------------------------------
  logic                                        rd_free_valid;
  // The low-class count of reads follows the last beat instead
  /* verilator lint_off UNUSEDSIGNAL */
  scn_dma_free_t                               rd_free;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [NUM_CTX-1:0]                 halted;
  logic          [NUM_CTX-1:0]                 fetch_pending;
  logic          [NUM_CTX-1:0]                 fetch_window_ok;
  logic          [NUM_CTX-1:0][  MemAddrW-1:0] fetch_addr;
  logic          [NUM_CTX-1:0][BeatCountW-1:0] fetch_beats;
  logic          [NUM_CTX-1:0]                 fetch_last_ctx;
  logic          [NUM_CTX-1:0][  RingIdxW-1:0] fetch_desc_idx;
  logic          [NUM_CTX-1:0]                 fetch_busy;
  logic          [NUM_CTX-1:0]                 fetch_issue;
  logic          [NUM_CTX-1:0]                 fetch_fault;

  scn_dma_fetch #(
      .NUM_CTX(NUM_CTX)
  ) u_fetch (
      .clk                (clk),
      .rst_n              (rst_n),
      .intake_enable      (intake_enable_q),
      .cmd_dma_fetch_valid(cmd_dma_fetch_valid),
      .cmd_dma_fetch_ready(cmd_dma_fetch_ready),
      .cmd_dma_fetch      (cmd_dma_fetch),
      .host_all_ctx_cfg   (host_all_ctx_cfg),
      .fault_all_stop     (fault_all_stop),
      .rd_free_fetch      (rd_free_valid & rd_free.fetch),
      .rd_free_ctx        (rd_free.ctx),
      .fetch_issue        (fetch_issue),
      .fetch_fault        (fetch_fault),
      .fetch_pending      (fetch_pending),
      .fetch_window_ok    (fetch_window_ok),
      .fetch_addr         (fetch_addr),
      .fetch_beats        (fetch_beats),
      .fetch_last         (fetch_last_ctx),
      .fetch_desc_idx     (fetch_desc_idx),
      .fetch_busy         (fetch_busy)
  );

  // --------------------------------------------------------------------------
  // Tag accounting
  // --------------------------------------------------------------------------
  logic          [  RD_TAGS-1:0] rd_tag_valid;
  logic          [  WR_TAGS-1:0] wr_tag_valid;
  logic          [ ReadTagW-1:0] rd_alloc_tag;
  logic          [WriteTagW-1:0] wr_alloc_tag;
  logic          [ RdCountW-1:0] rd_used_q;
  logic          [ RdCountW-1:0] rd_low_used_q;
  logic                          rd_low_done;
  logic          [ WrCountW-1:0] wr_used_q;
  logic          [ WrCountW-1:0] wr_low_used_q;
  logic                          rd_ok_high;
  logic                          rd_ok_low;
  logic                          wr_ok_high;
  logic                          wr_ok_low;
  logic          [ WrCountW-1:0] wr_low_sendable;
  logic                          wr_low_free;
  logic                          wr_low_limited_free;
  logic          [  NUM_CTX-1:0] wr_ctx_room;
  logic          [    WrSlotW:0] wr_low_held;
  logic                          wr_free_valid;
  // Records below are read only in part
  /* verilator lint_off UNUSEDSIGNAL */
  scn_dma_free_t                 wr_free;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          rd_alloc;
  logic                          rd_alloc_low;
  logic                          wr_alloc;
  logic                          wr_alloc_low;

  always_comb begin
    rd_alloc_tag = '0;
    for (int t = int'(RD_TAGS) - 1; t >= 0; t--) begin
      if (~rd_tag_valid[t]) begin
        rd_alloc_tag = ReadTagW'(t);
      end
    end
    wr_alloc_tag = '0;
    for (int t = int'(WR_TAGS) - 1; t >= 0; t--) begin
      if (~wr_tag_valid[t]) begin
        wr_alloc_tag = WriteTagW'(t);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_used_q     <= '0;
      rd_low_used_q <= '0;
      wr_used_q     <= '0;
      wr_low_used_q <= '0;
    end else begin
      rd_used_q <= rd_used_q + RdCountW'(rd_alloc) - RdCountW'(rd_free_valid);
      rd_low_used_q <= rd_low_used_q + RdCountW'(rd_alloc & rd_alloc_low) - RdCountW'(rd_low_done);
      wr_used_q <= wr_used_q + WrCountW'(wr_alloc) - WrCountW'(wr_free_valid);
      wr_low_used_q <= wr_low_used_q + WrCountW'(wr_alloc & wr_alloc_low) -
                       WrCountW'(wr_free_valid & wr_free.low_class);
    end
  end

  // Two read tags stay reserved for high-priority contexts while any is
  // enabled, and the low class is capped by the global limits
  assign rd_ok_high = (rd_used_q < RdCountW'(RD_TAGS));
  assign rd_ok_low  = rd_ok_high &
                      (~any_high_q | ((rd_low_used_q < lp_read_tags_q) &
                                      (rd_used_q < RdCountW'(RD_TAGS - ReservedHpTags))));
  assign wr_ok_high = (wr_used_q < WrCountW'(WR_TAGS));

  // The write limit itself is applied at the write address. A low-priority
  // store enters a write buffer while the low-priority writes that are
  // buffered or open, less those held for tokens, are below the limit, so
  // the buffers take no more than can send.
  assign wr_low_sendable = wr_low_used_q - WrCountW'(wr_low_held);
  assign wr_ok_low = wr_ok_high & wr_low_free & (~any_high_q | (wr_low_sendable < lp_write_tags_q));

  // --------------------------------------------------------------------------
  // Burst issue
  // --------------------------------------------------------------------------
  logic           [   NUM_CTX-1:0] fetch_ready;
  logic           [   NUM_CTX-1:0] burst_ready;
  logic           [   NUM_CTX-1:0] burst_issue;
  logic                            wr_slot_free;
  logic                            wr_limited_free;
  logic                            wr_charge_valid;
  logic           [      CtxW-1:0] wr_charge_ctx;
  logic           [BeatCountW-1:0] wr_charge_beats;
  logic           [   NUM_CTX-1:0] token_negative;
  logic           [   NUM_CTX-1:0] token_unlimited;
  scn_dma_rtag_t                   rd_alloc_entry;
  scn_dma_store_t                  wr_issue;

  scn_dma_issue #(
      .NUM_CTX(NUM_CTX)
  ) u_issue (
      .clk                (clk),
      .rst_n              (rst_n),
      .host_all_ctx_cfg   (host_all_ctx_cfg),
      .fault_all_stop     (fault_all_stop),
      .fault_all_clear    (fault_all_clear),
      .halted             (halted),
      .fetch_pending      (fetch_pending),
      .fetch_window_ok    (fetch_window_ok),
      .fetch_addr         (fetch_addr),
      .fetch_beats        (fetch_beats),
      .fetch_last         (fetch_last_ctx),
      .fetch_desc_idx     (fetch_desc_idx),
      .head_valid         (head_valid),
      .head               (head),
      .rd_ok_high         (rd_ok_high),
      .rd_ok_low          (rd_ok_low),
      .wr_ok_high         (wr_ok_high),
      .wr_ok_low          (wr_ok_low),
      .wr_slot_free       (wr_slot_free),
      .wr_limited_free    (wr_limited_free),
      .wr_low_limited_free(wr_low_limited_free),
      .wr_ctx_room        (wr_ctx_room),
      .rd_alloc_tag       (rd_alloc_tag),
      .wr_alloc_tag       (wr_alloc_tag),
      .wr_charge_valid    (wr_charge_valid),
      .wr_charge_ctx      (wr_charge_ctx),
      .wr_charge_beats    (wr_charge_beats),
      .token_negative     (token_negative),
      .token_unlimited    (token_unlimited),
      .fetch_ready        (fetch_ready),
      .burst_ready        (burst_ready),
      .fetch_issue        (fetch_issue),
      .burst_issue        (burst_issue),
      .rd_alloc           (rd_alloc),
      .rd_alloc_low       (rd_alloc_low),
      .rd_alloc_entry     (rd_alloc_entry),
      .wr_alloc           (wr_alloc),
      .wr_alloc_low       (wr_alloc_low),
      .wr_issue           (wr_issue),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (m_axi_arready),
      .m_axi_arid         (m_axi_arid),
      .m_axi_araddr       (m_axi_araddr),
      .m_axi_arlen        (m_axi_arlen),
      .m_axi_aruser       (m_axi_aruser)
  );

  assign m_axi_arsize  = BeatSize;
  assign m_axi_arburst = BurstIncr;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = CacheValue;
  assign m_axi_arprot  = ProtValue;
  assign m_axi_awsize  = BeatSize;
  assign m_axi_awburst = BurstIncr;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = CacheValue;
  assign m_axi_awprot  = ProtValue;

  // --------------------------------------------------------------------------
  // Window faults
  // --------------------------------------------------------------------------
  logic                                   window_fault_valid;
  scn_fault_t                             window_fault;
  logic                                   window_fault_ready;
  logic       [NUM_CTX-1:0]               burst_fault;
  logic       [NUM_CTX-1:0]               head_window_ok;
  logic       [NUM_CTX-1:0][RingIdxW-1:0] head_desc_idx;
  logic       [NUM_CTX-1:0][MemAddrW-1:0] head_mem_addr;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_head_fields
    assign head_window_ok[c] = head[c].window_ok;
    assign head_desc_idx[c]  = head[c].desc_idx;
    assign head_mem_addr[c]  = head[c].mem_addr;
  end

  scn_dma_wfault #(
      .NUM_CTX(NUM_CTX)
  ) u_wfault (
      .clk               (clk),
      .rst_n             (rst_n),
      .fault_all_stop    (fault_all_stop),
      .fault_all_clear   (fault_all_clear),
      .head_valid        (head_valid),
      .head_window_ok    (head_window_ok),
      .head_desc_idx     (head_desc_idx),
      .head_mem_addr     (head_mem_addr),
      .fetch_pending     (fetch_pending),
      .fetch_window_ok   (fetch_window_ok),
      .fetch_addr        (fetch_addr),
      .fetch_desc_idx    (fetch_desc_idx),
      .window_fault_ready(window_fault_ready),
      .window_fault_valid(window_fault_valid),
      .window_fault      (window_fault),
      .fetch_fault       (fetch_fault),
      .burst_fault       (burst_fault),
      .halted            (halted)
  );

  // Queue pops: issue, window fault or a stopped context
  always_comb begin
    for (int c = 0; c < int'(NUM_CTX); c++) begin
      head_drop[c] = head_valid[c] & (burst_fault[c] | fault_all_stop[c]);
      head_pop[c]  = burst_issue[c] | head_drop[c];
    end
  end

  // --------------------------------------------------------------------------
  // Read and write paths
  // --------------------------------------------------------------------------
  logic                        rd_fault_pending;
  logic                        rd_fault_valid;
  scn_fault_t                  rd_fault;
  logic                        rd_fault_ready;
  logic                        rd_error_valid;
  logic       [   DmaJobW-1:0] rd_error_job;
  logic       [   NUM_CTX-1:0] rd_busy;
  logic       [  NUM_JOBS-1:0] job_words_busy;
  logic                        read_bytes_valid;
  logic       [      CtxW-1:0] read_bytes_ctx;
  logic       [ByteCountW-1:0] read_bytes;
  logic                        wr_fault_valid;
  scn_fault_t                  wr_fault;
  logic                        wr_fault_ready;
  logic                        wr_error_valid;
  logic       [   DmaJobW-1:0] wr_error_job;
  logic       [   NUM_CTX-1:0] wr_busy;

  scn_dma_rd #(
      .NUM_CTX(NUM_CTX),
      .RD_TAGS(RD_TAGS)
  ) u_rd (
      .clk                  (clk),
      .rst_n                (rst_n),
      .alloc_valid          (rd_alloc),
      .alloc_tag            (rd_alloc_tag[ReadTagIndexW-1:0]),
      .alloc_entry          (rd_alloc_entry),
      .stop                 (fault_all_stop),
      .m_axi_rvalid         (m_axi_rvalid),
      .m_axi_rready         (m_axi_rready),
      .m_axi_rid            (m_axi_rid),
      .m_axi_rdata          (m_axi_rdata),
      .m_axi_rresp          (m_axi_rresp),
      .m_axi_rlast          (m_axi_rlast),
      .dma_spad_wr_req_valid(dma_spad_wr_req_valid),
      .dma_spad_wr_req      (dma_spad_wr_req),
      .spad_dma_wr_req_ready(spad_dma_wr_req_ready),
      .dma_cmd_fetch_valid  (dma_cmd_fetch_valid),
      .dma_cmd_fetch        (dma_cmd_fetch),
      .read_bytes_valid     (read_bytes_valid),
      .read_bytes_ctx       (read_bytes_ctx),
      .read_bytes           (read_bytes),
      .fault_pending        (rd_fault_pending),
      .fault_valid          (rd_fault_valid),
      .fault                (rd_fault),
      .fault_ready          (rd_fault_ready),
      .error_valid          (rd_error_valid),
      .error_job            (rd_error_job),
      .tag_valid            (rd_tag_valid),
      .free_valid           (rd_free_valid),
      .free                 (rd_free),
      .low_done_valid       (rd_low_done),
      .ctx_busy             (rd_busy),
      .job_words_busy       (job_words_busy)
  );

  scn_dma_wr #(
      .NUM_CTX   (NUM_CTX),
      .WR_TAGS   (WR_TAGS),
      .RESP_DEPTH(RESP_DEPTH)
  ) u_wr (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .issue_valid            (wr_alloc),
      .issue                  (wr_issue),
      .slot_free              (wr_slot_free),
      .limited_slot_free      (wr_limited_free),
      .ctx_room               (wr_ctx_room),
      .low_slot_free          (wr_low_free),
      .low_limited_slot_free  (wr_low_limited_free),
      .low_held_count         (wr_low_held),
      .any_high               (any_high_q),
      .lp_write_tags          (lp_write_tags_q),
      .stop                   (fault_all_stop),
      .token_negative         (token_negative),
      .token_unlimited        (token_unlimited),
      .charge_valid           (wr_charge_valid),
      .charge_ctx             (wr_charge_ctx),
      .charge_beats           (wr_charge_beats),
      .dma_spad_rd_req_valid  (dma_spad_rd_req_valid),
      .dma_spad_rd_req        (dma_spad_rd_req),
      .spad_dma_rd_req_ready  (spad_dma_rd_req_ready),
      .spad_dma_rd_rdata_valid(spad_dma_rd_rdata_valid),
      .spad_dma_rd_rdata      (spad_dma_rd_rdata),
      .m_axi_awvalid          (m_axi_awvalid),
      .m_axi_awready          (m_axi_awready),
      .m_axi_awid             (m_axi_awid),
      .m_axi_awaddr           (m_axi_awaddr),
      .m_axi_awlen            (m_axi_awlen),
      .m_axi_awuser           (m_axi_awuser),
      .m_axi_wvalid           (m_axi_wvalid),
      .m_axi_wready           (m_axi_wready),
      .m_axi_wdata            (m_axi_wdata),
      .m_axi_wstrb            (m_axi_wstrb),
      .m_axi_wlast            (m_axi_wlast),
      .m_axi_bvalid           (m_axi_bvalid),
      .m_axi_bready           (m_axi_bready),
      .m_axi_bid              (m_axi_bid),
      .m_axi_bresp            (m_axi_bresp),
      .write_bytes_valid      (dma_fault_write_bytes_valid),
      .write_bytes_ctx        (dma_fault_write_bytes_ctx),
      .write_bytes            (dma_fault_write_bytes),
      .fault_valid            (wr_fault_valid),
      .fault                  (wr_fault),
      .fault_ready            (wr_fault_ready),
      .error_valid            (wr_error_valid),
      .error_job              (wr_error_job),
      .tag_valid              (wr_tag_valid),
      .free_valid             (wr_free_valid),
      .free                   (wr_free),
      .ctx_busy               (wr_busy)
  );

  assign dma_fault_read_bytes_valid = read_bytes_valid;
  assign dma_fault_read_bytes_ctx   = read_bytes_ctx;
  assign dma_fault_read_bytes       = read_bytes;

  // --------------------------------------------------------------------------
  // Bus error report
  // --------------------------------------------------------------------------
  // One register holds the bus error of either path. A read beat is never
  // held for it, so a write response with a bus error waits while a read
  // beat with one is pending, also when that beat waits for the scratchpad.
  logic       berr_valid_q;
  scn_fault_t berr_q;
  logic       berr_take_rd;
  logic       berr_take_wr;

  assign rd_fault_ready = 1'b1;
  assign wr_fault_ready = ~rd_fault_pending;
  assign berr_take_rd   = rd_fault_valid;
  assign berr_take_wr   = wr_fault_valid & wr_fault_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      berr_valid_q <= 1'b0;
    end else begin
      berr_valid_q <= berr_take_rd | berr_take_wr;
    end
  end

  always_ff @(posedge clk) begin
    if (berr_take_rd) begin
      berr_q <= rd_fault;
    end else if (berr_take_wr) begin
      berr_q <= wr_fault;
    end
  end

  // --------------------------------------------------------------------------
  // Fault port
  // --------------------------------------------------------------------------
  logic       fault_out_valid_q;
  scn_fault_t fault_out_q;

  assign window_fault_ready = ~berr_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_out_valid_q <= 1'b0;
    end else begin
      fault_out_valid_q <= berr_valid_q | window_fault_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (berr_valid_q) begin
      fault_out_q <= berr_q;
    end else if (window_fault_valid) begin
      fault_out_q <= window_fault;
    end
  end

  assign dma_fault_valid = fault_out_valid_q;
  assign dma_fault       = fault_out_q;

  // --------------------------------------------------------------------------
  // Job completion
  // --------------------------------------------------------------------------
  logic [NUM_CTX-1:0][DmaJobW-1:0] head_job;

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_head_job
    assign head_job[c] = head[c].job;
  end

  scn_dma_done #(
      .NUM_CTX(NUM_CTX)
  ) u_done (
      .clk               (clk),
      .rst_n             (rst_n),
      .fault_all_stop    (fault_all_stop),
      .fault_all_clear   (fault_all_clear),
      .job_in_start      (job_in_start),
      .job_in_entry      (job_in_entry),
      .job_in_desc_idx   (job_in_q.desc_idx),
      .push_valid        (push_valid),
      .push_job          (push_job),
      .gen_end_valid     (gen_end_valid),
      .gen_end_job       (gen_end_job),
      .head_drop         (head_drop),
      .burst_fault       (burst_fault),
      .head_job          (head_job),
      .rd_free_valid     (rd_free_valid),
      .rd_free_fetch     (rd_free.fetch),
      .rd_free_job       (rd_free.job),
      .wr_free_valid     (wr_free_valid),
      .wr_free_job       (wr_free.job),
      .rd_error_valid    (rd_error_valid),
      .rd_error_job      (rd_error_job),
      .wr_error_valid    (wr_error_valid),
      .wr_error_job      (wr_error_job),
      .job_words_busy    (job_words_busy),
      .entry_valid       (entry_valid),
      .dma_cmd_done_valid(dma_cmd_done_valid),
      .dma_cmd_done      (dma_cmd_done)
  );

  // --------------------------------------------------------------------------
  // Context status
  // --------------------------------------------------------------------------
  logic [NUM_CTX-1:0] slot_free_q;
  logic [NUM_CTX-1:0] busy_q;
  logic [NUM_CTX-1:0] wait_q;
  logic [NUM_CTX-1:0] slot_free_d;
  logic [NUM_CTX-1:0] busy_d;
  logic [NUM_CTX-1:0] wait_d;

  always_comb begin
    for (int c = 0; c < int'(NUM_CTX); c++) begin
      logic [JobIndexW-1:0] next_entry;
      logic                 intake_here;
      next_entry = {CtxIndexW'(c), job_slot_q[c]};
      intake_here    = (job_in_valid_q & (job_in_q.ctx == CtxW'(c))) |
                       (job_in_accept & (cmd_dma_job.ctx == CtxW'(c)));
      slot_free_d[c] = walker_idle[c] & ~entry_valid[next_entry] & ~fault_all_stop[c] &
                       ~intake_here;
      busy_d[c]      = walker_busy[c] | (entry_valid[2*c+:JobsPerCtx] != '0) |
                       fetch_busy[c] | intake_here |
                       rd_busy[c] | wr_busy[c] |
                       (window_fault_valid & (window_fault.ctx == CtxW'(c)));
      wait_d[c] = (burst_ready[c] & ~burst_issue[c]) | (fetch_ready[c] & ~fetch_issue[c]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_free_q <= '0;
      busy_q      <= '0;
      wait_q      <= '0;
    end else begin
      slot_free_q <= slot_free_d;
      busy_q      <= busy_d;
      wait_q      <= wait_d;
    end
  end

  assign dma_cmd_slot_free = slot_free_q;
  assign dma_fault_busy    = busy_q;
  assign dma_sched_wait    = wait_q;

endmodule
