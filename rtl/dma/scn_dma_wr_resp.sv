// ============================================================================
// scn_dma_wr_resp.sv
// Write tags, write responses and bus errors
// ============================================================================

module scn_dma_wr_resp
  import scn_pkg::*;
  import scn_dma_pkg::*;
#(
    parameter  int unsigned NUM_CTX   = NumCtx,
    parameter  int unsigned WR_TAGS   = NumWriteTags,
    localparam int unsigned CtxIndexW = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1,
    localparam int unsigned TagIndexW = (WR_TAGS > 1) ? $clog2(WR_TAGS) : 1
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           issue_valid,
    // Only the tag record fields of the burst are kept
    /* verilator lint_off UNUSEDSIGNAL */
    input  scn_dma_store_t                 issue,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [  NUM_CTX-1:0] stop,
    // Burst dropped before its AW
    input  logic                           drop_valid,
    input  logic           [TagIndexW-1:0] drop_tag,
    // AXI4 write response
    input  logic                           m_axi_bvalid,
    output logic                           m_axi_bready,
    input  logic           [   MemIdW-1:0] m_axi_bid,
    input  logic           [          1:0] m_axi_bresp,
    // Response steering
    output logic                           resp_valid,
    output logic                           resp_event,
    output logic           [WriteTagW-1:0] resp_tag,
    output scn_dma_wtag_t                  resp_entry,
    output logic                           fault_valid,
    output scn_fault_t                     fault,
    input  logic                           fault_ready,
    output logic                           error_valid,
    output logic           [  DmaJobW-1:0] error_job,
    output logic           [  WR_TAGS-1:0] tag_valid,
    output logic                           free_valid,
    output scn_dma_free_t                  free,
    output logic           [  NUM_CTX-1:0] ctx_busy
);

  // --------------------------------------------------------------------------
  // Tag table
  // --------------------------------------------------------------------------
  scn_dma_wtag_t                 wtag_q         [WR_TAGS];
  logic          [  WR_TAGS-1:0] wtag_valid_q;
  logic                          b_take;
  logic          [   MemIdW+1:0] b_in;
  logic          [   MemIdW+1:0] b_out;
  logic          [          1:0] b_resp;
  logic                          b_fault_needed;
  logic          [TagIndexW-1:0] resp_index;
  logic          [TagIndexW-1:0] issue_index;
  /* verilator lint_off UNUSEDSIGNAL */
  scn_dma_wtag_t                 drop_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign b_in = {m_axi_bid, m_axi_bresp};

  scn_skid #(
      .WIDTH(MemIdW + 2)
  ) u_b_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_axi_bvalid),
      .in_ready (m_axi_bready),
      .in_data  (b_in),
      .out_valid(resp_valid),
      .out_ready(b_take),
      .out_data (b_out)
  );

  assign resp_tag       = WriteTagW'(b_out[MemIdW+1:2]);
  assign b_resp         = b_out[1:0];
  assign resp_index     = resp_tag[TagIndexW-1:0];
  assign issue_index    = issue.tag[TagIndexW-1:0];
  assign resp_entry     = wtag_q[resp_index];
  assign drop_entry     = wtag_q[drop_tag];
  assign b_fault_needed = b_resp[1] & ~stop[resp_entry.ctx[CtxIndexW-1:0]];
  assign b_take         = ~b_fault_needed | fault_ready;
  assign resp_event     = resp_valid & b_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wtag_valid_q <= '0;
    end else begin
      if (resp_event) begin
        wtag_valid_q[resp_index] <= 1'b0;
      end
      if (drop_valid) begin
        wtag_valid_q[drop_tag] <= 1'b0;
      end
      if (issue_valid) begin
        wtag_valid_q[issue_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      wtag_q[issue_index] <= '{
          ctx: issue.ctx,
          low_class: issue.low_class,
          job: issue.job,
          desc_idx: issue.desc_idx,
          mem_addr: issue.mem_addr
      };
    end
  end

  // --------------------------------------------------------------------------
  // Bus error report
  // --------------------------------------------------------------------------
  // A response with a bus error waits in the skid buffer until the report
  // register of scn_dma takes its record
  assign fault_valid    = resp_valid & b_fault_needed;
  assign fault.ctx      = resp_entry.ctx;
  assign fault.cause    = (b_resp == AxiRespDecErr) ? FAULT_DECERR : FAULT_SLVERR;
  assign fault.unit     = UNIT_DMA;
  assign fault.desc_idx = resp_entry.desc_idx;
  assign fault.addr     = resp_entry.mem_addr;

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  always_comb begin
    ctx_busy = '0;
    for (int t = 0; t < int'(WR_TAGS); t++) begin
      if (wtag_valid_q[t]) begin
        ctx_busy[wtag_q[t].ctx[CtxIndexW-1:0]] = 1'b1;
      end
    end
  end

  always_comb begin
    free_valid = resp_event | drop_valid;
    free       = '0;
    if (resp_event) begin
      free.ctx       = resp_entry.ctx;
      free.low_class = resp_entry.low_class;
      free.job       = resp_entry.job;
    end else begin
      free.ctx       = drop_entry.ctx;
      free.low_class = drop_entry.low_class;
      free.job       = drop_entry.job;
    end
  end

  assign tag_valid   = wtag_valid_q;
  assign error_valid = resp_event & b_resp[1];
  assign error_job   = resp_entry.job;

endmodule
