// ============================================================================
// scn_ctx_sched_wdog.sv
// Per-context watchdogs and their fault report
// ============================================================================

module scn_ctx_sched_wdog
  import scn_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  scn_ctx_cfg_t [NumCtx-1:0]               host_all_ctx_cfg,
    input  logic         [NumCtx-1:0]               fault_all_stop,
    input  logic         [NumCtx-1:0]               fault_all_clear,
    input  logic         [NumCtx-1:0]               cmd_sched_wd_count,
    input  logic         [NumCtx-1:0]               cmd_sched_progress,
    input  logic         [NumCtx-1:0][RingIdxW-1:0] cmd_sched_retire_idx,
    input  logic         [NumCtx-1:0]               dma_sched_wait,
    input  logic         [NumCtx-1:0]               ctx_turn_wait,
    output logic                                    sched_fault_valid,
    output scn_fault_t                              sched_fault
);

  localparam int unsigned WdogW = 32;

  // ----------------------------------------------------------------------------
  // Counters
  // ----------------------------------------------------------------------------

  // A count pauses while the context waits for any grant and restarts on
  // progress. Expiry fires once, until the context is cleared.
  logic [NumCtx-1:0] fire;
  logic [NumCtx-1:0] fired_q;

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    logic [WdogW-1:0] count_q;
    logic             count_enable;
    logic             count_step;
    logic             expired;

    assign count_step = cmd_sched_wd_count[c] & ~ctx_turn_wait[c] & ~dma_sched_wait[c] &
        ~fault_all_stop[c] & ~fired_q[c];
    assign count_enable = fault_all_clear[c] | cmd_sched_progress[c] | count_step;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
      end else if (count_enable) begin
        count_q <= (fault_all_clear[c] | cmd_sched_progress[c]) ? '0 : count_q + WdogW'(1);
      end
    end

    assign expired = (host_all_ctx_cfg[c].wdog_limit != '0) &&
        (count_q >= host_all_ctx_cfg[c].wdog_limit);
    assign fire[c] = expired & ~fired_q[c] & ~fault_all_clear[c];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fired_q[c] <= 1'b0;
      end else if (fault_all_clear[c]) begin
        fired_q[c] <= 1'b0;
      end else if (fire[c]) begin
        fired_q[c] <= 1'b1;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Fault report
  // ----------------------------------------------------------------------------

  // Expiries of several contexts in one cycle wait here for the port. An
  // expired context has stopped retiring, so its retire index at the report
  // names the oldest descriptor not yet retired.
  logic [NumCtx-1:0] pending_q;
  logic [NumCtx-1:0] report_grant;
  logic [  CtxW-1:0] report_ctx;
  logic              report_valid;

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
      pending_q <= (fire | (pending_q & ~report_grant)) & ~fault_all_clear;
    end
  end

  logic       fault_valid_q;
  scn_fault_t fault_q;
  scn_fault_t fault_d;

  always_comb begin
    fault_d          = '0;
    fault_d.ctx      = report_ctx;
    fault_d.cause    = FAULT_WATCHDOG;
    fault_d.unit     = UNIT_SCHED;
    fault_d.desc_idx = cmd_sched_retire_idx[report_ctx];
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

  assign sched_fault_valid = fault_valid_q;
  assign sched_fault       = fault_q;

endmodule
