// ============================================================================
// scn_npu_top.sv
// Scioto-NPU top level
// ============================================================================

module scn_npu_top
  import scn_pkg::*;
  import scn_host_if_pkg::FaultWordW;
(
    input logic clk,
    input logic rst_n,

    // Host port
    input  logic                 s_axil_awvalid,
    output logic                 s_axil_awready,
    input  logic [HostAddrW-1:0] s_axil_awaddr,
    input  logic [          2:0] s_axil_awprot,
    input  logic                 s_axil_wvalid,
    output logic                 s_axil_wready,
    input  logic [HostDataW-1:0] s_axil_wdata,
    input  logic [HostStrbW-1:0] s_axil_wstrb,
    output logic                 s_axil_bvalid,
    input  logic                 s_axil_bready,
    output logic [          1:0] s_axil_bresp,
    input  logic                 s_axil_arvalid,
    output logic                 s_axil_arready,
    input  logic [HostAddrW-1:0] s_axil_araddr,
    input  logic [          2:0] s_axil_arprot,
    output logic                 s_axil_rvalid,
    input  logic                 s_axil_rready,
    output logic [HostDataW-1:0] s_axil_rdata,
    output logic [          1:0] s_axil_rresp,

    // Memory port
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic [  MemIdW-1:0] m_axi_awid,
    output logic [MemAddrW-1:0] m_axi_awaddr,
    output logic [ MemLenW-1:0] m_axi_awlen,
    output logic [         2:0] m_axi_awsize,
    output logic [         1:0] m_axi_awburst,
    output logic                m_axi_awlock,
    output logic [         3:0] m_axi_awcache,
    output logic [         2:0] m_axi_awprot,
    output logic [MemUserW-1:0] m_axi_awuser,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    output logic [MemDataW-1:0] m_axi_wdata,
    output logic [MemStrbW-1:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,
    input  logic [  MemIdW-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,
    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    output logic [  MemIdW-1:0] m_axi_arid,
    output logic [MemAddrW-1:0] m_axi_araddr,
    output logic [ MemLenW-1:0] m_axi_arlen,
    output logic [         2:0] m_axi_arsize,
    output logic [         1:0] m_axi_arburst,
    output logic                m_axi_arlock,
    output logic [         3:0] m_axi_arcache,
    output logic [         2:0] m_axi_arprot,
    output logic [MemUserW-1:0] m_axi_aruser,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready,
    input  logic [  MemIdW-1:0] m_axi_rid,
    input  logic [MemDataW-1:0] m_axi_rdata,
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rlast,

    // Interrupts
    output logic [NumCtx-1:0] irq
);

  // --------------------------------------------------------------------------
  // Reset release
  // --------------------------------------------------------------------------
  logic rst_sync_n;

  scn_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // --------------------------------------------------------------------------
  // Configuration and context control
  // --------------------------------------------------------------------------
  scn_ctx_cfg_t   [     NumCtx-1:0]                   host_all_ctx_cfg;
  scn_glb_cfg_t                                       host_all_glb_cfg;
  logic                                               host_cmd_doorbell_valid;
  logic           [       CtxW-1:0]                   host_cmd_doorbell_ctx;
  logic           [   RingPtrW-1:0]                   host_cmd_doorbell_tail;
  logic           [     NumCtx-1:0]                   host_cmd_ring_reset;
  logic           [     NumCtx-1:0]                   host_fault_reset_req;
  logic           [     NumCtx-1:0][    RingPtrW-1:0] cmd_host_tail;
  logic           [     NumCtx-1:0][    RingPtrW-1:0] cmd_host_head;
  logic           [     NumCtx-1:0][    RingPtrW-1:0] cmd_host_retire;
  logic           [     NumCtx-1:0]                   cmd_host_done_irq;

  logic           [     NumCtx-1:0]                   fault_all_stop;
  logic           [     NumCtx-1:0][      EpochW-1:0] fault_all_epoch;
  logic           [     NumCtx-1:0]                   fault_all_clear;
  scn_ctx_state_e [     NumCtx-1:0]                   fault_host_state;
  logic           [     NumCtx-1:0]                   fault_host_busy;
  logic           [     NumCtx-1:0]                   fault_host_irq;
  logic           [     NumCtx-1:0]                   host_fault_enable;
  logic           [     NumCtx-1:0][ NumGranules-1:0] host_fault_granule_mask;
  logic                                               host_fault_rd_valid;
  logic           [       CtxW-1:0]                   host_fault_rd_ctx;
  logic           [ FaultWordW-1:0]                   host_fault_rd_word;
  logic                                               fault_host_rd_valid;
  logic           [  HostDataW-1:0]                   fault_host_rd_data;

  // Fault reports and busy flags
  logic                                               cmd_fault_valid;
  scn_fault_t                                         cmd_fault;
  logic                                               sched_fault_valid;
  scn_fault_t                                         sched_fault;
  logic                                               dma_fault_valid;
  scn_fault_t                                         dma_fault;
  logic                                               spad_fault_valid;
  scn_fault_t                                         spad_fault;
  logic           [     NumCtx-1:0]                   cmd_fault_busy;
  logic           [     NumCtx-1:0]                   dma_fault_busy;
  logic           [     NumCtx-1:0]                   spad_fault_busy;
  logic           [     NumCtx-1:0]                   stg_fault_busy;
  logic           [     NumCtx-1:0]                   arr_fault_busy;
  logic           [     NumCtx-1:0]                   vec_fault_busy;
  logic           [     NumCtx-1:0]                   quant_fault_busy;

  // Scrub and counters
  logic                                               fault_spad_scrub_valid;
  logic           [       CtxW-1:0]                   fault_spad_scrub_ctx;
  logic           [NumGranules-1:0]                   fault_spad_scrub_mask;
  logic                                               spad_fault_scrub_done;
  logic           [     NumCtx-1:0]                   sched_fault_busy_inc;
  logic           [     NumCtx-1:0]                   sched_fault_stall_inc;
  logic                                               dma_fault_read_bytes_valid;
  logic           [       CtxW-1:0]                   dma_fault_read_bytes_ctx;
  logic           [            6:0]                   dma_fault_read_bytes;
  logic                                               dma_fault_write_bytes_valid;
  logic           [       CtxW-1:0]                   dma_fault_write_bytes_ctx;
  logic           [            6:0]                   dma_fault_write_bytes;

  // --------------------------------------------------------------------------
  // Command path
  // --------------------------------------------------------------------------
  logic                                               cmd_dma_fetch_valid;
  logic                                               cmd_dma_fetch_ready;
  scn_fetch_req_t                                     cmd_dma_fetch;
  logic                                               dma_cmd_fetch_valid;
  scn_fetch_rsp_t                                     dma_cmd_fetch;
  logic                                               cmd_dma_job_valid;
  logic                                               cmd_dma_job_ready;
  scn_dma_cmd_t                                       cmd_dma_job;
  logic           [     NumCtx-1:0]                   dma_cmd_slot_free;
  logic                                               dma_cmd_done_valid;
  scn_dma_done_t                                      dma_cmd_done;
  logic           [     NumCtx-1:0]                   dma_sched_wait;

  logic           [     NumCtx-1:0]                   cmd_sched_tile_ready;
  logic           [     NumCtx-1:0]                   cmd_sched_work;
  logic                                               sched_cmd_grant_valid;
  logic           [       CtxW-1:0]                   sched_cmd_grant_ctx;
  logic           [     NumCtx-1:0]                   cmd_sched_wd_count;
  logic           [     NumCtx-1:0]                   cmd_sched_progress;
  logic           [     NumCtx-1:0][    RingIdxW-1:0] cmd_sched_retire_idx;
  logic                                               cmd_sched_tile_valid;
  logic           [       CtxW-1:0]                   cmd_sched_tile_ctx;
  logic           [TileCyclesW-1:0]                   cmd_sched_tile_cycles;

  logic                                               cmd_stg_tile_valid;
  logic                                               cmd_stg_tile_ready;
  scn_tile_cmd_t                                      cmd_stg_tile;
  logic                                               cmd_vec_job_valid;
  logic                                               cmd_vec_job_ready;
  scn_vec_cmd_t                                       cmd_vec_job;
  logic                                               stg_all_commit_valid;
  logic           [       CtxW-1:0]                   stg_all_commit_ctx;
  logic                                               stg_all_cancel_valid;
  logic           [       CtxW-1:0]                   stg_all_cancel_ctx;
  logic                                               stg_sched_slot_free;
  logic                                               stg_sched_pending_valid;
  logic           [       CtxW-1:0]                   stg_sched_pending_ctx;
  logic                                               stg_sched_owner_valid;
  logic           [       CtxW-1:0]                   stg_sched_owner_ctx;
  logic                                               sched_stg_cancel;

  // --------------------------------------------------------------------------
  // Scratchpad lanes
  // --------------------------------------------------------------------------
  logic           [ StgRdLanes-1:0]                   stg_spad_req_valid;
  scn_spad_req_t  [ StgRdLanes-1:0]                   stg_spad_req;
  logic           [ StgRdLanes-1:0]                   spad_stg_req_ready;
  logic           [ StgRdLanes-1:0]                   spad_stg_rdata_valid;
  logic           [ StgRdLanes-1:0][SpadWordBits-1:0] spad_stg_rdata;
  logic           [  WbWrLanes-1:0]                   wb_spad_req_valid;
  scn_spad_req_t  [  WbWrLanes-1:0]                   wb_spad_req;
  logic           [  WbWrLanes-1:0]                   spad_wb_req_ready;
  logic           [ VecRdLanes-1:0]                   vec_spad_req_valid;
  scn_spad_req_t  [ VecRdLanes-1:0]                   vec_spad_req;
  logic           [ VecRdLanes-1:0]                   spad_vec_req_ready;
  logic           [ VecRdLanes-1:0]                   spad_vec_rdata_valid;
  logic           [ VecRdLanes-1:0][SpadWordBits-1:0] spad_vec_rdata;
  logic           [ DmaRdLanes-1:0]                   dma_spad_rd_req_valid;
  scn_spad_req_t  [ DmaRdLanes-1:0]                   dma_spad_rd_req;
  logic           [ DmaRdLanes-1:0]                   spad_dma_rd_req_ready;
  logic           [ DmaRdLanes-1:0]                   spad_dma_rd_rdata_valid;
  logic           [ DmaRdLanes-1:0][SpadWordBits-1:0] spad_dma_rd_rdata;
  logic           [ DmaWrLanes-1:0]                   dma_spad_wr_req_valid;
  scn_spad_req_t  [ DmaWrLanes-1:0]                   dma_spad_wr_req;
  logic           [ DmaWrLanes-1:0]                   spad_dma_wr_req_ready;

  // --------------------------------------------------------------------------
  // Compute path
  // --------------------------------------------------------------------------
  scn_a_lane_t    [  ArrayRows-1:0]                   stg_arr_a;
  scn_b_lane_t    [  ArrayCols-1:0]                   stg_arr_b;
  logic                                               stg_arr_blk_valid;
  scn_blk_info_t                                      stg_arr_blk;
  logic                                               arr_stg_chain_ready;
  logic                                               stg_arr_restore_valid;
  logic           [  ArrayCols-1:0][       Fp32W-1:0] stg_arr_restore_row;
  logic                                               arr_stg_restore_ready;
  logic                                               arr_vec_row_valid;
  logic                                               arr_vec_row_ready;
  scn_acc_row_t                                       arr_vec_row;
  logic                                               arr_quant_save_valid;
  logic                                               arr_quant_save_ready;
  scn_acc_row_t                                       arr_quant_save;
  logic                                               vec_quant_row_valid;
  logic                                               vec_quant_row_ready;
  scn_acc_row_t                                       vec_quant_row;
  logic           [            3:0][       Fp32W-1:0] vec_quant_values;
  logic                                               quant_stg_save_ack_valid;
  logic           [       CtxW-1:0]                   quant_stg_save_ack_ctx;
  logic                                               quant_cmd_blk_done_valid;
  scn_blk_info_t                                      quant_cmd_blk_done;

  // --------------------------------------------------------------------------
  // Host interface
  // --------------------------------------------------------------------------
  scn_host_if u_host_if (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .s_axil_awvalid         (s_axil_awvalid),
      .s_axil_awready         (s_axil_awready),
      .s_axil_awaddr          (s_axil_awaddr),
      .s_axil_awprot          (s_axil_awprot),
      .s_axil_wvalid          (s_axil_wvalid),
      .s_axil_wready          (s_axil_wready),
      .s_axil_wdata           (s_axil_wdata),
      .s_axil_wstrb           (s_axil_wstrb),
      .s_axil_bvalid          (s_axil_bvalid),
      .s_axil_bready          (s_axil_bready),
      .s_axil_bresp           (s_axil_bresp),
      .s_axil_arvalid         (s_axil_arvalid),
      .s_axil_arready         (s_axil_arready),
      .s_axil_araddr          (s_axil_araddr),
      .s_axil_arprot          (s_axil_arprot),
      .s_axil_rvalid          (s_axil_rvalid),
      .s_axil_rready          (s_axil_rready),
      .s_axil_rdata           (s_axil_rdata),
      .s_axil_rresp           (s_axil_rresp),
      .irq                    (irq),
      .host_all_ctx_cfg       (host_all_ctx_cfg),
      .host_all_glb_cfg       (host_all_glb_cfg),
      .host_cmd_doorbell_valid(host_cmd_doorbell_valid),
      .host_cmd_doorbell_ctx  (host_cmd_doorbell_ctx),
      .host_cmd_doorbell_tail (host_cmd_doorbell_tail),
      .host_cmd_ring_reset    (host_cmd_ring_reset),
      .cmd_host_tail          (cmd_host_tail),
      .cmd_host_head          (cmd_host_head),
      .cmd_host_retire        (cmd_host_retire),
      .cmd_host_done_irq      (cmd_host_done_irq),
      .host_fault_reset_req   (host_fault_reset_req),
      .fault_all_clear        (fault_all_clear),
      .fault_host_state       (fault_host_state),
      .fault_host_busy        (fault_host_busy),
      .fault_host_irq         (fault_host_irq),
      .host_fault_rd_valid    (host_fault_rd_valid),
      .host_fault_rd_ctx      (host_fault_rd_ctx),
      .host_fault_rd_word     (host_fault_rd_word),
      .fault_host_rd_valid    (fault_host_rd_valid),
      .fault_host_rd_data     (fault_host_rd_data)
  );

  // The fault unit needs only the enable and granule mask of each context
  for (genvar c = 0; c < NumCtx; c++) begin : g_fault_cfg
    assign host_fault_enable[c]       = host_all_ctx_cfg[c].enable;
    assign host_fault_granule_mask[c] = host_all_ctx_cfg[c].granule_mask;
  end

  // --------------------------------------------------------------------------
  // Command processor
  // --------------------------------------------------------------------------
  scn_cmd_proc u_cmd_proc (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .host_all_ctx_cfg        (host_all_ctx_cfg),
      .host_all_glb_cfg        (host_all_glb_cfg),
      .host_cmd_doorbell_valid (host_cmd_doorbell_valid),
      .host_cmd_doorbell_ctx   (host_cmd_doorbell_ctx),
      .host_cmd_doorbell_tail  (host_cmd_doorbell_tail),
      .host_cmd_ring_reset     (host_cmd_ring_reset),
      .cmd_host_tail           (cmd_host_tail),
      .cmd_host_head           (cmd_host_head),
      .cmd_host_retire         (cmd_host_retire),
      .cmd_host_done_irq       (cmd_host_done_irq),
      .cmd_dma_fetch_valid     (cmd_dma_fetch_valid),
      .cmd_dma_fetch_ready     (cmd_dma_fetch_ready),
      .cmd_dma_fetch           (cmd_dma_fetch),
      .dma_cmd_fetch_valid     (dma_cmd_fetch_valid),
      .dma_cmd_fetch           (dma_cmd_fetch),
      .cmd_dma_job_valid       (cmd_dma_job_valid),
      .cmd_dma_job_ready       (cmd_dma_job_ready),
      .cmd_dma_job             (cmd_dma_job),
      .dma_cmd_slot_free       (dma_cmd_slot_free),
      .dma_cmd_done_valid      (dma_cmd_done_valid),
      .dma_cmd_done            (dma_cmd_done),
      .cmd_sched_tile_ready    (cmd_sched_tile_ready),
      .cmd_sched_work          (cmd_sched_work),
      .sched_cmd_grant_valid   (sched_cmd_grant_valid),
      .sched_cmd_grant_ctx     (sched_cmd_grant_ctx),
      .cmd_sched_wd_count      (cmd_sched_wd_count),
      .cmd_sched_progress      (cmd_sched_progress),
      .cmd_sched_retire_idx    (cmd_sched_retire_idx),
      .cmd_sched_tile_valid    (cmd_sched_tile_valid),
      .cmd_sched_tile_ctx      (cmd_sched_tile_ctx),
      .cmd_sched_tile_cycles   (cmd_sched_tile_cycles),
      .cmd_stg_tile_valid      (cmd_stg_tile_valid),
      .cmd_stg_tile_ready      (cmd_stg_tile_ready),
      .cmd_stg_tile            (cmd_stg_tile),
      .stg_all_commit_valid    (stg_all_commit_valid),
      .stg_all_commit_ctx      (stg_all_commit_ctx),
      .stg_all_cancel_valid    (stg_all_cancel_valid),
      .stg_all_cancel_ctx      (stg_all_cancel_ctx),
      .quant_cmd_blk_done_valid(quant_cmd_blk_done_valid),
      .quant_cmd_blk_done      (quant_cmd_blk_done),
      .cmd_vec_job_valid       (cmd_vec_job_valid),
      .cmd_vec_job_ready       (cmd_vec_job_ready),
      .cmd_vec_job             (cmd_vec_job),
      .fault_all_stop          (fault_all_stop),
      .fault_all_epoch         (fault_all_epoch),
      .fault_all_clear         (fault_all_clear),
      .cmd_fault_valid         (cmd_fault_valid),
      .cmd_fault               (cmd_fault),
      .cmd_fault_busy          (cmd_fault_busy)
  );

  // --------------------------------------------------------------------------
  // Context scheduler
  // --------------------------------------------------------------------------
  scn_ctx_sched u_ctx_sched (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .host_all_ctx_cfg       (host_all_ctx_cfg),
      .host_all_glb_cfg       (host_all_glb_cfg),
      .fault_all_stop         (fault_all_stop),
      .fault_all_clear        (fault_all_clear),
      .cmd_sched_tile_ready   (cmd_sched_tile_ready),
      .cmd_sched_work         (cmd_sched_work),
      .sched_cmd_grant_valid  (sched_cmd_grant_valid),
      .sched_cmd_grant_ctx    (sched_cmd_grant_ctx),
      .cmd_sched_wd_count     (cmd_sched_wd_count),
      .cmd_sched_progress     (cmd_sched_progress),
      .cmd_sched_retire_idx   (cmd_sched_retire_idx),
      .cmd_sched_tile_valid   (cmd_sched_tile_valid),
      .cmd_sched_tile_ctx     (cmd_sched_tile_ctx),
      .cmd_sched_tile_cycles  (cmd_sched_tile_cycles),
      .stg_sched_slot_free    (stg_sched_slot_free),
      .stg_sched_pending_valid(stg_sched_pending_valid),
      .stg_sched_pending_ctx  (stg_sched_pending_ctx),
      .stg_sched_owner_valid  (stg_sched_owner_valid),
      .stg_sched_owner_ctx    (stg_sched_owner_ctx),
      .stg_all_commit_valid   (stg_all_commit_valid),
      .stg_all_commit_ctx     (stg_all_commit_ctx),
      .stg_all_cancel_valid   (stg_all_cancel_valid),
      .stg_all_cancel_ctx     (stg_all_cancel_ctx),
      .sched_stg_cancel       (sched_stg_cancel),
      .dma_sched_wait         (dma_sched_wait),
      .sched_fault_valid      (sched_fault_valid),
      .sched_fault            (sched_fault),
      .sched_fault_busy_inc   (sched_fault_busy_inc),
      .sched_fault_stall_inc  (sched_fault_stall_inc)
  );

  // --------------------------------------------------------------------------
  // DMA engine
  // --------------------------------------------------------------------------
  scn_dma u_dma (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .m_axi_awvalid              (m_axi_awvalid),
      .m_axi_awready              (m_axi_awready),
      .m_axi_awid                 (m_axi_awid),
      .m_axi_awaddr               (m_axi_awaddr),
      .m_axi_awlen                (m_axi_awlen),
      .m_axi_awsize               (m_axi_awsize),
      .m_axi_awburst              (m_axi_awburst),
      .m_axi_awlock               (m_axi_awlock),
      .m_axi_awcache              (m_axi_awcache),
      .m_axi_awprot               (m_axi_awprot),
      .m_axi_awuser               (m_axi_awuser),
      .m_axi_wvalid               (m_axi_wvalid),
      .m_axi_wready               (m_axi_wready),
      .m_axi_wdata                (m_axi_wdata),
      .m_axi_wstrb                (m_axi_wstrb),
      .m_axi_wlast                (m_axi_wlast),
      .m_axi_bvalid               (m_axi_bvalid),
      .m_axi_bready               (m_axi_bready),
      .m_axi_bid                  (m_axi_bid),
      .m_axi_bresp                (m_axi_bresp),
      .m_axi_arvalid              (m_axi_arvalid),
      .m_axi_arready              (m_axi_arready),
      .m_axi_arid                 (m_axi_arid),
      .m_axi_araddr               (m_axi_araddr),
      .m_axi_arlen                (m_axi_arlen),
      .m_axi_arsize               (m_axi_arsize),
      .m_axi_arburst              (m_axi_arburst),
      .m_axi_arlock               (m_axi_arlock),
      .m_axi_arcache              (m_axi_arcache),
      .m_axi_arprot               (m_axi_arprot),
      .m_axi_aruser               (m_axi_aruser),
      .m_axi_rvalid               (m_axi_rvalid),
      .m_axi_rready               (m_axi_rready),
      .m_axi_rid                  (m_axi_rid),
      .m_axi_rdata                (m_axi_rdata),
      .m_axi_rresp                (m_axi_rresp),
      .m_axi_rlast                (m_axi_rlast),
      .cmd_dma_fetch_valid        (cmd_dma_fetch_valid),
      .cmd_dma_fetch_ready        (cmd_dma_fetch_ready),
      .cmd_dma_fetch              (cmd_dma_fetch),
      .dma_cmd_fetch_valid        (dma_cmd_fetch_valid),
      .dma_cmd_fetch              (dma_cmd_fetch),
      .cmd_dma_job_valid          (cmd_dma_job_valid),
      .cmd_dma_job_ready          (cmd_dma_job_ready),
      .cmd_dma_job                (cmd_dma_job),
      .dma_cmd_slot_free          (dma_cmd_slot_free),
      .dma_cmd_done_valid         (dma_cmd_done_valid),
      .dma_cmd_done               (dma_cmd_done),
      .host_all_ctx_cfg           (host_all_ctx_cfg),
      .host_all_glb_cfg           (host_all_glb_cfg),
      .fault_all_stop             (fault_all_stop),
      .fault_all_epoch            (fault_all_epoch),
      .fault_all_clear            (fault_all_clear),
      .dma_fault_valid            (dma_fault_valid),
      .dma_fault                  (dma_fault),
      .dma_fault_busy             (dma_fault_busy),
      .dma_sched_wait             (dma_sched_wait),
      .dma_fault_read_bytes_valid (dma_fault_read_bytes_valid),
      .dma_fault_read_bytes_ctx   (dma_fault_read_bytes_ctx),
      .dma_fault_read_bytes       (dma_fault_read_bytes),
      .dma_fault_write_bytes_valid(dma_fault_write_bytes_valid),
      .dma_fault_write_bytes_ctx  (dma_fault_write_bytes_ctx),
      .dma_fault_write_bytes      (dma_fault_write_bytes),
      .dma_spad_rd_req_valid      (dma_spad_rd_req_valid),
      .dma_spad_rd_req            (dma_spad_rd_req),
      .spad_dma_rd_req_ready      (spad_dma_rd_req_ready),
      .spad_dma_rd_rdata_valid    (spad_dma_rd_rdata_valid),
      .spad_dma_rd_rdata          (spad_dma_rd_rdata),
      .dma_spad_wr_req_valid      (dma_spad_wr_req_valid),
      .dma_spad_wr_req            (dma_spad_wr_req),
      .spad_dma_wr_req_ready      (spad_dma_wr_req_ready)
  );

  // --------------------------------------------------------------------------
  // Scratchpad
  // --------------------------------------------------------------------------
  scn_spad u_spad (
      .clk                    (clk),
      .rst_n                  (rst_sync_n),
      .host_all_ctx_cfg       (host_all_ctx_cfg),
      .cmd_spad_retire_idx    (cmd_sched_retire_idx),
      .fault_all_stop         (fault_all_stop),
      .stg_spad_req_valid     (stg_spad_req_valid),
      .stg_spad_req           (stg_spad_req),
      .spad_stg_req_ready     (spad_stg_req_ready),
      .spad_stg_rdata_valid   (spad_stg_rdata_valid),
      .spad_stg_rdata         (spad_stg_rdata),
      .wb_spad_req_valid      (wb_spad_req_valid),
      .wb_spad_req            (wb_spad_req),
      .spad_wb_req_ready      (spad_wb_req_ready),
      .vec_spad_req_valid     (vec_spad_req_valid),
      .vec_spad_req           (vec_spad_req),
      .spad_vec_req_ready     (spad_vec_req_ready),
      .spad_vec_rdata_valid   (spad_vec_rdata_valid),
      .spad_vec_rdata         (spad_vec_rdata),
      .dma_spad_rd_req_valid  (dma_spad_rd_req_valid),
      .dma_spad_rd_req        (dma_spad_rd_req),
      .spad_dma_rd_req_ready  (spad_dma_rd_req_ready),
      .spad_dma_rd_rdata_valid(spad_dma_rd_rdata_valid),
      .spad_dma_rd_rdata      (spad_dma_rd_rdata),
      .dma_spad_wr_req_valid  (dma_spad_wr_req_valid),
      .dma_spad_wr_req        (dma_spad_wr_req),
      .spad_dma_wr_req_ready  (spad_dma_wr_req_ready),
      .spad_fault_valid       (spad_fault_valid),
      .spad_fault             (spad_fault),
      .spad_fault_busy        (spad_fault_busy),
      .fault_spad_scrub_valid (fault_spad_scrub_valid),
      .fault_spad_scrub_ctx   (fault_spad_scrub_ctx),
      .fault_spad_scrub_mask  (fault_spad_scrub_mask),
      .spad_fault_scrub_done  (spad_fault_scrub_done)
  );

  // --------------------------------------------------------------------------
  // Operand stager
  // --------------------------------------------------------------------------
  scn_operand_stager u_operand_stager (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .cmd_stg_tile_valid      (cmd_stg_tile_valid),
      .cmd_stg_tile_ready      (cmd_stg_tile_ready),
      .cmd_stg_tile            (cmd_stg_tile),
      .stg_all_commit_valid    (stg_all_commit_valid),
      .stg_all_commit_ctx      (stg_all_commit_ctx),
      .stg_all_cancel_valid    (stg_all_cancel_valid),
      .stg_all_cancel_ctx      (stg_all_cancel_ctx),
      .stg_sched_slot_free     (stg_sched_slot_free),
      .stg_sched_pending_valid (stg_sched_pending_valid),
      .stg_sched_pending_ctx   (stg_sched_pending_ctx),
      .stg_sched_owner_valid   (stg_sched_owner_valid),
      .stg_sched_owner_ctx     (stg_sched_owner_ctx),
      .sched_stg_cancel        (sched_stg_cancel),
      .stg_spad_req_valid      (stg_spad_req_valid),
      .stg_spad_req            (stg_spad_req),
      .spad_stg_req_ready      (spad_stg_req_ready),
      .spad_stg_rdata_valid    (spad_stg_rdata_valid),
      .spad_stg_rdata          (spad_stg_rdata),
      .stg_arr_a               (stg_arr_a),
      .stg_arr_b               (stg_arr_b),
      .stg_arr_blk_valid       (stg_arr_blk_valid),
      .stg_arr_blk             (stg_arr_blk),
      .arr_stg_chain_ready     (arr_stg_chain_ready),
      .stg_arr_restore_valid   (stg_arr_restore_valid),
      .stg_arr_restore_row     (stg_arr_restore_row),
      .arr_stg_restore_ready   (arr_stg_restore_ready),
      .quant_stg_save_ack_valid(quant_stg_save_ack_valid),
      .quant_stg_save_ack_ctx  (quant_stg_save_ack_ctx),
      .host_all_ctx_cfg        (host_all_ctx_cfg),
      .fault_all_stop          (fault_all_stop),
      .fault_all_epoch         (fault_all_epoch),
      .fault_all_clear         (fault_all_clear),
      .stg_fault_busy          (stg_fault_busy)
  );

  // --------------------------------------------------------------------------
  // Matrix array
  // --------------------------------------------------------------------------
  scn_mac_array u_mac_array (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .stg_arr_a            (stg_arr_a),
      .stg_arr_b            (stg_arr_b),
      .stg_arr_blk_valid    (stg_arr_blk_valid),
      .stg_arr_blk          (stg_arr_blk),
      .arr_stg_chain_ready  (arr_stg_chain_ready),
      .stg_arr_restore_valid(stg_arr_restore_valid),
      .stg_arr_restore_row  (stg_arr_restore_row),
      .arr_stg_restore_ready(arr_stg_restore_ready),
      .arr_vec_row_valid    (arr_vec_row_valid),
      .arr_vec_row_ready    (arr_vec_row_ready),
      .arr_vec_row          (arr_vec_row),
      .arr_quant_save_valid (arr_quant_save_valid),
      .arr_quant_save_ready (arr_quant_save_ready),
      .arr_quant_save       (arr_quant_save),
      .arr_fault_busy       (arr_fault_busy),
      .fault_all_epoch      (fault_all_epoch)
  );

  // --------------------------------------------------------------------------
  // Vector unit
  // --------------------------------------------------------------------------
  scn_vector u_vector (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .cmd_vec_job_valid   (cmd_vec_job_valid),
      .cmd_vec_job_ready   (cmd_vec_job_ready),
      .cmd_vec_job         (cmd_vec_job),
      .arr_vec_row_valid   (arr_vec_row_valid),
      .arr_vec_row_ready   (arr_vec_row_ready),
      .arr_vec_row         (arr_vec_row),
      .vec_quant_row_valid (vec_quant_row_valid),
      .vec_quant_row_ready (vec_quant_row_ready),
      .vec_quant_row       (vec_quant_row),
      .vec_quant_values    (vec_quant_values),
      .vec_spad_req_valid  (vec_spad_req_valid),
      .vec_spad_req        (vec_spad_req),
      .spad_vec_req_ready  (spad_vec_req_ready),
      .spad_vec_rdata_valid(spad_vec_rdata_valid),
      .spad_vec_rdata      (spad_vec_rdata),
      .fault_all_epoch     (fault_all_epoch),
      .vec_fault_busy      (vec_fault_busy)
  );

  // --------------------------------------------------------------------------
  // Quantizer and write-back
  // --------------------------------------------------------------------------
  scn_quantizer u_quantizer (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .vec_quant_row_valid     (vec_quant_row_valid),
      .vec_quant_row_ready     (vec_quant_row_ready),
      .vec_quant_row           (vec_quant_row),
      .vec_quant_values        (vec_quant_values),
      .arr_quant_save_valid    (arr_quant_save_valid),
      .arr_quant_save_ready    (arr_quant_save_ready),
      .arr_quant_save          (arr_quant_save),
      .wb_spad_req_valid       (wb_spad_req_valid),
      .wb_spad_req             (wb_spad_req),
      .spad_wb_req_ready       (spad_wb_req_ready),
      .quant_cmd_blk_done_valid(quant_cmd_blk_done_valid),
      .quant_cmd_blk_done      (quant_cmd_blk_done),
      .quant_stg_save_ack_valid(quant_stg_save_ack_valid),
      .quant_stg_save_ack_ctx  (quant_stg_save_ack_ctx),
      .fault_all_epoch         (fault_all_epoch),
      .quant_fault_busy        (quant_fault_busy)
  );

  // --------------------------------------------------------------------------
  // Faults, context state and counters
  // --------------------------------------------------------------------------
  scn_fault_ctr u_fault_ctr (
      .clk                        (clk),
      .rst_n                      (rst_sync_n),
      .cmd_fault_valid            (cmd_fault_valid),
      .cmd_fault                  (cmd_fault),
      .sched_fault_valid          (sched_fault_valid),
      .sched_fault                (sched_fault),
      .dma_fault_valid            (dma_fault_valid),
      .dma_fault                  (dma_fault),
      .spad_fault_valid           (spad_fault_valid),
      .spad_fault                 (spad_fault),
      .cmd_fault_busy             (cmd_fault_busy),
      .dma_fault_busy             (dma_fault_busy),
      .spad_fault_busy            (spad_fault_busy),
      .stg_fault_busy             (stg_fault_busy),
      .arr_fault_busy             (arr_fault_busy),
      .vec_fault_busy             (vec_fault_busy),
      .quant_fault_busy           (quant_fault_busy),
      .host_fault_reset_req       (host_fault_reset_req),
      .host_fault_enable          (host_fault_enable),
      .host_fault_granule_mask    (host_fault_granule_mask),
      .fault_spad_scrub_valid     (fault_spad_scrub_valid),
      .fault_spad_scrub_ctx       (fault_spad_scrub_ctx),
      .fault_spad_scrub_mask      (fault_spad_scrub_mask),
      .spad_fault_scrub_done      (spad_fault_scrub_done),
      .sched_fault_busy_inc       (sched_fault_busy_inc),
      .sched_fault_stall_inc      (sched_fault_stall_inc),
      .dma_fault_read_bytes_valid (dma_fault_read_bytes_valid),
      .dma_fault_read_bytes_ctx   (dma_fault_read_bytes_ctx),
      .dma_fault_read_bytes       (dma_fault_read_bytes),
      .dma_fault_write_bytes_valid(dma_fault_write_bytes_valid),
      .dma_fault_write_bytes_ctx  (dma_fault_write_bytes_ctx),
      .dma_fault_write_bytes      (dma_fault_write_bytes),
      .fault_all_stop             (fault_all_stop),
      .fault_all_epoch            (fault_all_epoch),
      .fault_all_clear            (fault_all_clear),
      .fault_host_state           (fault_host_state),
      .fault_host_busy            (fault_host_busy),
      .fault_host_irq             (fault_host_irq),
      .host_fault_rd_valid        (host_fault_rd_valid),
      .host_fault_rd_ctx          (host_fault_rd_ctx),
      .host_fault_rd_word         (host_fault_rd_word),
      .fault_host_rd_valid        (fault_host_rd_valid),
      .fault_host_rd_data         (fault_host_rd_data)
  );

endmodule
