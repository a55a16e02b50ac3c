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

  // Position of the cycle in its window, from 1. Both counts go up and are
  // compared with the registers of this cycle, so a new HP_WINDOW or
  // HP_BUDGET applies to the running window, and a window already longer
  // than a lowered HP_WINDOW ends at once.
  logic [BudgetW-1:0] window_cycle_q;
  logic               window_enable;
  logic               window_end;

  assign window_enable = host_all_glb_cfg.hp_window != '0;
  assign window_end    = !window_enable || (window_cycle_q >= host_all_glb_cfg.hp_window);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_cycle_q <= BudgetW'(1);
    end else begin
      window_cycle_q <= window_end ? BudgetW'(1) : window_cycle_q + BudgetW'(1);
    end
  end

  // ----------------------------------------------------------------------------
  // Budgets
  // ----------------------------------------------------------------------------

  // A window of zero turns the budget rule off. The comparison is
  // registered, so the levels and the grant read a flop.
  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    logic [BudgetW-1:0] used_q;
    logic [BudgetW-1:0] used_d;
    logic               used_enable;
    logic               exhausted_q;

    assign used_enable = window_end | fault_all_clear[c] | ctx_charge[c];
    assign used_d = (window_end | fault_all_clear[c]) ? '0 : used_q + BudgetW'(ctx_charge[c]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        used_q <= '0;
      end else if (used_enable) begin
        used_q <= used_d;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        exhausted_q <= 1'b0;
      end else begin
        exhausted_q <= window_enable && (used_d >= host_all_ctx_cfg[c].hp_budget);
      end
    end

    assign ctx_in_high[c] = host_all_ctx_cfg[c].high_prio & ~exhausted_q;
  end

endmodule
