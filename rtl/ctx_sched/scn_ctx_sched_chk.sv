// ============================================================================
// scn_ctx_sched_chk.sv
// Grant, cancel and fault assertions for the scheduler
// ============================================================================

module scn_ctx_sched_chk
  import scn_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic       [     NumCtx-1:0]                fault_all_stop,
    input logic       [     NumCtx-1:0]                fault_all_clear,
    input logic                                        stg_sched_slot_free,
    input logic                                        stg_sched_pending_valid,
    input logic       [       CtxW-1:0]                stg_sched_pending_ctx,
    input logic                                        stg_all_commit_valid,
    input logic                                        stg_all_cancel_valid,
    input logic       [       CtxW-1:0]                stg_all_cancel_ctx,
    input logic                                        cmd_sched_tile_valid,
    input logic       [       CtxW-1:0]                cmd_sched_tile_ctx,
    input logic       [TileCyclesW-1:0]                cmd_sched_tile_cycles,
    input logic                                        sched_cmd_grant_valid,
    input logic                                        sched_stg_cancel,
    input logic                                        sched_fault_valid,
    input scn_fault_t                                  sched_fault,
    input logic       [     NumCtx-1:0]                sched_fault_busy_inc,
    input logic       [     NumCtx-1:0]                sched_fault_stall_inc,
    input logic                                        grant_fire,
    input logic       [       CtxW-1:0]                select_ctx,
    input logic       [     NumCtx-1:0]                ctx_ready,
    input logic       [     NumCtx-1:0]                ctx_in_high,
    input logic                                        outstanding_q,
    input logic       [       CtxW-1:0]                grant_ctx_q,
    input logic       [     NumCtx-1:0][TileCyclesW:0] reserve_q,
    input logic                                        quantum_valid_q,
    input logic       [     NumCtx-1:0]                high_turn_start,
    input logic       [     NumCtx-1:0]                low_turn_start,
    input logic       [     NumCtx-1:0]                high_skip_ctx,
    input logic       [     NumCtx-1:0]                low_skip_ctx,
    input logic       [     NumCtx-1:0]                ctx_deficit_pos,
    input logic       [     NumCtx-1:0]                ctx_backlog,
    input logic       [     NumCtx-1:0]                ctx_holder,
    input logic       [     NumCtx-1:0][ WeightW+19:0] credit_q,
    input logic       [     NumCtx-1:0][ WeightW+15:0] quantum_q,
    input logic       [     NumCtx-1:0][          3:0] owed_q
);

  localparam int unsigned IdleBound = 32;
  localparam int unsigned IdleW = 6;

  // ----------------------------------------------------------------------------
  // Grants
  // ----------------------------------------------------------------------------

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        sched_cmd_grant_valid,
        sched_stg_cancel,
        sched_fault_valid,
        sched_fault_busy_inc,
        sched_fault_stall_inc
      }
  ))
  else $error("%m: unknown output");

  a_grant_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) sched_cmd_grant_valid |-> $past(
      stg_sched_slot_free && !stg_sched_pending_valid
  ))
  else $error("%m: grant while the stager slot was taken");

  a_grant_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_fire |-> ctx_ready[select_ctx] && !fault_all_stop[select_ctx])
  else $error("%m: grant to a context without a ready tile");

  a_grant_high_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_fire && (|(ctx_ready & ctx_in_high)) |-> ctx_in_high[select_ctx])
  else $error("%m: low level granted while a high-level context was ready");

  a_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) grant_fire |-> !outstanding_q)
  else $error("%m: second grant before the first tile arrived");

  a_grant_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_cmd_grant_valid |=> !sched_cmd_grant_valid)
  else $error("%m: grant longer than one cycle");

  // ----------------------------------------------------------------------------
  // Turns and round skips
  // ----------------------------------------------------------------------------

  a_no_turn_before_quantum :
  assert property (@(posedge clk) disable iff (!rst_n)
      !quantum_valid_q |-> (high_turn_start | low_turn_start) == '0)
  else $error("%m: turn started before the quantum was loaded");

  a_one_start_per_level :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      high_turn_start
  ) && $onehot0(
      low_turn_start
  ))
  else $error("%m: two turns started in one level");

  a_skip_not_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((high_skip_ctx | low_skip_ctx) & (high_turn_start | low_turn_start)) == '0)
  else $error("%m: round skip and turn start for one context");

  a_skip_levels_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) (high_skip_ctx & low_skip_ctx) == '0)
  else $error("%m: context skipped in both levels");

  // A skip adds only rounds in which the context stays without credit. A
  // dropped tile in the same cycle returns its cycles on top.
  for (genvar c = 0; c < NumCtx; c++) begin : g_skip
    logic dropped;

    assign dropped = stg_all_cancel_valid && (stg_all_cancel_ctx == CtxW'(c));

    a_skip_no_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
        (high_skip_ctx[c] || low_skip_ctx[c]) && !fault_all_clear[c] && !dropped
        |=> !ctx_deficit_pos[c])
    else $error("%m: round skip gave a context credit");

    a_skip_without_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
        high_skip_ctx[c] || low_skip_ctx[c] |-> !ctx_deficit_pos[c])
    else $error("%m: round skip while a context had credit");
  end

  // ----------------------------------------------------------------------------
  // Work conservation
  // ----------------------------------------------------------------------------

  // While the stager slot is empty and some context may be granted, a grant
  // follows within the bound of the interface specification
  logic             high_active;
  logic             may_grant;
  logic             sched_idle;
  logic [IdleW-1:0] idle_run_q;

  assign high_active = |(ctx_backlog & ctx_in_high);
  assign may_grant   = |(ctx_ready & (high_active ? ctx_in_high : '1));
  assign sched_idle  = stg_sched_slot_free && !stg_sched_pending_valid && !outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_run_q <= '0;
    end else if (sched_idle && may_grant && !grant_fire) begin
      idle_run_q <= (idle_run_q == '1) ? idle_run_q : idle_run_q + IdleW'(1);
    end else begin
      idle_run_q <= '0;
    end
  end

  a_idle_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_idle && may_grant |-> 32'(idle_run_q) < IdleBound)
  else $error("%m: scheduler idle past its bound while a context could be granted");

  // A context off the turn keeps at most one quantum from the second cycle
  // after it hands on the turn. A refund lifts it for one cycle. The cut
  // uses the quantum of the cycle before, so after a lower WEIGHT or QUANTUM
  // the credit may stand at the old quantum for one cycle.
  for (genvar c = 0; c < NumCtx; c++) begin : g_kept
    logic                holder_q;
    logic [WeightW+15:0] quantum_prev_q;
    logic [WeightW+15:0] quantum_kept;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        holder_q       <= 1'b0;
        quantum_prev_q <= '0;
      end else begin
        holder_q       <= ctx_holder[c];
        quantum_prev_q <= quantum_q[c];
      end
    end

    assign quantum_kept = (quantum_prev_q > quantum_q[c]) ? quantum_prev_q : quantum_q[c];

    a_kept_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
        !ctx_holder[c] && !holder_q && !stg_all_cancel_valid && !$past(
        stg_all_cancel_valid
    ) |-> $signed(
        credit_q[c]
    ) <= $signed(
        {4'd0, quantum_kept}
    ))
    else $error("%m: credit off the turn above one quantum");
  end

  // ----------------------------------------------------------------------------
  // Tile cost
  // ----------------------------------------------------------------------------

  // The cost of a granted tile arrives with the tile in the stager slot, so
  // the next grant decision already sees it
  a_cost_with_tile :
  assert property (@(posedge clk) disable iff (!rst_n)
      outstanding_q && stg_sched_pending_valid && (stg_sched_pending_ctx == grant_ctx_q)
      |-> cmd_sched_tile_valid && (cmd_sched_tile_ctx == grant_ctx_q))
  else $error("%m: granted tile reached the stager without its cost");

  a_cost_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_sched_tile_valid |-> (cmd_sched_tile_cycles != '0) &&
      (cmd_sched_tile_cycles <= TileCyclesW'(TileCyclesMax)))
  else $error("%m: tile cost of zero or past one tile");

  // The reservation holds at most the streaming tile and the pending one
  for (genvar c = 0; c < NumCtx; c++) begin : g_reserve
    a_reserve_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        reserve_q[c] <= (TileCyclesW + 1)'(2 * TileCyclesMax))
    else $error("%m: reserved cycles past two tiles");

    a_cost_one_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        cmd_sched_tile_valid && (cmd_sched_tile_ctx == CtxW'(c)) |->
        reserve_q[c] <= (TileCyclesW + 1)'(TileCyclesMax))
    else $error("%m: tile cost while the previous tile is still reserved in full");
  end

  // Owed cycles are paid in the first cycle without a turn start, round
  // skip or tile cost. Round skips climb a debt of two tiles in at most a
  // dozen cycles, so the count never wraps.
  for (genvar c = 0; c < NumCtx; c++) begin : g_owed
    a_owed_bound :
    assert property (@(posedge clk) disable iff (!rst_n) owed_q[c] != 4'hf)
    else $error("%m: owed assigned cycles about to wrap");
  end

  // ----------------------------------------------------------------------------
  // Cancel
  // ----------------------------------------------------------------------------

  a_cancel_pending :
  assert property (@(posedge clk) disable iff (!rst_n) sched_stg_cancel |-> $past(
      stg_sched_pending_valid
  ))
  else $error("%m: cancel without a pending tile");

  a_cancel_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sched_stg_cancel |=> !sched_stg_cancel)
  else $error("%m: cancel longer than one cycle");

  a_commit_cancel_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(stg_all_commit_valid && stg_all_cancel_valid))
  else $error("%m: commit and cancel in one cycle");

  // ----------------------------------------------------------------------------
  // Counters and faults
  // ----------------------------------------------------------------------------

  a_busy_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sched_fault_busy_inc))
  else $error("%m: two contexts charged in one cycle");

  a_busy_not_stall :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sched_fault_busy_inc & sched_fault_stall_inc) == '0)
  else $error("%m: a context both charged and stalled");

  a_fault_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_fault_valid |-> sched_fault.cause == FAULT_WATCHDOG && sched_fault.unit == UNIT_SCHED &&
      !$isunknown(
      sched_fault
  ))
  else $error("%m: malformed fault report");

  logic [NumCtx-1:0] reported_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reported_q <= '0;
    end else begin
      for (int c = 0; c < int'(NumCtx); c++) begin
        if (fault_all_clear[c]) begin
          reported_q[c] <= 1'b0;
        end else if (sched_fault_valid && sched_fault.ctx == CtxW'(c)) begin
          reported_q[c] <= 1'b1;
        end
      end
    end
  end

  a_fault_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_fault_valid |-> !reported_q[sched_fault.ctx])
  else $error("%m: second watchdog fault before a clear");

endmodule

bind scn_ctx_sched scn_ctx_sched_chk u_scn_ctx_sched_chk (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .fault_all_stop         (fault_all_stop),
    .fault_all_clear        (fault_all_clear),
    .stg_sched_slot_free    (stg_sched_slot_free),
    .stg_sched_pending_valid(stg_sched_pending_valid),
    .stg_sched_pending_ctx  (stg_sched_pending_ctx),
    .stg_all_commit_valid   (stg_all_commit_valid),
    .stg_all_cancel_valid   (stg_all_cancel_valid),
    .stg_all_cancel_ctx     (stg_all_cancel_ctx),
    .cmd_sched_tile_valid   (cmd_sched_tile_valid),
    .cmd_sched_tile_ctx     (cmd_sched_tile_ctx),
    .cmd_sched_tile_cycles  (cmd_sched_tile_cycles),
    .sched_cmd_grant_valid  (sched_cmd_grant_valid),
    .sched_stg_cancel       (sched_stg_cancel),
    .sched_fault_valid      (sched_fault_valid),
    .sched_fault            (sched_fault),
    .sched_fault_busy_inc   (sched_fault_busy_inc),
    .sched_fault_stall_inc  (sched_fault_stall_inc),
    .grant_fire             (grant_fire),
    .select_ctx             (select_ctx),
    .ctx_ready              (ctx_ready),
    .ctx_in_high            (ctx_in_high),
    .outstanding_q          (outstanding_q),
    .grant_ctx_q            (grant_ctx_q),
    .reserve_q              (reserve_q),
    .quantum_valid_q        (quantum_valid_q),
    .high_turn_start        (high_turn_start),
    .low_turn_start         (low_turn_start),
    .high_skip_ctx          (high_skip_ctx),
    .low_skip_ctx           (low_skip_ctx),
    .ctx_deficit_pos        (ctx_deficit_pos),
    .ctx_backlog            (ctx_backlog),
    .ctx_holder             (ctx_holder),
    .credit_q               (credit_q),
    .quantum_q              (quantum_q),
    .owed_q                 (owed_q)
);
