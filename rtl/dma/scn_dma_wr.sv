// ============================================================================
// scn_dma_wr.sv
// Store path with write buffer, AW, W and B
// ============================================================================

module scn_dma_wr
  import scn_pkg::*;
  import scn_dma_pkg::*;
#(
    parameter  int unsigned NUM_CTX    = NumCtx,
    parameter  int unsigned WR_TAGS    = NumWriteTags,
    // Response entries per lane, which a layout build may halve at some
    // cost in store rate
    parameter  int unsigned RESP_DEPTH = 8,
    localparam int unsigned WrCountW   = 5,
    localparam int unsigned CtxIndexW  = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1,
    localparam int unsigned TagIndexW  = (WR_TAGS > 1) ? $clog2(WR_TAGS) : 1
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              issue_valid,
    input  scn_dma_store_t                                    issue,
    output logic                                              slot_free,
    output logic                                              limited_slot_free,
    output logic           [   NUM_CTX-1:0]                   ctx_room,
    output logic                                              low_slot_free,
    output logic                                              low_limited_slot_free,
    output logic           [     WrSlotW:0]                   low_held_count,
    // Low-priority write limit, registered in scn_dma
    input  logic                                              any_high,
    input  logic           [  WrCountW-1:0]                   lp_write_tags,
    input  logic           [   NUM_CTX-1:0]                   stop,
    // Token buckets, straight from their registers
    input  logic           [   NUM_CTX-1:0]                   token_negative,
    input  logic           [   NUM_CTX-1:0]                   token_unlimited,
    output logic                                              charge_valid,
    output logic           [      CtxW-1:0]                   charge_ctx,
    output logic           [BeatCountW-1:0]                   charge_beats,
    output logic           [DmaRdLanes-1:0]                   dma_spad_rd_req_valid,
    output scn_spad_req_t  [DmaRdLanes-1:0]                   dma_spad_rd_req,
    input  logic           [DmaRdLanes-1:0]                   spad_dma_rd_req_ready,
    input  logic           [DmaRdLanes-1:0]                   spad_dma_rd_rdata_valid,
    input  logic           [DmaRdLanes-1:0][SpadWordBits-1:0] spad_dma_rd_rdata,
    output logic                                              m_axi_awvalid,
    input  logic                                              m_axi_awready,
    output logic           [    MemIdW-1:0]                   m_axi_awid,
    output logic           [  MemAddrW-1:0]                   m_axi_awaddr,
    output logic           [   MemLenW-1:0]                   m_axi_awlen,
    output logic           [ StreamIdW-1:0]                   m_axi_awuser,
    output logic                                              m_axi_wvalid,
    input  logic                                              m_axi_wready,
    output logic           [  MemDataW-1:0]                   m_axi_wdata,
    output logic           [  MemStrbW-1:0]                   m_axi_wstrb,
    output logic                                              m_axi_wlast,
    input  logic                                              m_axi_bvalid,
    output logic                                              m_axi_bready,
    input  logic           [    MemIdW-1:0]                   m_axi_bid,
    input  logic           [           1:0]                   m_axi_bresp,
    output logic                                              write_bytes_valid,
    output logic           [      CtxW-1:0]                   write_bytes_ctx,
    output logic           [ByteCountW-1:0]                   write_bytes,
    output logic                                              fault_valid,
    output scn_fault_t                                        fault,
    input  logic                                              fault_ready,
    output logic                                              error_valid,
    output logic           [   DmaJobW-1:0]                   error_job,
    output logic           [   WR_TAGS-1:0]                   tag_valid,
    output logic                                              free_valid,
    output scn_dma_free_t                                     free,
    output logic           [   NUM_CTX-1:0]                   ctx_busy
);

  localparam int unsigned CreditW = 4;
  localparam int unsigned LaneW = 2;
  localparam int unsigned WinWords = 5;
  localparam int unsigned RelW = 8;
  localparam int unsigned BeatIdxW = 4;
  localparam int unsigned WDepth = 4;

  typedef struct packed {
    scn_dma_store_t           burst;
    logic [SpadWordAddrW-1:0] first_word;
    logic [SpadWordAddrW-1:0] last_word;
    logic [RelW-1:0]          first_rel;
    logic [RelW-1:0]          last_rel;
  } slot_t;

  typedef struct packed {
    logic [CtxW-1:0]          ctx;
    logic                     high_prio;
    logic [SpadWordAddrW-1:0] word_addr;
  } rd_req_t;

  typedef struct packed {
    logic [MemDataW-1:0]   data;
    logic [MemStrbW-1:0]   strb;
    logic                  last;
    logic [ByteCountW-1:0] bytes;
    logic [CtxW-1:0]       ctx;
  } wbeat_t;

  // --------------------------------------------------------------------------
  // Slot pool
  // --------------------------------------------------------------------------
  slot_t                 slot_q             [WrSlots];
  logic  [  WrSlots-1:0] slot_valid_q;
  logic  [  WrSlots-1:0] slot_filled_q;
  logic  [  WrSlots-1:0] slot_aw_q;
  logic  [  WrSlots-1:0] slot_aw_accepted_q;
  logic  [CtxIndexW-1:0] slot_ctx           [WrSlots];
  logic  [  WrSlotW-1:0] aw_out_slot_q;
  logic  [  WrSlotW-1:0] alloc_slot;
  logic  [  WrSlotW-1:0] req_slot_index;
  logic  [  WrSlotW-1:0] fill_slot_index;
  logic  [  WrSlotW-1:0] aw_slot_index;
  logic  [  WrSlotW-1:0] drop_slot_index;
  logic  [  WrSlotW-1:0] w_slot_index;

  /* verilator lint_off UNUSEDSIGNAL */
  logic  [SpadAddrW-1:0] issue_spad_last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [          7:0] issue_phase;
  slot_t                 issue_slot;

  assign issue_spad_last = issue.spad_addr + SpadAddrW'(issue.len) - SpadAddrW'(1);
  assign issue_phase     = 8'(issue.spad_addr[3:0]) - 8'(issue.first_offset);

  // first_rel is the window word of beat 0, counted from the first word read,
  // and lies between -4 and 0
  always_comb begin
    issue_slot.burst      = issue;
    issue_slot.first_word = issue.spad_addr[SpadAddrW-1:4];
    issue_slot.last_word  = issue_spad_last[SpadAddrW-1:4];
    issue_slot.first_rel  = RelW'($signed(issue_phase) >>> 4);
    issue_slot.last_rel   = RelW'(issue_spad_last[SpadAddrW-1:4] - issue.spad_addr[SpadAddrW-1:4]);
  end

  // A store takes the lowest free slot
  always_comb begin
    alloc_slot = '0;
    for (int s = int'(WrSlots) - 1; s >= 0; s--) begin
      if (~slot_valid_q[s]) begin
        alloc_slot = WrSlotW'(s);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      slot_q[alloc_slot] <= issue_slot;
    end
  end

  always_comb begin
    for (int s = 0; s < int'(WrSlots); s++) begin
      slot_ctx[s] = slot_q[s].burst.ctx[CtxIndexW-1:0];
    end
  end

  // --------------------------------------------------------------------------
  // Allocation order
  // --------------------------------------------------------------------------
  // The request and fill stages take slots from a ring of slot indices in
  // allocation order. Positions carry a wrap bit, so a stage is idle exactly
  // when its position equals the allocation position. Only slots that are
  // not yet filled are on the ring, so it never holds more than WrSlots.
  logic [WrSlotW-1:0] order_q[WrSlots];
  logic [WrSlotW:0] alloc_pos_q;
  logic [WrSlotW:0] req_pos_q;
  logic [WrSlotW:0] fill_pos_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < int'(WrSlots); k++) begin
        order_q[k] <= '0;
      end
      alloc_pos_q <= '0;
    end else if (issue_valid) begin
      order_q[alloc_pos_q[WrSlotW-1:0]] <= alloc_slot;
      alloc_pos_q <= alloc_pos_q + (WrSlotW + 1)'(1);
    end
  end

  assign req_slot_index  = order_q[req_pos_q[WrSlotW-1:0]];
  assign fill_slot_index = order_q[fill_pos_q[WrSlotW-1:0]];

  // older_q[s][t] is set when slot s was allocated before slot t. A new slot
  // is younger than every other, and entries of free slots are ignored.
  logic [WrSlots-1:0] older_q[WrSlots];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < int'(WrSlots); s++) begin
        older_q[s] <= '0;
      end
    end else if (issue_valid) begin
      for (int s = 0; s < int'(WrSlots); s++) begin
        if (WrSlotW'(s) == alloc_slot) begin
          older_q[s] <= '0;
        end else begin
          older_q[s][alloc_slot] <= 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Scratchpad read requests
  // --------------------------------------------------------------------------
  logic                      req_started_q;
  logic  [SpadWordAddrW-1:0] req_cur_q;
  logic  [SpadWordAddrW-1:0] req_word;
  logic  [SpadWordAddrW-3:0] req_block;
  logic                      req_active;
  logic                      req_last_block;
  logic  [   DmaRdLanes-1:0] req_want;
  logic  [   DmaRdLanes-1:0] req_fifo_ready;
  logic                      req_step;
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t                     req_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  assign req_slot       = slot_q[req_slot_index];
  assign req_active     = (req_pos_q != alloc_pos_q);
  assign req_word       = req_started_q ? req_cur_q : req_slot.first_word;
  assign req_block      = req_word[SpadWordAddrW-1:2];
  assign req_last_block = (req_block == req_slot.last_word[SpadWordAddrW-1:2]);

  always_comb begin
    for (int l = 0; l < int'(DmaRdLanes); l++) begin
      req_want[l] = req_active & (LaneW'(l) >= req_word[1:0]) &
                    (~req_last_block | (LaneW'(l) <= req_slot.last_word[1:0]));
    end
  end

  assign req_step = req_active & ((req_want & ~req_fifo_ready) == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_started_q <= 1'b0;
      req_pos_q     <= '0;
    end else if (req_step) begin
      req_started_q <= ~req_last_block;
      if (req_last_block) begin
        req_pos_q <= req_pos_q + (WrSlotW + 1)'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (req_step) begin
      req_cur_q <= {req_block + (SpadWordAddrW - 2)'(1), 2'b00};
    end
  end

  // --------------------------------------------------------------------------
  // Read lanes
  // --------------------------------------------------------------------------
  logic [DmaRdLanes-1:0]                   lane_pop;
  logic [DmaRdLanes-1:0]                   resp_valid;
  logic [DmaRdLanes-1:0][SpadWordBits-1:0] resp_data;

  for (genvar l = 0; l < DmaRdLanes; l++) begin : g_lane
    rd_req_t                            req_in;
    rd_req_t                            req_out;
    logic                               req_out_valid;
    logic                               req_grant;
    /* verilator lint_off UNUSEDSIGNAL */
    logic    [                     1:0] req_count;
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    logic                               req_almost_full;
    /* verilator lint_on UNUSEDSIGNAL */
    logic    [             CreditW-1:0] reserved_q;
    logic                               credit_ok;
    /* verilator lint_off UNUSEDSIGNAL */
    logic                               resp_in_ready;
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    logic    [$clog2(RESP_DEPTH+1)-1:0] resp_count;
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    logic                               resp_almost_full;
    /* verilator lint_on UNUSEDSIGNAL */

    assign req_in = '{
            ctx: req_slot.burst.ctx,
            high_prio: req_slot.burst.high_prio,
            word_addr: {req_block, LaneW'(l)}
        };

    scn_fifo #(
        .WIDTH($bits(rd_req_t)),
        .DEPTH(2)
    ) u_req_fifo (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (req_step & req_want[l]),
        .in_ready   (req_fifo_ready[l]),
        .in_data    (req_in),
        .out_valid  (req_out_valid),
        .out_ready  (req_grant),
        .out_data   (req_out),
        .count      (req_count),
        .almost_full(req_almost_full)
    );

    // A request goes out only with a response entry reserved for it
    assign credit_ok = (reserved_q < CreditW'(RESP_DEPTH));
    assign dma_spad_rd_req_valid[l] = req_out_valid & credit_ok;
    assign dma_spad_rd_req[l] = '{
            ctx: req_out.ctx,
            high_prio: req_out.high_prio,
            write: 1'b0,
            word_addr: req_out.word_addr,
            wdata: '0
        };
    assign req_grant = dma_spad_rd_req_valid[l] & spad_dma_rd_req_ready[l];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reserved_q <= '0;
      end else if (req_grant ^ lane_pop[l]) begin
        reserved_q <= req_grant ? reserved_q + CreditW'(1) : reserved_q - CreditW'(1);
      end
    end

    scn_fifo #(
        .WIDTH(SpadWordBits),
        .DEPTH(RESP_DEPTH)
    ) u_resp_fifo (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (spad_dma_rd_rdata_valid[l]),
        .in_ready   (resp_in_ready),
        .in_data    (spad_dma_rd_rdata[l]),
        .out_valid  (resp_valid[l]),
        .out_ready  (lane_pop[l]),
        .out_data   (resp_data[l]),
        .count      (resp_count),
        .almost_full(resp_almost_full)
    );
  end

  // --------------------------------------------------------------------------
  // Beat assembly
  // --------------------------------------------------------------------------
  // A priming cycle loads window word 0 of beat 0. Every later beat takes
  // words 1 to 4 from four distinct lanes, and word 4 becomes the next word 0.
  logic  [             BeatIdxW-1:0] fill_beat_q;
  logic                              fill_primed_q;
  logic  [         SpadWordBits-1:0] fill_carry_q;
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t                             fill_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              fill_active;
  logic  [                LaneW-1:0] fill_lane0;
  logic  [                 RelW-1:0] fill_rel       [WinWords];
  logic  [             WinWords-1:0] fill_real;
  logic  [                LaneW-1:0] fill_lane      [WinWords];
  logic  [         SpadWordBits-1:0] fill_word      [WinWords];
  logic                              fill_ready;
  logic                              fill_prime;
  logic                              fill_step;
  logic                              fill_last;
  logic  [WinWords*SpadWordBits-1:0] fill_window;
  logic  [             MemDataW-1:0] fill_beat_data;
  logic  [                      3:0] fill_rot;

  assign fill_slot   = slot_q[fill_slot_index];
  assign fill_active = (fill_pos_q != alloc_pos_q);
  assign fill_lane0  = fill_slot.first_word[1:0];
  assign fill_rot    = fill_slot.burst.beat_base[3:0];
  assign fill_last   = (BeatCountW'(fill_beat_q) == fill_slot.burst.beats - BeatCountW'(1));

  always_comb begin
    for (int k = 0; k < int'(WinWords); k++) begin
      fill_rel[k]  = fill_slot.first_rel + RelW'({fill_beat_q, 2'b00}) + RelW'(k);
      fill_real[k] = ~fill_rel[k][RelW-1] & (fill_rel[k] <= fill_slot.last_rel);
      fill_lane[k] = fill_lane0 + LaneW'(fill_slot.first_rel) + LaneW'(k);
      fill_word[k] = fill_real[k] ? resp_data[fill_lane[k]] : '0;
    end
  end

  always_comb begin
    fill_ready = 1'b1;
    lane_pop   = '0;
    if (fill_primed_q) begin
      for (int k = 1; k < int'(WinWords); k++) begin
        if (fill_real[k] & ~resp_valid[fill_lane[k]]) begin
          fill_ready = 1'b0;
        end
      end
      for (int k = 1; k < int'(WinWords); k++) begin
        if (fill_real[k]) begin
          lane_pop[fill_lane[k]] = fill_active & fill_ready;
        end
      end
    end else begin
      if (fill_real[0] & ~resp_valid[fill_lane[0]]) begin
        fill_ready = 1'b0;
      end
      if (fill_real[0]) begin
        lane_pop[fill_lane[0]] = fill_active & fill_ready;
      end
    end
  end

  assign fill_prime = fill_active & fill_ready & ~fill_primed_q;
  assign fill_step = fill_active & fill_ready & fill_primed_q;
  assign fill_window = {fill_word[4], fill_word[3], fill_word[2], fill_word[1], fill_carry_q};
  assign fill_beat_data = MemDataW'(fill_window >> {fill_rot, 3'b000});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_beat_q   <= '0;
      fill_primed_q <= 1'b0;
      fill_pos_q    <= '0;
    end else if (fill_prime) begin
      fill_primed_q <= 1'b1;
    end else if (fill_step) begin
      if (fill_last) begin
        fill_beat_q   <= '0;
        fill_primed_q <= 1'b0;
        fill_pos_q    <= fill_pos_q + (WrSlotW + 1)'(1);
      end else begin
        fill_beat_q <= fill_beat_q + BeatIdxW'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_prime) begin
      fill_carry_q <= fill_word[0];
    end else if (fill_step) begin
      fill_carry_q <= fill_word[4];
    end
  end

  // --------------------------------------------------------------------------
  // Address channel
  // --------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t                                 aw_slot;
  slot_t                                 drop_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [   WrSlots-1:0]                slot_waiting;
  logic  [   WrSlots-1:0]                slot_held;
  logic  [   WrSlots-1:0]                slot_low;
  logic  [   WrSlots-1:0]                aw_ready;
  logic  [   WrSlots-1:0]                drop_ready;
  logic  [   WrSlots-1:0]                aw_pick;
  logic  [   WrSlots-1:0]                drop_pick;
  logic                                  drop_valid;
  logic                                  aw_drop;
  logic                                  aw_issue;
  logic                                  aw_free;
  logic  [           1:0]                aw_open_q;
  logic                                  awvalid_q;
  logic                                  w_last_fire;
  logic                                  b_event;
  logic  [           1:0]                aw_recent_valid_q;
  logic  [           1:0][CtxIndexW-1:0] aw_recent_ctx_q;
  logic  [   NUM_CTX-1:0]                ctx_recent;
  logic  [   NUM_CTX-1:0]                ctx_held;
  logic                                  charge_valid_q;
  logic  [      CtxW-1:0]                charge_ctx_q;
  logic  [BeatCountW-1:0]                charge_beats_q;
  logic  [  WrCountW-1:0]                low_open_q;
  logic                                  low_open_ok;

  // A write address of a limited context needs a bucket that is not
  // negative. Its charge reaches the bucket register three cycles later, so
  // the next two cycles issue no address of the same context.
  always_comb begin
    for (int c = 0; c < int'(NUM_CTX); c++) begin
      ctx_recent[c] = (aw_recent_valid_q[0] & (aw_recent_ctx_q[0] == CtxIndexW'(c))) |
                      (aw_recent_valid_q[1] & (aw_recent_ctx_q[1] == CtxIndexW'(c)));
      ctx_held[c] = ~token_unlimited[c] & (token_negative[c] | ctx_recent[c]);
    end
  end

  // While a high-priority context is enabled, a low-priority slot sends only
  // while fewer than LP_WRITE_TAGS low-priority writes are open from address
  // to response, and the other slots pass it.
  assign low_open_ok = ~any_high | (low_open_q < lp_write_tags);

  // Filled slots without an address. A stopped context drops its own, and
  // a context held for tokens keeps its own back without holding up others.
  always_comb begin
    for (int s = 0; s < int'(WrSlots); s++) begin
      slot_waiting[s] = slot_valid_q[s] & slot_filled_q[s] & ~slot_aw_q[s];
      slot_held[s] = ctx_held[slot_ctx[s]];
      slot_low[s] = slot_q[s].burst.low_class;
      aw_ready[s]     = slot_waiting[s] & ~stop[slot_ctx[s]] & ~slot_held[s] &
                        (~slot_low[s] | low_open_ok);
      drop_ready[s] = slot_waiting[s] & stop[slot_ctx[s]];
    end
  end

  // Oldest ready slot. The token hold applies to a whole context, so the
  // slots of one context leave in allocation order. The write limit applies
  // to each slot, so after a change of priority the high-priority slots of a
  // context pass its older low-priority ones instead of waiting on the limit.
  always_comb begin
    for (int s = 0; s < int'(WrSlots); s++) begin
      aw_pick[s]   = aw_ready[s];
      drop_pick[s] = drop_ready[s];
      for (int t = 0; t < int'(WrSlots); t++) begin
        if (t != s) begin
          aw_pick[s]   = aw_pick[s] & ~(aw_ready[t] & older_q[t][s]);
          drop_pick[s] = drop_pick[s] & ~(drop_ready[t] & older_q[t][s]);
        end
      end
    end
  end

  always_comb begin
    aw_slot         = '0;
    drop_slot       = '0;
    aw_slot_index   = '0;
    drop_slot_index = '0;
    for (int s = 0; s < int'(WrSlots); s++) begin
      if (aw_pick[s]) begin
        aw_slot       = aw_slot | slot_q[s];
        aw_slot_index = aw_slot_index | WrSlotW'(s);
      end
      if (drop_pick[s]) begin
        drop_slot       = drop_slot | slot_q[s];
        drop_slot_index = drop_slot_index | WrSlotW'(s);
      end
    end
  end

  assign drop_valid = |drop_ready;
  assign aw_free    = ~awvalid_q | m_axi_awready;
  assign aw_drop    = drop_valid & ~b_event;
  assign aw_issue   = (|aw_ready) & aw_free & (aw_open_q <= 2'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_recent_valid_q <= '0;
      charge_valid_q    <= 1'b0;
    end else begin
      aw_recent_valid_q <= {aw_recent_valid_q[0], aw_issue};
      charge_valid_q    <= aw_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_issue) begin
      aw_recent_ctx_q[0] <= aw_slot.burst.ctx[CtxIndexW-1:0];
    end
    if (aw_recent_valid_q[0]) begin
      aw_recent_ctx_q[1] <= aw_recent_ctx_q[0];
    end
    if (aw_issue) begin
      charge_ctx_q   <= aw_slot.burst.ctx;
      charge_beats_q <= aw_slot.burst.beats;
    end
  end

  assign charge_valid = charge_valid_q;
  assign charge_ctx   = charge_ctx_q;
  assign charge_beats = charge_beats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awvalid_q <= 1'b0;
      aw_open_q <= '0;
    end else begin
      if (aw_issue) begin
        awvalid_q <= 1'b1;
      end else if (m_axi_awready) begin
        awvalid_q <= 1'b0;
      end
      if (aw_issue & ~w_last_fire) begin
        aw_open_q <= aw_open_q + 2'd1;
      end else if (~aw_issue & w_last_fire) begin
        aw_open_q <= aw_open_q - 2'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_issue) begin
      m_axi_awid <= MemIdW'(aw_slot.burst.tag);
      m_axi_awaddr <= {aw_slot.burst.mem_addr[MemAddrW-1:BeatOffW], BeatOffW'(0)};
      m_axi_awlen <= MemLenW'(aw_slot.burst.beats - BeatCountW'(1));
      m_axi_awuser <= aw_slot.burst.stream_id;
      aw_out_slot_q <= aw_slot_index;
    end
  end

  assign m_axi_awvalid = awvalid_q;

  // --------------------------------------------------------------------------
  // Write data drain
  // --------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t                 w_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  w_active;
  logic                  w_read;
  logic                  w_read_last;
  logic   [BeatIdxW-1:0] w_beat_q;
  logic                  w_inflight_q;
  wbeat_t                w_meta_q;
  wbeat_t                w_meta;
  wbeat_t                w_in;
  wbeat_t                w_out;
  // The read credit keeps the W FIFO from overflowing, so its ready is only checked
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  w_fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  w_fifo_out_valid;
  logic   [         2:0] w_fifo_count;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  w_fifo_almost_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [BeatEndW-1:0] w_lo;
  logic   [BeatEndW-1:0] w_hi;
  logic   [MemDataW-1:0] ram_rdata          [WrSlots];
  logic   [ WrSlotW-1:0] w_read_slot_q;
  logic   [ WrSlotW-1:0] w_order_q          [WrSlots];
  logic   [   WrSlotW:0] w_push_pos_q;
  logic   [   WrSlotW:0] w_pop_pos_q;

  // Slots leave in write address order. Each entry is a slot that holds an
  // address, so the FIFO never holds more than WrSlots.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < int'(WrSlots); k++) begin
        w_order_q[k] <= '0;
      end
      w_push_pos_q <= '0;
    end else if (aw_issue) begin
      w_order_q[w_push_pos_q[WrSlotW-1:0]] <= aw_slot_index;
      w_push_pos_q <= w_push_pos_q + (WrSlotW + 1)'(1);
    end
  end

  assign w_slot_index = w_order_q[w_pop_pos_q[WrSlotW-1:0]];
  assign w_slot       = slot_q[w_slot_index];
  assign w_active     = (w_pop_pos_q != w_push_pos_q) & slot_aw_accepted_q[w_slot_index];
  assign w_read       = w_active & ((3'(w_fifo_count) + 3'(w_inflight_q)) < 3'(WDepth));
  assign w_read_last  = (BeatCountW'(w_beat_q) == w_slot.burst.beats - BeatCountW'(1));
  assign w_lo         = (w_beat_q == '0) ? BeatEndW'(w_slot.burst.first_offset) : '0;
  assign w_hi         = w_read_last ? w_slot.burst.last_end : BeatEndW'(64);

  always_comb begin
    w_meta       = '0;
    w_meta.last  = w_read_last;
    w_meta.bytes = ByteCountW'(w_hi - w_lo);
    w_meta.ctx   = w_slot.burst.ctx;
    for (int b = 0; b < int'(MemStrbW); b++) begin
      w_meta.strb[b] = (BeatEndW'(b) >= w_lo) & (BeatEndW'(b) < w_hi);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat_q     <= '0;
      w_pop_pos_q  <= '0;
      w_inflight_q <= 1'b0;
    end else begin
      w_inflight_q <= w_read;
      if (w_read) begin
        w_beat_q <= w_read_last ? '0 : w_beat_q + BeatIdxW'(1);
      end
      if (w_read & w_read_last) begin
        w_pop_pos_q <= w_pop_pos_q + (WrSlotW + 1)'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_read) begin
      w_meta_q      <= w_meta;
      w_read_slot_q <= w_slot_index;
    end
  end

  always_comb begin
    w_in      = w_meta_q;
    w_in.data = ram_rdata[w_read_slot_q];
  end

  scn_fifo #(
      .WIDTH($bits(wbeat_t)),
      .DEPTH(WDepth)
  ) u_w_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (w_inflight_q),
      .in_ready   (w_fifo_in_ready),
      .in_data    (w_in),
      .out_valid  (w_fifo_out_valid),
      .out_ready  (m_axi_wready),
      .out_data   (w_out),
      .count      (w_fifo_count),
      .almost_full(w_fifo_almost_full)
  );

  assign m_axi_wvalid = w_fifo_out_valid;
  assign m_axi_wdata  = w_out.data;
  assign m_axi_wstrb  = w_out.strb;
  assign m_axi_wlast  = w_out.last;
  assign w_last_fire  = w_fifo_out_valid & m_axi_wready & w_out.last;

  // --------------------------------------------------------------------------
  // Write buffer
  // --------------------------------------------------------------------------
  // The slot being filled is never the slot being drained, so each slot RAM
  // sees one access per cycle.
  for (genvar s = 0; s < WrSlots; s++) begin : g_buffer
    logic                ram_fill;
    logic                ram_drain;
    logic                ram_ce;
    logic [BeatIdxW-1:0] ram_addr;

    assign ram_fill  = fill_step & (fill_slot_index == WrSlotW'(s));
    assign ram_drain = w_read & (w_slot_index == WrSlotW'(s));
    assign ram_ce    = ram_fill | ram_drain;
    assign ram_addr  = ram_fill ? fill_beat_q : w_beat_q;

    scn_sram_sp #(
        .WORDS(MaxBurstBeat),
        .WIDTH(MemDataW)
    ) u_buffer (
        .clk  (clk),
        .rst_n(rst_n),
        .ce   (ram_ce),
        .we   (ram_fill),
        .addr (ram_addr),
        .wdata(fill_beat_data),
        .rdata(ram_rdata[s])
    );
  end

  // --------------------------------------------------------------------------
  // Slot flags
  // --------------------------------------------------------------------------
  // A dropped slot is freed at once, and a sent slot after its last beat is
  // read from the buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q       <= '0;
      slot_filled_q      <= '0;
      slot_aw_q          <= '0;
      slot_aw_accepted_q <= '0;
    end else begin
      if (issue_valid) begin
        slot_valid_q[alloc_slot]       <= 1'b1;
        slot_filled_q[alloc_slot]      <= 1'b0;
        slot_aw_q[alloc_slot]          <= 1'b0;
        slot_aw_accepted_q[alloc_slot] <= 1'b0;
      end
      if (fill_step & fill_last) begin
        slot_filled_q[fill_slot_index] <= 1'b1;
      end
      if (aw_issue) begin
        slot_aw_q[aw_slot_index]          <= 1'b1;
        slot_aw_accepted_q[aw_slot_index] <= 1'b0;
      end
      // W data of a burst starts only after its address is accepted
      if (awvalid_q & m_axi_awready) begin
        slot_aw_accepted_q[aw_out_slot_q] <= 1'b1;
      end
      if (aw_drop) begin
        slot_valid_q[drop_slot_index] <= 1'b0;
      end
      if (w_read & w_read_last) begin
        slot_valid_q[w_slot_index] <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Admission
  // --------------------------------------------------------------------------
  // Slots without an address are counted by class. A limited store leaves
  // one slot to unlimited stores, and a low-priority store one slot to
  // high-priority stores, which a low-priority slot stuck behind the write
  // limit would otherwise starve. A limited low-priority store leaves one
  // more, so held stores never fill the low-priority share.
  localparam int unsigned LimitedWaitMax = WrSlots - 2;
  localparam int unsigned LowWaitMax = WrSlots - 2;
  localparam int unsigned LowLimitedWaitMax = WrSlots - 3;

  logic [WrSlots-1:0] slot_unsent;
  logic [WrSlots-1:0] slot_limited_wait;
  logic [WrSlots-1:0] slot_low_wait;
  logic [WrSlots-1:0] slot_low_limited_wait;
  logic [WrSlots-1:0] slot_token_held;
  logic [WrSlots-1:0] slot_low_held;
  logic [  WrSlotW:0] limited_wait_count;
  logic [  WrSlotW:0] low_wait_count;
  logic [  WrSlotW:0] low_limited_wait_count;
  logic [  WrSlotW:0] low_held_sum;

  always_comb begin
    limited_wait_count     = '0;
    low_wait_count         = '0;
    low_limited_wait_count = '0;
    low_held_sum           = '0;
    for (int s = 0; s < int'(WrSlots); s++) begin
      slot_unsent[s]           = slot_valid_q[s] & ~slot_aw_q[s];
      slot_limited_wait[s]     = slot_unsent[s] & ~token_unlimited[slot_ctx[s]];
      slot_low_wait[s]         = slot_unsent[s] & slot_q[s].burst.low_class;
      slot_low_limited_wait[s] = slot_low_wait[s] & slot_limited_wait[s];
      slot_token_held[s]       = slot_limited_wait[s] & token_negative[slot_ctx[s]];
      slot_low_held[s]         = slot_low_wait[s] & slot_token_held[s];
      limited_wait_count       = limited_wait_count + (WrSlotW + 1)'(slot_limited_wait[s]);
      low_wait_count           = low_wait_count + (WrSlotW + 1)'(slot_low_wait[s]);
      low_limited_wait_count   = low_limited_wait_count + (WrSlotW + 1)'(slot_low_limited_wait[s]);
      low_held_sum             = low_held_sum + (WrSlotW + 1)'(slot_low_held[s]);
    end
  end

  // The held count reaches admission from a register, one cycle late, to
  // keep the bucket signs off the issue arbitration. A late count can let
  // one more low-priority store in, which the buffer caps above and the
  // write limit at the address still bound.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_held_count <= '0;
    end else begin
      low_held_count <= low_held_sum;
    end
  end

  // A context holds at most two slots without an address, and a second one
  // only while no context holds two and no such slot belongs to a limited
  // context with a negative bucket. With the spare check of its bucket, only
  // a second slot can wait for tokens after TB_DEPTH is lowered or TB_RATE
  // is set. The held flag is registered, so that ctx_room leaves the build
  // from its own registers alone.
  logic [NUM_CTX-1:0] ctx_unsent;
  logic [NUM_CTX-1:0] ctx_two;
  logic               unsent_held_q;

  always_comb begin
    ctx_unsent = '0;
    ctx_two    = '0;
    for (int s = 0; s < int'(WrSlots); s++) begin
      if (slot_unsent[s]) begin
        if (ctx_unsent[slot_ctx[s]]) begin
          ctx_two[slot_ctx[s]] = 1'b1;
        end
        ctx_unsent[slot_ctx[s]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unsent_held_q <= 1'b0;
    end else begin
      unsent_held_q <= |slot_token_held;
    end
  end

  assign ctx_room = ~ctx_two & (~ctx_unsent | {NUM_CTX{~(|ctx_two) & ~unsent_held_q}});

  assign slot_free = ~&slot_valid_q;
  assign limited_slot_free = slot_free & (limited_wait_count <= (WrSlotW + 1)'(LimitedWaitMax));
  assign low_slot_free = slot_free & (low_wait_count <= (WrSlotW + 1)'(LowWaitMax));
  assign low_limited_slot_free = limited_slot_free & low_slot_free &
                                 (low_limited_wait_count <= (WrSlotW + 1)'(LowLimitedWaitMax));

  // --------------------------------------------------------------------------
  // Write tags and responses
  // --------------------------------------------------------------------------
  // The response signals keep their names for the bound checkers
  logic          [  WR_TAGS-1:0] wtag_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          b_valid;
  logic          [WriteTagW-1:0] b_tag;
  scn_dma_wtag_t                 b_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [  NUM_CTX-1:0] tag_busy;

  scn_dma_wr_resp #(
      .NUM_CTX(NUM_CTX),
      .WR_TAGS(WR_TAGS)
  ) u_resp (
      .clk         (clk),
      .rst_n       (rst_n),
      .issue_valid (issue_valid),
      .issue       (issue),
      .stop        (stop),
      .drop_valid  (aw_drop),
      .drop_tag    (drop_slot.burst.tag[TagIndexW-1:0]),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid   (m_axi_bid),
      .m_axi_bresp (m_axi_bresp),
      .resp_valid  (b_valid),
      .resp_event  (b_event),
      .resp_tag    (b_tag),
      .resp_entry  (b_entry),
      .fault_valid (fault_valid),
      .fault       (fault),
      .fault_ready (fault_ready),
      .error_valid (error_valid),
      .error_job   (error_job),
      .tag_valid   (wtag_valid_q),
      .free_valid  (free_valid),
      .free        (free),
      .ctx_busy    (tag_busy)
  );

  assign tag_valid = wtag_valid_q;

  // A dropped store never had an address, so only a response closes a
  // low-priority write
  logic low_open_up;
  logic low_open_down;

  assign low_open_up   = aw_issue & aw_slot.burst.low_class;
  assign low_open_down = b_event & b_entry.low_class;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_open_q <= '0;
    end else if (low_open_up ^ low_open_down) begin
      low_open_q <= low_open_up ? low_open_q + WrCountW'(1) : low_open_q - WrCountW'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Byte counts
  // --------------------------------------------------------------------------
  logic write_bytes_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_bytes_valid_q <= 1'b0;
    end else begin
      write_bytes_valid_q <= m_axi_wvalid & m_axi_wready;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_wvalid & m_axi_wready) begin
      write_bytes_ctx <= w_out.ctx;
      write_bytes     <= w_out.bytes;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  always_comb begin
    ctx_busy = tag_busy;
    for (int s = 0; s < int'(WrSlots); s++) begin
      if (slot_valid_q[s]) begin
        ctx_busy[slot_q[s].burst.ctx[CtxIndexW-1:0]] = 1'b1;
      end
    end
  end

  assign write_bytes_valid = write_bytes_valid_q;

endmodule
