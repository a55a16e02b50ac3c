// ============================================================================
// scn_ctx_sched_budget.sv
// High-priority array budget per window
// ============================================================================

module scn_ctx_sched_budget
  import scn_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  scn_ctx_cfg_t [NumCtx-1:0] host_all_ctx_cfg,
    // Only hp_window is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  scn_glb_cfg_t              host_all_glb_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [NumCtx-1:0] ctx_charge,
    input  logic         [NumCtx-1:0] fault_all_clear,
    output logic         [NumCtx-1:0] ctx_in_high
);

  localparam int unsigned BudgetW = 32;

  // ----------------------------------------------------------------------------
  // Window counter
  // ----------------------------------------------------------------------------

  // Counts down from hp_window - 1. The first cycle after reset starts a
  // window, so every budget is loaded before it is used.
  logic [BudgetW-1:0] window_left_q;
  logic               window_start;
  logic               window_enable;

  assign window_enable = host_all_glb_cfg.hp_window != '0;
  assign window_start  = window_left_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_left_q <= '0;
    end else if (window_start) begin
      window_left_q <= window_enable ? host_all_glb_cfg.hp_window - BudgetW'(1) : '0;
    end else begin
      window_left_q <= window_left_q - BudgetW'(1);
    end
  end

  // ----------------------------------------------------------------------------
  // Budgets
  // ----------------------------------------------------------------------------

  // A window of zero turns the budget rule off
  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    logic [BudgetW-1:0] budget_left_q;
    logic               budget_enable;
    logic               exhausted;

    assign budget_enable = window_start | fault_all_clear[c] |
        (ctx_charge[c] & (budget_left_q != '0));
    assign exhausted = window_enable & (budget_left_q == '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        budget_left_q <= '0;
      end else if (budget_enable) begin
        budget_left_q <= (window_start | fault_all_clear[c]) ?
            host_all_ctx_cfg[c].hp_budget : budget_left_q - BudgetW'(1);
      end
    end

    assign ctx_in_high[c] = host_all_ctx_cfg[c].high_prio & ~exhausted;
  end

endmodule
