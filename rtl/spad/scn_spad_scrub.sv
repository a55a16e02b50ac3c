// ============================================================================
// scn_spad_scrub.sv
// Scrub request control across all banks
// ============================================================================

module scn_spad_scrub
  import scn_pkg::*;
#(
    parameter int unsigned NUM_BANKS = SpadBanks
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   fault_spad_scrub_valid,
    input  logic [       CtxW-1:0] fault_spad_scrub_ctx,
    input  logic [NumGranules-1:0] fault_spad_scrub_mask,
    output logic                   spad_fault_scrub_done,
    output logic                   scrub_bank_start,
    output logic [NumGranules-1:0] scrub_bank_mask,
    output logic [   GranuleW-1:0] scrub_bank_granule,
    input  logic [  NUM_BANKS-1:0] bank_scrub_busy,
    output logic [     NumCtx-1:0] scrub_busy_ctx
);

  // A request that arrives while a scrub runs is ignored. The fault unit
  // waits for the done pulse before it sends the next one.
  logic                   accept;
  logic                   active_q;
  logic                   start_q;
  logic                   done_q;
  logic                   finish;
  logic [       CtxW-1:0] ctx_q;
  logic [NumGranules-1:0] mask_q;
  logic [   GranuleW-1:0] first_granule_q;
  logic [   GranuleW-1:0] first_granule_d;

  assign accept = fault_spad_scrub_valid & ~active_q;
  assign finish = active_q & ~start_q & ~(|bank_scrub_busy);

  // ----------------------------------------------------------------------------
  // Lowest granule of the request
  // ----------------------------------------------------------------------------

  always_comb begin
    first_granule_d = '0;
    for (int g = int'(NumGranules) - 1; g >= 0; g--) begin
      if (fault_spad_scrub_mask[g]) begin
        first_granule_d = GranuleW'(g);
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Control
  // ----------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (accept) begin
      active_q <= |fault_spad_scrub_mask;
    end else if (finish) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b0;
    end else begin
      start_q <= accept & (|fault_spad_scrub_mask);
    end
  end

  // An empty mask is answered at once
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= finish | (accept & ~(|fault_spad_scrub_mask));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_q           <= '0;
      mask_q          <= '0;
      first_granule_q <= '0;
    end else if (accept) begin
      ctx_q           <= fault_spad_scrub_ctx;
      mask_q          <= fault_spad_scrub_mask;
      first_granule_q <= first_granule_d;
    end
  end

  // ----------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------

  always_comb begin
    for (int c = 0; c < int'(NumCtx); c++) begin
      scrub_busy_ctx[c] = active_q && (ctx_q == CtxW'(c));
    end
  end

  assign spad_fault_scrub_done = done_q;
  assign scrub_bank_start      = start_q;
  assign scrub_bank_mask       = mask_q;
  assign scrub_bank_granule    = first_granule_q;

endmodule
