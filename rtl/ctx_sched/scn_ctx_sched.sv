// ============================================================================
// scn_ctx_sched.sv
// Two-level deficit round-robin context scheduler
// ============================================================================

module scn_ctx_sched
  import scn_pkg::*;
#(
    parameter int unsigned EMPTY_HOLD = 4
) (
    input logic clk,
    input logic rst_n,

    // Configuration and context state
    input scn_ctx_cfg_t [NumCtx-1:0] host_all_ctx_cfg,
    input scn_glb_cfg_t              host_all_glb_cfg,
    input logic         [NumCtx-1:0] fault_all_stop,
    input logic         [NumCtx-1:0] fault_all_clear,

    // Command processor
    input  logic [     NumCtx-1:0]               cmd_sched_tile_ready,
    input  logic [     NumCtx-1:0]               cmd_sched_work,
    output logic                                 sched_cmd_grant_valid,
    output logic [       CtxW-1:0]               sched_cmd_grant_ctx,
    input  logic [     NumCtx-1:0]               cmd_sched_wd_count,
    input  logic [     NumCtx-1:0]               cmd_sched_progress,
    input  logic [     NumCtx-1:0][RingIdxW-1:0] cmd_sched_retire_idx,
    input  logic                                 cmd_sched_tile_valid,
    input  logic [       CtxW-1:0]               cmd_sched_tile_ctx,
    input  logic [TileCyclesW-1:0]               cmd_sched_tile_cycles,

    // Operand stager
    input  logic            stg_sched_slot_free,
    input  logic            stg_sched_pending_valid,
    input  logic [CtxW-1:0] stg_sched_pending_ctx,
    input  logic            stg_sched_owner_valid,
    input  logic [CtxW-1:0] stg_sched_owner_ctx,
    input  logic            stg_all_commit_valid,
    input  logic [CtxW-1:0] stg_all_commit_ctx,
    input  logic            stg_all_cancel_valid,
    input  logic [CtxW-1:0] stg_all_cancel_ctx,
    output logic            sched_stg_cancel,

    // DMA engine
    input logic [NumCtx-1:0] dma_sched_wait,

    // Fault and counter unit
    output logic                    sched_fault_valid,
    output scn_fault_t              sched_fault,
    output logic       [NumCtx-1:0] sched_fault_busy_inc,
    output logic       [NumCtx-1:0] sched_fault_stall_inc
);

  localparam int unsigned QuantumW = WeightW + 16;
  localparam int unsigned CreditW = QuantumW + 4;
  localparam int unsigned HoldW = $clog2(EMPTY_HOLD + 1);
  localparam int unsigned ReserveW = TileCyclesW + 1;
  localparam int unsigned OwedW = 4;

  // ----------------------------------------------------------------------------
  // Context status
  // ----------------------------------------------------------------------------

  logic [NumCtx-1:0] ctx_eligible;
  logic [NumCtx-1:0] ctx_ready;
  logic [NumCtx-1:0] ctx_work;
  logic [NumCtx-1:0] ctx_charge;
  logic [NumCtx-1:0] ctx_turn_wait;
  logic [NumCtx-1:0] ctx_uncommitted;
  logic [NumCtx-1:0] ctx_backlog;
  logic [NumCtx-1:0] ctx_in_high;
  logic [NumCtx-1:0] ctx_deficit_pos;
  logic [NumCtx-1:0] ctx_hold;
  logic              outstanding_q;
  logic [  CtxW-1:0] grant_ctx_q;

  always_comb begin
    for (int c = 0; c < int'(NumCtx); c++) begin
      ctx_eligible[c] = host_all_ctx_cfg[c].enable & ~fault_all_stop[c] & ~fault_all_clear[c];
      ctx_ready[c] = cmd_sched_tile_ready[c] & ctx_eligible[c];
      ctx_work[c] = cmd_sched_work[c] & ctx_eligible[c];
      ctx_charge[c] = stg_sched_owner_valid && (stg_sched_owner_ctx == CtxW'(c));
      ctx_turn_wait[c] = ctx_ready[c] & ~ctx_charge[c];
      ctx_uncommitted[c] = (outstanding_q && (grant_ctx_q == CtxW'(c))) ||
          (stg_sched_pending_valid && (stg_sched_pending_ctx == CtxW'(c)));
    end
  end

  // The command processor raises tile_ready again a few cycles after a
  // commit or cancel. A context with work stays active meanwhile, so it does
  // not lose its turn in that gap.
  for (genvar c = 0; c < NumCtx; c++) begin : g_hold
    logic [HoldW-1:0] hold_q;
    logic             restart;

    assign restart = (stg_all_commit_valid && (stg_all_commit_ctx == CtxW'(c))) ||
        (stg_all_cancel_valid && (stg_all_cancel_ctx == CtxW'(c)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_q <= '0;
      end else if (fault_all_clear[c]) begin
        hold_q <= '0;
      end else if (restart) begin
        hold_q <= HoldW'(EMPTY_HOLD);
      end else if (hold_q != '0) begin
        hold_q <= hold_q - HoldW'(1);
      end
    end

    assign ctx_hold[c] = (restart | (hold_q != '0)) & ctx_work[c];
  end

  // Outside the process above, which the hold terms read back through
  // ctx_work, so that no word-level loop is formed
  assign ctx_backlog = (ctx_ready | ctx_uncommitted | ctx_hold) & ctx_eligible;

  // ----------------------------------------------------------------------------
  // High-priority budget
  // ----------------------------------------------------------------------------

  scn_ctx_sched_budget u_budget (
      .clk             (clk),
      .rst_n           (rst_n),
      .host_all_ctx_cfg(host_all_ctx_cfg),
      .host_all_glb_cfg(host_all_glb_cfg),
      .ctx_charge      (ctx_charge),
      .fault_all_clear (fault_all_clear),
      .ctx_in_high     (ctx_in_high)
  );

  // ----------------------------------------------------------------------------
  // Level inputs
  // ----------------------------------------------------------------------------

  // The levels see backlog, membership and clear one cycle late. Unit inputs
  // then start no path through the round skip into the deficits, which would
  // not fit 2.5 ns behind the input delay. The grant itself still uses the
  // current readiness and level.
  logic [NumCtx-1:0] backlog_q;
  logic [NumCtx-1:0] work_q;
  logic [NumCtx-1:0] in_high_q;
  logic [NumCtx-1:0] clear_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backlog_q <= '0;
      work_q    <= '0;
      in_high_q <= '0;
      clear_q   <= '0;
    end else begin
      backlog_q <= ctx_backlog;
      work_q    <= ctx_work;
      in_high_q <= ctx_in_high;
      clear_q   <= fault_all_clear;
    end
  end

  // ----------------------------------------------------------------------------
  // Turns per level
  // ----------------------------------------------------------------------------

  localparam int unsigned SkipShiftMax = 8;
  localparam int unsigned SkipW = $clog2(SkipShiftMax + 1);

  logic                              high_turn_valid;
  logic [  CtxW-1:0]                 high_turn_ctx;
  logic [NumCtx-1:0]                 high_turn_start;
  logic [NumCtx-1:0]                 high_skip_ctx;
  logic [ SkipW-1:0]                 high_skip_shift;
  logic                              low_turn_valid;
  logic [  CtxW-1:0]                 low_turn_ctx;
  logic [NumCtx-1:0]                 low_turn_start;
  logic [NumCtx-1:0]                 low_skip_ctx;
  logic [ SkipW-1:0]                 low_skip_shift;
  logic [NumCtx-1:0][SkipShiftMax:0] ctx_skip_safe;
  logic                              quantum_valid_q;

  scn_ctx_sched_level #(
      .SKIP_SHIFT_MAX(SkipShiftMax)
  ) u_high_level (
      .clk            (clk),
      .rst_n          (rst_n),
      .turn_enable    (quantum_valid_q),
      .level_member   (in_high_q),
      .ctx_backlog    (backlog_q),
      .ctx_work       (work_q),
      .ctx_deficit_pos(ctx_deficit_pos),
      .ctx_skip_safe  (ctx_skip_safe),
      .ctx_clear      (clear_q),
      .turn_valid     (high_turn_valid),
      .turn_ctx       (high_turn_ctx),
      .turn_start     (high_turn_start),
      .skip_ctx       (high_skip_ctx),
      .skip_shift     (high_skip_shift)
  );

  scn_ctx_sched_level #(
      .SKIP_SHIFT_MAX(SkipShiftMax)
  ) u_low_level (
      .clk            (clk),
      .rst_n          (rst_n),
      .turn_enable    (quantum_valid_q),
      .level_member   (~in_high_q),
      .ctx_backlog    (backlog_q),
      .ctx_work       (work_q),
      .ctx_deficit_pos(ctx_deficit_pos),
      .ctx_skip_safe  (ctx_skip_safe),
      .ctx_clear      (clear_q),
      .turn_valid     (low_turn_valid),
      .turn_ctx       (low_turn_ctx),
      .turn_start     (low_turn_start),
      .skip_ctx       (low_skip_ctx),
      .skip_shift     (low_skip_shift)
  );

  // ----------------------------------------------------------------------------
  // Reserved tile cycles
  // ----------------------------------------------------------------------------

  // A tile's array cycles are charged ahead when the stager takes it, and
  // the reservation is paid off one per cycle in which the array is
  // assigned to the context. An assigned cycle with nothing reserved
  // (restore wait, bubble) is charged as it occurs or, when it meets a turn
  // start, a few cycles later, so the credit is charged exactly the assigned
  // cycles plus the reservation. A context holds at most one uncommitted
  // tile and one streaming tile, so the reservation stays below two tiles.
  logic [NumCtx-1:0][   ReserveW-1:0] reserve_q;
  logic [NumCtx-1:0][TileCyclesW-1:0] sent_cycles_q;
  logic [NumCtx-1:0]                  ctx_pay;
  logic [NumCtx-1:0]                  ctx_over;
  logic [NumCtx-1:0]                  ctx_sent;
  logic [NumCtx-1:0]                  ctx_dropped;
  logic [NumCtx-1:0][   ReserveW-1:0] refund;
  logic [NumCtx-1:0][    CreditW-1:0] drop_charge;
  logic [NumCtx-1:0]                  ctx_turn_add;
  logic [NumCtx-1:0]                  ctx_over_now;

  for (genvar c = 0; c < NumCtx; c++) begin : g_reserve
    logic [ReserveW-1:0] after_pay;
    logic [ReserveW-1:0] reserve_d;
    logic [ReserveW-1:0] reserve_less;
    logic [ReserveW-1:0] refund_unpaid;
    logic [ReserveW-1:0] refund_paid;
    logic                reserve_empty;

    assign ctx_sent[c] = cmd_sched_tile_valid && (cmd_sched_tile_ctx == CtxW'(c));
    assign ctx_dropped[c] = stg_all_cancel_valid && (stg_all_cancel_ctx == CtxW'(c));
    assign reserve_empty = reserve_q[c] == '0;
    assign ctx_pay[c] = ctx_charge[c] && !reserve_empty;
    assign ctx_over[c] = ctx_charge[c] && reserve_empty;
    assign ctx_turn_add[c] = high_turn_start[c] | low_turn_start[c] | high_skip_ctx[c] |
        low_skip_ctx[c];
    assign ctx_over_now[c] = ctx_over[c] & ~ctx_turn_add[c];
    assign after_pay = reserve_q[c] - ReserveW'(ctx_pay[c]);

    // The dropped tile is the newest, so its unpaid part is what is left of
    // its own cycles. Both outcomes of this cycle's payment are formed from
    // registers, so the owner input only selects one ahead of the credit add.
    assign reserve_less = reserve_q[c] - ReserveW'(1);
    assign refund_unpaid = (reserve_q[c] > ReserveW'(sent_cycles_q[c])) ?
        ReserveW'(sent_cycles_q[c]) : reserve_q[c];
    assign refund_paid = (reserve_less > ReserveW'(sent_cycles_q[c])) ?
        ReserveW'(sent_cycles_q[c]) : reserve_less;
    assign refund[c] = ctx_pay[c] ? refund_paid : refund_unpaid;

    // Credit change of a drop. With nothing reserved the refund is zero and
    // the assigned cycle costs one, so the owner input selects last here too.
    assign drop_charge[c] = !ctx_charge[c] ? CreditW'(refund_unpaid) :
        (reserve_empty ? {CreditW{ctx_over_now[c]}} : CreditW'(refund_paid));

    always_comb begin
      if (ctx_sent[c]) begin
        reserve_d = after_pay + ReserveW'(cmd_sched_tile_cycles);
      end else if (ctx_dropped[c]) begin
        reserve_d = after_pay - refund[c];
      end else begin
        reserve_d = after_pay;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reserve_q[c] <= '0;
      end else if (fault_all_clear[c]) begin
        reserve_q[c] <= '0;
      end else begin
        reserve_q[c] <= reserve_d;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sent_cycles_q[c] <= '0;
      end else if (ctx_sent[c]) begin
        sent_cycles_q[c] <= cmd_sched_tile_cycles;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Credits
  // ----------------------------------------------------------------------------

  // The quantum is weight x QUANTUM array cycles, where a weight or QUANTUM
  // of 0 counts as 1. It is registered so the credit stage holds only its
  // own adder, and no turn starts before the first quantum is loaded. The
  // credit is kept as its own register, so grants and turns read it without
  // a subtract.
  logic [NumCtx-1:0][QuantumW-1:0] quantum_q;
  logic [NumCtx-1:0][ CreditW-1:0] credit_q;
  logic [NumCtx-1:0][   OwedW-1:0] owed_q;
  logic [NumCtx-1:0]               ctx_holder;
  logic [      15:0]               quantum_unit;

  assign quantum_unit = (host_all_glb_cfg.quantum == '0) ? 16'd1 : host_all_glb_cfg.quantum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quantum_valid_q <= 1'b0;
    end else begin
      quantum_valid_q <= 1'b1;
    end
  end

  always_comb begin
    ctx_holder = '0;
    if (high_turn_valid) begin
      ctx_holder[high_turn_ctx] = 1'b1;
    end
    if (low_turn_valid) begin
      ctx_holder[low_turn_ctx] = 1'b1;
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_credit
    localparam int unsigned SkipSumW = CreditW + SkipShiftMax;

    logic [WeightW-1:0] weight;
    logic [CreditW-1:0] quantum;
    logic [CreditW-1:0] charge;
    logic [CreditW-1:0] charge_carry;
    logic               defer;
    logic               pay;
    logic [CreditW-1:0] owed_charge;
    logic [CreditW-1:0] turn_add;
    logic [CreditW-1:0] base;
    logic [CreditW-1:0] skip_credit;
    logic [  SkipW-1:0] shift;
    logic               start;
    logic               skip;
    logic               above_quantum;
    logic               clip;
    logic               drop;

    assign weight = (host_all_ctx_cfg[c].weight == '0) ? WeightW'(1) : host_all_ctx_cfg[c].weight;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        quantum_q[c] <= '0;
      end else begin
        quantum_q[c] <= QuantumW'(weight) * QuantumW'(quantum_unit);
      end
    end

    assign quantum = CreditW'(quantum_q[c]);

    // Round skip: 2^k quanta still leave the credit at or below zero
    for (genvar k = 0; k <= SkipShiftMax; k++) begin : g_safe
      logic [SkipSumW-1:0] sum;

      assign sum = {{SkipShiftMax{credit_q[c][CreditW-1]}}, credit_q[c]} +
          (SkipSumW'(quantum_q[c]) << k);
      assign ctx_skip_safe[c][k] = sum[SkipSumW-1] || (sum == '0);
    end

    assign skip = high_skip_ctx[c] | low_skip_ctx[c];
    assign shift = high_skip_ctx[c] ? high_skip_shift : low_skip_shift;
    assign skip_credit = quantum << shift;
    assign start = high_turn_start[c] | low_turn_start[c];
    assign turn_add = start ? quantum : (skip ? skip_credit : '0);

    // An assigned cycle past the reservation that meets a turn start or a
    // round skip is owed, and every owed cycle is charged in the next cycle
    // without either and without a tile cost. Charged at once, it would
    // cancel a quantum or skip of one cycle, and the context would never
    // reach credit while its last tile drains.
    assign defer = ctx_over[c] & ctx_turn_add[c];
    assign pay = (owed_q[c] != '0) & !ctx_turn_add[c];
    assign owed_charge = ctx_over_now[c] ? ~CreditW'(owed_q[c]) : -CreditW'(owed_q[c]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owed_q[c] <= '0;
      end else if (fault_all_clear[c]) begin
        owed_q[c] <= '0;
      end else if (defer) begin
        owed_q[c] <= owed_q[c] + OwedW'(1);
      end else if (pay && !drop && !ctx_sent[c] && !ctx_dropped[c]) begin
        owed_q[c] <= '0;
      end
    end

    // Tile costs and refunds come from unit inputs late in the cycle. A cost
    // is subtracted as its complement and a carry into the credit add, so
    // no negation sits ahead of the adder. An assigned cycle past the
    // reservation takes away the carry, or adds all ones.
    always_comb begin
      if (ctx_sent[c]) begin
        charge = ~CreditW'(cmd_sched_tile_cycles);
      end else if (ctx_dropped[c]) begin
        charge = drop_charge[c];
      end else begin
        charge = pay ? owed_charge : {CreditW{ctx_over_now[c]}};
      end
    end

    assign charge_carry = CreditW'(ctx_sent[c] && !ctx_over_now[c]);

    // A context off the turn keeps at most one quantum, so a turn starts
    // with at most two. Without work and activity it keeps only its debt.
    assign above_quantum = !credit_q[c][CreditW-1] && (credit_q[c] > quantum);
    assign clip = !ctx_holder[c] && above_quantum;
    assign drop = !backlog_q[c] && !work_q[c] && ctx_deficit_pos[c];
    assign base = clip ? quantum : credit_q[c];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_q[c] <= '0;
      end else if (fault_all_clear[c] || drop) begin
        credit_q[c] <= '0;
      end else begin
        credit_q[c] <= base + turn_add + charge + charge_carry;
      end
    end

    assign ctx_deficit_pos[c] = !credit_q[c][CreditW-1] && (credit_q[c] != '0);
  end

  // ----------------------------------------------------------------------------
  // Grant
  // ----------------------------------------------------------------------------

  // A high-priority context with work, even between two of its tiles,
  // holds the low level back
  logic            high_present;
  logic            slot_open;
  logic            select_valid;
  logic [CtxW-1:0] select_ctx;
  logic            select_member;
  logic            grant_fire;
  logic            grant_valid_q;
  logic            tile_arrived;

  assign high_present = |(ctx_backlog & ctx_in_high);
  assign slot_open = stg_sched_slot_free & ~stg_sched_pending_valid & ~outstanding_q;
  assign select_valid = high_present ? high_turn_valid : low_turn_valid;
  assign select_ctx = high_present ? high_turn_ctx : low_turn_ctx;
  assign select_member = high_present ? ctx_in_high[select_ctx] : ~ctx_in_high[select_ctx];
  assign grant_fire    = slot_open & select_valid & select_member & ctx_ready[select_ctx] &
      ctx_deficit_pos[select_ctx];

  // The granted tile is outstanding until the stager holds it or drops it
  assign tile_arrived = (stg_sched_pending_valid && (stg_sched_pending_ctx == grant_ctx_q)) ||
      (stg_all_commit_valid && (stg_all_commit_ctx == grant_ctx_q)) ||
      (stg_all_cancel_valid && (stg_all_cancel_ctx == grant_ctx_q)) || fault_all_clear[grant_ctx_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= 1'b0;
    end else if (grant_fire) begin
      outstanding_q <= 1'b1;
    end else if (tile_arrived) begin
      outstanding_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid_q <= 1'b0;
    end else begin
      grant_valid_q <= grant_fire;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_ctx_q <= '0;
    end else if (grant_fire) begin
      grant_ctx_q <= select_ctx;
    end
  end

  assign sched_cmd_grant_valid = grant_valid_q;
  assign sched_cmd_grant_ctx   = grant_ctx_q;

  // ----------------------------------------------------------------------------
  // High-priority replacement
  // ----------------------------------------------------------------------------

  logic cancel_fire;
  logic cancel_q;
  logic cancel_sent_q;

  assign cancel_fire = stg_sched_pending_valid & ~cancel_sent_q & (|(ctx_ready & ctx_in_high)) &
      ~ctx_in_high[stg_sched_pending_ctx];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_q      <= 1'b0;
      cancel_sent_q <= 1'b0;
    end else begin
      cancel_q      <= cancel_fire;
      cancel_sent_q <= stg_sched_pending_valid & (cancel_sent_q | cancel_fire);
    end
  end

  assign sched_stg_cancel = cancel_q;

  // ----------------------------------------------------------------------------
  // Counter pulses
  // ----------------------------------------------------------------------------

  logic [NumCtx-1:0] busy_inc_q;
  logic [NumCtx-1:0] stall_inc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_inc_q  <= '0;
      stall_inc_q <= '0;
    end else begin
      busy_inc_q  <= ctx_charge;
      stall_inc_q <= ctx_turn_wait;
    end
  end

  assign sched_fault_busy_inc  = busy_inc_q;
  assign sched_fault_stall_inc = stall_inc_q;

  // ----------------------------------------------------------------------------
  // Watchdogs
  // ----------------------------------------------------------------------------

  scn_ctx_sched_wdog u_wdog (
      .clk                 (clk),
      .rst_n               (rst_n),
      .host_all_ctx_cfg    (host_all_ctx_cfg),
      .fault_all_stop      (fault_all_stop),
      .fault_all_clear     (fault_all_clear),
      .cmd_sched_wd_count  (cmd_sched_wd_count),
      .cmd_sched_progress  (cmd_sched_progress),
      .cmd_sched_retire_idx(cmd_sched_retire_idx),
      .dma_sched_wait      (dma_sched_wait),
      .ctx_turn_wait       (ctx_turn_wait),
      .sched_fault_valid   (sched_fault_valid),
      .sched_fault         (sched_fault)
  );

endmodule
