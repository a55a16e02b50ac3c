// ============================================================================
// tb_ctx_sched_short.sv
// Scheduler turns with a quantum below one tile
// ============================================================================

module tb_ctx_sched_short;

  tb_ctx_sched #(
      .SHORT_QUANTUM(1'b1),
      .NAME         ("ctx_sched_short")
  ) u_tb ();

endmodule
