// ============================================================================
// scn_dma_done.sv
// Burst count and completion report per DMA job
// ============================================================================

module scn_dma_done
  import scn_pkg::*;
  import scn_dma_pkg::*;
#(
    parameter  int unsigned NUM_CTX   = NumCtx,
    localparam int unsigned NUM_JOBS  = NUM_CTX * JobsPerCtx,
    localparam int unsigned CtxIndexW = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic          [ NUM_CTX-1:0]              fault_all_stop,
    input  logic          [ NUM_CTX-1:0]              fault_all_clear,
    input  logic                                      job_in_start,
    input  logic          [ DmaJobW-1:0]              job_in_entry,
    input  logic          [RingIdxW-1:0]              job_in_desc_idx,
    input  logic          [ NUM_CTX-1:0]              push_valid,
    input  logic          [ NUM_CTX-1:0][DmaJobW-1:0] push_job,
    input  logic          [ NUM_CTX-1:0]              gen_end_valid,
    input  logic          [ NUM_CTX-1:0][DmaJobW-1:0] gen_end_job,
    input  logic          [ NUM_CTX-1:0]              head_drop,
    input  logic          [ NUM_CTX-1:0]              burst_fault,
    input  logic          [ NUM_CTX-1:0][DmaJobW-1:0] head_job,
    input  logic                                      rd_free_valid,
    input  logic                                      rd_free_fetch,
    input  logic          [ DmaJobW-1:0]              rd_free_job,
    input  logic                                      wr_free_valid,
    input  logic          [ DmaJobW-1:0]              wr_free_job,
    input  logic                                      rd_error_valid,
    input  logic          [ DmaJobW-1:0]              rd_error_job,
    input  logic                                      wr_error_valid,
    input  logic          [ DmaJobW-1:0]              wr_error_job,
    input  logic          [NUM_JOBS-1:0]              job_words_busy,
    output logic          [NUM_JOBS-1:0]              entry_valid,
    output logic                                      dma_cmd_done_valid,
    output scn_dma_done_t                             dma_cmd_done
);

  // --------------------------------------------------------------------------
  // Job completion
  // --------------------------------------------------------------------------
  logic          [NUM_JOBS-1:0]                entry_valid_q;
  logic          [NUM_JOBS-1:0]                entry_faulted_q;
  logic          [NUM_JOBS-1:0]                entry_gen_done_q;
  logic          [NUM_JOBS-1:0][ RingIdxW-1:0] entry_desc_q;
  logic          [NUM_JOBS-1:0][JobCountW-1:0] entry_count_q;
  logic          [NUM_JOBS-1:0]                entry_finished;
  logic          [NUM_JOBS-1:0]                entry_retire;
  logic          [ DmaJobW-1:0]                done_pick;
  logic                                        done_any;
  logic                                        done_valid_q;
  scn_dma_done_t                               done_q;

  always_comb begin
    for (int j = 0; j < int'(NUM_JOBS); j++) begin
      entry_finished[j] = entry_valid_q[j] & entry_gen_done_q[j] &
                          (entry_count_q[j] == '0) & ~job_words_busy[j];
    end
    done_pick = '0;
    done_any  = 1'b0;
    for (int j = int'(NUM_JOBS) - 1; j >= 0; j--) begin
      if (entry_finished[j] & ~entry_faulted_q[j]) begin
        done_pick = DmaJobW'(j);
        done_any  = 1'b1;
      end
    end
    for (int j = 0; j < int'(NUM_JOBS); j++) begin
      entry_retire[j] = entry_finished[j] &
                        (entry_faulted_q[j] | (done_any & (done_pick == DmaJobW'(j))));
    end
  end

  logic [NUM_JOBS-1:0]                entry_count_en;
  logic [NUM_JOBS-1:0][JobCountW-1:0] entry_count_next;
  logic [NUM_JOBS-1:0]                entry_fault_hit;
  logic [NUM_JOBS-1:0]                entry_gen_hit;

  // Burst count per job: one generated, up to three finished per cycle
  always_comb begin
    for (int j = 0; j < int'(NUM_JOBS); j++) begin
      logic [CtxIndexW-1:0] owner;
      logic                 push_hit;
      logic                 drop_hit;
      logic                 rd_hit;
      logic                 wr_hit;
      owner = CtxIndexW'(j / int'(JobsPerCtx));
      push_hit = push_valid[owner] & (push_job[owner] == DmaJobW'(j));
      drop_hit = head_drop[owner] & (head_job[owner] == DmaJobW'(j));
      rd_hit = rd_free_valid & ~rd_free_fetch & (rd_free_job == DmaJobW'(j));
      wr_hit = wr_free_valid & (wr_free_job == DmaJobW'(j));
      entry_count_en[j] = push_hit | drop_hit | rd_hit | wr_hit;
      entry_count_next[j] = entry_count_q[j] + JobCountW'(push_hit) - JobCountW'(drop_hit) -
                            JobCountW'(rd_hit) - JobCountW'(wr_hit);
      entry_fault_hit[j]  = fault_all_stop[owner] |
                            (burst_fault[owner] & (head_job[owner] == DmaJobW'(j))) |
                            (rd_error_valid & (rd_error_job == DmaJobW'(j))) |
                            (wr_error_valid & (wr_error_job == DmaJobW'(j)));
      entry_gen_hit[j] = gen_end_valid[owner] & (gen_end_job[owner] == DmaJobW'(j));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q    <= '0;
      entry_faulted_q  <= '0;
      entry_gen_done_q <= '0;
      entry_count_q    <= '0;
    end else begin
      for (int j = 0; j < int'(NUM_JOBS); j++) begin
        if (fault_all_clear[j/JobsPerCtx]) begin
          entry_valid_q[j]    <= 1'b0;
          entry_faulted_q[j]  <= 1'b0;
          entry_gen_done_q[j] <= 1'b0;
          entry_count_q[j]    <= '0;
        end else if (job_in_start & (job_in_entry == DmaJobW'(j))) begin
          entry_valid_q[j]    <= 1'b1;
          entry_faulted_q[j]  <= 1'b0;
          entry_gen_done_q[j] <= 1'b0;
          entry_count_q[j]    <= '0;
        end else begin
          if (entry_retire[j]) begin
            entry_valid_q[j] <= 1'b0;
          end
          if (entry_fault_hit[j]) begin
            entry_faulted_q[j] <= 1'b1;
          end
          if (entry_gen_hit[j]) begin
            entry_gen_done_q[j] <= 1'b1;
          end
          if (entry_count_en[j]) begin
            entry_count_q[j] <= entry_count_next[j];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_in_start) begin
      entry_desc_q[job_in_entry] <= job_in_desc_idx;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= done_any;
    end
  end

  always_ff @(posedge clk) begin
    if (done_any) begin
      done_q.ctx      <= done_pick[DmaJobW-1-:CtxW];
      done_q.desc_idx <= entry_desc_q[done_pick];
    end
  end

  assign dma_cmd_done_valid = done_valid_q;
  assign dma_cmd_done       = done_q;

  assign entry_valid        = entry_valid_q;

endmodule
