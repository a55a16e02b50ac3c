// ============================================================================
// scn_cmd_ctx.sv
// Per-context queues, events, jobs and retire
// ============================================================================

module scn_cmd_ctx
  import scn_pkg::*;
  import scn_cmd_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              ctx_stop,
    input  logic                              fault_cmd_clear,
    input  logic                              host_cmd_ring_reset,
    input  logic               [         3:0] host_cmd_ring_log2,
    input  logic               [RingPtrW-1:0] fetch_ctx_tail_ptr,
    input  logic               [RingPtrW-1:0] fetch_ctx_land_ptr,
    input  logic                              fetch_ctx_land_valid,
    input  scn_cmd_slot_hdr_t                 fetch_ctx_land_hdr,
    input  logic                              fetch_ctx_busy,
    output logic                              ctx_decode_check_req,
    output logic               [RingPtrW-1:0] ctx_decode_check_ptr,
    input  logic                              decode_ctx_check_gnt,
    output logic                              ctx_decode_load_req,
    output logic               [RingPtrW-1:0] ctx_decode_load_ptr,
    input  logic                              decode_ctx_load_gnt,
    input  logic                              decode_ctx_result_valid,
    input  logic                              decode_ctx_result_load,
    input  logic                              decode_ctx_result_pass,
    input  scn_cmd_job_load_t                 decode_ctx_result_job,
    output scn_cmd_job_entry_t [JobSlots-1:0] ctx_decode_job_table,
    output logic                              ctx_issue_dma_ready,
    output logic               [RingPtrW-1:0] ctx_issue_dma_ptr,
    input  logic                              issue_ctx_dma_take,
    input  logic                              dma_ctx_done_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               [RingIdxW-1:0] dma_ctx_done_idx,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                              ctx_sched_tile_ready,
    output logic                              ctx_sched_work,
    output scn_cmd_run_t                      ctx_tile_run,
    input  logic                              sched_ctx_grant,
    input  logic                              stg_ctx_commit,
    input  logic                              stg_ctx_cancel,
    input  logic                              quant_ctx_done_valid,
    input  logic                              quant_ctx_p_done_valid,
    input  logic               [  JobIdW-1:0] quant_ctx_done_job,
    output logic                              ctx_tile_vec_req,
    input  logic                              tile_ctx_vec_take,
    input  logic                              tile_ctx_vec_sent,
    input  logic                              issue_ctx_busy,
    output logic               [RingPtrW-1:0] ctx_host_retire_ptr,
    output logic                              ctx_host_done_irq,
    output logic                              ctx_sched_progress,
    output logic                              ctx_sched_wd_count,
    output logic                              ctx_fault_busy,
    output logic                              ctx_fault_event_ovf,
    output logic               [RingIdxW-1:0] ctx_fault_event_idx
);

  localparam int unsigned Slots = DescRamPerCtx;
  localparam logic [QueueCntW-1:0] QueueFull = QueueCntW'(QueueDepth);

  logic [RingPtrW-1:0] ptr_mask;
  logic                clear;

  assign ptr_mask = ring_ptr_mask(host_cmd_ring_log2);
  assign clear    = fault_cmd_clear;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  scn_cmd_slot_hdr_t  [     Slots-1:0]                  slot_hdr_q;
  logic               [     Slots-1:0]                  slot_done_q;
  logic               [     Slots-1:0]                  slot_signal_q;

  logic               [  RingPtrW-1:0]                  check_ptr_q;
  logic               [  RingPtrW-1:0]                  retire_ptr_q;
  logic                                                 check_busy_q;
  logic                                                 load_busy_q;
  logic                                                 hold_valid_q;
  logic               [  RingPtrW-1:0]                  hold_ptr_q;

  logic               [QueueDepth-1:0][   RingPtrW-1:0] dma_queue_q;
  logic               [    QueueW-1:0]                  dma_read_q;
  logic               [ QueueCntW-1:0]                  dma_count_q;
  logic                                                 dma_wait_done_q;
  logic               [ DmaCountW-1:0]                  dma_out_q;

  logic               [QueueDepth-1:0][   RingPtrW-1:0] comp_queue_q;
  logic               [    QueueW-1:0]                  comp_read_q;
  logic               [ QueueCntW-1:0]                  comp_count_q;
  logic                                                 comp_loaded_q;
  scn_cmd_job_load_t                                    comp_job_q;

  scn_cmd_run_t                                         run_q;
  logic                                                 tile_out_q;
  logic                                                 vec_out_q;
  logic                                                 p_wait_q;
  scn_cmd_job_entry_t [  JobSlots-1:0]                  table_q;

  logic               [ NumEvents-1:0][EventCountW-1:0] event_q;

  // --------------------------------------------------------------------------
  // Dispatch from the hold register
  // --------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  scn_cmd_slot_hdr_t                                    hold_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                 hold_nop;
  logic                                                 hold_dma;
  logic                                                 hold_fence_ok;
  logic                                                 hold_go;
  logic                                                 nop_event_req;
  logic                                                 nop_event_block;
  logic                                                 nop_done;
  logic                                                 dma_push;
  logic                                                 comp_push;

  assign hold_hdr = slot_hdr_q[hold_ptr_q[SlotW-1:0]];
  assign hold_nop = hold_hdr.opcode == OP_NOP;
  assign hold_dma = hold_hdr.opcode == OP_DMA_LOAD || hold_hdr.opcode == OP_DMA_STORE;
  assign hold_fence_ok = !hold_hdr.fence || retire_ptr_q == hold_ptr_q;
  assign hold_go = hold_valid_q && hold_fence_ok && !ctx_stop;

  assign nop_event_req   = hold_go && hold_nop && hold_hdr.wait_en
                         && event_q[hold_hdr.wait_event] != '0;
  assign nop_event_block = hold_go && hold_nop && hold_hdr.wait_en
                         && event_q[hold_hdr.wait_event] == '0;
  assign nop_done = hold_go && hold_nop && (!hold_hdr.wait_en || nop_event_req);
  assign dma_push = hold_go && hold_dma && dma_count_q != QueueFull;
  assign comp_push = hold_go && !hold_nop && !hold_dma && comp_count_q != QueueFull;

  // --------------------------------------------------------------------------
  // DMA queue head
  // --------------------------------------------------------------------------

  logic              [RingPtrW-1:0] dma_head_ptr;
  /* verilator lint_off UNUSEDSIGNAL */
  scn_cmd_slot_hdr_t                dma_head_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             dma_head_valid;
  logic                             dma_event_want;
  logic                             dma_event_block;

  assign dma_head_ptr = dma_queue_q[dma_read_q];
  assign dma_head_hdr = slot_hdr_q[dma_head_ptr[SlotW-1:0]];
  assign dma_head_valid = dma_count_q != '0;
  assign dma_event_want  = dma_head_valid && dma_head_hdr.wait_en && !dma_wait_done_q
                         && !ctx_stop && event_q[dma_head_hdr.wait_event] != '0;
  assign dma_event_block = dma_head_valid && dma_head_hdr.wait_en && !dma_wait_done_q
                         && event_q[dma_head_hdr.wait_event] == '0;

  assign ctx_issue_dma_ready = dma_head_valid && !ctx_stop
                             && (!dma_head_hdr.wait_en || dma_wait_done_q);
  assign ctx_issue_dma_ptr = dma_head_ptr;

  // --------------------------------------------------------------------------
  // Compute queue head and job start
  // --------------------------------------------------------------------------

  logic              [RingPtrW-1:0] comp_head_ptr;
  /* verilator lint_off UNUSEDSIGNAL */
  scn_cmd_slot_hdr_t                comp_head_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             comp_head_valid;
  logic              [JobSlots-1:0] table_valid;
  logic              [JobSlots-1:0] table_free;
  logic              [JobSlotW-1:0] table_free_index;
  logic                             comp_start_ok;
  logic                             comp_event_want;
  logic                             comp_event_block;
  logic                             comp_start;

  assign comp_head_ptr   = comp_queue_q[comp_read_q];
  assign comp_head_hdr   = slot_hdr_q[comp_head_ptr[SlotW-1:0]];
  assign comp_head_valid = comp_count_q != '0;

  always_comb begin
    for (int e = 0; e < JobSlots; e++) begin
      table_valid[e] = table_q[e].valid;
    end
    table_free       = ~table_valid;
    table_free_index = '0;
    for (int e = JobSlots - 1; e >= 0; e--) begin
      if (table_free[e]) begin
        table_free_index = JobSlotW'(e);
      end
    end
  end

  assign comp_start_ok    = comp_head_valid && comp_loaded_q && !run_q.valid && !ctx_stop
                          && (comp_job_q.block_mask & table_valid) == '0 && |table_free;
  assign comp_event_want  = comp_start_ok && comp_head_hdr.wait_en
                          && event_q[comp_head_hdr.wait_event] != '0;
  assign comp_event_block = comp_head_valid && comp_loaded_q && comp_head_hdr.wait_en
                          && event_q[comp_head_hdr.wait_event] == '0;

  // --------------------------------------------------------------------------
  // Event take arbitration
  // --------------------------------------------------------------------------

  // One decrement per cycle. A NOP goes first, then the DMA head, then the
  // compute head, and a loser retries in the next cycle.
  logic              take_valid;
  logic [EventW-1:0] take_event;
  logic              take_nop;
  logic              take_dma;
  logic              take_comp;

  assign take_nop   = nop_event_req;
  assign take_dma   = dma_event_want && !nop_event_req;
  assign take_comp  = comp_event_want && !nop_event_req && !dma_event_want;
  assign take_valid = take_nop || take_dma || take_comp;

  always_comb begin
    take_event = comp_head_hdr.wait_event;
    if (take_nop) begin
      take_event = hold_hdr.wait_event;
    end else if (take_dma) begin
      take_event = dma_head_hdr.wait_event;
    end
  end

  assign comp_start = comp_start_ok && (!comp_head_hdr.wait_en || take_comp);

  // --------------------------------------------------------------------------
  // Compute completion
  // --------------------------------------------------------------------------

  logic [JobSlots-1:0] table_match;
  logic                comp_done;
  logic [   SlotW-1:0] comp_done_slot;

  always_comb begin
    comp_done_slot = '0;
    for (int e = 0; e < JobSlots; e++) begin
      table_match[e] = table_q[e].valid && quant_ctx_done_valid && !ctx_stop &&
          ring_index(table_q[e].ptr, host_cmd_ring_log2) == quant_ctx_done_job;
      if (table_match[e]) begin
        comp_done_slot = table_q[e].ptr[SlotW-1:0];
      end
    end
  end

  assign comp_done = |table_match;

  // --------------------------------------------------------------------------
  // Completion, signal and retire
  // --------------------------------------------------------------------------

  logic              dma_done;
  logic [ SlotW-1:0] dma_done_slot;
  logic [ Slots-1:0] done_set;
  logic [ Slots-1:0] signal_set;
  logic [ Slots-1:0] signal_ready;
  logic [ SlotW-1:0] signal_slot;
  logic              signal_valid;
  logic [EventW-1:0] signal_event;
  logic              signal_overflow;
  logic              signal_apply;
  logic [ SlotW-1:0] retire_slot;
  logic              retire;

  assign dma_done      = dma_ctx_done_valid && !ctx_stop;
  assign dma_done_slot = dma_ctx_done_idx[SlotW-1:0];

  always_comb begin
    done_set = '0;
    if (nop_done) begin
      done_set[hold_ptr_q[SlotW-1:0]] = 1'b1;
    end
    if (dma_done) begin
      done_set[dma_done_slot] = 1'b1;
    end
    if (comp_done) begin
      done_set[comp_done_slot] = 1'b1;
    end
    for (int s = 0; s < Slots; s++) begin
      signal_set[s] = done_set[s] && slot_hdr_q[s].signal_en;
    end
  end

  // Signals are applied one per cycle, lowest slot first
  assign signal_ready = slot_signal_q & slot_done_q;

  always_comb begin
    signal_slot = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (signal_ready[s]) begin
        signal_slot = SlotW'(s);
      end
    end
  end

  assign signal_valid = |signal_ready && !ctx_stop;
  assign signal_event = slot_hdr_q[signal_slot].signal_event;
  assign signal_overflow = signal_valid && event_q[signal_event] == '1
                         && !(take_valid && take_event == signal_event);
  assign signal_apply = signal_valid && !signal_overflow;

  assign retire_slot = retire_ptr_q[SlotW-1:0];
  assign retire      = slot_done_q[retire_slot] && !slot_signal_q[retire_slot] && !ctx_stop
                     && retire_ptr_q != check_ptr_q;

  // --------------------------------------------------------------------------
  // Next tile position
  // --------------------------------------------------------------------------

  scn_cmd_run_t run_next;
  logic         advance;
  logic         s_last;

  assign advance = (stg_ctx_commit && tile_out_q) || tile_ctx_vec_sent;

  scn_cmd_run_step u_run_step (
      .step_run     (run_q),
      .step_run_next(run_next),
      .step_s_last  (s_last)
  );

  // The first PV tile of a key tile waits for the write-back of its P tile
  logic p_wait_set;

  assign p_wait_set = advance && s_last;

  // --------------------------------------------------------------------------
  // Sequential state
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_hdr_q      <= '0;
      slot_done_q     <= '0;
      slot_signal_q   <= '0;
      check_ptr_q     <= '0;
      retire_ptr_q    <= '0;
      check_busy_q    <= 1'b0;
      load_busy_q     <= 1'b0;
      hold_valid_q    <= 1'b0;
      hold_ptr_q      <= '0;
      dma_queue_q     <= '0;
      dma_read_q      <= '0;
      dma_count_q     <= '0;
      dma_wait_done_q <= 1'b0;
      dma_out_q       <= '0;
      comp_queue_q    <= '0;
      comp_read_q     <= '0;
      comp_count_q    <= '0;
      comp_loaded_q   <= 1'b0;
      comp_job_q      <= '0;
      run_q           <= '0;
      tile_out_q      <= 1'b0;
      vec_out_q       <= 1'b0;
      p_wait_q        <= 1'b0;
      table_q         <= '0;
      event_q         <= '0;
    end else if (clear) begin
      slot_hdr_q      <= '0;
      slot_done_q     <= '0;
      slot_signal_q   <= '0;
      check_ptr_q     <= '0;
      retire_ptr_q    <= '0;
      check_busy_q    <= 1'b0;
      load_busy_q     <= 1'b0;
      hold_valid_q    <= 1'b0;
      dma_read_q      <= '0;
      dma_count_q     <= '0;
      dma_wait_done_q <= 1'b0;
      dma_out_q       <= '0;
      comp_read_q     <= '0;
      comp_count_q    <= '0;
      comp_loaded_q   <= 1'b0;
      run_q           <= '0;
      tile_out_q      <= 1'b0;
      vec_out_q       <= 1'b0;
      p_wait_q        <= 1'b0;
      table_q         <= '0;
      event_q         <= '0;
    end else begin

      // Landing
      if (fetch_ctx_land_valid) begin
        slot_hdr_q[fetch_ctx_land_ptr[SlotW-1:0]] <= fetch_ctx_land_hdr;
      end

      // Check
      if (host_cmd_ring_reset) begin
        check_ptr_q <= '0;
      end else if (decode_ctx_result_valid && !decode_ctx_result_load && decode_ctx_result_pass) begin
        check_ptr_q <= (check_ptr_q + RingPtrW'(1)) & ptr_mask;
      end

      if (decode_ctx_check_gnt) begin
        check_busy_q <= 1'b1;
      end else if (decode_ctx_result_valid && !decode_ctx_result_load) begin
        check_busy_q <= 1'b0;
      end

      // Hold register
      if (decode_ctx_result_valid && !decode_ctx_result_load && decode_ctx_result_pass) begin
        hold_valid_q <= 1'b1;
        hold_ptr_q   <= check_ptr_q;
      end else if (nop_done || dma_push || comp_push) begin
        hold_valid_q <= 1'b0;
      end

      // DMA queue
      if (dma_push) begin
        dma_queue_q[dma_read_q+QueueW'(dma_count_q)] <= hold_ptr_q;
      end
      if (issue_ctx_dma_take) begin
        dma_read_q <= dma_read_q + QueueW'(1);
      end
      dma_count_q <= dma_count_q + QueueCntW'(dma_push) - QueueCntW'(issue_ctx_dma_take);

      if (issue_ctx_dma_take) begin
        dma_wait_done_q <= 1'b0;
      end else if (take_dma) begin
        dma_wait_done_q <= 1'b1;
      end

      dma_out_q <= dma_out_q + DmaCountW'(issue_ctx_dma_take)
                 - DmaCountW'(dma_ctx_done_valid && dma_out_q != '0);

      // Compute queue
      if (comp_push) begin
        comp_queue_q[comp_read_q+QueueW'(comp_count_q)] <= hold_ptr_q;
      end
      if (comp_start) begin
        comp_read_q <= comp_read_q + QueueW'(1);
      end
      comp_count_q <= comp_count_q + QueueCntW'(comp_push) - QueueCntW'(comp_start);

      if (decode_ctx_load_gnt) begin
        load_busy_q <= 1'b1;
      end else if (decode_ctx_result_valid && decode_ctx_result_load) begin
        load_busy_q <= 1'b0;
      end

      if (decode_ctx_result_valid && decode_ctx_result_load) begin
        comp_loaded_q <= 1'b1;
        comp_job_q    <= decode_ctx_result_job;
      end else if (comp_start) begin
        comp_loaded_q <= 1'b0;
      end

      // Running job
      if (comp_start) begin
        run_q        <= '0;
        run_q.valid  <= 1'b1;
        run_q.ptr    <= comp_head_ptr;
        run_q.kind   <= comp_job_q.kind;
        run_q.m_last <= comp_job_q.m_last;
        run_q.n_last <= comp_job_q.n_last;
        run_q.k_last <= comp_job_q.k_last;
        run_q.g_last <= comp_job_q.g_last;
        run_q.j_last <= comp_job_q.j_last;
        run_q.step   <= comp_job_q.step;
      end else if (advance) begin
        run_q <= run_next;
      end

      if (sched_ctx_grant) begin
        tile_out_q <= 1'b1;
      end else if (stg_ctx_commit || stg_ctx_cancel) begin
        tile_out_q <= 1'b0;
      end

      if (tile_ctx_vec_take) begin
        vec_out_q <= 1'b1;
      end else if (tile_ctx_vec_sent) begin
        vec_out_q <= 1'b0;
      end

      if (p_wait_set) begin
        p_wait_q <= 1'b1;
      end else if (quant_ctx_p_done_valid && ring_index(
              run_q.ptr, host_cmd_ring_log2
          ) == quant_ctx_done_job) begin
        p_wait_q <= 1'b0;
      end

      // Job table
      for (int e = 0; e < JobSlots; e++) begin
        if (table_match[e]) begin
          table_q[e].valid <= 1'b0;
        end
      end
      if (comp_start) begin
        table_q[table_free_index].valid       <= 1'b1;
        table_q[table_free_index].ptr         <= comp_head_ptr;
        table_q[table_free_index].out_range   <= comp_job_q.out_range;
        table_q[table_free_index].scale_valid <= comp_job_q.scale_valid;
        table_q[table_free_index].scale_range <= comp_job_q.scale_range;
        table_q[table_free_index].aux_valid   <= comp_job_q.aux_valid;
        table_q[table_free_index].aux_range   <= comp_job_q.aux_range;
      end

      // Events
      for (int e = 0; e < NumEvents; e++) begin
        event_q[e] <= event_q[e]
                    + EventCountW'(signal_apply && signal_event == EventW'(e))
                    - EventCountW'(take_valid && take_event == EventW'(e));
      end

      // Completion and retire
      for (int s = 0; s < Slots; s++) begin
        if (retire && retire_slot == SlotW'(s)) begin
          slot_done_q[s] <= 1'b0;
        end else if (done_set[s]) begin
          slot_done_q[s] <= 1'b1;
        end
        if (signal_set[s]) begin
          slot_signal_q[s] <= 1'b1;
        end else if (signal_apply && signal_slot == SlotW'(s)) begin
          slot_signal_q[s] <= 1'b0;
        end
      end

      if (host_cmd_ring_reset) begin
        retire_ptr_q <= '0;
      end else if (retire) begin
        retire_ptr_q <= (retire_ptr_q + RingPtrW'(1)) & ptr_mask;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Decode requests
  // --------------------------------------------------------------------------

  assign ctx_decode_check_req = !check_busy_q && !hold_valid_q && !ctx_stop && !clear
                              && check_ptr_q != fetch_ctx_land_ptr;
  assign ctx_decode_check_ptr = check_ptr_q;
  assign ctx_decode_load_req  = comp_head_valid && !comp_loaded_q && !load_busy_q && !ctx_stop
                              && !clear;
  assign ctx_decode_load_ptr = comp_head_ptr;
  assign ctx_decode_job_table = table_q;
  assign ctx_tile_run = run_q;
  assign ctx_tile_vec_req = run_q.valid && run_q.kind == KIND_VECTOR && !vec_out_q && !ctx_stop
                          && !clear;
  assign ctx_host_retire_ptr = retire_ptr_q;

  // --------------------------------------------------------------------------
  // Registered status
  // --------------------------------------------------------------------------

  logic tile_ready_d;
  logic in_flight;
  logic event_block;
  logic work_outstanding;
  logic busy_d;

  logic run_valid_next;
  logic run_vector_next;
  logic p_wait_next;
  logic tile_out_next;
  logic [SlotW-1:0] signal_offset;

  always_comb begin
    run_valid_next  = run_q.valid;
    run_vector_next = run_q.kind == KIND_VECTOR;
    if (comp_start) begin
      run_valid_next  = 1'b1;
      run_vector_next = comp_job_q.kind == KIND_VECTOR;
    end else if (advance) begin
      run_valid_next = run_next.valid;
    end

    p_wait_next   = p_wait_q || p_wait_set;

    tile_out_next = tile_out_q;
    if (sched_ctx_grant) begin
      tile_out_next = 1'b1;
    end else if (stg_ctx_commit || stg_ctx_cancel) begin
      tile_out_next = 1'b0;
    end
  end

  assign tile_ready_d = run_valid_next && !run_vector_next && !tile_out_next && !p_wait_next
                      && !ctx_stop && !clear;
  assign signal_offset = signal_slot - retire_slot;

  assign in_flight        = fetch_ctx_busy || dma_out_q != '0 || run_q.valid || |table_valid
                          || issue_ctx_busy;
  assign event_block = nop_event_block || dma_event_block || comp_event_block;
  assign work_outstanding = fetch_ctx_tail_ptr != retire_ptr_q;

  // Queued work of a stopped context is cleared at the end of its reset, so
  // only work in flight keeps a stopped context busy.
  assign busy_d = fetch_ctx_busy || check_busy_q || load_busy_q || tile_out_q || vec_out_q
                || issue_ctx_busy
                || (!ctx_stop && (hold_valid_q || dma_count_q != '0 || comp_count_q != '0
                                  || run_q.valid || |table_valid || dma_out_q != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_sched_tile_ready <= 1'b0;
      ctx_sched_work       <= 1'b0;
      ctx_host_done_irq    <= 1'b0;
      ctx_sched_progress   <= 1'b0;
      ctx_sched_wd_count   <= 1'b0;
      ctx_fault_busy       <= 1'b0;
      ctx_fault_event_ovf  <= 1'b0;
      ctx_fault_event_idx  <= '0;
    end else begin
      ctx_sched_tile_ready <= tile_ready_d;
      ctx_sched_work <= ((run_valid_next && !run_vector_next) || comp_head_valid) && !ctx_stop
                        && !clear;
      ctx_host_done_irq <= retire && slot_hdr_q[retire_slot].irq && !clear;
      ctx_sched_progress <= (|done_set || advance) && !clear;
      ctx_sched_wd_count <= work_outstanding && !ctx_stop && !clear && !(event_block && in_flight);
      ctx_fault_busy <= busy_d;
      ctx_fault_event_ovf <= signal_overflow && !clear;
      if (signal_overflow) begin
        ctx_fault_event_idx <=
            ring_index(retire_ptr_q + RingPtrW'(signal_offset), host_cmd_ring_log2);
      end
    end
  end

endmodule
