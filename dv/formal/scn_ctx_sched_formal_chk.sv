// ============================================================================
// scn_ctx_sched_formal_chk.sv
// Grant bound for backlogged contexts as concurrent assertions
// ============================================================================

module scn_ctx_sched_formal_chk
  import scn_pkg::*;
#(
    // Seven full turns of weight 15 plus one tile and the stager round trip
    // each, at the default QUANTUM of 256
    parameter int unsigned WAIT_BOUND = (NumCtx - 1) * (15 * 256 + 2 * TileCyclesMax + 64),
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
