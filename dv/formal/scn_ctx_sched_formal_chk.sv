// ============================================================================
// scn_ctx_sched_formal_chk.sv
// Grant bound for backlogged contexts as concurrent assertions
// ============================================================================

module scn_ctx_sched_formal_chk
  import scn_pkg::*;
#(
    // Seven turns of two quanta at weight 15 plus one tile, the overhead of
    // two tiles and the stager round trip each, at the default QUANTUM of 256
    parameter int unsigned WAIT_BOUND = (NumCtx - 1) * (2 * 15 * 256 + 2 * TileCyclesMax + 64),
    parameter int unsigned WaitW      = 20
) (
    input logic                      clk,
    input logic                      rst_n,
    input scn_ctx_cfg_t [NumCtx-1:0] host_all_ctx_cfg,
    input scn_glb_cfg_t              host_all_glb_cfg,
    input logic         [NumCtx-1:0] fault_all_stop,
    input logic         [NumCtx-1:0] fault_all_clear,
    input logic         [NumCtx-1:0] cmd_sched_tile_ready,
    input logic                      sched_cmd_grant_valid,
    input logic         [  CtxW-1:0] sched_cmd_grant_ctx,
    input logic                      stg_all_cancel_valid
);

  // ----------------------------------------------------------------------------
  // Checked configuration
  // ----------------------------------------------------------------------------

  // The bound holds for one priority level at the default quantum, with no
  // cancels. Outside that the wait counters stay at zero.
  logic any_high;
  logic checked;

  always_comb begin
    any_high = 1'b0;
    for (int c = 0; c < int'(NumCtx); c++) begin
      any_high = any_high | (host_all_ctx_cfg[c].enable & host_all_ctx_cfg[c].high_prio);
    end
  end

  assign checked = !any_high && (host_all_glb_cfg.quantum == QuantumReset) &&
      (fault_all_stop == '0) && (fault_all_clear == '0) && !stg_all_cancel_valid;

  // ----------------------------------------------------------------------------
  // Wait per context
  // ----------------------------------------------------------------------------

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    logic [WaitW-1:0] wait_q;
    logic             waiting;
    logic             granted;

    assign waiting = checked && cmd_sched_tile_ready[c] && host_all_ctx_cfg[c].enable;
    assign granted = sched_cmd_grant_valid && (sched_cmd_grant_ctx == CtxW'(c));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q <= '0;
      end else if (!waiting || granted) begin
        wait_q <= '0;
      end else if (wait_q != '1) begin
        wait_q <= wait_q + WaitW'(1);
      end
    end

    a_grant_bound :
    assert property (@(posedge clk) disable iff (!rst_n) wait_q <= WaitW'(WAIT_BOUND))
    else $error("%m: backlogged context waited past the grant bound");
  end

  // ----------------------------------------------------------------------------
  // Invariants of the induction proof
  // ----------------------------------------------------------------------------

  // The credit ceiling holds while weights, priorities and QUANTUM have not
  // changed since reset, because a turn keeps the quantum it started with,
  // and while nothing has been stopped, cleared or cancelled, because a
  // cancel credits a tile back on top of a new turn's quanta.
  localparam int unsigned DeficitW = WeightW + 20;

  logic                      settled_q;
  logic                      config_changed_q;
  scn_ctx_cfg_t [NumCtx-1:0] config_q;
  logic         [      15:0] quantum_cfg_q;
  logic                      config_change;

  always_comb begin
    config_change = (host_all_glb_cfg.quantum != quantum_cfg_q);
    for (int c = 0; c < int'(NumCtx); c++) begin
      config_change = config_change || (host_all_ctx_cfg[c].weight != config_q[c].weight) ||
          (host_all_ctx_cfg[c].high_prio != config_q[c].high_prio);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settled_q        <= 1'b0;
      config_changed_q <= 1'b0;
      config_q         <= '0;
      quantum_cfg_q    <= '0;
    end else begin
      settled_q        <= 1'b1;
      config_changed_q <= config_changed_q || (settled_q && (config_change || !checked));
      config_q         <= host_all_ctx_cfg;
      quantum_cfg_q    <= host_all_glb_cfg.quantum;
    end
  end

  for (genvar c = 0; c < NumCtx; c++) begin : g_inv
    logic signed [DeficitW-1:0] credit;
    logic signed [DeficitW-1:0] quantum;

    assign credit  = $signed(scn_ctx_sched.credit_q[c]);
    assign quantum = $signed(DeficitW'(scn_ctx_sched.quantum_q[c]));

    a_credit_top :
    assert property (@(posedge clk) disable iff (!rst_n)
        checked && !config_changed_q && !config_change |-> credit <= 2 * quantum)
    else $error("%m: credit above two quanta");

    a_credit_floor :
    assert property (@(posedge clk) disable iff (!rst_n) checked |-> credit >= -$signed(
        DeficitW'(2 * TileCyclesMax)
    ))
    else $error("%m: debt beyond two tiles");

    a_reserve :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(scn_ctx_sched.reserve_q[c]) <= 2 * TileCyclesMax)
    else $error("%m: more than two tiles reserved");

    a_sent :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(scn_ctx_sched.sent_cycles_q[c]) <= TileCyclesMax)
    else $error("%m: tile cost above the largest tile");

    a_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(scn_ctx_sched.g_hold[c].hold_q) <= scn_ctx_sched.EMPTY_HOLD)
    else $error("%m: backlog hold above its start value");
  end

  a_grant_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      scn_ctx_sched.grant_valid_q |-> scn_ctx_sched.outstanding_q)
  else $error("%m: grant without an outstanding tile");

endmodule

bind scn_ctx_sched scn_ctx_sched_formal_chk u_scn_ctx_sched_formal_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .host_all_ctx_cfg     (host_all_ctx_cfg),
    .host_all_glb_cfg     (host_all_glb_cfg),
    .fault_all_stop       (fault_all_stop),
    .fault_all_clear      (fault_all_clear),
    .cmd_sched_tile_ready (cmd_sched_tile_ready),
    .sched_cmd_grant_valid(sched_cmd_grant_valid),
    .sched_cmd_grant_ctx  (sched_cmd_grant_ctx),
    .stg_all_cancel_valid (stg_all_cancel_valid)
);
