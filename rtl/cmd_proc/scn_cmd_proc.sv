// ============================================================================
// scn_cmd_proc.sv
// Command processor top
// ============================================================================

module scn_cmd_proc
  import scn_pkg::*;
  import scn_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Host interface
    input  scn_ctx_cfg_t [  NumCtx-1:0]               host_all_ctx_cfg,
    input  scn_glb_cfg_t                              host_all_glb_cfg,
    input  logic                                      host_cmd_doorbell_valid,
    input  logic         [    CtxW-1:0]               host_cmd_doorbell_ctx,
    input  logic         [RingPtrW-1:0]               host_cmd_doorbell_tail,
    input  logic         [  NumCtx-1:0]               host_cmd_ring_reset,
    output logic         [  NumCtx-1:0][RingPtrW-1:0] cmd_host_tail,
    output logic         [  NumCtx-1:0][RingPtrW-1:0] cmd_host_head,
    output logic         [  NumCtx-1:0][RingPtrW-1:0] cmd_host_retire,
    output logic         [  NumCtx-1:0]               cmd_host_done_irq,

    // DMA engine
    output logic                        cmd_dma_fetch_valid,
    input  logic                        cmd_dma_fetch_ready,
    output scn_fetch_req_t              cmd_dma_fetch,
    input  logic                        dma_cmd_fetch_valid,
    input  scn_fetch_rsp_t              dma_cmd_fetch,
    output logic                        cmd_dma_job_valid,
    input  logic                        cmd_dma_job_ready,
    output scn_dma_cmd_t                cmd_dma_job,
    input  logic           [NumCtx-1:0] dma_cmd_slot_free,
    input  logic                        dma_cmd_done_valid,
    input  scn_dma_done_t               dma_cmd_done,

    // Scheduler
    output logic [     NumCtx-1:0]               cmd_sched_tile_ready,
    output logic [     NumCtx-1:0]               cmd_sched_work,
    input  logic                                 sched_cmd_grant_valid,
    input  logic [       CtxW-1:0]               sched_cmd_grant_ctx,
    output logic [     NumCtx-1:0]               cmd_sched_wd_count,
    output logic [     NumCtx-1:0]               cmd_sched_progress,
    output logic [     NumCtx-1:0][RingIdxW-1:0] cmd_sched_retire_idx,
    output logic                                 cmd_sched_tile_valid,
    output logic [       CtxW-1:0]               cmd_sched_tile_ctx,
    output logic [TileCyclesW-1:0]               cmd_sched_tile_cycles,

    // Stager and write-back
    output logic                     cmd_stg_tile_valid,
    input  logic                     cmd_stg_tile_ready,
    output scn_tile_cmd_t            cmd_stg_tile,
    input  logic                     stg_all_commit_valid,
    input  logic          [CtxW-1:0] stg_all_commit_ctx,
    input  logic                     stg_all_cancel_valid,
    input  logic          [CtxW-1:0] stg_all_cancel_ctx,
    input  logic                     quant_cmd_blk_done_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  scn_blk_info_t            quant_cmd_blk_done,
    /* verilator lint_on UNUSEDSIGNAL */

    // Vector unit
    output logic         cmd_vec_job_valid,
    input  logic         cmd_vec_job_ready,
    output scn_vec_cmd_t cmd_vec_job,

    // Fault unit
    input  logic       [NumCtx-1:0]             fault_all_stop,
    input  logic       [NumCtx-1:0][EpochW-1:0] fault_all_epoch,
    input  logic       [NumCtx-1:0]             fault_all_clear,
    output logic                                cmd_fault_valid,
    output scn_fault_t                          cmd_fault,
    output logic       [NumCtx-1:0]             cmd_fault_busy
);

  // --------------------------------------------------------------------------
  // Signals
  // --------------------------------------------------------------------------

  logic               [  NumCtx-1:0]               ctx_stop;
  logic               [  NumCtx-1:0]               halt_q;

  logic               [  NumCtx-1:0][RingPtrW-1:0] fetch_ctx_land_ptr;
  logic               [  NumCtx-1:0]               fetch_ctx_land_valid;
  scn_cmd_slot_hdr_t                               fetch_ctx_land_hdr;
  logic                                            fetch_ram_write_valid;
  logic               [RamAddrW-1:0]               fetch_ram_write_addr;
  logic               [DescBits-1:0]               fetch_ram_write_data;
  logic               [  NumCtx-1:0]               fetch_ctx_busy;
  logic               [  NumCtx-1:0]               fetch_ctx_error;
  logic                                            fetch_ctx_overrun_valid;
  logic               [    CtxW-1:0]               fetch_ctx_overrun_ctx;

  logic               [  NumCtx-1:0]               ctx_decode_check_req;
  logic               [  NumCtx-1:0][RingPtrW-1:0] ctx_decode_check_ptr;
  logic               [  NumCtx-1:0]               ctx_decode_load_req;
  logic               [  NumCtx-1:0][RingPtrW-1:0] ctx_decode_load_ptr;
  scn_cmd_job_entry_t [  NumCtx-1:0][JobSlots-1:0] ctx_decode_job_table;
  logic               [  NumCtx-1:0]               decode_ctx_check_gnt;
  logic               [  NumCtx-1:0]               decode_ctx_load_gnt;
  logic                                            decode_ram_read_req;
  logic               [RamAddrW-1:0]               decode_ram_read_addr;
  logic                                            decode_ctx_result_valid;
  logic               [    CtxW-1:0]               decode_ctx_result_ctx;
  logic                                            decode_ctx_result_load;
  logic               [RingPtrW-1:0]               decode_ctx_result_ptr;
  logic                                            decode_ctx_result_pass;
  scn_malformed_e                                  decode_ctx_result_code;
  scn_cmd_job_load_t                               decode_ctx_result_job;

  logic               [  NumCtx-1:0]               ctx_issue_dma_ready;
  logic               [  NumCtx-1:0][RingPtrW-1:0] ctx_issue_dma_ptr;
  logic               [  NumCtx-1:0]               issue_ctx_dma_take;
  logic               [  NumCtx-1:0]               issue_ctx_busy;
  logic                                            issue_ram_read_req;
  logic               [RamAddrW-1:0]               issue_ram_read_addr;

  scn_cmd_run_t       [  NumCtx-1:0]               ctx_tile_run;
  logic               [  NumCtx-1:0]               ctx_tile_vec_req;
  logic               [  NumCtx-1:0]               tile_ctx_vec_take;
  logic               [  NumCtx-1:0]               tile_ctx_vec_sent;
  logic               [  NumCtx-1:0]               quant_ctx_p_done_valid;
  logic                                            tile_ram_read_req;
  logic               [RamAddrW-1:0]               tile_ram_read_addr;

  logic               [  NumCtx-1:0]               sched_ctx_grant;
  logic               [  NumCtx-1:0]               stg_ctx_commit;
  logic               [  NumCtx-1:0]               stg_ctx_cancel;
  logic               [  NumCtx-1:0]               dma_ctx_done_valid;
  logic               [  NumCtx-1:0]               quant_ctx_done_valid;
  logic               [  NumCtx-1:0]               ctx_fault_event_ovf;
  logic               [  NumCtx-1:0][RingIdxW-1:0] ctx_fault_event_idx;

  logic                                            ram_ce;
  logic               [RamAddrW-1:0]               ram_addr;
  logic               [DescBits-1:0]               ram_rdata;
  logic                                            ram_tile_read_gnt;
  logic                                            ram_issue_read_gnt;
  logic                                            ram_decode_read_gnt;

  assign ctx_stop = fault_all_stop | halt_q;

  // --------------------------------------------------------------------------
  // Ring fetch
  // --------------------------------------------------------------------------

  scn_cmd_fetch u_fetch (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .host_all_ctx_cfg       (host_all_ctx_cfg),
      .host_cmd_doorbell_valid(host_cmd_doorbell_valid),
      .host_cmd_doorbell_ctx  (host_cmd_doorbell_ctx),
      .host_cmd_doorbell_tail (host_cmd_doorbell_tail),
      .host_cmd_ring_reset    (host_cmd_ring_reset),
      .fault_all_stop         (fault_all_stop),
      .fault_all_clear        (fault_all_clear),
      .ctx_fetch_stop         (ctx_stop),
      .ctx_fetch_retire_ptr   (cmd_host_retire),
      .cmd_dma_fetch_valid    (cmd_dma_fetch_valid),
      .cmd_dma_fetch_ready    (cmd_dma_fetch_ready),
      .cmd_dma_fetch          (cmd_dma_fetch),
      .dma_cmd_fetch_valid    (dma_cmd_fetch_valid),
      .dma_cmd_fetch          (dma_cmd_fetch),
      .fetch_all_tail_ptr     (cmd_host_tail),
      .fetch_all_head_ptr     (cmd_host_head),
      .fetch_ctx_land_ptr     (fetch_ctx_land_ptr),
      .fetch_ctx_land_valid   (fetch_ctx_land_valid),
      .fetch_ctx_land_hdr     (fetch_ctx_land_hdr),
      .fetch_ram_write_valid  (fetch_ram_write_valid),
      .fetch_ram_write_addr   (fetch_ram_write_addr),
      .fetch_ram_write_data   (fetch_ram_write_data),
      .fetch_ctx_busy         (fetch_ctx_busy),
      .fetch_ctx_error        (fetch_ctx_error),
      .fetch_ctx_overrun_valid(fetch_ctx_overrun_valid),
      .fetch_ctx_overrun_ctx  (fetch_ctx_overrun_ctx)
  );

  // --------------------------------------------------------------------------
  // Descriptor RAM
  // --------------------------------------------------------------------------

  // Fetch responses have no ready, so a landing beat always wins the port
  assign ram_tile_read_gnt = tile_ram_read_req && !fetch_ram_write_valid;
  assign ram_issue_read_gnt = issue_ram_read_req && !fetch_ram_write_valid && !tile_ram_read_req;
  assign ram_decode_read_gnt = decode_ram_read_req && !fetch_ram_write_valid
                             && !tile_ram_read_req && !issue_ram_read_req;
  assign ram_ce              = fetch_ram_write_valid || tile_ram_read_req || issue_ram_read_req
                             || decode_ram_read_req;

  always_comb begin
    ram_addr = decode_ram_read_addr;
    if (fetch_ram_write_valid) begin
      ram_addr = fetch_ram_write_addr;
    end else if (tile_ram_read_req) begin
      ram_addr = tile_ram_read_addr;
    end else if (issue_ram_read_req) begin
      ram_addr = issue_ram_read_addr;
    end
  end

  scn_sram_sp #(
      .WORDS(RamWords),
      .WIDTH(DescBits)
  ) u_desc_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .ce   (ram_ce),
      .we   (fetch_ram_write_valid),
      .addr (ram_addr),
      .wdata(fetch_ram_write_data),
      .rdata(ram_rdata)
  );

  // --------------------------------------------------------------------------
  // Checks and job ranges
  // --------------------------------------------------------------------------

  scn_cmd_decode u_decode (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .host_all_ctx_cfg       (host_all_ctx_cfg),
      .ctx_decode_check_req   (ctx_decode_check_req),
      .ctx_decode_check_ptr   (ctx_decode_check_ptr),
      .ctx_decode_load_req    (ctx_decode_load_req),
      .ctx_decode_load_ptr    (ctx_decode_load_ptr),
      .ctx_decode_job_table   (ctx_decode_job_table),
      .decode_ctx_check_gnt   (decode_ctx_check_gnt),
      .decode_ctx_load_gnt    (decode_ctx_load_gnt),
      .decode_ram_read_req    (decode_ram_read_req),
      .decode_ram_read_addr   (decode_ram_read_addr),
      .ram_decode_read_gnt    (ram_decode_read_gnt),
      .ram_decode_rdata       (ram_rdata),
      .decode_ctx_result_valid(decode_ctx_result_valid),
      .decode_ctx_result_ctx  (decode_ctx_result_ctx),
      .decode_ctx_result_load (decode_ctx_result_load),
      .decode_ctx_result_ptr  (decode_ctx_result_ptr),
      .decode_ctx_result_pass (decode_ctx_result_pass),
      .decode_ctx_result_code (decode_ctx_result_code),
      .decode_ctx_result_job  (decode_ctx_result_job)
  );

  // --------------------------------------------------------------------------
  // DMA jobs
  // --------------------------------------------------------------------------

  scn_cmd_dma_issue u_dma_issue (
      .clk                (clk),
      .rst_n              (rst_n),
      .host_all_ctx_cfg   (host_all_ctx_cfg),
      .fault_all_epoch    (fault_all_epoch),
      .ctx_issue_dma_ready(ctx_issue_dma_ready),
      .ctx_issue_dma_ptr  (ctx_issue_dma_ptr),
      .dma_cmd_slot_free  (dma_cmd_slot_free),
      .issue_ctx_dma_take (issue_ctx_dma_take),
      .issue_ctx_busy     (issue_ctx_busy),
      .issue_ram_read_req (issue_ram_read_req),
      .issue_ram_read_addr(issue_ram_read_addr),
      .ram_issue_read_gnt (ram_issue_read_gnt),
      .ram_issue_rdata    (ram_rdata),
      .cmd_dma_job_valid  (cmd_dma_job_valid),
      .cmd_dma_job_ready  (cmd_dma_job_ready),
      .cmd_dma_job        (cmd_dma_job)
  );

  // --------------------------------------------------------------------------
  // Tiles
  // --------------------------------------------------------------------------

  scn_cmd_tile_gen u_tile_gen (
      .clk               (clk),
      .rst_n             (rst_n),
      .host_all_ctx_cfg  (host_all_ctx_cfg),
      .fault_all_epoch   (fault_all_epoch),
      .fault_all_clear   (fault_all_clear),
      .sched_tile_grant  (sched_ctx_grant),
      .ctx_tile_vec_req  (ctx_tile_vec_req),
      .ctx_tile_run      (ctx_tile_run),
      .tile_ctx_vec_take (tile_ctx_vec_take),
      .tile_ctx_vec_sent (tile_ctx_vec_sent),
      .tile_ram_read_req (tile_ram_read_req),
      .tile_ram_read_addr(tile_ram_read_addr),
      .ram_tile_read_gnt (ram_tile_read_gnt),
      .ram_tile_rdata    (ram_rdata),
      .cmd_stg_tile_valid(cmd_stg_tile_valid),
      .cmd_stg_tile_ready(cmd_stg_tile_ready),
      .cmd_stg_tile      (cmd_stg_tile),
      .cmd_vec_job_valid (cmd_vec_job_valid),
      .cmd_vec_job_ready (cmd_vec_job_ready),
      .cmd_vec_job       (cmd_vec_job)
  );

  // --------------------------------------------------------------------------
  // Tile cost for the scheduler
  // --------------------------------------------------------------------------

  // Array cycles of a tile taken by the stager: 8 per 32-element span of
  // E2M1 and 32 per span of the other formats
  localparam int unsigned TileSpanW = TileKW - 4;

  logic                   tile_sent;
  logic [  TileSpanW-1:0] tile_spans;
  logic [TileCyclesW-1:0] tile_cycles;

  assign tile_sent = cmd_stg_tile_valid && cmd_stg_tile_ready;
  assign tile_spans = TileSpanW'((11'(cmd_stg_tile.k_len) + 11'd31) >> 5);
  assign tile_cycles = (cmd_stg_tile.a_fmt == ELEM_E2M1) ? TileCyclesW'({tile_spans, 3'd0})
                                                         : TileCyclesW'({tile_spans, 5'd0});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_sched_tile_valid <= 1'b0;
    end else begin
      cmd_sched_tile_valid <= tile_sent;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_sched_tile_ctx    <= '0;
      cmd_sched_tile_cycles <= '0;
    end else if (tile_sent) begin
      cmd_sched_tile_ctx    <= cmd_stg_tile.ctx;
      cmd_sched_tile_cycles <= tile_cycles;
    end
  end

  // --------------------------------------------------------------------------
  // Per-context events into one-hot strobes
  // --------------------------------------------------------------------------

  logic blk_epoch_current;
  logic blk_done_current;
  logic blk_p_done;

  assign blk_epoch_current = quant_cmd_blk_done_valid
                           && quant_cmd_blk_done.epoch == fault_all_epoch[quant_cmd_blk_done.ctx];
  assign blk_done_current = blk_epoch_current && quant_cmd_blk_done.last_block;
  assign blk_p_done = blk_epoch_current && quant_cmd_blk_done.attn.op == EPI_ATTN_S;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      // A grant is honoured only while the registered ready is high
      sched_ctx_grant[c]      = sched_cmd_grant_valid && sched_cmd_grant_ctx == CtxW'(c)
                              && cmd_sched_tile_ready[c];
      stg_ctx_commit[c] = stg_all_commit_valid && stg_all_commit_ctx == CtxW'(c);
      stg_ctx_cancel[c] = stg_all_cancel_valid && stg_all_cancel_ctx == CtxW'(c);
      dma_ctx_done_valid[c] = dma_cmd_done_valid && dma_cmd_done.ctx == CtxW'(c);
      quant_ctx_done_valid[c] = blk_done_current && quant_cmd_blk_done.ctx == CtxW'(c);
      quant_ctx_p_done_valid[c] = blk_p_done && quant_cmd_blk_done.ctx == CtxW'(c);
    end
  end

  // --------------------------------------------------------------------------
  // Contexts
  // --------------------------------------------------------------------------

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    scn_cmd_ctx u_ctx (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .ctx_stop               (ctx_stop[c]),
        .fault_cmd_clear        (fault_all_clear[c]),
        .host_cmd_ring_reset    (host_cmd_ring_reset[c]),
        .host_cmd_ring_log2     (host_all_ctx_cfg[c].ring_log2),
        .fetch_ctx_tail_ptr     (cmd_host_tail[c]),
        .fetch_ctx_land_ptr     (fetch_ctx_land_ptr[c]),
        .fetch_ctx_land_valid   (fetch_ctx_land_valid[c]),
        .fetch_ctx_land_hdr     (fetch_ctx_land_hdr),
        .fetch_ctx_busy         (fetch_ctx_busy[c]),
        .ctx_decode_check_req   (ctx_decode_check_req[c]),
        .ctx_decode_check_ptr   (ctx_decode_check_ptr[c]),
        .decode_ctx_check_gnt   (decode_ctx_check_gnt[c]),
        .ctx_decode_load_req    (ctx_decode_load_req[c]),
        .ctx_decode_load_ptr    (ctx_decode_load_ptr[c]),
        .decode_ctx_load_gnt    (decode_ctx_load_gnt[c]),
        .decode_ctx_result_valid(decode_ctx_result_valid && decode_ctx_result_ctx == CtxW'(c)),
        .decode_ctx_result_load (decode_ctx_result_load),
        .decode_ctx_result_pass (decode_ctx_result_pass),
        .decode_ctx_result_job  (decode_ctx_result_job),
        .ctx_decode_job_table   (ctx_decode_job_table[c]),
        .ctx_issue_dma_ready    (ctx_issue_dma_ready[c]),
        .ctx_issue_dma_ptr      (ctx_issue_dma_ptr[c]),
        .issue_ctx_dma_take     (issue_ctx_dma_take[c]),
        .dma_ctx_done_valid     (dma_ctx_done_valid[c]),
        .dma_ctx_done_idx       (dma_cmd_done.desc_idx),
        .ctx_sched_tile_ready   (cmd_sched_tile_ready[c]),
        .ctx_sched_work         (cmd_sched_work[c]),
        .ctx_tile_run           (ctx_tile_run[c]),
        .sched_ctx_grant        (sched_ctx_grant[c]),
        .stg_ctx_commit         (stg_ctx_commit[c]),
        .stg_ctx_cancel         (stg_ctx_cancel[c]),
        .quant_ctx_done_valid   (quant_ctx_done_valid[c]),
        .quant_ctx_p_done_valid (quant_ctx_p_done_valid[c]),
        .quant_ctx_done_job     (quant_cmd_blk_done.job_id),
        .ctx_tile_vec_req       (ctx_tile_vec_req[c]),
        .tile_ctx_vec_take      (tile_ctx_vec_take[c]),
        .tile_ctx_vec_sent      (tile_ctx_vec_sent[c]),
        .issue_ctx_busy         (issue_ctx_busy[c]),
        .ctx_host_retire_ptr    (cmd_host_retire[c]),
        .ctx_host_done_irq      (cmd_host_done_irq[c]),
        .ctx_sched_progress     (cmd_sched_progress[c]),
        .ctx_sched_wd_count     (cmd_sched_wd_count[c]),
        .ctx_fault_busy         (cmd_fault_busy[c]),
        .ctx_fault_event_ovf    (ctx_fault_event_ovf[c]),
        .ctx_fault_event_idx    (ctx_fault_event_idx[c])
    );
  end

  // Oldest descriptor not yet retired, which names a fault not tied to one
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      cmd_sched_retire_idx[c] = ring_index(cmd_host_retire[c], host_all_ctx_cfg[c].ring_log2);
    end
  end

  // --------------------------------------------------------------------------
  // Faults
  // --------------------------------------------------------------------------

  // Each context holds one pending fault. The context halts at once, so a
  // second fault of the same context is rare and is dropped while one waits.
  logic           [NumCtx-1:0]               pend_valid_q;
  scn_malformed_e [NumCtx-1:0]               pend_code_q;
  logic           [NumCtx-1:0][RingIdxW-1:0] pend_idx_q;
  logic           [NumCtx-1:0]               fault_grant;
  logic           [  CtxW-1:0]               fault_index;
  logic                                      fault_any;
  logic           [NumCtx-1:0]               check_fail;
  logic           [NumCtx-1:0]               overrun;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      check_fail[c] = decode_ctx_result_valid && !decode_ctx_result_pass
                    && decode_ctx_result_ctx == CtxW'(c);
      overrun[c] = fetch_ctx_overrun_valid && fetch_ctx_overrun_ctx == CtxW'(c);
    end
  end

  scn_rr_arb #(
      .N(NumCtx)
  ) u_fault_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (pend_valid_q),
      .grant_accept(1'b1),
      .grant       (fault_grant),
      .grant_index (fault_index),
      .grant_valid (fault_any)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= '0;
      pend_code_q  <= '{default: MAL_OPCODE};
      pend_idx_q   <= '0;
      halt_q       <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (fault_all_clear[c]) begin
          pend_valid_q[c] <= 1'b0;
          halt_q[c]       <= 1'b0;
        end else begin
          if (check_fail[c] || ctx_fault_event_ovf[c] || overrun[c] || fetch_ctx_error[c]) begin
            halt_q[c] <= 1'b1;
          end
          if (!pend_valid_q[c]) begin
            if (check_fail[c]) begin
              pend_valid_q[c] <= 1'b1;
              pend_code_q[c]  <= decode_ctx_result_code;
              pend_idx_q[c]   <= ring_index(decode_ctx_result_ptr, host_all_ctx_cfg[c].ring_log2);
            end else if (ctx_fault_event_ovf[c]) begin
              pend_valid_q[c] <= 1'b1;
              pend_code_q[c]  <= MAL_EVENT_OVF;
              pend_idx_q[c]   <= ctx_fault_event_idx[c];
            end else if (overrun[c]) begin
              pend_valid_q[c] <= 1'b1;
              pend_code_q[c]  <= MAL_OVERRUN;
              pend_idx_q[c]   <= cmd_sched_retire_idx[c];
            end
          end else if (fault_grant[c]) begin
            pend_valid_q[c] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_fault_valid <= 1'b0;
      cmd_fault       <= '0;
    end else begin
      cmd_fault_valid <= fault_any;
      if (fault_any) begin
        cmd_fault.ctx      <= fault_index;
        cmd_fault.cause    <= FAULT_MALFORMED;
        cmd_fault.unit     <= UNIT_CMD;
        cmd_fault.desc_idx <= pend_idx_q[fault_index];
        cmd_fault.addr     <= MemAddrW'(pend_code_q[fault_index]);
      end
    end
  end

  // Global settings are consumed by the scheduler and the DMA engine
  logic unused_glb;
  assign unused_glb = ^host_all_glb_cfg;

endmodule
