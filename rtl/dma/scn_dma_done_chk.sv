// ============================================================================
// scn_dma_done_chk.sv
// Completion assertions for the DMA job table
// ============================================================================

module scn_dma_done_chk
  import scn_pkg::*;
  import scn_dma_pkg::*;
#(
    parameter int unsigned NUM_JOBS = NumCtx * JobsPerCtx
) (
    input logic                clk,
    input logic                rst_n,
    input logic                done_any,
    input logic [ DmaJobW-1:0] done_pick,
    input logic [NUM_JOBS-1:0] entry_valid_q,
    input logic [NUM_JOBS-1:0] entry_faulted_q,
    input logic [NUM_JOBS-1:0] entry_retire,
    input logic                job_in_start,
    input logic [ DmaJobW-1:0] job_in_entry
);

  a_done_not_faulted :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_any |-> entry_valid_q[done_pick] && !entry_faulted_q[done_pick]);

  a_start_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_in_start |-> !entry_valid_q[job_in_entry])
  else $error("%m: job started on an entry in use");

  a_retire_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (entry_retire & ~entry_valid_q) == '0)
  else $error("%m: entry retired while not in use");

endmodule

bind scn_dma_done scn_dma_done_chk #(.NUM_JOBS(NUM_JOBS)) u_scn_dma_done_chk (.*);
