// ============================================================================
// scn_ctx_sched_level.sv
// Deficit round-robin turn for one priority level
// ============================================================================

module scn_ctx_sched_level
  import scn_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic [NumCtx-1:0] level_member,
    input  logic [NumCtx-1:0] ctx_backlog,
    input  logic [NumCtx-1:0] ctx_ready,
    input  logic [NumCtx-1:0] ctx_deficit_pos,
    input  logic [NumCtx-1:0] ctx_clear,
    output logic              turn_valid,
    output logic [  CtxW-1:0] turn_ctx,
    output logic [NumCtx-1:0] turn_start,
    output logic [NumCtx-1:0] turn_forfeit
);

  logic            turn_valid_q;
  logic [CtxW-1:0] turn_ctx_q;
  logic            keep;
  logic            empty;

  // ----------------------------------------------------------------------------
  // Current turn
  // ----------------------------------------------------------------------------

  // The holder keeps the array while it has work at this level and credit
  // left. A holder that runs out of work drops its remaining credit.
  assign keep = turn_valid_q & level_member[turn_ctx_q] & ctx_backlog[turn_ctx_q] &
      ctx_deficit_pos[turn_ctx_q] & ~ctx_clear[turn_ctx_q];
  assign empty = turn_valid_q & ~ctx_backlog[turn_ctx_q];

  // ----------------------------------------------------------------------------
  // Next holder, round-robin after the current one
  // ----------------------------------------------------------------------------

  logic [  NumCtx-1:0] candidate;
  logic [2*NumCtx-1:0] rotated;
  logic                next_valid;
  logic [    CtxW-1:0] next_offset;
  logic [    CtxW-1:0] next_ctx;

  assign candidate = level_member & ctx_ready & ~ctx_clear;
  assign rotated   = {candidate, candidate} >> (turn_ctx_q + CtxW'(1));

  always_comb begin
    next_offset = '0;
    for (int i = int'(NumCtx) - 1; i >= 0; i--) begin
      if (rotated[i]) begin
        next_offset = CtxW'(i);
      end
    end
  end

  assign next_valid = |candidate;
  assign next_ctx   = turn_ctx_q + CtxW'(1) + next_offset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_valid_q <= 1'b0;
      turn_ctx_q   <= CtxW'(NumCtx - 1);
    end else if (!keep) begin
      turn_valid_q <= next_valid;
      if (next_valid) begin
        turn_ctx_q <= next_ctx;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------

  always_comb begin
    turn_start   = '0;
    turn_forfeit = '0;
    if (!keep && next_valid) begin
      turn_start[next_ctx] = 1'b1;
    end
    if (!keep && empty) begin
      turn_forfeit[turn_ctx_q] = 1'b1;
    end
  end

  assign turn_valid = turn_valid_q;
  assign turn_ctx   = turn_ctx_q;

endmodule
