// ============================================================================
// scn_cmd_fetch.sv
// Ring pointers, doorbells and descriptor fetch bursts
// ============================================================================

module scn_cmd_fetch
  import scn_pkg::*;
  import scn_cmd_pkg::*;
#(
    parameter int unsigned NUM_CTX = NumCtx
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  scn_ctx_cfg_t      [ NUM_CTX-1:0]               host_all_ctx_cfg,
    input  logic                                           host_cmd_doorbell_valid,
    input  logic              [    CtxW-1:0]               host_cmd_doorbell_ctx,
    input  logic              [RingPtrW-1:0]               host_cmd_doorbell_tail,
    input  logic              [ NUM_CTX-1:0]               host_cmd_ring_reset,
    input  logic              [ NUM_CTX-1:0]               fault_all_stop,
    input  logic              [ NUM_CTX-1:0]               fault_all_clear,
    input  logic              [ NUM_CTX-1:0]               ctx_fetch_stop,
    input  logic              [ NUM_CTX-1:0][RingPtrW-1:0] ctx_fetch_retire_ptr,
    output logic                                           cmd_dma_fetch_valid,
    input  logic                                           cmd_dma_fetch_ready,
    output scn_fetch_req_t                                 cmd_dma_fetch,
    input  logic                                           dma_cmd_fetch_valid,
    input  scn_fetch_rsp_t                                 dma_cmd_fetch,
    output logic              [ NUM_CTX-1:0][RingPtrW-1:0] fetch_all_tail_ptr,
    output logic              [ NUM_CTX-1:0][RingPtrW-1:0] fetch_all_head_ptr,
    output logic              [ NUM_CTX-1:0][RingPtrW-1:0] fetch_ctx_land_ptr,
    output logic              [ NUM_CTX-1:0]               fetch_ctx_land_valid,
    output scn_cmd_slot_hdr_t                              fetch_ctx_land_hdr,
    output logic                                           fetch_ram_write_valid,
    output logic              [RamAddrW-1:0]               fetch_ram_write_addr,
    output logic              [DescBits-1:0]               fetch_ram_write_data,
    output logic              [ NUM_CTX-1:0]               fetch_ctx_busy,
    output logic              [ NUM_CTX-1:0]               fetch_ctx_error,
    output logic                                           fetch_ctx_overrun_valid,
    output logic              [    CtxW-1:0]               fetch_ctx_overrun_ctx
);

  localparam int unsigned BeatW = 5;
  localparam int unsigned PageBeats = 64;
  localparam logic [RingPtrW-1:0] SlotLimit = RingPtrW'(DescRamPerCtx);
  localparam logic [RingPtrW-1:0] BurstLimit = RingPtrW'(MaxBurstBeat);

  logic [ NUM_CTX-1:0][RingPtrW-1:0] tail_q;
  logic [ NUM_CTX-1:0][RingPtrW-1:0] head_q;
  logic [ NUM_CTX-1:0][RingPtrW-1:0] land_q;
  logic [ NUM_CTX-1:0]               outstanding_q;
  logic [ NUM_CTX-1:0]               error_q;

  // --------------------------------------------------------------------------
  // Doorbell and overrun check
  // --------------------------------------------------------------------------

  logic [RingPtrW-1:0]               doorbell_mask;
  logic [RingPtrW-1:0]               doorbell_tail;
  logic [RingPtrW-1:0]               doorbell_ahead;
  logic [RingPtrW-1:0]               doorbell_fetched;
  logic [RingPtrW-1:0]               doorbell_size;
  logic                              doorbell_overrun;
  logic                              doorbell_accept;

  assign doorbell_mask = ring_ptr_mask(host_all_ctx_cfg[host_cmd_doorbell_ctx].ring_log2);
  assign doorbell_size = ring_size(host_all_ctx_cfg[host_cmd_doorbell_ctx].ring_log2);
  assign doorbell_tail = host_cmd_doorbell_tail & doorbell_mask;
  assign doorbell_ahead   = (doorbell_tail - ctx_fetch_retire_ptr[host_cmd_doorbell_ctx])
                          & doorbell_mask;
  assign doorbell_fetched = (head_q[host_cmd_doorbell_ctx]
                          - ctx_fetch_retire_ptr[host_cmd_doorbell_ctx]) & doorbell_mask;

  // A tail behind HEAD would make the fetch range wrap, so it is an overrun too
  assign doorbell_overrun = (doorbell_ahead > doorbell_size) || (doorbell_ahead < doorbell_fetched);
  assign doorbell_accept = host_cmd_doorbell_valid && !doorbell_overrun;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_ctx_overrun_valid <= 1'b0;
      fetch_ctx_overrun_ctx   <= '0;
    end else begin
      fetch_ctx_overrun_valid <= host_cmd_doorbell_valid && doorbell_overrun;
      if (host_cmd_doorbell_valid) begin
        fetch_ctx_overrun_ctx <= host_cmd_doorbell_ctx;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Burst candidates
  // --------------------------------------------------------------------------

  logic [NUM_CTX-1:0]               cand_valid_q;
  logic [NUM_CTX-1:0][   BeatW-1:0] cand_beats_q;
  logic [NUM_CTX-1:0][MemAddrW-1:0] cand_addr_q;
  logic [NUM_CTX-1:0]               cand_valid_d;
  logic [NUM_CTX-1:0][   BeatW-1:0] cand_beats_d;
  logic [NUM_CTX-1:0][MemAddrW-1:0] cand_addr_d;

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      logic [RingPtrW-1:0] mask;
      logic [RingPtrW-1:0] pending;
      logic [RingPtrW-1:0] used;
      logic [RingPtrW-1:0] free_slots;
      logic [RingPtrW-1:0] to_end;
      logic [RingPtrW-1:0] to_page;
      logic [RingPtrW-1:0] beats;
      logic [RingIdxW-1:0] index;
      logic [         5:0] page_beat;

      mask       = ring_ptr_mask(host_all_ctx_cfg[c].ring_log2);
      index      = ring_index(head_q[c], host_all_ctx_cfg[c].ring_log2);
      pending    = (tail_q[c] - head_q[c]) & mask;
      used       = (head_q[c] - ctx_fetch_retire_ptr[c]) & mask;
      free_slots = (used >= SlotLimit) ? '0 : SlotLimit - used;
      to_end     = ring_size(host_all_ctx_cfg[c].ring_log2) - RingPtrW'(index);
      page_beat  = host_all_ctx_cfg[c].ring_base[11:6] + index[5:0];
      to_page    = RingPtrW'(PageBeats) - RingPtrW'(page_beat);

      beats      = BurstLimit;
      if (pending < beats) beats = pending;
      if (free_slots < beats) beats = free_slots;
      if (to_end < beats) beats = to_end;
      if (to_page < beats) beats = to_page;

      cand_valid_d[c] = (beats != '0) && !outstanding_q[c] && !error_q[c] && !ctx_fetch_stop[c]
                      && !fault_all_clear[c] && !host_cmd_ring_reset[c];
      cand_beats_d[c] = BeatW'(beats);
      cand_addr_d[c] = host_all_ctx_cfg[c].ring_base + MemAddrW'({index, 6'd0});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q <= '0;
    end else begin
      cand_valid_q <= cand_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    cand_beats_q <= cand_beats_d;
    cand_addr_q  <= cand_addr_d;
  end

  // --------------------------------------------------------------------------
  // Request arbitration
  // --------------------------------------------------------------------------

  logic [NUM_CTX-1:0] arb_req;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_CTX-1:0] arb_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [   CtxW-1:0] arb_index;
  logic               arb_valid;
  logic               out_enable;
  logic               issue;

  // The candidate is one cycle old, so the live state gates it again
  assign arb_req    = cand_valid_q & ~outstanding_q & ~error_q & ~ctx_fetch_stop
                    & ~fault_all_clear & ~host_cmd_ring_reset;
  assign out_enable = !cmd_dma_fetch_valid || cmd_dma_fetch_ready;
  assign issue = arb_valid && out_enable;

  scn_rr_arb #(
      .N(NUM_CTX)
  ) u_fetch_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (arb_req),
      .grant_accept(issue),
      .grant       (arb_grant),
      .grant_index (arb_index),
      .grant_valid (arb_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_dma_fetch_valid <= 1'b0;
      cmd_dma_fetch       <= '0;
    end else if (out_enable) begin
      cmd_dma_fetch_valid <= arb_valid;
      if (arb_valid) begin
        cmd_dma_fetch.ctx   <= arb_index;
        cmd_dma_fetch.addr  <= cand_addr_q[arb_index];
        cmd_dma_fetch.beats <= cand_beats_q[arb_index];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Responses
  // --------------------------------------------------------------------------

  logic           rsp_valid_q;
  scn_fetch_rsp_t rsp_q;
  logic           rsp_land;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= dma_cmd_fetch_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (dma_cmd_fetch_valid) begin
      rsp_q <= dma_cmd_fetch;
    end
  end

  assign rsp_land              = rsp_valid_q && !rsp_q.error && !error_q[rsp_q.ctx];
  assign fetch_ram_write_valid = rsp_land;
  assign fetch_ram_write_addr  = {rsp_q.ctx, land_q[rsp_q.ctx][SlotW-1:0]};
  assign fetch_ram_write_data  = rsp_q.data;
  assign fetch_ctx_land_hdr    = rsp_q.data[15:0];

  always_comb begin
    fetch_ctx_land_valid = '0;
    fetch_ctx_land_valid[rsp_q.ctx] = rsp_land;
  end

  // --------------------------------------------------------------------------
  // Pointers
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q        <= '0;
      head_q        <= '0;
      land_q        <= '0;
      outstanding_q <= '0;
      error_q       <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        logic [RingPtrW-1:0] mask;
        mask = ring_ptr_mask(host_all_ctx_cfg[c].ring_log2);

        if (fault_all_clear[c] || host_cmd_ring_reset[c]) begin
          tail_q[c]        <= '0;
          head_q[c]        <= '0;
          land_q[c]        <= '0;
          outstanding_q[c] <= 1'b0;
          error_q[c]       <= 1'b0;
        end else begin
          if (doorbell_accept && host_cmd_doorbell_ctx == CtxW'(c)) begin
            tail_q[c] <= doorbell_tail;
          end

          // The DMA engine discards every beat of a stopped context, the last
          // one included, so a stop ends the wait here. The engine's busy bit
          // covers the burst until its data has drained.
          if (issue && arb_index == CtxW'(c)) begin
            head_q[c]        <= (head_q[c] + RingPtrW'(cand_beats_q[c])) & mask;
            outstanding_q[c] <= 1'b1;
          end else if (fault_all_stop[c] || (rsp_valid_q && rsp_q.ctx == CtxW'(c) && rsp_q.last))
          begin
            outstanding_q[c] <= 1'b0;
          end

          if (rsp_land && rsp_q.ctx == CtxW'(c)) begin
            land_q[c] <= (land_q[c] + RingPtrW'(1)) & mask;
          end

          if (rsp_valid_q && rsp_q.ctx == CtxW'(c) && rsp_q.error) begin
            error_q[c] <= 1'b1;
          end
        end
      end
    end
  end

  assign fetch_all_tail_ptr = tail_q;
  assign fetch_all_head_ptr = head_q;
  assign fetch_ctx_land_ptr = land_q;
  assign fetch_ctx_error    = error_q;

  // A request not yet taken by the engine and the registered response stage
  // still count as an outstanding fetch
  always_comb begin
    fetch_ctx_busy = outstanding_q;
    if (cmd_dma_fetch_valid) begin
      fetch_ctx_busy[cmd_dma_fetch.ctx] = 1'b1;
    end
    if (rsp_valid_q) begin
      fetch_ctx_busy[rsp_q.ctx] = 1'b1;
    end
  end

endmodule
