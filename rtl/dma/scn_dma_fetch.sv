// ============================================================================
// scn_dma_fetch.sv
// Descriptor fetch intake and per-context fetch slots
// ============================================================================

module scn_dma_fetch
  import scn_pkg::*;
  import scn_dma_pkg::*;
#(
    parameter  int unsigned NUM_CTX   = NumCtx,
    localparam int unsigned CtxIndexW = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         intake_enable,
    input  logic                                         cmd_dma_fetch_valid,
    output logic                                         cmd_dma_fetch_ready,
    input  scn_fetch_req_t                               cmd_dma_fetch,
    input  scn_ctx_cfg_t   [NUM_CTX-1:0]                 host_all_ctx_cfg,
    input  logic           [NUM_CTX-1:0]                 fault_all_stop,
    input  logic                                         rd_free_fetch,
    input  logic           [   CtxW-1:0]                 rd_free_ctx,
    input  logic           [NUM_CTX-1:0]                 fetch_issue,
    input  logic           [NUM_CTX-1:0]                 fetch_fault,
    output logic           [NUM_CTX-1:0]                 fetch_pending,
    output logic           [NUM_CTX-1:0]                 fetch_window_ok,
    output logic           [NUM_CTX-1:0][  MemAddrW-1:0] fetch_addr,
    output logic           [NUM_CTX-1:0][BeatCountW-1:0] fetch_beats,
    output logic           [NUM_CTX-1:0]                 fetch_last,
    output logic           [NUM_CTX-1:0][  RingIdxW-1:0] fetch_desc_idx,
    output logic           [NUM_CTX-1:0]                 fetch_busy
);

  // --------------------------------------------------------------------------
  // Fetch intake
  // --------------------------------------------------------------------------
  logic                                           fetch_in_valid_q;
  scn_fetch_req_t                                 fetch_in_q;
  logic                                           fetch_in_accept;
  logic                                           fetch_in_load;
  logic                                           fetch_in_drop;
  logic           [CtxIndexW-1:0]                 fetch_in_ctx;
  logic           [  NUM_CTX-1:0]                 fetch_valid_q;
  logic           [  NUM_CTX-1:0]                 fetch_checked_q;
  logic           [  NUM_CTX-1:0]                 fetch_window_ok_q;
  logic           [  NUM_CTX-1:0]                 fetch_out_q;
  logic           [  NUM_CTX-1:0][  MemAddrW-1:0] fetch_addr_q;
  logic           [  NUM_CTX-1:0][BeatCountW-1:0] fetch_left_q;
  logic           [  NUM_CTX-1:0][BeatCountW-1:0] fetch_beats_q;
  logic           [  NUM_CTX-1:0][  RingIdxW-1:0] fetch_desc_idx_q;
  logic           [  NUM_CTX-1:0]                 fetch_done;

  assign cmd_dma_fetch_ready = intake_enable & ~fetch_in_valid_q;
  assign fetch_in_accept = cmd_dma_fetch_valid & cmd_dma_fetch_ready;
  assign fetch_in_ctx = fetch_in_q.ctx[CtxIndexW-1:0];
  assign fetch_in_drop = fetch_in_valid_q & fault_all_stop[fetch_in_ctx];
  assign fetch_in_load = fetch_in_valid_q & ~fault_all_stop[fetch_in_ctx] &
                         ~fetch_valid_q[fetch_in_ctx];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_in_valid_q <= 1'b0;
    end else if (fetch_in_accept) begin
      fetch_in_valid_q <= 1'b1;
    end else if (fetch_in_load | fetch_in_drop) begin
      fetch_in_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_in_accept) begin
      fetch_in_q <= cmd_dma_fetch;
    end
  end

  // --------------------------------------------------------------------------
  // Per-context fetch slots
  // --------------------------------------------------------------------------
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_fetch
    logic [     PageW-1:0] fetch_page;
    logic [NumWindows-1:0] fetch_hit;
    logic [           6:0] page_beats;
    logic                  fetch_start;
    logic                  fetch_freed;

    assign fetch_page = fetch_addr_q[c][MemAddrW-1:12];
    assign page_beats = 7'd64 - 7'(fetch_addr_q[c][11:6]);
    assign fetch_start = fetch_in_load & (fetch_in_q.ctx == CtxW'(c));
    assign fetch_freed = rd_free_fetch & (rd_free_ctx == CtxW'(c));
    assign fetch_done[c] = fetch_valid_q[c] & ~fetch_out_q[c] &
                           ((fetch_left_q[c] == '0) | fault_all_stop[c]);

    always_comb begin
      for (int w = 0; w < int'(NumWindows); w++) begin
        fetch_hit[w] = host_all_ctx_cfg[c].window[w].read_en &
                       (fetch_page >= host_all_ctx_cfg[c].window[w].base_page) &
                       (fetch_page <= host_all_ctx_cfg[c].window[w].limit_page);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fetch_valid_q[c]   <= 1'b0;
        fetch_checked_q[c] <= 1'b0;
        fetch_out_q[c]     <= 1'b0;
      end else begin
        if (fetch_start) begin
          fetch_valid_q[c]   <= 1'b1;
          fetch_checked_q[c] <= 1'b0;
        end else if (fetch_done[c] | fetch_fault[c]) begin
          fetch_valid_q[c] <= 1'b0;
        end else if (fetch_issue[c]) begin
          fetch_checked_q[c] <= 1'b0;
        end else if (fetch_valid_q[c]) begin
          fetch_checked_q[c] <= 1'b1;
        end
        if (fetch_issue[c]) begin
          fetch_out_q[c] <= 1'b1;
        end else if (fetch_freed) begin
          fetch_out_q[c] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (fetch_start) begin
        fetch_addr_q[c] <= {fetch_in_q.addr[MemAddrW-1:BeatOffW], BeatOffW'(0)};
        fetch_left_q[c] <= fetch_in_q.beats;
      end else if (fetch_issue[c]) begin
        fetch_addr_q[c] <= fetch_addr_q[c] + MemAddrW'({fetch_beats_q[c], BeatOffW'(0)});
        fetch_left_q[c] <= fetch_left_q[c] - fetch_beats_q[c];
      end
    end

    // The ring base is 64-byte aligned and a ring holds at most 4096
    // descriptors, so the ring index of the next descriptor is the difference
    // of address bits 17:6, taken modulo 4096.
    always_ff @(posedge clk) begin
      if (fetch_valid_q[c] & ~fetch_checked_q[c]) begin
        fetch_window_ok_q[c] <= |fetch_hit;
        fetch_beats_q[c]     <= (7'(fetch_left_q[c]) < page_beats) ? fetch_left_q[c] :
                                                                     BeatCountW'(page_beats);
        fetch_desc_idx_q[c]  <= fetch_addr_q[c][BeatOffW+:RingIdxW] -
                                host_all_ctx_cfg[c].ring_base[BeatOffW+:RingIdxW];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  // A pending slot has its window checked and beats left, with no burst out
  always_comb begin
    for (int c = 0; c < int'(NUM_CTX); c++) begin
      fetch_pending[c] = fetch_valid_q[c] & fetch_checked_q[c] & ~fetch_out_q[c] &
                         (fetch_left_q[c] != '0);
      fetch_last[c] = (fetch_left_q[c] == fetch_beats_q[c]);
      fetch_busy[c] = fetch_valid_q[c] | (fetch_in_valid_q & (fetch_in_q.ctx == CtxW'(c)));
    end
  end


  assign fetch_window_ok = fetch_window_ok_q;
  assign fetch_addr      = fetch_addr_q;
  assign fetch_beats     = fetch_beats_q;
  assign fetch_desc_idx  = fetch_desc_idx_q;

endmodule
