// ============================================================================
// scn_spad_fault.sv
// Partition fault capture, one report per cycle
// ============================================================================

module scn_spad_fault
  import scn_pkg::*;
#(
    parameter int unsigned NUM_LANES = 36
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic       [NUM_LANES-1:0]                    lane_fault_fail_s0,
    input  logic       [NUM_LANES-1:0][         CtxW-1:0] lane_fault_ctx_s0,
    input  logic       [NUM_LANES-1:0][SpadWordAddrW-1:0] lane_fault_word_s0,
    input  logic       [   NumCtx-1:0][     RingIdxW-1:0] cmd_spad_retire_idx,
    output logic       [   NumCtx-1:0]                    fault_busy_pending,
    output logic                                          spad_fault_valid,
    output scn_fault_t                                    spad_fault
);

  // Bit i is set when any bit at or below i is set
  function automatic logic [NUM_LANES-1:0] prefix_or(input logic [NUM_LANES-1:0] value);
    logic [NUM_LANES-1:0] result;
    result = value;
    for (int shift = 1; shift < int'(NUM_LANES); shift = shift * 2) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  // ----------------------------------------------------------------------------
  // First failing lane per context
  // ----------------------------------------------------------------------------

  logic [NumCtx-1:0][    NUM_LANES-1:0] ctx_hit_s0;
  logic [NumCtx-1:0][    NUM_LANES-1:0] ctx_first_s0;
  logic [NumCtx-1:0]                    ctx_new_s0;
  logic [NumCtx-1:0][SpadWordAddrW-1:0] ctx_word_s0;

  always_comb begin
    for (int c = 0; c < int'(NumCtx); c++) begin
      for (int lane = 0; lane < int'(NUM_LANES); lane++) begin
        ctx_hit_s0[c][lane] = lane_fault_fail_s0[lane] && (lane_fault_ctx_s0[lane] == CtxW'(c));
      end
      ctx_first_s0[c] = ctx_hit_s0[c] & ~(prefix_or(ctx_hit_s0[c]) << 1);
      ctx_new_s0[c]   = |ctx_hit_s0[c];
      ctx_word_s0[c]  = '0;
      for (int lane = 0; lane < int'(NUM_LANES); lane++) begin
        ctx_word_s0[c] = ctx_word_s0[c] | (ctx_first_s0[c][lane] ? lane_fault_word_s0[lane] : '0);
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Pending faults
  // ----------------------------------------------------------------------------

  // One fault per context is held until it is reported. A later fault of a
  // context that is still pending is dropped, because the fault unit records
  // only the first syndrome of a context.
  logic [NumCtx-1:0]                    pending_q;
  logic [NumCtx-1:0][SpadWordAddrW-1:0] pending_word_q;
  logic [NumCtx-1:0]                    report_grant;
  logic [  CtxW-1:0]                    report_ctx;
  logic                                 report_valid;

  scn_rr_arb #(
      .N(NumCtx)
  ) u_report_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (pending_q),
      .grant_accept(1'b1),
      .grant       (report_grant),
      .grant_index (report_ctx),
      .grant_valid (report_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= ctx_new_s0 | (pending_q & ~report_grant);
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    logic capture;

    assign capture = ctx_new_s0[c] & (~pending_q[c] | report_grant[c]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_word_q[c] <= '0;
      end else if (capture) begin
        pending_word_q[c] <= ctx_word_s0[c];
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Report register
  // ----------------------------------------------------------------------------

  // No lane request names its descriptor, so every partition fault reports the
  // oldest descriptor of the context that has not retired.

  logic       fault_valid_q;
  scn_fault_t fault_q;
  scn_fault_t fault_d;

  always_comb begin
    fault_d          = '0;
    fault_d.ctx      = report_ctx;
    fault_d.cause    = FAULT_PARTITION;
    fault_d.unit     = UNIT_SPAD;
    fault_d.desc_idx = cmd_spad_retire_idx[report_ctx];
    fault_d.addr     = MemAddrW'({pending_word_q[report_ctx], 4'b0000});
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_valid_q <= 1'b0;
    end else begin
      fault_valid_q <= report_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_q <= '0;
    end else if (report_valid) begin
      fault_q <= fault_d;
    end
  end

  assign spad_fault_valid   = fault_valid_q;
  assign spad_fault         = fault_q;
  assign fault_busy_pending = pending_q;

endmodule
