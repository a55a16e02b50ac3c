// ============================================================================
// scn_dma_wr_formal_top.sv
// Write response and order proof harness of the DMA store path
// ============================================================================

module scn_dma_wr_formal_top
  import scn_pkg::*;
  import scn_dma_pkg::*;
#(
    parameter int unsigned B_BOUND = 3
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  issue_valid,
    input logic [           1:0] issue_tag,
    input logic                  issue_ctx,
    input logic [           1:0] issue_job,
    input logic                  issue_low_class,
    input logic [           1:0] issue_stream_id,
    input logic                  issue_two_beats,
    input logic [    NumCtx-1:0] stop,
    input logic [    NumCtx-1:0] token_negative,
    input logic [    NumCtx-1:0] token_unlimited,
    input logic [DmaRdLanes-1:0] spad_dma_rd_req_ready,
    input logic                  m_axi_awready,
    input logic                  m_axi_wready,
    input logic                  m_axi_bvalid,
    input logic [           1:0] m_axi_bid_used,
    input logic [           1:0] m_axi_bresp,
    input logic                  fault_ready
);

  localparam int unsigned AgeW = 4;

  // ----------------------------------------------------------------------------
  // Start in reset
  // ----------------------------------------------------------------------------

  // The initial value exists only in the proof harness
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // ----------------------------------------------------------------------------
  // Bursts at small size
  // ----------------------------------------------------------------------------

  // Four tags, two contexts and whole bursts of one or two beats at address
  // zero. Fields that no response property reads are tied, so their state
  // drops out of the model.
  scn_dma_store_t             issue;
  logic           [MemIdW-1:0] m_axi_bid;

  always_comb begin
    issue           = '0;
    issue.tag       = WriteTagW'(issue_tag);
    issue.ctx       = CtxW'(issue_ctx);
    issue.job       = DmaJobW'(issue_job);
    issue.low_class = issue_low_class;
    issue.stream_id = StreamIdW'(issue_stream_id);
    issue.beats     = issue_two_beats ? BeatCountW'(2) : BeatCountW'(1);
    issue.len       = issue_two_beats ? BurstLenW'(128) : BurstLenW'(64);
    issue.last_end  = BeatEndW'(64);
  end

  assign m_axi_bid = MemIdW'(m_axi_bid_used);

  // ----------------------------------------------------------------------------
  // Store path
  // ----------------------------------------------------------------------------

  logic                                                slot_free;
  logic           [  DmaRdLanes-1:0]                   dma_spad_rd_req_valid;
  scn_spad_req_t  [  DmaRdLanes-1:0]                   dma_spad_rd_req;
  logic           [  DmaRdLanes-1:0]                   spad_dma_rd_rdata_valid;
  logic                                                m_axi_awvalid;
  logic           [      MemIdW-1:0]                   m_axi_awid;
  logic           [    MemAddrW-1:0]                   m_axi_awaddr;
  logic           [     MemLenW-1:0]                   m_axi_awlen;
  logic           [   StreamIdW-1:0]                   m_axi_awuser;
  logic                                                m_axi_wvalid;
  logic           [    MemDataW-1:0]                   m_axi_wdata;
  logic           [    MemStrbW-1:0]                   m_axi_wstrb;
  logic                                                m_axi_wlast;
  logic                                                m_axi_bready;
  logic                                                write_bytes_valid;
  logic           [        CtxW-1:0]                   write_bytes_ctx;
  logic           [  ByteCountW-1:0]                   write_bytes;
  logic                                                fault_valid;
  scn_fault_t                                          fault;
  logic                                                error_valid;
  logic           [     DmaJobW-1:0]                   error_job;
  logic           [NumWriteTags-1:0]                   tag_valid;
  logic                                                free_valid;
  scn_dma_free_t                                       free;
  logic           [      NumCtx-1:0]                   ctx_busy;
  logic                                                charge_valid;
  logic           [        CtxW-1:0]                   charge_ctx;
  logic           [  BeatCountW-1:0]                   charge_beats;

  scn_dma_wr u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .issue_valid            (issue_valid),
      .issue                  (issue),
      .slot_free              (slot_free),
      .stop                   (stop),
      .token_negative         (token_negative),
      .token_unlimited        (token_unlimited),
      .charge_valid           (charge_valid),
      .charge_ctx             (charge_ctx),
      .charge_beats           (charge_beats),
      .dma_spad_rd_req_valid  (dma_spad_rd_req_valid),
      .dma_spad_rd_req        (dma_spad_rd_req),
      .spad_dma_rd_req_ready  (spad_dma_rd_req_ready),
      .spad_dma_rd_rdata_valid(spad_dma_rd_rdata_valid),
      .spad_dma_rd_rdata      ('0),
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
      .write_bytes_valid      (write_bytes_valid),
      .write_bytes_ctx        (write_bytes_ctx),
      .write_bytes            (write_bytes),
      .fault_valid            (fault_valid),
      .fault                  (fault),
      .fault_ready            (fault_ready),
      .error_valid            (error_valid),
      .error_job              (error_job),
      .tag_valid              (tag_valid),
      .free_valid             (free_valid),
      .free                   (free),
      .ctx_busy               (ctx_busy)
  );

  // ----------------------------------------------------------------------------
  // Scratchpad model
  // ----------------------------------------------------------------------------

  // Every granted read returns SpadRdLatency cycles later
  logic [SpadRdLatency-1:0][DmaRdLanes-1:0] spad_pipe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_pipe_q <= '0;
    end else begin
      spad_pipe_q <= {
        spad_pipe_q[SpadRdLatency-2:0], dma_spad_rd_req_valid & spad_dma_rd_req_ready
      };
    end
  end

  assign spad_dma_rd_rdata_valid = spad_pipe_q[SpadRdLatency-1];

  // ----------------------------------------------------------------------------
  // Burst records
  // ----------------------------------------------------------------------------

  // Filled at issue from the issue port, and at AW and B from the AXI ports.
  // Cycles in which the fault port stalls are not counted in the age.
  logic [NumWriteTags-1:0]                open_q;
  logic [NumWriteTags-1:0]                aw_done_q;
  logic [NumWriteTags-1:0]                b_done_q;
  logic [NumWriteTags-1:0]                b_error_q;
  logic [NumWriteTags-1:0][     CtxW-1:0] ctx_q;
  logic [NumWriteTags-1:0][  DmaJobW-1:0] job_q;
  logic [NumWriteTags-1:0]                low_class_q;
  logic [NumWriteTags-1:0][StreamIdW-1:0] stream_q;
  logic [NumWriteTags-1:0][     AgeW-1:0] b_age_q;
  logic [NumWriteTags-1:0]                fell;
  logic [NumWriteTags-1:0]                tag_valid_q;
  logic                                   free_valid_q;
  scn_dma_free_t                          free_q;
  logic [      NumCtx-1:0]                stop_q;
  logic                                   fault_taken_q;
  scn_fault_t                             fault_info_q;
  logic                                   error_valid_q;
  logic [     DmaJobW-1:0]                error_job_q;
  logic                                   aw_fire;
  logic                                   b_fire;
  logic [   WriteTagW-1:0]                aw_tag;
  logic [   WriteTagW-1:0]                b_tag;

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign b_fire  = m_axi_bvalid && m_axi_bready;
  assign aw_tag  = WriteTagW'(m_axi_awid);
  assign b_tag   = WriteTagW'(m_axi_bid);

  // A tag falls in the cycle after its close
  assign fell    = tag_valid_q & ~tag_valid;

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
      for (int t = 0; t < int'(NumWriteTags); t++) begin
        if (open_q[t] && b_done_q[t] && !(fault_valid && !fault_ready) &&
            (b_age_q[t] != '1)) begin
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
  // Environment
  // ----------------------------------------------------------------------------

  // The engine issues to free tags and slots. The memory answers each issued
  // AW with one B and holds B while BREADY is low.
  logic              b_hold_q;
  logic [MemIdW-1:0] b_id_q;
  logic [       1:0] b_resp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_hold_q <= 1'b0;
      b_id_q   <= '0;
      b_resp_q <= '0;
    end else begin
      b_hold_q <= m_axi_bvalid && !m_axi_bready;
      b_id_q   <= m_axi_bid;
      b_resp_q <= m_axi_bresp;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!issue_valid || (slot_free && !tag_valid[issue.tag]));
      assume (!m_axi_bvalid || ((m_axi_bid < MemIdW'(NumWriteTags)) && open_q[b_tag] &&
                                aw_done_q[b_tag] && !b_done_q[b_tag]));
      assume (!b_hold_q || (m_axi_bvalid && (m_axi_bid == b_id_q) && (m_axi_bresp == b_resp_q)));
    end else begin
      assume (!issue_valid);
      assume (!m_axi_bvalid);
    end
  end

  // ----------------------------------------------------------------------------
  // Response properties
  // ----------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_tag_table : assert (tag_valid == (open_q & ~fell));
      a_close_once : assert (32'($countones(fell)) == 32'(free_valid_q));
      a_aw_open :
      assert (!m_axi_awvalid || ((m_axi_awid < MemIdW'(NumWriteTags)) && open_q[aw_tag] &&
                                 !aw_done_q[aw_tag] && (m_axi_awuser == stream_q[aw_tag])));
    end
  end

  for (genvar t = 0; t < NumWriteTags; t++) begin : g_tag
    always_ff @(posedge clk) begin
      if (rst_n) begin
        a_close_record :
        assert (!fell[t] || ((free_q.ctx == ctx_q[t]) && (free_q.job == job_q[t]) &&
                             (free_q.low_class == low_class_q[t]) && !free_q.fetch));
        a_close_cause :
        assert (!fell[t] || b_done_q[t] || (!aw_done_q[t] && stop_q[ctx_q[t]]));
        a_close_error :
        assert (!fell[t] || !b_done_q[t] || (error_valid_q == b_error_q[t]));
        a_error_job :
        assert (!fell[t] || !b_done_q[t] || !b_error_q[t] || (error_job_q == job_q[t]));
        a_fault_ctx :
        assert (!fell[t] || !b_done_q[t] || !b_error_q[t] || stop_q[ctx_q[t]] ||
                (fault_taken_q && (fault_info_q.ctx == ctx_q[t]) &&
                 (fault_info_q.unit == UNIT_DMA)));
        a_b_bound : assert (!open_q[t] || !b_done_q[t] || (b_age_q[t] <= AgeW'(B_BOUND)));
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Store path state
  // ----------------------------------------------------------------------------

  // These invariants name the tag table, the B skid buffer and the slot pool
  // inside scn_dma_wr. They only let induction discard unreachable states.
  // The properties above read the ports alone.
  localparam int unsigned BeatW = MemIdW + 2;

  logic                 skid_main_valid;
  logic                 skid_spare_valid;
  logic [WriteTagW-1:0] skid_main_tag;
  logic [WriteTagW-1:0] skid_spare_tag;
  logic                 skid_main_error;
  logic                 skid_spare_error;

  assign skid_main_valid  = u_dut.u_resp.u_b_skid.main_valid_q;
  assign skid_spare_valid = u_dut.u_resp.u_b_skid.skid_valid_q;
  assign skid_main_tag    = WriteTagW'(u_dut.u_resp.u_b_skid.main_data_q[BeatW-1:2]);
  assign skid_spare_tag   = WriteTagW'(u_dut.u_resp.u_b_skid.skid_data_q[BeatW-1:2]);
  assign skid_main_error  = u_dut.u_resp.u_b_skid.main_data_q[1];
  assign skid_spare_error = u_dut.u_resp.u_b_skid.skid_data_q[1];

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_skid_main :
      assert (!skid_main_valid || ((u_dut.u_resp.u_b_skid.main_data_q[BeatW-1:2] < MemIdW'(4)) &&
                                   open_q[skid_main_tag] && tag_valid[skid_main_tag] &&
                                   b_done_q[skid_main_tag] &&
                                   (skid_main_error == b_error_q[skid_main_tag]) &&
                                   (b_age_q[skid_main_tag] <= AgeW'(2))));
      a_skid_spare :
      assert (!skid_spare_valid || (skid_main_valid &&
                                    (u_dut.u_resp.u_b_skid.skid_data_q[BeatW-1:2] < MemIdW'(4)) &&
                                    (skid_spare_tag != skid_main_tag) && open_q[skid_spare_tag] &&
                                    tag_valid[skid_spare_tag] && b_done_q[skid_spare_tag] &&
                                    (skid_spare_error == b_error_q[skid_spare_tag]) &&
                                    (b_age_q[skid_spare_tag] <= AgeW'(1))));
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_aw_slot :
      assert (!m_axi_awvalid || (u_dut.slot_valid_q[u_dut.aw_out_slot_q] &&
                                 u_dut.slot_aw_q[u_dut.aw_out_slot_q] &&
                                 !u_dut.slot_aw_accepted_q[u_dut.aw_out_slot_q] &&
                                 (u_dut.slot_q[u_dut.aw_out_slot_q].burst.tag == aw_tag) &&
                                 (u_dut.slot_q[u_dut.aw_out_slot_q].burst.stream_id ==
                                  m_axi_awuser)));
    end
  end

  for (genvar t = 0; t < NumWriteTags; t++) begin : g_tag_state
    always_ff @(posedge clk) begin
      if (rst_n) begin
        a_unused_tag : assert ((t < 4) || (!open_q[t] && !tag_valid[t]));
        a_record :
        assert (!tag_valid[t] || ((u_dut.u_resp.wtag_q[t].ctx == ctx_q[t]) &&
                                  (u_dut.u_resp.wtag_q[t].job == job_q[t]) &&
                                  (u_dut.u_resp.wtag_q[t].low_class == low_class_q[t])));
        a_b_waiting :
        assert (!tag_valid[t] || !b_done_q[t] || (skid_main_valid && (skid_main_tag == t)) ||
                (skid_spare_valid && (skid_spare_tag == t)));
        a_b_order : assert (!b_done_q[t] || aw_done_q[t]);
        a_fell_age :
        assert (!open_q[t] || tag_valid[t] || !b_done_q[t] || (b_age_q[t] <= AgeW'(3)));
      end
    end
  end

  // Slot pool: the order ring lists the valid slots not yet filled, oldest
  // first, and the W order FIFO lists the valid slots that hold an address.
  // Allocation age is a strict order over the valid slots.
  logic [WrSlots-1:0] slot_valid;
  logic [WrSlots-1:0] slot_sent;
  logic [WrSlots-1:0] slot_filled;
  logic [  WrSlotW:0] unfilled_count;
  logic [  WrSlotW:0] sent_count;
  logic [  WrSlotW:0] ring_used;
  logic [  WrSlotW:0] w_used;

  always_comb begin
    unfilled_count = '0;
    sent_count = '0;
    for (int x = 0; x < int'(WrSlots); x++) begin
      slot_valid[x] = u_dut.slot_valid_q[x];
      slot_sent[x] = u_dut.slot_aw_q[x];
      slot_filled[x] = u_dut.slot_filled_q[x];
      unfilled_count = unfilled_count + (WrSlotW + 1)'(slot_valid[x] && !slot_filled[x]);
      sent_count = sent_count + (WrSlotW + 1)'(slot_valid[x] && slot_sent[x]);
    end
  end

  assign ring_used = u_dut.alloc_pos_q - u_dut.fill_pos_q;
  assign w_used    = u_dut.w_push_pos_q - u_dut.w_pop_pos_q;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_ring_count : assert (ring_used == unfilled_count);
      a_w_count : assert (w_used == sent_count);
    end
  end

  for (genvar k = 0; k < WrSlots; k++) begin : g_ring
    logic               ring_live;
    logic [WrSlotW-1:0] ring_slot;
    logic               w_live;
    logic [WrSlotW-1:0] w_slot;

    assign ring_live = ((WrSlotW + 1)'(k) < ring_used);
    assign ring_slot = u_dut.order_q[u_dut.fill_pos_q[WrSlotW-1:0]+WrSlotW'(k)];
    assign w_live    = ((WrSlotW + 1)'(k) < w_used);
    assign w_slot    = u_dut.w_order_q[u_dut.w_pop_pos_q[WrSlotW-1:0]+WrSlotW'(k)];

    always_ff @(posedge clk) begin
      if (rst_n) begin
        a_ring_entry : assert (!ring_live || (slot_valid[ring_slot] && !slot_filled[ring_slot]));
        a_w_entry : assert (!w_live || (slot_valid[w_slot] && slot_sent[w_slot]));
      end
    end

    for (genvar j = k + 1; j < WrSlots; j++) begin : g_later
      always_ff @(posedge clk) begin
        if (rst_n) begin
          a_ring_distinct :
          assert (!ring_live || !g_ring[j].ring_live || (ring_slot != g_ring[j].ring_slot));
          a_ring_age :
          assert (!g_ring[j].ring_live || u_dut.older_q[ring_slot][g_ring[j].ring_slot]);
          a_w_distinct : assert (!g_ring[j].w_live || (w_slot != g_ring[j].w_slot));
        end
      end
    end
  end

  for (genvar x = 0; x < WrSlots; x++) begin : g_age
    always_ff @(posedge clk) begin
      if (rst_n) begin
        a_slot_flags :
        assert (!slot_valid[x] || ((!slot_sent[x] || slot_filled[x]) &&
                                   (!u_dut.slot_aw_accepted_q[x] || slot_sent[x])));
      end
    end

    for (genvar y = 0; y < WrSlots; y++) begin : g_pair
      if (x != y) begin : g_other
        always_ff @(posedge clk) begin
          if (rst_n) begin
            a_age_strict :
            assert (!slot_valid[x] || !slot_valid[y] ||
                    (u_dut.older_q[x][y] != u_dut.older_q[y][x]));
          end
        end

        for (genvar z = 0; z < WrSlots; z++) begin : g_third
          if ((z != x) && (z != y)) begin : g_other
            always_ff @(posedge clk) begin
              if (rst_n) begin
                a_age_order :
                assert (!slot_valid[x] || !slot_valid[y] || !slot_valid[z] ||
                        !u_dut.older_q[x][y] || !u_dut.older_q[y][z] || u_dut.older_q[x][z]);
              end
            end
          end
        end
      end
    end
  end

  for (genvar x = 0; x < WrSlots; x++) begin : g_slot_state
    logic [WriteTagW-1:0] tag;
    logic                 unsent;

    assign tag = u_dut.slot_q[x].burst.tag;
    assign unsent = u_dut.slot_valid_q[x] && !u_dut.slot_aw_q[x];

    always_ff @(posedge clk) begin
      if (rst_n) begin
        a_slot_tag :
        assert (!unsent || ((tag < WriteTagW'(4)) && open_q[tag] && tag_valid[tag] &&
                            !aw_done_q[tag] && !b_done_q[tag] &&
                            (u_dut.slot_q[x].burst.ctx == ctx_q[tag]) &&
                            (u_dut.slot_q[x].burst.stream_id == stream_q[tag])));
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n) begin
        a_slot_aw_out :
        assert (!u_dut.slot_valid_q[x] || !u_dut.slot_aw_q[x] || u_dut.slot_aw_accepted_q[x] ||
                (m_axi_awvalid && (u_dut.aw_out_slot_q == WrSlotW'(x))));
        a_slot_aw_other : assert (!unsent || !m_axi_awvalid || (tag != aw_tag));
      end
    end

    for (genvar y = x + 1; y < WrSlots; y++) begin : g_pair
      always_ff @(posedge clk) begin
        if (rst_n) begin
          a_slot_unique :
          assert (!unsent || !u_dut.slot_valid_q[y] || u_dut.slot_aw_q[y] ||
                  (u_dut.slot_q[y].burst.tag != tag));
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Address and data order
  // ----------------------------------------------------------------------------

  // These properties read the slots of scn_dma_wr. A context is held for
  // tokens while it is limited and its bucket is negative or it issued a
  // write address in either of the last two cycles. A filled slot that is
  // neither stopped nor held sends whenever the address stage allows,
  // addresses of one context leave oldest first, and write data follows the
  // order of the addresses.
  logic [      1:0]           recent_valid_q;
  logic [      1:0][CtxW-1:0] recent_ctx_q;
  logic [ NumCtx-1:0]           held;
  logic [WrSlots-1:0]           sendable;
  logic [WrSlots-1:0]           aw_before_q    [WrSlots];
  logic [   CtxW-1:0]           aw_ctx;

  assign aw_ctx = u_dut.slot_q[u_dut.aw_slot_index].burst.ctx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_valid_q <= '0;
      recent_ctx_q   <= '0;
      for (int x = 0; x < int'(WrSlots); x++) begin
        aw_before_q[x] <= '0;
      end
    end else begin
      recent_valid_q <= {recent_valid_q[0], u_dut.aw_issue};
      recent_ctx_q   <= {recent_ctx_q[0], aw_ctx};
      if (u_dut.aw_issue) begin
        for (int x = 0; x < int'(WrSlots); x++) begin
          if (WrSlotW'(x) == u_dut.aw_slot_index) begin
            aw_before_q[x] <= '0;
          end else begin
            aw_before_q[x][u_dut.aw_slot_index] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < int'(NumCtx); c++) begin
      held[c] = !token_unlimited[c] &&
                (token_negative[c] || (recent_valid_q[0] && (recent_ctx_q[0] == CtxW'(c))) ||
                 (recent_valid_q[1] && (recent_ctx_q[1] == CtxW'(c))));
    end
    for (int x = 0; x < int'(WrSlots); x++) begin
      sendable[x] = u_dut.slot_valid_q[x] && u_dut.slot_filled_q[x] && !u_dut.slot_aw_q[x] &&
                    !stop[u_dut.slot_q[x].burst.ctx] && !held[u_dut.slot_q[x].burst.ctx];
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_aw_pass :
      assert (!((sendable != '0) && (!m_axi_awvalid || m_axi_awready) &&
                (u_dut.aw_open_q <= 2'd1)) || u_dut.aw_issue);
      a_aw_sendable : assert (!u_dut.aw_issue || sendable[u_dut.aw_slot_index]);
    end
  end

  for (genvar x = 0; x < WrSlots; x++) begin : g_order
    always_ff @(posedge clk) begin
      if (rst_n) begin
        a_aw_first :
        assert (!u_dut.aw_issue || (WrSlotW'(x) == u_dut.aw_slot_index) ||
                !u_dut.slot_valid_q[x] || !u_dut.slot_filled_q[x] || u_dut.slot_aw_q[x] ||
                (u_dut.slot_q[x].burst.ctx != aw_ctx) || !u_dut.older_q[x][u_dut.aw_slot_index]);
        a_w_first :
        assert (!u_dut.w_read || (WrSlotW'(x) == u_dut.w_slot_index) ||
                !u_dut.slot_valid_q[x] || !u_dut.slot_aw_q[x] ||
                !aw_before_q[x][u_dut.w_slot_index]);
      end
    end

    for (genvar y = x + 1; y < WrSlots; y++) begin : g_later
      always_ff @(posedge clk) begin
        if (rst_n) begin
          a_w_age :
          assert (!g_ring[y].w_live || aw_before_q[g_ring[x].w_slot][g_ring[y].w_slot]);
        end
      end
    end

    for (genvar y = 0; y < WrSlots; y++) begin : g_pair
      if (x != y) begin : g_other
        always_ff @(posedge clk) begin
          if (rst_n) begin
            a_aw_before :
            assert (!u_dut.slot_valid_q[x] || !u_dut.slot_valid_q[y] || !u_dut.slot_aw_q[x] ||
                    !u_dut.slot_aw_q[y] || (aw_before_q[x][y] != aw_before_q[y][x]));
          end
        end
      end
    end
  end

endmodule
