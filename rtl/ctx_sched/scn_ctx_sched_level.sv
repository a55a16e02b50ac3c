// ============================================================================
// scn_ctx_sched_level.sv
// Deficit round-robin turn for one priority level
// ============================================================================

module scn_ctx_sched_level
  import scn_pkg::*;
#(
    parameter int unsigned SKIP_SHIFT_MAX = 8,
    localparam int unsigned SkipW = $clog2(SKIP_SHIFT_MAX + 1)
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                turn_enable,
    input  logic [NumCtx-1:0]                   level_member,
    input  logic [NumCtx-1:0]                   ctx_backlog,
    input  logic [NumCtx-1:0]                   ctx_work,
    input  logic [NumCtx-1:0]                   ctx_deficit_pos,
    input  logic [NumCtx-1:0][SKIP_SHIFT_MAX:0] ctx_skip_safe,
    input  logic [NumCtx-1:0]                   ctx_clear,
    output logic                                turn_valid,
    output logic [  CtxW-1:0]                   turn_ctx,
    output logic [NumCtx-1:0]                   turn_start,
    output logic [NumCtx-1:0]                   skip_ctx,
    output logic [ SkipW-1:0]                   skip_shift
);

  logic            turn_valid_q;
  logic [CtxW-1:0] turn_ctx_q;
  logic            keep;
  logic            stay;

  // ----------------------------------------------------------------------------
  // Current turn
  // ----------------------------------------------------------------------------

  // The holder keeps the turn while it is active at this level with credit
  // left
  assign keep = turn_valid_q & level_member[turn_ctx_q] & ctx_backlog[turn_ctx_q] &
      ctx_deficit_pos[turn_ctx_q] & ~ctx_clear[turn_ctx_q];

  // ----------------------------------------------------------------------------
  // Candidates
  // ----------------------------------------------------------------------------

  // Every active member takes part in a round, also one whose tile is
  // still waiting in the stager, because skipping it would cost it the
  // round's credit
  logic [NumCtx-1:0] candidate;

  assign candidate = level_member & ctx_backlog & ~ctx_clear & {NumCtx{turn_enable}};

  // An inactive holder with work and credit waits for its next tile only
  // while nobody else at this level could use the array
  assign stay = turn_valid_q & level_member[turn_ctx_q] & ~ctx_backlog[turn_ctx_q] &
      ctx_work[turn_ctx_q] & ctx_deficit_pos[turn_ctx_q] & ~ctx_clear[turn_ctx_q] &
      (candidate == '0);

  // ----------------------------------------------------------------------------
  // Round skip
  // ----------------------------------------------------------------------------

  // When no candidate has credit, 2^k whole rounds are added at once, with k
  // the largest shift that leaves every candidate without credit. Rounds in
  // which nobody is granted change nothing else, so the outcome matches
  // plain round-robin, and a quantum below one tile costs a few cycles
  // instead of one cycle per context and round.
  logic [SKIP_SHIFT_MAX:0] shift_safe;
  logic                    skip;

  always_comb begin
    for (int k = 0; k <= int'(SKIP_SHIFT_MAX); k++) begin
      shift_safe[k] = 1'b1;
      for (int c = 0; c < int'(NumCtx); c++) begin
        if (candidate[c] && !ctx_skip_safe[c][k]) begin
          shift_safe[k] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    skip_shift = '0;
    for (int k = 1; k <= int'(SKIP_SHIFT_MAX); k++) begin
      if (shift_safe[k]) begin
        skip_shift = SkipW'(k);
      end
    end
  end

  assign skip     = !keep && (candidate != '0) && shift_safe[0];
  assign skip_ctx = skip ? candidate : '0;

  // ----------------------------------------------------------------------------
  // Next holder, round-robin after the current one
  // ----------------------------------------------------------------------------

  logic [2*NumCtx-1:0] rotated;
  logic                next_valid;
  logic [    CtxW-1:0] next_offset;
  logic [    CtxW-1:0] next_ctx;
  logic                rotate;

  assign rotated = {candidate, candidate} >> (turn_ctx_q + CtxW'(1));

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
  assign rotate     = !keep && !skip && !stay;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_valid_q <= 1'b0;
      turn_ctx_q   <= CtxW'(NumCtx - 1);
    end else if (rotate) begin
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
    turn_start = '0;
    if (rotate && next_valid) begin
      turn_start[next_ctx] = 1'b1;
    end
  end

  assign turn_valid = turn_valid_q;
  assign turn_ctx   = turn_ctx_q;

endmodule
