// ============================================================================
// scn_cmd_proc_chk.sv
// Assertions for the command processor
// ============================================================================

module scn_cmd_proc_chk
  import scn_pkg::*;
  import scn_cmd_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input scn_ctx_cfg_t   [NumCtx-1:0]               host_all_ctx_cfg,
    input logic                                      cmd_dma_fetch_valid,
    input logic                                      cmd_dma_fetch_ready,
    input scn_fetch_req_t                            cmd_dma_fetch,
    input logic                                      dma_cmd_fetch_valid,
    input scn_fetch_rsp_t                            dma_cmd_fetch,
    input logic                                      cmd_dma_job_valid,
    input logic                                      cmd_dma_job_ready,
    input scn_dma_cmd_t                              cmd_dma_job,
    input logic                                      cmd_stg_tile_valid,
    input logic                                      cmd_stg_tile_ready,
    input scn_tile_cmd_t                             cmd_stg_tile,
    input logic           [NumCtx-1:0]               cmd_sched_tile_ready,
    input logic                                      sched_cmd_grant_valid,
    input logic           [  CtxW-1:0]               sched_cmd_grant_ctx,
    input logic                                      cmd_fault_valid,
    input scn_fault_t                                cmd_fault,
    input logic           [NumCtx-1:0]               ctx_stop,
    input logic           [NumCtx-1:0]               fault_all_clear,
    input logic           [NumCtx-1:0]               fetch_ctx_busy,
    input logic           [NumCtx-1:0][RingPtrW-1:0] cmd_host_head,
    input logic           [NumCtx-1:0][RingPtrW-1:0] cmd_host_retire,
    input logic                                      fetch_ram_write_valid,
    input logic                                      ram_tile_read_gnt,
    input logic                                      ram_issue_read_gnt,
    input logic                                      ram_decode_read_gnt
);

  // --------------------------------------------------------------------------
  // Streams
  // --------------------------------------------------------------------------

  scn_hs_chk #(
      .WIDTH($bits(scn_fetch_req_t))
  ) u_fetch_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cmd_dma_fetch_valid),
      .ready(cmd_dma_fetch_ready),
      .data (cmd_dma_fetch)
  );

  scn_hs_chk #(
      .WIDTH($bits(scn_dma_cmd_t))
  ) u_job_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cmd_dma_job_valid),
      .ready(cmd_dma_job_ready),
      .data (cmd_dma_job)
  );

  scn_hs_chk #(
      .WIDTH($bits(scn_tile_cmd_t))
  ) u_tile_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cmd_stg_tile_valid),
      .ready(cmd_stg_tile_ready),
      .data (cmd_stg_tile)
  );

  // --------------------------------------------------------------------------
  // Fetch
  // --------------------------------------------------------------------------

  a_fetch_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_dma_fetch_valid |-> cmd_dma_fetch.beats >= 5'd1 && cmd_dma_fetch.beats <= 5'd16)
  else $error("%m: fetch burst length out of range");

  a_fetch_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_dma_fetch_valid |-> 7'(cmd_dma_fetch.addr[11:6]) + 7'(cmd_dma_fetch.beats) <= 7'd64)
  else $error("%m: fetch burst crosses a 4 KiB page");

  a_fetch_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_cmd_fetch_valid |-> fetch_ctx_busy[dma_cmd_fetch.ctx])
  else $error("%m: fetch response without an outstanding fetch");

  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx
    logic [RingPtrW-1:0] fetched;
    assign fetched = (cmd_host_head[c] - cmd_host_retire[c]) & ring_ptr_mask(
        host_all_ctx_cfg[c].ring_log2
    );

    a_slots_bound :
    assert property (@(posedge clk) disable iff (!rst_n) fetched <= RingPtrW'(DescRamPerCtx))
    else $error("%m: more descriptors fetched than descriptor slots");

    a_stop_no_tile :
    assert property (@(posedge clk) disable iff (!rst_n) ctx_stop[c] |=> !cmd_sched_tile_ready[c])
    else $error("%m: tile ready while the context is stopped");

    a_clear_no_tile :
    assert property (@(posedge clk) disable iff (!rst_n)
        fault_all_clear[c] |=> !cmd_sched_tile_ready[c])
    else $error("%m: tile ready right after a clear");
  end

  // --------------------------------------------------------------------------
  // Descriptor RAM port
  // --------------------------------------------------------------------------

  a_ram_one_user :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {fetch_ram_write_valid, ram_tile_read_gnt, ram_issue_read_gnt, ram_decode_read_gnt}
  ))
  else $error("%m: two users of the descriptor RAM port");

  // --------------------------------------------------------------------------
  // Faults and grants
  // --------------------------------------------------------------------------

  a_fault_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_fault_valid |-> cmd_fault.cause == FAULT_MALFORMED && cmd_fault.unit == UNIT_CMD
                          && cmd_fault.addr >= MemAddrW'(MAL_OPCODE)
                          && cmd_fault.addr <= MemAddrW'(MAL_EVENT_OVF))
  else $error("%m: malformed fault with a bad syndrome");

  a_grant_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      sched_cmd_grant_valid |-> cmd_sched_tile_ready[sched_cmd_grant_ctx])
  else $error("%m: grant for a context without a ready tile");

  c_tile_issued :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_stg_tile_valid && cmd_stg_tile_ready);

endmodule

bind scn_cmd_proc scn_cmd_proc_chk u_scn_cmd_proc_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .host_all_ctx_cfg     (host_all_ctx_cfg),
    .cmd_dma_fetch_valid  (cmd_dma_fetch_valid),
    .cmd_dma_fetch_ready  (cmd_dma_fetch_ready),
    .cmd_dma_fetch        (cmd_dma_fetch),
    .dma_cmd_fetch_valid  (dma_cmd_fetch_valid),
    .dma_cmd_fetch        (dma_cmd_fetch),
    .cmd_dma_job_valid    (cmd_dma_job_valid),
    .cmd_dma_job_ready    (cmd_dma_job_ready),
    .cmd_dma_job          (cmd_dma_job),
    .cmd_stg_tile_valid   (cmd_stg_tile_valid),
    .cmd_stg_tile_ready   (cmd_stg_tile_ready),
    .cmd_stg_tile         (cmd_stg_tile),
    .cmd_sched_tile_ready (cmd_sched_tile_ready),
    .sched_cmd_grant_valid(sched_cmd_grant_valid),
    .sched_cmd_grant_ctx  (sched_cmd_grant_ctx),
    .cmd_fault_valid      (cmd_fault_valid),
    .cmd_fault            (cmd_fault),
    .ctx_stop             (ctx_stop),
    .fault_all_clear      (fault_all_clear),
    .fetch_ctx_busy       (fetch_ctx_busy),
    .cmd_host_head        (cmd_host_head),
    .cmd_host_retire      (cmd_host_retire),
    .fetch_ram_write_valid(fetch_ram_write_valid),
    .ram_tile_read_gnt    (ram_tile_read_gnt),
    .ram_issue_read_gnt   (ram_issue_read_gnt),
    .ram_decode_read_gnt  (ram_decode_read_gnt)
);
